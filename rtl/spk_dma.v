// ============================================================================
// spk_dma.v : DMA unit, AXI slave to memory requests
// ============================================================================
`include "spk_defs.vh"

module spk_dma #(
    parameter DATA_W      = `SPK_DATA_W,
    parameter FUNC_N      = `SPK_FUNC_N,
    parameter FUNC_W      = `SPK_FUNC_W,
    // verilator lint_off UNUSEDPARAM
    // Stream count is part of the common parameter set; only its width is used.
    parameter STREAM_N    = `SPK_STREAM_N,
    // verilator lint_on UNUSEDPARAM
    parameter STREAM_W    = `SPK_STREAM_W,
    parameter TAG_N       = `SPK_TAG_N,
    parameter TAG_W       = `SPK_TAG_W,
    parameter LANES       = `SPK_LANES,
    parameter CPL_TIMEOUT = 65536
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // AXI write address, data and response
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_awid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_awaddr,
    input  wire [                7:0] s_dma_awlen,
    input  wire [                2:0] s_dma_awsize,
    input  wire [                1:0] s_dma_awburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_awuser,
    input  wire                       s_dma_awvalid,
    output wire                       s_dma_awready,
    input  wire [         DATA_W-1:0] s_dma_wdata,
    // verilator lint_off UNUSEDSIGNAL
    // Every byte is written and the burst length comes from AWLEN.
    input  wire [       DATA_W/8-1:0] s_dma_wstrb,
    input  wire                       s_dma_wlast,
    // verilator lint_on UNUSEDSIGNAL
    input  wire                       s_dma_wvalid,
    output wire                       s_dma_wready,
    output wire [  `SPK_AXI_ID_W-1:0] s_dma_bid,
    output wire [                1:0] s_dma_bresp,
    output wire                       s_dma_bvalid,
    input  wire                       s_dma_bready,

    // AXI read address and data
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_arid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_araddr,
    input  wire [                7:0] s_dma_arlen,
    input  wire [                2:0] s_dma_arsize,
    input  wire [                1:0] s_dma_arburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_aruser,
    input  wire                       s_dma_arvalid,
    output wire                       s_dma_arready,
    output wire [  `SPK_AXI_ID_W-1:0] s_dma_rid,
    output wire [         DATA_W-1:0] s_dma_rdata,
    output wire [                1:0] s_dma_rresp,
    output wire                       s_dma_rlast,
    output wire                       s_dma_rvalid,
    input  wire                       s_dma_rready,

    // configuration fields
    input wire [         7:0] cfg_bus,
    input wire [  FUNC_N-1:0] cfg_bm_en,
    input wire [3*FUNC_N-1:0] cfg_mps,
    input wire [3*FUNC_N-1:0] cfg_mrrs,

    // interface state
    input wire [`SPK_IF_W*FUNC_N-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_dma_block,

    // posted transmit queue
    output wire              dma_p_tx_valid,
    input  wire              dma_p_tx_ready,
    output wire [FUNC_W-1:0] dma_p_tx_func,
    output wire [     127:0] dma_p_tx_hdr,
    output wire              dma_p_tx_h4,
    output wire [      10:0] dma_p_tx_len_dw,
    output wire              dma_p_tx_tag_report,
    output wire [DATA_W-1:0] dma_p_tx_data,
    output wire              dma_p_tx_data_valid,
    input  wire              dma_p_tx_data_ready,
    output wire              dma_p_tx_data_last,

    // non-posted transmit queue
    output wire              dma_np_tx_valid,
    input  wire              dma_np_tx_ready,
    output wire [FUNC_W-1:0] dma_np_tx_func,
    output wire [     127:0] dma_np_tx_hdr,
    output wire              dma_np_tx_h4,
    output wire [      10:0] dma_np_tx_len_dw,
    output wire              dma_np_tx_tag_report,
    output wire [DATA_W-1:0] dma_np_tx_data,
    output wire              dma_np_tx_data_valid,
    // verilator lint_off UNUSEDSIGNAL
    // A read request has no payload beats.
    input  wire              dma_np_tx_data_ready,
    // verilator lint_on UNUSEDSIGNAL
    output wire              dma_np_tx_data_last,

    // dropped or discarded read requests
    input wire             txr_tag_drop_valid,
    input wire [TAG_W-1:0] txr_tag_drop_tag,

    // completion lookup
    input  wire                                  cl_valid,
    input  wire [                     TAG_W-1:0] cl_tag,
    input  wire [                    FUNC_W-1:0] cl_func,
    input  wire                                  cl_stream_valid,
    input  wire [                  STREAM_W-1:0] cl_stream,
    input  wire [                           6:0] cl_laddr,
    input  wire [                          11:0] cl_bcnt,
    input  wire [                          10:0] cl_len_dw,
    input  wire [                           2:0] cl_status,
    input  wire                                  cl_poisoned,
    output wire                                  cl_hit,
    output wire                                  cl_match,
    output wire                                  cl_quiet,
    output wire [TAG_W+$clog2(512*8/DATA_W)-1:0] cl_row,
    output wire [        $clog2(512*8/DATA_W):0] cl_rows,

    // completion buffer write
    input wire                                  cb_wr_valid,
    input wire [TAG_W+$clog2(512*8/DATA_W)-1:0] cb_wr_row,
    input wire [                    DATA_W-1:0] cb_wr_data,
    input wire                                  cb_wr2_valid,
    input wire [TAG_W+$clog2(512*8/DATA_W)-1:0] cb_wr2_row,
    input wire [                    DATA_W-1:0] cb_wr2_data,

    // completion verdicts and posted ordering
    input wire             cv_valid,
    input wire [TAG_W-1:0] cv_tag,
    input wire             cv_ok,
    input wire             cv_fail,
    input wire [     15:0] cv_pseq,
    input wire             cv_relaxed,
    input wire [     15:0] mmio_p_done_seq,

    // error status of stream completions, once their tags are checked
    input wire                ce_valid,
    input wire [   TAG_W-1:0] ce_tag,
    input wire [  FUNC_W-1:0] ce_func,
    input wire [STREAM_W-1:0] ce_stream,
    input wire                ce_ok,

    // error events
    output wire              dma_evt_valid,
    output wire [FUNC_W-1:0] dma_evt_func,
    output wire [       3:0] dma_evt_code,
    output wire [     127:0] dma_evt_hdr,

    output wire [FUNC_N-1:0] dma_busy,
    output wire [FUNC_N-1:0] dma_axi_busy
);

  localparam SLOT_W = $clog2(512 * 8 / DATA_W);
  localparam ROW_W = TAG_W + SLOT_W;
  localparam WR_CNT_W = 4;
  localparam RD_CNT_W = TAG_W + 2;
  localparam TAG_CNT_W = TAG_W + 1;
  localparam MRD_TAG_LSB = 48;

  integer              f;

  // --------------------------------------------------------------------------
  // Write path
  // --------------------------------------------------------------------------
  wire                 b_done_valid;
  wire    [FUNC_W-1:0] b_done_func;

  spk_dma_wr #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W)
  ) u_wr (
      .clk                (clk),
      .rst                (rst),
      .link_reset         (link_reset),
      .s_dma_awid         (s_dma_awid),
      .s_dma_awaddr       (s_dma_awaddr),
      .s_dma_awlen        (s_dma_awlen),
      .s_dma_awsize       (s_dma_awsize),
      .s_dma_awburst      (s_dma_awburst),
      .s_dma_awuser       (s_dma_awuser),
      .s_dma_awvalid      (s_dma_awvalid),
      .s_dma_awready      (s_dma_awready),
      .s_dma_wdata        (s_dma_wdata),
      .s_dma_wvalid       (s_dma_wvalid),
      .s_dma_wready       (s_dma_wready),
      .s_dma_bid          (s_dma_bid),
      .s_dma_bresp        (s_dma_bresp),
      .s_dma_bvalid       (s_dma_bvalid),
      .s_dma_bready       (s_dma_bready),
      .cfg_bus            (cfg_bus),
      .cfg_bm_en          (cfg_bm_en),
      .cfg_mps            (cfg_mps),
      .if_state           (if_state),
      .if_fence           (if_fence),
      .if_dma_block       (if_dma_block),
      .dma_p_tx_valid     (dma_p_tx_valid),
      .dma_p_tx_ready     (dma_p_tx_ready),
      .dma_p_tx_func      (dma_p_tx_func),
      .dma_p_tx_hdr       (dma_p_tx_hdr),
      .dma_p_tx_h4        (dma_p_tx_h4),
      .dma_p_tx_len_dw    (dma_p_tx_len_dw),
      .dma_p_tx_data      (dma_p_tx_data),
      .dma_p_tx_data_valid(dma_p_tx_data_valid),
      .dma_p_tx_data_ready(dma_p_tx_data_ready),
      .dma_p_tx_data_last (dma_p_tx_data_last),
      .b_done_valid       (b_done_valid),
      .b_done_func        (b_done_func)
  );

  assign dma_p_tx_tag_report = 1'b0;

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------
  wire                     free_valid;
  wire [        TAG_W-1:0] free_tag;
  wire                     alloc_valid;
  wire [        TAG_W-1:0] alloc_tag;
  wire [`SPK_AXI_ID_W-1:0] alloc_id;
  wire [       FUNC_W-1:0] alloc_func;
  wire                     alloc_prot_valid;
  wire [     STREAM_W-1:0] alloc_prot_stream;
  wire [              6:0] alloc_addr;
  wire [              8:0] alloc_beats;
  wire                     alloc_last;
  wire                     alloc_fail;

  spk_dma_rd_req #(
      .DATA_W  (DATA_W),
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_W(STREAM_W),
      .TAG_W   (TAG_W)
  ) u_rd_req (
      .clk              (clk),
      .rst              (rst),
      .link_reset       (link_reset),
      .s_dma_arid       (s_dma_arid),
      .s_dma_araddr     (s_dma_araddr),
      .s_dma_arlen      (s_dma_arlen),
      .s_dma_arsize     (s_dma_arsize),
      .s_dma_arburst    (s_dma_arburst),
      .s_dma_aruser     (s_dma_aruser),
      .s_dma_arvalid    (s_dma_arvalid),
      .s_dma_arready    (s_dma_arready),
      .cfg_bus          (cfg_bus),
      .cfg_bm_en        (cfg_bm_en),
      .cfg_mrrs         (cfg_mrrs),
      .if_state         (if_state),
      .if_bound         (if_bound),
      .if_stream        (if_stream),
      .if_fence         (if_fence),
      .if_dma_block     (if_dma_block),
      .free_valid       (free_valid),
      .free_tag         (free_tag),
      .alloc_valid      (alloc_valid),
      .alloc_tag        (alloc_tag),
      .alloc_id         (alloc_id),
      .alloc_func       (alloc_func),
      .alloc_prot_valid (alloc_prot_valid),
      .alloc_prot_stream(alloc_prot_stream),
      .alloc_addr       (alloc_addr),
      .alloc_beats      (alloc_beats),
      .alloc_last       (alloc_last),
      .alloc_fail       (alloc_fail),
      .dma_np_tx_valid  (dma_np_tx_valid),
      .dma_np_tx_ready  (dma_np_tx_ready),
      .dma_np_tx_func   (dma_np_tx_func),
      .dma_np_tx_hdr    (dma_np_tx_hdr),
      .dma_np_tx_h4     (dma_np_tx_h4)
  );

  // MRd accepted, tag taken from header DW1
  wire             sent_valid = dma_np_tx_valid && dma_np_tx_ready;
  wire [TAG_W-1:0] sent_tag = dma_np_tx_hdr[MRD_TAG_LSB+:TAG_W];

  assign dma_np_tx_len_dw     = 11'd0;
  assign dma_np_tx_tag_report = 1'b1;
  assign dma_np_tx_data       = {DATA_W{1'b0}};
  assign dma_np_tx_data_valid = 1'b0;
  assign dma_np_tx_data_last  = 1'b0;

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  wire [       TAG_N-1:0] tag_ready;
  wire [       TAG_N-1:0] tag_failed;
  wire [     TAG_N*9-1:0] tag_beats;
  wire [TAG_N*FUNC_W-1:0] tag_func;
  wire [       TAG_N-1:0] tag_last;
  wire                    rel_done_valid;
  wire [       TAG_W-1:0] rel_done_tag;
  wire                    verdict_ready_valid;
  wire [       TAG_W-1:0] verdict_ready_tag;
  wire                    retire_valid;
  // verilator lint_off UNUSEDSIGNAL
  // The retiring tag number is observed by the bound checker only.
  wire [       TAG_W-1:0] retire_tag;
  // verilator lint_on UNUSEDSIGNAL
  wire [      FUNC_W-1:0] retire_func;

  spk_dma_tags #(
      .DATA_W     (DATA_W),
      .FUNC_N     (FUNC_N),
      .FUNC_W     (FUNC_W),
      .STREAM_W   (STREAM_W),
      .TAG_N      (TAG_N),
      .TAG_W      (TAG_W),
      .LANES      (LANES),
      .CPL_TIMEOUT(CPL_TIMEOUT)
  ) u_tags (
      .clk               (clk),
      .rst               (rst),
      .link_reset        (link_reset),
      .free_valid        (free_valid),
      .free_tag          (free_tag),
      .alloc_valid       (alloc_valid),
      .alloc_tag         (alloc_tag),
      .alloc_func        (alloc_func),
      .alloc_prot_valid  (alloc_prot_valid),
      .alloc_prot_stream (alloc_prot_stream),
      .alloc_addr        (alloc_addr),
      .alloc_beats       (alloc_beats),
      .alloc_last        (alloc_last),
      .alloc_fail        (alloc_fail),
      .cl_valid          (cl_valid),
      .cl_tag            (cl_tag),
      .cl_func           (cl_func),
      .cl_stream_valid   (cl_stream_valid),
      .cl_stream         (cl_stream),
      .cl_laddr          (cl_laddr),
      .cl_bcnt           (cl_bcnt),
      .cl_len_dw         (cl_len_dw),
      .cl_status         (cl_status),
      .cl_poisoned       (cl_poisoned),
      .cl_hit            (cl_hit),
      .cl_match          (cl_match),
      .cl_quiet          (cl_quiet),
      .cl_row            (cl_row),
      .cl_rows           (cl_rows),
      .cv_valid          (cv_valid),
      .cv_tag            (cv_tag),
      .cv_ok             (cv_ok),
      .cv_fail           (cv_fail),
      .cv_pseq           (cv_pseq),
      .cv_relaxed        (cv_relaxed),
      .mmio_p_done_seq   (mmio_p_done_seq),
      .ce_valid          (ce_valid),
      .ce_tag            (ce_tag),
      .ce_func           (ce_func),
      .ce_stream         (ce_stream),
      .ce_ok             (ce_ok),
      .sent_valid        (sent_valid),
      .sent_tag          (sent_tag),
      .txr_tag_drop_valid(txr_tag_drop_valid),
      .txr_tag_drop_tag  (txr_tag_drop_tag),
      .if_fence          (if_fence),
      .tag_ready         (tag_ready),
      .tag_failed        (tag_failed),
      .tag_beats         (tag_beats),
      .tag_func          (tag_func),
      .tag_last          (tag_last),
      .verdict_ready_valid(verdict_ready_valid),
      .verdict_ready_tag (verdict_ready_tag),
      .rel_done_valid    (rel_done_valid),
      .rel_done_tag      (rel_done_tag),
      .retire_valid      (retire_valid),
      .retire_tag        (retire_tag),
      .retire_func       (retire_func),
      .timeout_evt_valid (dma_evt_valid),
      .timeout_evt_func  (dma_evt_func)
  );

  // a completion timeout has no TLP to log
  assign dma_evt_code = `SPK_EVT_TIMEOUT;
  assign dma_evt_hdr  = 128'd0;

  // --------------------------------------------------------------------------
  // Completion buffer
  // --------------------------------------------------------------------------
  wire              rd_req;
  wire [ ROW_W-1:0] rd_row;
  wire              rd_grant;
  wire [DATA_W-1:0] rd_data;

  spk_dma_cpl_buf #(
      .DATA_W(DATA_W),
      .ROW_W (ROW_W)
  ) u_cpl_buf (
      .clk      (clk),
      .rst      (rst),
      .wr_valid (cb_wr_valid),
      .wr_row   (cb_wr_row),
      .wr_data  (cb_wr_data),
      .wr2_valid(cb_wr2_valid),
      .wr2_row  (cb_wr2_row),
      .wr2_data (cb_wr2_data),
      .rd_req   (rd_req),
      .rd_row   (rd_row),
      .rd_grant (rd_grant),
      .rd_data  (rd_data)
  );

  // --------------------------------------------------------------------------
  // Release and R channel
  // --------------------------------------------------------------------------
  wire              r_done_valid;
  wire [FUNC_W-1:0] r_done_func;

  spk_dma_rel #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .TAG_N (TAG_N),
      .TAG_W (TAG_W),
      .WR_N  (2)
  ) u_rel (
      .clk           (clk),
      .rst           (rst),
      .alloc_valid   (alloc_valid),
      .alloc_tag     (alloc_tag),
      .alloc_id      (alloc_id),
      .tag_ready     (tag_ready),
      .tag_failed    (tag_failed),
      .tag_beats     (tag_beats),
      .tag_func      (tag_func),
      .tag_last      (tag_last),
      .if_fence      (if_fence),
      .verdict_ready_valid(verdict_ready_valid),
      .verdict_ready_tag(verdict_ready_tag),
      .rel_done_valid(rel_done_valid),
      .rel_done_tag  (rel_done_tag),
      .rd_req        (rd_req),
      .rd_row        (rd_row),
      .rd_grant      (rd_grant),
      .rd_data       (rd_data),
      .wr_valid      ({cb_wr2_valid, cb_wr_valid}),
      .wr_row        ({cb_wr2_row, cb_wr_row}),
      .wr_data       ({cb_wr2_data, cb_wr_data}),
      .s_dma_rid     (s_dma_rid),
      .s_dma_rdata   (s_dma_rdata),
      .s_dma_rresp   (s_dma_rresp),
      .s_dma_rlast   (s_dma_rlast),
      .s_dma_rvalid  (s_dma_rvalid),
      .s_dma_rready  (s_dma_rready),
      .r_done_valid  (r_done_valid),
      .r_done_func   (r_done_func)
  );

  // --------------------------------------------------------------------------
  // Busy per function
  // --------------------------------------------------------------------------
  reg  [ WR_CNT_W-1:0] wr_count_reg                             [0:FUNC_N-1];
  reg  [ RD_CNT_W-1:0] rd_count_reg                             [0:FUNC_N-1];
  reg  [TAG_CNT_W-1:0] tag_count_reg                            [0:FUNC_N-1];
  reg  [   FUNC_N-1:0] busy;
  reg  [   FUNC_N-1:0] axi_busy;

  // Finished bursts and retired tags leave the counts one cycle late, which
  // keeps the R, B and retirement paths out of the counters. Busy then holds
  // a cycle longer.
  reg                  b_done_reg;
  reg  [   FUNC_W-1:0] b_done_func_reg;
  reg                  r_done_reg;
  reg  [   FUNC_W-1:0] r_done_func_reg;
  reg                  retired_reg;
  reg  [   FUNC_W-1:0] retired_func_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_done_reg       <= 1'b0;
      b_done_func_reg  <= {FUNC_W{1'b0}};
      r_done_reg       <= 1'b0;
      r_done_func_reg  <= {FUNC_W{1'b0}};
      retired_reg      <= 1'b0;
      retired_func_reg <= {FUNC_W{1'b0}};
    end else begin
      b_done_reg       <= b_done_valid;
      b_done_func_reg  <= b_done_func;
      r_done_reg       <= r_done_valid;
      r_done_func_reg  <= r_done_func;
      retired_reg      <= retire_valid;
      retired_func_reg <= retire_func;
    end
  end

  wire                 aw_fire = s_dma_awvalid && s_dma_awready;
  wire                 ar_fire = s_dma_arvalid && s_dma_arready;
  wire [   FUNC_W-1:0] aw_func = s_dma_awuser[FUNC_W-1:0];
  wire [   FUNC_W-1:0] ar_func = s_dma_aruser[FUNC_W-1:0];

  always @(posedge clk) begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      if (rst) begin
        wr_count_reg[f]  <= {WR_CNT_W{1'b0}};
        rd_count_reg[f]  <= {RD_CNT_W{1'b0}};
        tag_count_reg[f] <= {TAG_CNT_W{1'b0}};
      end else begin
        wr_count_reg[f] <= wr_count_reg[f] +
            {{(WR_CNT_W - 1) {1'b0}}, (aw_fire && (aw_func == f[FUNC_W-1:0]))} -
            {{(WR_CNT_W - 1) {1'b0}}, (b_done_reg && (b_done_func_reg == f[FUNC_W-1:0]))};
        rd_count_reg[f] <= rd_count_reg[f] +
            {{(RD_CNT_W - 1) {1'b0}}, (ar_fire && (ar_func == f[FUNC_W-1:0]))} -
            {{(RD_CNT_W - 1) {1'b0}}, (r_done_reg && (r_done_func_reg == f[FUNC_W-1:0]))};
        tag_count_reg[f] <= tag_count_reg[f] +
            {{(TAG_CNT_W - 1) {1'b0}}, (alloc_valid && (alloc_func == f[FUNC_W-1:0]))} -
            {{(TAG_CNT_W - 1) {1'b0}}, (retired_reg && (retired_func_reg == f[FUNC_W-1:0]))};
      end
    end
  end

  always @(*) begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      axi_busy[f] = (wr_count_reg[f] != 0) || (rd_count_reg[f] != 0);
      busy[f]     = axi_busy[f] || (tag_count_reg[f] != 0);
    end
  end

  assign dma_busy     = busy;
  assign dma_axi_busy = axi_busy;

endmodule
