// ============================================================================
// tb_mmio.sv : MMIO master unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_mmio;

  // --------------------------------------------------------------------------
  // Build sizes
  // --------------------------------------------------------------------------
  localparam DATA_W = `SPK_DATA_W;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam DW_N = DATA_W / 32;
  localparam BUS = 8'h5C;

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg link_reset_seq = 1'b0;
  reg link_reset_start = 1'b0;
  wire link_reset = link_reset_seq || link_reset_start;
  always #1 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  string mode;
  string test_name;
  int count;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  reg mq_p_valid = 0;
  wire mq_p_ready;
  reg [FUNC_W-1:0] mq_p_func;
  reg [31:0] mq_p_addr;
  reg [10:0] mq_p_len_dw;
  reg [3:0] mq_p_fbe;
  reg [3:0] mq_p_lbe;
  reg [15:0] mq_p_reqid;
  reg [7:0] mq_p_tag;
  reg [2:0] mq_p_attr;
  reg [2:0] mq_p_tc;
  reg [127:0] mq_p_hdr;
  reg [DATA_W-1:0] mq_p_data;
  reg mq_p_data_valid = 0;
  wire mq_p_data_ready;
  reg mq_p_data_last;
  reg mq_np_valid = 0;
  wire mq_np_ready;
  reg [FUNC_W-1:0] mq_np_func;
  reg [31:0] mq_np_addr;
  reg [10:0] mq_np_len_dw;
  reg [3:0] mq_np_fbe;
  reg [3:0] mq_np_lbe;
  reg [15:0] mq_np_reqid;
  reg [7:0] mq_np_tag;
  reg [2:0] mq_np_attr;
  reg [2:0] mq_np_tc;
  reg [127:0] mq_np_hdr;
  reg [15:0] mq_np_seq;
  reg [FUNC_N-1:0] if_fence = 0;
  wire [3:0] m_mmio_awid;
  wire [31:0] m_mmio_awaddr;
  wire [7:0] m_mmio_awlen;
  wire [2:0] m_mmio_awsize;
  wire [1:0] m_mmio_awburst;
  wire [7:0] m_mmio_awuser;
  wire m_mmio_awvalid;
  reg m_mmio_awready = 0;
  wire [63:0] m_mmio_wdata;
  wire [7:0] m_mmio_wstrb;
  wire m_mmio_wlast;
  wire m_mmio_wvalid;
  reg m_mmio_wready = 0;
  reg [3:0] m_mmio_bid = 0;
  reg [1:0] m_mmio_bresp = 0;
  reg m_mmio_bvalid = 0;
  wire m_mmio_bready;
  wire [3:0] m_mmio_arid;
  wire [31:0] m_mmio_araddr;
  wire [7:0] m_mmio_arlen;
  wire [2:0] m_mmio_arsize;
  wire [1:0] m_mmio_arburst;
  wire [7:0] m_mmio_aruser;
  wire m_mmio_arvalid;
  reg m_mmio_arready = 0;
  reg [3:0] m_mmio_rid = 0;
  reg [63:0] m_mmio_rdata;
  reg [1:0] m_mmio_rresp;
  reg m_mmio_rlast;
  reg m_mmio_rvalid = 0;
  wire m_mmio_rready;
  wire mmio_cpl_tx_valid;
  reg mmio_cpl_tx_ready = 0;
  wire [FUNC_W-1:0] mmio_cpl_tx_func;
  wire [127:0] mmio_cpl_tx_hdr;
  wire mmio_cpl_tx_h4;
  wire [10:0] mmio_cpl_tx_len_dw;
  wire [DATA_W-1:0] mmio_cpl_tx_data;
  wire mmio_cpl_tx_data_valid;
  reg mmio_cpl_tx_data_ready = 0;
  wire mmio_cpl_tx_data_last;
  wire [15:0] mmio_p_done_seq;
  wire [FUNC_N-1:0] mmio_busy;
  wire mx_req_valid;
  reg mx_req_ready = 0;
  wire mx_req_write;
  wire [FUNC_W-1:0] mx_req_func;
  wire [19:2] mx_req_addr;
  wire [10:0] mx_req_len_dw;
  wire [3:0] mx_req_fbe;
  wire [3:0] mx_req_lbe;
  wire [63:0] mx_req_data;
  wire [15:0] mx_req_reqid;
  wire [7:0] mx_req_tag;
  wire [2:0] mx_req_attr;
  wire [2:0] mx_req_tc;
  wire [127:0] mx_req_hdr;
  wire mmio_evt_valid;
  wire [FUNC_W-1:0] mmio_evt_func;
  wire [3:0] mmio_evt_code;
  wire [127:0] mmio_evt_hdr;

  spk_mmio dut (
      .clk                   (clk),
      .rst                   (rst),
      .link_reset            (link_reset),
      .mq_p_valid            (mq_p_valid),
      .mq_p_ready            (mq_p_ready),
      .mq_p_func             (mq_p_func),
      .mq_p_addr             (mq_p_addr),
      .mq_p_len_dw           (mq_p_len_dw),
      .mq_p_fbe              (mq_p_fbe),
      .mq_p_lbe              (mq_p_lbe),
      .mq_p_reqid            (mq_p_reqid),
      .mq_p_tag              (mq_p_tag),
      .mq_p_attr             (mq_p_attr),
      .mq_p_tc               (mq_p_tc),
      .mq_p_hdr              (mq_p_hdr),
      .mq_p_data             (mq_p_data),
      .mq_p_data_valid       (mq_p_data_valid),
      .mq_p_data_ready       (mq_p_data_ready),
      .mq_p_data_last        (mq_p_data_last),
      .mq_np_valid           (mq_np_valid),
      .mq_np_ready           (mq_np_ready),
      .mq_np_func            (mq_np_func),
      .mq_np_addr            (mq_np_addr),
      .mq_np_len_dw          (mq_np_len_dw),
      .mq_np_fbe             (mq_np_fbe),
      .mq_np_lbe             (mq_np_lbe),
      .mq_np_reqid           (mq_np_reqid),
      .mq_np_tag             (mq_np_tag),
      .mq_np_attr            (mq_np_attr),
      .mq_np_tc              (mq_np_tc),
      .mq_np_hdr             (mq_np_hdr),
      .mq_np_seq             (mq_np_seq),
      .if_fence              (if_fence),
      .cfg_bus               (BUS),
      .m_mmio_awid           (m_mmio_awid),
      .m_mmio_awaddr         (m_mmio_awaddr),
      .m_mmio_awlen          (m_mmio_awlen),
      .m_mmio_awsize         (m_mmio_awsize),
      .m_mmio_awburst        (m_mmio_awburst),
      .m_mmio_awuser         (m_mmio_awuser),
      .m_mmio_awvalid        (m_mmio_awvalid),
      .m_mmio_awready        (m_mmio_awready),
      .m_mmio_wdata          (m_mmio_wdata),
      .m_mmio_wstrb          (m_mmio_wstrb),
      .m_mmio_wlast          (m_mmio_wlast),
      .m_mmio_wvalid         (m_mmio_wvalid),
      .m_mmio_wready         (m_mmio_wready),
      .m_mmio_bid            (m_mmio_bid),
      .m_mmio_bresp          (m_mmio_bresp),
      .m_mmio_bvalid         (m_mmio_bvalid),
      .m_mmio_bready         (m_mmio_bready),
      .m_mmio_arid           (m_mmio_arid),
      .m_mmio_araddr         (m_mmio_araddr),
      .m_mmio_arlen          (m_mmio_arlen),
      .m_mmio_arsize         (m_mmio_arsize),
      .m_mmio_arburst        (m_mmio_arburst),
      .m_mmio_aruser         (m_mmio_aruser),
      .m_mmio_arvalid        (m_mmio_arvalid),
      .m_mmio_arready        (m_mmio_arready),
      .m_mmio_rid            (m_mmio_rid),
      .m_mmio_rdata          (m_mmio_rdata),
      .m_mmio_rresp          (m_mmio_rresp),
      .m_mmio_rlast          (m_mmio_rlast),
      .m_mmio_rvalid         (m_mmio_rvalid),
      .m_mmio_rready         (m_mmio_rready),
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
      .mx_req_valid          (mx_req_valid),
      .mx_req_ready          (mx_req_ready),
      .mx_req_write          (mx_req_write),
      .mx_req_func           (mx_req_func),
      .mx_req_addr           (mx_req_addr),
      .mx_req_len_dw         (mx_req_len_dw),
      .mx_req_fbe            (mx_req_fbe),
      .mx_req_lbe            (mx_req_lbe),
      .mx_req_data           (mx_req_data),
      .mx_req_reqid          (mx_req_reqid),
      .mx_req_tag            (mx_req_tag),
      .mx_req_attr           (mx_req_attr),
      .mx_req_tc             (mx_req_tc),
      .mx_req_hdr            (mx_req_hdr),
      .mmio_evt_valid        (mmio_evt_valid),
      .mmio_evt_func         (mmio_evt_func),
      .mmio_evt_code         (mmio_evt_code),
      .mmio_evt_hdr          (mmio_evt_hdr),
      .mmio_p_done_seq       (mmio_p_done_seq),
      .mmio_busy             (mmio_busy)
  );

  // --------------------------------------------------------------------------
  // Target memory contents and error regions
  // --------------------------------------------------------------------------
  function automatic logic [7:0] mem_byte(int func, logic [31:0] a);
    logic [31:0] x;
    x = (a * 32'd13) ^ (a >> 7) ^ (func * 29) ^ 32'h3C;
    return x[7:0];
  endfunction

  // beats at offset 0x800 and above of pages 0xE and 0xD answer with an error
  function automatic logic [1:0] resp_of(logic [31:0] a);
    if (a[15:12] == 4'hE && a[11]) return 2'b10;
    if (a[15:12] == 4'hD && a[11]) return 2'b11;
    return 2'b00;
  endfunction

  // writes at offset 0x800 and above of pages 0xB and 0xA answer with an error
  function automatic logic [1:0] bresp_of(logic [31:0] a);
    if (a[15:12] == 4'hB && a[11]) return 2'b10;
    if (a[15:12] == 4'hA && a[11]) return 2'b11;
    return 2'b00;
  endfunction

  // MSI-X table and PBA of the PF and of a VF, as BAR0 offsets
  function automatic bit msix_range(int func, logic [31:0] a);
    if (func == 0) return (a >= 32'hF0000 && a <= 32'hF01FF) || (a >= 32'hF8000 && a <= 32'hF8007);
    return (a >= 32'hE000 && a <= 32'hE07F) || (a >= 32'hF000 && a <= 32'hF007);
  endfunction

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------
  typedef struct {
    bit np;
    int func;
    logic [31:0] addr;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    logic [15:0] reqid;
    logic [7:0] tag;
    logic [2:0] attr;
    logic [2:0] tc;
    int seq;
    int windex;
    logic [2047:0] payload;
    logic [127:0] hdr;
  } req_t;

  req_t preqs[$];
  req_t npreqs[$];
  int fence_func = -1;
  int fence_at = -1;
  bit w_waiting = 1'b0;
  int w_offer_cycle = 0;

  int nwrites = 0;

  // link reset bookkeeping: writes before seq_base are outside the DUT's count
  int seq_base = 0;
  bit lr_seen = 0;
  int n_lreset = 0;
  int n_lr_w = 0;
  int n_lr_ar = 0;
  int n_lr_r = 0;
  int n_lr_lost = 0;

  // Received header in header log order. The BAR0 base, the header size and
  // the TH, T9, T8, AT and PH bits are taken from the payload, so that the
  // header cannot be rebuilt from the request fields and the other random
  // draws keep their sequence.
  function automatic logic [127:0] received_header(req_t r);
    logic [63:0] addr;
    logic [31:0] dw0, dw1;
    logic [63:0] pick;
    bit h4, th;
    pick = r.payload[2047-:64];
    h4 = pick[0];
    th = pick[2:1] == 2'b00;
    addr = h4 ? {pick[63:32] | 32'd1, pick[31:20], 20'd0} : {32'd0, 1'b1, pick[30:20], 20'd0};
    addr = addr + {32'd0, r.addr[31:2], 2'b00};
    if (th) addr[1:0] = pick[4:3];
    dw0 = {1'b0, !r.np, h4, 5'b00000, pick[5], r.tc, pick[6], r.attr[2], 1'b0, th,
           2'b00, r.attr[1:0], pick[8:7], 2'(r.len >> 8), 8'(r.len)};
    dw1 = {r.reqid, r.tag, r.lbe, r.fbe};
    return h4 ? {addr[31:0], addr[63:32], dw1, dw0} : {32'd0, addr[31:0], dw1, dw0};
  endfunction

  task automatic push_request(req_t r);
    r.reqid = 16'($urandom);
    r.tag = 8'($urandom);
    r.attr = 3'($urandom);
    r.tc = 3'($urandom);
    r.seq = nwrites;
    for (int b = 0; b < 256; b++) r.payload[8*b+:8] = 8'($urandom);
    r.hdr = received_header(r);
    if (r.np) begin
      npreqs.push_back(r);
    end else begin
      r.windex = nwrites;
      preqs.push_back(r);
      nwrites++;
    end
  endtask

  task automatic directed_request(bit np, int func, logic [31:0] addr, int len, logic [3:0] fbe,
                                  logic [3:0] lbe);
    req_t r;
    r.np   = np;
    r.func = func;
    r.addr = addr;
    r.len  = len;
    r.fbe  = fbe;
    r.lbe  = lbe;
    push_request(r);
  endtask

  // Writes of every function answered OKAY, SLVERR or DECERR in turn with
  // the draw, and every fourth request a read that may end in error
  task automatic error_mix_request(int i);
    req_t r;
    int kind;
    logic [3:0] page;
    r.np   = (i % 4 == 3);
    r.func = $urandom_range(0, FUNC_N - 1);
    r.len  = $urandom_range(1, r.np ? 32 : 64);
    kind   = $urandom_range(0, 2);
    if (r.np) page = (kind == 0) ? 4'hE : (kind == 1) ? 4'hD : 4'h3;
    else page = (kind == 0) ? 4'hB : (kind == 1) ? 4'hA : 4'h2;
    r.addr = {16'd0, page, 12'h800} + 32'($urandom_range(0, (2048 - 4 * r.len) / 4) * 4);
    r.fbe  = 4'($urandom_range(1, 15));
    r.lbe  = (r.len > 1) ? 4'($urandom_range(1, 15)) : 4'd0;
    push_request(r);
  endtask

  task automatic generate_requests();
    req_t r;

    // writes at a DW address with bit 2 set, 4 to 128 bytes
    directed_request(0, 1, 32'h0009_BED4, 1, 4'hF, 4'h0);
    directed_request(0, 1, 32'h0009_BED4, 2, 4'hE, 4'h7);
    directed_request(0, 2, 32'h0009_BED4, 3, 4'hF, 4'hF);
    directed_request(0, 1, 32'h0009_BED4, 8, 4'h8, 4'h1);
    directed_request(0, 2, 32'h0009_BED4, 31, 4'hF, 4'h3);
    directed_request(0, 1, 32'h0009_BED4, 32, 4'hC, 4'hF);
    // write and read with no enabled byte
    directed_request(0, 1, 32'h0009_BED4, 1, 4'h0, 4'h0);
    directed_request(1, 2, 32'h000A_4E34, 1, 4'h0, 4'h0);
    // reads inside one block and across blocks
    directed_request(1, 1, 32'h000A_4E30, 3, 4'hF, 4'hF);
    directed_request(1, 2, 32'h000A_5820, 15, 4'hF, 4'hF);
    directed_request(1, 1, 32'h000A_583C, 2, 4'h8, 4'h1);
    directed_request(1, 2, 32'h000A_5804, 32, 4'hF, 4'hF);
    directed_request(1, 1, 32'h000A_6004, 1023, 4'hE, 4'h7);
    // table and PBA of the PF and a VF, with a neighbour that goes to AXI
    directed_request(0, 0, 32'h000F_0010, 1, 4'hF, 4'h0);
    directed_request(1, 0, 32'h000F_0010, 1, 4'hF, 4'h0);
    directed_request(1, 0, 32'h000F_8000, 2, 4'hF, 4'hF);
    directed_request(0, 2, 32'h0000_E078, 2, 4'hF, 4'hF);
    directed_request(1, 2, 32'h0000_E078, 2, 4'hF, 4'hF);
    directed_request(1, 2, 32'h0000_F004, 1, 4'hF, 4'h0);
    directed_request(1, 2, 32'h0000_E080, 1, 4'hF, 4'h0);
    directed_request(1, 0, 32'h000F_0200, 1, 4'hF, 4'h0);
    // table writes of the wrong size keep their requester fields for the header log
    directed_request(0, 0, 32'h000F_0010, 3, 4'hF, 4'hF);
    directed_request(0, 5, 32'h0000_E004, 2, 4'hF, 4'hF);
    directed_request(0, 1, 32'h0000_E000, 4, 4'hF, 4'hF);

    for (int i = 0; i < count; i++) begin
      int page, maxlen;
      if (mode == "werr") begin
        error_mix_request(i);
        continue;
      end
      r.np   = (mode == "slow") ? ($urandom_range(0, 3) == 0) : $urandom_range(0, 1);
      r.func = $urandom_range(0, FUNC_N - 1);
      if ((mode == "fence" || mode == "rfence") && $urandom_range(0, 2) == 0) r.func = 3;
      page = $urandom_range(0, 15);
      if (!r.np && (page == 14 || page == 13)) page = 2;
      if (r.np) begin
        maxlen = ($urandom_range(0, 9) == 0) ? 1024 : 128;
      end else begin
        maxlen = 64;
      end
      r.len  = $urandom_range(1, maxlen);
      r.addr = {16'd0, page[3:0], 12'd0} + 32'($urandom_range(0, (4096 - 4 * r.len) / 4) * 4);
      r.fbe  = 4'($urandom_range(1, 15));
      r.lbe  = (r.len > 1) ? 4'($urandom_range(1, 15)) : 4'd0;
      // one request in eight goes to a table or PBA
      if ($urandom_range(0, 7) == 0) begin
        r.len = $urandom_range(1, 3);
        if (r.func == 0) begin
          r.addr = $urandom_range(0, 1) ? 32'hF0000 + 32'(4 * $urandom_range(0, 127)) :
              32'hF8000 + 32'(4 * $urandom_range(0, 1));
        end else begin
          r.addr = $urandom_range(0, 1) ? 32'hE000 + 32'(4 * $urandom_range(0, 31)) :
              32'hF000 + 32'(4 * $urandom_range(0, 1));
        end
        r.lbe = (r.len > 1) ? 4'hF : 4'd0;
      end
      push_request(r);
    end
  endtask

  // --------------------------------------------------------------------------
  // Posted request driver
  // --------------------------------------------------------------------------
  int p_idx = 0;
  int p_beat = 0;
  bit p_hdr_done = 0;
  bit p_data_done = 0;
  int p_accept_cycle  [int];

  function automatic logic [DATA_W-1:0] p_beat_data(req_t r, int k);
    logic [DATA_W-1:0] v;
    for (int b = 0; b < DATA_W / 8; b++) begin
      v[8*b+:8] = (k * DATA_W / 8 + b < 256) ? r.payload[8*(k*DATA_W/8+b)+:8] : 8'h00;
    end
    return v;
  endfunction

  // A link reset discards every write the DUT has not taken
  always @(posedge clk) begin
    if (link_reset) begin
      for (int i = p_hdr_done ? p_idx + 1 : p_idx; i < preqs.size(); i++) begin
        wdropped[preqs[i].windex] = 1;
      end
      p_idx = preqs.size();
      p_hdr_done = 0;
      p_data_done = 0;
      p_beat = 0;
      mq_p_valid <= 1'b0;
      mq_p_data_valid <= 1'b0;
      seq_base = nwrites;
    end else if (!rst && running) begin
      if (mq_p_valid && mq_p_ready) begin
        p_hdr_done = 1;
        mq_p_valid <= 1'b0;
        on_p_accept(preqs[p_idx]);
      end
      if (mq_p_data_valid && mq_p_data_ready) begin
        mq_p_data_valid <= 1'b0;
        if (mq_p_data_last) p_data_done = 1;
        else p_beat++;
      end
      if (p_hdr_done && p_data_done) begin
        p_idx++;
        p_hdr_done = 0;
        p_data_done = 0;
        p_beat = 0;
      end
      if (p_idx < preqs.size()) begin
        req_t r;
        r = preqs[p_idx];
        if (!p_hdr_done && !(mq_p_valid && !mq_p_ready) && $urandom_range(0, 3) != 0) begin
          mq_p_valid <= 1'b1;
          mq_p_func <= FUNC_W'(r.func);
          mq_p_addr <= r.addr;
          mq_p_len_dw <= 11'(r.len);
          mq_p_fbe <= r.fbe;
          mq_p_lbe <= r.lbe;
          mq_p_reqid <= r.reqid;
          mq_p_tag <= r.tag;
          mq_p_attr <= r.attr;
          mq_p_tc <= r.tc;
          mq_p_hdr <= r.hdr;
        end
        if (!p_data_done && !(mq_p_data_valid && !mq_p_data_ready) && $urandom_range(
                0, 3
            ) != 0) begin
          mq_p_data_valid <= 1'b1;
          mq_p_data <= p_beat_data(r, p_beat);
          mq_p_data_last <= (p_beat == (r.len + DW_N - 1) / DW_N - 1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Non-posted request driver
  // --------------------------------------------------------------------------
  int np_idx = 0;

  always @(posedge clk) begin
    if (link_reset) begin
      np_idx = npreqs.size();
      mq_np_valid <= 1'b0;
    end else if (!rst && running) begin
      if (mq_np_valid && mq_np_ready) begin
        mq_np_valid <= 1'b0;
        on_np_accept(npreqs[np_idx]);
        np_idx++;
      end
      if (np_idx < npreqs.size() && !(mq_np_valid && !mq_np_ready) && $urandom_range(
              0, 3
          ) != 0) begin
        req_t r;
        r = npreqs[np_idx];
        mq_np_valid <= 1'b1;
        mq_np_func <= FUNC_W'(r.func);
        mq_np_addr <= r.addr;
        mq_np_len_dw <= 11'(r.len);
        mq_np_fbe <= r.fbe;
        mq_np_lbe <= r.lbe;
        mq_np_reqid <= r.reqid;
        mq_np_tag <= r.tag;
        mq_np_attr <= r.attr;
        mq_np_tc <= r.tc;
        mq_np_hdr <= r.hdr;
        mq_np_seq <= 16'(r.seq - seq_base);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model: expected AXI transactions and completions
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int beats;
    int func;
    int windex;
    bit loose;
  } aw_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strb;
    bit last;
    bit loose;
    int func;
    int windex;
    bit stale;
    logic [1:0] resp;
  } wb_t;

  typedef struct {
    logic [31:0] addr;
    int beats;
    int func;
    int seq;
    int rindex;
  } ar_t;

  typedef struct {
    logic [127:0] hdr;
    int func;
    int len;
    logic [511:0] data;
    int rindex;
    bit loose;
    bit error;
  } cpl_t;

  aw_t exp_aw[$];
  wb_t exp_w[$];
  ar_t exp_ar[$];
  cpl_t exp_cpl[$];
  bit wdropped[int];
  bit wmx[int];
  int reads_accepted = 0;

  typedef struct {
    bit write;
    req_t r;
    int windex;
    int cycle;
  } mx_t;

  mx_t exp_mx[$];
  int mx_seen = 0;
  int mx_w_seen = 0;
  req_t read_by_key[bit [23:0]];
  int first_accept_latency = -1;
  int aw_latency_max = 0;

  function automatic logic [3:0] dw_enable(req_t r, int j);
    if (j == 0) return r.fbe;
    if (j == r.len - 1) return r.lbe;
    return 4'hF;
  endfunction

  int oldest_open_read[int];

  task automatic on_p_accept(req_t r);
    aw_t aw;
    int a, beats;
    logic [31:0] last;
    if (reads_accepted > 0 && !r_last_cycle.exists(reads_accepted - 1)) begin
      oldest_open_read[r.windex] = reads_accepted - 1;
    end
    if (if_fence[r.func]) begin
      wdropped[r.windex] = 1;
      n_wdrop++;
      return;
    end
    wdropped[r.windex] = 0;
    if (msix_range(r.func, r.addr)) begin
      mx_t m;
      m.write = 1;
      m.r = r;
      m.windex = r.windex;
      m.cycle = cycle;
      exp_mx.push_back(m);
      wmx[r.windex] = 1;
      return;
    end
    a = r.addr[2];
    last = {r.addr[31:2], 2'b00} + 32'(4 * r.len - 1);
    beats = int'(last[31:3] - r.addr[31:3]) + 1;
    aw.addr = {r.addr[31:2], 2'b00};
    aw.beats = beats;
    aw.func = r.func;
    aw.windex = r.windex;
    aw.loose = (r.func == fence_func);
    exp_aw.push_back(aw);
    p_accept_cycle[r.windex] = cycle;
    for (int k = 0; k < beats; k++) begin
      wb_t w;
      w.data = '0;
      w.strb = '0;
      for (int h = 0; h < 2; h++) begin
        int j;
        j = 2 * k + h - a;
        if (j >= 0 && j < r.len) begin
          w.data[32*h+:32] = r.payload[32*j+:32];
          w.strb[4*h+:4]   = dw_enable(r, j);
        end
      end
      w.last  = (k == beats - 1);
      w.loose = aw.loose;
      w.func  = r.func;
      w.windex = r.windex;
      w.stale = 0;
      w.resp  = bresp_of(aw.addr);
      exp_w.push_back(w);
    end
  endtask

  function automatic logic [127:0] cpl_header(req_t r, logic [2:0] status, int len, int bc,
                                              logic [6:0] laddr);
    logic [127:0] h;
    logic [ 11:0] bc12;
    bc12 = 12'(bc);
    h = '0;
    h[7:0] = (len > 0) ? 8'h4A : 8'h0A;
    h[15:8] = {1'b0, r.tc, 1'b0, r.attr[2], 2'b00};
    h[23:16] = {2'b00, r.attr[1:0], 2'b00, 2'(len >> 8)};
    h[31:24] = 8'(len);
    h[39:32] = BUS;
    h[47:40] = 8'(r.func);
    h[55:48] = {status, 1'b0, bc12[11:8]};
    h[63:56] = bc12[7:0];
    h[71:64] = r.reqid[15:8];
    h[79:72] = r.reqid[7:0];
    h[87:80] = r.tag;
    h[95:88] = {1'b0, laddr};
    return h;
  endfunction

  // One burst per 64-byte block, covering the 8-byte words the read touches
  // there. The first starts at the DW address, later ones at the block start.
  function automatic void read_bursts(logic [31:0] addr, int len, ref ar_t bursts[$]);
    logic [31:0] first, last, block;
    bursts.delete();
    first = {addr[31:2], 2'b00};
    last  = first + 32'(4 * len - 1);
    block = {first[31:6], 6'd0};
    while (block <= last) begin
      ar_t ar;
      logic [31:0] lo, hi;
      lo = (block > first) ? block : first;
      hi = (block + 32'd63 < last) ? block + 32'd63 : last;
      ar = '{default: 0};
      ar.addr = lo;
      ar.beats = int'(hi[31:3] - lo[31:3]) + 1;
      bursts.push_back(ar);
      block += 32'd64;
    end
  endfunction

  task automatic on_np_accept(req_t r);
    int a, j, total, fb, lb, rindex;
    ar_t bursts[$];
    rindex = reads_accepted++;
    a = r.addr[2];
    // byte count of the whole request, 1 for a read with no enabled byte
    fb = r.fbe[0] ? 0 : r.fbe[1] ? 1 : r.fbe[2] ? 2 : r.fbe[3] ? 3 : 0;
    if (r.len == 1) begin
      lb = r.fbe[3] ? 3 : r.fbe[2] ? 2 : r.fbe[1] ? 1 : 0;
      total = lb - fb + 1;
    end else begin
      lb = r.lbe[3] ? 3 : r.lbe[2] ? 2 : r.lbe[1] ? 1 : 0;
      total = 4 * r.len - fb - (3 - lb);
    end
    // a read of a fenced function ends in one completer abort
    if (if_fence[r.func]) begin
      cpl_t c;
      c.func = r.func;
      c.rindex = rindex;
      c.loose = 0;
      c.error = 1;
      c.len = 0;
      c.data = '0;
      c.hdr = cpl_header(r, `SPK_CPL_CA, 0, total, {r.addr[6:2], 2'(fb)});
      exp_cpl.push_back(c);
      r_last_cycle[rindex] = cycle;
      read_by_key[{r.reqid, r.tag}] = r;
      n_rdrop++;
      return;
    end
    if (msix_range(r.func, r.addr)) begin
      mx_t m;
      m.write = 0;
      m.r = r;
      m.windex = -1;
      m.cycle = cycle;
      exp_mx.push_back(m);
      r_last_cycle[rindex] = cycle;
      return;
    end
    read_by_key[{r.reqid, r.tag}] = r;
    read_bursts(r.addr, r.len, bursts);
    foreach (bursts[i]) begin
      ar_t ar;
      ar = bursts[i];
      ar.func = r.func;
      ar.seq = r.seq;
      ar.rindex = rindex;
      exp_ar.push_back(ar);
    end
    // completions split at 64-byte boundaries
    j = 0;
    while (j < r.len) begin
      cpl_t c;
      int j1, done;
      logic [ 1:0] resp;
      logic [31:0] start;
      j1 = j + 1;
      while (j1 < r.len && ((r.addr + 4 * j1) % 64) != 0) j1++;
      resp = 2'b00;
      // the first beat of the read carries DW -1 when the address has bit 2 set
      for (int jj = (j == 0 ? -a : j); jj < j1; jj++) begin
        logic [31:0] ba;
        ba = (r.addr + 32'(4 * jj)) & ~32'd7;
        if (resp == 2'b00) resp = resp_of(ba);
      end
      start = r.addr + 32'(4 * j);
      done = (j == 0) ? 0 : 4 * j - fb;
      c.func = r.func;
      c.rindex = rindex;
      c.loose = (r.func == fence_func);
      c.data = '0;
      if (resp != 2'b00) begin
        c.len = 0;
        c.error = 1;
        c.hdr = cpl_header(
            r,
            resp[0] ? `SPK_CPL_UR : `SPK_CPL_CA,
            0,
            total - done,
            (j == 0) ? {start[6:2], 2'(fb)} : start[6:0]
        );
        exp_cpl.push_back(c);
        break;
      end
      c.len = j1 - j;
      c.error = 0;
      c.hdr = cpl_header(r, `SPK_CPL_SC, c.len, total - done,
                         (j == 0) ? {start[6:2], 2'(fb)} : start[6:0]);
      for (int k = 0; k < c.len; k++) begin
        for (int b = 0; b < 4; b++) begin
          c.data[8*(4*k+b)+:8] = mem_byte(r.func, start + 32'(4 * k + b));
        end
      end
      exp_cpl.push_back(c);
      j = j1;
    end
  endtask

  // --------------------------------------------------------------------------
  // AXI target
  // --------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int beats;
    int func;
    int rindex;
  } burst_t;

  int b_due[$];
  logic [1:0] b_resp_q[$];
  int b_func_q[$];
  int b_windex_q[$];
  bit b_stale_q[$];
  int n_b_err = 0;
  int n_b_slverr = 0;
  int n_b_decerr = 0;
  int n_b_stale_err = 0;

  // Write error events expected in B order, from the test's own record of
  // each write
  typedef struct {
    int func;
    int windex;
    logic [127:0] hdr;
  } werr_t;

  werr_t werr_exp_q[$];
  int b_count = 0;
  bit ar_offered = 0;
  bit aw_waiting = 0;
  bit ar_waiting = 0;
  int n_ar_cut = 0;
  int writes_finished[int];
  burst_t rq[$];
  int r_beat = 0;
  int r_next = 0;
  int ar_fired = 0;
  int r_last_cycle[int];
  int b_cycle[int];
  int write_after_read[int];
  int aw_seen = 0;
  int w_written = 0;
  int b_lat_min;
  int b_lat_max;
  int r_gap;
  int ar_pct;
  bit hold_ar = 0;
  int aw_pct;
  int w_pct;

  function automatic int open_error_responses();
    int n = 0;
    foreach (b_resp_q[i]) if (b_resp_q[i][1]) n++;
    return n;
  endfunction

  // writes finished in arrival order: B responses plus dropped writes
  function automatic int finished_before(int seq);
    int need = 0;
    for (int i = 0; i < seq; i++) if (!wdropped.exists(i) || !wdropped[i]) need++;
    return need;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_mmio_awready <= 1'b0;
      m_mmio_wready  <= 1'b0;
      m_mmio_arready <= 1'b0;
      m_mmio_bvalid  <= 1'b0;
      m_mmio_rvalid  <= 1'b0;
    end else begin
      // write address
      if (m_mmio_awvalid && m_mmio_awready) begin
        if (exp_aw.size() == 0) begin
          check(0, "unexpected AW");
        end else begin
          aw_t aw;
          aw = exp_aw.pop_front();
          check(
              m_mmio_awaddr == aw.addr && int'(m_mmio_awlen) == aw.beats - 1 &&
                m_mmio_awsize == 3'd3 && m_mmio_awburst == 2'b01 && m_mmio_awid == 4'd0 &&
                int'(m_mmio_awuser) == aw.func,
              $sformatf(
              "AW %h len %0d user %0d, expected %h %0d %0d",
              m_mmio_awaddr,
              m_mmio_awlen,
              m_mmio_awuser,
              aw.addr,
              aw.beats - 1,
              aw.func
              ));
          if (if_fence[aw.func] && fence_at >= 0 && cycle > fence_at + 1) begin
            // address only, the data beats carry no strobes
          end
          aw_seen++;
        end
      end
      // first offer of the W beat
      if (m_mmio_wvalid && !w_waiting) w_offer_cycle = cycle;
      w_waiting = m_mmio_wvalid && !m_mmio_wready;

      // write data
      if (m_mmio_wvalid && m_mmio_wready) begin
        if (exp_w.size() == 0) begin
          check(0, "unexpected W");
        end else begin
          wb_t w;
          w = exp_w.pop_front();
          if (w.loose && m_mmio_wstrb == 8'h00) begin
            check(m_mmio_wlast == w.last, "W last of a fenced write");
          end else begin
            check(
                m_mmio_wstrb == w.strb && m_mmio_wlast == w.last &&
                  (m_mmio_wdata & {{8{w.strb[7]}}, {8{w.strb[6]}}, {8{w.strb[5]}},
                   {8{w.strb[4]}}, {8{w.strb[3]}}, {8{w.strb[2]}}, {8{w.strb[1]}},
                   {8{w.strb[0]}}}) == (w.data & {{8{w.strb[7]}}, {8{w.strb[6]}},
                   {8{w.strb[5]}}, {8{w.strb[4]}}, {8{w.strb[3]}}, {8{w.strb[2]}},
                   {8{w.strb[1]}}, {8{w.strb[0]}}}),
                $sformatf(
                "W data %h strb %h last %0d, expected %h %h %0d",
                m_mmio_wdata,
                m_mmio_wstrb,
                m_mmio_wlast,
                w.data,
                w.strb,
                w.last
                ));
          end
          // a beat already offered when the fence rose keeps its strobe
          if (fence_func >= 0 && fence_at >= 0 && w_offer_cycle > fence_at && w.loose) begin
            check(m_mmio_wstrb == 8'h00, "no strobe of a fenced function");
          end
          if (m_mmio_wlast) begin
            b_due.push_back(cycle + $urandom_range(b_lat_min, b_lat_max));
            b_func_q.push_back(w.func);
            b_resp_q.push_back(w.resp);
            b_windex_q.push_back(w.windex);
            b_stale_q.push_back(w.stale);
            w_written++;
          end
        end
      end
      // write response, one per finished burst, in order
      if (m_mmio_bvalid && m_mmio_bready) begin
        b_count++;
        b_cycle[b_count] = cycle;
      end
      m_mmio_bvalid <= 1'b0;
      if (b_due.size() > 0 && b_due[0] <= cycle && !(m_mmio_bvalid && !m_mmio_bready)) begin
        int bf, bw;
        bit bs;
        logic [1:0] br;
        void'(b_due.pop_front());
        bf = b_func_q.pop_front();
        br = b_resp_q.pop_front();
        bw = b_windex_q.pop_front();
        bs = b_stale_q.pop_front();
        m_mmio_bvalid <= 1'b1;
        m_mmio_bresp  <= br;
        // the response of a write left on AXI by a link reset is discarded
        if (br[1] && (bs || link_reset)) n_b_stale_err++;
        if (br[1] && !bs && !link_reset) begin
          werr_t e;
          e.func = bf;
          e.windex = bw;
          e.hdr = preqs[bw].hdr;
          werr_exp_q.push_back(e);
          n_b_err++;
          if (br[0]) n_b_decerr++;
          else n_b_slverr++;
        end
      end
      // Under the fence only a burst offered before it still goes out, and the
      // other bursts of the fenced function are never issued
      if (fence_func >= 0 && if_fence[fence_func]) begin
        ar_t kept[$];
        bit held;
        held = 0;
        kept.delete();
        if (m_mmio_arvalid && int'(m_mmio_aruser) == fence_func) begin
          check(ar_offered, "no new AR of a fenced function");
        end
        foreach (exp_ar[i]) begin
          if (exp_ar[i].func != fence_func) begin
            kept.push_back(exp_ar[i]);
          end else if (!held && ar_offered && m_mmio_arvalid &&
                       int'(m_mmio_aruser) == fence_func && exp_ar[i].addr == m_mmio_araddr) begin
            kept.push_back(exp_ar[i]);
            held = 1;
          end else begin
            n_ar_cut++;
          end
        end
        exp_ar = kept;
      end
      ar_offered = m_mmio_arvalid && !m_mmio_arready;
      // read address
      if (m_mmio_arvalid && m_mmio_arready) begin
        if (exp_ar.size() == 0) begin
          check(0, "unexpected AR");
        end else begin
          ar_t ar;
          burst_t bu;
          ar = exp_ar.pop_front();
          check(
              m_mmio_araddr == ar.addr && int'(m_mmio_arlen) == ar.beats - 1 &&
                m_mmio_arsize == 3'd3 && m_mmio_arburst == 2'b01 && m_mmio_arid == 4'd0 &&
                int'(m_mmio_aruser) == ar.func,
              $sformatf(
              "AR %h len %0d, expected %h %0d", m_mmio_araddr, m_mmio_arlen, ar.addr, ar.beats - 1
              ));
          check(b_count + mx_w_seen >= finished_before(ar.seq), $sformatf(
                "AR after %0d B responses, %0d earlier writes", b_count, finished_before(ar.seq)));
          bu.addr   = ar.addr;
          bu.beats  = ar.beats;
          bu.func   = ar.func;
          bu.rindex = ar.rindex;
          rq.push_back(bu);
          if (rq.size() == 1) r_next = cycle + r_gap;
          ar_fired++;
        end
      end
      // read data
      if (m_mmio_rvalid && m_mmio_rready) begin
        m_mmio_rvalid <= 1'b0;
        r_beat++;
        if (r_beat == rq[0].beats) begin
          r_last_cycle[rq[0].rindex] = cycle;
          void'(rq.pop_front());
          r_beat = 0;
        end
        r_next = cycle + 1 + $urandom_range(0, r_gap);
      end
      if (rq.size() > 0 && !(m_mmio_rvalid && !m_mmio_rready) && cycle >= r_next) begin
        logic [31:0] ba;
        ba = {rq[0].addr[31:3], 3'b000} + 32'(8 * r_beat);
        m_mmio_rvalid <= 1'b1;
        for (int b = 0; b < 8; b++) m_mmio_rdata[8*b+:8] <= mem_byte(rq[0].func, ba + 32'(b));
        m_mmio_rresp <= resp_of(ba);
        m_mmio_rlast <= (r_beat == rq[0].beats - 1);
      end
      m_mmio_awready <= $urandom_range(0, 99) < aw_pct;
      m_mmio_wready  <= $urandom_range(0, 99) < w_pct;
      m_mmio_arready <= $urandom_range(0, 99) < ar_pct && !hold_ar;

      // Link reset: writes already accepted finish with or without strobes,
      // and only a burst already offered on AR is still issued
      // no transaction starts during a link reset
      if (link_reset) begin
        check(!m_mmio_awvalid || aw_waiting, "no AW starts during a link reset");
        check(!m_mmio_arvalid || ar_waiting, "no AR starts during a link reset");
      end
      if (link_reset && !lr_seen) begin
        int keep;
        keep = (m_mmio_arvalid && !m_mmio_arready) ? 1 : 0;

        // a write whose AW was never offered does not start
        if (exp_aw.size() > 0 && !aw_waiting) begin
          aw_t aw;
          aw = exp_aw.pop_back();
          repeat (aw.beats) void'(exp_w.pop_back());
          wdropped[aw.windex] = 1;
          n_lr_lost++;
        end
        if (m_mmio_wvalid || exp_w.size() > 0) n_lr_w++;
        if (keep != 0) n_lr_ar++;
        if (rq.size() > 0) n_lr_r++;
        foreach (exp_w[i]) exp_w[i].loose = 1;
        while (exp_ar.size() > keep) void'(exp_ar.pop_back());
        n_lreset++;
      end
      // every write still on AXI finishes as an orphan
      if (link_reset) begin
        foreach (exp_w[i]) exp_w[i].stale = 1;
        foreach (b_stale_q[i]) b_stale_q[i] = 1;
      end
      lr_seen = link_reset;
      aw_waiting = m_mmio_awvalid && !m_mmio_awready;
      ar_waiting = m_mmio_arvalid && !m_mmio_arready;
    end
  end

  // In the reset mode a link reset starts in the cycle after a request is
  // taken, so that it meets a burst about to be offered.
  int lr_start_kind = 0;
  int n_lr_start = 0;

  always @(posedge clk) begin
    link_reset_start <= 1'b0;
    if (!rst && !link_reset && lr_start_kind == 1 && mq_p_valid && mq_p_ready &&
        !msix_range(int'(mq_p_func), mq_p_addr) && !if_fence[mq_p_func]) begin
      link_reset_start <= 1'b1;
      lr_start_kind = 0;
      n_lr_start++;
    end
    if (!rst && !link_reset && lr_start_kind == 2 && mq_np_valid && mq_np_ready &&
        !msix_range(int'(mq_np_func), mq_np_addr) && !if_fence[mq_np_func]) begin
      link_reset_start <= 1'b1;
      lr_start_kind = 0;
      n_lr_start++;
    end
  end

  // --------------------------------------------------------------------------
  // MSI-X responder
  // --------------------------------------------------------------------------
  // A read and a write taken in the same cycle may leave in either order,
  // because the write is then the later one in PCIe order.
  always @(posedge clk) begin
    if (rst) begin
      mx_req_ready <= 1'b0;
    end else begin
      if (mx_req_valid && mx_req_ready) begin
        if (exp_mx.size() == 0) begin
          check(0, "unexpected MSI-X request");
        end else begin
          mx_t m;
          if (exp_mx[0].write != mx_req_write && exp_mx.size() > 1 &&
              exp_mx[1].write == mx_req_write && exp_mx[1].cycle == exp_mx[0].cycle) begin
            m = exp_mx[1];
            exp_mx.delete(1);
          end else begin
            m = exp_mx.pop_front();
          end
          check(
              mx_req_write == m.write && int'(mx_req_func) == m.r.func &&
                mx_req_addr == m.r.addr[19:2] && int'(mx_req_len_dw) == m.r.len &&
                mx_req_fbe == m.r.fbe && mx_req_lbe == m.r.lbe,
              $sformatf(
              "MSI-X request write %0d func %0d addr %h len %0d, expected %0d %0d %h %0d",
              mx_req_write,
              mx_req_func,
              {mx_req_addr, 2'b00},
              mx_req_len_dw,
              m.write,
              m.r.func,
              m.r.addr,
              m.r.len
              ));
          check(
              mx_req_reqid == m.r.reqid && mx_req_tag == m.r.tag && mx_req_attr == m.r.attr &&
                mx_req_tc == m.r.tc,
              $sformatf(
              "MSI-X %s requester fields %h %h %h %h, expected %h %h %h %h",
              m.write ? "write" : "read",
              mx_req_reqid,
              mx_req_tag,
              mx_req_attr,
              mx_req_tc,
              m.r.reqid,
              m.r.tag,
              m.r.attr,
              m.r.tc
              ));
          check(mx_req_hdr == m.r.hdr, $sformatf(
                "MSI-X %s header %h, expected %h", m.write ? "write" : "read", mx_req_hdr, m.r.hdr));
          if (m.write) begin
            check(mx_req_data == m.r.payload[63:0], "MSI-X write data");
            check(b_count + mx_w_seen >= finished_before(m.windex),
                  "table write behind every earlier write");
            mx_w_seen++;
          end else begin
            check(b_count + mx_w_seen >= finished_before(m.r.seq),
                  "table read behind every earlier write");
          end
          mx_seen++;
        end
      end
      if (link_reset) begin
        foreach (exp_mx[i]) if (exp_mx[i].write) wdropped[exp_mx[i].windex] = 1;
        exp_mx.delete();
      end
      mx_req_ready <= $urandom_range(0, 99) < 60;
    end
  end

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------
  typedef struct {
    int func;
    logic [3:0] code;
    logic [127:0] hdr;
  } evt_t;

  evt_t evt_read_q[$];
  int n_evt_read = 0;
  int n_evt_write = 0;
  int n_evt_write_lost = 0;
  bit evt_check;
  bit werr_func_seen[int];

  // A link reset discards the error responses not yet logged
  always @(posedge clk) begin
    if (rst || link_reset) begin
      evt_read_q.delete();
      n_evt_write_lost += werr_exp_q.size();
      werr_exp_q.delete();
    end else if (mmio_evt_valid) begin
      if (mmio_evt_code == `SPK_EVT_MMIO_WR) begin
        werr_t e;
        if (werr_exp_q.size() == 0) begin
          check(0, $sformatf("write error event of function %0d without an error response",
                             mmio_evt_func));
        end else begin
          e = werr_exp_q.pop_front();
          check(int'(mmio_evt_func) == e.func && mmio_evt_hdr == e.hdr, $sformatf(
                "write error event function %0d header %h, expected %0d %h of write %0d",
                mmio_evt_func, mmio_evt_hdr, e.func, e.hdr, e.windex));
          werr_func_seen[e.func] = 1;
        end
        n_evt_write++;
      end else begin
        evt_t e;
        check(mmio_evt_code == `SPK_EVT_UR || mmio_evt_code == `SPK_EVT_CA_SENT, $sformatf(
              "event code %0d", mmio_evt_code));
        e.func = int'(mmio_evt_func);
        e.code = mmio_evt_code;
        e.hdr  = mmio_evt_hdr;
        evt_read_q.push_back(e);
      end
    end
  end

  // every error completion was logged, in order
  task automatic check_read_event(logic [127:0] h, int func);
    evt_t e;
    bit [23:0] key;
    if (!evt_check) return;
    if (evt_read_q.size() == 0) begin
      check(0, "error completion without event");
      return;
    end
    e = evt_read_q.pop_front();
    key = {h[71:64], h[79:72], h[87:80]};
    check(e.func == func && e.code == ((h[55:53] == `SPK_CPL_UR) ? `SPK_EVT_UR : `SPK_EVT_CA_SENT),
          $sformatf("event func %0d code %0d for completion %h", e.func, e.code, h));
    check(read_by_key.exists(key) && e.hdr == read_by_key[key].hdr, $sformatf(
          "event header %h, expected %h", e.hdr, read_by_key.exists(key) ? read_by_key[key].hdr : '0));
    n_evt_read++;
  endtask

  // --------------------------------------------------------------------------
  // Completion checker
  // --------------------------------------------------------------------------
  int cpl_hdr_idx = 0;
  int cpl_data_idx = 0;
  int cpl_data_beat = 0;
  int cpl_seen = 0;
  int cpl_ready_pct;
  int drop_read = -1;
  int n_ur = 0;
  int n_ca = 0;
  int n_wdrop = 0;
  int n_rdrop = 0;
  cpl_t got_hdr[$];
  int lr_cycles = 0;
  logic [DATA_W-1:0] got_data[$];
  bit got_last[$];

  // a fenced read may end early in one completer-abort completion
  function automatic bit match_loose(cpl_t e, logic [127:0] h);
    logic [127:0] mask;
    mask = '1;
    mask[31:0] = 32'h0;
    mask[55:48] = 8'h0;
    mask[63:56] = 8'h0;
    mask[95:88] = 8'h0;
    return (h[7:0] == 8'h0A) && (h[55:53] == `SPK_CPL_CA) && ((h & mask) == (e.hdr & mask));
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      mmio_cpl_tx_ready <= 1'b0;
      mmio_cpl_tx_data_ready <= 1'b0;
    end else if (link_reset) begin
      // every completion not yet fully taken is discarded
      if (lr_cycles > 0) begin
        check(!mmio_cpl_tx_valid && !mmio_cpl_tx_data_valid,
              "no completion offered during link reset");
      end
      lr_cycles++;
      while (got_hdr.size() > cpl_data_idx) void'(got_hdr.pop_back());
      got_data.delete();
      got_last.delete();
      cpl_data_beat = 0;
      cpl_hdr_idx = exp_cpl.size();
    end else begin
      lr_cycles = 0;
      if (mmio_cpl_tx_valid && mmio_cpl_tx_ready) begin
        cpl_t e;
        cpl_t g;
        while (cpl_hdr_idx < exp_cpl.size() && exp_cpl[cpl_hdr_idx].rindex == drop_read) begin
          cpl_hdr_idx++;
        end
        if (cpl_hdr_idx >= exp_cpl.size()) begin
          check(0, "unexpected completion");
        end else begin
          e = exp_cpl[cpl_hdr_idx];
          g.hdr = mmio_cpl_tx_hdr;
          g.len = int'(mmio_cpl_tx_len_dw);
          g.func = int'(mmio_cpl_tx_func);
          if (e.loose && mmio_cpl_tx_hdr != e.hdr) begin
            check(match_loose(e, mmio_cpl_tx_hdr) && mmio_cpl_tx_len_dw == 0, $sformatf(
                  "fenced completion %h", mmio_cpl_tx_hdr));
            drop_read = e.rindex;
            g.data = '0;
          end else begin
            check(
                mmio_cpl_tx_hdr == e.hdr && int'(mmio_cpl_tx_len_dw) == e.len &&
                  int'(mmio_cpl_tx_func) == e.func && !mmio_cpl_tx_h4,
                $sformatf(
                "completion %0d header %h, expected %h", cpl_hdr_idx, mmio_cpl_tx_hdr, e.hdr));
            g.data = e.data;
          end
          if (e.loose && fence_at >= 0 && cycle > fence_at + 3) begin
            check(mmio_cpl_tx_hdr[55:53] != `SPK_CPL_SC, "no read data after the fence");
          end
          got_hdr.push_back(g);
          if (mmio_cpl_tx_hdr[55:53] == `SPK_CPL_UR) n_ur++;
          if (mmio_cpl_tx_hdr[55:53] == `SPK_CPL_CA) n_ca++;
          if (mmio_cpl_tx_hdr[55:53] != `SPK_CPL_SC) begin
            check_read_event(mmio_cpl_tx_hdr, int'(mmio_cpl_tx_func));
          end
          cpl_hdr_idx++;
        end
        cpl_seen++;
      end
      if (mmio_cpl_tx_data_valid && mmio_cpl_tx_data_ready) begin
        got_data.push_back(mmio_cpl_tx_data);
        got_last.push_back(mmio_cpl_tx_data_last);
      end
      // data beats may be taken before their header
      while (got_data.size() > 0 && cpl_data_idx < got_hdr.size()) begin
        cpl_t g;
        logic [DATA_W-1:0] m;
        logic [DATA_W-1:0] d;
        bit last;
        int nb;
        g = got_hdr[cpl_data_idx];
        if (g.len == 0) begin
          cpl_data_idx++;
          continue;
        end
        d = got_data.pop_front();
        last = got_last.pop_front();
        nb = (g.len + DW_N - 1) / DW_N;
        for (int b = 0; b < DATA_W / 8; b++) begin
          m[8*b+:8] = (cpl_data_beat * DATA_W / 8 + b < 4 * g.len) ? 8'hFF : 8'h00;
        end
        check((d & m) == (g.data[DATA_W*cpl_data_beat+:DATA_W] & m), $sformatf(
              "completion %0d data beat %0d", cpl_data_idx, cpl_data_beat));
        check(last == (cpl_data_beat == nb - 1), "completion data last");
        if (last) begin
          cpl_data_idx++;
          cpl_data_beat = 0;
        end else begin
          cpl_data_beat++;
        end
      end
      // data-free completions have no data beats
      while (cpl_data_idx < got_hdr.size() && got_hdr[cpl_data_idx].len == 0) cpl_data_idx++;
      mmio_cpl_tx_ready <= $urandom_range(0, 99) < cpl_ready_pct;
      mmio_cpl_tx_data_ready <= $urandom_range(0, 99) < cpl_ready_pct;
    end
  end

  // --------------------------------------------------------------------------
  // Slow target: writes behind a stalled read still finish
  // --------------------------------------------------------------------------

  // --------------------------------------------------------------------------
  // rst while AW, W and AR wait for their ready
  // --------------------------------------------------------------------------
  task automatic reset_under_held_beats();
    int wait_n;
    aw_pct = 0;
    w_pct  = 0;
    hold_ar = 1;
    directed_request(1, 2, 32'h000A_1000, 16, 4'hF, 4'hF);
    directed_request(0, 1, 32'h0009_1000, 16, 4'hF, 4'hF);
    wait_n = 0;
    while (wait_n < 2000 && !(m_mmio_awvalid && m_mmio_wvalid && m_mmio_arvalid)) begin
      @(posedge clk);
      wait_n++;
    end
    check(wait_n < 2000, "AW, W and AR held before rst");
    rst <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    check(!m_mmio_awvalid && !m_mmio_wvalid && !m_mmio_arvalid && !m_mmio_bready &&
          !m_mmio_rready && !mq_p_data_ready, $sformatf(
          "first cycle of rst: awvalid %0d wvalid %0d arvalid %0d bready %0d rready %0d data ready %0d",
          m_mmio_awvalid, m_mmio_wvalid, m_mmio_arvalid, m_mmio_bready, m_mmio_rready,
          mq_p_data_ready));
    repeat (3) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  bit running = 0;

  initial begin
    int timeout, slow_ok, slow_n, widx;
    ar_t model_bursts[$];
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("count=%d", count)) count = 300;
    if (!$value$plusargs("name=%s", test_name)) test_name = {"mmio_", mode};
    b_lat_min = 1;
    b_lat_max = 12;
    r_gap = 2;
    ar_pct = 70;
    aw_pct = 70;
    w_pct = 80;
    cpl_ready_pct = 75;
    if (mode == "slow") begin
      r_gap  = 40;
      ar_pct = 10;
      aw_pct = 90;
      w_pct  = 95;
    end
    if (mode == "order") begin
      b_lat_min = 30;
      b_lat_max = 60;
    end
    if (mode == "fence" || mode == "rfence") begin
      fence_func = 3;
      cpl_ready_pct = 100;
    end
    if (mode == "lreset" || mode == "reset") begin
      ar_pct = 30;
      aw_pct = 40;
      r_gap  = 6;
      cpl_ready_pct = 40;
    end
    // B responses wait long enough that several writes are open at once
    if (mode == "werr") begin
      b_lat_min = 4;
      b_lat_max = 40;
    end
    evt_check = (mode != "lreset" && mode != "reset");
    generate_requests();

    // read bursts of the reference model for known requests
    read_bursts(32'h000A_4E30, 3, model_bursts);
    check(
        model_bursts.size() == 1 && model_bursts[0].addr == 32'h000A_4E30 &&
          model_bursts[0].beats == 2,
        "model: 12-byte read in one block");
    read_bursts(32'h000A_5820, 15, model_bursts);
    check(
        model_bursts.size() == 2 && model_bursts[0].addr == 32'h000A_5820 &&
          model_bursts[0].beats == 4 && model_bursts[1].addr == 32'h000A_5840 &&
          model_bursts[1].beats == 4,
        "model: 60-byte read across a block boundary");
    read_bursts(32'h000A_5804, 32, model_bursts);
    check(
        model_bursts.size() == 3 && model_bursts[0].addr == 32'h000A_5804 &&
          model_bursts[0].beats == 8 && model_bursts[1].addr == 32'h000A_5840 &&
          model_bursts[1].beats == 8 && model_bursts[2].addr == 32'h000A_5880 &&
          model_bursts[2].beats == 1,
        "model: 128-byte read at an odd DW");

    repeat (10) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
    running = 1;

    // Link resets while error responses are owed, each followed by a new
    // error mix. The first waits until the first mix has been taken whole.
    // Each lands with at least two B responses owed, one of them an error, or
    // after 2,000 cycles without.
    if (mode == "werr") begin
      for (int k = 0; k < 6; k++) begin
        int wait_n;
        wait_n = 0;
        if (k == 0) begin
          while (wait_n < 200000 && !(p_idx == preqs.size() && np_idx == npreqs.size())) begin
            @(posedge clk);
            wait_n++;
          end
        end else begin
          repeat ($urandom_range(100, 300)) @(posedge clk);
        end
        wait_n = 0;
        while (wait_n < 2000 && !(b_due.size() >= 2 && open_error_responses() > 0)) begin
          @(posedge clk);
          wait_n++;
        end
        link_reset_seq <= 1'b1;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        link_reset_seq <= 1'b0;
        @(posedge clk);
        for (int i = 0; i < count / 4; i++) error_mix_request(i);
      end
    end

    // Link resets in the middle of W, AR and R bursts and of a held AW, each followed by new
    // traffic. The reset lands when the wanted burst is in flight, or after
    // 2,000 cycles without one.
    if (mode == "lreset" || mode == "reset") begin
      for (int k = 0; k < 12; k++) begin
        int wait_n;
        repeat ($urandom_range(100, 300)) @(posedge clk);
        wait_n = 0;

        // reset mode: the link reset follows the next posted or non-posted take
        if (mode == "reset") begin
          lr_start_kind = 1 + k % 2;
          while (wait_n < 2000 && lr_start_kind != 0) begin
            @(posedge clk);
            wait_n++;
          end
          lr_start_kind = 0;
          repeat (2) @(posedge clk);
        end else begin

        // AR is held low for the AR case, so that the reset finds a burst waiting
        hold_ar = k % 4 == 1;
        while (wait_n < 2000 &&
               !(k % 4 == 0 && m_mmio_wvalid && !m_mmio_wlast ||
                 k % 4 == 1 && m_mmio_arvalid && !m_mmio_arready ||
                 k % 4 == 2 && m_mmio_rvalid && !m_mmio_rlast ||
                 k % 4 == 3 && m_mmio_awvalid && !m_mmio_awready)) begin
          @(posedge clk);
          wait_n++;
        end
        link_reset_seq <= 1'b1;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        hold_ar = 0;
        link_reset_seq <= 1'b0;
        end
        @(posedge clk);
        for (int i = 0; i < count / 4; i++) begin
          req_t r;
          int span;
          r.np   = $urandom_range(0, 1);
          r.func = $urandom_range(0, FUNC_N - 1);
          r.len  = $urandom_range(1, r.np ? 128 : 64);

          // Requests sent to an error region are drawn inside its upper half
          // to avoid crossing 4 KiB, which the parser drops as malformed.
          span   = (i % 8 == 0) ? 2048 : 4096;
          r.addr = {16'd0, 4'($urandom_range(0, 12)), 12'd0} + 32'(4096 - span) +
              32'($urandom_range(0, (span - 4 * r.len) / 4) * 4);
          // Requests to the error regions are reads, so that the round after
          // the last reset has UR and CA completions whatever the seed.
          if (i % 16 == 0) r.addr[15:12] = 4'hE;
          if (i % 16 == 8) r.addr[15:12] = 4'hD;
          if (i % 8 == 0) r.np = 1;
          r.fbe  = 4'($urandom_range(1, 15));
          r.lbe  = (r.len > 1) ? 4'($urandom_range(1, 15)) : 4'd0;
          push_request(r);
        end
      end
    end

    timeout = 0;
    while (!(p_idx == preqs.size() && np_idx == npreqs.size() && exp_aw.size() == 0 &&
             exp_w.size() == 0 && exp_ar.size() == 0 && rq.size() == 0 && exp_mx.size() == 0 &&
             cpl_data_idx >= got_hdr.size() && got_data.size() == 0 &&
             (cpl_hdr_idx >= exp_cpl.size())) &&
           timeout < 400000) begin
      @(posedge clk);
      timeout++;
      if (mode == "fence" && fence_at < 0 && timeout >= 400 && exp_w.size() > 1 && exp_w[0].loose &&
          !exp_w[0].last && m_mmio_wvalid) begin
        if_fence[fence_func] <= 1'b1;
        fence_at = cycle;
      end
      // fence a read with bursts still to issue
      if (mode == "rfence" && fence_at < 0 && timeout >= 400 && exp_ar.size() > 1 &&
          exp_ar[0].func == fence_func && exp_ar[1].func == fence_func) begin
        if_fence[fence_func] <= 1'b1;
        fence_at = cycle;
      end
      while (cpl_hdr_idx < exp_cpl.size() && exp_cpl[cpl_hdr_idx].rindex == drop_read) begin
        cpl_hdr_idx++;
      end
    end
    check(timeout < 400000, $sformatf(
          "all requests done (P %0d/%0d NP %0d/%0d cpl %0d/%0d)",
          p_idx,
          preqs.size(),
          np_idx,
          npreqs.size(),
          cpl_hdr_idx,
          exp_cpl.size()
          ));
    repeat (100) @(posedge clk);
    check(mmio_busy == '0, "no function busy at the end");
    check(int'(mmio_p_done_seq) == ((preqs.size() - seq_base) & 16'hFFFF), $sformatf(
          "posted writes finished %0d/%0d", mmio_p_done_seq, preqs.size() - seq_base));
    check(b_due.size() == 0 && rq.size() == 0, "AXI target idle");
    if (mode == "slow") begin
      slow_ok = 0;
      slow_n = 0;
      // the i-th B belongs to the i-th write that reached AXI
      widx = 0;
      foreach (oldest_open_read[w]) begin
        int b_index;
        if (wdropped[w] || wmx.exists(w)) continue;
        b_index = 0;
        for (int i = 0; i < w; i++) if (!wdropped[i] && !wmx.exists(i)) b_index++;
        slow_n++;
        if (b_cycle.exists(
                b_index + 1
            ) && r_last_cycle.exists(
                oldest_open_read[w]
            ) && b_cycle[b_index+1] < r_last_cycle[oldest_open_read[w]]) begin
          slow_ok++;
        end
      end
      check(slow_n > 10 && slow_ok == slow_n, $sformatf(
            "writes behind a stalled read: %0d of %0d finished first", slow_ok, slow_n));
    end
    $display(
        "%s: %0d writes, %0d reads, %0d completions (%0d UR, %0d CA), %0d AR, %0d writes dropped, %0d reads refused",
        mode, preqs.size(), npreqs.size(), cpl_seen, n_ur, n_ca, ar_fired, n_wdrop, n_rdrop);
    check(n_ur > 0 && n_ca > 0, "error completions covered");
    $display("%s: %0d MSI-X requests (%0d writes), %0d read error events, %0d write errors",
             mode, mx_seen, mx_w_seen, n_evt_read, n_b_err);
    $display(
        "%s: %0d write error events (%0d SLVERR, %0d DECERR, %0d functions), %0d stale error responses, %0d discarded by a link reset",
        mode, n_evt_write, n_b_slverr, n_b_decerr, werr_func_seen.size(), n_b_stale_err,
        n_evt_write_lost);
    check(werr_exp_q.size() == 0, $sformatf("%0d write error responses never logged",
                                            werr_exp_q.size()));
    check(mx_seen > 0 && mx_w_seen > 0, "MSI-X requests covered");
    if (evt_check) check(evt_read_q.size() == 0, "no read error event left over");
    check(n_b_err > 0, "write errors covered");
    if (mode == "werr") begin
      check(n_b_slverr > 0 && n_b_decerr > 0 && werr_func_seen.size() >= 3,
            "SLVERR and DECERR writes of several functions covered");
      check(n_b_stale_err > 0, "stale error responses after a link reset covered");
    end
    if (mode == "fence") check(n_wdrop > 0 && n_rdrop > 0, "fenced requests covered");
    if (mode == "rfence") begin
      $display("rfence: %0d bursts cut, fence at cycle %0d", n_ar_cut, fence_at);
      check(n_rdrop > 0 && n_ar_cut > 0, "fenced reads on AR and in the queue covered");
    end
    if (mode == "lreset") begin
      $display("lreset: %0d link resets, %0d in W, %0d on AR, %0d in R", n_lreset, n_lr_w,
               n_lr_ar, n_lr_r);
      check(n_lr_w > 0 && n_lr_ar > 0 && n_lr_r > 0, "link reset in W, AR and R bursts");
    end
    if (mode == "reset") begin
      $display("reset: %0d link resets after a take, %0d writes not started", n_lr_start,
               n_lr_lost);
      check(n_lr_start == 12 && n_lr_lost > 0, "link resets after a take covered");
      reset_under_held_beats();
    end
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "mmio failed");
    $finish;
  end

endmodule
