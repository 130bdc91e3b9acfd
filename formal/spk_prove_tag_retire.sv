// ============================================================================
// spk_prove_tag_retire.sv : every read tag retires exactly once
// ============================================================================
`include "spk_defs.vh"

module spk_prove_tag_retire #(
    parameter DATA_W      = `SPK_DATA_W,
    parameter FUNC_N      = `SPK_FUNC_N,
    parameter FUNC_W      = `SPK_FUNC_W,
    parameter STREAM_N    = `SPK_STREAM_N,
    parameter STREAM_W    = `SPK_STREAM_W,
    parameter TAG_N       = `SPK_TAG_N,
    parameter TAG_W       = `SPK_TAG_W,
    parameter CPL_TIMEOUT = 16,
    parameter ROW_W       = TAG_W + $clog2(512 * 8 / DATA_W)
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        link_reset,
    // accelerator
    input wire [   `SPK_AXI_ID_W-1:0] s_dma_awid,
    input wire [ `SPK_DMA_ADDR_W-1:0] s_dma_awaddr,
    input wire [                 7:0] s_dma_awlen,
    input wire [                 2:0] s_dma_awsize,
    input wire [                 1:0] s_dma_awburst,
    input wire [ `SPK_AXI_USER_W-1:0] s_dma_awuser,
    input wire                        s_dma_awvalid,
    input wire [          DATA_W-1:0] s_dma_wdata,
    input wire                        s_dma_wlast,
    input wire                        s_dma_wvalid,
    input wire                        s_dma_bready,
    input wire [   `SPK_AXI_ID_W-1:0] s_dma_arid,
    input wire [ `SPK_DMA_ADDR_W-1:0] s_dma_araddr,
    input wire [                 7:0] s_dma_arlen,
    input wire [                 2:0] s_dma_arsize,
    input wire [                 1:0] s_dma_arburst,
    input wire [ `SPK_AXI_USER_W-1:0] s_dma_aruser,
    input wire                        s_dma_arvalid,
    input wire                        s_dma_rready,
    // configuration and interface state
    input wire [                 7:0] cfg_bus,
    input wire [          FUNC_N-1:0] cfg_bm_en,
    input wire [        3*FUNC_N-1:0] cfg_mps,
    input wire [        3*FUNC_N-1:0] cfg_mrrs,
    input wire [`SPK_IF_W*FUNC_N-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_dma_block,
    // transmit queues
    input wire                        dma_p_tx_ready,
    input wire                        dma_p_tx_data_ready,
    input wire                        dma_np_tx_ready,
    input wire                        txr_tag_drop_valid,
    input wire [           TAG_W-1:0] txr_tag_drop_tag,
    // completions
    input wire                        cl_valid,
    input wire [           TAG_W-1:0] cl_tag,
    input wire [          FUNC_W-1:0] cl_func,
    input wire                        cl_stream_valid,
    input wire [        STREAM_W-1:0] cl_stream,
    input wire [                 6:0] cl_laddr,
    input wire [                11:0] cl_bcnt,
    input wire [                10:0] cl_len_dw,
    input wire [                 2:0] cl_status,
    input wire                        cb_wr_valid,
    input wire [           ROW_W-1:0] cb_wr_row,
    input wire [          DATA_W-1:0] cb_wr_data,
    input wire                        cv_valid,
    input wire                        cv_ok,
    input wire [                15:0] cv_pseq,
    input wire                        cv_relaxed,
    input wire [                15:0] mmio_p_done_seq,
    // error status verdicts, unconstrained
    input wire                        ce_valid,
    input wire [           TAG_W-1:0] ce_tag,
    input wire [          FUNC_W-1:0] ce_func,
    input wire [        STREAM_W-1:0] ce_stream,
    input wire                        ce_ok
);

  // --------------------------------------------------------------------------
  // Reset at the first cycle
  // --------------------------------------------------------------------------
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Engine
  // --------------------------------------------------------------------------
  wire             dma_np_tx_valid;
  wire [    127:0] dma_np_tx_hdr;
  wire             dma_np_tx_tag_report;
  wire             cl_hit;
  wire [TAG_W-1:0] cv_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  spk_dma #(
      .DATA_W     (DATA_W),
      .FUNC_N     (FUNC_N),
      .FUNC_W     (FUNC_W),
      .STREAM_N   (STREAM_N),
      .STREAM_W   (STREAM_W),
      .TAG_N      (TAG_N),
      .TAG_W      (TAG_W),
      .CPL_TIMEOUT(CPL_TIMEOUT)
  ) u_dma (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .s_dma_awid          (s_dma_awid),
      .s_dma_awaddr        (s_dma_awaddr),
      .s_dma_awlen         (s_dma_awlen),
      .s_dma_awsize        (s_dma_awsize),
      .s_dma_awburst       (s_dma_awburst),
      .s_dma_awuser        (s_dma_awuser),
      .s_dma_awvalid       (s_dma_awvalid),
      .s_dma_awready       (),
      .s_dma_wdata         (s_dma_wdata),
      .s_dma_wstrb         ({(DATA_W / 8) {1'b1}}),
      .s_dma_wlast         (s_dma_wlast),
      .s_dma_wvalid        (s_dma_wvalid),
      .s_dma_wready        (),
      .s_dma_bid           (),
      .s_dma_bresp         (),
      .s_dma_bvalid        (),
      .s_dma_bready        (s_dma_bready),
      .s_dma_arid          (s_dma_arid),
      .s_dma_araddr        (s_dma_araddr),
      .s_dma_arlen         (s_dma_arlen),
      .s_dma_arsize        (s_dma_arsize),
      .s_dma_arburst       (s_dma_arburst),
      .s_dma_aruser        (s_dma_aruser),
      .s_dma_arvalid       (s_dma_arvalid),
      .s_dma_arready       (),
      .s_dma_rid           (),
      .s_dma_rdata         (),
      .s_dma_rresp         (),
      .s_dma_rlast         (),
      .s_dma_rvalid        (),
      .s_dma_rready        (s_dma_rready),
      .cfg_bus             (cfg_bus),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_mps             (cfg_mps),
      .cfg_mrrs            (cfg_mrrs),
      .if_state            (if_state),
      .if_bound            (if_bound),
      .if_stream           (if_stream),
      .if_fence            (if_fence),
      .if_dma_block        (if_dma_block),
      .dma_p_tx_valid      (),
      .dma_p_tx_ready      (dma_p_tx_ready),
      .dma_p_tx_func       (),
      .dma_p_tx_hdr        (),
      .dma_p_tx_h4         (),
      .dma_p_tx_len_dw     (),
      .dma_p_tx_tag_report (),
      .dma_p_tx_data       (),
      .dma_p_tx_data_valid (),
      .dma_p_tx_data_ready (dma_p_tx_data_ready),
      .dma_p_tx_data_last  (),
      .dma_np_tx_valid     (dma_np_tx_valid),
      .dma_np_tx_ready     (dma_np_tx_ready),
      .dma_np_tx_func      (),
      .dma_np_tx_hdr       (dma_np_tx_hdr),
      .dma_np_tx_h4        (),
      .dma_np_tx_len_dw    (),
      .dma_np_tx_tag_report(dma_np_tx_tag_report),
      .dma_np_tx_data      (),
      .dma_np_tx_data_valid(),
      .dma_np_tx_data_ready(1'b0),
      .dma_np_tx_data_last (),
      .txr_tag_drop_valid  (txr_tag_drop_valid),
      .txr_tag_drop_tag    (txr_tag_drop_tag),
      .cl_valid            (cl_valid),
      .cl_tag              (cl_tag),
      .cl_func             (cl_func),
      .cl_stream_valid     (cl_stream_valid),
      .cl_stream           (cl_stream),
      .cl_laddr            (cl_laddr),
      .cl_bcnt             (cl_bcnt),
      .cl_len_dw           (cl_len_dw),
      .cl_status           (cl_status),
      .cl_hit              (cl_hit),
      .cl_row              (),
      .cl_rows             (),
      .cb_wr_valid         (cb_wr_valid),
      .cb_wr_row           (cb_wr_row),
      .cb_wr_data          (cb_wr_data),
      .cb_wr2_valid        (1'b0),
      .cb_wr2_row          ({ROW_W{1'b0}}),
      .cb_wr2_data         ({DATA_W{1'b0}}),
      .cv_valid            (cv_valid),
      .cv_tag              (cv_tag),
      .cv_ok               (cv_ok),
      .cv_fail             (!cv_ok),
      .cv_pseq             (cv_pseq),
      .cv_relaxed          (cv_relaxed),
      .mmio_p_done_seq     (mmio_p_done_seq),
      .ce_valid            (ce_valid),
      .ce_tag              (ce_tag),
      .ce_func             (ce_func),
      .ce_stream           (ce_stream),
      .ce_ok               (ce_ok),
      .dma_busy            (),
      .dma_axi_busy        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [TAG_W-1:0] sent_tag = dma_np_tx_hdr[48+:TAG_W];
  wire             sent = dma_np_tx_valid && dma_np_tx_ready;

  // --------------------------------------------------------------------------
  // Transmit drop reports
  // --------------------------------------------------------------------------
  // The transmit engine reports a read request at most once, and only one
  // that it took with its report flag set.
  reg  [TAG_N-1:0] reportable_reg;
  always @(posedge clk) begin
    if (rst) begin
      reportable_reg <= {TAG_N{1'b0}};
    end else begin
      if (txr_tag_drop_valid) reportable_reg[txr_tag_drop_tag] <= 1'b0;
      if (sent && dma_np_tx_tag_report) reportable_reg[sent_tag] <= 1'b1;
    end
  end
  always @* begin
    if (!rst && txr_tag_drop_valid) assume (reportable_reg[txr_tag_drop_tag]);
  end

  // --------------------------------------------------------------------------
  // Completion verdicts
  // --------------------------------------------------------------------------
  // Every accepted completion gets one verdict, in the order of acceptance.
  localparam HIT_N = 4;
  reg     [TAG_W-1:0] cl_tag_reg;
  reg     [TAG_W-1:0] hit_tag_reg        [0:HIT_N-1];
  reg     [      2:0] hit_fill_reg;
  wire                hit_push = cl_hit;
  wire                hit_pop = cv_valid;
  integer             h;

  assign cv_tag = hit_tag_reg[0];

  always @(posedge clk) begin
    cl_tag_reg <= cl_tag;
    if (rst) begin
      hit_fill_reg <= 3'd0;
    end else begin
      if (hit_pop) begin
        for (h = 0; h < HIT_N - 1; h = h + 1) hit_tag_reg[h] <= hit_tag_reg[h+1];
      end
      if (hit_push) begin
        hit_tag_reg[hit_fill_reg-{2'd0, hit_pop}] <= cl_tag_reg;
      end
      hit_fill_reg <= hit_fill_reg + {2'd0, hit_push} - {2'd0, hit_pop};
    end
  end
  always @* begin
    assume (hit_fill_reg <= HIT_N[2:0]);
    if (!rst && cv_valid) assume (hit_fill_reg != 3'd0);
  end

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------
  // A tag is live from its allocation to its retirement. It is allocated only
  // while free, retires only while live, and is sent only while live.
  wire             alloc = u_dma.alloc_valid;
  wire [TAG_W-1:0] alloc_tag = u_dma.alloc_tag;
  wire             retire = u_dma.retire_valid;
  wire [TAG_W-1:0] retire_tag = u_dma.retire_tag;

  reg  [TAG_N-1:0] live_reg;
  always @(posedge clk) begin
    if (rst) begin
      live_reg <= {TAG_N{1'b0}};
    end else begin
      if (retire) live_reg[retire_tag] <= 1'b0;
      if (alloc) live_reg[alloc_tag] <= 1'b1;
    end
  end

  always @* begin
    if (!rst && !init_reg) begin
      if (alloc) assert (!live_reg[alloc_tag]);
      if (retire) assert (live_reg[retire_tag]);
      if (sent) assert (live_reg[sent_tag] || (alloc && (alloc_tag == sent_tag)));
      cover (retire && sent);
    end
  end

  // --------------------------------------------------------------------------
  // Strengthening invariants
  // --------------------------------------------------------------------------
  // These hold in every reachable state and make the property inductive. A
  // queued MRd keeps its tag out of the free and retiring picks, because its
  // tag is not yet marked sent, and only a sent tag can retire.
  localparam [1:0] TAG_FREE = 2'd0;

  wire             free_valid = u_dma.u_tags.u_pick.free_valid_reg;
  wire [TAG_W-1:0] free_tag = u_dma.u_tags.u_pick.free_tag_reg;
  wire [      1:0] np_count = u_dma.u_rd_req.np_count_reg;
  wire             np_read = u_dma.u_rd_req.np_rd_reg;
  wire             np_write = u_dma.u_rd_req.np_wr_reg;
  wire [TAG_W-1:0] np_head_tag = u_dma.u_rd_req.np_hdr_reg[np_read][48+:TAG_W];
  wire [TAG_W-1:0] np_next_tag = u_dma.u_rd_req.np_hdr_reg[!np_read][48+:TAG_W];
  integer          i;

  always @* begin
    if (!rst && !init_reg) begin
      for (i = 0; i < TAG_N; i = i + 1) begin
        assert (live_reg[i] == (u_dma.u_tags.state_reg[i] != TAG_FREE));
      end

      // picks
      if (free_valid) assert (u_dma.u_tags.state_reg[free_tag] == TAG_FREE);
      if (retire) assert (u_dma.u_tags.sent_reg[retire_tag]);

      // queued MRds
      assert (np_count <= 2'd2);
      assert (np_write == (np_read ^ np_count[0]));
      if (np_count != 2'd0) begin
        assert (live_reg[np_head_tag]);
        assert (!u_dma.u_tags.sent_reg[np_head_tag]);
      end
      if (np_count == 2'd2) begin
        assert (live_reg[np_next_tag]);
        assert (!u_dma.u_tags.sent_reg[np_next_tag]);
        assert (np_next_tag != np_head_tag);
      end
    end
  end

endmodule
