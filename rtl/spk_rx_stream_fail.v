// ============================================================================
// spk_rx_stream_fail.v : receive stream failure report
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_fail #(
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W
) (
    input wire clk,
    input wire flush,

    // stream state
    input  wire [STREAM_N-1:0] stream_active,
    input  wire [STREAM_N-1:0] stream_failed,
    output wire [STREAM_N-1:0] lk_failed,

    // lookup and tag failures
    input wire                    lk_evt_valid,
    input wire [    STREAM_W-1:0] lk_evt_stream,
    input wire [`SPK_SFAIL_W-1:0] lk_evt_cause,
    input wire                    vd_evt_valid,
    input wire [    STREAM_W-1:0] vd_evt_stream,
    input wire [`SPK_SFAIL_W-1:0] vd_evt_cause,

    // report to the interface state machine
    output wire                    rx_sfail_valid,
    output wire [    STREAM_W-1:0] rx_sfail_stream,
    output wire [`SPK_SFAIL_W-1:0] rx_sfail_cause
);

  integer f;

  // --------------------------------------------------------------------------
  // First failure per stream
  // --------------------------------------------------------------------------
  // The first failure of an active stream is reported once. Later TLPs of it
  // fail the lookup until the stream is torn down.
  reg [STREAM_N-1:0] lk_failed_reg;
  reg [STREAM_N-1:0] sf_pend_reg;
  reg [`SPK_SFAIL_W-1:0] sf_cause_reg[0:STREAM_N-1];
  reg sf_valid_reg;
  reg [STREAM_W-1:0] sf_stream_reg;
  reg [`SPK_SFAIL_W-1:0] sf_out_cause_reg;
  reg sf_sel_valid;
  reg [STREAM_W-1:0] sf_sel;

  always @* begin
    sf_sel_valid = 1'b0;
    sf_sel = {STREAM_W{1'b0}};
    for (f = STREAM_N - 1; f >= 0; f = f - 1) begin
      if (sf_pend_reg[f]) begin
        sf_sel_valid = 1'b1;
        sf_sel = f[STREAM_W-1:0];
      end
    end
  end

  wire lk_new = lk_evt_valid && stream_active[lk_evt_stream] && !stream_failed[lk_evt_stream] &&
      !lk_failed_reg[lk_evt_stream];
  wire vd_new = vd_evt_valid && stream_active[vd_evt_stream] &&
      !stream_failed[vd_evt_stream] && !lk_failed_reg[vd_evt_stream] &&
      !(lk_new && lk_evt_stream == vd_evt_stream);

  always @(posedge clk) begin
    if (flush) begin
      lk_failed_reg <= {STREAM_N{1'b0}};
      sf_pend_reg   <= {STREAM_N{1'b0}};
      sf_valid_reg  <= 1'b0;
    end else begin
      sf_valid_reg <= sf_sel_valid;
      for (f = 0; f < STREAM_N; f = f + 1) begin
        if (!stream_active[f]) begin
          lk_failed_reg[f] <= 1'b0;
          sf_pend_reg[f]   <= 1'b0;
        end
      end
      if (sf_sel_valid) sf_pend_reg[sf_sel] <= 1'b0;
      if (lk_new) begin
        lk_failed_reg[lk_evt_stream] <= 1'b1;
        sf_pend_reg[lk_evt_stream]   <= 1'b1;
      end
      if (vd_new) begin
        lk_failed_reg[vd_evt_stream] <= 1'b1;
        sf_pend_reg[vd_evt_stream]   <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (lk_new) sf_cause_reg[lk_evt_stream] <= lk_evt_cause;
    if (vd_new) sf_cause_reg[vd_evt_stream] <= vd_evt_cause;
    sf_stream_reg <= sf_sel;
    sf_out_cause_reg <= sf_cause_reg[sf_sel];
  end

  assign rx_sfail_valid  = sf_valid_reg;
  assign rx_sfail_stream = sf_stream_reg;
  assign rx_sfail_cause  = sf_out_cause_reg;
  assign lk_failed       = lk_failed_reg;

endmodule
