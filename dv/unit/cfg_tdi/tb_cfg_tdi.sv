// ============================================================================
// tb_cfg_tdi.sv : configuration space, interface states and APB map
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_cfg_tdi;

  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam KEY_W = `SPK_KEY_W(`SPK_STREAM_W);
  localparam KEY_N = 1 << KEY_W;
  localparam DATA_W = `SPK_DATA_W;
`ifdef SPK_SMALL
  localparam string NAME = "cfg_tdi_small";
`else
  localparam string NAME = "cfg_tdi_large";
`endif

  // --------------------------------------------------------------------------
  // Expected values, written from the specification
  // --------------------------------------------------------------------------
  localparam [1:0] ALLOW = 2'd0;
  localparam [1:0] IGNORE = 2'd1;
  localparam [1:0] ERROR = 2'd2;

  localparam [1:0] UNLOCKED = 2'd0;
  localparam [1:0] LOCKED = 2'd1;
  localparam [1:0] RUN = 2'd2;
  localparam [1:0] IF_ERROR = 2'd3;

  localparam [3:0] OP_BIND = 4'h1, OP_LOCK = 4'h2, OP_START = 4'h3, OP_STOP = 4'h4;
  localparam [3:0] OP_UNLOCK = 4'h5, OP_FAIL = 4'h6, OP_STREAM_ON = 4'h8, OP_STREAM_OFF = 4'h9;
  localparam [3:0] OP_KEYSET = 4'hA, OP_ZEROIZE = 4'hB;
  localparam [3:0] ST_OK = 4'h0, ST_BAD_STATE = 4'h1, ST_BAD_ARG = 4'h2, ST_BAD_STREAM = 4'h3;
  localparam [3:0] ST_KEY_INVALID = 4'h4, ST_BUSY = 4'h5;
  localparam [2:0] CAUSE_LOCKED_WR = 3'd1, CAUSE_FLR = 3'd2, CAUSE_STREAM = 3'd3;
  localparam [2:0] CAUSE_LINK = 3'd4, CAUSE_PF = 3'd5, CAUSE_FW = 3'd6;

  // configuration offsets as DW indices
  localparam int R_ID = 'h00 / 4, R_CMD = 'h04 / 4, R_CLASS = 'h08 / 4, R_CACHE = 'h0C / 4;
  localparam int R_BAR0 = 'h10 / 4, R_BAR1 = 'h14 / 4, R_CAPPTR = 'h34 / 4, R_INTR = 'h3C / 4;
  localparam int R_EXP = 'h40 / 4, R_DEVCAP = 'h44 / 4, R_DEVCTL = 'h48 / 4, R_LNKCTL = 'h50 / 4;
  localparam int R_DEVCTL2 = 'h68 / 4, R_MSIX = 'h80 / 4, R_MSIX_TBL = 'h84 / 4, R_MSIX_PBA = 'h88 / 4;
  localparam int R_VSEC = 'h90 / 4, R_VSEC_ST = 'h94 / 4, R_VSEC_GEN = 'h98 / 4;
  localparam int R_AER = 'h100 / 4, R_AER_STATUS = 'h104 / 4, R_AER_MASK = 'h108 / 4;
  localparam int R_AER_LOG3 = 'h128 / 4, R_AER_LAST = 'h13C / 4;
  localparam int R_SRIOV = 'h140 / 4, R_SRIOV_CAP = 'h144 / 4, R_SRIOV_CTRL = 'h148 / 4;
  localparam int R_SRIOV_VFS = 'h14C / 4, R_NUMVF = 'h150 / 4, R_VF_OFS = 'h154 / 4;
  localparam int R_VF_DID = 'h158 / 4, R_PGSUP = 'h15C / 4, R_PAGE = 'h160 / 4;
  localparam int R_VFBAR0 = 'h164 / 4, R_VFBAR1 = 'h168 / 4;
  localparam int R_DOE = 'h180 / 4, R_DOE_CTRL = 'h188 / 4, R_DOE_READ = 'h194 / 4;

  // extended capability headers
  localparam logic [31:0] AER_HEADER_PF = 32'h1402_0001, AER_HEADER_VF = 32'h0002_0001;
  localparam logic [31:0] SRIOV_HEADER = 32'h1801_0010, DOE_HEADER = 32'h0001_002E;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic link_reset = 1'b0;
  always #1 clk = ~clk;

  logic wf_valid = 1'b0;
  logic [FUNC_W-1:0] wf_func = '0;
  logic [9:0] wf_reg = '0;
  logic [3:0] wf_be = '0;
  logic [31:0] wf_data = '0;
  logic [7:0] wf_bus = '0;
  wire [1:0] wf_decision;
  wire wf_vfs, wf_all, wf_flr;

  logic cfg_req_valid = 1'b0;
  wire cfg_req_ready;
  logic cfg_req_write = 1'b0;
  logic [FUNC_W-1:0] cfg_req_func = '0;
  logic [9:0] cfg_req_reg = '0;
  logic [3:0] cfg_req_be = '0;
  logic [31:0] cfg_req_data = '0;
  logic [15:0] cfg_req_reqid = '0;
  logic [7:0] cfg_req_tag = '0;
  logic [1:0] cfg_req_wf = '0;
  logic [7:0] cfg_req_bus = '0;

  wire cpl_valid, cpl_data_valid, cpl_data_last, cpl_h4;
  logic cpl_ready = 1'b0, cpl_data_ready = 1'b0;
  wire [FUNC_W-1:0] cpl_func;
  wire [127:0] cpl_hdr;
  wire [10:0] cpl_len;
  wire [DATA_W-1:0] cpl_data;

  logic err_evt_valid = 1'b0;
  logic [FUNC_W-1:0] err_evt_func = '0;
  logic err_evt_vfs = 1'b0, err_evt_all = 1'b0, err_evt_flr = 1'b0;
  wire flr_start_valid, flr_evt_valid, vfe_clear_evt;
  wire [FUNC_W-1:0] flr_start_func, flr_evt_func;
  logic rx_sfail_valid = 1'b0, tx_sfail_valid = 1'b0;
  logic [STREAM_W-1:0] rx_sfail_stream = '0, tx_sfail_stream = '0;
  logic [2:0] rx_sfail_cause = '0, tx_sfail_cause = '0;
  logic [FUNC_N-1:0] txq_busy = '0, dma_busy = '0, rx_busy = '0, mmio_busy = '0;
  logic [FUNC_N-1:0] dma_axi_busy = '0;
  logic [FUNC_N-1:0] rx_busy_next;
  logic [FUNC_N-1:0] msix_take = '0;
  wire [FUNC_N-1:0] cfg_rx_busy;
  wire cfg_reset_pend;
  logic [KEY_N-1:0] rx_key_valid = '0, tx_key_valid = '0;
  wire kz_valid, kz_all;
  wire [STREAM_W-1:0] kz_stream;
  logic kz_busy = 1'b0;
  wire snap_req_valid, snap_req_ready, flr_reset_valid, flr_reset_ready;
  wire [FUNC_W-1:0] snap_req_func, flr_reset_func;
  wire  [  FUNC_N-1:0] scrub_req;
  logic [  FUNC_N-1:0] scrub_ack = '0;
  wire  [FUNC_N*2-1:0] if_state;
  wire [FUNC_N-1:0] if_bound, if_fence, if_dma_block, if_rx_block, if_wait, if_quiescent;
  wire [FUNC_N-1:0] if_rx_hold;
  wire [FUNC_N*STREAM_W-1:0] if_stream;
  wire [FUNC_N*3-1:0] if_cause;
  wire [STREAM_N-1:0] stream_active, stream_failed, stream_tx_set;
  wire [STREAM_N*3-1:0] stream_cause;
  wire evt_if_error, evt_stream_fail, evt_scrub_done;
  wire cmd_valid, cmd_arg, cmd_busy, cmd_done;
  wire [3:0] cmd_op, cmd_status;
  wire [7:0] cmd_func, cmd_stream;
  wire snap_rd_valid, snap_rd_done;
  wire [FUNC_W-1:0] snap_rd_func;
  wire [2:0] snap_rd_word;
  wire [31:0] snap_rd_data;

  logic psel = 1'b0, penable = 1'b0, pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  wire  [31:0] prdata;
  wire pready, pslverr, irq;

  wire kw_valid, kw_dir;
  logic kw_ready = 1'b1, kw_busy = 1'b0, kw_refused = 1'b0;
  wire [KEY_W-1:0] kw_key;
  wire [255:0] kw_data;
  wire [63:0] kw_ctr;
  logic [31:0] rx_discard_count = 32'h0000_1234;

  wire [7:0] cfg_bus;
  wire [FUNC_N-1:0] cfg_mem_en, cfg_bm_en, cfg_relaxed_en, cfg_msix_en, cfg_msix_mask;
  wire [3*FUNC_N-1:0] cfg_mps, cfg_mrrs;
  wire [63:0] cfg_pf_bar0, cfg_vf_bar0;
  wire cfg_vf_en, cfg_vf_mse;
  wire [15:0] cfg_num_vfs;
  wire [FUNC_N*4-1:0] cfg_err_en;
  wire cfg_serr_en;
  wire func_reset_valid;
  wire [FUNC_W-1:0] func_reset_func;

  wire aer_cfg_valid, aer_cfg_write;
  wire [FUNC_W-1:0] aer_cfg_func;
  wire [3:0] aer_cfg_reg, aer_cfg_be;
  wire [31:0] aer_cfg_data;
  logic aer_cfg_done = 1'b0;
  logic [31:0] aer_cfg_rdata = '0;
  wire doe_cfg_valid, doe_cfg_write;
  wire [2:0] doe_cfg_reg;
  wire [3:0] doe_cfg_be;
  wire [31:0] doe_cfg_data;
  logic doe_cfg_done = 1'b0;
  logic [31:0] doe_cfg_rdata = '0;
  wire sta_clr_valid;
  wire [FUNC_W-1:0] sta_clr_func;
  wire [4:0] sta_clr_pci;
  wire [2:0] sta_clr_devsta;
  logic [FUNC_N*5-1:0] err_pci_status = '0;
  logic [FUNC_N*3-1:0] err_devsta = '0;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  // A request at the filter port is in the router's first stage
  always_comb rx_busy_next = wf_valid ? FUNC_N'(1) << wf_func : '0;

  spk_cfg #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_W(STREAM_W),
      .DATA_W(DATA_W),
      .VENDOR_ID(16'h1234)
  ) u_cfg (
      .clk(clk),
      .rst(rst),
      .link_reset(link_reset),
      .wf_valid(wf_valid),
      .wf_func(wf_func),
      .wf_reg(wf_reg),
      .wf_be(wf_be),
      .wf_data(wf_data),
      .wf_bus(wf_bus),
      .wf_decision(wf_decision),
      .wf_vfs(wf_vfs),
      .wf_all(wf_all),
      .wf_flr(wf_flr),
      .flr_start_valid(flr_start_valid),
      .flr_start_func(flr_start_func),
      .cfg_req_valid(cfg_req_valid),
      .cfg_req_ready(cfg_req_ready),
      .cfg_req_write(cfg_req_write),
      .cfg_req_func(cfg_req_func),
      .cfg_req_reg(cfg_req_reg),
      .cfg_req_be(cfg_req_be),
      .cfg_req_data(cfg_req_data),
      .cfg_req_reqid(cfg_req_reqid),
      .cfg_req_tag(cfg_req_tag),
      .cfg_req_attr(3'd0),
      .cfg_req_tc(3'd0),
      .cfg_req_wf(cfg_req_wf),
      .cfg_req_bus(cfg_req_bus),
      .cfg_cpl_tx_valid(cpl_valid),
      .cfg_cpl_tx_ready(cpl_ready),
      .cfg_cpl_tx_func(cpl_func),
      .cfg_cpl_tx_hdr(cpl_hdr),
      .cfg_cpl_tx_h4(cpl_h4),
      .cfg_cpl_tx_len_dw(cpl_len),
      .cfg_cpl_tx_data(cpl_data),
      .cfg_cpl_tx_data_valid(cpl_data_valid),
      .cfg_cpl_tx_data_ready(cpl_data_ready),
      .cfg_cpl_tx_data_last(cpl_data_last),
      .if_state(if_state),
      .if_bound(if_bound),
      .if_stream(if_stream),
      .dma_busy(dma_busy),
      .flr_evt_valid(flr_evt_valid),
      .flr_evt_func(flr_evt_func),
      .vfe_clear_evt(vfe_clear_evt),
      .flr_reset_valid(flr_reset_valid),
      .flr_reset_func(flr_reset_func),
      .flr_reset_ready(flr_reset_ready),
      .snap_req_valid(snap_req_valid),
      .snap_req_func(snap_req_func),
      .snap_req_ready(snap_req_ready),
      .cfg_rx_busy(cfg_rx_busy),
      .cfg_reset_pend(cfg_reset_pend),
      .snap_rd_valid(snap_rd_valid),
      .snap_rd_func(snap_rd_func),
      .snap_rd_word(snap_rd_word),
      .snap_rd_done(snap_rd_done),
      .snap_rd_data(snap_rd_data),
      .cfg_bus(cfg_bus),
      .cfg_mem_en(cfg_mem_en),
      .cfg_bm_en(cfg_bm_en),
      .cfg_mps(cfg_mps),
      .cfg_mrrs(cfg_mrrs),
      .cfg_relaxed_en(cfg_relaxed_en),
      .cfg_pf_bar0(cfg_pf_bar0),
      .cfg_vf_bar0(cfg_vf_bar0),
      .cfg_vf_en(cfg_vf_en),
      .cfg_vf_mse(cfg_vf_mse),
      .cfg_num_vfs(cfg_num_vfs),
      .cfg_msix_en(cfg_msix_en),
      .cfg_msix_mask(cfg_msix_mask),
      .cfg_err_en(cfg_err_en),
      .cfg_serr_en(cfg_serr_en),
      .func_reset_valid(func_reset_valid),
      .func_reset_func(func_reset_func),
      .aer_cfg_valid(aer_cfg_valid),
      .aer_cfg_write(aer_cfg_write),
      .aer_cfg_func(aer_cfg_func),
      .aer_cfg_reg(aer_cfg_reg),
      .aer_cfg_be(aer_cfg_be),
      .aer_cfg_data(aer_cfg_data),
      .aer_cfg_done(aer_cfg_done),
      .aer_cfg_rdata(aer_cfg_rdata),
      .doe_cfg_valid(doe_cfg_valid),
      .doe_cfg_write(doe_cfg_write),
      .doe_cfg_reg(doe_cfg_reg),
      .doe_cfg_be(doe_cfg_be),
      .doe_cfg_data(doe_cfg_data),
      .doe_cfg_done(doe_cfg_done),
      .doe_cfg_rdata(doe_cfg_rdata),
      .sta_clr_valid(sta_clr_valid),
      .sta_clr_func(sta_clr_func),
      .sta_clr_pci(sta_clr_pci),
      .sta_clr_devsta(sta_clr_devsta),
      .err_pci_status(err_pci_status),
      .err_devsta(err_devsta)
  );

  spk_tdi #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W)
  ) u_tdi (
      .clk(clk),
      .rst(rst),
      .link_reset(link_reset),
      .cmd_valid(cmd_valid),
      .cmd_op(cmd_op),
      .cmd_func(cmd_func),
      .cmd_stream(cmd_stream),
      .cmd_arg(cmd_arg),
      .cmd_busy(cmd_busy),
      .cmd_done(cmd_done),
      .cmd_status(cmd_status),
      .err_evt_valid(err_evt_valid),
      .err_evt_func(err_evt_func),
      .err_evt_vfs(err_evt_vfs),
      .err_evt_all(err_evt_all),
      .err_evt_flr(err_evt_flr),
      .flr_start_valid(flr_start_valid),
      .flr_start_func(flr_start_func),
      .flr_evt_valid(flr_evt_valid),
      .flr_evt_func(flr_evt_func),
      .vfe_clear_evt(vfe_clear_evt),
      .rx_sfail_valid(rx_sfail_valid),
      .rx_sfail_stream(rx_sfail_stream),
      .rx_sfail_cause(rx_sfail_cause),
      .tx_sfail_valid(tx_sfail_valid),
      .tx_sfail_stream(tx_sfail_stream),
      .tx_sfail_cause(tx_sfail_cause),
      .txq_busy(txq_busy | cfg_rx_busy),
      .dma_busy(dma_busy),
      .dma_axi_busy(dma_axi_busy),
      .rx_busy(rx_busy),
      .mmio_busy(mmio_busy),
      .rx_busy_next(rx_busy_next),
      .msix_take(msix_take),
      .cfg_reset_pend(cfg_reset_pend),
      .rx_key_valid(rx_key_valid),
      .tx_key_valid(tx_key_valid),
      .kz_valid(kz_valid),
      .kz_all(kz_all),
      .kz_stream(kz_stream),
      .kz_busy(kz_busy),
      .snap_req_valid(snap_req_valid),
      .snap_req_func(snap_req_func),
      .snap_req_ready(snap_req_ready),
      .flr_reset_valid(flr_reset_valid),
      .flr_reset_func(flr_reset_func),
      .flr_reset_ready(flr_reset_ready),
      .scrub_req(scrub_req),
      .scrub_ack(scrub_ack),
      .if_state(if_state),
      .if_bound(if_bound),
      .if_stream(if_stream),
      .if_fence(if_fence),
      .if_dma_block(if_dma_block),
      .if_rx_block(if_rx_block),
      .if_rx_hold(if_rx_hold),
      .if_cause(if_cause),
      .if_wait(if_wait),
      .if_quiescent(if_quiescent),
      .stream_active(stream_active),
      .stream_failed(stream_failed),
      .stream_tx_set(stream_tx_set),
      .stream_cause(stream_cause),
      .evt_if_error(evt_if_error),
      .evt_stream_fail(evt_stream_fail),
      .evt_scrub_done(evt_scrub_done)
  );

  spk_apb #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W),
      .LANES(`SPK_LANES),
      .TAG_W(`SPK_TAG_W)
  ) u_apb (
      .clk(clk),
      .rst(rst),
      .link_reset(link_reset),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_prdata(prdata),
      .s_apb_pready(pready),
      .s_apb_pslverr(pslverr),
      .irq(irq),
      .cmd_valid(cmd_valid),
      .cmd_op(cmd_op),
      .cmd_func(cmd_func),
      .cmd_stream(cmd_stream),
      .cmd_arg(cmd_arg),
      .cmd_done(cmd_done),
      .cmd_status(cmd_status),
      .kw_valid(kw_valid),
      .kw_ready(kw_ready),
      .kw_dir(kw_dir),
      .kw_key(kw_key),
      .kw_data(kw_data),
      .kw_ctr(kw_ctr),
      .kw_busy(kw_busy),
      .kw_refused(kw_refused),
      .kz_busy(kz_busy),
      .rx_key_valid(rx_key_valid),
      .tx_key_valid(tx_key_valid),
      .if_state(if_state),
      .if_bound(if_bound),
      .if_stream(if_stream),
      .if_fence(if_fence),
      .if_cause(if_cause),
      .if_wait(if_wait),
      .if_quiescent(if_quiescent),
      .scrub_req(scrub_req),
      .stream_active(stream_active),
      .stream_failed(stream_failed),
      .stream_tx_set(stream_tx_set),
      .stream_cause(stream_cause),
      .evt_if_error(evt_if_error),
      .evt_stream_fail(evt_stream_fail),
      .evt_scrub_done(evt_scrub_done),
      .snap_rd_valid(snap_rd_valid),
      .snap_rd_func(snap_rd_func),
      .snap_rd_word(snap_rd_word),
      .snap_rd_done(snap_rd_done),
      .snap_rd_data(snap_rd_data),
      .rx_discard_count(rx_discard_count),
      .doe_fw_valid(),
      .doe_fw_write(),
      .doe_fw_addr(),
      .doe_fw_wdata(),
      .doe_fw_done(doe_done),
      .doe_fw_rdata(doe_done ? 32'h0D0E_0000 : 32'd0),
      .doe_fw_evt(1'b0),
      .aer_evt(1'b0)
  );

  // --------------------------------------------------------------------------
  // Bookkeeping
  // --------------------------------------------------------------------------
  int npass = 0;
  int nfail = 0;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DOE unit stand-in, answering every access one cycle later
  logic doe_done;
  always @(posedge clk) doe_done <= !rst && u_apb.doe_fw_valid;

  task automatic check(input bit cond, input string what);
    if (cond) begin
      npass++;
    end else begin
      nfail++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [1:0] state_of(input int f);
    return if_state[f*2+:2];
  endfunction

  function automatic logic [2:0] cause_of(input int f);
    return if_cause[f*3+:3];
  endfunction

  // --------------------------------------------------------------------------
  // Models: completion sink, scrub responder, key store
  // --------------------------------------------------------------------------
  logic [127:0] cpl_hdr_q[$];
  logic [31:0] cpl_data_q[$];
  int cpl_func_q[$];
  bit backpressure = 1'b1;

  always @(negedge clk) begin
    cpl_ready      <= !backpressure || ($urandom % 3 != 0);
    cpl_data_ready <= !backpressure || ($urandom % 3 != 0);
  end

  always @(posedge clk) begin
    if (cpl_valid && cpl_ready) begin
      cpl_hdr_q.push_back(cpl_hdr);
      cpl_func_q.push_back(int'(cpl_func));
      if (cpl_len != 11'd0 && cpl_len != 11'd1) $display("FAIL: completion length %0d", cpl_len);
    end
    if (cpl_data_valid && cpl_data_ready) begin
      cpl_data_q.push_back(cpl_data[31:0]);
    end
  end

  // AER and DOE responders: plain register files answering two cycles after valid
  logic [31:0] aer_file[FUNC_N][16];
  logic [31:0] doe_file[8];
  int aer_count = 0, doe_count = 0;
  int aer_last_func = -1, aer_last_reg = -1;
  bit aer_last_write;
  logic [3:0] aer_last_be;
  logic [31:0] aer_last_data;
  int doe_last_reg = -1;
  bit doe_last_write;
  logic [31:0] aer_answer, doe_answer;
  logic aer_stage = 1'b0, doe_stage = 1'b0;

  function automatic logic [31:0] be_merge(input logic [31:0] old, input logic [31:0] d,
                                           input logic [3:0] be);
    logic [31:0] m = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    return (old & ~m) | (d & m);
  endfunction

  always @(posedge clk) begin
    aer_stage    <= aer_cfg_valid;
    aer_cfg_done <= aer_stage;
    doe_stage    <= doe_cfg_valid;
    doe_cfg_done <= doe_stage;
    aer_cfg_rdata <= aer_answer;
    doe_cfg_rdata <= doe_answer;
    if (aer_cfg_valid && !rst) begin
      aer_count++;
      aer_last_func  = int'(aer_cfg_func);
      aer_last_reg   = int'(aer_cfg_reg);
      aer_last_write = aer_cfg_write;
      aer_last_be    = aer_cfg_be;
      aer_last_data  = aer_cfg_data;
      if (aer_cfg_reg == 4'd0) begin
        aer_answer <= aer_cfg_func == '0 ? AER_HEADER_PF : AER_HEADER_VF;
      end else begin
        aer_answer <= aer_file[aer_cfg_func][aer_cfg_reg];
        if (aer_cfg_write) begin
          aer_file[aer_cfg_func][aer_cfg_reg] <=
              be_merge(aer_file[aer_cfg_func][aer_cfg_reg], aer_cfg_data, aer_cfg_be);
        end
      end
      check(!aer_stage && !aer_cfg_done, "AER access only while none is open");
    end
    if (doe_cfg_valid && !rst) begin
      doe_count++;
      doe_last_reg   = int'(doe_cfg_reg);
      doe_last_write = doe_cfg_write;
      check(u_cfg.op_func == '0, "DOE access for the PF only");
      doe_answer <= doe_cfg_reg == 3'd0 ? DOE_HEADER : doe_file[doe_cfg_reg];
      if (doe_cfg_write && doe_cfg_reg != 3'd0) begin
        doe_file[doe_cfg_reg] <= be_merge(doe_file[doe_cfg_reg], doe_cfg_data, doe_cfg_be);
      end
    end
  end

  initial begin
    for (int f = 0; f < FUNC_N; f++) for (int r = 0; r < 16; r++) aer_file[f][r] = '0;
    for (int r = 0; r < 8; r++) doe_file[r] = '0;
  end

  // Error status bits as the error unit keeps them, cleared by sta_clr and resets
  int sta_clr_count = 0;
  int func_reset_count = 0;
  int func_reset_last = -1;
  always @(posedge clk) begin
    if (sta_clr_valid && !rst) begin
      sta_clr_count++;
      err_pci_status[sta_clr_func*5+:5] <= err_pci_status[sta_clr_func*5+:5] & ~sta_clr_pci;
      err_devsta[sta_clr_func*3+:3]     <= err_devsta[sta_clr_func*3+:3] & ~sta_clr_devsta;
    end
    if (func_reset_valid && !rst) begin
      func_reset_count++;
      func_reset_last = int'(func_reset_func);
    end
  end

  bit scrub_auto = 1'b1;
  always @(posedge clk) begin
    if (scrub_auto) scrub_ack <= scrub_req;
  end

  // Zeroization takes a few cycles and invalidates the keys it covers
  int kz_count = 0;
  int kz_seen = 0;
  int kz_all_seen = 0;
  int kz_last_stream = -1;
  // The outputs hold random values until the first reset edge, so a request
  // is only taken out of reset
  always @(posedge clk) begin
    if (kz_valid && !rst) begin
      kz_seen++;
      if (kz_all) begin
        kz_all_seen++;
        rx_key_valid <= '0;
        tx_key_valid <= '0;
      end else begin
        kz_last_stream = int'(kz_stream);
        for (int k = 0; k < 8; k++) begin
          rx_key_valid[{kz_stream, 3'(k)}] <= 1'b0;
          tx_key_valid[{kz_stream, 3'(k)}] <= 1'b0;
        end
      end
      kz_busy  <= 1'b1;
      kz_count <= 6;
    end else if (kz_count > 0) begin
      kz_count <= kz_count - 1;
      if (kz_count == 1) kz_busy <= 1'b0;
    end
  end

  int kw_seen = 0;
  logic [KEY_W-1:0] kw_key_seen;
  logic kw_dir_seen;
  logic [255:0] kw_data_seen;
  logic [63:0] kw_ctr_seen;
  always @(posedge clk) begin
    if (kw_valid && kw_ready) begin
      kw_seen++;
      kw_key_seen  <= kw_key;
      kw_dir_seen  <= kw_dir;
      kw_data_seen <= kw_data;
      kw_ctr_seen  <= kw_ctr;
    end
  end

  task automatic set_keys(input int s, input bit set, input bit rx, input bit tx);
    @(negedge clk);
    for (int sub = 0; sub < 3; sub++) begin
      if (rx) rx_key_valid[{s[STREAM_W-1:0], 2'(sub), set}] = 1'b1;
      if (tx) tx_key_valid[{s[STREAM_W-1:0], 2'(sub), set}] = 1'b1;
    end
  endtask

  // --------------------------------------------------------------------------
  // APB firmware
  // --------------------------------------------------------------------------
  task automatic apb_access(input bit write, input logic [15:0] a, input logic [31:0] d,
                            output logic [31:0] rd, output bit err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = a;
    pwdata = d;
    @(negedge clk);
    penable = 1'b1;
    #0.2;
    while (!pready) begin
      @(negedge clk);
      #0.2;
    end
    rd  = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] a, input logic [31:0] d);
    logic [31:0] rd;
    bit err;
    apb_access(1'b1, a, d, rd, err);
    check(!err, $sformatf("APB write 0x%04x accepted", a));
  endtask

  task automatic apb_read(input logic [15:0] a, output logic [31:0] rd);
    bit err;
    apb_access(1'b0, a, 32'd0, rd, err);
    check(!err, $sformatf("APB read 0x%04x accepted", a));
  endtask

  task automatic cmd_issue(input logic [3:0] op, input int f, input int s, input bit arg);
    apb_write(16'h0020, {7'd0, arg, s[7:0], f[7:0], 4'd0, op});
  endtask

  task automatic cmd_wait(output logic [3:0] st, input int limit = 2000);
    logic [31:0] rd;
    int n = 0;
    do begin
      apb_read(16'h0024, rd);
      n++;
    end while (rd[0] && n < limit);
    check(!rd[0], "command finished");
    st = rd[7:4];
  endtask

  task automatic cmd(input logic [3:0] op, input int f, input int s, input bit arg,
                     input logic [3:0] expect_st, input string what);
    logic [3:0] st;
    cmd_issue(op, f, s, arg);
    cmd_wait(st);
    check(st == expect_st, $sformatf("%s: status %0d, expected %0d", what, st, expect_st));
  endtask

  // --------------------------------------------------------------------------
  // Router stand-in
  // --------------------------------------------------------------------------
  logic [7:0] host_bus = 8'h3A;
  logic [7:0] next_tag = 8'h00;
  // A decision other than 3 replaces the filter's, as if taken before a lock
  logic [1:0] forced_wf = 2'd3;

  // Write-filter decision only, nothing is applied
  task automatic probe(input int f, input int r, input logic [3:0] be, input logic [31:0] d,
                       output logic [1:0] dec, output bit vfs, output bit all);
    @(negedge clk);
    wf_valid = 1'b1;
    wf_func = f[FUNC_W-1:0];
    wf_reg = r[9:0];
    wf_be = be;
    wf_data = d;
    wf_bus = host_bus;
    #0.2;
    dec = wf_decision;
    vfs = wf_vfs;
    all = wf_all;
    @(negedge clk);
    wf_valid = 1'b0;
  endtask

  task automatic expect_decision(input int f, input int r, input logic [3:0] be,
                                 input logic [31:0] d, input logic [1:0] expected,
                                 input bit expected_vfs, input string what);
    logic [1:0] dec;
    bit vfs, all;
    probe(f, r, be, d, dec, vfs, all);
    check(dec == expected && vfs == expected_vfs, $sformatf(
          "filter %s: f%0d reg 0x%03x be %b data %08x -> %0d vfs %0d, expected %0d vfs %0d",
          what,
          f,
          r * 4,
          be,
          d,
          dec,
          vfs,
          expected,
          expected_vfs
          ));
  endtask

  // Full configuration access through filter, event, request and completion.
  // A stalled router holds the write at the filter port for hold more cycles.
  task automatic cfg_access(input bit write, input int f, input int r, input logic [3:0] be,
                            input logic [31:0] d, output logic [31:0] rd, output logic [1:0] dec,
                            input int hold = 0);
    logic [127:0] hdr;
    logic [  7:0] tag;
    bit vfs, all;
    int n;
    tag = next_tag;
    next_tag = next_tag + 8'd1;
    @(negedge clk);
    wf_valid = write;
    wf_func = f[FUNC_W-1:0];
    wf_reg = r[9:0];
    wf_be = be;
    wf_data = d;
    wf_bus = host_bus;
    #0.2;
    dec = !write ? ALLOW : (forced_wf != 2'd3) ? forced_wf : wf_decision;
    // A forced decision was taken earlier with nothing locked
    vfs = forced_wf == 2'd3 && wf_vfs;
    all = forced_wf == 2'd3 && wf_all;
    err_evt_valid = write && (dec == ERROR || vfs || all);
    err_evt_func = f[FUNC_W-1:0];
    err_evt_vfs = vfs;
    err_evt_all = all;
    err_evt_flr = write && dec == ERROR && wf_flr;
    @(negedge clk);
    err_evt_valid = 1'b0;
    wait_cycles(hold);
    wf_valid = 1'b0;
    cfg_req_valid = 1'b1;
    cfg_req_write = write;
    cfg_req_func = f[FUNC_W-1:0];
    cfg_req_reg = r[9:0];
    cfg_req_be = be;
    cfg_req_data = d;
    cfg_req_reqid = 16'h0008;
    cfg_req_tag = tag;
    cfg_req_wf = dec;
    cfg_req_bus = host_bus;
    n = 0;
    while (!cfg_req_ready && n < 1000) begin
      @(negedge clk);
      n++;
    end
    @(negedge clk);
    cfg_req_valid = 1'b0;
    n = 0;
    while ((cpl_hdr_q.size() == 0 || (!write && cpl_data_q.size() == 0)) && n < 1000) begin
      @(negedge clk);
      n++;
    end
    check(cpl_hdr_q.size() != 0, "completion returned");
    hdr = cpl_hdr_q.pop_front();
    void'(cpl_func_q.pop_front());
    rd = write ? 32'd0 : cpl_data_q.pop_front();
    check(
        hdr[7:0] == (write ? 8'h0A : 8'h4A) && hdr[31:24] == (write ? 8'd0 : 8'd1) &&
          hdr[39:32] == u_cfg.bus && hdr[47:40] == 8'(f) && hdr[55:48] == 8'h00 &&
          hdr[63:56] == 8'h04 && hdr[71:64] == 8'h00 && hdr[79:72] == 8'h08 &&
          hdr[87:80] == tag && hdr[127:88] == '0,
        $sformatf("completion header %032x for f%0d reg 0x%03x", hdr, f, r * 4));
  endtask

  task automatic cfg_read(input int f, input int r, output logic [31:0] rd);
    logic [1:0] dec;
    cfg_access(1'b0, f, r, 4'hF, 32'd0, rd, dec);
  endtask

  task automatic cfg_write(input int f, input int r, input logic [3:0] be, input logic [31:0] d,
                           output logic [1:0] dec, input int hold = 0);
    logic [31:0] rd;
    cfg_access(1'b1, f, r, be, d, rd, dec, hold);
  endtask

  task automatic expect_read(input int f, input int r, input logic [31:0] mask,
                             input logic [31:0] expected, input string what);
    logic [31:0] rd;
    cfg_read(f, r, rd);
    check((rd & mask) == (expected & mask), $sformatf(
          "%s: f%0d reg 0x%03x read %08x, expected %08x", what, f, r * 4, rd, expected));
  endtask

  task automatic expect_write(input int f, input int r, input logic [3:0] be, input logic [31:0] d,
                              input logic [1:0] expected, input string what);
    logic [1:0] dec;
    cfg_write(f, r, be, d, dec);
    check(dec == expected, $sformatf("%s: decision %0d, expected %0d", what, dec, expected));
  endtask

  task automatic wait_state(input int f, input logic [1:0] st, input int limit = 500);
    int n = 0;
    while (state_of(
        f
    ) != st && n < limit) begin
      @(negedge clk);
      n++;
    end
  endtask

  // Lock one function on a stream, from unlocked and unbound
  task automatic bind_lock(input int f, input int s);
    cmd(OP_BIND, f, s, 0, ST_OK, $sformatf("BIND %0d %0d", f, s));
    cmd(OP_LOCK, f, s, 0, ST_OK, $sformatf("LOCK %0d", f));
    check(state_of(f) == LOCKED, $sformatf("function %0d locked", f));
  endtask

  task automatic stream_on(input int s);
    set_keys(s, 1'b0, 1'b1, 1'b1);
    cmd(OP_STREAM_ON, 0, s, 0, ST_OK, $sformatf("STREAM_ON %0d", s));
  endtask

  `include "tb_cfg_tdi_tests.svh"

endmodule
