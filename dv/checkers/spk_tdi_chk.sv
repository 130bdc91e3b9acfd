// ============================================================================
// spk_tdi_chk.sv : assertions bound to the interface state machines
// ============================================================================
`include "spk_defs.vh"

module spk_tdi_chk #(
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        link_reset,
    input wire                        cmd_valid,
    input wire                        cmd_busy,
    input wire                        cmd_done,
    input wire                        snap_req_valid,
    input wire                        snap_req_ready,
    input wire                        flr_reset_valid,
    input wire                        flr_reset_ready,
    input wire [          FUNC_W-1:0] flr_reset_func,
    input wire [          FUNC_N-1:0] flr_pend,
    input wire [          FUNC_N-1:0] flr_written,
    input wire [          FUNC_N-1:0] scrub_req,
    input wire [          FUNC_N-1:0] scrub_ack,
    input wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_dma_block,
    input wire [          FUNC_N-1:0] if_rx_block,
    input wire [          FUNC_N-1:0] if_rx_hold,
    input wire [          FUNC_N-1:0] if_quiescent,
    input wire [          FUNC_N-1:0] scrub_clear,
    input wire [          FUNC_N-1:0] msix_take
);

  // --------------------------------------------------------------------------
  // Command and request handshakes
  // --------------------------------------------------------------------------
  a_cmd_single :
  assert property (@(posedge clk) disable iff (rst) cmd_valid |-> !cmd_busy);

  a_cmd_done_busy :
  assert property (@(posedge clk) disable iff (rst) cmd_done |-> !cmd_busy);

  a_snap_done :
  assert property (@(posedge clk) disable iff (rst) snap_req_valid && snap_req_ready |=> ##1 cmd_done);

  a_snap_wait :
  assert property (@(posedge clk) disable iff (rst)
    snap_req_valid && !snap_req_ready |=> snap_req_valid);

  a_scrub_reset :
  assert property (@(posedge clk) rst |-> scrub_req == '0);

  a_flr_hold :
  assert property (@(posedge clk) disable iff (rst)
    flr_reset_valid && !flr_reset_ready |=> flr_reset_valid);

  // A reset is requested only after the write that started it was applied
  logic flr_reset_q;
  always @(posedge clk) flr_reset_q <= flr_reset_valid;

  a_flr_after_write :
  assert property (@(posedge clk) disable iff (rst)
    flr_reset_valid && !flr_reset_q |-> flr_written[flr_reset_func]);

  // --------------------------------------------------------------------------
  // PF reset
  // --------------------------------------------------------------------------
  logic [FUNC_N-1:0] vf_locked;
  always_comb begin
    vf_locked[0] = 1'b0;
    for (int f = 1; f < FUNC_N; f++) begin
      vf_locked[f] = if_state[f*`SPK_IF_W+:`SPK_IF_W] == `SPK_IF_LOCKED ||
          if_state[f*`SPK_IF_W+:`SPK_IF_W] == `SPK_IF_RUN;
    end
  end

  a_pf_reset_no_vf_locked :
  assert property (@(posedge clk) disable iff (rst) flr_pend[0] |-> vf_locked == '0);

  // --------------------------------------------------------------------------
  // Per function
  // --------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < FUNC_N; g++) begin : g_func
      wire [`SPK_IF_W-1:0] state = if_state[g*`SPK_IF_W+:`SPK_IF_W];

      a_locked_bound :
      assert property (@(posedge clk) disable iff (rst)
        (state == `SPK_IF_LOCKED || state == `SPK_IF_RUN) |-> if_bound[g]);

      a_error_fenced :
      assert property (@(posedge clk) disable iff (rst) state == `SPK_IF_ERROR |-> if_fence[g]);

      a_fence_blocks :
      assert property (@(posedge clk) disable iff (rst)
        if_fence[g] |-> if_rx_block[g] && if_dma_block[g]);

      a_locked_no_dma :
      assert property (@(posedge clk) disable iff (rst)
        state == `SPK_IF_LOCKED |-> if_dma_block[g]);

      // Previous-cycle copies are kept in flops because sampled-value
      // functions on generate-local nets are not reliable in the simulator.
      logic [`SPK_IF_W-1:0] state_q;
      logic                 quiet_q;
      logic                 scrub_q;
      // They take reset values with rst, so the state change that rst
      // itself makes is not taken for an UNLOCK in the cycle after it.
      always @(posedge clk) begin
        if (rst) begin
          state_q <= `SPK_IF_UNLOCKED;
          quiet_q <= 1'b1;
          scrub_q <= 1'b0;
        end else begin
          state_q <= state;
          quiet_q <= if_quiescent[g];
          scrub_q <= scrub_req[g];
        end
      end

      // The request follows a settled purge with both AXI ports idle and
      // both blocks up, which may have lapsed in the cycle before the rise,
      // so it is taken from any cycle since the fence rose.
      logic settled_reg;
      always @(posedge clk) begin
        if (rst || !if_fence[g]) settled_reg <= 1'b0;
        else if (scrub_clear[g] && if_rx_block[g] && if_dma_block[g]) settled_reg <= 1'b1;
      end

      // Cycles in a row with the fence up, the acknowledge low and nothing
      // that the scrub waits for, and whether a request has been raised
      // since the fence rose
      logic [2:0] clear_count;
      logic       scrub_seen;
      always @(posedge clk) begin
        if (rst || !if_fence[g]) begin
          clear_count <= '0;
          scrub_seen  <= 1'b0;
        end else begin
          if (!(scrub_clear[g] && if_rx_block[g] && if_dma_block[g] && !scrub_ack[g]))
            clear_count <= '0;
          else if (clear_count != 3'd7) clear_count <= clear_count + 3'd1;
          if (scrub_req[g]) scrub_seen <= 1'b1;
        end
      end

      // four-phase scrub
      a_scrub_rise :
      assert property (@(posedge clk) disable iff (rst)
        scrub_req[g] && !scrub_q |-> if_fence[g] && settled_reg);

      // Orphaned read tags and queued TLPs do not delay the request
      a_scrub_due :
      assert property (@(posedge clk) disable iff (rst)
        clear_count >= 3'd5 |-> scrub_seen);

      a_scrub_hold :
      assert property (@(posedge clk) disable iff (rst)
        scrub_req[g] && !scrub_ack[g] |=> scrub_req[g]);

      a_scrub_release :
      assert property (@(posedge clk) disable iff (rst)
        scrub_req[g] && scrub_ack[g] |=> !scrub_req[g]);

      a_unlock_quiet :
      assert property (@(posedge clk) disable iff (rst)
        state != state_q && state == `SPK_IF_UNLOCKED && state_q != `SPK_IF_UNLOCKED |-> quiet_q);

      a_lock_quiet :
      assert property (@(posedge clk) disable iff (rst)
        state != state_q && state == `SPK_IF_LOCKED |-> quiet_q);

      // receive hold
      logic hold_q;
      logic hold_qq;
      logic link_q;
      logic link_qq;
      always @(posedge clk) begin
        if (rst) begin
          hold_q  <= 1'b0;
          hold_qq <= 1'b0;
          link_q  <= 1'b0;
          link_qq <= 1'b0;
        end else begin
          hold_q  <= if_rx_hold[g];
          hold_qq <= hold_q;
          link_q  <= link_reset;
          link_qq <= link_q;
        end
      end

      a_hold_short :
      assert property (@(posedge clk) disable iff (rst) !(if_rx_hold[g] && hold_q && hold_qq));

      // The hold rises only for a decision that will be made, which an
      // s_msix request, or for the PF a DOE interrupt, can still spoil
      a_hold_certain :
      assert property (@(posedge clk) disable iff (rst)
        if_rx_hold[g] && !hold_q |-> if_quiescent[g] || msix_take[g] || g == 0);

      // Only LOCK enters CONFIG_LOCKED, and only STOP and UNLOCK return to
      // CONFIG_UNLOCKED, so these changes are the commands' own. A link
      // reset in the decision cycle drops the hold a cycle early.
      wire cmd_change = state != state_q &&
          (state == `SPK_IF_LOCKED || state == `SPK_IF_UNLOCKED);

      a_cmd_held :
      assert property (@(posedge clk) disable iff (rst)
        cmd_change |-> hold_qq && (hold_q || link_qq));
    end
  endgenerate

endmodule

bind spk_tdi spk_tdi_chk #(
    .FUNC_N(FUNC_N),
    .FUNC_W(FUNC_W)
) u_spk_tdi_chk (
    .clk            (clk),
    .rst            (rst),
    .link_reset     (link_reset),
    .cmd_valid      (cmd_valid),
    .cmd_busy       (cmd_busy),
    .cmd_done       (cmd_done),
    .snap_req_valid (snap_req_valid),
    .snap_req_ready (snap_req_ready),
    .flr_reset_valid(flr_reset_valid),
    .flr_reset_ready(flr_reset_ready),
    .flr_reset_func (flr_reset_func),
    .flr_pend       (u_func.flr_pend_reg),
    .flr_written    (u_func.flr_written_reg),
    .scrub_req      (scrub_req),
    .scrub_ack      (scrub_ack),
    .if_state       (if_state),
    .if_bound       (if_bound),
    .if_fence       (if_fence),
    .if_dma_block   (if_dma_block),
    .if_rx_block    (if_rx_block),
    .if_rx_hold     (if_rx_hold),
    .if_quiescent   (if_quiescent),
    .scrub_clear    (scrub_clear),
    .msix_take      (msix_take)
);
