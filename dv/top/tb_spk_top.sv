// ============================================================================
// tb_spk_top.sv : top-level testbench of Spica-EP
// ============================================================================
`include "spk_defs.vh"

module tb;
  import spk_tb_pkg::*;

  localparam int DATA_W = `SPK_DATA_W;
  localparam int SEG_N = `SPK_SEG_N;
  localparam int FUNC_N = `SPK_FUNC_N;
  localparam int STREAM_N = `SPK_STREAM_N;
`ifdef SPK_SMALL
  localparam string BUILD = "small";
  localparam int PD_CREDITS = 256;
  localparam int NPD_CREDITS = 8;
`else
  localparam string BUILD = "large";
  localparam int PD_CREDITS = 512;
  localparam int NPD_CREDITS = 16;
`endif

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h0008;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_CMD = 16'h0020;
  localparam logic [15:0] REG_CMD_STATUS = 16'h0024;
  localparam logic [15:0] REG_KEY_DATA = 16'h0100;
  localparam logic [15:0] REG_KEY_CTR_LO = 16'h0120;
  localparam logic [15:0] REG_KEY_CTR_HI = 16'h0124;
  localparam logic [15:0] REG_KEY_CTL = 16'h0128;
  localparam logic [15:0] REG_KEY_STATUS = 16'h012C;
  localparam logic [15:0] REG_STREAM_STATUS = 16'h0400;
  localparam logic [15:0] REG_IF_STATUS = 16'h0800;
  localparam logic [15:0] REG_DISCARD_COUNT = 16'h2000;

  localparam int OP_BIND = 1;
  localparam int OP_LOCK = 2;
  localparam int OP_START = 3;
  localparam int OP_STOP = 4;
  localparam int OP_UNLOCK = 5;
  localparam int OP_FAIL = 6;
  localparam int OP_STREAM_ON = 8;
  localparam int OP_STREAM_OFF = 9;
  localparam int OP_KEYSET = 10;
  localparam int OP_ZEROIZE = 11;

  localparam longint PF_BAR = 64'h0000_0000_8000_0000;
  localparam longint VF_BAR = 64'h0000_0000_9000_0000;

  // --------------------------------------------------------------------------
  // Clock, resets and the design
  // --------------------------------------------------------------------------
  logic clk = 0;
  logic rst = 1;
  logic link_reset = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic [DATA_W-1:0] s_rx_data, m_tx_data;
  logic s_rx_valid, s_rx_ready, m_tx_valid, m_tx_ready;
  logic [SEG_N-1:0] s_rx_sop, s_rx_eop, m_tx_sop, m_tx_eop;
  logic [3*SEG_N-1:0] s_rx_eop_ptr, m_tx_eop_ptr;
  logic rx_fc_ph_ret, rx_fc_nph_ret;
  logic [4:0] rx_fc_pd_ret, rx_fc_npd_ret;
  logic [7:0] tx_fc_ph_limit, tx_fc_nph_limit, tx_fc_cplh_limit;
  logic [11:0] tx_fc_pd_limit, tx_fc_npd_limit, tx_fc_cpld_limit;
  logic [5:0] tx_fc_inf;

  logic [3:0] m_mmio_awid, m_mmio_bid, m_mmio_arid, m_mmio_rid;
  logic [31:0] m_mmio_awaddr, m_mmio_araddr;
  logic [7:0] m_mmio_awlen, m_mmio_awuser, m_mmio_arlen, m_mmio_aruser, m_mmio_wstrb;
  logic [2:0] m_mmio_awsize, m_mmio_arsize;
  logic [1:0] m_mmio_awburst, m_mmio_arburst, m_mmio_bresp, m_mmio_rresp;
  logic m_mmio_awvalid, m_mmio_awready, m_mmio_wlast, m_mmio_wvalid, m_mmio_wready;
  logic m_mmio_bvalid, m_mmio_bready, m_mmio_arvalid, m_mmio_arready;
  logic m_mmio_rlast, m_mmio_rvalid, m_mmio_rready;
  logic [63:0] m_mmio_wdata, m_mmio_rdata;

  logic [3:0] s_dma_awid, s_dma_bid, s_dma_arid, s_dma_rid;
  logic [63:0] s_dma_awaddr, s_dma_araddr;
  logic [7:0] s_dma_awlen, s_dma_awuser, s_dma_arlen, s_dma_aruser;
  logic [2:0] s_dma_awsize, s_dma_arsize;
  logic [1:0] s_dma_awburst, s_dma_arburst, s_dma_bresp, s_dma_rresp;
  logic s_dma_awvalid, s_dma_awready, s_dma_wlast, s_dma_wvalid, s_dma_wready;
  logic s_dma_bvalid, s_dma_bready, s_dma_arvalid, s_dma_arready;
  logic s_dma_rlast, s_dma_rvalid, s_dma_rready;
  logic [DATA_W-1:0] s_dma_wdata, s_dma_rdata;
  logic [DATA_W/8-1:0] s_dma_wstrb;

  logic [FUNC_N-1:0] scrub_req, scrub_ack;
  logic s_msix_valid, s_msix_ready;
  logic [7:0] s_msix_func, s_msix_vector;
  logic s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_pready, s_apb_pslverr;
  logic [15:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata, s_apb_prdata;
  logic irq;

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
  // Partners
  // --------------------------------------------------------------------------
  spk_tb_link #(
      .DATA_W(DATA_W),
      .SEG_N (SEG_N),
      .PD    (PD_CREDITS),
      .NPD   (NPD_CREDITS)
  ) u_link (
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
      .tx_fc_inf       (tx_fc_inf)
  );

  spk_tb_mmio u_mmio (
      .clk    (clk),
      .rst    (rst),
      .awid   (m_mmio_awid),
      .awaddr (m_mmio_awaddr),
      .awlen  (m_mmio_awlen),
      .awsize (m_mmio_awsize),
      .awburst(m_mmio_awburst),
      .awuser (m_mmio_awuser),
      .awvalid(m_mmio_awvalid),
      .awready(m_mmio_awready),
      .wdata  (m_mmio_wdata),
      .wstrb  (m_mmio_wstrb),
      .wlast  (m_mmio_wlast),
      .wvalid (m_mmio_wvalid),
      .wready (m_mmio_wready),
      .bid    (m_mmio_bid),
      .bresp  (m_mmio_bresp),
      .bvalid (m_mmio_bvalid),
      .bready (m_mmio_bready),
      .arid   (m_mmio_arid),
      .araddr (m_mmio_araddr),
      .arlen  (m_mmio_arlen),
      .arsize (m_mmio_arsize),
      .arburst(m_mmio_arburst),
      .aruser (m_mmio_aruser),
      .arvalid(m_mmio_arvalid),
      .arready(m_mmio_arready),
      .rid    (m_mmio_rid),
      .rdata  (m_mmio_rdata),
      .rresp  (m_mmio_rresp),
      .rlast  (m_mmio_rlast),
      .rvalid (m_mmio_rvalid),
      .rready (m_mmio_rready)
  );

  spk_tb_dma #(
      .DATA_W(DATA_W)
  ) u_dma (
      .clk    (clk),
      .rst    (rst),
      .awid   (s_dma_awid),
      .awaddr (s_dma_awaddr),
      .awlen  (s_dma_awlen),
      .awsize (s_dma_awsize),
      .awburst(s_dma_awburst),
      .awuser (s_dma_awuser),
      .awvalid(s_dma_awvalid),
      .awready(s_dma_awready),
      .wdata  (s_dma_wdata),
      .wstrb  (s_dma_wstrb),
      .wlast  (s_dma_wlast),
      .wvalid (s_dma_wvalid),
      .wready (s_dma_wready),
      .bid    (s_dma_bid),
      .bresp  (s_dma_bresp),
      .bvalid (s_dma_bvalid),
      .bready (s_dma_bready),
      .arid   (s_dma_arid),
      .araddr (s_dma_araddr),
      .arlen  (s_dma_arlen),
      .arsize (s_dma_arsize),
      .arburst(s_dma_arburst),
      .aruser (s_dma_aruser),
      .arvalid(s_dma_arvalid),
      .arready(s_dma_arready),
      .rid    (s_dma_rid),
      .rdata  (s_dma_rdata),
      .rresp  (s_dma_rresp),
      .rlast  (s_dma_rlast),
      .rvalid (s_dma_rvalid),
      .rready (s_dma_rready)
  );

  spk_tb_apb u_apb (
      .clk    (clk),
      .rst    (rst),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  // --------------------------------------------------------------------------
  // Accelerator scrub acknowledge
  // --------------------------------------------------------------------------
  int scrub_delay[FUNC_N];
  int scrubs_done = 0;
  bit [FUNC_N-1:0] scrub_hold = '0;

  always @(posedge clk) begin
    if (rst) begin
      scrub_ack <= '0;
      foreach (scrub_delay[f]) scrub_delay[f] = 0;
    end else begin
      for (int f = 0; f < FUNC_N; f++) begin
        if (scrub_req[f] != scrub_ack[f] && !scrub_hold[f]) begin
          if (scrub_delay[f] == 0) scrub_delay[f] = $urandom_range(12, 2);
          scrub_delay[f]--;
          if (scrub_delay[f] == 0) begin
            scrub_ack[f] <= scrub_req[f];
            if (!scrub_req[f]) scrubs_done++;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Host completions for DMA reads
  // --------------------------------------------------------------------------
  bit cpl_pump = 1;
  int cpl_gap = 2;

  always @(posedge clk) begin
    if (!rst && !link_reset && cpl_pump && cycle % cpl_gap == 0 && u_link.queue.size() < 2)
      begin
      string answer;
      answer = py("cpl_pop");
      if (answer != "none" && answer != "error") u_link.push(answer);
    end
  end

  // --------------------------------------------------------------------------
  // Fences and MMIO requests per function
  // --------------------------------------------------------------------------
  int mmio_aw_count[FUNC_N];
  int mmio_ar_count[FUNC_N];

  always @(posedge clk) begin
    while (u_link.fence_func.size() != 0)
      u_dut.u_top_chk.mark_fence(u_link.fence_func.pop_front(), u_link.fence_cycle.pop_front());
    if (m_mmio_awvalid && m_mmio_awready && m_mmio_awuser < FUNC_N)
      mmio_aw_count[m_mmio_awuser]++;
    if (m_mmio_arvalid && m_mmio_arready && m_mmio_aruser < FUNC_N)
      mmio_ar_count[m_mmio_aruser]++;
  end

  // --------------------------------------------------------------------------
  // Open AXI bursts and accesses in the first cycle after link_reset
  // --------------------------------------------------------------------------
  bit dma_w_open = 0;
  bit dma_r_open = 0;
  bit mmio_w_open = 0;
  bit mmio_r_open = 0;
  bit was_link_reset = 0;
  bit [2:0] first_after_link_reset = '0;

  always @(posedge clk) begin
    if (s_dma_wvalid && s_dma_wready) dma_w_open <= !s_dma_wlast;
    if (s_dma_rvalid && s_dma_rready) dma_r_open <= !s_dma_rlast;
    if (m_mmio_wvalid && m_mmio_wready) mmio_w_open <= !m_mmio_wlast;
    if (m_mmio_rvalid && m_mmio_rready) mmio_r_open <= !m_mmio_rlast;
    was_link_reset <= link_reset;
    if (was_link_reset && !link_reset)
      first_after_link_reset <= {s_apb_psel, s_dma_awvalid, s_dma_arvalid};
  end

  // --------------------------------------------------------------------------
  // Accelerator interrupt requests
  // --------------------------------------------------------------------------
  // Each entry is {function, vector}. The model decides a request in the cycle
  // that s_msix takes it.
  bit [15:0] msix_queue[$];
  int msix_taken = 0;
  int msix_gap_pct = 0;
  bit msix_offer_at_reset_end = 0;

  // Requests of this function are taken while its command may or may not
  // have changed its state, so the model accepts either outcome
  int msix_free_func = -1;

  always @(posedge clk) begin
    if (rst && !msix_offer_at_reset_end) begin
      s_msix_valid <= 1'b0;
      s_msix_func <= 8'd0;
      s_msix_vector <= 8'd0;
    end else begin
      msix_offer_at_reset_end <= 1'b0;
      if (s_msix_valid && s_msix_ready) begin
        if (int'(s_msix_func) == msix_free_func)
          void'(py($sformatf("msix_free %0d %0d", s_msix_func, s_msix_vector)));
        else void'(py($sformatf("msix %0d %0d", s_msix_func, s_msix_vector)));
        msix_taken++;
      end
      if ((!s_msix_valid || s_msix_ready) && msix_queue.size() != 0
          && $urandom_range(99) >= msix_gap_pct) begin
        bit [15:0] item;
        item = msix_queue.pop_front();
        s_msix_valid <= 1'b1;
        s_msix_func <= item[15:8];
        s_msix_vector <= item[7:0];
      end else if (s_msix_ready) begin
        s_msix_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Link trace
  // --------------------------------------------------------------------------
  bit trace = 0;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && s_rx_valid && s_rx_ready)
      $display("%0d rx sop %b eop %b ptr %o %h", cycle, s_rx_sop, s_rx_eop, s_rx_eop_ptr,
               s_rx_data[255:0]);
    if (trace && m_tx_valid && m_tx_ready)
      $display("%0d tx sop %b eop %b ptr %o %h", cycle, m_tx_sop, m_tx_eop, m_tx_eop_ptr,
               m_tx_data[255:0]);
    if (trace && (rx_fc_ph_ret || rx_fc_nph_ret || rx_fc_pd_ret != 0 || rx_fc_npd_ret != 0))
      $display("%0d credits ph %0d pd %0d nph %0d npd %0d", cycle, rx_fc_ph_ret, rx_fc_pd_ret,
               rx_fc_nph_ret, rx_fc_npd_ret);
  end

  // --------------------------------------------------------------------------
  // Common sequences
  // --------------------------------------------------------------------------
  string test_name;
  int seed;
  longint unsigned max_cycles;

  // Checks reported as results of their own names, apart from the test's
  string named_result[$];
  int named_passed[$];
  int named_failed[$];

  function automatic void named_check(input string name, input bit condition,
                                      input string what);
    int index;
    index = -1;
    foreach (named_result[i]) if (named_result[i] == name) index = i;
    if (index < 0) begin
      named_result.push_back(name);
      named_passed.push_back(0);
      named_failed.push_back(0);
      index = named_result.size() - 1;
    end
    if (condition) begin
      named_passed[index]++;
    end else begin
      named_failed[index]++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  task automatic finish_test();
    string answer;
    string field[$];
    int passed, failed, named_fails;
    answer = py("latency");
    $display("latency: %s", answer);
    answer = py("result");
    words(answer, field);
    passed = field[0].atoi() + sv_passed;
    failed = field[1].atoi() + sv_failed + u_dut.u_top_chk.failures;
    named_fails = 0;
    $display("cycles: %0d of %0d", cycle, max_cycles);
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    foreach (named_result[i]) begin
      $display("RESULT: %s %0d passed, %0d failed", named_result[i], named_passed[i],
               named_failed[i]);
      named_fails += named_failed[i];
    end
    if (failed != 0 || named_fails != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  // Receive credits still held once every request has finished
  task automatic check_credits_back();
    wait_cycles(64);
    check(u_link.rx_ret_ph == u_link.rx_used_ph && u_link.rx_ret_pd == u_link.rx_used_pd
          && u_link.rx_ret_nph == u_link.rx_used_nph && u_link.rx_ret_npd == u_link.rx_used_npd,
          $sformatf("receive credits not returned when idle: PH %0d/%0d PD %0d/%0d NPH %0d/%0d NPD %0d/%0d",
                    u_link.rx_ret_ph, u_link.rx_used_ph, u_link.rx_ret_pd, u_link.rx_used_pd,
                    u_link.rx_ret_nph, u_link.rx_used_nph, u_link.rx_ret_npd,
                    u_link.rx_used_npd));
  endtask

  initial begin
    // Diagnosis only: sends past the advertised receive credits
    if ($test$plusargs("no_credit_gate")) u_link.rx_credit_gate = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "top-enum";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    wait (cycle >= max_cycles || u_link.credit_stall > 4000);
    if (u_link.credit_stall > 4000)
      check(0, $sformatf("receive credits exhausted and never returned (PH %0d/%0d PD %0d/%0d NPH %0d/%0d NPD %0d/%0d)",
                         u_link.rx_ret_ph, u_link.rx_used_ph, u_link.rx_ret_pd, u_link.rx_used_pd,
                         u_link.rx_ret_nph, u_link.rx_used_nph, u_link.rx_ret_npd,
                         u_link.rx_used_npd));
    else
      check(0, $sformatf("watchdog: %s still running after %0d cycles", test_name, max_cycles));
    finish_test();
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic apply_reset(input int cycles = 8);
    rst <= 1;
    wait_cycles(cycles);
    void'(py("reset"));
    rst <= 0;
    @(posedge clk);
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data);
    u_apb.write(addr, data);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    u_apb.read(addr, data);
  endtask

  task automatic wait_zeroize();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
    end while (status[0] && polls < 2000);
    check(!status[0], "zeroization after reset never finished");
  endtask

  // Firmware command with the model's expected status
  string cmd_expected;
  int cmd_op;
  int cmd_func;

  task automatic fw_cmd_issue(input int op, input int func, input int stream = 0,
                              input int key_set = 0, input string extra = "");
    cmd_expected = py($sformatf("cmd %0d %0d %0d %0d %s", op, func, stream, key_set, extra));
    cmd_op = op;
    cmd_func = func;
    apb_write(REG_CMD, 32'(op) | 32'(func) << 8 | 32'(stream) << 16 | 32'(key_set) << 24);
  endtask

  task automatic fw_cmd_wait(input int timeout = 20000);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_CMD_STATUS, status);
      polls++;
    end while (status[0] && polls < timeout);
    check(!status[0], $sformatf("command %0d never ended", cmd_op));
    // LOCK, STOP and UNLOCK take effect in the model when their wait ends. The
    // status shown tells the model which requests of the function were held.
    cmd_expected = py($sformatf("cmd_done %0d", status[7:4]));
    check(status[7:4] == cmd_expected.atoi() && status[11:8] == cmd_op,
          $sformatf("command %0d ended with status %0d, expected %s", cmd_op, status[7:4],
                    cmd_expected));
    // UNLOCK lowers the fence, so the fence checker lets the function go again
    if (cmd_op == OP_UNLOCK && status[7:4] == 0) u_dut.u_top_chk.clear_fence(cmd_func);
  endtask

  task automatic fw_cmd(input int op, input int func, input int stream = 0, input int key_set = 0,
                        input string extra = "");
    fw_cmd_issue(op, func, stream, key_set, extra);
    fw_cmd_wait();
  endtask

  task automatic fw_key(input int dir, input int stream, input int sub, input int key_set);
    fw_key_known(dir, stream, sub, key_set,
                 py($sformatf("key %0d %0d %0d %0d", dir, stream, sub, key_set)));
  endtask

  task automatic fw_key_known(input int dir, input int stream, input int sub, input int key_set,
                              input string answer);
    string field[$];
    logic [31:0] status;
    int polls;
    bit [31:0] dws[$];
    logic [63:0] counter;
    words(answer, field);
    hex_to_dws(field[0], dws);
    void'($sscanf(field[1], "%h", counter));
    for (int i = 0; i < 8; i++) apb_write(REG_KEY_DATA + 16'(4 * i), dws[i]);
    apb_write(REG_KEY_CTR_LO, counter[31:0]);
    apb_write(REG_KEY_CTR_HI, counter[63:32]);
    apb_write(REG_KEY_CTL, 32'(dir) | 32'(sub) << 1 | 32'(key_set) << 3 | 32'(stream) << 8);
    polls = 0;
    do begin
      apb_read(REG_KEY_STATUS, status);
      polls++;
    end while (status[0] && polls < 500);
    check(!status[0] && !status[1], $sformatf("key load %0d/%0d/%0d/%0d status %x", dir, stream,
                                              sub, key_set, status));
    void'(py($sformatf("key_loaded %0d %0d %0d %0d", dir, stream, sub, key_set)));
  endtask

  task automatic stream_up(input int stream, input bit both_sets = 0);
    for (int dir = 0; dir < 2; dir++)
      for (int sub = 0; sub < 3; sub++) begin
        fw_key(dir, stream, sub, 0);
        if (both_sets) fw_key(dir, stream, sub, 1);
      end
    fw_cmd(OP_STREAM_ON, 0, stream);
  endtask

  task automatic bring_up(input int func, input int stream);
    fw_cmd(OP_BIND, func, stream);
    fw_cmd(OP_LOCK, func);
    fw_cmd(OP_START, func);
  endtask

  task automatic check_if_status(input int func);
    logic [31:0] value;
    string field[$];
    logic [31:0] expected, mask;
    apb_read(REG_IF_STATUS + 16'(4 * func), value);
    words(py($sformatf("if_status %0d", func)), field);
    void'($sscanf(field[0], "%h", expected));
    void'($sscanf(field[1], "%h", mask));
    check((value & mask) == expected, $sformatf("IF_STATUS[%0d] is %08x, expected %08x mask %08x",
                                              func, value, expected, mask));
  endtask

  task automatic check_stream_status(input int stream);
    logic [31:0] value, expected;
    apb_read(REG_STREAM_STATUS + 16'(4 * stream), value);
    void'($sscanf(py($sformatf("stream_status %0d", stream)), "%h", expected));
    check(value == expected, $sformatf("STREAM_STATUS[%0d] is %08x, expected %08x", stream, value,
                                     expected));
  endtask

  // Host requests
  task automatic host(input string command);
    string answer;
    answer = py(command);
    if (answer != "error") u_link.push(answer);
  endtask

  function automatic bit quiet_now();
    return !u_link.busy() && !u_dma.busy() && !u_mmio.busy() && msix_queue.size() == 0
           && !s_msix_valid;
  endfunction

  task automatic wait_idle(input int timeout = 20000);
    string left;
    int waited;
    waited = 0;
    left = "";
    while (waited < timeout) begin
      wait_cycles(16);
      waited += 16;
      if (quiet_now()) begin
        left = py("idle");
        if (left == "idle") break;
      end
    end
    wait_cycles(32);
    if (left != "idle") left = py("idle");
    check(left == "idle" && quiet_now(), $sformatf("traffic never finished: %s%s%s%s", left,
                                                   u_link.busy() ? " link" : "",
                                                   u_dma.busy() ? " dma" : "",
                                                   u_mmio.busy() ? " mmio" : ""));
  endtask

  // Host enumeration: BARs, memory and bus master, VFs
  task automatic enumerate(input int num_vfs);
    host($sformatf("cfg_wr 0 0x10 15 %0d", PF_BAR[31:0]));
    host("cfg_wr 0 0x14 15 0");
    host("cfg_wr 0 0x04 3 6");
    host($sformatf("cfg_wr 0 0x150 3 %0d", num_vfs));
    host($sformatf("cfg_wr 0 0x164 15 %0d", VF_BAR[31:0]));
    host("cfg_wr 0 0x168 15 0");
    host("cfg_wr 0 0x148 3 9");
    wait_idle();
    for (int f = 1; f <= num_vfs; f++) host($sformatf("cfg_wr %0d 0x04 3 4", f));
    wait_idle();
  endtask

  `include "spk_tb_tests.svh"
  `include "spk_tb_perf.svh"
  `include "spk_tb_tests_lock.svh"
  `include "spk_tb_tests_msix.svh"
  `include "spk_tb_tests_fence.svh"
  `include "spk_tb_tests_rx.svh"
  `include "spk_tb_tests_keys.svh"
  `include "spk_tb_tests_random_logs.svh"
  `include "spk_tb_tests_random.svh"
  `include "spk_tb_tests_random_block.svh"
  `include "spk_tb_tests_cover.svh"
  `include "spk_tb_tests_cpl.svh"
  `include "spk_tb_tests_cpl_end.svh"
  `include "spk_tb_tests_resets.svh"
  `include "spk_tb_tests_status.svh"
  `include "spk_tb_tests_corner.svh"
  `include "spk_tb_tests_scrub.svh"
  `include "spk_tb_tests_aer_write.svh"
  `include "spk_tb_tests_hold.svh"
  `include "spk_tb_tests_hold_sweep.svh"
  `include "spk_tb_tests_hold_msix.svh"
  `include "spk_tb_tests_lock_busy.svh"
  `include "spk_tb_tests_hold_steady.svh"
  `include "spk_tb_tests_cfg_bind.svh"

  // --------------------------------------------------------------------------
  // Test sequence
  // --------------------------------------------------------------------------
  // Every task call is inlined, so a process that held every test compiled
  // to one C++ function of 60 MB. Each group of tests is called from a
  // single-branch fork, which becomes a separate function. Verilator runs a
  // fork that is joined at once in the same order as inline code, with the
  // same random generator, so the tests see the same numbers as before.
  localparam int GROUP_BASIC    = 1;
  localparam int GROUP_RESET    = 2;
  localparam int GROUP_PERF     = 3;
  localparam int GROUP_MSIX     = 4;
  localparam int GROUP_AER      = 5;
  localparam int GROUP_KEYS     = 6;
  localparam int GROUP_RANDOM   = 7;
  localparam int GROUP_LOCK     = 8;
  localparam int GROUP_FENCE    = 9;
  localparam int GROUP_TEARDOWN = 10;
  localparam int GROUP_RX       = 11;
  localparam int GROUP_COVER    = 12;
  localparam int GROUP_SWEEP    = 13;
  localparam int GROUP_RESETS   = 14;
  localparam int GROUP_STATUS   = 15;
  localparam int GROUP_CORNER   = 16;
  localparam int GROUP_SCRUB    = 17;
  localparam int GROUP_HOLD     = 18;
  localparam int GROUP_AER_WRITE = 19;
  localparam int GROUP_HOLD_SWEEP = 20;
  localparam int GROUP_HOLD_MSIX = 21;
  localparam int GROUP_LOCK_BUSY = 22;
  localparam int GROUP_HOLD_STEADY = 23;
  localparam int GROUP_CFG_BIND = 24;

  function automatic int group_of(input string name);
    if (is_rx_test(name)) return GROUP_RX;
    if (cover_test(name)) return GROUP_COVER;
    if (resets_test(name)) return GROUP_RESETS;
    if (status_test(name)) return GROUP_STATUS;
    if (corner_test(name)) return GROUP_CORNER;
    if (scrub_test(name)) return GROUP_SCRUB;
    if (aer_write_test(name)) return GROUP_AER_WRITE;
    if (hold_test(name)) return GROUP_HOLD;
    if (hold_sweep_test(name)) return GROUP_HOLD_SWEEP;
    if (hold_msix_test(name)) return GROUP_HOLD_MSIX;
    if (lock_busy_test(name)) return GROUP_LOCK_BUSY;
    if (hold_steady_test(name)) return GROUP_HOLD_STEADY;
    if (cfg_bind_test(name)) return GROUP_CFG_BIND;
    case (name)
      "top-enum", "top-enum-sim", "top-mmio-clear", "top-mmio-small", "top-dma-clear",
          "top-stream", "top-stream-small", "top-stream-sim", "top-lock-drain", "top-forge":
        return GROUP_BASIC;
      "top-reset", "top-link-reset", "top-credits", "top-special", "top-counter-max",
          "top-review":
        return GROUP_RESET;
      "top-perf-posted", "top-perf-cpl", "top-perf-mixed", "top-perf-events": return GROUP_PERF;
      "top-msix", "top-msix-small", "top-msix-burst": return GROUP_MSIX;
      "top-aer", "top-aer-timeout", "top-doe", "top-doe-small": return GROUP_AER;
      "top-key-reload", "top-key-zeroize", "top-keyset-hold", "top-rx-key-race",
          "top-rx-key-race-small":
        return GROUP_KEYS;
      "top-random", "top-random-2", "top-random-small", "top-random-block",
          "top-random-block-small":
        return GROUP_RANDOM;
      "top-keyset-beat", "top-lock-beat", "top-tag-fail", "top-counter-queue",
          "top-flr-reassign", "top-fence-write", "top-lock-wait", "top-quiesce-tx",
          "top-quiesce-tx-small":
        return GROUP_LOCK;
      "top-cpl-status-edge", "top-cpl-status-edge-small", "top-cpl-after-end",
          "top-cpl-after-end-small":
        return GROUP_LOCK;
      "top-fence-error", "top-fence-flr", "top-fence-stop", "top-fence-flr-error",
          "top-fence-pf-reset", "top-fence-vf-disable":
        return GROUP_FENCE;
      "top-link-reset-gcm", "top-link-reset-gcm-small", "top-link-reset-burst",
          "top-link-reset-burst-small":
        return GROUP_SWEEP;
      default: return GROUP_TEARDOWN;
    endcase
  endfunction

  initial begin
    void'(spk_py($sformatf("0 init %s %0d", BUILD, seed)));
    wait_cycles(2);
    apply_reset(short_power_up(test_name) ? 3 : 8);
    if (!short_power_up(test_name)) wait_zeroize();

    case (group_of(test_name))
      GROUP_BASIC:
        fork
          case (test_name)
            "top-enum", "top-enum-sim": test_enum();
            "top-mmio-clear", "top-mmio-small": test_mmio_clear();
            "top-dma-clear": test_dma_clear();
            "top-stream", "top-stream-small", "top-stream-sim": test_stream();
            "top-lock-drain": test_lock_drain();
            "top-forge": test_forge();
          endcase
        join
      GROUP_RESET:
        fork
          case (test_name)
            "top-reset": test_reset();
            "top-link-reset": test_link_reset();
            "top-credits": test_credits();
            "top-special": test_special();
            "top-counter-max": test_counter_max();
            "top-review": test_review();
          endcase
        join
      GROUP_PERF:
        fork
          run_perf(test_name);
        join
      GROUP_MSIX:
        fork
          case (test_name)
            "top-msix", "top-msix-small": test_msix();
            "top-msix-burst": test_msix_burst();
          endcase
        join
      GROUP_AER:
        fork
          case (test_name)
            "top-aer": test_aer();
            "top-aer-timeout": test_aer_timeout();
            "top-doe", "top-doe-small": test_doe();
          endcase
        join
      GROUP_KEYS:
        fork
          case (test_name)
            "top-key-reload": test_key_reload();
            "top-key-zeroize": test_key_zeroize();
            "top-keyset-hold": test_keyset_hold();
            "top-rx-key-race", "top-rx-key-race-small": test_rx_key_race();
          endcase
        join
      GROUP_RANDOM:
        fork
          case (test_name)
            "top-random-block", "top-random-block-small": test_random_block();
            default: test_random();
          endcase
        join
      GROUP_LOCK:
        fork
          case (test_name)
            "top-keyset-beat": test_keyset_beat();
            "top-lock-beat": test_lock_beat();
            "top-tag-fail": test_tag_fail();
            "top-counter-queue": test_counter_queue();
            "top-flr-reassign": test_flr_reassign();
            "top-fence-write": test_fence_write();
            "top-lock-wait": test_lock_wait();
            "top-quiesce-tx", "top-quiesce-tx-small": test_quiesce_tx();
            "top-cpl-status-edge", "top-cpl-status-edge-small": test_cpl_status_edge();
            "top-cpl-after-end", "top-cpl-after-end-small": test_cpl_after_end();
          endcase
        join
      GROUP_FENCE:
        fork
          case (test_name)
            "top-fence-error", "top-fence-flr", "top-fence-stop":
              test_fence_event(test_name.substr(10, test_name.len() - 1));
            "top-fence-flr-error": test_fence_flr_error();
            "top-fence-pf-reset", "top-fence-vf-disable":
              test_fence_pf_reset(test_name == "top-fence-pf-reset");
          endcase
        join
      GROUP_SWEEP:
        fork
          case (test_name)
            "top-link-reset-gcm", "top-link-reset-gcm-small": test_link_reset_gcm();
            "top-link-reset-burst", "top-link-reset-burst-small": test_link_reset_burst();
          endcase
        join
      GROUP_RX:
        fork
          run_test_rx(test_name);
        join
      GROUP_COVER:
        fork
          run_test_cover(test_name);
        join
      GROUP_RESETS:
        fork
          run_test_resets(test_name);
        join
      GROUP_STATUS:
        fork
          run_test_status(test_name);
        join
      GROUP_CORNER:
        fork
          run_test_corner(test_name);
        join
      GROUP_SCRUB:
        fork
          run_test_scrub(test_name);
        join
      GROUP_AER_WRITE:
        fork
          run_test_aer_write(test_name);
        join
      GROUP_HOLD:
        fork
          run_test_hold(test_name);
        join
      GROUP_HOLD_SWEEP:
        fork
          run_test_hold_sweep(test_name);
        join
      GROUP_HOLD_MSIX:
        fork
          run_test_hold_msix(test_name);
        join
      GROUP_LOCK_BUSY:
        fork
          run_test_lock_busy(test_name);
        join
      GROUP_HOLD_STEADY:
        fork
          run_test_hold_steady(test_name);
        join
      GROUP_CFG_BIND:
        fork
          run_test_cfg_bind(test_name);
        join
      // The other fence tests, and any name that no group takes
      default:
        fork
          case (test_name)
            "top-fence-tag-fail": test_fence_tag_fail();
            "top-fence-teardown": test_fence_teardown();
            "top-link-reset-axi": test_link_reset_axi();
            default: check(0, $sformatf("unknown test %s", test_name));
          endcase
        join
    endcase

    wait_idle();
    check_credits_back();
    finish_test();
  end

endmodule
