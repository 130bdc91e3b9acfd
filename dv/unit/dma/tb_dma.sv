// ============================================================================
// tb_dma.sv : unit testbench of the DMA unit
// ============================================================================
`include "spk_defs.vh"

// The models mix int and vector arithmetic, share queues between clocked
// processes and update them with blocking assignments, as testbenches do.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_dma;

  // --------------------------------------------------------------------------
  // Build sizes
  // --------------------------------------------------------------------------
  localparam DATA_W = `SPK_DATA_W;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam TAG_N = `SPK_TAG_N;
  localparam TAG_W = `SPK_TAG_W;
  localparam CPL_TIMEOUT = 4096;
  localparam CASE_CYCLES = 40000;
  localparam BYTES = DATA_W / 8;
  localparam SLOT_ROWS = 512 / BYTES;
  localparam SLOT_W = $clog2(SLOT_ROWS);
  localparam ROW_W = TAG_W + SLOT_W;
  localparam FUNC_USED = 8;

  localparam [1:0] OKAY = 2'b00;
  localparam [1:0] SLVERR = 2'b10;

  // expected outcome of a read beat
  localparam K_OK = 0;
  localparam K_ERR = 1;
  localparam K_EITHER = 2;

  // host behaviour for one read request
  localparam M_NORMAL = 0;
  localparam M_FAIL3 = 1;
  localparam M_WITHHOLD = 2;
  localparam M_DROP = 3;
  localparam M_UR = 4;
  localparam M_FORGE = 5;
  localparam M_HOLD = 6;
  localparam M_SPLIT = 7;
  localparam M_POISON = 8;
  localparam M_FAIL_LAST = 9;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic link_reset = 1'b0;
  always #1 clk = !clk;

  logic [3:0] awid, arid, bid, rid;
  logic [63:0] awaddr, araddr;
  logic [7:0] awlen, arlen, awuser, aruser;
  logic [2:0] awsize, arsize;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic awvalid, awready, arvalid, arready;
  logic [DATA_W-1:0] wdata, rdata;
  logic [DATA_W/8-1:0] wstrb;
  logic wlast, wvalid, wready, bvalid, bready, rlast, rvalid, rready;

  logic [7:0] cfg_bus;
  logic [FUNC_N-1:0] cfg_bm_en, host_relaxed;
  logic [3*FUNC_N-1:0] cfg_mps, cfg_mrrs;
  logic [2*FUNC_N-1:0] if_state;
  logic [FUNC_N-1:0] if_bound, if_fence, if_dma_block;
  logic [FUNC_N*STREAM_W-1:0] if_stream;

  logic p_valid, p_ready, p_h4, p_tag_report, p_data_valid, p_data_ready, p_data_last;
  logic [FUNC_W-1:0] p_func;
  logic [127:0] p_hdr;
  logic [10:0] p_len_dw;
  logic [DATA_W-1:0] p_data;
  logic np_valid, np_ready, np_h4, np_tag_report, np_data_valid, np_data_last;
  logic [FUNC_W-1:0] np_func;
  logic [127:0] np_hdr;
  logic [10:0] np_len_dw;
  logic [DATA_W-1:0] np_data;

  logic drop_valid;
  logic [TAG_W-1:0] drop_tag;

  logic cl_valid, cl_stream_valid, cl_hit;
  logic [TAG_W-1:0] cl_tag;
  logic [FUNC_W-1:0] cl_func;
  logic [STREAM_W-1:0] cl_stream;
  logic [6:0] cl_laddr;
  logic [11:0] cl_bcnt;
  logic [10:0] cl_len_dw;
  logic [2:0] cl_status;
  logic cl_poisoned = 1'b0;
  logic cl_match;
  logic cl_quiet;
  logic [ROW_W-1:0] cl_row;
  logic [SLOT_W:0] cl_rows;
  logic cb_wr_valid;
  logic [ROW_W-1:0] cb_wr_row;
  logic [DATA_W-1:0] cb_wr_data;
  logic cv_valid, cv_ok, cv_fail, cv_relaxed;
  logic [TAG_W-1:0] cv_tag;
  logic [15:0] cv_pseq, done_seq;
  logic [FUNC_N-1:0] dma_busy;
  logic [FUNC_N-1:0] dma_axi_busy;
  logic dma_evt_valid;
  logic [FUNC_W-1:0] dma_evt_func;
  logic [3:0] dma_evt_code;
  logic [127:0] dma_evt_hdr;

  // The receive path and the transmit queues are flushed by a link reset, so
  // they hold their valids and readys low while it is asserted.
  wire p_ready_in = p_ready && !link_reset;
  wire p_data_ready_in = p_data_ready && !link_reset;
  wire np_ready_in = np_ready && !link_reset;
  wire drop_valid_in = drop_valid && !link_reset;
  wire cl_valid_in = cl_valid && !link_reset;
  wire cb_wr_valid_in = cb_wr_valid && !link_reset;
  wire cv_valid_in = cv_valid && !link_reset;
  logic ce_valid;
  logic [TAG_W-1:0] ce_tag;
  logic [FUNC_W-1:0] ce_func;
  logic [STREAM_W-1:0] ce_stream;
  wire ce_valid_in = ce_valid && !link_reset;

  spk_dma #(
      .DATA_W     (DATA_W),
      .FUNC_N     (FUNC_N),
      .FUNC_W     (FUNC_W),
      .STREAM_N   (STREAM_N),
      .STREAM_W   (STREAM_W),
      .TAG_N      (TAG_N),
      .TAG_W      (TAG_W),
      .CPL_TIMEOUT(CPL_TIMEOUT)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .s_dma_awid          (awid),
      .s_dma_awaddr        (awaddr),
      .s_dma_awlen         (awlen),
      .s_dma_awsize        (awsize),
      .s_dma_awburst       (awburst),
      .s_dma_awuser        (awuser),
      .s_dma_awvalid       (awvalid),
      .s_dma_awready       (awready),
      .s_dma_wdata         (wdata),
      .s_dma_wstrb         (wstrb),
      .s_dma_wlast         (wlast),
      .s_dma_wvalid        (wvalid),
      .s_dma_wready        (wready),
      .s_dma_bid           (bid),
      .s_dma_bresp         (bresp),
      .s_dma_bvalid        (bvalid),
      .s_dma_bready        (bready),
      .s_dma_arid          (arid),
      .s_dma_araddr        (araddr),
      .s_dma_arlen         (arlen),
      .s_dma_arsize        (arsize),
      .s_dma_arburst       (arburst),
      .s_dma_aruser        (aruser),
      .s_dma_arvalid       (arvalid),
      .s_dma_arready       (arready),
      .s_dma_rid           (rid),
      .s_dma_rdata         (rdata),
      .s_dma_rresp         (rresp),
      .s_dma_rlast         (rlast),
      .s_dma_rvalid        (rvalid),
      .s_dma_rready        (rready),
      .cfg_bus             (cfg_bus),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_mps             (cfg_mps),
      .cfg_mrrs            (cfg_mrrs),
      .if_state            (if_state),
      .if_bound            (if_bound),
      .if_stream           (if_stream),
      .if_fence            (if_fence),
      .if_dma_block        (if_dma_block),
      .dma_p_tx_valid      (p_valid),
      .dma_p_tx_ready      (p_ready_in),
      .dma_p_tx_func       (p_func),
      .dma_p_tx_hdr        (p_hdr),
      .dma_p_tx_h4         (p_h4),
      .dma_p_tx_len_dw     (p_len_dw),
      .dma_p_tx_tag_report (p_tag_report),
      .dma_p_tx_data       (p_data),
      .dma_p_tx_data_valid (p_data_valid),
      .dma_p_tx_data_ready (p_data_ready_in),
      .dma_p_tx_data_last  (p_data_last),
      .dma_np_tx_valid     (np_valid),
      .dma_np_tx_ready     (np_ready_in),
      .dma_np_tx_func      (np_func),
      .dma_np_tx_hdr       (np_hdr),
      .dma_np_tx_h4        (np_h4),
      .dma_np_tx_len_dw    (np_len_dw),
      .dma_np_tx_tag_report(np_tag_report),
      .dma_np_tx_data      (np_data),
      .dma_np_tx_data_valid(np_data_valid),
      .dma_np_tx_data_ready(1'b1),
      .dma_np_tx_data_last (np_data_last),
      .txr_tag_drop_valid  (drop_valid_in),
      .txr_tag_drop_tag    (drop_tag),
      .cl_valid            (cl_valid_in),
      .cl_tag              (cl_tag),
      .cl_func             (cl_func),
      .cl_stream_valid     (cl_stream_valid),
      .cl_stream           (cl_stream),
      .cl_laddr            (cl_laddr),
      .cl_bcnt             (cl_bcnt),
      .cl_len_dw           (cl_len_dw),
      .cl_status           (cl_status),
      .cl_poisoned         (cl_poisoned),
      .cl_match            (cl_match),
      .cl_quiet            (cl_quiet),
      .cl_hit              (cl_hit),
      .cl_row              (cl_row),
      .cl_rows             (cl_rows),
      .cb_wr_valid         (cb_wr_valid_in),
      .cb_wr_row           (cb_wr_row),
      .cb_wr_data          (cb_wr_data),
      .cb_wr2_valid        (1'b0),
      .cb_wr2_row          ({ROW_W{1'b0}}),
      .cb_wr2_data         ({DATA_W{1'b0}}),
      .cv_valid            (cv_valid_in),
      .cv_tag              (cv_tag),
      .cv_ok               (cv_ok),
      .cv_fail             (cv_fail),
      .cv_pseq             (cv_pseq),
      .cv_relaxed          (cv_relaxed),
      .mmio_p_done_seq     (done_seq),
      .ce_valid            (ce_valid_in),
      .ce_tag              (ce_tag),
      .ce_func             (ce_func),
      .ce_stream           (ce_stream),
      .ce_ok               (1'b1),
      .dma_evt_valid       (dma_evt_valid),
      .dma_evt_func        (dma_evt_func),
      .dma_evt_code        (dma_evt_code),
      .dma_evt_hdr         (dma_evt_hdr),
      .dma_busy            (dma_busy),
      .dma_axi_busy        (dma_axi_busy)
  );

  // --------------------------------------------------------------------------
  // Test bookkeeping
  // --------------------------------------------------------------------------
  int cycle = 0;
  int errors = 0;
  int case_errors = 0;
  int passed = 0;
  int failed = 0;
  string case_name = "reset";

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Error status verdicts
  // --------------------------------------------------------------------------
  // The receive stream engine gives each stream completion with an error
  // status its verdict some cycles after the lookup, in lookup order. Here
  // every tag verifies.
  typedef struct {
    int tag;
    int func;
    int stream;
    int due;
  } status_t;
  status_t status_q[$];

  always @(posedge clk) begin
    ce_valid <= 1'b0;
    if (rst || link_reset) begin
      status_q.delete();
    end else begin
      if (cl_valid_in && cl_stream_valid && cl_status != `SPK_CPL_SC) begin
        status_t e;
        e.tag = int'(cl_tag);
        e.func = int'(cl_func);
        e.stream = int'(cl_stream);
        e.due = cycle + $urandom_range(4, 24);
        status_q.push_back(e);
      end
      if (status_q.size() > 0 && cycle >= status_q[0].due) begin
        automatic status_t e = status_q.pop_front();
        ce_valid  <= 1'b1;
        ce_tag    <= e.tag[TAG_W-1:0];
        ce_func   <= e.func[FUNC_W-1:0];
        ce_stream <= e.stream[STREAM_W-1:0];
      end
    end
  end

  // completion timeouts logged per function
  int timeout_evts[int];
  int timeout_evt_total = 0;

  // The event valid is reset synchronously, so it holds its initial value
  // until the first edge under reset and is ignored while reset is asserted.
  always @(posedge clk) begin
    if (!rst && dma_evt_valid) begin
      int f;
      f = int'(dma_evt_func);
      timeout_evts[f] = timeout_evts.exists(f) ? timeout_evts[f] + 1 : 1;
      timeout_evt_total++;
      if (dma_evt_code != `SPK_EVT_TIMEOUT || dma_evt_hdr != '0) begin
        error($sformatf("event code %0d header %h", dma_evt_code, dma_evt_hdr));
      end
    end
  end

  function automatic int timeouts_of(int f);
    return timeout_evts.exists(f) ? timeout_evts[f] : 0;
  endfunction

  task automatic error(input string msg);
    errors++;
    case_errors++;
    if (case_errors <= 8) $display("ERROR %0d [%s] %s", cycle, case_name, msg);
  endtask

  // --------------------------------------------------------------------------
  // Host memory and reference rules
  // --------------------------------------------------------------------------
  function automatic [DATA_W-1:0] mem_row(input longint unsigned addr);
    logic [DATA_W-1:0] row;
    longint unsigned a;
    for (int k = 0; k < DATA_W / 32; k++) begin
      a = addr + 4 * k;
      row[32*k+:32] = (a[31:0] * 32'h9E3779B1) ^ (a[63:32] * 32'h85EBCA6B) ^ {a[15:0], a[31:16]};
    end
    return row;
  endfunction

  function automatic int mps_bytes(input int f);
    return (cfg_mps[3*f+:3] == 0) ? 128 : 256;
  endfunction

  function automatic int mrrs_bytes(input int f);
    automatic int code = cfg_mrrs[3*f+:3];
    return (code == 0) ? 128 : (code == 1) ? 256 : 512;
  endfunction

  // memory request header in wire byte order, TC and Attr zero
  function automatic [127:0] req_hdr(input bit write, input longint unsigned addr, input int len_dw,
                                     input int func, input int tag);
    logic [7:0] b[16];
    logic [127:0] h;
    automatic bit four = (addr >> 32) != 0;
    for (int i = 0; i < 16; i++) b[i] = 8'h00;
    b[0] = {write ? 2'b01 : 2'b00, four, 5'b00000};
    b[1] = 8'h00;
    b[2] = {6'b000000, len_dw[9:8]};
    b[3] = len_dw[7:0];
    b[4] = cfg_bus;
    b[5] = func[7:0];
    b[6] = tag[7:0];
    b[7] = 8'hFF;
    if (four) begin
      b[8]  = addr[63:56];
      b[9]  = addr[55:48];
      b[10] = addr[47:40];
      b[11] = addr[39:32];
      b[12] = addr[31:24];
      b[13] = addr[23:16];
      b[14] = addr[15:8];
      b[15] = {addr[7:2], 2'b00};
    end else begin
      b[8]  = addr[31:24];
      b[9]  = addr[23:16];
      b[10] = addr[15:8];
      b[11] = {addr[7:2], 2'b00};
    end
    for (int i = 0; i < 16; i++) h[8*i+:8] = b[i];
    return h;
  endfunction

  // --------------------------------------------------------------------------
  // Expected traffic
  // --------------------------------------------------------------------------
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int size;
    int burst;
    int user;
    int err;
  } burst_t;

  typedef struct {
    logic [127:0] hdr;
    bit h4;
    int len_dw;
    int func;
    logic [DATA_W-1:0] data[$];
  } mwr_t;

  typedef struct {
    longint unsigned addr;
    int bytes;
    int func;
    bit relaxed;
  } mrd_t;

  burst_t aw_q[$];
  burst_t ar_q[$];
  logic [DATA_W-1:0] w_q[$];
  bit w_last_q[$];
  int exp_b[16][$];
  longint unsigned exp_r[16][$];
  bit exp_rlast[16][$];
  int exp_kind[longint unsigned];
  int beat_func[longint unsigned];
  mwr_t exp_mwr[$];
  mrd_t exp_mrd[$];
  int ar_func_q[$];

  int reads_open = 0;
  int writes_open = 0;
  longint unsigned next_addr = 64'h1000;
  int align_bytes = BYTES;

  // a fresh address range that stays inside one 4 KiB page
  function automatic longint unsigned fresh_addr(input int beats, input bit high);
    longint unsigned a;
    automatic int bytes = beats * BYTES;
    next_addr += BYTES * $urandom_range(0, 3);
    next_addr = (next_addr + align_bytes - 1) / align_bytes * align_bytes;
    if ((next_addr % 4096) + bytes > 4096) next_addr = (next_addr / 4096 + 1) * 4096;
    a = next_addr;
    next_addr += bytes;
    if (high) a = a | (longint'($urandom_range(1, 255)) << 36);
    return a;
  endfunction

  function automatic bit refused(input int f);
    automatic int st = if_state[2*f+:2];
    return link_reset || !cfg_bm_en[f] || if_dma_block[f] || if_fence[f] ||
        (st == `SPK_IF_LOCKED) || (st == `SPK_IF_ERROR);
  endfunction

  // queue one write burst and its expected TLPs
  task automatic add_write(input int id, input int f, input int beats, input bit high,
                           input bit bad);
    burst_t b;
    longint unsigned cur;
    int left;
    logic [DATA_W-1:0] data[$];
    b.id = id;
    b.len = beats - 1;
    b.user = f;
    b.size = $clog2(BYTES);
    b.burst = 1;
    b.addr = fresh_addr(beats, high);
    if (bad) begin
      case ($urandom_range(
          0, 2
      ))
        0: b.size = $clog2(BYTES) - 1;
        1: b.burst = 2;
        default: b.addr = b.addr + 4;
      endcase
    end
    b.err = bad || refused(f);
    aw_q.push_back(b);
    writes_open++;
    for (int k = 0; k < beats; k++) begin
      logic [DATA_W-1:0] d;
      for (int j = 0; j < DATA_W / 32; j++) d[32*j+:32] = $urandom;
      data.push_back(d);
      w_q.push_back(d);
      w_last_q.push_back(k == beats - 1);
    end
    if (b.err) return;
    cur  = b.addr;
    left = beats * BYTES;
    while (left > 0) begin
      mwr_t m;
      automatic int limit = mps_bytes(f);
      automatic longint unsigned boundary = (cur / limit + 1) * limit;
      automatic int n = (boundary - cur < left) ? int'(boundary - cur) : left;
      m.len_dw = n / 4;
      m.func = f;
      m.h4 = (cur >> 32) != 0;
      m.hdr = req_hdr(1, cur, n / 4, f, 0);
      for (int k = 0; k < n / BYTES; k++) m.data.push_back(data.pop_front());
      exp_mwr.push_back(m);
      cur += n;
      left -= n;
    end
  endtask

  // queue one read burst and its expected requests and beats
  task automatic add_read(input int id, input int f, input int beats, input bit high,
                          input bit bad);
    burst_t b;
    longint unsigned cur;
    int left;
    b.id = id;
    b.len = beats - 1;
    b.user = f;
    b.size = $clog2(BYTES);
    b.burst = 1;
    b.addr = fresh_addr(beats, high);
    if (bad) begin
      case ($urandom_range(
          0, 2
      ))
        0: b.size = $clog2(BYTES) - 1;
        1: b.burst = 0;
        default: b.addr = b.addr + 8;
      endcase
    end
    b.err = bad || refused(f);
    ar_q.push_back(b);
    reads_open++;
    for (int k = 0; k < beats; k++) begin
      automatic longint unsigned a = b.addr + k * BYTES;
      exp_r[id].push_back(a);
      exp_rlast[id].push_back(k == beats - 1);
      exp_kind[a]  = b.err ? K_ERR : K_OK;
      beat_func[a] = f;
    end
    if (!b.err) begin
      cur  = b.addr;
      left = beats * BYTES;
      while (left > 0) begin
        mrd_t m;
        automatic int limit = mrrs_bytes(f);
        automatic longint unsigned boundary = (cur / limit + 1) * limit;
        automatic int n = (boundary - cur < left) ? int'(boundary - cur) : left;
        m.addr = cur;
        m.bytes = n;
        m.func = f;
        // The MRd carries no attributes. The host still sets RO on the
        // completions of some functions to cover relaxed release.
        m.relaxed = host_relaxed[f];
        exp_mrd.push_back(m);
        cur += n;
        left -= n;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Backpressure knobs
  // --------------------------------------------------------------------------
  int r_ready_pct = 100;
  int b_ready_pct = 100;
  int tx_ready_pct = 100;
  bit np_hold = 0;
  int aw_gap_pct = 0;
  int w_gap_pct = 0;

  // --------------------------------------------------------------------------
  // AXI master
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      awvalid <= 1'b0;
    end else if (!awvalid || awready) begin
      if (aw_q.size() > 0 && $urandom_range(0, 99) >= aw_gap_pct) begin
        automatic burst_t b = aw_q.pop_front();
        awvalid <= 1'b1;
        awid <= b.id[3:0];
        awaddr <= b.addr;
        awlen <= b.len[7:0];
        awsize <= b.size[2:0];
        awburst <= b.burst[1:0];
        awuser <= b.user[7:0];
        exp_b[b.id].push_back(b.err);
      end else begin
        awvalid <= 1'b0;
      end
    end
  end

  // a burst part-way through its W beats
  bit w_mid = 0;

  always @(posedge clk) begin
    if (!rst && wvalid && wready) w_mid = !wlast;
    if (rst) begin
      wvalid <= 1'b0;
    end else if (!wvalid || wready) begin
      if (w_q.size() > 0 && $urandom_range(0, 99) >= w_gap_pct) begin
        wvalid <= 1'b1;
        wdata  <= w_q.pop_front();
        wlast  <= w_last_q.pop_front();
      end else begin
        wvalid <= 1'b0;
      end
    end
  end

  assign wstrb = '1;

  always @(posedge clk) begin
    if (rst) begin
      arvalid <= 1'b0;
    end else if (!arvalid || arready) begin
      if (ar_q.size() > 0 && $urandom_range(0, 99) >= aw_gap_pct) begin
        automatic burst_t b = ar_q.pop_front();
        arvalid <= 1'b1;
        arid <= b.id[3:0];
        araddr <= b.addr;
        arlen <= b.len[7:0];
        arsize <= b.size[2:0];
        arburst <= b.burst[1:0];
        aruser <= b.user[7:0];
      end else begin
        arvalid <= 1'b0;
      end
    end
  end

  // B monitor
  always @(posedge clk) begin
    bready <= ($urandom_range(0, 99) < b_ready_pct);
    if (!rst && bvalid && bready) begin
      if (exp_b[bid].size() == 0) begin
        error($sformatf("unexpected B id %0d", bid));
      end else begin
        automatic int e = exp_b[bid].pop_front();
        if (e == K_EITHER ? (bresp != OKAY && bresp != SLVERR) : (bresp != (e ? SLVERR : OKAY)))
          error($sformatf("B id %0d resp %0d", bid, bresp));
        writes_open--;
      end
    end
  end

  // R monitor
  int fence_cycle[int];
  int fence_beats[int];
  int latency_min = 1 << 30;
  int latency_max = 0;
  int latency_n = 0;
  int rel_cycle[longint unsigned];
  int order_seq[longint unsigned];
  bit order_relaxed[longint unsigned];
  int r_beats = 0;
  int r_beats_id[16];
  bit r_mid = 0;
  bit r_was_held = 0;
  int r_offer_cycle = 0;
  int r_slverr = 0;
  bit measure = 0;

  always @(posedge clk) begin
    rready <= ($urandom_range(0, 99) < r_ready_pct);
    if (!rst && measure && rvalid && rel_cycle.exists(exp_r[rid].size() ? exp_r[rid][0] : 0)) begin
      automatic longint unsigned a = exp_r[rid][0];
      automatic int lat = cycle - 1 - rel_cycle[a];
      rel_cycle.delete(a);
      if (lat < latency_min) latency_min = lat;
      if (lat > latency_max) latency_max = lat;
      latency_n++;
    end
    if (!rst && rvalid && !r_was_held) r_offer_cycle = cycle;
    r_was_held = rvalid && !rready;
    if (!rst && rvalid && rready) begin
      r_mid = !rlast;
      r_beats++;
      r_beats_id[rid]++;
      if (exp_r[rid].size() == 0) begin
        error($sformatf("unexpected R id %0d", rid));
      end else begin
        automatic longint unsigned a = exp_r[rid].pop_front();
        automatic bit l = exp_rlast[rid].pop_front();
        automatic int k = exp_kind[a];
        automatic int f = beat_func[a];
        if (rlast != l) error($sformatf("R id %0d addr %h rlast %0d", rid, a, rlast));
        // a beat first offered after the fence leaves with SLVERR
        if (fence_cycle.exists(f) && r_offer_cycle > fence_cycle[f] + 1) begin
          k = K_ERR;
          fence_beats[f]++;
        end
        if (rresp == OKAY) begin
          if (k == K_ERR) error($sformatf("R addr %h OKAY, expected SLVERR", a));
          if (rdata != mem_row(a)) error($sformatf("R addr %h data mismatch", a));
          if (order_seq.exists(a) && !order_relaxed[a] && $signed(16'(done_seq - order_seq[a])) < 0)
            error($sformatf("R addr %h released before posted writes", a));
        end else begin
          if (k == K_OK) error($sformatf("R addr %h resp %0d, expected OKAY", a, rresp));
          if (rresp != SLVERR) error($sformatf("R addr %h resp %0d", a, rresp));
          r_slverr++;
          if (rdata != '0) error($sformatf("R addr %h SLVERR beat carries data", a));
        end
        exp_kind.delete(a);
        order_seq.delete(a);
        order_relaxed.delete(a);
        if (l) reads_open--;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transmit queue models
  // --------------------------------------------------------------------------
  logic [127:0] cap_hdr_q[$];
  int cap_len_q[$];
  int cap_func_q[$];
  bit cap_h4_q[$];
  logic [DATA_W-1:0] cap_data_q[$];
  bit cap_last_q[$];
  int mwr_n = 0;

  always @(posedge clk) begin
    p_ready <= ($urandom_range(0, 99) < tx_ready_pct);
    p_data_ready <= ($urandom_range(0, 99) < tx_ready_pct);
    if (link_reset) begin
      cap_hdr_q.delete();
      cap_len_q.delete();
      cap_func_q.delete();
      cap_h4_q.delete();
      cap_data_q.delete();
      cap_last_q.delete();
      exp_mwr.delete();
    end
    if (!rst && p_valid && p_ready_in) begin
      cap_hdr_q.push_back(p_hdr);
      cap_len_q.push_back(p_len_dw);
      cap_func_q.push_back(p_func);
      cap_h4_q.push_back(p_h4);
      if (p_tag_report) error("MWr with tag report");
    end
    if (!rst && p_data_valid && p_data_ready_in) begin
      cap_data_q.push_back(p_data);
      cap_last_q.push_back(p_data_last);
    end
    // match a complete TLP against the reference
    if (cap_hdr_q.size() > 0 && cap_data_q.size() >= cap_len_q[0] * 4 / BYTES) begin
      mwr_t m;
      automatic int beats = cap_len_q[0] * 4 / BYTES;
      automatic logic [127:0] mask = ~(128'hFF << 48);
      mwr_n++;
      if (exp_mwr.size() == 0) begin
        error("unexpected MWr");
      end else begin
        m = exp_mwr.pop_front();
        if ((cap_hdr_q[0] & mask) != (m.hdr & mask))
          error($sformatf("MWr header %h expected %h", cap_hdr_q[0], m.hdr));
        if (cap_len_q[0] != m.len_dw) error("MWr len_dw");
        if (cap_func_q[0] != m.func) error("MWr func");
        if (cap_h4_q[0] != m.h4) error("MWr h4");
      end
      for (int k = 0; k < beats; k++) begin
        automatic logic [DATA_W-1:0] d = cap_data_q.pop_front();
        automatic bit l = cap_last_q.pop_front();
        if (l != (k == beats - 1)) error("MWr data_last");
        if (m.data.size() > k && d != m.data[k]) error("MWr payload");
      end
      void'(cap_hdr_q.pop_front());
      void'(cap_len_q.pop_front());
      void'(cap_func_q.pop_front());
      void'(cap_h4_q.pop_front());
    end
  end

  // --------------------------------------------------------------------------
  // Host
  // --------------------------------------------------------------------------
  typedef struct {
    int tag;
    longint unsigned addr;
    int bytes;
    int func;
    bit pv;
    int ps;
    bit relaxed;
    int rcb;
    int mode;
    int offset;
    int ncpl;
    bit failed;
    int issue_cycle;
    bit active;
  } req_t;

  req_t req[int];
  int next_req = 0;
  int active_q[$];
  int mode_plan[$];
  int rcb_plan = 0;
  bit tag_busy[TAG_N];
  int drop_q[$];
  int drop_time_q[$];
  int late_q[$];
  int late_time_q[$];
  int mrd_n = 0;
  int bound_stream[int];

  always @(posedge clk) begin
    np_ready <= !np_hold && ($urandom_range(0, 99) < tx_ready_pct);
    if (link_reset) exp_mrd.delete();
    if (!rst && np_valid && np_ready_in) begin
      automatic int t = np_hdr[55:48];
      automatic int len = {np_hdr[17:16], np_hdr[31:24]};
      mrd_t m;
      req_t r;
      mrd_n++;
      if (np_len_dw != 0 || !np_tag_report) error("MRd len_dw or tag report");
      if (np_data_valid || np_data_last || np_data != '0) error("MRd with payload signals");
      if (exp_mrd.size() == 0) begin
        error("unexpected MRd");
      end else begin
        m = exp_mrd.pop_front();
        if (np_hdr != req_hdr(0, m.addr, m.bytes / 4, m.func, t))
          error($sformatf(
                "MRd header %h expected %h", np_hdr, req_hdr(0, m.addr, m.bytes / 4, m.func, t)));
        if (np_func != m.func) error("MRd func");
        if (np_h4 != ((m.addr >> 32) != 0)) error("MRd h4");
        if (t >= TAG_N || tag_busy[t]) error($sformatf("MRd tag %0d in use", t));
        tag_busy[t] = 1'b1;
        r.tag = t;
        r.addr = m.addr;
        r.bytes = len * 4;
        r.func = m.func;
        r.pv = if_bound[m.func];
        r.ps = if_stream[STREAM_W*m.func+:STREAM_W];
        r.relaxed = m.relaxed;
        r.rcb = (rcb_plan != 0) ? rcb_plan : ($urandom_range(0, 1) ? 64 : 128);
        r.mode = (mode_plan.size() > 0) ? mode_plan.pop_front() : M_NORMAL;
        r.offset = 0;
        r.ncpl = 0;
        r.failed = 0;
        r.issue_cycle = cycle;
        r.active = 1;
        req[next_req] = r;
        case (r.mode)
          M_DROP: begin
            drop_q.push_back(next_req);
            drop_time_q.push_back(cycle + $urandom_range(1, 6));
            mark_range(r.addr, r.bytes, K_ERR);
          end
          M_WITHHOLD: begin
            late_q.push_back(next_req);
            late_time_q.push_back(cycle + CPL_TIMEOUT * 5 / 4 + 8);
            mark_range(r.addr, r.bytes, K_ERR);
          end
          M_UR: mark_range(r.addr, r.bytes, K_ERR);
          M_SPLIT: mark_range(r.addr, r.bytes, K_ERR);
          M_POISON: mark_range(r.addr, r.bytes, K_ERR);
          M_FAIL_LAST: begin
            mark_range(r.addr, r.bytes, K_ERR);
            fail_last_bytes += r.bytes;
          end
          default: ;
        endcase
        if (r.mode != M_DROP && r.mode != M_WITHHOLD && r.mode != M_HOLD)
          active_q.push_back(next_req);
        next_req++;
      end
    end
  end

  task automatic mark_range(input longint unsigned addr, input int bytes, input int kind);
    for (int o = 0; o < bytes; o += BYTES) begin
      if (exp_kind.exists(addr + o) && exp_kind[addr+o] != K_EITHER) exp_kind[addr+o] = kind;
    end
  endtask

  // held requests are released by the fence case
  task automatic release_held();
    foreach (req[i]) begin
      if (req[i].active && req[i].mode == M_HOLD) begin
        req[i].mode = M_NORMAL;
        active_q.push_back(i);
      end
    end
  endtask

  // tag drop reports
  always @(posedge clk) begin
    drop_valid <= 1'b0;
    if (link_reset) begin
      drop_q.delete();
      drop_time_q.delete();
    end else if (!rst && drop_q.size() > 0 && cycle >= drop_time_q[0]) begin
      automatic int i = drop_q.pop_front();
      void'(drop_time_q.pop_front());
      drop_valid <= 1'b1;
      drop_tag   <= req[i].tag[TAG_W-1:0];
      req[i].active = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Receive path model
  // --------------------------------------------------------------------------
  // A lookup is driven at one edge and its result is sampled two edges later.
  typedef struct {
    bit valid;
    int ri;
    int offset;
    int bytes;
    int expect_hit;
    bit poisoned;
    bit fail;
    bit garbage;
    int pseq;
    int want_match;
    int want_quiet;
  } look_t;

  typedef struct {
    int tag;
    bit ok;
    int pseq;
    bit relaxed;
    int ri;
    bit last;
    int wr_seq;
    int not_before;
    int early;
  } verdict_t;

  look_t look_pipe[2];
  logic [ROW_W-1:0] wr_row_q[$];
  logic [DATA_W-1:0] wr_data_q[$];
  int wr_time_q[$];
  verdict_t vd_q[$];
  int wr_seq = 0;
  int wr_done = 0;
  int rx_pace_pct = 100;
  int lookups = 0;
  int hits = 0;
  int p_rx_seq = 0;
  int done_pct = 100;
  int forge_n = 0;
  int split_cycle = -1;
  int poison_n = 0;
  int poison_bytes = 0;
  int split_bytes = 0;
  int forge_expect[$];
  int last_cpl_cycle[int];
  bit verdict_after_rows = 0;
  int fail_last_bytes = 0;
  bit seq_hold = 0;
  int relaxed_plan[$];
  int verdicts_given = 0;

  // A read waits for the posted writes of every completion without RO
  // (specification section 10.1), so its latest strict pseq is kept.
  bit read_strict[int];
  int read_pseq[int];

  // lookups for a tag whose MRd has not left yet
  typedef struct {
    int tag;
    int func;
    bit pv;
    int ps;
    longint unsigned addr;
    int bytes;
    int len;
    logic [2:0] status;
    int want_match;
    int want_quiet;
  } early_t;

  early_t early_q[$];
  int early_n = 0;

  // One lookup of a case, with its expected match and quiet flags. A flag
  // expected as -1 is not checked.
  task automatic push_early(input int t, input int f, input bit pv, input int ps,
                            input longint unsigned a, input int bytes, input logic [2:0] status,
                            input int want_match, input int want_quiet);
    early_t e;
    e.tag = t;
    e.func = f;
    e.pv = pv;
    e.ps = ps;
    e.addr = a;
    e.bytes = bytes;
    e.len = bytes;
    e.status = status;
    e.want_match = want_match;
    e.want_quiet = want_quiet;
    early_q.push_back(e);
  endtask

  // a Successful Completion that carries only part of the bytes left
  task automatic push_early_part(input int t, input int f, input bit pv, input int ps,
                                 input longint unsigned a, input int bytes, input int len,
                                 input int want_match, input int want_quiet);
    push_early(t, f, pv, ps, a, bytes, `SPK_CPL_SC, want_match, want_quiet);
    early_q[$].len = len;
  endtask

  // lookups of a case and their results
  task automatic wait_early(input int n0, input int n);
    while (early_n - n0 < n) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  function automatic look_t make_look(input int ri);
    look_t l;
    automatic req_t r = req[ri];
    automatic int off = r.offset;
    automatic int to_rcb = r.rcb - int'((r.addr + off) % r.rcb);
    automatic int n = (r.bytes - off < to_rcb) ? r.bytes - off : to_rcb;
    l.valid = 1;
    l.ri = ri;
    l.offset = off;
    l.bytes = n;
    // a fenced function's completions are counted without a claim
    l.expect_hit = if_fence[r.func] ? 0 : r.failed ? 2 : 1;
    l.fail = ((r.mode == M_FAIL3) && (r.ncpl == 2)) ||
        ((r.mode == M_FAIL_LAST) && (off + n == r.bytes));
    l.poisoned = 0;
    l.garbage = l.fail;
    l.pseq = p_rx_seq;
    l.want_match = -1;
    l.want_quiet = -1;
    return l;
  endfunction

  always @(posedge clk) begin
    look_t now;
    now.valid = 0;
    now.poisoned = 0;
    cl_valid <= 1'b0;
    cl_poisoned <= 1'b0;
    if (link_reset) begin
      // the receive path is flushed, and no completion of an earlier request follows
      look_pipe[0].valid = 0;
      look_pipe[1].valid = 0;
      active_q.delete();
      early_q.delete();
      forge_expect.delete();
      late_q.delete();
      late_time_q.delete();
      wr_row_q.delete();
      wr_data_q.delete();
      wr_time_q.delete();
      wr_seq = wr_done;
      vd_q.delete();
      read_strict.delete();
      read_pseq.delete();
      foreach (req[i]) req[i].active = 0;
      cb_wr_valid <= 1'b0;
      cv_valid <= 1'b0;
    end else if (!rst) begin
      // posted ordering counters
      if ($urandom_range(0, 9) == 0 && !seq_hold) p_rx_seq++;
      if (16'(p_rx_seq - done_seq) != 0 && $urandom_range(0, 99) < done_pct && !seq_hold)
        done_seq <= done_seq + 1'b1;

      // result of the lookup two edges back
      if (look_pipe[1].valid) begin
        automatic look_t l = look_pipe[1];
        lookups++;
        if (cl_hit) hits++;
        if (l.poisoned && !cl_match) error("poisoned completion did not match its tag");
        if (l.ri >= 0 && l.expect_hit == 1 && (!cl_match || cl_quiet) &&
            !if_fence[req[l.ri].func])
          error("match and quiet flags of a hit");
        if (l.want_match >= 0 && cl_match != l.want_match[0])
          error($sformatf("cl_match %0d, expected %0d", cl_match, l.want_match));
        if (l.want_quiet >= 0 && cl_quiet != l.want_quiet[0])
          error($sformatf("cl_quiet %0d, expected %0d", cl_quiet, l.want_quiet));
        if (l.expect_hit == 0 && cl_hit)
          error($sformatf("lookup hit, expected none (req %0d)", l.ri));
        // the lookup sees a fence raised in the cycle after it was sent
        if (l.expect_hit == 1 && !cl_hit && !(l.ri >= 0 && if_fence[req[l.ri].func]))
          error($sformatf("lookup missed (req %0d off %0d)", l.ri, l.offset));
        if (cl_hit && l.expect_hit != 0) begin
          automatic req_t r = req[l.ri];
          automatic int row0 = r.tag * SLOT_ROWS + l.offset / BYTES;
          verdict_t v;
          if (cl_row != row0[ROW_W-1:0]) error($sformatf("cl_row %0d expected %0d", cl_row, row0));
          if (cl_rows != l.bytes / BYTES) error("cl_rows");
          for (int k = 0; k < l.bytes / BYTES; k++) begin
            automatic logic [DATA_W-1:0] d = mem_row(r.addr + l.offset + k * BYTES);
            wr_row_q.push_back(row0 + k);
            wr_time_q.push_back(cycle + 1);
            wr_data_q.push_back(l.garbage ? ~d : d);
            wr_seq++;
          end
          v.tag = r.tag;
          v.ok = !l.fail;
          v.pseq = l.pseq;
          v.relaxed = (relaxed_plan.size() > 0) ? relaxed_plan.pop_front() : r.relaxed;
          v.ri = l.ri;
          v.last = (l.offset + l.bytes == r.bytes);
          v.wr_seq = wr_seq;
          v.not_before = cycle + $urandom_range(0, 2);
          v.early = verdict_after_rows ? 0 : $urandom_range(0, 1);
          vd_q.push_back(v);
        end
      end
      look_pipe[1] = look_pipe[0];
      look_pipe[0].valid = 0;

      // one lookup per cycle at most
      if (early_q.size() > 0) begin
        automatic early_t e = early_q.pop_front();
        now.valid = 1;
        now.ri = -1;
        now.offset = 0;
        now.bytes = e.bytes;
        now.expect_hit = 0;
        now.fail = 0;
        now.garbage = 0;
        now.pseq = p_rx_seq;
        now.want_match = e.want_match;
        now.want_quiet = e.want_quiet;
        cl_valid <= 1'b1;
        cl_tag <= e.tag[TAG_W-1:0];
        cl_func <= e.func[FUNC_W-1:0];
        cl_stream_valid <= e.pv;
        cl_stream <= e.ps[STREAM_W-1:0];
        cl_laddr <= 7'(e.addr);
        cl_bcnt <= 12'(e.bytes);
        cl_len_dw <= (e.status == `SPK_CPL_SC) ? 11'(e.len / 4) : 11'd0;
        cl_status <= e.status;
        early_n++;
      end else if (forge_expect.size() > 0) begin
        // forged lookups prepared by a case: ri, kind
        automatic int   ri = forge_expect.pop_front();
        automatic int   kind = forge_expect.pop_front();
        automatic req_t r = req[ri];
        now = make_look(ri);
        now.expect_hit = 0;
        cl_valid <= 1'b1;
        cl_tag <= r.tag[TAG_W-1:0];
        cl_func <= r.func[FUNC_W-1:0];
        cl_stream_valid <= r.pv;
        cl_stream <= r.ps[STREAM_W-1:0];
        cl_laddr <= 7'(r.addr);
        cl_bcnt <= 12'(r.bytes);
        cl_len_dw <= 11'(BYTES / 4);
        cl_status <= `SPK_CPL_SC;
        case (kind)
          1: begin  // other stream
            cl_stream_valid <= 1'b1;
            cl_stream <= r.pv ? STREAM_W'(r.ps + 1) : '0;
            cl_laddr <= 7'(r.addr + r.offset);
            cl_bcnt <= 12'(r.bytes - r.offset);
          end
          2: begin  // other function
            cl_func  <= FUNC_W'(r.func + 1);
            cl_laddr <= 7'(r.addr + r.offset);
            cl_bcnt  <= 12'(r.bytes - r.offset);
          end
          default: ;  // rows already claimed
        endcase
        forge_n++;
      end else if (active_q.size() > 0 && wr_row_q.size() < 6 && $urandom_range(
              0, 99
          ) < rx_pace_pct) begin
        automatic int   pick = $urandom_range(0, (active_q.size() < 8 ? active_q.size() : 8) - 1);
        automatic int   ri = active_q[pick];
        automatic req_t r = req[ri];
        now = make_look(ri);
        cl_valid <= 1'b1;
        cl_tag <= r.tag[TAG_W-1:0];
        cl_func <= r.func[FUNC_W-1:0];
        cl_stream_valid <= r.pv;
        cl_stream <= r.ps[STREAM_W-1:0];
        cl_laddr <= 7'(r.addr + r.offset);
        cl_bcnt <= 12'(r.bytes - r.offset);
        cl_len_dw <= 11'(now.bytes / 4);
        cl_status <= `SPK_CPL_SC;
        if (r.mode == M_UR) begin
          cl_status <= `SPK_CPL_UR;
          cl_len_dw <= 11'd0;
          now.expect_hit = 0;
          now.bytes = r.bytes - r.offset;
        end
        // A poisoned first completion fails the read, and the rest follows
        // and retires the tag.
        if (r.mode == M_POISON && r.ncpl == 0) begin
          cl_poisoned <= 1'b1;
          now.expect_hit = 0;
          now.poisoned = 1;
          poison_n++;
          poison_bytes = r.bytes;
          req[ri].failed = 1;
        end
        // The first completion ends 32 bytes into a 64-byte block, and the
        // rest follows on the boundary. An MRd too short for that cut, such
        // as the 32-byte head of a burst split at the MRRS boundary, is cut
        // after 16 bytes instead so that bytes still follow.
        if (r.mode == M_SPLIT && r.ncpl == 0) begin
          automatic int cut = ((r.addr + r.offset) % 64 == 0) ? 32 : 64;
          if (cut >= r.bytes) cut = 16;
          cl_len_dw <= 11'(cut / 4);
          now.expect_hit = 0;
          now.bytes = cut;
          split_cycle = cycle;
          split_bytes = r.bytes;
          req[ri].failed = 1;
        end
        if (req[ri].failed || now.fail) last_cpl_cycle[ri] = cycle;
        if (r.mode == M_FORGE && r.ncpl == 1) begin
          forge_expect.push_back(ri);
          forge_expect.push_back(0);
          forge_expect.push_back(ri);
          forge_expect.push_back(1);
          forge_expect.push_back(ri);
          forge_expect.push_back(2);
        end
        if (now.fail) begin
          req[ri].failed = 1;
          mark_range(r.addr, r.bytes, K_ERR);
        end
        req[ri].offset += now.bytes;
        req[ri].ncpl++;
        if (req[ri].offset >= r.bytes) begin
          active_q.delete(pick);
          req[ri].active = 0;
        end
      end else if (late_q.size() > 0 && cycle >= late_time_q[0]) begin
        // completion after the timeout: dropped at the lookup
        automatic int   ri = late_q.pop_front();
        automatic req_t r = req[ri];
        void'(late_time_q.pop_front());
        now = make_look(ri);
        now.expect_hit = 0;
        cl_valid <= 1'b1;
        cl_tag <= r.tag[TAG_W-1:0];
        cl_func <= r.func[FUNC_W-1:0];
        cl_stream_valid <= r.pv;
        cl_stream <= r.ps[STREAM_W-1:0];
        cl_laddr <= 7'(r.addr);
        cl_bcnt <= 12'(r.bytes);
        cl_len_dw <= 11'(now.bytes / 4);
        cl_status <= `SPK_CPL_SC;
        req[ri].active = 0;
      end
      look_pipe[0] = now;

      // row writes, one per cycle
      cb_wr_valid <= 1'b0;
      if (wr_row_q.size() > 0 && wr_time_q[0] <= cycle) begin
        void'(wr_time_q.pop_front());
        cb_wr_valid <= 1'b1;
        cb_wr_row   <= wr_row_q.pop_front();
        cb_wr_data  <= wr_data_q.pop_front();
        wr_done++;
      end

      // verdicts in completion order, after their rows
      cv_valid <= 1'b0;
      // a verdict may lead the last row write of its completion by one cycle
      if (vd_q.size() > 0 && vd_q[0].wr_seq <= wr_done + vd_q[0].early &&
          cycle >= vd_q[0].not_before) begin
        automatic verdict_t v = vd_q.pop_front();
        automatic req_t r = req[v.ri];
        verdicts_given++;
        cv_valid <= 1'b1;
        cv_tag <= v.tag[TAG_W-1:0];
        cv_ok <= v.ok;
        cv_fail <= !v.ok;
        cv_pseq <= 16'(v.pseq);
        cv_relaxed <= v.relaxed;
        if (v.ok && !v.relaxed) begin
          read_strict[v.ri] = 1;
          read_pseq[v.ri]   = v.pseq;
        end
        if (v.last && !r.failed) begin
          for (int o = 0; o < r.bytes; o += BYTES) begin
            order_seq[r.addr+o] = read_strict.exists(v.ri) ? read_pseq[v.ri] : v.pseq;
            order_relaxed[r.addr+o] = !read_strict.exists(v.ri);
          end
          read_strict.delete(v.ri);
          read_pseq.delete(v.ri);
          rel_cycle[r.addr] = cycle;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Retirement watch
  // --------------------------------------------------------------------------
  int retired = 0;
  int allocated = 0;
  int order_wait_cycles = 0;
  int bank_stall_cycles = 0;
  int bypass_reads = 0;

  always @(posedge clk) begin
    if (!rst && dut.retire_valid) begin
      retired++;
      tag_busy[dut.retire_tag] = 1'b0;
    end
    if (!rst && dut.alloc_valid) allocated++;
    if (!rst && dut.u_tags.u_order.epoch_count_reg != 0) order_wait_cycles++;
    if (!rst && dut.u_cpl_buf.rd_req && !dut.u_cpl_buf.rd_grant) bank_stall_cycles++;
    if (!rst && dut.u_cpl_buf.bypass_hit) bypass_reads++;
  end

  // --------------------------------------------------------------------------
  // AXI busy watch
  // --------------------------------------------------------------------------
  // Bursts open per function are counted from the handshakes seen at each
  // falling edge. A bit of dma_axi_busy may rise up to two cycles after the
  // handshake that opens a burst and fall up to three cycles after the one
  // that closes it, so it is checked only where the count has been steady.
  int axi_open[FUNC_N];
  bit [1:0] axi_open_hist[FUNC_N];
  int aw_open_func[16][$];
  int ar_open_func[16][$];
  int aw_hs_cycle[FUNC_N];
  int b_hs_cycle[FUNC_N];
  int b_hs_n[FUNC_N];
  int ar_hs_cycle[FUNC_N];
  int rlast_hs_cycle[FUNC_N];
  int rlast_hs_n[FUNC_N];
  int axi_rise_cycle[FUNC_N];
  int axi_rise_n[FUNC_N];
  int axi_fall_cycle[FUNC_N];
  int axi_fall_n[FUNC_N];
  logic [FUNC_N-1:0] axi_busy_last;
  int axi_busy_only = -1;

  always @(negedge clk) begin
    if (rst) begin
      for (int f = 0; f < FUNC_N; f++) begin
        axi_open[f] = 0;
        axi_open_hist[f] = 2'b00;
      end
      for (int i = 0; i < 16; i++) begin
        aw_open_func[i].delete();
        ar_open_func[i].delete();
      end
      axi_busy_last = '0;
    end else begin
      if ((dma_axi_busy & ~dma_busy) != '0)
        error($sformatf("dma_axi_busy %h outside dma_busy %h", dma_axi_busy, dma_busy));
      if (axi_busy_only >= 0) begin
        automatic logic [FUNC_N-1:0] others = dma_axi_busy;
        others[axi_busy_only] = 1'b0;
        if (others != '0) error($sformatf("dma_axi_busy %h of functions without traffic", others));
      end

      // steady counts against the output
      for (int f = 0; f < FUNC_N; f++) begin
        if (axi_open[f] > 0 && axi_open_hist[f][0] && !dma_axi_busy[f])
          error($sformatf("dma_axi_busy[%0d] low with %0d bursts open", f, axi_open[f]));
        if (axi_open[f] == 0 && axi_open_hist[f] == 2'b00 && dma_axi_busy[f])
          error($sformatf("dma_axi_busy[%0d] high three cycles after its last burst closed", f));
        axi_open_hist[f] = {axi_open_hist[f][0], axi_open[f] > 0};
        if (dma_axi_busy[f] && !axi_busy_last[f]) begin
          axi_rise_cycle[f] = cycle;
          axi_rise_n[f]++;
        end
        if (!dma_axi_busy[f] && axi_busy_last[f]) begin
          axi_fall_cycle[f] = cycle;
          axi_fall_n[f]++;
        end
      end
      axi_busy_last = dma_axi_busy;

      // handshakes of this cycle
      if (awvalid && awready) begin
        automatic int f = awuser;
        aw_open_func[awid].push_back(f);
        if (f < FUNC_N) begin
          axi_open[f]++;
          aw_hs_cycle[f] = cycle;
        end
      end
      if (bvalid && bready && aw_open_func[bid].size() > 0) begin
        automatic int f = aw_open_func[bid].pop_front();
        if (f < FUNC_N) begin
          axi_open[f]--;
          b_hs_cycle[f] = cycle;
          b_hs_n[f]++;
        end
      end
      if (arvalid && arready) begin
        automatic int f = aruser;
        ar_open_func[arid].push_back(f);
        if (f < FUNC_N) begin
          axi_open[f]++;
          ar_hs_cycle[f] = cycle;
        end
      end
      if (rvalid && rready && rlast && ar_open_func[rid].size() > 0) begin
        automatic int f = ar_open_func[rid].pop_front();
        if (f < FUNC_N) begin
          axi_open[f]--;
          rlast_hs_cycle[f] = cycle;
          rlast_hs_n[f]++;
        end
      end
    end
  end

  // one rise and one fall of dma_axi_busy[f] around a single burst
  task automatic check_axi_window(input string what, input int f, input int open_cycle,
                                  input int close_cycle, input int rise0, input int fall0);
    automatic int rise_lag = axi_rise_cycle[f] - open_cycle;
    automatic int fall_lag = axi_fall_cycle[f] - close_cycle;
    $display("%s of function %0d: dma_axi_busy rose %0d cycles after AR or AW, fell %0d after the end",
             what, f, rise_lag, fall_lag);
    if (axi_rise_n[f] - rise0 != 1 || axi_fall_n[f] - fall0 != 1)
      error($sformatf("%s: dma_axi_busy rose %0d and fell %0d times, expected once each", what,
                      axi_rise_n[f] - rise0, axi_fall_n[f] - fall0));
    if (rise_lag < 0 || rise_lag > 2)
      error($sformatf("%s: dma_axi_busy rose %0d cycles after the address handshake", what,
                      rise_lag));
    if (fall_lag < 1 || fall_lag > 3)
      error($sformatf("%s: dma_axi_busy fell %0d cycles after the last handshake", what, fall_lag));
  endtask

  // --------------------------------------------------------------------------
  // AXI outputs under reset
  // --------------------------------------------------------------------------
  // Cycles of rst, and for each of awready, wready, bvalid, arready and
  // rvalid the cycles of rst in which it was high, from power-up on
  localparam string RST_OUT_NAME[5] = '{"awready", "wready", "bvalid", "arready", "rvalid"};
  int rst_cycles = 0;
  int rst_high[5] = '{0, 0, 0, 0, 0};

  always @(posedge clk) begin
    if (rst) begin
      rst_cycles++;
      if (awready) rst_high[0]++;
      if (wready) rst_high[1]++;
      if (bvalid) rst_high[2]++;
      if (arready) rst_high[3]++;
      if (rvalid) rst_high[4]++;
    end
  end

  task automatic check_rst_outputs(input int cycles0, input int high0[5], input int cycles,
                                   input string when);
    if (rst_cycles - cycles0 != cycles)
      error($sformatf("%0d cycles of rst %s, expected %0d", rst_cycles - cycles0, when, cycles));
    for (int k = 0; k < 5; k++) begin
      if (rst_high[k] != high0[k])
        error($sformatf("%s high in %0d of %0d cycles of rst %s", RST_OUT_NAME[k],
                        rst_high[k] - high0[k], rst_cycles - cycles0, when));
    end
  endtask

  // --------------------------------------------------------------------------
  // Case control
  // --------------------------------------------------------------------------
  int case_start = 0;

  // Every wait of a case is bounded by this watchdog.
  always @(posedge clk) begin
    if (cycle - case_start > CASE_CYCLES) begin
      error($sformatf("still running after %0d cycles", CASE_CYCLES));
      $display("RESULT: dma%s %0d passed, %0d failed", (DATA_W == 256) ? "_small" : "", passed,
               failed + 1);
      $fatal(1, "case watchdog");
    end
  end

  task automatic wait_idle(input int limit);
    automatic int start = cycle;
    while (cycle - start < limit) begin
      @(posedge clk);
      if (aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && reads_open == 0 &&
          writes_open == 0 && exp_mwr.size() == 0 && exp_mrd.size() == 0 &&
          active_q.size() == 0 && vd_q.size() == 0 && wr_row_q.size() == 0 &&
          late_q.size() == 0 && drop_q.size() == 0 && dma_busy == '0 && !awvalid && !arvalid)
        return;
    end
    error($sformatf(
          "not idle after %0d cycles: reads %0d writes %0d mwr %0d mrd %0d active %0d busy %h",
          limit,
          reads_open,
          writes_open,
          exp_mwr.size(),
          exp_mrd.size(),
          active_q.size(),
          dma_busy
          ));
  endtask

  task automatic begin_case(input string name);
    case_name   = name;
    case_errors = 0;
    case_start  = cycle;
  endtask

  task automatic end_case();
    if (case_errors == 0) begin
      passed++;
      $display("PASS %s in %0d cycles", case_name, cycle - case_start);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", case_name, case_errors);
    end
  endtask

  task automatic defaults();
    r_ready_pct = 100;
    b_ready_pct = 100;
    tx_ready_pct = 100;
    aw_gap_pct = 0;
    w_gap_pct = 0;
    rx_pace_pct = 100;
    done_pct = 100;
    rcb_plan = 0;
    align_bytes = BYTES;
  endtask

  task automatic setup_config();
    cfg_bus = 8'h5A;
    cfg_bm_en = '1;
    if_state = '0;
    if_fence = '0;
    if_dma_block = '0;
    if_bound = '0;
    if_stream = '0;
    for (int f = 0; f < FUNC_N; f++) begin
      cfg_mps[3*f+:3]   = 3'($urandom_range(0, 1));
      cfg_mrrs[3*f+:3]  = 3'(f % 4 == 3 ? 5 : f % 3);
      host_relaxed[f]   = $urandom_range(0, 1);
      if (f % 2 == 1) begin
        if_bound[f] = 1'b1;
        if_stream[STREAM_W*f+:STREAM_W] = STREAM_W'(f);
      end
    end
  endtask

  // random traffic of reads and writes
  task automatic traffic(input int n, input int max_beats);
    for (int i = 0; i < n; i++) begin
      automatic int f = $urandom_range(0, FUNC_USED - 1);
      automatic int id = $urandom_range(0, 15);
      automatic int beats = $urandom_range(1, max_beats);
      automatic bit high = ($urandom_range(0, 3) == 0);
      if ($urandom_range(0, 1)) add_write(id, f, beats, high, 0);
      else add_read(id, f, beats, high, 0);
    end
  endtask

  int seed = 1;
  int fence_base;
  int powerup_cycles;
  int powerup_high[5];

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    setup_config();
    defaults();
    cl_valid = 0;
    cb_wr_valid = 0;
    cv_valid = 0;
    drop_valid = 0;
    done_seq = 0;
    for (int t = 0; t < TAG_N; t++) tag_busy[t] = 0;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);
    powerup_cycles = rst_cycles;
    powerup_high = rst_high;

    // ------------------------------------------------------------------
    // Reset is applied with tags allocated, lists and queues filled and the
    // transmit queues blocked. Every later case then runs on state that only
    // the reset has cleared.
    begin_case("reset_in_flight");
    tx_ready_pct = 0;
    for (int i = 0; i < 12; i++) begin
      add_read(i % 16, i % FUNC_USED, $urandom_range(1, 2 * SLOT_ROWS), 0, 0);
      add_write((i + 3) % 16, i % FUNC_USED, $urandom_range(1, SLOT_ROWS), 0, 0);
    end
    repeat (200) @(posedge clk);
    if (dma_busy == '0) error("no traffic in flight before reset");
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    w_last_q.delete();
    for (int i = 0; i < 16; i++) begin
      exp_b[i].delete();
      exp_r[i].delete();
      exp_rlast[i].delete();
    end
    exp_kind.delete();
    beat_func.delete();
    exp_mwr.delete();
    exp_mrd.delete();
    reads_open  = 0;
    writes_open = 0;
    // tags taken before the reset never retire
    allocated   = retired;
    defaults();
    rst <= 1'b0;
    repeat (5) @(posedge clk);
    if (dma_busy != '0) error("busy after reset");
    traffic(40, 2 * SLOT_ROWS);
    wait_idle(20000);
    end_case();

    // ------------------------------------------------------------------
    // Verdicts follow the rows of their completion, as on a stream, and each
    // read is released on an idle path.
    begin_case("release_latency");
    measure = 1;
    verdict_after_rows = 1;
    for (int i = 0; i < 16; i++) begin
      add_read(i % 16, 2, 1, 0, 0);
      wait_idle(2000);
    end
    measure = 0;
    verdict_after_rows = 0;
    $display("release latency cv_ok to first R valid: min %0d max %0d cycles over %0d reads",
             latency_min, latency_max, latency_n);
    if (latency_n != 16 || latency_max > 1) error("first R beat later than the cycle after the verdict");
    end_case();

    // ------------------------------------------------------------------
    begin_case("interleaved_64B_full_rate");
    rcb_plan = 64;
    begin
      automatic int l0 = lookups;
      automatic int h0 = hits;
      int w0;
      automatic int busy_cycles = 0;
      for (int i = 0; i < TAG_N; i++) add_read(i % 16, 0, 512 / BYTES, 0, 0);
      // wait for most requests to be out, then count lookup cycles
      while (active_q.size() < TAG_N / 2) @(posedge clk);
      w0 = wr_done;
      while (active_q.size() > 8) begin
        @(posedge clk);
        busy_cycles++;
      end
      $display(
          "interleaved 64-byte completions: %0d rows written in %0d cycles, %0d lookups, %0d hits",
          wr_done - w0, busy_cycles, lookups - l0, hits - h0);
      if (wr_done - w0 < busy_cycles - 4) error("completions not absorbed at full rate");
      wait_idle(20000);
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("random_backpressure");
    defaults();
    r_ready_pct = 60;
    b_ready_pct = 50;
    tx_ready_pct = 70;
    aw_gap_pct = 30;
    w_gap_pct = 20;
    rx_pace_pct = 70;
    done_pct = 20;
    traffic(400, 16);
    wait_idle(200000);
    end_case();

    // ------------------------------------------------------------------
    begin_case("tag_fail_third_of_four");
    defaults();
    rcb_plan = 64;
    align_bytes = 256;
    for (int i = 0; i < 4; i++) begin
      mode_plan.push_back(M_FAIL3);
      add_read(i, 2, 256 / BYTES, 0, 0);
      add_read(i, 1, 256 / BYTES, 0, 0);
    end
    wait_idle(20000);
    end_case();

    // ------------------------------------------------------------------
    begin_case("forged_completions");
    defaults();
    rcb_plan = 64;
    align_bytes = 256;
    for (int i = 0; i < 4; i++) begin
      mode_plan.push_back(M_FORGE);
      add_read(i, 1 + 2 * i, 256 / BYTES, 0, 0);
    end
    wait_idle(20000);
    if (forge_n != 12) error($sformatf("%0d forged lookups, expected 12", forge_n));
    end_case();

    // ------------------------------------------------------------------
    begin_case("completion_after_timeout");
    defaults();
    begin
      automatic int r0 = retired;
      automatic int a0 = allocated;
      automatic int held = 0;
      automatic int t0 = timeout_evt_total;
      automatic int f0 = timeouts_of(4);
      mode_plan.push_back(M_WITHHOLD);
      add_read(3, 4, 2, 0, 0);
      add_read(4, 4, 2, 0, 0);
      // the timed-out read returns SLVERR, then its tag stays orphaned
      while (reads_open != 0) @(posedge clk);
      while (dma_busy[4] && held < CPL_TIMEOUT * 2) begin
        @(posedge clk);
        held++;
      end
      $display("orphaned tag held function 4 busy for %0d cycles after the last R beat", held);
      if (held < CPL_TIMEOUT * 3 / 4) error("orphaned tag retired early");
      wait_idle(CPL_TIMEOUT * 4);
      if (retired - r0 != allocated - a0) error("tags not retired once each");
      if (timeout_evt_total - t0 != 1 || timeouts_of(4) - f0 != 1) begin
        error($sformatf("%0d timeout events, %0d of function 4, expected one",
                        timeout_evt_total - t0, timeouts_of(4) - f0));
      end
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("tag_drop_report");
    defaults();
    for (int i = 0; i < 3; i++) begin
      mode_plan.push_back(M_DROP);
      add_read(5, 6, 4, i == 1, 0);
    end
    add_read(5, 6, 2, 0, 0);
    wait_idle(5000);
    end_case();

    // ------------------------------------------------------------------
    begin_case("split_off_64_byte_boundary");
    defaults();
    begin
      automatic int e0 = r_slverr;
      automatic int r0 = retired;
      automatic int a0 = allocated;
      automatic int waited = 0;
      split_cycle = -1;
      split_bytes = 0;
      mode_plan.push_back(M_SPLIT);
      add_read(2, 7, 128 / BYTES, 0, 0);
      add_read(2, 7, 128 / BYTES, 0, 0);
      // the burst may take two MRds, and only the split one fails
      while ((split_bytes == 0 || r_slverr - e0 < split_bytes / BYTES) && waited < CPL_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      $display("read failed %0d cycles after its split completion", cycle - split_cycle);
      if (split_cycle < 0) error("split completion not sent");
      else if (cycle - split_cycle > 200) error("read not failed at once after a split completion");
      wait_idle(5000);
      // the rest of the split read retires its tag, well before a timeout
      if (cycle - split_cycle > CPL_TIMEOUT / 2) error("split read held its tag to the timeout");
      if (r_slverr - e0 != split_bytes / BYTES) error("only the split read ends with SLVERR");
      if (retired - r0 != allocated - a0) error("tags not retired once each");
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("poisoned_completion");
    defaults();
    begin
      automatic int e0 = r_slverr;
      automatic int p0 = poison_n;
      automatic int c0 = cycle;
      mode_plan.push_back(M_POISON);
      add_read(3, 6, 2, 0, 0);
      add_read(3, 6, 2, 0, 0);
      wait_idle(5000);
      if (cycle - c0 > CPL_TIMEOUT / 2) error("poisoned read held its tag to the timeout");
      if (poison_n - p0 != 1) error("poisoned completion not sent");
      // the burst may take two MRds, and only the poisoned one fails
      if (r_slverr - e0 != poison_bytes / BYTES) begin
        error($sformatf("%0d SLVERR beats, expected %0d", r_slverr - e0, poison_bytes / BYTES));
      end
    end
    end_case();

    // ------------------------------------------------------------------
    // The last completion of each read fails its verdict, as a completion
    // sent as a discard TLP does under a fence. Every byte has arrived, so the
    // function is idle soon after its R beats, without waiting for a timeout.
    begin_case("failed_last_verdict_retires");
    defaults();
    begin
      automatic int e0 = r_slverr;
      automatic int r0 = retired;
      automatic int a0 = allocated;
      automatic int waited = 0;
      automatic int ri0 = next_req;
      automatic int last = 0;
      fail_last_bytes = 0;
      for (int i = 0; i < 4; i++) begin
        mode_plan.push_back(M_FAIL_LAST);
        add_read(4 + i, 5, 2, 0, 0);
      end
      while ((reads_open != 0 || dma_busy[5]) && waited < CPL_TIMEOUT * 2) begin
        @(posedge clk);
        waited++;
      end
      for (int i = ri0; i < next_req; i++) begin
        if (last_cpl_cycle.exists(i) && last_cpl_cycle[i] > last) last = last_cpl_cycle[i];
      end
      $display("function 5 idle %0d cycles after the last failed completion", cycle - last);
      if (dma_busy[5] || cycle - last > 100) error("failed reads held their tags past their last completion");
      // a burst may take two MRds, and only those that drew the mode fail
      if (r_slverr - e0 != fail_last_bytes / BYTES) begin
        error($sformatf("%0d SLVERR beats, expected %0d", r_slverr - e0, fail_last_bytes / BYTES));
      end
      if (retired - r0 != allocated - a0) error("tags not retired once each");
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("completion_before_mrd_sent");
    defaults();
    np_hold = 1;
    add_read(11, 3, 2, 0, 0);
    add_read(11, 4, 2, 0, 0);
    while (!np_valid) @(posedge clk);
    begin
      automatic int n0 = early_n;
      automatic int h0 = hits;
      automatic int t = np_hdr[55:48];
      automatic int f = np_func;
      automatic longint unsigned a = exp_mrd[0].addr;
      automatic int bytes = exp_mrd[0].bytes;
      early_t e;
      e.tag = t;
      e.func = f;
      e.pv = if_bound[f];
      e.ps = if_stream[STREAM_W*f+:STREAM_W];
      e.addr = a;
      e.bytes = bytes;
      e.len = bytes;
      e.want_match = 0;
      e.want_quiet = 0;
      // a well-formed SC, then CA and UR, while ready stays low
      e.status = `SPK_CPL_SC;
      early_q.push_back(e);
      e.status = `SPK_CPL_CA;
      early_q.push_back(e);
      e.status = `SPK_CPL_UR;
      early_q.push_back(e);
      while (early_n - n0 < 3) @(posedge clk);
      repeat (40) @(posedge clk);
      if (!np_valid || np_hdr[55:48] != t) error("held MRd left the queue");
      if (hits != h0) error("completion hit a tag whose MRd was not sent");
      np_hold = 0;
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("stale_drop_report");
    defaults();
    wait_idle(5000);
    begin
      automatic int ri = next_req;
      automatic int r0;
      int t;
      // the first use of the tag times out and its tag retires as an orphan
      mode_plan.push_back(M_WITHHOLD);
      add_read(13, 4, 2, 0, 0);
      wait_idle(CPL_TIMEOUT * 4);
      t = req[ri].tag;
      // the second use waits in the queue when the late drop report arrives
      np_hold = 1;
      add_read(13, 4, 2, 0, 0);
      while (!np_valid) @(posedge clk);
      if (np_hdr[55:48] != t) error($sformatf("tag %0d reused as %0d", t, np_hdr[55:48]));
      r0 = retired;
      drop_q.push_back(ri);
      drop_time_q.push_back(cycle);
      repeat (40) @(posedge clk);
      if (retired != r0) error("tag retired while its MRd was queued");
      np_hold = 0;
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("error_status_completion");
    defaults();
    mode_plan.push_back(M_UR);
    add_read(6, 5, 3, 0, 0);
    add_read(6, 5, 3, 0, 0);
    wait_idle(5000);
    end_case();

    // ------------------------------------------------------------------
    // An error status ends a read, clear and on a stream, whose R beat waits
    // behind an earlier read of the same AXI ID. The completions that still
    // name the read are dropped quietly until its tag retires, those that name
    // no read are unexpected, and after the retirement every one of them is
    // unexpected.
    begin_case("completion_after_status_end");
    defaults();
    wait_idle(5000);
    for (int i = 0; i < 8; i++) begin
      automatic logic [2:0] status = (i % 4 == 0) ? `SPK_CPL_UR : (i % 4 == 1) ? `SPK_CPL_CA :
          (i % 4 == 2) ? `SPK_CPL_CRS : 3'b011;
      automatic int f = 2 * (i % 4) + i / 4;
      automatic int other = (f + 2) % FUNC_USED;
      automatic bit pv = if_bound[f];
      automatic int ps = if_stream[STREAM_W*f+:STREAM_W];
      automatic int bi = next_req;
      automatic int ri = next_req + 1;
      automatic int e0 = r_slverr;
      automatic int waited = 0;
      automatic int n0;
      automatic int n;
      automatic int t;
      automatic longint unsigned a;
      automatic int bytes;
      mode_plan.push_back(M_HOLD);
      mode_plan.push_back(M_HOLD);
      add_read(12, f, 1, 0, 0);
      add_read(12, f, 1, 0, 0);
      while (next_req <= ri) @(posedge clk);
      t = req[ri].tag;
      a = req[ri].addr;
      bytes = req[ri].bytes;
      mark_range(a, bytes, K_ERR);
      repeat (4) @(posedge clk);

      // the completion that ends the read
      n0 = early_n;
      n  = 1;
      push_early(t, f, pv, ps, a, bytes, status, 1, 0);
      // A stream read ends at the status verdict. A completion before that
      // finds the read failed and is dropped quietly.
      if (pv) begin
        push_early(t, f, pv, ps, a, bytes, `SPK_CPL_SC, 1, 1);
        n++;
      end
      wait_early(n0, n);
      repeat (40) @(posedge clk);

      // after the end, before the retirement
      n0 = early_n;
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_SC, 0, 1);
      push_early(t, f, pv, ps, a, 4, `SPK_CPL_SC, 0, 1);
      push_early(t, f, pv, ps, a, bytes, status, 0, 1);
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_CA, 0, 1);
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_CRS, 0, 1);
      push_early(t, other, pv, ps, a, bytes, `SPK_CPL_SC, 0, 0);
      push_early(t, other, pv, ps, a, bytes, `SPK_CPL_UR, 0, 0);
      push_early(t, f, !pv, 0, a, bytes, `SPK_CPL_SC, 0, 0);
      n = 8;
      if (pv) begin
        push_early(t, f, 1'b1, (ps + 1) % STREAM_N, a, bytes, `SPK_CPL_UR, 0, 0);
        n++;
      end
      wait_early(n0, n);
      if (!tag_busy[t]) error($sformatf("tag %0d retired before its R beat left", t));

      // the earlier read completes, and the R beat leaves with SLVERR
      req[bi].mode = M_NORMAL;
      active_q.push_back(bi);
      while ((tag_busy[t] || reads_open != 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (tag_busy[t]) error($sformatf("tag %0d not retired after its R beat", t));
      if (reads_open != 0) error("reads still open");
      if (r_slverr - e0 != bytes / BYTES) begin
        error($sformatf("%0d SLVERR beats, expected %0d", r_slverr - e0, bytes / BYTES));
      end

      // after the retirement
      n0 = early_n;
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_SC, 0, 0);
      push_early(t, f, pv, ps, a, bytes, status, 0, 0);
      wait_early(n0, 2);
      req[ri].active = 0;
      // Stale status verdicts must not meet the next read of the same tag.
      repeat (30) @(posedge clk);
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    // A dropped MRd leaves no read to name, so its completions are
    // unexpected, while an earlier read of the same AXI ID holds its R beat.
    begin_case("completion_after_mrd_drop");
    defaults();
    wait_idle(5000);
    for (int f = 2; f < 4; f++) begin
      automatic bit pv = if_bound[f];
      automatic int ps = if_stream[STREAM_W*f+:STREAM_W];
      automatic int bi = next_req;
      automatic int ri = next_req + 1;
      automatic int waited = 0;
      automatic int n0;
      mode_plan.push_back(M_HOLD);
      mode_plan.push_back(M_DROP);
      add_read(13, f, 1, 0, 0);
      add_read(13, f, 1, 0, 0);
      while ((next_req <= ri || req[ri].active) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) error("drop report not sent");
      repeat (4) @(posedge clk);
      n0 = early_n;
      push_early(req[ri].tag, f, pv, ps, req[ri].addr, req[ri].bytes, `SPK_CPL_SC, 0, 0);
      push_early(req[ri].tag, f, pv, ps, req[ri].addr, req[ri].bytes, `SPK_CPL_UR, 0, 0);
      wait_early(n0, 2);
      req[bi].mode = M_NORMAL;
      active_q.push_back(bi);
      repeat (30) @(posedge clk);
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("axi_refusals");
    defaults();
    for (int i = 0; i < 6; i++) begin
      add_write(i, 0, 3, 0, 1);
      add_read(i, 0, 3, 0, 1);
    end
    cfg_bm_en[7] = 1'b0;
    add_write(7, 7, 4, 0, 0);
    add_read(7, 7, 4, 0, 0);
    wait_idle(5000);
    cfg_bm_en[7] = 1'b1;
    if_state[2*6+:2] = `SPK_IF_LOCKED;
    if_dma_block[5] = 1'b1;
    add_write(8, 6, 2, 0, 0);
    add_read(8, 6, 2, 0, 0);
    add_write(9, 5, 2, 0, 0);
    add_read(9, 5, 2, 0, 0);
    add_write(10, 4, 2, 0, 0);
    wait_idle(5000);
    if_state[2*6+:2] = `SPK_IF_UNLOCKED;
    if_dma_block[5]  = 1'b0;
    end_case();

    // ------------------------------------------------------------------
    begin_case("fence_reads_outstanding");
    defaults();
    for (int i = 0; i < 6; i++) begin
      mode_plan.push_back(M_HOLD);
      add_read(i, 3, 4, 0, 0);
    end
    add_read(9, 2, 4, 0, 0);
    while (mrd_n == 0 || exp_mrd.size() > 0) @(posedge clk);
    repeat (20) @(posedge clk);
    // a long read of the same function is under way on R when the fence rises
    r_ready_pct = 10;
    fence_base  = r_beats_id[12];
    add_read(12, 3, 32, 0, 0);
    while (r_beats_id[12] == fence_base) @(posedge clk);
    foreach (exp_kind[a]) if (beat_func[a] == 3) exp_kind[a] = K_EITHER;
    @(negedge clk);
    if_fence[3] = 1'b1;
    fence_cycle[3] = cycle;
    fence_beats[3] = 0;
    repeat (20) @(posedge clk);
    // requests of the fenced function not yet sent are never sent
    for (int i = exp_mrd.size() - 1; i >= 0; i--) if (exp_mrd[i].func == 3) exp_mrd.delete(i);
    release_held();
    add_write(1, 3, 2, 0, 0);
    add_read(1, 3, 2, 0, 0);
    r_ready_pct = 100;
    // the held completions arrive now and retire the orphaned tags
    begin
      automatic int waited = 0;
      while (dma_busy[3] && waited < CPL_TIMEOUT) begin
        @(posedge clk);
        waited++;
      end
      $display("function 3 quiescent %0d cycles after its completions were released", waited);
      if (waited > 1000) error("orphaned tags of the fenced function wait for the timeout");
    end
    wait_idle(CPL_TIMEOUT * 4);
    if (fence_beats[3] < 20) error($sformatf("only %0d beats after the fence", fence_beats[3]));
    if (dma_busy[3]) error("function 3 still busy after fence");
    if_fence[3] = 1'b0;
    fence_cycle.delete(3);
    end_case();

    // ------------------------------------------------------------------
    begin_case("posted_ordering");
    defaults();
    done_pct = 3;
    traffic(60, 8);
    wait_idle(100000);
    end_case();

    // ------------------------------------------------------------------
    // One read of two completions, both received after five posted writes
    // with four B responses returned. The first has no RO, so the read waits
    // for the fifth B response although the second sets RO (specification
    // section 10.1).
    begin_case("relaxed_after_strict");
    defaults();
    wait_idle(5000);
    while (16'(p_rx_seq) != done_seq) @(posedge clk);
    begin
      automatic int r0 = r_beats;
      automatic int v0 = verdicts_given;
      automatic int waited = 0;
      @(negedge clk);
      seq_hold = 1;
      p_rx_seq = 5;
      done_seq = 16'd4;
      rcb_plan = 64;
      align_bytes = 128;
      relaxed_plan.push_back(0);
      relaxed_plan.push_back(1);
      add_read(10, 2, 128 / BYTES, 0, 0);
      while (verdicts_given - v0 < 2 && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (verdicts_given - v0 != 2) error("the two verdicts were not given");
      repeat (100) @(posedge clk);
      if (r_beats != r0) error($sformatf("%0d R beats with done_seq 4", r_beats - r0));
      @(negedge clk);
      done_seq = 16'd5;
      wait_idle(2000);
      if (r_beats - r0 != 128 / BYTES) error($sformatf("%0d R beats after done_seq 5", r_beats - r0));
      seq_hold = 0;
      relaxed_plan.delete();
    end
    end_case();

    // ------------------------------------------------------------------
    // Bursts already on AXI finish, outstanding reads end with SLVERR and no
    // request of theirs reaches the transmit queues afterwards.
    begin_case("link_reset_mid_burst");
    defaults();
    r_ready_pct = 50;
    tx_ready_pct = 60;
    w_gap_pct = 40;
    rx_pace_pct = 20;
    begin
      automatic int r0 = r_beats;
      automatic int waited = 0;
      automatic int extra = 0;
      int e0;
      for (int i = 0; i < 6; i++) begin
        add_read(i, i % FUNC_USED, $urandom_range(SLOT_ROWS, 2 * SLOT_ROWS), 0, 0);
        add_write(i + 8, i % FUNC_USED, $urandom_range(8, 16), 0, 0);
      end
      while (!(aw_q.size() == 0 && ar_q.size() == 0 && !awvalid && !arvalid && w_mid && r_mid &&
               r_beats > r0 && reads_open > 0) && waited < 20000) begin
        // keep a write going while the reads are still open
        if (writes_open == 0 && reads_open > 0 && extra < 16) begin
          add_write(8 + extra % 6, extra % FUNC_USED, $urandom_range(8, 16), 0, 0);
          extra++;
        end
        @(posedge clk);
        waited++;
      end
      if (waited >= 20000) $display("DBG %0d %0d %0d %0d %0d %0d %0d %0d", aw_q.size(), ar_q.size(), awvalid, arvalid, w_mid, r_mid, r_beats - r0, reads_open);
      if (waited >= 20000) error("bursts never part-way when the link reset was due");
      e0 = r_slverr;
      foreach (exp_kind[a]) exp_kind[a] = K_EITHER;
      for (int i = 0; i < 16; i++) begin
        for (int k = 0; k < exp_b[i].size(); k++) exp_b[i][k] = K_EITHER;
      end
      link_reset <= 1'b1;
      repeat (2) @(posedge clk);
      // bursts offered while link_reset is asserted are refused
      add_write(14, 1, 2, 0, 0);
      add_read(14, 1, 2, 0, 0);
      waited = 0;
      while ((aw_q.size() != 0 || ar_q.size() != 0 || awvalid || arvalid) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 2000) error("refused bursts not accepted during the link reset");
      link_reset <= 1'b0;
      defaults();
      wait_idle(20000);
      if (retired != allocated) error("tags not retired after the link reset");
      // the refused read has two beats, and the outstanding reads add theirs
      if (r_slverr - e0 <= 2) error("no outstanding read ended with SLVERR");
      traffic(40, 2 * SLOT_ROWS);
      wait_idle(20000);
    end
    end_case();

    // ------------------------------------------------------------------
    // Every AXI ready and valid is low in every cycle of rst, the first
    // included: at power-up, after idle cycles, and with a burst part-way
    // through its W beats, a B response and R beats held. A link reset
    // leaves the port answering.
    begin_case("axi_outputs_low_in_reset");
    defaults();
    wait_idle(5000);
    begin
      automatic int c0;
      automatic int h0[5];
      automatic int waited = 0;
      if (powerup_cycles != 5) error($sformatf("%0d cycles of rst at power-up", powerup_cycles));
      for (int k = 0; k < 5; k++) begin
        if (powerup_high[k] != 0)
          error($sformatf("%s high in %0d of 5 cycles of rst at power-up", RST_OUT_NAME[k],
                          powerup_high[k]));
      end

      // idle
      repeat (50) @(posedge clk);
      c0 = rst_cycles;
      h0 = rst_high;
      rst <= 1'b1;
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      check_rst_outputs(c0, h0, 4, "after idle cycles");
      repeat (5) @(posedge clk);

      // a B response and the R beats of a read held, a write waiting for W
      r_ready_pct = 0;
      b_ready_pct = 0;
      add_write(1, 2, 1, 0, 0);
      add_read(2, 2, 2, 0, 0);
      while (!(bvalid && rvalid) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      w_gap_pct = 100;
      add_write(3, 2, 4, 0, 0);
      while (!wready && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (!(awready && wready && bvalid && arready && rvalid))
        error("outputs not all high before the reset");

      // Held across a link reset, the port keeps answering.
      link_reset <= 1'b1;
      for (int k = 0; k < 4; k++) begin
        @(negedge clk);
        if (!(awready && wready && bvalid && arready && rvalid))
          error($sformatf("awready %0d wready %0d bvalid %0d arready %0d rvalid %0d in link_reset",
                          awready, wready, bvalid, arready, rvalid));
        @(posedge clk);
      end
      link_reset <= 1'b0;
      @(posedge clk);

      // The first cycle of rst is seen before the edge that resets the
      // registers.
      c0 = rst_cycles;
      h0 = rst_high;
      rst <= 1'b1;
      @(negedge clk);
      if (awready || wready || bvalid || arready || rvalid)
        error($sformatf(
              "awready %0d wready %0d bvalid %0d arready %0d rvalid %0d in the first cycle of rst",
              awready, wready, bvalid, arready, rvalid));
      repeat (4) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      check_rst_outputs(c0, h0, 4, "with traffic held");

      // the reset dropped every burst and tag
      aw_q.delete();
      ar_q.delete();
      w_q.delete();
      w_last_q.delete();
      for (int i = 0; i < 16; i++) begin
        exp_b[i].delete();
        exp_r[i].delete();
        exp_rlast[i].delete();
      end
      exp_kind.delete();
      beat_func.delete();
      exp_mwr.delete();
      exp_mrd.delete();
      for (int t = 0; t < TAG_N; t++) tag_busy[t] = 0;
      foreach (req[i]) req[i].active = 0;
      active_q.delete();
      reads_open  = 0;
      writes_open = 0;
      w_mid = 0;
      r_mid = 0;
      allocated = retired;
      defaults();
      repeat (5) @(posedge clk);
      traffic(20, 2 * SLOT_ROWS);
      wait_idle(20000);
    end
    end_case();

    // ------------------------------------------------------------------
    // A read of four beats, as many as the R FIFO holds, ends with an error
    // status while rready is low, so its beats wait in the FIFO. Until they
    // have left its tag stays taken and the completions that still name it
    // are dropped quietly. Afterwards they are unexpected.
    begin_case("status_end_beats_held");
    defaults();
    wait_idle(5000);
    for (int i = 0; i < 4; i++) begin
      automatic logic [2:0] status = (i == 1) ? `SPK_CPL_CA : (i == 2) ? 3'b011 : `SPK_CPL_UR;
      automatic int f = (i == 3) ? 3 : 2;
      automatic bit pv = if_bound[f];
      automatic int ps = if_stream[STREAM_W*f+:STREAM_W];
      automatic int beats = 4;
      automatic int ri = next_req;
      automatic int e0 = r_slverr;
      automatic int waited = 0;
      automatic int n0;
      automatic int t;
      automatic longint unsigned a;
      automatic int bytes;
      if (pv) if_state[2*f+:2] = `SPK_IF_RUN;
      r_ready_pct = 0;
      align_bytes = 512;
      mode_plan.push_back(M_HOLD);
      add_read(11, f, beats, 0, 0);
      while (next_req <= ri && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      t = req[ri].tag;
      a = req[ri].addr;
      bytes = req[ri].bytes;
      if (bytes != beats * BYTES) error($sformatf("read of %0d bytes in one MRd", bytes));
      mark_range(a, bytes, K_ERR);
      repeat (4) @(posedge clk);

      // the completion that ends the read, and its beats fill the FIFO
      n0 = early_n;
      push_early(t, f, pv, ps, a, bytes, status, 1, 0);
      wait_early(n0, 1);
      repeat (100) @(posedge clk);
      if (!rvalid) error("no R beat held");

      // completions that still name the read
      n0 = early_n;
      push_early_part(t, f, pv, ps, a, bytes, 64, 0, 1);
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_CA, 0, 1);
      push_early_part(t, f, pv, ps, a + 64, bytes - 64, bytes - 64, 0, 1);
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_CRS, 0, 1);
      wait_early(n0, 4);
      if (!tag_busy[t]) error($sformatf("tag %0d retired while its R beats were held", t));

      // the beats leave with SLVERR and the tag retires
      r_ready_pct = 100;
      waited = 0;
      while ((tag_busy[t] || reads_open != 0) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (tag_busy[t]) error($sformatf("tag %0d not retired after its R beats", t));
      if (r_slverr - e0 != beats) begin
        error($sformatf("%0d SLVERR beats, expected %0d", r_slverr - e0, beats));
      end
      n0 = early_n;
      push_early(t, f, pv, ps, a, bytes, `SPK_CPL_SC, 0, 0);
      wait_early(n0, 1);
      req[ri].active = 0;
      if_state[2*f+:2] = `SPK_IF_UNLOCKED;
      repeat (30) @(posedge clk);
      wait_idle(5000);
    end
    end_case();

    // ------------------------------------------------------------------
    // A fenced read ends on AXI with SLVERR while its completions are still
    // owed, so dma_axi_busy falls after its last R beat and dma_busy stays
    // high until the orphaned tags retire.
    begin_case("fence_ends_bursts_before_tags");
    defaults();
    wait_idle(5000);
    begin
      automatic int f = 2;
      automatic int beats = 1024 / BYTES;
      automatic int waited = 0;
      automatic bit dropped = 0;
      automatic int n0;
      automatic int rise0;
      automatic int fall0;
      automatic int ri0;
      automatic int e0;
      axi_busy_only = f;

      // write, its B response held
      b_ready_pct = 0;
      n0 = b_hs_n[f];
      rise0 = axi_rise_n[f];
      fall0 = axi_fall_n[f];
      add_write(6, f, 4, 0, 0);
      while (!bvalid && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!bvalid) error("no B response of the write");
      repeat (50) begin
        @(negedge clk);
        if (!dma_axi_busy[f]) dropped = 1;
      end
      if (dropped) error("dma_axi_busy low while the B response was held");
      b_ready_pct = 100;
      waited = 0;
      while (b_hs_n[f] == n0 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      repeat (6) @(negedge clk);
      check_axi_window("write", f, aw_hs_cycle[f], b_hs_cycle[f], rise0, fall0);
      wait_idle(5000);

      // read, its R beats held
      r_ready_pct = 0;
      n0 = rlast_hs_n[f];
      rise0 = axi_rise_n[f];
      fall0 = axi_fall_n[f];
      dropped = 0;
      waited = 0;
      add_read(7, f, 4, 0, 0);
      while (!rvalid && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!rvalid) error("no R beat of the read");
      repeat (50) begin
        @(negedge clk);
        if (!dma_axi_busy[f]) dropped = 1;
      end
      if (dropped) error("dma_axi_busy low while the R beats were held");
      r_ready_pct = 100;
      waited = 0;
      while (rlast_hs_n[f] == n0 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      repeat (6) @(negedge clk);
      check_axi_window("read", f, ar_hs_cycle[f], rlast_hs_cycle[f], rise0, fall0);
      wait_idle(5000);

      // read of two MRds whose completions are held
      r_ready_pct = 0;
      align_bytes = 512;
      n0 = rlast_hs_n[f];
      rise0 = axi_rise_n[f];
      fall0 = axi_fall_n[f];
      e0 = r_slverr;
      ri0 = next_req;
      dropped = 0;
      waited = 0;
      mode_plan.push_back(M_HOLD);
      mode_plan.push_back(M_HOLD);
      add_read(8, f, beats, 0, 0);
      while (next_req < ri0 + 2 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (next_req != ri0 + 2) error($sformatf("%0d MRds of the read, expected 2", next_req - ri0));
      repeat (20) @(negedge clk);
      if (rvalid) error("R beat before any completion");
      if (!dma_axi_busy[f] || !dma_busy[f]) error("read not busy before the fence");

      // fence, and the beats leave with SLVERR after a hold
      foreach (exp_kind[a]) if (beat_func[a] == f) exp_kind[a] = K_ERR;
      if_fence[f] = 1'b1;
      fence_cycle[f] = cycle;
      fence_beats[f] = 0;
      waited = 0;
      while (!rvalid && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      if (!rvalid) error("no R beat after the fence");
      repeat (50) begin
        @(negedge clk);
        if (!dma_axi_busy[f]) dropped = 1;
      end
      if (dropped) error("dma_axi_busy low while the fenced R beats were held");
      r_ready_pct = 100;
      waited = 0;
      while (rlast_hs_n[f] == n0 && waited < 2000) begin
        @(negedge clk);
        waited++;
      end
      repeat (6) @(negedge clk);
      check_axi_window("fenced read", f, ar_hs_cycle[f], rlast_hs_cycle[f], rise0, fall0);
      if (r_slverr - e0 != beats)
        error($sformatf("%0d SLVERR beats of the fenced read, expected %0d", r_slverr - e0, beats));
      if (next_req == ri0 + 2 && (!tag_busy[req[ri0].tag] || !tag_busy[req[ri0+1].tag]))
        error("orphaned tag retired before its completions arrived");

      // the orphaned tags keep dma_busy high
      dropped = 0;
      repeat (200) begin
        @(negedge clk);
        if (!dma_busy[f]) dropped = 1;
      end
      if (dropped) error("dma_busy low with the read tags orphaned");

      // the held completions arrive and retire the tags
      release_held();
      waited = 0;
      while (dma_busy[f] && waited < CPL_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      $display("function %0d: dma_busy fell %0d cycles after the held completions were released",
               f, waited);
      if (dma_busy[f]) error("dma_busy still high after the completions arrived");
      else if (waited > 1000) error("orphaned tags waited for the timeout");
      wait_idle(CPL_TIMEOUT * 2);
      if_fence[f] = 1'b0;
      fence_cycle.delete(f);
      axi_busy_only = -1;
    end
    end_case();

    // ------------------------------------------------------------------
    begin_case("timeout_events");
    // Only the two withheld reads of function 4 log a timeout. The reads that
    // failed a tag check retire when their last completion arrives.
    if (timeout_evt_total != 2 || timeouts_of(4) != 2) begin
      error($sformatf("%0d timeout events, %0d of function 4, expected 2", timeout_evt_total,
                      timeouts_of(4)));
    end
    end_case();

    // ------------------------------------------------------------------
    if (retired != allocated) begin
      begin_case("retire_balance");
      error($sformatf("%0d tags allocated, %0d retired", allocated, retired));
      end_case();
    end
    $display("summary: %0d MWr, %0d MRd, %0d lookups, %0d hits, %0d R beats, %0d tags", mwr_n,
             mrd_n, lookups, hits, r_beats, allocated);
    $display(
        "summary: %0d cycles waiting on posted writes, %0d read stalls on a bank, %0d bypass reads",
        order_wait_cycles, bank_stall_cycles, bypass_reads);
    $display("RESULT: dma%s %0d passed, %0d failed", (DATA_W == 256) ? "_small" : "", passed,
             failed);
    if (failed != 0) $fatal(1, "dma unit test failed");
    $finish;
  end

endmodule
