// ============================================================================
// spk_key_store_chk.sv : key store handshakes, waves and zeroization
// ============================================================================
module spk_key_store_chk #(
    parameter STREAM_N     = 16,
    parameter STREAM_W     = 4,
    parameter KEY_W        = 7,
    parameter LOAD_MAX     = 200,
    parameter GAP_WAIT_MAX = 64
) (
    input logic clk,
    input logic rst,
    input logic link_reset,

    input logic             kw_valid,
    input logic             kw_ready,
    input logic             kw_dir,
    input logic [KEY_W-1:0] kw_key,
    input logic [    255:0] kw_data,
    input logic [     63:0] kw_ctr,
    input logic             kw_busy,
    input logic             kw_refused,

    input logic                kz_valid,
    input logic                kz_all,
    input logic [STREAM_W-1:0] kz_stream,
    input logic                kz_busy,

    input logic [          14:0] rx_ks_rk_rd_en,
    input logic [  15*KEY_W-1:0] rx_ks_rk_rd_key,
    input logic                  rx_ks_h_rd_en,
    input logic [     KEY_W-1:0] rx_ks_h_rd_key,
    input logic                  rx_ks_gap_req,
    input logic                  rx_ks_gap_grant,
    input logic [(1<<KEY_W)-1:0] rx_key_valid,
    input logic                  rx_ctr_set_valid,
    input logic [     KEY_W-1:0] rx_ctr_set_key,
    input logic [          14:0] rx_rk_wr_en,
    input logic [  15*KEY_W-1:0] rx_rk_wr_key,
    input logic [          14:0] rx_rk_wr_zero,
    input logic                  rx_h_wr_en,
    input logic [     KEY_W-1:0] rx_h_wr_key,
    input logic                  rx_h_wr_zero,

    input logic [          14:0] tx_ks_rk_rd_en,
    input logic [  15*KEY_W-1:0] tx_ks_rk_rd_key,
    input logic                  tx_ks_h_rd_en,
    input logic [     KEY_W-1:0] tx_ks_h_rd_key,
    input logic                  tx_ks_gap_req,
    input logic                  tx_ks_gap_grant,
    input logic [(1<<KEY_W)-1:0] tx_key_valid,
    input logic                  tx_hold_valid,
    input logic [     KEY_W-1:0] tx_hold_key,
    input logic                  tx_ctr_set_valid,
    input logic [     KEY_W-1:0] tx_ctr_set_key,
    input logic [          14:0] tx_rk_wr_en,
    input logic [  15*KEY_W-1:0] tx_rk_wr_key,
    input logic [          14:0] tx_rk_wr_zero,
    input logic                  tx_h_wr_en,
    input logic [     KEY_W-1:0] tx_h_wr_key,
    input logic                  tx_h_wr_zero
);

  localparam KEY_N = 1 << KEY_W;
  localparam SLOT_W = KEY_W - STREAM_W;
  localparam STAGE_N = 15;
  localparam ROW_N = STAGE_N + 1;

  // --------------------------------------------------------------------------
  // Options
  // --------------------------------------------------------------------------
  // A unit test may read rows of invalid keys while the store is idle, to see
  // them zeroized. The system never does, so the option is off by default.
  bit diag_reads;
  initial diag_reads = $test$plusargs("ks_diag_reads");

  // --------------------------------------------------------------------------
  // Both directions as arrays
  // --------------------------------------------------------------------------
  logic [        14:0] rd_en    [2];
  logic [15*KEY_W-1:0] rd_key   [2];
  logic                h_rd_en  [2];
  logic [   KEY_W-1:0] h_rd_key [2];
  logic                gap_req  [2];
  logic                gap_grant[2];
  logic [   KEY_N-1:0] key_valid[2];
  logic                ctr_valid[2];
  logic [   KEY_W-1:0] ctr_key  [2];
  logic [        14:0] wr_en    [2];
  logic [15*KEY_W-1:0] wr_key   [2];
  logic [        14:0] wr_zero  [2];
  logic                h_wr_en  [2];
  logic [   KEY_W-1:0] h_wr_key [2];
  logic                h_wr_zero[2];

  always_comb begin
    rd_en[0]     = rx_ks_rk_rd_en;
    rd_en[1]     = tx_ks_rk_rd_en;
    rd_key[0]    = rx_ks_rk_rd_key;
    rd_key[1]    = tx_ks_rk_rd_key;
    h_rd_en[0]   = rx_ks_h_rd_en;
    h_rd_en[1]   = tx_ks_h_rd_en;
    h_rd_key[0]  = rx_ks_h_rd_key;
    h_rd_key[1]  = tx_ks_h_rd_key;
    gap_req[0]   = rx_ks_gap_req;
    gap_req[1]   = tx_ks_gap_req;
    gap_grant[0] = rx_ks_gap_grant;
    gap_grant[1] = tx_ks_gap_grant;
    key_valid[0] = rx_key_valid;
    key_valid[1] = tx_key_valid;
    ctr_valid[0] = rx_ctr_set_valid;
    ctr_valid[1] = tx_ctr_set_valid;
    ctr_key[0]   = rx_ctr_set_key;
    ctr_key[1]   = tx_ctr_set_key;
    wr_en[0]     = rx_rk_wr_en;
    wr_en[1]     = tx_rk_wr_en;
    wr_key[0]    = rx_rk_wr_key;
    wr_key[1]    = tx_rk_wr_key;
    wr_zero[0]   = rx_rk_wr_zero;
    wr_zero[1]   = tx_rk_wr_zero;
    h_wr_en[0]   = rx_h_wr_en;
    h_wr_en[1]   = tx_h_wr_en;
    h_wr_key[0]  = rx_h_wr_key;
    h_wr_key[1]  = tx_h_wr_key;
    h_wr_zero[0] = rx_h_wr_zero;
    h_wr_zero[1] = tx_h_wr_zero;
  end

  // --------------------------------------------------------------------------
  // Requests and scopes
  // --------------------------------------------------------------------------
  // link_reset starts one sweep at its rising edge, and keeps every valid bit
  // clear for as long as it is held
  logic [KEY_N-1:0] zero_scope;
  logic [KEY_N-1:0] clear_scope;
  logic             link_reset_prev;
  logic             kw_bad;
  logic             kw_refuse;
  logic             kw_start;
  logic             idle;

  always_comb begin
    zero_scope  = '0;
    clear_scope = '0;
    for (int key = 0; key < KEY_N; key++) begin
      if (kz_valid && (kz_all || (key >> SLOT_W) == int'(kz_stream))) begin
        zero_scope[key]  = 1'b1;
        clear_scope[key] = 1'b1;
      end
      if (link_reset && !link_reset_prev) zero_scope[key] = 1'b1;
      if (link_reset) clear_scope[key] = 1'b1;
    end
    kw_bad    = kw_key[2:1] == 2'd3 || (int'(kw_key) >> SLOT_W) >= STREAM_N;
    kw_refuse = kz_busy || kz_valid || link_reset || kw_bad;
    kw_start  = kw_valid && kw_ready && !kw_refuse;
    idle      = !kz_busy && !kw_busy;
  end

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------
  // In Verilator 5.052 a $past inside a |=> consequent read one cycle early, so
  // the checker keeps its own copies of the previous cycle.
  logic             kw_wait_prev;
  logic [    351:0] kw_fields_prev;
  logic             kw_take_prev;
  logic             kw_start_prev;
  logic             kw_dir_prev;
  logic [KEY_W-1:0] kw_key_prev;
  logic [KEY_N-1:0] clear_scope_prev;

  always_ff @(posedge clk) begin
    if (rst) begin
      kw_wait_prev    <= 1'b0;
      kw_take_prev    <= 1'b0;
      kw_start_prev   <= 1'b0;
      clear_scope_prev <= '0;
      link_reset_prev <= 1'b0;
    end else begin
      link_reset_prev <= link_reset;
      kw_wait_prev    <= kw_valid && !kw_ready;
      kw_take_prev    <= kw_valid && kw_ready;
      kw_start_prev   <= kw_start;
      clear_scope_prev <= clear_scope;
    end
    kw_fields_prev <= {kw_data, kw_ctr, kw_dir, kw_key[KEY_W-1:0], {(32 - KEY_W - 1) {1'b0}}};
    kw_dir_prev    <= kw_dir;
    kw_key_prev    <= kw_key;
  end

  // --------------------------------------------------------------------------
  // Key write handshake
  // --------------------------------------------------------------------------
  ap_kw_hold :
  assert property (@(posedge clk) disable iff (rst)
    kw_wait_prev |-> kw_valid &&
    kw_fields_prev == {kw_data, kw_ctr, kw_dir, kw_key[KEY_W-1:0], {(32 - KEY_W - 1) {1'b0}}});

  ap_kw_refused :
  assert property (@(posedge clk) disable iff (rst)
    kw_take_prev && !kw_start_prev |-> kw_refused && !kw_busy);

  ap_kw_refused_cause :
  assert property (@(posedge clk) disable iff (rst) kw_refused |-> kw_take_prev);

  ap_kw_start :
  assert property (@(posedge clk) disable iff (rst) kw_start_prev |-> kw_busy && !kw_refused);

  ap_kw_ready :
  assert property (@(posedge clk) disable iff (rst) kw_busy |-> !kw_ready);

  // A transmit load may wait behind an offered message on the same key, so
  // only the cycles in which nothing holds it count toward the limit.
  logic [15:0] load_age;

  always_ff @(posedge clk) begin
    if (rst || !kw_busy) begin
      load_age <= '0;
    end else if (!tx_hold_valid) begin
      load_age <= load_age + 1'b1;
    end
  end

  ap_load_time :
  assert property (@(posedge clk) disable iff (rst) load_age <= LOAD_MAX);

  // --------------------------------------------------------------------------
  // Zeroization requests
  // --------------------------------------------------------------------------
  ap_zero_busy :
  assert property (@(posedge clk) disable iff (rst) kz_valid || (link_reset && !link_reset_prev) |=> kz_busy);

  ap_reset_invalid :
  assert property (@(posedge clk) rst |=> rx_key_valid == '0 && tx_key_valid == '0 && kz_busy);

  // After rst or link_reset no key is valid until the whole sweep is over
  logic sweep_all_reg;

  always_ff @(posedge clk) begin
    if (rst || link_reset) begin
      sweep_all_reg <= 1'b1;
    end else if (!kz_busy) begin
      sweep_all_reg <= 1'b0;
    end
  end

  ap_sweep_all_invalid :
  assert property (@(posedge clk) disable iff (rst)
    sweep_all_reg |-> rx_key_valid == '0 && tx_key_valid == '0);

  // --------------------------------------------------------------------------
  // Row model for zeroize complete
  // --------------------------------------------------------------------------
  // A row must be zero when the key is in an open zeroization scope and its
  // last write was not a zero write. Rows 0-14 are the round keys, 15 the H
  // bank.
  logic [KEY_N-1:0] must_zero     [2][ROW_N];
  logic [KEY_N-1:0] in_scope;
  logic             must_zero_any;

  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      for (int row = 0; row < ROW_N; row++) begin
        logic             write;
        logic             zero;
        logic [KEY_W-1:0] key;
        logic [KEY_N-1:0] next;
        write = (row == STAGE_N) ? h_wr_en[d] : wr_en[d][row];
        zero  = (row == STAGE_N) ? h_wr_zero[d] : wr_zero[d][row];
        key   = (row == STAGE_N) ? h_wr_key[d] : wr_key[d][KEY_W*row+:KEY_W];
        next  = must_zero[d][row];
        if (write) next[key] = !zero && in_scope[key];
        must_zero[d][row] <= rst ? {KEY_N{1'b1}} : (next | zero_scope);
      end
    end
    if (rst) begin
      in_scope <= {KEY_N{1'b1}};
    end else if (!kz_busy) begin
      in_scope <= zero_scope;
    end else begin
      in_scope <= in_scope | zero_scope;
    end
  end

  always_comb begin
    must_zero_any = 1'b0;
    for (int d = 0; d < 2; d++) begin
      for (int row = 0; row < ROW_N; row++) must_zero_any |= |must_zero[d][row];
    end
  end

  ap_zeroize_complete :
  assert property (@(posedge clk) disable iff (rst) !kz_busy |-> !must_zero_any);

  // --------------------------------------------------------------------------
  // Per direction
  // --------------------------------------------------------------------------
  for (genvar d = 0; d < 2; d++) begin : g_dir

    // The receive side starts a TLP before its stream lookup, which drops a
    // TLP whose key is invalid, so only transmit reads are checked. A read of
    // a key whose valid bit has cleared belongs to the held message, which was
    // offered while the key was valid, and only while no wave has reached that
    // key since the offer.
    localparam bit READ_VALID = (d == 1);
    logic hold_now;

    always_comb hold_now = (d == 1) && tx_hold_valid;

    // Idle cycles seen by a message that started k cycles ago
    logic                idle_hist     [STAGE_N];
    logic [   KEY_N-1:0] valid_prev;
    logic                load_end_prev;
    logic [   KEY_W-1:0] load_end_key;
    logic [        13:0] wr_en_prev;
    logic [        13:0] wr_zero_prev;
    logic [14*KEY_W-1:0] wr_key_prev;

    wire [KEY_N-1:0] newly_valid = key_valid[d] & ~valid_prev;

    always_comb begin
      idle_hist[0] = idle && diag_reads;
    end

    always_ff @(posedge clk) begin
      for (int k = 1; k < STAGE_N; k++) begin
        idle_hist[k] <= idle_hist[k-1];
      end
      valid_prev    <= key_valid[d];
      wr_en_prev    <= rst ? 14'd0 : wr_en[d][13:0];
      wr_zero_prev  <= wr_zero[d][13:0];
      wr_key_prev   <= wr_key[d][14*KEY_W-1:0];
      load_end_prev <= wr_en[d][STAGE_N-1] && !wr_zero[d][STAGE_N-1];
      load_end_key  <= wr_key[d][KEY_W*(STAGE_N-1)+:KEY_W];
    end

    // Held message
    // A hold starts in the cycle after the offer, so the offer saw valid_prev.
    // Its key stays clean until a wave of that key starts.
    logic hold_prev;
    logic hold_start;
    logic hold_clean;
    logic hold_clean_reg;

    always_comb begin
      hold_start = hold_now && !hold_prev;
      hold_clean = hold_start ? valid_prev[tx_hold_key] : hold_clean_reg;
    end

    always_ff @(posedge clk) begin
      if (rst) begin
        hold_prev      <= 1'b0;
        hold_clean_reg <= 1'b0;
      end else begin
        hold_prev      <= hold_now && !(h_rd_en[d] && h_rd_key[d] == tx_hold_key);
        hold_clean_reg <= hold_clean && !(h_wr_en[d] && h_wr_key[d] == tx_hold_key);
      end
    end

    // Reads allowed at the start, carried along the round-key stages
    logic read_ok;
    logic first_ok;
    logic ok_hist[STAGE_N];

    always_comb begin
      read_ok = (hold_now && h_rd_key[d] == tx_hold_key) ? hold_clean :
                key_valid[d][h_rd_key[d]];
      first_ok = (hold_now && rd_key[d][KEY_W-1:0] == tx_hold_key) ? hold_clean :
                 key_valid[d][rd_key[d][KEY_W-1:0]];
      ok_hist[0] = first_ok;
    end

    always_ff @(posedge clk) begin
      for (int k = 1; k < STAGE_N; k++) ok_hist[k] <= ok_hist[k-1];
    end

    // Gap handshake
    // A grant is a cycle in which no message starts. One that comes while
    // nothing is requested is left unused.
    ap_grant_gap :
    assert property (@(posedge clk) disable iff (rst) gap_grant[d] |-> !h_rd_en[d]);

    ap_grant_wave :
    assert property (@(posedge clk) disable iff (rst) (gap_grant[d] && gap_req[d]) == h_wr_en[d]);

    ap_req_hold :
    assert property (@(posedge clk) disable iff (rst)
      gap_req[d] && !gap_grant[d] && !kz_valid && !link_reset |=> gap_req[d] || hold_now);

    // No wave rewrites the key of a transmit message that still waits to read it
    ap_hold_no_wave :
    assert property (@(posedge clk) disable iff (rst)
      hold_now && h_wr_en[d] |-> h_wr_key[d] != tx_hold_key);

    ap_grant_wait :
    assert property (@(posedge clk) disable iff (rst)
      gap_req[d] |-> ##[0:GAP_WAIT_MAX] (gap_grant[d] || !gap_req[d]));

    // Waves and reads
    ap_h_no_collision :
    assert property (@(posedge clk) disable iff (rst) !(h_wr_en[d] && h_rd_en[d]));

    ap_h_wave :
    assert property (@(posedge clk) disable iff (rst)
      h_wr_en[d] == wr_en[d][0] && (!h_wr_en[d] ||
      (h_wr_key[d] == wr_key[d][KEY_W-1:0] && h_wr_zero[d] == wr_zero[d][0])));

    ap_h_write_invalid :
    assert property (@(posedge clk) disable iff (rst) h_wr_en[d] |-> !key_valid[d][h_wr_key[d]]);

    ap_h_read_valid :
    assert property (@(posedge clk) disable iff (rst)
      READ_VALID && h_rd_en[d] |-> read_ok || idle_hist[0]);

    for (genvar k = 0; k < STAGE_N; k++) begin : g_stage
      wire [KEY_W-1:0] write_key = wr_key[d][KEY_W*k+:KEY_W];

      ap_no_collision :
      assert property (@(posedge clk) disable iff (rst) !(wr_en[d][k] && rd_en[d][k]));

      ap_write_invalid :
      assert property (@(posedge clk) disable iff (rst) wr_en[d][k] |-> !key_valid[d][write_key]);

      ap_read_valid :
      assert property (@(posedge clk) disable iff (rst)
        READ_VALID && rd_en[d][k] |-> ok_hist[k] || idle_hist[k]);

      if (k > 0) begin : g_follow
        wire [KEY_W-1:0] prior_key = wr_key_prev[KEY_W*(k-1)+:KEY_W];

        ap_wave_follow :
        assert property (@(posedge clk) disable iff (rst)
          wr_en[d][k] == wr_en_prev[k-1] &&
          (!wr_en[d][k] || (write_key == prior_key && wr_zero[d][k] == wr_zero_prev[k-1])));
      end
    end

    // Valid bits rise only after the last row of a load wave
    ap_valid_rise :
    assert property (@(posedge clk) disable iff (rst)
      newly_valid != '0 |-> load_end_prev && newly_valid == (KEY_N'(1) << load_end_key));

    ap_ctr_set :
    assert property (@(posedge clk) disable iff (rst)
      ctr_valid[d] == (newly_valid != '0) && (!ctr_valid[d] || newly_valid[ctr_key[d]]));

    ap_zero_clears :
    assert property (@(posedge clk) disable iff (rst) (key_valid[d] & clear_scope_prev) == '0);

    ap_load_clears :
    assert property (@(posedge clk) disable iff (rst)
      kw_start_prev && kw_dir_prev == d |-> !key_valid[d][kw_key_prev]);

    for (genvar key = 0; key < KEY_N; key++) begin : g_key
      if (((key >> 1) & 3) == 3) begin : g_unused
        ap_unused_sub :
        assert property (@(posedge clk) disable iff (rst) !key_valid[d][key]);
      end
    end

    // Coverage of the cases the test must reach
    cp_load_wave :
    cover property (@(posedge clk) disable iff (rst) h_wr_en[d] && !h_wr_zero[d]);

    cp_back_to_back :
    cover property (@(posedge clk) disable iff (rst) gap_grant[d] ##1 gap_grant[d]);

    // A wave starts while a message on the same key still reads older rows
    logic overlap;

    always_comb begin
      overlap = 1'b0;
      for (int k = 1; k < STAGE_N; k++) begin
        if (rd_en[d][k] && rd_key[d][KEY_W*k+:KEY_W] == wr_key[d][KEY_W-1:0]) overlap = 1'b1;
      end
    end

    cp_wave_overlap :
    cover property (@(posedge clk) disable iff (rst) wr_en[d][0] && overlap);

    cp_zero_overlap :
    cover property (@(posedge clk) disable iff (rst) wr_en[d][0] && wr_zero[d][0] && overlap);

    // A transmit message that waits on a key whose load or zeroization started
    cp_hold_invalid :
    cover property (@(posedge clk) disable iff (rst)
      hold_now && !key_valid[d][tx_hold_key]);
  end

endmodule

bind spk_key_store spk_key_store_chk #(
    .STREAM_N(STREAM_N),
    .STREAM_W(STREAM_W),
    .KEY_W   (KEY_W)
) u_chk (.*);
