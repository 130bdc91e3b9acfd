// ============================================================================
// tb_spk_top_reset.sv : top-level reset from an unknown start state
// ============================================================================
`include "spk_defs.vh"

module tb_reset;
  localparam int DATA_W = `SPK_DATA_W;
  localparam int SEG_N = `SPK_SEG_N;
  localparam int FUNC_N = `SPK_FUNC_N;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 200;

  logic clk = 0;
  logic rst = 1;
  logic link_reset = 0;
  always #1 clk = ~clk;

  // --------------------------------------------------------------------------
  // Idle inputs
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] s_rx_data = '0;
  logic s_rx_valid = 0;
  logic [SEG_N-1:0] s_rx_sop = '0;
  logic [SEG_N-1:0] s_rx_eop = '0;
  logic [`SPK_PTR_W*SEG_N-1:0] s_rx_eop_ptr = '0;
  logic m_tx_ready = 1;
  logic [7:0] tx_fc_ph_limit = '0;
  logic [7:0] tx_fc_nph_limit = '0;
  logic [7:0] tx_fc_cplh_limit = '0;
  logic [11:0] tx_fc_pd_limit = '0;
  logic [11:0] tx_fc_npd_limit = '0;
  logic [11:0] tx_fc_cpld_limit = '0;
  logic [5:0] tx_fc_inf = '1;
  logic m_mmio_awready = 1;
  logic m_mmio_wready = 1;
  logic [`SPK_AXI_ID_W-1:0] m_mmio_bid = '0;
  logic [1:0] m_mmio_bresp = '0;
  logic m_mmio_bvalid = 0;
  logic m_mmio_arready = 1;
  logic [`SPK_AXI_ID_W-1:0] m_mmio_rid = '0;
  logic [`SPK_MMIO_DATA_W-1:0] m_mmio_rdata = '0;
  logic [1:0] m_mmio_rresp = '0;
  logic m_mmio_rlast = 0;
  logic m_mmio_rvalid = 0;
  logic [`SPK_AXI_ID_W-1:0] s_dma_awid = '0;
  logic [`SPK_DMA_ADDR_W-1:0] s_dma_awaddr = '0;
  logic [7:0] s_dma_awlen = '0;
  logic [2:0] s_dma_awsize = '0;
  logic [1:0] s_dma_awburst = '0;
  logic [`SPK_AXI_USER_W-1:0] s_dma_awuser = '0;
  logic s_dma_awvalid = 0;
  logic [DATA_W-1:0] s_dma_wdata = '0;
  logic [DATA_W/8-1:0] s_dma_wstrb = '0;
  logic s_dma_wlast = 0;
  logic s_dma_wvalid = 0;
  logic s_dma_bready = 1;
  logic [`SPK_AXI_ID_W-1:0] s_dma_arid = '0;
  logic [`SPK_DMA_ADDR_W-1:0] s_dma_araddr = '0;
  logic [7:0] s_dma_arlen = '0;
  logic [2:0] s_dma_arsize = '0;
  logic [1:0] s_dma_arburst = '0;
  logic [`SPK_AXI_USER_W-1:0] s_dma_aruser = '0;
  logic s_dma_arvalid = 0;
  logic s_dma_rready = 1;
  logic [FUNC_N-1:0] scrub_ack = '0;
  logic s_msix_valid = 0;
  logic [7:0] s_msix_func = '0;
  logic [`SPK_VECTOR_W-1:0] s_msix_vector = '0;
  logic s_apb_psel = 0;
  logic s_apb_penable = 0;
  logic s_apb_pwrite = 0;
  logic [`SPK_APB_ADDR_W-1:0] s_apb_paddr = '0;
  logic [31:0] s_apb_pwdata = '0;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire s_rx_ready, rx_fc_ph_ret, rx_fc_nph_ret;
  wire [4:0] rx_fc_pd_ret, rx_fc_npd_ret;
  wire [DATA_W-1:0] m_tx_data;
  wire m_tx_valid;
  wire [SEG_N-1:0] m_tx_sop, m_tx_eop;
  wire [`SPK_PTR_W*SEG_N-1:0] m_tx_eop_ptr;
  wire [`SPK_AXI_ID_W-1:0] m_mmio_awid, m_mmio_arid;
  wire [`SPK_MMIO_ADDR_W-1:0] m_mmio_awaddr, m_mmio_araddr;
  wire [7:0] m_mmio_awlen, m_mmio_arlen;
  wire [2:0] m_mmio_awsize, m_mmio_arsize;
  wire [1:0] m_mmio_awburst, m_mmio_arburst;
  wire [`SPK_AXI_USER_W-1:0] m_mmio_awuser, m_mmio_aruser;
  wire m_mmio_awvalid, m_mmio_wlast, m_mmio_wvalid, m_mmio_bready, m_mmio_arvalid, m_mmio_rready;
  wire [`SPK_MMIO_DATA_W-1:0] m_mmio_wdata;
  wire [7:0] m_mmio_wstrb;
  wire s_dma_awready, s_dma_wready, s_dma_bvalid, s_dma_arready, s_dma_rlast, s_dma_rvalid;
  wire [`SPK_AXI_ID_W-1:0] s_dma_bid, s_dma_rid;
  wire [1:0] s_dma_bresp, s_dma_rresp;
  wire [DATA_W-1:0] s_dma_rdata;
  wire [FUNC_N-1:0] scrub_req;
  wire s_msix_ready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready, s_apb_pslverr, irq;

  spk_top u_dut (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .s_rx_data       (s_rx_data),
      .s_rx_valid      (s_rx_valid),
      .s_rx_ready      (s_rx_ready),
      .s_rx_sop        (s_rx_sop),
      .s_rx_eop        (s_rx_eop),
      .s_rx_eop_ptr    (s_rx_eop_ptr),
      .rx_fc_ph_ret    (rx_fc_ph_ret),
      .rx_fc_pd_ret    (rx_fc_pd_ret),
      .rx_fc_nph_ret   (rx_fc_nph_ret),
      .rx_fc_npd_ret   (rx_fc_npd_ret),
      .m_tx_data       (m_tx_data),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (m_tx_sop),
      .m_tx_eop        (m_tx_eop),
      .m_tx_eop_ptr    (m_tx_eop_ptr),
      .tx_fc_ph_limit  (tx_fc_ph_limit),
      .tx_fc_nph_limit (tx_fc_nph_limit),
      .tx_fc_cplh_limit(tx_fc_cplh_limit),
      .tx_fc_pd_limit  (tx_fc_pd_limit),
      .tx_fc_npd_limit (tx_fc_npd_limit),
      .tx_fc_cpld_limit(tx_fc_cpld_limit),
      .tx_fc_inf       (tx_fc_inf),
      .m_mmio_awid     (m_mmio_awid),
      .m_mmio_awaddr   (m_mmio_awaddr),
      .m_mmio_awlen    (m_mmio_awlen),
      .m_mmio_awsize   (m_mmio_awsize),
      .m_mmio_awburst  (m_mmio_awburst),
      .m_mmio_awuser   (m_mmio_awuser),
      .m_mmio_awvalid  (m_mmio_awvalid),
      .m_mmio_awready  (m_mmio_awready),
      .m_mmio_wdata    (m_mmio_wdata),
      .m_mmio_wstrb    (m_mmio_wstrb),
      .m_mmio_wlast    (m_mmio_wlast),
      .m_mmio_wvalid   (m_mmio_wvalid),
      .m_mmio_wready   (m_mmio_wready),
      .m_mmio_bid      (m_mmio_bid),
      .m_mmio_bresp    (m_mmio_bresp),
      .m_mmio_bvalid   (m_mmio_bvalid),
      .m_mmio_bready   (m_mmio_bready),
      .m_mmio_arid     (m_mmio_arid),
      .m_mmio_araddr   (m_mmio_araddr),
      .m_mmio_arlen    (m_mmio_arlen),
      .m_mmio_arsize   (m_mmio_arsize),
      .m_mmio_arburst  (m_mmio_arburst),
      .m_mmio_aruser   (m_mmio_aruser),
      .m_mmio_arvalid  (m_mmio_arvalid),
      .m_mmio_arready  (m_mmio_arready),
      .m_mmio_rid      (m_mmio_rid),
      .m_mmio_rdata    (m_mmio_rdata),
      .m_mmio_rresp    (m_mmio_rresp),
      .m_mmio_rlast    (m_mmio_rlast),
      .m_mmio_rvalid   (m_mmio_rvalid),
      .m_mmio_rready   (m_mmio_rready),
      .s_dma_awid      (s_dma_awid),
      .s_dma_awaddr    (s_dma_awaddr),
      .s_dma_awlen     (s_dma_awlen),
      .s_dma_awsize    (s_dma_awsize),
      .s_dma_awburst   (s_dma_awburst),
      .s_dma_awuser    (s_dma_awuser),
      .s_dma_awvalid   (s_dma_awvalid),
      .s_dma_awready   (s_dma_awready),
      .s_dma_wdata     (s_dma_wdata),
      .s_dma_wstrb     (s_dma_wstrb),
      .s_dma_wlast     (s_dma_wlast),
      .s_dma_wvalid    (s_dma_wvalid),
      .s_dma_wready    (s_dma_wready),
      .s_dma_bid       (s_dma_bid),
      .s_dma_bresp     (s_dma_bresp),
      .s_dma_bvalid    (s_dma_bvalid),
      .s_dma_bready    (s_dma_bready),
      .s_dma_arid      (s_dma_arid),
      .s_dma_araddr    (s_dma_araddr),
      .s_dma_arlen     (s_dma_arlen),
      .s_dma_arsize    (s_dma_arsize),
      .s_dma_arburst   (s_dma_arburst),
      .s_dma_aruser    (s_dma_aruser),
      .s_dma_arvalid   (s_dma_arvalid),
      .s_dma_arready   (s_dma_arready),
      .s_dma_rid       (s_dma_rid),
      .s_dma_rdata     (s_dma_rdata),
      .s_dma_rresp     (s_dma_rresp),
      .s_dma_rlast     (s_dma_rlast),
      .s_dma_rvalid    (s_dma_rvalid),
      .s_dma_rready    (s_dma_rready),
      .scrub_req       (scrub_req),
      .scrub_ack       (scrub_ack),
      .s_msix_valid    (s_msix_valid),
      .s_msix_ready    (s_msix_ready),
      .s_msix_func     (s_msix_func),
      .s_msix_vector   (s_msix_vector),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------
  // Handshakes, credit returns, requests and the interrupt. Data, address
  // and sideband fields are only read under a valid, so they may stay unknown.
  localparam int CONTROL_W = 18 + 2 * 5 + FUNC_N;

  wire [CONTROL_W-1:0] control = {
    s_rx_ready,
    rx_fc_ph_ret,
    rx_fc_pd_ret,
    rx_fc_nph_ret,
    rx_fc_npd_ret,
    m_tx_valid,
    m_mmio_awvalid,
    m_mmio_wvalid,
    m_mmio_bready,
    m_mmio_arvalid,
    m_mmio_rready,
    s_dma_awready,
    s_dma_wready,
    s_dma_bvalid,
    s_dma_arready,
    s_dma_rvalid,
    scrub_req,
    s_msix_ready,
    s_apb_pready,
    s_apb_pslverr,
    irq
  };

  localparam int CONTROL_NAME_N = 21;
  localparam string CONTROL_NAMES[CONTROL_NAME_N] = '{
      "s_rx_ready", "rx_fc_ph_ret", "rx_fc_pd_ret", "rx_fc_nph_ret", "rx_fc_npd_ret",
      "m_tx_valid", "m_mmio_awvalid", "m_mmio_wvalid", "m_mmio_bready", "m_mmio_arvalid",
      "m_mmio_rready", "s_dma_awready", "s_dma_wready", "s_dma_bvalid", "s_dma_arready",
      "s_dma_rvalid", "scrub_req", "s_msix_ready", "s_apb_pready", "s_apb_pslverr", "irq"
  };

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  int unknown_cycles = 0;
  int first_unknown = -1;
  logic [CONTROL_W-1:0] unknown_bits = '0;

  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    rst <= 0;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        unknown_cycles++;
        if (first_unknown < 0) first_unknown = cycle;
        for (int bit_index = 0; bit_index < CONTROL_W; bit_index++)
          if ($isunknown(control[bit_index])) unknown_bits[bit_index] = 1'b1;
      end
    end

    if (unknown_cycles != 0) begin
      $display("control outputs unknown after reset: %0d of %0d cycles, first at cycle %0d",
               unknown_cycles, CHECK_CYCLES, first_unknown);
      $display("unknown bits %b", unknown_bits);
      report_names();
      $error("RESULT FAIL");
    end else begin
      $display("every control output known for %0d cycles after %0d cycles of reset",
               CHECK_CYCLES, RESET_CYCLES);
      $display("RESULT PASS");
    end
    $finish;
  end

  task automatic report_names();
    int widths[CONTROL_NAME_N] = '{1, 1, 5, 1, 5, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, FUNC_N, 1, 1, 1, 1};
    int top = CONTROL_W;
    for (int index = 0; index < CONTROL_NAME_N; index++) begin
      top -= widths[index];
      for (int bit_index = 0; bit_index < widths[index]; bit_index++)
        if (unknown_bits[top+bit_index]) $display("  unknown: %s[%0d]", CONTROL_NAMES[index], bit_index);
    end
  endtask

endmodule
