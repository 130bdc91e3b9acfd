// ============================================================================
// spk_key_store.v : round keys and hash powers of both directions
// ============================================================================
`include "spk_defs.vh"

module spk_key_store #(
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter CTR_W    = `SPK_CTR_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // key write from firmware
    input  wire             kw_valid,
    output wire             kw_ready,
    input  wire             kw_dir,
    input  wire [KEY_W-1:0] kw_key,
    input  wire [    255:0] kw_data,
    // The proof build keeps only the low CTR_W counter bits
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     63:0] kw_ctr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire             kw_busy,
    output wire             kw_refused,

    // zeroization command and teardown
    input  wire                kz_valid,
    input  wire                kz_all,
    input  wire [STREAM_W-1:0] kz_stream,
    output wire                kz_busy,

    // receive datapath
    input  wire [          14:0] rx_ks_rk_rd_en,
    input  wire [  15*KEY_W-1:0] rx_ks_rk_rd_key,
    output wire [    15*128-1:0] rx_ks_rk_rd_data,
    input  wire                  rx_ks_h_rd_en,
    input  wire [     KEY_W-1:0] rx_ks_h_rd_key,
    output wire [     8*128-1:0] rx_ks_h_rd_data,
    output wire                  rx_ks_gap_req,
    input  wire                  rx_ks_gap_grant,
    output wire [(1<<KEY_W)-1:0] rx_key_valid,
    output wire                  rx_ctr_set_valid,
    output wire [     KEY_W-1:0] rx_ctr_set_key,
    output wire [     CTR_W-1:0] rx_ctr_set_value,

    // transmit datapath
    input  wire [          14:0] tx_ks_rk_rd_en,
    input  wire [  15*KEY_W-1:0] tx_ks_rk_rd_key,
    output wire [    15*128-1:0] tx_ks_rk_rd_data,
    input  wire                  tx_ks_h_rd_en,
    input  wire [     KEY_W-1:0] tx_ks_h_rd_key,
    output wire [     8*128-1:0] tx_ks_h_rd_data,
    output wire                  tx_ks_gap_req,
    input  wire                  tx_ks_gap_grant,
    output wire [(1<<KEY_W)-1:0] tx_key_valid,
    input  wire                  tx_hold_valid,
    input  wire [     KEY_W-1:0] tx_hold_key,
    output wire                  tx_ctr_set_valid,
    output wire [     KEY_W-1:0] tx_ctr_set_key,
    output wire [     CTR_W-1:0] tx_ctr_set_value
);

  localparam SLOT_W = KEY_W - STREAM_W;
  localparam [1:0] SUB_UNUSED = 2'd3;

  // --------------------------------------------------------------------------
  // Zeroization requests
  // --------------------------------------------------------------------------
  // Teardown covers every key slot of the stream, both directions. link_reset
  // sweeps once from its rising edge, because the sweep must end within its
  // bound however long the reset is held. Key writes are refused for the
  // whole hold, so no key can become valid again behind the sweep.
  reg                link_reset_reg;
  reg [STREAM_N-1:0] zero_req;

  wire               link_reset_start = link_reset && !link_reset_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_reset_reg <= 1'b0;
    end else begin
      link_reset_reg <= link_reset;
    end
  end

  always @(*) begin
    zero_req = {STREAM_N{1'b0}};
    if (kz_valid) begin
      if (kz_all) begin
        zero_req = {STREAM_N{1'b1}};
      end else begin
        zero_req[kz_stream] = 1'b1;
      end
    end
    if (link_reset_start) begin
      zero_req = {STREAM_N{1'b1}};
    end
  end

  // --------------------------------------------------------------------------
  // Key write
  // --------------------------------------------------------------------------
  // Refused while any zeroization is pending or starts in the same cycle,
  // and for sub-stream 3 or a stream beyond the build.
  wire rx_zero_busy;
  wire tx_zero_busy;
  wire load_busy;
  wire [STREAM_W-1:0] kw_stream = kw_key[KEY_W-1:SLOT_W];
  wire kw_bad_target = (kw_key[2:1] == SUB_UNUSED) || ({1'b0, kw_stream} >= STREAM_N);
  wire kw_take = kw_valid && kw_ready;
  wire kw_refuse = kz_busy || kz_valid || link_reset || kw_bad_target;
  wire load_start = kw_take && !kw_refuse;
  reg refused_reg;

  assign kw_ready = !load_busy;
  assign kw_busy  = load_busy;
  assign kz_busy  = rx_zero_busy || tx_zero_busy;

  always @(posedge clk) begin
    if (rst) begin
      refused_reg <= 1'b0;
    end else begin
      refused_reg <= kw_take && kw_refuse;
    end
  end

  assign kw_refused = refused_reg;

  // --------------------------------------------------------------------------
  // Load engine
  // --------------------------------------------------------------------------
  wire                load_req;
  wire                load_dir;
  wire [   KEY_W-1:0] load_key;
  wire [   CTR_W-1:0] load_ctr;
  wire [      1919:0] load_rk;
  wire [      1023:0] load_h;
  wire                rx_load_grant;
  wire                tx_load_grant;
  wire [STREAM_W-1:0] load_stream = load_key[KEY_W-1:SLOT_W];

  spk_key_load #(
      .KEY_W(KEY_W),
      .CTR_W(CTR_W)
  ) u_load (
      .clk       (clk),
      .rst       (rst),
      .start     (load_start),
      .start_dir (kw_dir),
      .start_key (kw_key),
      .start_data(kw_data),
      .start_ctr (kw_ctr[CTR_W-1:0]),
      .abort     (zero_req[load_stream]),
      .busy      (load_busy),
      .wave_req  (load_req),
      .wave_grant(rx_load_grant || tx_load_grant),
      .load_dir  (load_dir),
      .load_key  (load_key),
      .load_ctr  (load_ctr),
      .load_rk   (load_rk),
      .load_h    (load_h)
  );

  // --------------------------------------------------------------------------
  // Per-direction banks
  // --------------------------------------------------------------------------
  // Row writes are observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        14:0] rx_rk_wr_en;
  wire [15*KEY_W-1:0] rx_rk_wr_key;
  wire [        14:0] rx_rk_wr_zero;
  wire                rx_h_wr_en;
  wire [   KEY_W-1:0] rx_h_wr_key;
  wire                rx_h_wr_zero;
  wire [        14:0] tx_rk_wr_en;
  wire [15*KEY_W-1:0] tx_rk_wr_key;
  wire [        14:0] tx_rk_wr_zero;
  wire                tx_h_wr_en;
  wire [   KEY_W-1:0] tx_h_wr_key;
  wire                tx_h_wr_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_key_bank #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .CTR_W   (CTR_W)
  ) u_rx_bank (
      .clk           (clk),
      .rst           (rst),
      .load_clear    (load_start && !kw_dir),
      .load_clear_key(kw_key),
      .load_req      (load_req && !load_dir),
      .load_grant    (rx_load_grant),
      .load_key      (load_key),
      .load_ctr      (load_ctr),
      .load_rk       (load_rk),
      .load_h        (load_h),
      .zero_req      (zero_req),
      .zero_busy     (rx_zero_busy),
      .hold_valid    (1'b0),
      .hold_key      ({KEY_W{1'b0}}),
      .rk_rd_en      (rx_ks_rk_rd_en),
      .rk_rd_key     (rx_ks_rk_rd_key),
      .rk_rd_data    (rx_ks_rk_rd_data),
      .h_rd_en       (rx_ks_h_rd_en),
      .h_rd_key      (rx_ks_h_rd_key),
      .h_rd_data     (rx_ks_h_rd_data),
      .gap_req       (rx_ks_gap_req),
      .gap_grant     (rx_ks_gap_grant),
      .key_valid     (rx_key_valid),
      .ctr_set_valid (rx_ctr_set_valid),
      .ctr_set_key   (rx_ctr_set_key),
      .ctr_set_value (rx_ctr_set_value),
      .rk_wr_en      (rx_rk_wr_en),
      .rk_wr_key     (rx_rk_wr_key),
      .rk_wr_zero    (rx_rk_wr_zero),
      .h_wr_en       (rx_h_wr_en),
      .h_wr_key      (rx_h_wr_key),
      .h_wr_zero     (rx_h_wr_zero)
  );

  spk_key_bank #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .CTR_W   (CTR_W)
  ) u_tx_bank (
      .clk           (clk),
      .rst           (rst),
      .load_clear    (load_start && kw_dir),
      .load_clear_key(kw_key),
      .load_req      (load_req && load_dir),
      .load_grant    (tx_load_grant),
      .load_key      (load_key),
      .load_ctr      (load_ctr),
      .load_rk       (load_rk),
      .load_h        (load_h),
      .zero_req      (zero_req),
      .zero_busy     (tx_zero_busy),
      .hold_valid    (tx_hold_valid),
      .hold_key      (tx_hold_key),
      .rk_rd_en      (tx_ks_rk_rd_en),
      .rk_rd_key     (tx_ks_rk_rd_key),
      .rk_rd_data    (tx_ks_rk_rd_data),
      .h_rd_en       (tx_ks_h_rd_en),
      .h_rd_key      (tx_ks_h_rd_key),
      .h_rd_data     (tx_ks_h_rd_data),
      .gap_req       (tx_ks_gap_req),
      .gap_grant     (tx_ks_gap_grant),
      .key_valid     (tx_key_valid),
      .ctr_set_valid (tx_ctr_set_valid),
      .ctr_set_key   (tx_ctr_set_key),
      .ctr_set_value (tx_ctr_set_value),
      .rk_wr_en      (tx_rk_wr_en),
      .rk_wr_key     (tx_rk_wr_key),
      .rk_wr_zero    (tx_rk_wr_zero),
      .h_wr_en       (tx_h_wr_en),
      .h_wr_key      (tx_h_wr_key),
      .h_wr_zero     (tx_h_wr_zero)
  );

endmodule
