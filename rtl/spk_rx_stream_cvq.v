// ============================================================================
// spk_rx_stream_cvq.v : completion verdicts in order, one per cycle
// ============================================================================
module spk_rx_stream_cvq #(
    parameter TAG_W = 7,
    parameter DEPTH = 64
) (
    input wire clk,
    input wire rst,

    // verdicts of the two records of a verdict entry, first before second
    input wire             first_valid,
    input wire [TAG_W-1:0] first_tag,
    input wire             first_ok,
    input wire [     15:0] first_pseq,
    input wire             first_relaxed,
    input wire             second_valid,
    input wire [TAG_W-1:0] second_tag,
    input wire             second_ok,
    input wire [     15:0] second_pseq,
    input wire             second_relaxed,

    // verdicts to the DMA unit
    output wire             cv_valid,
    output wire [TAG_W-1:0] cv_tag,
    output wire             cv_ok,
    output wire             cv_fail,
    output wire [     15:0] cv_pseq,
    output wire             cv_relaxed
);

  localparam CV_W = TAG_W + 18;

  wire [CV_W-1:0] first = {first_relaxed, first_pseq, first_ok, first_tag};
  wire [CV_W-1:0] second = {second_relaxed, second_pseq, second_ok, second_tag};

  // --------------------------------------------------------------------------
  // Waiting verdicts
  // --------------------------------------------------------------------------
  // A verdict goes straight out when nothing waits, so the queue adds no
  // cycle to the release. Later verdicts queue behind a waiting one. The
  // head and empty flag come from registers, so the output is chosen between
  // registers and the array read stays off the path into the DMA unit.
  wire            wait_empty;
  wire [CV_W-1:0] wait_head;
  // Sized by the read tags, so the full flag is only watched by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire            wait_full;
  /* verilator lint_on UNUSEDSIGNAL */

  wire            push_first = first_valid && !wait_empty;
  wire            push_second = second_valid && (first_valid || !wait_empty);

  spk_rx_stream_fifo2 #(
      .WIDTH   (CV_W),
      .DEPTH   (DEPTH),
      .HEAD_REG(1)
  ) u_wait (
      .clk       (clk),
      .rst       (rst),
      .push      (push_first),
      .push_data (first),
      .push2     (push_second),
      .push2_data(second),
      .pop       (!wait_empty),
      .head      (wait_head),
      .empty     (wait_empty),
      .full      (wait_full)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  wire [CV_W-1:0] out = !wait_empty ? wait_head : (first_valid ? first : second);
  wire out_valid = !wait_empty || first_valid || second_valid;

  assign cv_valid   = out_valid;
  assign cv_tag     = out[TAG_W-1:0];
  assign cv_ok      = out_valid && out[TAG_W];
  assign cv_fail    = out_valid && !out[TAG_W];
  assign cv_pseq    = out[TAG_W+1+:16];
  assign cv_relaxed = out[TAG_W+17];

endmodule
