// ============================================================================
// spk_rx_stream_busy.v : per-function count of held receive requests
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_busy #(
    parameter SEG_N  = `SPK_SEG_N,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W
) (
    input wire clk,
    input wire flush,

    // requests entering
    input wire [       SEG_N-1:0] inc_valid,
    input wire [SEG_N*FUNC_W-1:0] inc_func,

    // requests retired at the verdict or leaving a buffer
    input wire              vd_dec_valid,
    input wire [FUNC_W-1:0] vd_dec_func,
    input wire              vd_dec2_valid,
    input wire [FUNC_W-1:0] vd_dec2_func,
    input wire              ph_pop,
    input wire              ph_skip,
    input wire [FUNC_W-1:0] ph_func,
    input wire              np_pop,
    input wire [FUNC_W-1:0] np_func,

    output wire [FUNC_N-1:0] rxs_rx_busy
);

  // --------------------------------------------------------------------------
  // Requests held per function
  // --------------------------------------------------------------------------
  reg [6:0] busy_cnt_reg[0:FUNC_N-1];
  integer f, g;

  always @(posedge clk) begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      if (flush) begin
        busy_cnt_reg[f] <= 7'd0;
      end else begin : count
        reg [6:0] up;
        reg [6:0] down;
        up   = 7'd0;
        down = 7'd0;
        for (g = 0; g < SEG_N; g = g + 1) begin
          if (inc_valid[g] && inc_func[g*FUNC_W+:FUNC_W] == f[FUNC_W-1:0]) up = up + 1'b1;
        end
        if (vd_dec_valid && vd_dec_func == f[FUNC_W-1:0]) down = down + 1'b1;
        if (vd_dec2_valid && vd_dec2_func == f[FUNC_W-1:0]) down = down + 1'b1;
        if (ph_pop && !ph_skip && ph_func == f[FUNC_W-1:0]) down = down + 1'b1;
        if (np_pop && np_func == f[FUNC_W-1:0]) down = down + 1'b1;
        busy_cnt_reg[f] <= busy_cnt_reg[f] + up - down;
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < FUNC_N; b = b + 1) begin : g_busy
      assign rxs_rx_busy[b] = busy_cnt_reg[b] != 7'd0;
    end
  endgenerate

endmodule
