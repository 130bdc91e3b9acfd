// ============================================================================
// spk_mmio.v : MMIO AXI4 master and read completions
// ============================================================================
`include "spk_defs.vh"

module spk_mmio #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter WQ_N   = 16,
    parameter RQ_N   = 8,
    parameter CQ_N   = 4
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // posted requests
    input  wire              mq_p_valid,
    output wire              mq_p_ready,
    input  wire [FUNC_W-1:0] mq_p_func,
    // DW-aligned address, length gives the beat count
    input  wire [      31:0] mq_p_addr,
    input  wire [      10:0] mq_p_len_dw,
    input  wire [       3:0] mq_p_fbe,
    input  wire [       3:0] mq_p_lbe,
    input  wire [      15:0] mq_p_reqid,
    input  wire [       7:0] mq_p_tag,
    input  wire [       2:0] mq_p_attr,
    input  wire [       2:0] mq_p_tc,
    // received header in header log order, DW 3 zero for a 3 DW header
    input  wire [     127:0] mq_p_hdr,
    input  wire [DATA_W-1:0] mq_p_data,
    input  wire              mq_p_data_valid,
    output wire              mq_p_data_ready,
    input  wire              mq_p_data_last,

    // non-posted requests
    input  wire              mq_np_valid,
    output wire              mq_np_ready,
    input  wire [FUNC_W-1:0] mq_np_func,
    input  wire [      31:0] mq_np_addr,
    input  wire [      10:0] mq_np_len_dw,
    input  wire [       3:0] mq_np_fbe,
    input  wire [       3:0] mq_np_lbe,
    input  wire [      15:0] mq_np_reqid,
    input  wire [       7:0] mq_np_tag,
    input  wire [       2:0] mq_np_attr,
    input  wire [       2:0] mq_np_tc,
    input  wire [     127:0] mq_np_hdr,
    input  wire [      15:0] mq_np_seq,

    // function state
    input wire [FUNC_N-1:0] if_fence,
    input wire [       7:0] cfg_bus,

    // AXI4 master
    output wire [ 3:0] m_mmio_awid,
    output wire [31:0] m_mmio_awaddr,
    output wire [ 7:0] m_mmio_awlen,
    output wire [ 2:0] m_mmio_awsize,
    output wire [ 1:0] m_mmio_awburst,
    output wire [ 7:0] m_mmio_awuser,
    output wire        m_mmio_awvalid,
    input  wire        m_mmio_awready,
    output wire [63:0] m_mmio_wdata,
    output wire [ 7:0] m_mmio_wstrb,
    output wire        m_mmio_wlast,
    output wire        m_mmio_wvalid,
    input  wire        m_mmio_wready,
    // one ID, so responses return in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] m_mmio_bid,
    // bit 1 marks both error responses
    input  wire [ 1:0] m_mmio_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        m_mmio_bvalid,
    output wire        m_mmio_bready,
    output wire [ 3:0] m_mmio_arid,
    output wire [31:0] m_mmio_araddr,
    output wire [ 7:0] m_mmio_arlen,
    output wire [ 2:0] m_mmio_arsize,
    output wire [ 1:0] m_mmio_arburst,
    output wire [ 7:0] m_mmio_aruser,
    output wire        m_mmio_arvalid,
    input  wire        m_mmio_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 3:0] m_mmio_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [63:0] m_mmio_rdata,
    input  wire [ 1:0] m_mmio_rresp,
    // beats are counted per request
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire        m_mmio_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        m_mmio_rvalid,
    output wire        m_mmio_rready,

    // read completions
    output wire              mmio_cpl_tx_valid,
    input  wire              mmio_cpl_tx_ready,
    output wire [FUNC_W-1:0] mmio_cpl_tx_func,
    output wire [     127:0] mmio_cpl_tx_hdr,
    output wire              mmio_cpl_tx_h4,
    output wire [      10:0] mmio_cpl_tx_len_dw,
    output wire [DATA_W-1:0] mmio_cpl_tx_data,
    output wire              mmio_cpl_tx_data_valid,
    input  wire              mmio_cpl_tx_data_ready,
    output wire              mmio_cpl_tx_data_last,

    // MSI-X table and PBA requests
    output wire              mx_req_valid,
    input  wire              mx_req_ready,
    output wire              mx_req_write,
    output wire [FUNC_W-1:0] mx_req_func,
    output wire [      19:2] mx_req_addr,
    output wire [      10:0] mx_req_len_dw,
    output wire [       3:0] mx_req_fbe,
    output wire [       3:0] mx_req_lbe,
    output wire [      63:0] mx_req_data,
    output wire [      15:0] mx_req_reqid,
    output wire [       7:0] mx_req_tag,
    output wire [       2:0] mx_req_attr,
    output wire [       2:0] mx_req_tc,
    output wire [     127:0] mx_req_hdr,

    // error events
    output wire              mmio_evt_valid,
    output wire [FUNC_W-1:0] mmio_evt_func,
    output wire [       3:0] mmio_evt_code,
    output wire [     127:0] mmio_evt_hdr,

    // ordering and quiescence
    output wire [      15:0] mmio_p_done_seq,
    output wire [FUNC_N-1:0] mmio_busy
);

  // MSI-X table and PBA offsets in BAR0
  localparam [22:0] PF_TABLE = 23'h000780;
  localparam [28:0] PF_PBA = 29'h0001F000;
  localparam [24:0] VF_TABLE = 25'h00001C0;
  localparam [28:0] VF_PBA = 29'h00001E00;

  wire flush = rst || link_reset;

  function msix_hit;
    input [FUNC_W-1:0] func;
    /* verilator lint_off UNUSEDSIGNAL */
    input [31:0] addr;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      if (func == {FUNC_W{1'b0}}) msix_hit = (addr[31:9] == PF_TABLE) || (addr[31:3] == PF_PBA);
      else msix_hit = (addr[31:7] == VF_TABLE) || (addr[31:3] == VF_PBA);
    end
  endfunction

  wire p_msix = msix_hit(mq_p_func, mq_p_addr);
  wire np_msix = msix_hit(mq_np_func, mq_np_addr);

  // --------------------------------------------------------------------------
  // MSI-X request stage
  // --------------------------------------------------------------------------
  reg              mx_valid_reg;
  reg              mx_write_reg;
  reg [FUNC_W-1:0] mx_func_reg;
  reg [      19:2] mx_addr_reg;
  reg [      10:0] mx_len_reg;
  reg [       3:0] mx_fbe_reg;
  reg [       3:0] mx_lbe_reg;
  reg [      63:0] mx_data_reg;
  reg [      15:0] mx_reqid_reg;
  reg [       7:0] mx_tag_reg;
  reg [       2:0] mx_attr_reg;
  reg [       2:0] mx_tc_reg;
  reg [     127:0] mx_hdr_reg;
  wire             mx_fire = mx_valid_reg && mx_req_ready;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire              np_take;
  wire              np_order_ok;
  wire              r_skip;
  wire              ar_held;
  wire [FUNC_W-1:0] ar_user;
  wire [FUNC_W-1:0] w_func;
  wire [       4:0] b_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Posted writes
  // --------------------------------------------------------------------------
  wire              mx_w_pend;
  wire              mx_w_go;
  wire [FUNC_W-1:0] mx_w_func;
  wire [      19:2] mx_w_addr;
  wire [      10:0] mx_w_len_dw;
  wire [       3:0] mx_w_fbe;
  wire [       3:0] mx_w_lbe;
  wire [      63:0] mx_w_data;
  wire [      15:0] mx_w_reqid;
  wire [       7:0] mx_w_tag;
  wire [       2:0] mx_w_attr;
  wire [       2:0] mx_w_tc;
  wire [     127:0] mx_w_hdr;
  wire              p_fire;
  wire              wq_pop;
  wire [FUNC_W-1:0] wq_pop_func;
  wire              b_stale;
  wire              w_orphan;
  wire              b_err;
  wire [FUNC_W-1:0] b_err_func;
  wire [     127:0] b_err_hdr;
  wire              mx_free = !mx_valid_reg && !mx_w_pend;

  spk_mmio_write #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .WQ_N  (WQ_N)
  ) u_write (
      .clk            (clk),
      .rst            (rst),
      .link_reset     (link_reset),
      .mq_p_valid     (mq_p_valid),
      .mq_p_ready     (mq_p_ready),
      .mq_p_func      (mq_p_func),
      .mq_p_addr      (mq_p_addr),
      .mq_p_len_dw    (mq_p_len_dw),
      .mq_p_fbe       (mq_p_fbe),
      .mq_p_lbe       (mq_p_lbe),
      .mq_p_reqid     (mq_p_reqid),
      .mq_p_tag       (mq_p_tag),
      .mq_p_attr      (mq_p_attr),
      .mq_p_tc        (mq_p_tc),
      .mq_p_hdr       (mq_p_hdr),
      .mq_p_data      (mq_p_data),
      .mq_p_data_valid(mq_p_data_valid),
      .mq_p_data_ready(mq_p_data_ready),
      .mq_p_data_last (mq_p_data_last),
      .p_msix         (p_msix),
      .if_fence       (if_fence),
      .m_mmio_awid    (m_mmio_awid),
      .m_mmio_awaddr  (m_mmio_awaddr),
      .m_mmio_awlen   (m_mmio_awlen),
      .m_mmio_awsize  (m_mmio_awsize),
      .m_mmio_awburst (m_mmio_awburst),
      .m_mmio_awuser  (m_mmio_awuser),
      .m_mmio_awvalid (m_mmio_awvalid),
      .m_mmio_awready (m_mmio_awready),
      .m_mmio_wdata   (m_mmio_wdata),
      .m_mmio_wstrb   (m_mmio_wstrb),
      .m_mmio_wlast   (m_mmio_wlast),
      .m_mmio_wvalid  (m_mmio_wvalid),
      .m_mmio_wready  (m_mmio_wready),
      .m_mmio_bresp   (m_mmio_bresp),
      .m_mmio_bvalid  (m_mmio_bvalid),
      .m_mmio_bready  (m_mmio_bready),
      .mx_busy        (mx_valid_reg),
      .mx_w_pend      (mx_w_pend),
      .mx_w_go        (mx_w_go),
      .mx_w_func      (mx_w_func),
      .mx_w_addr      (mx_w_addr),
      .mx_w_len_dw    (mx_w_len_dw),
      .mx_w_fbe       (mx_w_fbe),
      .mx_w_lbe       (mx_w_lbe),
      .mx_w_data      (mx_w_data),
      .mx_w_reqid     (mx_w_reqid),
      .mx_w_tag       (mx_w_tag),
      .mx_w_attr      (mx_w_attr),
      .mx_w_tc        (mx_w_tc),
      .mx_w_hdr       (mx_w_hdr),
      .p_fire         (p_fire),
      .wq_pop         (wq_pop),
      .wq_pop_func    (wq_pop_func),
      .p_done_seq     (mmio_p_done_seq),
      .b_stale        (b_stale),
      .w_orphan       (w_orphan),
      .b_err          (b_err),
      .b_err_func     (b_err_func),
      .b_err_hdr      (b_err_hdr),
      .w_func         (w_func),
      .b_count        (b_count)
  );

  // --------------------------------------------------------------------------
  // Read requests
  // --------------------------------------------------------------------------
  wire              np_fire;
  wire              np_mx;
  wire              cq_pop;
  wire              slot_unused;
  wire              skip_slot;
  wire              slot_ok;
  wire              r_stale;
  wire              rq_pop;
  wire              rq_empty;
  wire [FUNC_W-1:0] r_func;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      31:0] r_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      10:0] r_len;
  wire [       1:0] r_fb;
  wire [      12:0] r_bytes;
  wire [      15:0] r_reqid;
  wire [       7:0] r_tag;
  wire [       2:0] r_attr;
  wire [       2:0] r_tc;
  wire [      12:0] r_bytes_from_dw;
  wire [     127:0] r_hdr;
  wire [       9:0] r_beats;
  wire              r_cut;

  spk_mmio_read #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .RQ_N  (RQ_N),
      .CQ_N  (CQ_N)
  ) u_read (
      .clk            (clk),
      .rst            (rst),
      .link_reset     (link_reset),
      .mq_np_valid    (mq_np_valid),
      .mq_np_ready    (mq_np_ready),
      .mq_np_func     (mq_np_func),
      .mq_np_addr     (mq_np_addr),
      .mq_np_len_dw   (mq_np_len_dw),
      .mq_np_fbe      (mq_np_fbe),
      .mq_np_lbe      (mq_np_lbe),
      .mq_np_reqid    (mq_np_reqid),
      .mq_np_tag      (mq_np_tag),
      .mq_np_attr     (mq_np_attr),
      .mq_np_tc       (mq_np_tc),
      .mq_np_hdr      (mq_np_hdr),
      .mq_np_seq      (mq_np_seq),
      .np_msix        (np_msix),
      .if_fence       (if_fence),
      .p_done_seq     (mmio_p_done_seq),
      .b_stale        (b_stale),
      .mx_free        (mx_free),
      .np_fire        (np_fire),
      .np_take        (np_take),
      .np_mx          (np_mx),
      .np_order_ok    (np_order_ok),
      .m_mmio_arid    (m_mmio_arid),
      .m_mmio_araddr  (m_mmio_araddr),
      .m_mmio_arlen   (m_mmio_arlen),
      .m_mmio_arsize  (m_mmio_arsize),
      .m_mmio_arburst (m_mmio_arburst),
      .m_mmio_aruser  (m_mmio_aruser),
      .m_mmio_arvalid (m_mmio_arvalid),
      .m_mmio_arready (m_mmio_arready),
      .m_mmio_rlast   (m_mmio_rlast),
      .m_mmio_rvalid  (m_mmio_rvalid),
      .m_mmio_rready  (m_mmio_rready),
      .cq_pop         (cq_pop),
      .slot_unused    (slot_unused),
      .skip_slot      (skip_slot),
      .slot_ok        (slot_ok),
      .r_stale        (r_stale),
      .rq_pop         (rq_pop),
      .rq_empty       (rq_empty),
      .r_func         (r_func),
      .r_addr         (r_addr),
      .r_len          (r_len),
      .r_fb           (r_fb),
      .r_bytes        (r_bytes),
      .r_reqid        (r_reqid),
      .r_tag          (r_tag),
      .r_attr         (r_attr),
      .r_tc           (r_tc),
      .r_bytes_from_dw(r_bytes_from_dw),
      .r_hdr          (r_hdr),
      .r_beats        (r_beats),
      .r_cut          (r_cut),
      .ar_held        (ar_held),
      .ar_user        (ar_user)
  );

  // --------------------------------------------------------------------------
  // Read completions
  // --------------------------------------------------------------------------
  wire              rd_evt;
  wire [       2:0] rd_status;
  wire [FUNC_N-1:0] cpl_busy;

  spk_mmio_cpl #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .CQ_N  (CQ_N)
  ) u_cpl (
      .clk                   (clk),
      .rst                   (rst),
      .link_reset            (link_reset),
      .if_fence              (if_fence),
      .cfg_bus               (cfg_bus),
      .m_mmio_rdata          (m_mmio_rdata),
      .m_mmio_rresp          (m_mmio_rresp),
      .m_mmio_rvalid         (m_mmio_rvalid),
      .m_mmio_rready         (m_mmio_rready),
      .m_mmio_arvalid        (m_mmio_arvalid),
      .rq_empty              (rq_empty),
      .r_func                (r_func),
      .r_addr                (r_addr),
      .r_len                 (r_len),
      .r_fb                  (r_fb),
      .r_bytes               (r_bytes),
      .r_reqid               (r_reqid),
      .r_tag                 (r_tag),
      .r_attr                (r_attr),
      .r_tc                  (r_tc),
      .r_bytes_from_dw       (r_bytes_from_dw),
      .r_beats               (r_beats),
      .r_cut                 (r_cut),
      .r_stale               (r_stale),
      .rq_pop                (rq_pop),
      .slot_ok               (slot_ok),
      .cq_pop                (cq_pop),
      .slot_unused           (slot_unused),
      .skip_slot             (skip_slot),
      .r_skip                (r_skip),
      .rd_evt                (rd_evt),
      .rd_status             (rd_status),
      .mmio_cpl_tx_valid     (mmio_cpl_tx_valid),
      .mmio_cpl_tx_ready     (mmio_cpl_tx_ready),
      .mmio_cpl_tx_func      (mmio_cpl_tx_func),
      .mmio_cpl_tx_hdr       (mmio_cpl_tx_hdr),
      .mmio_cpl_tx_h4        (mmio_cpl_tx_h4),
      .mmio_cpl_tx_len_dw    (mmio_cpl_tx_len_dw),
      .mmio_cpl_tx_data      (mmio_cpl_tx_data),
      .mmio_cpl_tx_data_valid(mmio_cpl_tx_data_valid),
      .mmio_cpl_tx_data_ready(mmio_cpl_tx_data_ready),
      .mmio_cpl_tx_data_last (mmio_cpl_tx_data_last),
      .cpl_busy              (cpl_busy)
  );

  // --------------------------------------------------------------------------
  // MSI-X requests
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (flush) begin
      mx_valid_reg <= 1'b0;
    end else if (mx_w_go || np_mx) begin
      mx_valid_reg <= 1'b1;
    end else if (mx_fire) begin
      mx_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (mx_w_go) begin
      mx_write_reg <= 1'b1;
      mx_func_reg  <= mx_w_func;
      mx_addr_reg  <= mx_w_addr;
      mx_len_reg   <= mx_w_len_dw;
      mx_fbe_reg   <= mx_w_fbe;
      mx_lbe_reg   <= mx_w_lbe;
      mx_data_reg  <= mx_w_data;
      mx_reqid_reg <= mx_w_reqid;
      mx_tag_reg   <= mx_w_tag;
      mx_attr_reg  <= mx_w_attr;
      mx_tc_reg    <= mx_w_tc;
      mx_hdr_reg   <= mx_w_hdr;
    end else if (np_mx) begin
      mx_write_reg <= 1'b0;
      mx_func_reg  <= mq_np_func;
      mx_addr_reg  <= mq_np_addr[19:2];
      mx_len_reg   <= mq_np_len_dw;
      mx_fbe_reg   <= mq_np_fbe;
      mx_lbe_reg   <= mq_np_lbe;
      mx_data_reg  <= 64'd0;
      mx_reqid_reg <= mq_np_reqid;
      mx_tag_reg   <= mq_np_tag;
      mx_attr_reg  <= mq_np_attr;
      mx_tc_reg    <= mq_np_tc;
      mx_hdr_reg   <= mq_np_hdr;
    end
  end

  assign mx_req_valid  = mx_valid_reg;
  assign mx_req_write  = mx_write_reg;
  assign mx_req_func   = mx_func_reg;
  assign mx_req_addr   = mx_addr_reg;
  assign mx_req_len_dw = mx_len_reg;
  assign mx_req_fbe    = mx_fbe_reg;
  assign mx_req_lbe    = mx_lbe_reg;
  assign mx_req_data   = mx_data_reg;
  assign mx_req_reqid  = mx_reqid_reg;
  assign mx_req_tag    = mx_tag_reg;
  assign mx_req_attr   = mx_attr_reg;
  assign mx_req_tc     = mx_tc_reg;
  assign mx_req_hdr    = mx_hdr_reg;

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------
  spk_mmio_event #(
      .FUNC_W(FUNC_W),
      .WQ_N  (WQ_N)
  ) u_event (
      .clk           (clk),
      .rst           (rst),
      .link_reset    (link_reset),
      .b_err         (b_err),
      .b_err_func    (b_err_func),
      .b_err_hdr     (b_err_hdr),
      .rd_evt        (rd_evt),
      .rd_status     (rd_status),
      .r_func        (r_func),
      .r_hdr         (r_hdr),
      .mmio_evt_valid(mmio_evt_valid),
      .mmio_evt_func (mmio_evt_func),
      .mmio_evt_code (mmio_evt_code),
      .mmio_evt_hdr  (mmio_evt_hdr)
  );

  // --------------------------------------------------------------------------
  // Quiescence
  // --------------------------------------------------------------------------
  // Transactions left on AXI by a link reset keep every function busy
  reg [5:0] busy_cnt_reg[0:FUNC_N-1];
  wire orphan_busy = w_orphan || b_stale || r_stale;
  integer f;

  always @(posedge clk) begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      if (flush) begin
        busy_cnt_reg[f] <= 6'd0;
      end else begin
        busy_cnt_reg[f] <= busy_cnt_reg[f] + {5'd0, p_fire && mq_p_func == f[FUNC_W-1:0]} +
            {5'd0, np_fire && mq_np_func == f[FUNC_W-1:0]} -
            {5'd0, mx_fire && !mx_write_reg && mx_func_reg == f[FUNC_W-1:0]} -
            {5'd0, wq_pop && wq_pop_func == f[FUNC_W-1:0]} -
            {5'd0, rq_pop && r_func == f[FUNC_W-1:0]};
      end
    end
  end

  genvar b;
  generate
    for (b = 0; b < FUNC_N; b = b + 1) begin : g_busy
      assign mmio_busy[b] = (busy_cnt_reg[b] != 6'd0) ||
          orphan_busy || cpl_busy[b];
    end
  endgenerate

endmodule
