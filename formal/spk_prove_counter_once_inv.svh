// ============================================================================
// spk_prove_counter_once_inv.svh : counter-once strengthening invariants
// ============================================================================
// Included into spk_prove_tx_env by the counter-once proof. Together the
// assertions are inductive, so the step never starts from a state that reset
// cannot reach.

  // --------------------------------------------------------------------------
  // Counter state of the stage
  // --------------------------------------------------------------------------
  wire                  inv_b_valid = u_tx_stream.u_stage.b_valid_reg;
  wire                  inv_offer = u_tx_stream.u_stage.offer_reg;
  wire [     KEY_W-1:0] inv_key = u_tx_stream.u_stage.key;
  wire                  inv_c_valid = u_tx_stream.u_stage.c_valid_reg;
  wire [     KEY_W-1:0] inv_c_key = u_tx_stream.u_stage.c_key_reg;
  wire [     CTR_W-1:0] inv_c_ctr = u_tx_stream.u_stage.c_ctr_reg;
  wire                  inv_start_wait = u_tx_stream.u_stage.start_wait_reg;
  wire [     KEY_W-1:0] inv_start_key = u_tx_stream.u_stage.start_key_reg;
  wire                  inv_forward_valid = u_tx_stream.u_stage.forward_valid_reg;
  wire [     KEY_W-1:0] inv_forward_key = u_tx_stream.u_stage.forward_key_reg;
  wire [     CTR_W-1:0] inv_forward_ctr = u_tx_stream.u_stage.forward_ctr_reg;
  wire [     CTR_W-1:0] inv_rd_data = u_tx_stream.u_stage.table_rd_data;
  wire [     CTR_W-1:0] inv_offer_ctr = u_tx_stream.u_stage.offer_ctr_reg;
  wire [(1<<KEY_W)-1:0] inv_exhausted = u_tx_stream.u_stage.exhausted_reg;
  wire                  inv_seen = u_property.seen_reg;

  wire [     CTR_W-1:0] inv_table_key = u_tx_stream.u_stage.u_ctr_table.g_array.mem_reg[inv_key];
  wire [     CTR_W-1:0] inv_table_watch = u_tx_stream.u_stage.u_ctr_table.g_array.mem_reg[watch_key];

  // Counter read for the stage TLP, before the pending increment and start
  wire [     CTR_W-1:0] inv_read = (inv_forward_valid && (inv_forward_key == inv_key)) ? inv_forward_ctr : inv_rd_data;

  // Next counter of the watched key, with the increment still to be written
  wire                  inv_pending = inv_c_valid && (inv_c_key == watch_key);
  wire [     CTR_W-1:0] inv_next = inv_pending ? inv_c_ctr + 1'b1 : inv_table_watch;
  wire                  inv_spent = inv_pending ? &inv_c_ctr : inv_exhausted[watch_key];

  wire                  inv_offer_watch = inv_offer && (inv_key == watch_key);

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  always @* begin
    if (!rst && !init_reg) begin
      // The read counter of the stage TLP is the table's
      if (inv_b_valid) assert (inv_read == inv_table_key);

      // A start waits only behind an increment, and nothing is offered then
      if (inv_start_wait) assert (!inv_c_valid && !inv_offer);
      if (inv_start_wait && (inv_start_key == watch_key)) assert (!inv_seen);
      if (inv_offer) assert (inv_b_valid);

      // Once the watched pair is taken, every later counter of its key is
      // above it until the counter runs out
      if (inv_seen && !(inv_start_wait && (inv_start_key == watch_key))) begin
        assert (inv_spent || ({{(64 - CTR_W) {1'b0}}, inv_next} > watch_ctr));
      end
      if (inv_seen && inv_offer_watch) begin
        assert ({{(64 - CTR_W) {1'b0}}, inv_offer_ctr} > watch_ctr);
      end
    end
  end
