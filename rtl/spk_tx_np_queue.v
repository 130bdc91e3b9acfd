// ============================================================================
// spk_tx_np_queue.v : transmit queue of read requests
// ============================================================================
module spk_tx_np_queue #(
    parameter FUNC_N    = 64,
    parameter FUNC_W    = 6,
    parameter STREAM_W  = 4,
    parameter HDR_DEPTH = 16,
    parameter SEQ_W     = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    // binding recorded at enqueue
    input  wire [         FUNC_N-1:0] if_bound,
    input  wire [FUNC_N*STREAM_W-1:0] if_stream,
    input  wire [          SEQ_W-1:0] seq,
    // source
    input  wire                       s_valid,
    output wire                       s_ready,
    input  wire [         FUNC_W-1:0] s_func,
    input  wire [              127:0] s_hdr,
    input  wire                       s_h4,
    input  wire                       s_tag_report,
    // enqueue event
    output wire                       acc_valid,
    output wire [         FUNC_W-1:0] acc_func,
    // head entry
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [         FUNC_W-1:0] m_func,
    output wire [              127:0] m_hdr,
    output wire                       m_h4,
    output wire                       m_tag_report,
    output wire                       m_bound,
    output wire [       STREAM_W-1:0] m_stream,
    output wire [          SEQ_W-1:0] m_seq
);

  localparam REC_W = FUNC_W + 131 + STREAM_W;
  localparam ENT_W = REC_W + SEQ_W;
  localparam HDR_AW = $clog2(HDR_DEPTH);

  // --------------------------------------------------------------------------
  // Entry FIFO
  // --------------------------------------------------------------------------
  wire             hdr_s_ready;
  wire             accept = s_valid && hdr_s_ready && !rst;
  wire [ENT_W-1:0] head_ent;
  // The count is observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ HDR_AW:0] hdr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [REC_W-1:0] rec = {
    if_stream[s_func*STREAM_W+:STREAM_W], if_bound[s_func], s_tag_report, s_h4, s_hdr, s_func
  };

  spk_tx_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(accept),
      .s_ready(hdr_s_ready),
      .s_data ({seq, rec}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (head_ent),
      .count  (hdr_count)
  );

  assign s_ready   = accept;
  assign acc_valid = accept;
  assign acc_func  = s_func;

  assign m_func       = head_ent[0+:FUNC_W];
  assign m_hdr        = head_ent[FUNC_W+:128];
  assign m_h4         = head_ent[FUNC_W+128];
  assign m_tag_report = head_ent[FUNC_W+129];
  assign m_bound      = head_ent[FUNC_W+130];
  assign m_stream     = head_ent[FUNC_W+131+:STREAM_W];
  assign m_seq        = head_ent[REC_W+:SEQ_W];

endmodule
