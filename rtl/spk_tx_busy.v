// ============================================================================
// spk_tx_busy.v : per-function count of queued transmit TLPs
// ============================================================================
`include "spk_defs.vh"

module spk_tx_busy #(
    parameter SEG_N  = `SPK_SEG_N,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W
) (
    input wire clk,
    input wire rst,

    // TLPs accepted into the queues
    input wire              p_acc_valid,
    input wire [FUNC_W-1:0] p_acc_func,
    input wire              np_acc_valid,
    input wire [FUNC_W-1:0] np_acc_func,
    input wire              cpl_acc_valid,
    input wire [FUNC_W-1:0] cpl_acc_func,
    input wire              cpl_acc_cfg,

    // TLPs dropped or sent
    input wire                    drop_valid,
    input wire [      FUNC_W-1:0] drop_func,
    input wire                    drop_cfg,
    input wire [       SEG_N-1:0] exit_valid,
    input wire [SEG_N*FUNC_W-1:0] exit_func,
    input wire [       SEG_N-1:0] exit_cfg,

    output wire [FUNC_N-1:0] txq_busy
);

  localparam BUSY_W = 8;

  genvar g;

  reg [BUSY_W-1:0] busy_count_reg[0:FUNC_N-1];

  // Completions of configuration requests are not counted, because their
  // handling does not depend on the interface state.
  wire cpl_counted = cpl_acc_valid && !cpl_acc_cfg;
  wire drop_counted = drop_valid && !drop_cfg;
  wire [SEG_N-1:0] exit_counted = exit_valid & ~exit_cfg;

  generate
    for (g = 0; g < FUNC_N; g = g + 1) begin : g_count
      wire [FUNC_W-1:0] func = g[FUNC_W-1:0];
      wire [       2:0] add = {2'd0, p_acc_valid && (p_acc_func == func)} +
                              {2'd0, np_acc_valid && (np_acc_func == func)} +
                              {2'd0, cpl_counted && (cpl_acc_func == func)};
      wire [       2:0] sub = {2'd0, drop_counted && (drop_func == func)} +
                              {2'd0, exit_counted[0] && (exit_func[0+:FUNC_W] == func)} +
                              {2'd0, (SEG_N > 1) && exit_counted[SEG_N-1] &&
                                     (exit_func[(SEG_N-1)*FUNC_W+:FUNC_W] == func)};

      always @(posedge clk) begin
        if (rst) begin
          busy_count_reg[g] <= {BUSY_W{1'b0}};
        end else begin
          busy_count_reg[g] <= busy_count_reg[g] + {{(BUSY_W - 3) {1'b0}}, add} -
              {{(BUSY_W - 3) {1'b0}}, sub};
        end
      end
    end
  endgenerate

  generate
    for (g = 0; g < FUNC_N; g = g + 1) begin : g_busy
      assign txq_busy[g] = (busy_count_reg[g] != {BUSY_W{1'b0}});
    end
  endgenerate

endmodule
