// ============================================================================
// tb_msix_err.sv : MSI-X and error unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_msix_err;

  // --------------------------------------------------------------------------
  // Build sizes
  // --------------------------------------------------------------------------
  localparam DATA_W = `SPK_DATA_W;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam EVT_N = 6;
  localparam BUS = 8'h3A;
  localparam PF_VEC = 32;
  localparam VF_VEC = 8;

  // Error event codes of the unit's event lanes
  localparam EVT_UR = 1;
  localparam EVT_CA_SENT = 2;
  localparam EVT_UNX_CPL = 3;
  localparam EVT_MALF = 4;
  localparam EVT_POISON = 5;
  localparam EVT_TIMEOUT = 6;
  localparam EVT_IDE = 7;
  localparam EVT_MMIO_WR = 8;
  localparam EVT_RX_UR = 9;
  localparam EVT_RX_CA = 10;

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg link_reset = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  string mode;
  string test_name;
  int count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 400000) begin
      $display("FAIL @%0d: cycle limit reached", cycle);
      $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed + 1);
      $fatal(1, "msix_err cycle limit");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  reg s_msix_valid = 0;
  wire s_msix_ready;
  reg [7:0] s_msix_func = 0;
  reg [7:0] s_msix_vector = 0;
  reg doe_irq_valid = 0;
  reg mx_req_valid = 0;
  wire mx_req_ready;
  reg mx_req_write = 0;
  reg [FUNC_W-1:0] mx_req_func = 0;
  reg [19:2] mx_req_addr = 0;
  reg [10:0] mx_req_len_dw = 1;
  reg [3:0] mx_req_fbe = 4'hF;
  reg [3:0] mx_req_lbe = 0;
  reg [63:0] mx_req_data = 0;
  reg [15:0] mx_req_reqid = 0;
  reg [7:0] mx_req_tag = 0;
  reg [2:0] mx_req_attr = 0;
  reg [2:0] mx_req_tc = 0;
  reg [127:0] mx_req_hdr = 0;
  wire mx_cpl_tx_valid;
  reg mx_cpl_tx_ready = 1;
  wire [FUNC_W-1:0] mx_cpl_tx_func;
  wire [127:0] mx_cpl_tx_hdr;
  wire mx_cpl_tx_h4;
  wire [10:0] mx_cpl_tx_len_dw;
  wire [DATA_W-1:0] mx_cpl_tx_data;
  wire mx_cpl_tx_data_valid;
  reg mx_cpl_tx_data_ready = 1;
  wire mx_cpl_tx_data_last;
  wire mx_p_tx_valid;
  reg mx_p_tx_ready = 1;
  wire [FUNC_W-1:0] mx_p_tx_func;
  wire [127:0] mx_p_tx_hdr;
  wire mx_p_tx_h4;
  wire [10:0] mx_p_tx_len_dw;
  wire [DATA_W-1:0] mx_p_tx_data;
  wire mx_p_tx_data_valid;
  reg mx_p_tx_data_ready = 1;
  wire mx_p_tx_data_last;
  reg [EVT_N-1:0] evt_valid = 0;
  reg [EVT_N*FUNC_W-1:0] evt_func = 0;
  reg [EVT_N*4-1:0] evt_code = 0;
  reg [EVT_N*128-1:0] evt_hdr = 0;
  reg aer_cfg_valid = 0;
  reg aer_cfg_write = 0;
  reg [FUNC_W-1:0] aer_cfg_func = 0;
  reg [3:0] aer_cfg_reg = 0;
  reg [3:0] aer_cfg_be = 0;
  reg [31:0] aer_cfg_data = 0;
  wire aer_cfg_done;
  wire [31:0] aer_cfg_rdata;
  reg sta_clr_valid = 0;
  reg [FUNC_W-1:0] sta_clr_func = 0;
  reg [4:0] sta_clr_pci = 0;
  reg [2:0] sta_clr_devsta = 0;
  wire [FUNC_N*5-1:0] err_pci_status;
  wire [FUNC_N*3-1:0] err_devsta;
  reg [FUNC_N-1:0] cfg_msix_en = 0;
  reg [FUNC_N-1:0] cfg_msix_mask = 0;
  reg [FUNC_N-1:0] cfg_bm_en = 0;
  reg cfg_vf_en = 0;
  reg [15:0] cfg_num_vfs = 0;
  reg [FUNC_N*4-1:0] cfg_err_en = 0;
  reg cfg_serr_en = 0;
  reg [FUNC_N-1:0] if_fence = 0;
  reg func_reset_valid = 0;
  reg [FUNC_W-1:0] func_reset_func = 0;
  wire aer_evt;
  wire [FUNC_N-1:0] msix_busy;

  spk_msix_err #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .EVT_N (EVT_N)
  ) dut (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .s_msix_valid        (s_msix_valid),
      .s_msix_ready        (s_msix_ready),
      .s_msix_func         (s_msix_func),
      .s_msix_vector       (s_msix_vector),
      .doe_irq_valid       (doe_irq_valid),
      .mx_req_valid        (mx_req_valid),
      .mx_req_ready        (mx_req_ready),
      .mx_req_write        (mx_req_write),
      .mx_req_func         (mx_req_func),
      .mx_req_addr         (mx_req_addr),
      .mx_req_len_dw       (mx_req_len_dw),
      .mx_req_fbe          (mx_req_fbe),
      .mx_req_lbe          (mx_req_lbe),
      .mx_req_data         (mx_req_data),
      .mx_req_reqid        (mx_req_reqid),
      .mx_req_tag          (mx_req_tag),
      .mx_req_attr         (mx_req_attr),
      .mx_req_tc           (mx_req_tc),
      .mx_req_hdr          (mx_req_hdr),
      .mx_cpl_tx_valid     (mx_cpl_tx_valid),
      .mx_cpl_tx_ready     (mx_cpl_tx_ready),
      .mx_cpl_tx_func      (mx_cpl_tx_func),
      .mx_cpl_tx_hdr       (mx_cpl_tx_hdr),
      .mx_cpl_tx_h4        (mx_cpl_tx_h4),
      .mx_cpl_tx_len_dw    (mx_cpl_tx_len_dw),
      .mx_cpl_tx_data      (mx_cpl_tx_data),
      .mx_cpl_tx_data_valid(mx_cpl_tx_data_valid),
      .mx_cpl_tx_data_ready(mx_cpl_tx_data_ready),
      .mx_cpl_tx_data_last (mx_cpl_tx_data_last),
      .mx_p_tx_valid       (mx_p_tx_valid),
      .mx_p_tx_ready       (mx_p_tx_ready),
      .mx_p_tx_func        (mx_p_tx_func),
      .mx_p_tx_hdr         (mx_p_tx_hdr),
      .mx_p_tx_h4          (mx_p_tx_h4),
      .mx_p_tx_len_dw      (mx_p_tx_len_dw),
      .mx_p_tx_data        (mx_p_tx_data),
      .mx_p_tx_data_valid  (mx_p_tx_data_valid),
      .mx_p_tx_data_ready  (mx_p_tx_data_ready),
      .mx_p_tx_data_last   (mx_p_tx_data_last),
      .evt_valid           (evt_valid),
      .evt_func            (evt_func),
      .evt_code            (evt_code),
      .evt_hdr             (evt_hdr),
      .aer_cfg_valid       (aer_cfg_valid),
      .aer_cfg_write       (aer_cfg_write),
      .aer_cfg_func        (aer_cfg_func),
      .aer_cfg_reg         (aer_cfg_reg),
      .aer_cfg_be          (aer_cfg_be),
      .aer_cfg_data        (aer_cfg_data),
      .aer_cfg_done        (aer_cfg_done),
      .aer_cfg_rdata       (aer_cfg_rdata),
      .sta_clr_valid       (sta_clr_valid),
      .sta_clr_func        (sta_clr_func),
      .sta_clr_pci         (sta_clr_pci),
      .sta_clr_devsta      (sta_clr_devsta),
      .err_pci_status      (err_pci_status),
      .err_devsta          (err_devsta),
      .cfg_bus             (BUS),
      .cfg_msix_en         (cfg_msix_en),
      .cfg_msix_mask       (cfg_msix_mask),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_vf_en           (cfg_vf_en),
      .cfg_num_vfs         (cfg_num_vfs),
      .cfg_err_en          (cfg_err_en),
      .cfg_serr_en         (cfg_serr_en),
      .if_fence            (if_fence),
      .func_reset_valid    (func_reset_valid),
      .func_reset_func     (func_reset_func),
      .aer_evt             (aer_evt),
      .msix_busy           (msix_busy)
  );

  // --------------------------------------------------------------------------
  // Reference model of the table (specification section 13)
  // --------------------------------------------------------------------------
  bit [31:0] m_lo[FUNC_N][PF_VEC];
  bit [31:0] m_hi[FUNC_N][PF_VEC];
  bit [31:0] m_data[FUNC_N][PF_VEC];
  bit m_written[FUNC_N][PF_VEC];
  bit m_mask[FUNC_N][PF_VEC];
  bit m_pend[FUNC_N][PF_VEC];

  function automatic int vec_n(int f);
    return (f == 0) ? PF_VEC : VF_VEC;
  endfunction

  function automatic bit exists(int f);
    return f < FUNC_N && (f == 0 || (cfg_vf_en && f <= cfg_num_vfs));
  endfunction

  function automatic bit send_ok(int f);
    return exists(f) && cfg_msix_en[f] && !cfg_msix_mask[f] && cfg_bm_en[f] && !if_fence[f];
  endfunction

  task automatic model_reset_func(int f);
    for (int v = 0; v < PF_VEC; v++) begin
      m_mask[f][v] = 1;
      m_pend[f][v] = 0;
    end
  endtask

  // Expected MWrs, {func, address, data}
  typedef struct {
    int f;
    bit [63:0] addr;
    bit [31:0] data;
  } mwr_t;
  mwr_t exp_mwr[$];
  mwr_t got_mwr[$];
  int n_sent = 0;
  int n_pended = 0;
  int n_dropped = 0;

  function automatic mwr_t entry_mwr(int f, int v);
    mwr_t m;
    m.f = f;
    m.addr = {m_hi[f][v], m_lo[f][v][31:2], 2'b00};
    m.data = m_data[f][v];
    return m;
  endfunction

  // Decision of a request taken now (section 13.2)
  task automatic model_request(int f, int v);
    if (f >= FUNC_N || !exists(f) || v >= vec_n(f) || if_fence[f] || !cfg_msix_en[f]) begin
      n_dropped++;
      return;
    end
    if (m_pend[f][v] || m_mask[f][v] || cfg_msix_mask[f] || !cfg_bm_en[f]) begin
      m_pend[f][v] = 1;
      n_pended++;
      return;
    end
    exp_mwr.push_back(entry_mwr(f, v));
    n_sent++;
  endtask

  // Pending vectors that may now leave
  task automatic model_flush_pending();
    for (int f = 0; f < FUNC_N; f++) begin
      if (!send_ok(f)) continue;
      for (int v = 0; v < vec_n(f); v++) begin
        if (m_pend[f][v] && !m_mask[f][v]) begin
          exp_mwr.push_back(entry_mwr(f, v));
          m_pend[f][v] = 0;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Posted queue sink
  // --------------------------------------------------------------------------
  typedef struct {
    bit [127:0] hdr;
    int f;
    bit h4;
    int len;
  } hdr_t;
  hdr_t post_hdr_q[$];
  bit [31:0] post_data_q[$];
  int n_msg_nf = 0;
  int n_msg_fat = 0;
  int n_mwr = 0;
  bit random_ready = 0;

  function automatic bit [7:0] hbyte(bit [127:0] h, int n);
    return h[8*n+:8];
  endfunction

  always @(posedge clk) begin
    if (!rst && !link_reset) begin
      if (mx_p_tx_valid && mx_p_tx_ready) begin
        hdr_t h;
        h.hdr = mx_p_tx_hdr;
        h.f   = mx_p_tx_func;
        h.h4  = mx_p_tx_h4;
        h.len = mx_p_tx_len_dw;
        post_hdr_q.push_back(h);
      end
      if (mx_p_tx_data_valid && mx_p_tx_data_ready) post_data_q.push_back(mx_p_tx_data[31:0]);
    end
    if (random_ready) begin
      mx_p_tx_ready        <= ($urandom_range(0, 3) != 0);
      mx_p_tx_data_ready   <= ($urandom_range(0, 3) != 0);
      mx_cpl_tx_ready      <= ($urandom_range(0, 2) != 0);
      mx_cpl_tx_data_ready <= ($urandom_range(0, 2) != 0);
    end
  end

  // Decode the posted TLPs that have both header and payload
  task automatic drain_post();
    while (post_hdr_q.size() > 0) begin
      hdr_t h = post_hdr_q[0];
      bit [7:0] b0 = hbyte(h.hdr, 0);
      if (b0 == 8'h30) begin
        bit [7:0] code = hbyte(h.hdr, 7);
        check(h.h4 && h.len == 0 && h.f == 0, "message TLP shape");
        check(hbyte(h.hdr, 3) == 0 && hbyte(h.hdr, 1) == 0 && hbyte(h.hdr, 2) == 0,
              "message length, TC and Attr zero");
        check(hbyte(h.hdr, 4) == BUS && hbyte(h.hdr, 5) == 0 && hbyte(h.hdr, 6) == 0,
              "message requester ID is the PF's and tag 0");
        check(h.hdr[127:64] == 0, "message DW 2 and 3 zero");
        if (code == 8'h31) n_msg_nf++;
        else if (code == 8'h33) n_msg_fat++;
        else check(0, $sformatf("message code %02x", code));
        void'(post_hdr_q.pop_front());
      end else begin
        mwr_t m;
        if (post_data_q.size() == 0) break;
        void'(post_hdr_q.pop_front());
        m.f = h.f;
        m.data = post_data_q.pop_front();
        check(b0 == (h.h4 ? 8'h60 : 8'h40), $sformatf("MWr format %02x", b0));
        check(h.len == 1 && hbyte(h.hdr, 3) == 1 && hbyte(h.hdr, 2) == 0 && hbyte(h.hdr, 1) == 0,
              "MWr length 1, TC and Attr zero");
        check(hbyte(h.hdr, 7) == 8'h0F && hbyte(h.hdr, 6) == 0, "MWr enables and tag");
        check(hbyte(h.hdr, 4) == BUS && hbyte(h.hdr, 5) == h.f, "MWr requester ID");
        if (h.h4) begin
          m.addr = {
            hbyte(h.hdr, 8),
            hbyte(h.hdr, 9),
            hbyte(h.hdr, 10),
            hbyte(h.hdr, 11),
            hbyte(h.hdr, 12),
            hbyte(h.hdr, 13),
            hbyte(h.hdr, 14),
            hbyte(h.hdr, 15)
          };
          check(m.addr[63:32] != 0, "4 DW header only above 4 GiB");
        end else begin
          m.addr = {32'd0, hbyte(h.hdr, 8), hbyte(h.hdr, 9), hbyte(h.hdr, 10), hbyte(h.hdr, 11)};
        end
        got_mwr.push_back(m);
        n_mwr++;
      end
    end
  endtask

  // Compare the MWrs seen with the expected ones, in order or as a set
  task automatic match_mwr(input bit ordered, input string what);
    drain_post();
    check(got_mwr.size() == exp_mwr.size(), $sformatf(
          "%s: %0d MWrs seen, %0d expected", what, got_mwr.size(), exp_mwr.size()));
    if (ordered) begin
      for (int i = 0; i < got_mwr.size() && i < exp_mwr.size(); i++) begin
        check(got_mwr[i] == exp_mwr[i], $sformatf(
              "%s: MWr %0d f%0d %h %h, expected f%0d %h %h",
              what,
              i,
              got_mwr[i].f,
              got_mwr[i].addr,
              got_mwr[i].data,
              exp_mwr[i].f,
              exp_mwr[i].addr,
              exp_mwr[i].data
              ));
      end
    end else begin
      foreach (got_mwr[i]) begin
        int hit = -1;
        foreach (exp_mwr[j]) if (hit < 0 && exp_mwr[j] == got_mwr[i]) hit = j;
        check(hit >= 0, $sformatf(
              "%s: unexpected MWr f%0d %h %h", what, got_mwr[i].f, got_mwr[i].addr, got_mwr[i].data
              ));
        if (hit >= 0) exp_mwr.delete(hit);
      end
    end
    got_mwr.delete();
    exp_mwr.delete();
  endtask

  // --------------------------------------------------------------------------
  // Completion sink
  // --------------------------------------------------------------------------
  typedef struct {
    bit [127:0] hdr;
    int f;
    int len;
  } cpl_t;
  cpl_t cpl_q[$];
  bit [63:0] cpl_data_q[$];

  always @(posedge clk) begin
    if (!rst && !link_reset) begin
      if (mx_cpl_tx_valid && mx_cpl_tx_ready) begin
        cpl_t c;
        c.hdr = mx_cpl_tx_hdr;
        c.f   = mx_cpl_tx_func;
        c.len = mx_cpl_tx_len_dw;
        cpl_q.push_back(c);
        check(!mx_cpl_tx_h4, "completion has a 3 DW header");
      end
      if (mx_cpl_tx_data_valid && mx_cpl_tx_data_ready) begin
        cpl_data_q.push_back(mx_cpl_tx_data[63:0]);
        check(mx_cpl_tx_data_last, "one-beat completion payload");
      end
    end
  end

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  // Drivers run at the falling edge with blocking assignments. A handshake is
  // judged from ready just before the rising edge.
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_handshake(input bit msix_port);
    bit took;
    do begin
      #0.5;
      took = msix_port ? s_msix_ready : mx_req_ready;
      @(negedge clk);
    end while (!took);
  endtask

  function automatic bit [19:2] table_addr(int f, int v, int dw);
    bit [19:0] a;
    a = (f == 0) ? (20'hF0000 + 20'(16 * v + 4 * dw)) : (20'h0E000 + 20'(16 * v + 4 * dw));
    return a[19:2];
  endfunction

  function automatic bit [19:2] pba_addr(int f);
    bit [19:0] a = (f == 0) ? 20'hF8000 : 20'h0F000;
    return a[19:2];
  endfunction

  int tag_next = 0;
  bit [127:0] last_hdr;

  // Received header of a table access in wire order. The PF's BAR0 is at
  // 0x8000_0000 and takes 3 DW headers, the VFs' BAR0 is above 4 GiB.
  function automatic bit [127:0] req_header(bit write, int f, int len, bit [3:0] fbe,
                                            bit [3:0] lbe, bit [15:0] reqid, bit [7:0] tag,
                                            bit [2:0] attr, bit [2:0] tc, bit [19:2] addr);
    bit [127:0] h = 0;
    bit [63:0] a;
    a = (f == 0) ? 64'h0000_0000_8000_0000 : 64'h0000_0040_0000_0000 + 64'(f - 1) * 64'h1_0000;
    a = a + {44'd0, addr, 2'b00};
    h[7:0]   = {1'b0, write, f != 0, 5'b00000};
    h[15:8]  = {1'b0, tc, 1'b0, attr[2], 2'b00};
    h[23:16] = {2'b00, attr[1:0], 2'b00, 2'(len >> 8)};
    h[31:24] = 8'(len);
    h[39:32] = reqid[15:8];
    h[47:40] = reqid[7:0];
    h[55:48] = tag;
    h[63:56] = {lbe, fbe};
    if (f == 0) begin
      h[95:64] = {a[7:0], a[15:8], a[23:16], a[31:24]};
    end else begin
      h[95:64]  = {a[39:32], a[47:40], a[55:48], a[63:56]};
      h[127:96] = {a[7:0], a[15:8], a[23:16], a[31:24]};
    end
    return h;
  endfunction

  task automatic host_req(input bit write, input int f, input bit [19:2] addr, input int len,
                          input bit [3:0] fbe, input bit [3:0] lbe, input bit [63:0] data);
    mx_req_valid = 1;
    mx_req_write = write;
    mx_req_func = f;
    mx_req_addr = addr;
    mx_req_len_dw = len;
    mx_req_fbe = fbe;
    mx_req_lbe = lbe;
    mx_req_data = data;
    mx_req_reqid = 16'h0100 | 16'(tag_next);
    mx_req_tag = tag_next;
    mx_req_attr = 3'(tag_next);
    mx_req_tc = 3'(tag_next >> 3);
    last_hdr = req_header(
        write,
        f,
        len,
        fbe,
        lbe,
        16'h0100 | 16'(tag_next),
        8'(tag_next),
        3'(tag_next),
        3'(tag_next >> 3),
        addr
    );
    mx_req_hdr = log_order(last_hdr);
    wait_handshake(0);
    mx_req_valid = 0;
    tag_next = (tag_next + 1) & 255;
  endtask

  // Table writes, applied to the model as the unit takes them
  task automatic write_dw(int f, int v, int dw, bit [31:0] value, bit [3:0] be = 4'hF);
    host_req(1, f, table_addr(f, v, dw), 1, be, 4'h0, {32'd0, value});
    if (be == 4'hF) begin
      case (dw)
        0: m_lo[f][v] = {value[31:2], 2'b00};
        1: m_hi[f][v] = value;
        2: m_data[f][v] = value;
        default: m_mask[f][v] = value[0];
      endcase
    end
  endtask

  task automatic write_qw(int f, int v, int dw, bit [63:0] value);
    host_req(1, f, table_addr(f, v, dw), 2, 4'hF, 4'hF, value);
    if (dw == 0) begin
      m_lo[f][v] = {value[31:2], 2'b00};
      m_hi[f][v] = value[63:32];
    end else begin
      m_data[f][v] = value[31:0];
      m_mask[f][v] = value[32];
    end
  endtask

  task automatic program_entry(int f, int v, bit mask);
    bit [63:0] a;
    a = {($urandom_range(0, 1) != 0) ? $urandom() : 32'd0, $urandom()};
    write_qw(f, v, 0, a);
    write_dw(f, v, 2, $urandom());
    write_dw(f, v, 3, {31'd0, mask});
    m_written[f][v] = 1;
  endtask

  // Expected read value of an entry DW
  function automatic bit [31:0] entry_dw(int f, int v, int dw);
    case (dw)
      0: return m_lo[f][v];
      1: return m_hi[f][v];
      2: return m_data[f][v];
      default: return {31'd0, m_mask[f][v]};
    endcase
  endfunction

  function automatic bit [31:0] pba_dw(int f);
    bit [31:0] p = 0;
    for (int v = 0; v < vec_n(f); v++) p[v] = m_pend[f][v];
    return p;
  endfunction

  // Read and check one completion against its expected fields
  task automatic read_check(input int f, input bit [19:2] addr, input int len, input bit [3:0] fbe,
                            input bit [3:0] lbe, input bit [63:0] expect_data, input bit abort,
                            input string what);
    int tag = tag_next;
    int wait_n = 0;
    cpl_t c;
    bit [63:0] d;
    int bc;
    int skip;
    int top;
    int ltop;
    host_req(0, f, addr, len, fbe, lbe, 0);
    while (cpl_q.size() == 0 && wait_n < 200) begin
      tick();
      wait_n++;
    end
    if (cpl_q.size() == 0) begin
      check(0, {what, ": no completion"});
      return;
    end
    c = cpl_q.pop_front();
    check(c.f == f, {what, ": completion function"});
    check(hbyte(c.hdr, 0) == (abort ? 8'h0A : 8'h4A), $sformatf(
          "%s: format %02x", what, hbyte(c.hdr, 0)));
    check(hbyte(c.hdr, 4) == BUS && hbyte(c.hdr, 5) == f, {what, ": completer ID"});
    check(hbyte(c.hdr, 8) == 8'h01 && hbyte(c.hdr, 9) == 8'(tag) && hbyte(c.hdr, 10) == 8'(tag), {
          what, ": requester ID and tag"});
    check(hbyte(c.hdr, 6) [7:5] == (abort ? 3'b100 : 3'b000), {what, ": status"});
    check(hbyte(c.hdr, 1) [6:4] == 3'(tag >> 3) && hbyte(c.hdr, 1) [2] == tag[2] && hbyte(c.hdr, 2
          ) [5:4] == tag[1:0], {what, ": TC and Attr"});
    // byte count and lower address from the enables
    skip = fbe[0] ? 0 : fbe[1] ? 1 : fbe[2] ? 2 : fbe[3] ? 3 : 0;
    top  = fbe[3] ? 3 : fbe[2] ? 2 : fbe[1] ? 1 : 0;
    ltop = lbe[3] ? 3 : lbe[2] ? 2 : lbe[1] ? 1 : 0;
    if (len == 1) bc = (fbe == 0) ? 1 : top - skip + 1;
    else bc = 4 * len - skip - (3 - ltop);
    check({hbyte(c.hdr, 6) [3:0], hbyte(c.hdr, 7)} == 12'(bc), $sformatf(
          "%s: byte count %0d", what, {hbyte(c.hdr, 6) [3:0], hbyte(c.hdr, 7)}));
    check(hbyte(c.hdr, 11) [6:0] == {addr[6:2], 2'(skip)}, {what, ": lower address"});
    if (abort) begin
      check(c.len == 0 && hbyte(c.hdr, 3) == 0, {what, ": no payload"});
      return;
    end
    check(c.len == len && hbyte(c.hdr, 3) == 8'(len), {what, ": length"});
    wait_n = 0;
    while (cpl_data_q.size() == 0 && wait_n < 50) begin
      tick();
      wait_n++;
    end
    if (cpl_data_q.size() == 0) begin
      check(0, {what, ": no payload"});
      return;
    end
    d = cpl_data_q.pop_front();
    if (len == 1) d[63:32] = 0;
    check(d == expect_data, $sformatf("%s: data %h, expected %h", what, d, expect_data));
  endtask

  task automatic msix_req(int f, int v);
    s_msix_valid  = 1;
    s_msix_func   = f;
    s_msix_vector = v;
    wait_handshake(1);
    s_msix_valid = 0;
    model_request(f, v);
  endtask

  task automatic wait_idle(int n = 40);
    int quiet = 0;
    int limit = 0;
    while (quiet < n && limit < 20000) begin
      tick();
      limit++;
      if (msix_busy == 0 && !mx_p_tx_valid && !mx_p_tx_data_valid) quiet++;
      else quiet = 0;
    end
    check(limit < 20000, "unit goes idle");
  endtask

  task automatic reset_all();
    rst = 1;
    tick(4);
    rst = 0;
    for (int f = 0; f < FUNC_N; f++) model_reset_func(f);
    tick(2);
  endtask

  task automatic enable_all();
    cfg_vf_en   = 1;
    cfg_num_vfs = FUNC_N - 1;
    cfg_msix_en = '1;
    cfg_bm_en   = '1;
    tick();
  endtask

  // --------------------------------------------------------------------------
  // Table accesses
  // --------------------------------------------------------------------------
  task automatic test_table();
    int funcs[$] = '{0, 1, FUNC_N - 1, 5 % FUNC_N};
    enable_all();
    foreach (funcs[i]) begin
      int f = funcs[i];
      for (int v = 0; v < vec_n(f); v += (f == 0 ? 7 : 3)) program_entry(f, v, v[0]);
    end
    foreach (funcs[i]) begin
      int f = funcs[i];
      for (int v = 0; v < vec_n(f); v += (f == 0 ? 7 : 3)) begin
        for (int dw = 0; dw < 4; dw++) begin
          read_check(f, table_addr(f, v, dw), 1, 4'hF, 4'h0, {32'd0, entry_dw(f, v, dw)}, 0,
                     $sformatf("DW read f%0d v%0d dw%0d", f, v, dw));
        end
        read_check(f, table_addr(f, v, 0), 2, 4'hF, 4'hF, {entry_dw(f, v, 1), entry_dw(f, v, 0)}, 0,
                   $sformatf("QW read f%0d v%0d low", f, v));
        read_check(f, table_addr(f, v, 2), 2, 4'hF, 4'hF, {entry_dw(f, v, 3), entry_dw(f, v, 2)}, 0,
                   $sformatf("QW read f%0d v%0d high", f, v));
      end
    end

    // Partial enables write nothing, and a partial read keeps its byte count
    write_dw(1, 3, 2, 32'hDEADBEEF, 4'h3);
    read_check(1, table_addr(1, 3, 2), 1, 4'h6, 4'h0, {32'd0, entry_dw(1, 3, 2)}, 0,
               "partial-enable write ignored");
    host_req(1, 1, table_addr(1, 3, 0), 2, 4'hF, 4'h1, 64'h12345678_9ABCDEF0);
    m_lo[1][3] = 32'h9ABCDEF0;
    read_check(1, table_addr(1, 3, 0), 2, 4'hF, 4'hF, {entry_dw(1, 3, 1), entry_dw(1, 3, 0)}, 0,
               "QW write with a partial second DW");
  endtask

  // --------------------------------------------------------------------------
  // Interrupts, masking and pending bits
  // --------------------------------------------------------------------------
  task automatic test_mask();
    int vf = (FUNC_N > 3) ? 3 : 1;
    enable_all();
    for (int v = 0; v < PF_VEC; v++) program_entry(0, v, 1);
    for (int v = 0; v < VF_VEC; v++) program_entry(vf, v, 1);
    tick(5);

    // Masked vectors pend and show in the PBA
    msix_req(0, 4);
    msix_req(0, 4);
    msix_req(0, 31);
    msix_req(vf, 6);
    wait_idle();
    match_mwr(1, "masked");
    read_check(0, pba_addr(0), 2, 4'hF, 4'hF, {32'd0, pba_dw(0)}, 0, "PF PBA");
    read_check(vf, pba_addr(vf), 1, 4'hF, 4'h0, {32'd0, pba_dw(vf)}, 0, "VF PBA");
    check(pba_dw(0) == 32'h80000010 && pba_dw(vf) == 32'h40, "model pending bits");

    // Unmasking a vector sends its pending message once
    write_dw(0, 4, 3, 0);
    model_flush_pending();
    wait_idle();
    match_mwr(0, "vector unmask");
    read_check(0, pba_addr(0), 1, 4'hF, 4'h0, {32'd0, pba_dw(0)}, 0, "PBA after unmask");

    // Unmasked vector sends at once
    msix_req(0, 4);
    msix_req(0, 4);
    wait_idle();
    match_mwr(1, "unmasked vector");

    // Function Mask pends, unmasking the function sends
    write_dw(vf, 2, 3, 0);
    tick(5);
    cfg_msix_mask[vf] = 1;
    tick();
    msix_req(vf, 2);
    msix_req(vf, 2);
    wait_idle();
    match_mwr(1, "function mask");
    read_check(vf, pba_addr(vf), 1, 4'hF, 4'h0, {32'd0, pba_dw(vf)}, 0, "PBA with function mask");
    cfg_msix_mask[vf] = 0;
    tick();
    model_flush_pending();
    wait_idle();
    match_mwr(0, "function unmask");

    // Bus Master Enable clear pends, MSI-X Enable clear drops
    cfg_bm_en[vf] = 0;
    tick();
    msix_req(vf, 2);
    wait_idle();
    match_mwr(1, "no bus master");
    cfg_msix_en[vf] = 0;
    cfg_bm_en[vf]   = 1;
    tick();
    msix_req(vf, 2);
    msix_req(vf, 0);
    wait_idle();
    match_mwr(1, "MSI-X disabled");
    cfg_msix_en[vf] = 1;
    tick();
    model_flush_pending();
    wait_idle();
    match_mwr(0, "enabled again");

    // Fenced, absent and out-of-range requests are dropped
    if_fence[vf] = 1;
    tick();
    msix_req(vf, 2);
    if_fence[vf] = 0;
    tick();
    msix_req(vf, VF_VEC);
    msix_req(0, PF_VEC);
    msix_req(FUNC_N, 0);
    msix_req(255, 1);
    cfg_num_vfs = vf - 1;
    tick();
    msix_req(vf, 2);
    cfg_num_vfs = FUNC_N - 1;
    tick();
    wait_idle();
    match_mwr(1, "dropped requests");
    check(n_dropped == 8, $sformatf("dropped count %0d", n_dropped));

    // Function-level reset sets every mask and clears the pending bits
    msix_req(vf, 5);
    msix_req(0, 9);
    func_reset_valid = 1;
    func_reset_func  = vf;
    tick();
    func_reset_valid = 0;
    model_reset_func(vf);
    tick();
    wait_idle();
    match_mwr(1, "function reset");
    read_check(vf, pba_addr(vf), 1, 4'hF, 4'h0, 0, 0, "PBA after function reset");
    read_check(vf, table_addr(vf, 2, 3), 1, 4'hF, 4'h0, 1, 0, "mask after function reset");
    read_check(0, pba_addr(0), 1, 4'hF, 4'h0, {32'd0, pba_dw(0)}, 0, "PF PBA kept");

    // VF Enable clear resets the VFs
    write_dw(vf, 1, 3, 0);
    tick(5);
    cfg_msix_mask[vf] = 1;
    tick();
    msix_req(vf, 1);
    cfg_vf_en = 0;
    tick();
    cfg_vf_en = 1;
    cfg_msix_mask[vf] = 0;
    for (int f = 1; f < FUNC_N; f++) model_reset_func(f);
    tick();
    wait_idle();
    match_mwr(1, "VF Enable clear");
    read_check(vf, pba_addr(vf), 1, 4'hF, 4'h0, 0, 0, "PBA after VF Enable clear");

    // DOE vector follows PF vector 0
    write_dw(0, 0, 3, 0);
    tick(5);
    doe_irq_valid = 1;
    tick();
    doe_irq_valid = 0;
    exp_mwr.push_back(entry_mwr(0, 0));
    wait_idle();
    match_mwr(1, "DOE vector");
  endtask

  // --------------------------------------------------------------------------
  // Full-rate burst and random traffic
  // --------------------------------------------------------------------------
  int stall_cycles = 0;
  int burst_cycles = 0;
  bit count_stalls = 0;

  always @(posedge clk) begin
    if (count_stalls && s_msix_valid) begin
      burst_cycles++;
      if (!s_msix_ready) stall_cycles++;
    end
  end

  task automatic burst(int n, bit random_mask);
    s_msix_valid = 1;
    for (int i = 0; i < n; i++) begin
      int f;
      int v;
      f = (FUNC_N > 1) ? $urandom_range(0, FUNC_N - 1) : 0;
      v = $urandom_range(0, vec_n(f) - 1);
      if ($urandom_range(0, 15) == 0) v = vec_n(f);
      s_msix_func   = f;
      s_msix_vector = v;
      wait_handshake(1);
      model_request(f, v);
    end
    s_msix_valid = 0;
  endtask

  task automatic test_burst();
    enable_all();
    for (int f = 0; f < FUNC_N; f++) for (int v = 0; v < vec_n(f); v++) program_entry(f, v, 0);
    tick(5);
    count_stalls = 1;
    burst(count, 0);
    count_stalls = 0;
    check(stall_cycles == 0, $sformatf(
          "full-rate burst stalled %0d of %0d cycles", stall_cycles, burst_cycles));
    wait_idle();
    match_mwr(1, "full-rate burst");
    check(n_sent > count / 2, $sformatf("burst sent %0d", n_sent));

    // Backpressure on both sides of the posted queue
    random_ready = 1;
    burst(count, 0);
    wait_idle();
    random_ready = 0;
    mx_p_tx_ready = 1;
    mx_p_tx_data_ready = 1;
    tick();
    wait_idle();
    match_mwr(1, "burst under backpressure");
  endtask

  // --------------------------------------------------------------------------
  // Fairness of the pending pick
  // --------------------------------------------------------------------------
  // Every listed vector pends behind the Function Mask, which then clears for
  // all functions at once. The MWrs must leave one per cycle, each function
  // must wait for at most FUNC_N - 1 MWrs of others, and the vectors of one
  // function must leave in round-robin order. The rate is only checked
  // without backpressure.
  int mwr_cycle_q[$];
  bit log_mwr_cycles = 0;

  always @(posedge clk) begin
    if (log_mwr_cycles && mx_p_tx_valid && mx_p_tx_ready && hbyte(mx_p_tx_hdr, 0) != 8'h30) begin
      mwr_cycle_q.push_back(cycle);
    end
  end

  task automatic fair_round(input bit only_pf_last, input string what);
    int n;
    int since[FUNC_N];
    int left[FUNC_N];
    int last_vec[FUNC_N];
    int wraps[FUNC_N];
    int worst = 0;
    int gaps = 0;
    int turns = 0;
    mwr_t seq[$];

    cfg_msix_mask = '1;
    tick();
    for (int f = 0; f < FUNC_N; f++) begin
      left[f] = 0;
      since[f] = 0;
      last_vec[f] = -1;
      wraps[f] = 0;
      if (only_pf_last && f != 0 && f != FUNC_N - 1) continue;
      for (int v = 0; v < vec_n(f); v++) begin
        msix_req(f, v);
        left[f]++;
      end
    end
    wait_idle();
    match_mwr(1, {what, ": requests pend"});

    mwr_cycle_q.delete();
    log_mwr_cycles = 1;
    cfg_msix_mask = '0;
    tick();
    model_flush_pending();
    wait_idle();
    log_mwr_cycles = 0;
    drain_post();
    seq = got_mwr;
    n = seq.size();
    match_mwr(0, {what, ": pending MWrs"});

    // One MWr per cycle from the first to the last
    for (int i = 1; i < mwr_cycle_q.size(); i++) begin
      if (mwr_cycle_q[i] != mwr_cycle_q[i-1] + 1) gaps++;
    end
    check(mwr_cycle_q.size() == n && (gaps == 0 || random_ready), $sformatf(
          "%s: %0d MWrs with %0d gaps", what, mwr_cycle_q.size(), gaps));

    // Wait of every function that still has MWrs to send
    foreach (seq[i]) begin
      int f = seq[i].f;
      int v = seq[i].data[7:0];
      check(seq[i].data[15:8] == 8'(f), $sformatf("%s: MWr %0d of function %0d", what, i, f));
      for (int g = 0; g < FUNC_N; g++) begin
        if (g != f && left[g] > 0) begin
          since[g]++;
          if (since[g] > worst) worst = since[g];
        end
      end
      since[f] = 0;
      left[f]--;
      if (last_vec[f] >= 0 && v != (last_vec[f] + 1) % vec_n(f)) wraps[f]++;
      last_vec[f] = v;
      if (i > 0 && seq[i].f != seq[i-1].f) turns++;
    end
    check(worst <= FUNC_N - 1, $sformatf(
          "%s: a function waited for %0d MWrs of others, bound %0d", what, worst, FUNC_N - 1));
    for (int f = 0; f < FUNC_N; f++) begin
      check(left[f] == 0 && wraps[f] == 0, $sformatf(
            "%s: function %0d vectors out of round-robin order", what, f));
    end
    if (only_pf_last && FUNC_N > 1) begin
      // PF and the last VF alternate while both have vectors left
      check(turns >= 2 * VF_VEC - 1, $sformatf("%s: %0d alternations", what, turns));
    end
    $display("%s: %0d MWrs, worst wait %0d, %0d gaps", what, n, worst, gaps);
  endtask

  task automatic test_fair();
    enable_all();
    for (int f = 0; f < FUNC_N; f++) begin
      for (int v = 0; v < vec_n(f); v++) begin
        program_entry(f, v, 0);
        write_dw(f, v, 2, {16'hFA1E, 8'(f), 8'(v)});
      end
    end
    tick(5);
    fair_round(0, "every vector");
    fair_round(1, "PF and last VF");
    random_ready = 1;
    fair_round(0, "every vector under backpressure");
    random_ready = 0;
    mx_p_tx_ready = 1;
    mx_p_tx_data_ready = 1;
  endtask

  task automatic test_random();
    enable_all();
    for (int f = 0; f < FUNC_N; f++) for (int v = 0; v < vec_n(f); v++) program_entry(f, v, 0);
    random_ready = 1;
    for (int round = 0; round < 12; round++) begin
      // requests with masks held still, sends leave in order
      burst(count / 12, 0);
      wait_idle();
      match_mwr(1, $sformatf("round %0d requests", round));
      // mask, enable and fence changes, then the pending messages leave
      repeat (6) begin
        int f = $urandom_range(0, FUNC_N - 1);
        int v = $urandom_range(0, vec_n(f) - 1);
        case ($urandom_range(
            0, 4
        ))
          0: write_dw(f, v, 3, {31'd0, 1'($urandom_range(0, 1))});
          1: cfg_msix_mask[f] = 1'($urandom_range(0, 1));
          2: cfg_bm_en[f] = $urandom_range(0, 3) != 0;
          3: if_fence[f] = $urandom_range(0, 3) == 0;
          default: write_dw(f, v, 3, 0);
        endcase
        tick();
      end
      tick(5);
      model_flush_pending();
      wait_idle();
      match_mwr(0, $sformatf("round %0d unmask", round));
      for (int f = 0; f < FUNC_N; f += 7) begin
        read_check(f, pba_addr(f), 1, 4'hF, 4'h0, {32'd0, pba_dw(f)}, 0, $sformatf(
                   "round %0d PBA f%0d", round, f));
      end
    end
    random_ready = 0;
    mx_p_tx_ready = 1;
    mx_p_tx_data_ready = 1;
    mx_cpl_tx_ready = 1;
    mx_cpl_tx_data_ready = 1;
    check(n_pended > 0 && n_dropped > 0, "random covers pending and dropped requests");
  endtask

  // --------------------------------------------------------------------------
  // Resets in mid-traffic
  // --------------------------------------------------------------------------
  // A reset discards the TLPs in flight and masks every vector, so the
  // requests taken after it only pend. The burst keeps its request offered
  // through the reset, which checks the first cycle after it.
  task automatic reset_in_traffic(input bit full, input string what);
    random_ready = 1;
    fork
      burst(count / 4, 0);
      begin
        tick(count / 16);
        if (full) rst = 1;
        else link_reset = 1;
        tick(3);
        for (int f = 0; f < FUNC_N; f++) model_reset_func(f);
        exp_mwr.delete();
        got_mwr.delete();
        post_hdr_q.delete();
        post_data_q.delete();
        cpl_q.delete();
        cpl_data_q.delete();
        rst = 0;
        link_reset = 0;
      end
    join
    random_ready = 0;
    mx_p_tx_ready = 1;
    mx_p_tx_data_ready = 1;
    mx_cpl_tx_ready = 1;
    mx_cpl_tx_data_ready = 1;
    wait_idle();
    match_mwr(1, {what, ": requests after the reset only pend"});
    for (int f = 0; f < FUNC_N; f += 5) begin
      read_check(f, pba_addr(f), 1, 4'hF, 4'h0, {32'd0, pba_dw(f)}, 0, {what, ": PBA"});
      read_check(f, table_addr(f, 1, 3), 1, 4'hF, 4'h0, 1, 0, {what, ": vector masked"});
    end
  endtask

  task automatic test_reset();
    enable_all();
    for (int f = 0; f < FUNC_N; f++) for (int v = 0; v < vec_n(f); v++) program_entry(f, v, 0);
    tick(5);
    reset_in_traffic(0, "link reset");
    check(n_pended > 0, "requests pended after link reset");
    for (int f = 0; f < FUNC_N; f++) for (int v = 0; v < vec_n(f); v++) program_entry(f, v, 0);
    model_flush_pending();
    wait_idle();
    match_mwr(0, "pending after link reset sent on unmask");
    reset_in_traffic(1, "rst");
  endtask

  // --------------------------------------------------------------------------
  // AER reference model (specification sections 8.5 and 13.3 to 13.4)
  // --------------------------------------------------------------------------
  bit [31:0] a_status[FUNC_N];
  bit [31:0] a_mask[FUNC_N];
  bit [31:0] a_sev[FUNC_N];
  bit [4:0] a_fep[FUNC_N];
  bit a_fep_set[FUNC_N];
  bit [127:0] a_log[FUNC_N];
  bit [4:0] a_pci[FUNC_N];
  bit [2:0] a_devsta[FUNC_N];
  int exp_nf = 0;
  int exp_fat = 0;
  localparam bit [31:0] IMPL = 32'h1015D000;

  function automatic int code_bit(int code);
    case (code)
      EVT_UR: return 20;
      EVT_CA_SENT, EVT_MMIO_WR: return 15;
      EVT_UNX_CPL: return 16;
      EVT_MALF: return 18;
      EVT_POISON: return 12;
      EVT_TIMEOUT: return 14;
      EVT_IDE: return 28;
      default: return -1;
    endcase
  endfunction

  task automatic aer_model_reset();
    for (int f = 0; f < FUNC_N; f++) begin
      a_status[f] = 0;
      a_mask[f] = 0;
      a_sev[f] = 32'h00040000;
      a_fep[f] = 0;
      a_fep_set[f] = 0;
      a_log[f] = 0;
      a_pci[f] = 0;
      a_devsta[f] = 0;
    end
  endtask

  // One error logged alone; returns whether a message is expected
  task automatic aer_model_event(int f, int code, bit [127:0] hdr);
    int b = code_bit(code);
    bit fatal;
    bit enabled;
    bit held;
    if (b >= 0 && !exists(f)) f = 0;
    case (code)
      EVT_CA_SENT: a_pci[f][0] = 1;
      EVT_POISON: a_pci[f][4] = 1;
      EVT_RX_UR: a_pci[f][2] = 1;
      EVT_RX_CA: a_pci[f][1] = 1;
      default: ;
    endcase
    if (b < 0) return;
    fatal = a_sev[f][b];
    held = a_fep_set[f] && a_status[f][a_fep[f]];
    a_status[f][b] = 1;
    a_devsta[f][fatal?1 : 0] = 1;
    if (b == 20) a_devsta[f][2] = 1;
    if (a_mask[f][b]) return;
    if (!held) begin
      a_fep[f] = b;
      a_fep_set[f] = 1;
      a_log[f] = hdr;
    end
    enabled = (fatal ? cfg_err_en[f*4+2] : cfg_err_en[f*4+1]) || cfg_serr_en;
    if (b == 20) enabled = enabled && cfg_err_en[f*4+3];
    if (enabled && !if_fence[f]) begin
      if (fatal) exp_fat++;
      else exp_nf++;
      if (cfg_serr_en) a_pci[f][3] = 1;
    end
  endtask

  task automatic aer_event(int lane, int f, int code, bit [127:0] hdr);
    evt_valid[lane] = 1;
    evt_func[lane*FUNC_W+:FUNC_W] = f;
    evt_code[lane*4+:4] = code;
    evt_hdr[lane*128+:128] = hdr;
    tick();
    evt_valid = 0;
    aer_model_event(f, code, hdr);
  endtask

  task automatic aer_read(input int f, input int r, output bit [31:0] value);
    aer_cfg_valid = 1;
    aer_cfg_write = 0;
    aer_cfg_func  = f;
    aer_cfg_reg   = r;
    tick();
    aer_cfg_valid = 0;
    tick();
    value = aer_cfg_rdata;
    check(aer_cfg_done, "AER read done two cycles later");
  endtask

  task automatic aer_write(int f, int r, bit [31:0] value, bit [3:0] be = 4'hF);
    bit [31:0] m = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
    aer_cfg_valid = 1;
    aer_cfg_write = 1;
    aer_cfg_func  = f;
    aer_cfg_reg   = r;
    aer_cfg_be    = be;
    aer_cfg_data  = value;
    tick();
    aer_cfg_valid = 0;
    case (r)
      1: a_status[f] = a_status[f] & ~(value & m & IMPL);
      2: a_mask[f] = (a_mask[f] & ~(m & IMPL)) | (value & m & IMPL);
      3: a_sev[f] = (a_sev[f] & ~(m & IMPL)) | (value & m & IMPL);
      default: ;
    endcase
    tick();
  endtask

  // The lanes carry the header in log order, and the log reads it back as given
  function automatic bit [31:0] log_dw(bit [127:0] h, int k);
    return h[32*k+:32];
  endfunction

  function automatic bit [127:0] log_order(bit [127:0] wire_hdr);
    bit [127:0] h;
    for (int d = 0; d < 4; d++)
      for (int b = 0; b < 4; b++) h[d*32+(3-b)*8+:8] = wire_hdr[(4*d+b)*8+:8];
    return h;
  endfunction

  task automatic aer_check(int f, string what);
    bit [31:0] v;
    aer_read(f, 0, v);
    check(v == ((f == 0) ? 32'h14020001 : 32'h00020001), {what, ": header"});
    aer_read(f, 1, v);
    check(v == a_status[f], $sformatf("%s: status %h, expected %h", what, v, a_status[f]));
    aer_read(f, 2, v);
    check(v == a_mask[f], $sformatf("%s: mask %h, expected %h", what, v, a_mask[f]));
    aer_read(f, 3, v);
    check(v == a_sev[f], $sformatf("%s: severity %h, expected %h", what, v, a_sev[f]));
    aer_read(f, 4, v);
    check(v == 0, {what, ": correctable status zero"});
    aer_read(f, 6, v);
    check(v == (a_fep_set[f] ? a_fep[f] : 0), $sformatf(
          "%s: first error %0d, expected %0d", what, v, a_fep[f]));
    for (int k = 0; k < 4; k++) begin
      aer_read(f, 7 + k, v);
      check(v == log_dw(a_log[f], k), $sformatf(
            "%s: header log DW%0d %h, expected %h", what, k, v, log_dw(a_log[f], k)));
    end
    aer_read(f, 12, v);
    check(v == 0, {what, ": offset 0x30 zero"});
    check(err_pci_status[f*5+:5] == a_pci[f], $sformatf(
          "%s: PCI status %b, expected %b", what, err_pci_status[f*5+:5], a_pci[f]));
    check(err_devsta[f*3+:3] == a_devsta[f], $sformatf(
          "%s: DEVSTA %b, expected %b", what, err_devsta[f*3+:3], a_devsta[f]));
  endtask

  task automatic msg_check(string what);
    wait_idle(20);
    drain_post();
    check(n_msg_nf == exp_nf && n_msg_fat == exp_fat, $sformatf(
          "%s: messages %0d non-fatal %0d fatal, expected %0d %0d",
          what,
          n_msg_nf,
          n_msg_fat,
          exp_nf,
          exp_fat
          ));
  endtask

  function automatic bit [127:0] rand_hdr();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic test_aer();
    int vf = (FUNC_N > 2) ? 2 : 1;
    int codes[$] = '{
        EVT_UR,
        EVT_CA_SENT,
        EVT_UNX_CPL,
        EVT_MALF,
        EVT_POISON,
        EVT_TIMEOUT,
        EVT_IDE,
        EVT_MMIO_WR,
        EVT_RX_UR,
        EVT_RX_CA
    };
    aer_model_reset();
    enable_all();
    aer_check(0, "after reset");

    // No enables: logged, no message
    foreach (codes[i]) begin
      aer_event(i % EVT_N, vf, codes[i], (codes[i] == EVT_TIMEOUT) ? 128'd0 : rand_hdr());
      msg_check($sformatf("code %0d without enables", codes[i]));
      aer_check(vf, $sformatf("code %0d logged", codes[i]));
    end

    // Release the first error and log again
    aer_write(vf, 1, 32'h00100000);
    aer_check(vf, "UNSUP cleared");
    aer_write(vf, 1, 32'hFFFFFFFF);
    aer_check(vf, "all cleared");
    aer_event(3, vf, EVT_MALF, rand_hdr());
    aer_check(vf, "new first error");

    // Reporting enables by severity
    cfg_err_en[vf*4+:4] = 4'b0010;
    tick();
    aer_event(0, vf, EVT_POISON, rand_hdr());
    aer_event(1, vf, EVT_MALF, rand_hdr());
    msg_check("non-fatal enable only");
    cfg_err_en[vf*4+:4] = 4'b0100;
    tick();
    aer_event(0, vf, EVT_MALF, rand_hdr());
    msg_check("fatal enable");
    cfg_err_en[vf*4+:4] = 4'b0110;
    tick();
    aer_event(0, vf, EVT_UR, rand_hdr());
    msg_check("UR without URRE");
    cfg_err_en[vf*4+:4] = 4'b1010;
    tick();
    aer_event(0, vf, EVT_UR, rand_hdr());
    msg_check("UR with URRE");
    aer_write(vf, 3, 32'h10100000);
    aer_event(2, vf, EVT_IDE, rand_hdr());
    msg_check("IDE check made fatal, fatal disabled");
    cfg_err_en[vf*4+:4] = 4'b0000;
    cfg_serr_en = 1;
    tick();
    aer_event(2, vf, EVT_IDE, rand_hdr());
    aer_event(2, 0, EVT_TIMEOUT, 0);
    msg_check("SERR Enable");
    aer_check(vf, "after SERR");
    aer_check(0, "PF after SERR");

    // Masked errors set status and DEVSTA only
    aer_write(vf, 1, 32'hFFFFFFFF);
    aer_write(vf, 2, 32'hFFFFFFFF);
    aer_event(0, vf, EVT_UNX_CPL, rand_hdr());
    msg_check("masked");
    aer_check(vf, "masked error");
    aer_write(vf, 2, 32'h00000000);

    // Fenced function logs and sends nothing
    if_fence[vf] = 1;
    tick();
    aer_event(0, vf, EVT_UNX_CPL, rand_hdr());
    msg_check("fenced");
    aer_check(vf, "fenced error logged");
    if_fence[vf] = 0;
    tick();

    // Status bit clears and function reset
    sta_clr_valid  = 1;
    sta_clr_func   = vf;
    sta_clr_pci    = 5'b00001;
    sta_clr_devsta = 3'b001;
    tick();
    sta_clr_valid = 0;
    a_pci[vf][0] = 0;
    a_devsta[vf][0] = 0;
    tick();
    aer_check(vf, "status W1C");
    func_reset_valid = 1;
    func_reset_func  = vf;
    tick();
    func_reset_valid = 0;
    a_pci[vf] = 0;
    a_devsta[vf] = 0;
    tick();
    aer_check(vf, "function reset keeps sticky AER");

    // Messages wait for a blocked posted queue and are never lost
    mx_p_tx_ready = 0;
    for (int f = 0; f < FUNC_N; f += 3) begin
      aer_write(f, 1, 32'hFFFFFFFF);
      aer_event(f % EVT_N, f, EVT_MALF, rand_hdr());
    end
    tick(50);
    mx_p_tx_ready = 1;
    msg_check("blocked posted queue");

    // Same-cycle events on every lane, each for its own function
    for (int l = 0; l < EVT_N; l++) begin
      evt_valid[l] = 1;
      evt_func[l*FUNC_W+:FUNC_W] = (l * 5) % FUNC_N;
      evt_code[l*4+:4] = EVT_UNX_CPL;
      evt_hdr[l*128+:128] = 0;
    end
    tick();
    evt_valid = 0;
    for (int l = 0; l < EVT_N; l++) aer_model_event((l * 5) % FUNC_N, EVT_UNX_CPL, 0);
    msg_check("same-cycle events");
    aer_check(0, "same-cycle PF");

    // Errors of a VF that does not exist log in the PF
    aer_write(0, 1, 32'hFFFFFFFF);
    cfg_num_vfs = vf - 1;
    tick();
    aer_event(1, vf, EVT_MALF, rand_hdr());
    aer_event(2, vf, EVT_RX_UR, 0);
    msg_check("VF above NumVFs");
    aer_check(0, "VF above NumVFs, PF");
    aer_check(vf, "VF above NumVFs");
    aer_write(0, 1, 32'hFFFFFFFF);
    cfg_num_vfs = FUNC_N - 1;
    cfg_vf_en = 0;
    tick();
    for (int f = 1; f < FUNC_N; f++) begin
      a_pci[f] = 0;
      a_devsta[f] = 0;
      model_reset_func(f);
    end
    aer_event(0, FUNC_N - 1, EVT_IDE, rand_hdr());
    aer_event(3, vf, EVT_CA_SENT, rand_hdr());
    msg_check("VF Enable clear");
    aer_check(0, "VF Enable clear, PF");
    aer_check(FUNC_N - 1, "VF Enable clear");
    cfg_vf_en = 1;
    tick();

    // Sticky through link reset
    link_reset = 1;
    tick(3);
    link_reset = 0;
    for (int f = 0; f < FUNC_N; f++) begin
      a_pci[f] = 0;
      a_devsta[f] = 0;
    end
    tick(2);
    aer_check(vf, "after link reset");
  endtask

  // --------------------------------------------------------------------------
  // Oversized table access
  // --------------------------------------------------------------------------
  task automatic test_abort();
    bit [127:0] h0;
    aer_model_reset();
    enable_all();
    read_check(0, table_addr(0, 1, 0), 3, 4'hF, 4'hF, 0, 1, "3 DW read");
    h0 = last_hdr;
    read_check(1, table_addr(1, 1, 1), 2, 4'hF, 4'hF, 0, 1, "unaligned QW read");
    tick(4);
    a_status[0][15] = 1;
    a_status[1][15] = 1;
    a_pci[0][0] = 1;
    a_pci[1][0] = 1;
    a_devsta[0][0] = 1;
    a_devsta[1][0] = 1;
    a_fep[0] = 15;
    a_fep[1] = 15;
    a_fep_set[0] = 1;
    a_fep_set[1] = 1;
    a_log[0] = log_order(h0);
    a_log[1] = log_order(last_hdr);
    aer_check(0, "PF oversized read");
    aer_check(1, "VF oversized read");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Every mode runs in a process of its own. The simulator's compiler builds
  // each process as one function with every task inlined, and one function
  // holding all modes took several minutes to compile.
  localparam string MODES[7] = '{"table", "mask", "burst", "fair", "random", "reset", "aer"};
  localparam MODE_TABLE  = 0;
  localparam MODE_MASK   = 1;
  localparam MODE_BURST  = 2;
  localparam MODE_FAIR   = 3;
  localparam MODE_RANDOM = 4;
  localparam MODE_RESET  = 5;
  localparam MODE_AER    = 6;
  int mode_index = -1;
  bit mode_done = 0;

  initial begin
    wait (mode_index == MODE_TABLE);
    test_table();
    test_abort();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_MASK);
    test_mask();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_BURST);
    test_burst();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_FAIR);
    test_fair();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_RANDOM);
    test_random();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_RESET);
    test_reset();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_AER);
    test_aer();
    mode_done = 1;
  end

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "table";
    if (!$value$plusargs("name=%s", test_name)) test_name = mode;
    if (!$value$plusargs("count=%d", count)) count = 400;
    for (int f = 0; f < FUNC_N; f++) for (int v = 0; v < PF_VEC; v++) m_written[f][v] = 0;
    @(negedge clk);
    reset_all();
    aer_model_reset();
    foreach (MODES[i]) if (mode == MODES[i]) mode_index = i;
    if (mode_index < 0) check(0, {"unknown mode ", mode});
    else wait (mode_done);
    wait_idle();
    drain_post();
    check(post_hdr_q.size() == 0 && post_data_q.size() == 0, "no posted TLP left over");
    check(cpl_q.size() == 0 && cpl_data_q.size() == 0, "no completion left over");
    $display("%s: %0d MWrs, %0d sent, %0d pended, %0d dropped, %0d+%0d messages", mode, n_mwr,
             n_sent, n_pended, n_dropped, n_msg_nf, n_msg_fat);
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "msix_err failed");
    $finish;
  end

endmodule
