// ============================================================================
// spk_mmio_write.v : MMIO posted writes onto AXI4
// ============================================================================
`include "spk_defs.vh"

module spk_mmio_write #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter WQ_N   = 16
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // posted requests
    input  wire              mq_p_valid,
    output wire              mq_p_ready,
    input  wire [FUNC_W-1:0] mq_p_func,
    // DW-aligned address, length gives the beat count
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      31:0] mq_p_addr,
    input  wire [      10:0] mq_p_len_dw,
    input  wire [       3:0] mq_p_fbe,
    input  wire [       3:0] mq_p_lbe,
    input  wire [      15:0] mq_p_reqid,
    input  wire [       7:0] mq_p_tag,
    input  wire [       2:0] mq_p_attr,
    input  wire [       2:0] mq_p_tc,
    input  wire [     127:0] mq_p_hdr,
    input  wire [DATA_W-1:0] mq_p_data,
    input  wire              mq_p_data_valid,
    output wire              mq_p_data_ready,
    input  wire              mq_p_data_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire              p_msix,
    input  wire [FUNC_N-1:0] if_fence,

    // AXI4 write channels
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
    // bit 1 marks both error responses
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 1:0] m_mmio_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        m_mmio_bvalid,
    output wire        m_mmio_bready,

    // table writes
    input  wire              mx_busy,
    output wire              mx_w_pend,
    output wire              mx_w_go,
    output wire [FUNC_W-1:0] mx_w_func,
    output wire [      19:2] mx_w_addr,
    output wire [      10:0] mx_w_len_dw,
    output wire [       3:0] mx_w_fbe,
    output wire [       3:0] mx_w_lbe,
    output wire [      63:0] mx_w_data,
    output wire [      15:0] mx_w_reqid,
    output wire [       7:0] mx_w_tag,
    output wire [       2:0] mx_w_attr,
    output wire [       2:0] mx_w_tc,
    output wire [     127:0] mx_w_hdr,

    // write order and errors
    output wire              p_fire,
    output wire              wq_pop,
    output wire [FUNC_W-1:0] wq_pop_func,
    output wire [      15:0] p_done_seq,
    output wire              b_stale,
    output wire              w_orphan,
    output wire              b_err,
    output wire [FUNC_W-1:0] b_err_func,
    output wire [     127:0] b_err_hdr,
    output wire [FUNC_W-1:0] w_func,
    output wire [       4:0] b_count
);

  localparam DW_N = DATA_W / 32;
  localparam PAIRS = DW_N / 2;
  localparam LPR = $clog2(PAIRS);
  localparam LDW_CALC = $clog2(DW_N);
  localparam CNT_W = 6;

  wire flush = rst || link_reset;

  // --------------------------------------------------------------------------
  // Request intake
  // --------------------------------------------------------------------------
  reg               w_active_reg;
  reg               w_drop_reg;
  reg               w_orphan_reg;
  reg  [FUNC_W-1:0] w_func_reg;
  reg               w_a_reg;
  reg  [      10:0] w_len_reg;
  reg  [       3:0] w_fbe_reg;
  reg  [       3:0] w_lbe_reg;
  reg  [      15:0] w_reqid_reg;
  reg  [       7:0] w_tag_reg;
  reg  [       2:0] w_attr_reg;
  reg  [       2:0] w_tc_reg;
  reg  [     127:0] w_hdr_reg;
  reg  [       7:0] w_data_left_reg;
  reg  [       9:0] w_left_reg;
  reg  [      11:0] w_sidx_reg;
  reg  [DATA_W-1:0] w_win_reg;
  reg               w_win_valid_reg;
  reg  [   LPR-1:0] w_pair_reg;
  reg  [      31:0] w_carry_reg;
  reg               aw_valid_reg;
  reg  [      31:0] aw_addr_reg;
  reg  [       7:0] aw_len_reg;
  reg  [FUNC_W-1:0] aw_user_reg;

  wire              wq_full;
  wire              wq_empty;
  wire              p_fenced = if_fence[mq_p_func];
  wire              p_local = p_fenced || p_msix;
  wire              p_axi = p_fire && !p_local;
  reg               mx_w_pend_reg;
  reg               mx_w_have_reg;
  reg  [      63:0] mx_w_data_reg;
  // rounding adds keep their carry bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      11:0] p_dws = {1'b0, mq_p_len_dw} + {11'd0, mq_p_addr[2]};
  wire [      11:0] p_beats = p_dws + 12'd1;
  wire [      11:0] p_data_beats = {1'b0, mq_p_len_dw} + DW_N[11:0] - 12'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mq_p_ready = !flush && !w_active_reg && !wq_full;
  assign p_fire = mq_p_valid && mq_p_ready;

  // --------------------------------------------------------------------------
  // W beats
  // --------------------------------------------------------------------------
  // A write whose address has bit 2 set starts in the upper half of its
  // first beat, so payload DWs are shifted up by one through a carry. The
  // burst address keeps bit 2, and AXI places the first beat on lanes 7:4.
  wire w_fire = m_mmio_wvalid && m_mmio_wready;
  wire w_win_end = (w_pair_reg == PAIRS[LPR-1:0] - 1'b1) || (w_left_reg == 10'd1);
  wire w_need = !w_win_valid_reg || (w_fire && w_win_end);
  wire w_more = w_left_reg > (w_fire ? 10'd1 : 10'd0);
  wire w_load_data = w_active_reg && !w_orphan_reg && !link_reset && w_need && (w_data_left_reg != 8'd0) &&
      mq_p_data_valid;
  wire w_load_flush = w_active_reg && !w_drop_reg && w_need && (w_data_left_reg == 8'd0) && w_more;
  wire w_drop_take = w_active_reg && !w_orphan_reg && !link_reset && w_drop_reg && (w_data_left_reg != 8'd0);
  wire [DATA_W-1:0] w_shifted = w_a_reg ? {mq_p_data[DATA_W-33:0], w_carry_reg} : mq_p_data;

  assign mq_p_data_ready = !rst && (w_load_data || w_drop_take);

  wire aw_pending = aw_valid_reg && !(m_mmio_awvalid && m_mmio_awready);
  wire w_pending = (w_left_reg != 10'd0) && !(w_left_reg == 10'd1 && w_fire);
  wire drop_pending = (w_data_left_reg != 8'd0) &&
      !(w_data_left_reg == 8'd1 && w_drop_take && mq_p_data_valid);
  // A table write leaves once its first beat is in and every earlier write
  // has finished, so that posted writes keep their order across the two
  // targets.
  assign mx_w_go = mx_w_pend_reg && mx_w_have_reg && wq_empty && !mx_busy;
  wire mx_w_wait = mx_w_pend_reg && !mx_w_go;
  wire w_finish = w_drop_reg ? (!drop_pending && !mx_w_wait) : (!aw_pending && !w_pending);

  reg [7:0] strb;
  integer h;
  always @* begin
    for (h = 0; h < 2; h = h + 1) begin : nibble
      reg [11:0] j;
      j = w_sidx_reg + h[11:0] - {11'd0, w_a_reg};
      if (w_sidx_reg + h[11:0] < {11'd0, w_a_reg} || j >= {1'b0, w_len_reg}) begin
        strb[4*h+:4] = 4'h0;
      end else if (j == 12'd0) begin
        strb[4*h+:4] = w_fbe_reg;
      end else if (j == {1'b0, w_len_reg} - 12'd1) begin
        strb[4*h+:4] = w_lbe_reg;
      end else begin
        strb[4*h+:4] = 4'hF;
      end
    end
    // a fence raised during the burst blanks its remaining beats
    if (if_fence[w_func_reg] || !w_win_valid_reg) strb = 8'h00;
  end

  // A beat offered and not taken keeps its strobe for AXI, so a fence or a
  // link reset that arrives while it waits blanks only the beats after it.
  reg       w_held_reg;
  reg [7:0] w_held_strb_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_held_reg <= 1'b0;
    end else begin
      w_held_reg <= m_mmio_wvalid && !m_mmio_wready;
    end
    w_held_strb_reg <= m_mmio_wstrb;
  end

  // An AW first registered in the first cycle of a link reset is never shown,
  // and its write is dropped there, because no transaction may start during
  // the reset. An AW already offered stays up until it is taken.
  reg  aw_held_reg;
  wire aw_lost = link_reset && aw_valid_reg && !aw_held_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_held_reg <= 1'b0;
    end else begin
      aw_held_reg <= m_mmio_awvalid && !m_mmio_awready;
    end
  end

  // A link reset lets a write already on AXI finish as an orphan. Its payload
  // source is reset with the link, so the beats it has not received go out
  // with no strobe.
  always @(posedge clk) begin
    if (rst) begin
      w_active_reg <= 1'b0;
      w_drop_reg <= 1'b0;
      w_orphan_reg <= 1'b0;
      w_win_valid_reg <= 1'b0;
      w_data_left_reg <= 8'd0;
      w_left_reg <= 10'd0;
      aw_valid_reg <= 1'b0;
    end else if (link_reset) begin
      if (m_mmio_awvalid && m_mmio_awready) aw_valid_reg <= 1'b0;
      if (w_fire) w_left_reg <= w_left_reg - 1'b1;
      if (w_load_flush) begin
        w_win_valid_reg <= 1'b1;
      end else if (w_fire && w_win_end) begin
        w_win_valid_reg <= 1'b0;
      end
      w_orphan_reg <= w_active_reg && !w_drop_reg && !w_finish && !aw_lost;
      if (w_drop_reg || w_finish || aw_lost) w_active_reg <= 1'b0;
      if (aw_lost) begin
        aw_valid_reg <= 1'b0;
        w_left_reg   <= 10'd0;
      end
    end else begin
      if (p_fire) begin
        w_active_reg <= 1'b1;
        w_drop_reg <= p_local;
        w_orphan_reg <= 1'b0;
        w_data_left_reg <= p_data_beats[LDW_CALC+7:LDW_CALC];
        w_left_reg <= p_local ? 10'd0 : p_beats[10:1];
        w_win_valid_reg <= 1'b0;
        aw_valid_reg <= !p_local;
      end else begin
        if (m_mmio_awvalid && m_mmio_awready) aw_valid_reg <= 1'b0;
        if (w_fire) w_left_reg <= w_left_reg - 1'b1;
        if (w_load_data || w_drop_take && mq_p_data_valid) begin
          w_data_left_reg <= w_data_left_reg - 1'b1;
        end
        if (w_load_data || w_load_flush) begin
          w_win_valid_reg <= 1'b1;
        end else if (w_fire && w_win_end) begin
          w_win_valid_reg <= 1'b0;
        end
        if (w_active_reg && w_finish) begin
          w_active_reg <= 1'b0;
          w_orphan_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (p_fire) begin
      w_func_reg <= mq_p_func;
      w_a_reg <= mq_p_addr[2];
      w_len_reg <= mq_p_len_dw;
      w_fbe_reg <= mq_p_fbe;
      w_lbe_reg <= mq_p_lbe;
      w_reqid_reg <= mq_p_reqid;
      w_tag_reg <= mq_p_tag;
      w_attr_reg <= mq_p_attr;
      w_tc_reg <= mq_p_tc;
      w_hdr_reg <= mq_p_hdr;
      w_sidx_reg <= 12'd0;
      w_pair_reg <= {LPR{1'b0}};
      w_carry_reg <= 32'd0;
      aw_addr_reg <= {mq_p_addr[31:2], 2'b00};
      aw_len_reg <= p_beats[8:1] - 8'd1;
      aw_user_reg <= mq_p_func;
    end else begin
      if (w_fire) begin
        w_sidx_reg <= w_sidx_reg + 12'd2;
        w_pair_reg <= w_win_end ? {LPR{1'b0}} : w_pair_reg + 1'b1;
      end
      if (w_load_data) begin
        w_win_reg   <= w_shifted;
        w_carry_reg <= mq_p_data[DATA_W-32+:32];
      end else if (w_load_flush) begin
        w_win_reg <= {{(DATA_W - 32) {1'b0}}, w_carry_reg};
      end
    end
  end

  // table write payload
  always @(posedge clk) begin
    if (flush) begin
      mx_w_pend_reg <= 1'b0;
      mx_w_have_reg <= 1'b0;
    end else if (p_fire) begin
      mx_w_pend_reg <= p_msix && !p_fenced;
      mx_w_have_reg <= 1'b0;
    end else begin
      if (mx_w_go) mx_w_pend_reg <= 1'b0;
      if (mx_w_pend_reg && w_drop_take && mq_p_data_valid) mx_w_have_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (mx_w_pend_reg && !mx_w_have_reg && w_drop_take && mq_p_data_valid) begin
      mx_w_data_reg <= mq_p_data[63:0];
    end
  end

  assign m_mmio_awid = 4'd0;
  assign m_mmio_awaddr = aw_addr_reg;
  assign m_mmio_awlen = aw_len_reg;
  assign m_mmio_awsize = 3'd3;
  assign m_mmio_awburst = 2'b01;
  assign m_mmio_awuser = {{(8 - FUNC_W) {1'b0}}, aw_user_reg};
  assign m_mmio_awvalid = !rst && aw_valid_reg && (aw_held_reg || !link_reset);
  assign m_mmio_wdata = w_win_reg[64*w_pair_reg+:64];
  assign m_mmio_wstrb = w_held_reg ? w_held_strb_reg : strb;
  assign m_mmio_wlast = (w_left_reg == 10'd1);
  assign m_mmio_wvalid = !rst && w_active_reg && !w_drop_reg && (w_win_valid_reg || w_orphan_reg) &&
      (w_left_reg != 10'd0);

  assign mx_w_pend = mx_w_pend_reg;
  assign mx_w_func = w_func_reg;
  assign mx_w_addr = aw_addr_reg[19:2];
  assign mx_w_len_dw = w_len_reg;
  assign mx_w_fbe = w_fbe_reg;
  assign mx_w_lbe = w_lbe_reg;
  assign mx_w_data = mx_w_data_reg;
  assign mx_w_reqid = w_reqid_reg;
  assign mx_w_tag = w_tag_reg;
  assign mx_w_attr = w_attr_reg;
  assign mx_w_tc = w_tc_reg;
  assign mx_w_hdr = w_hdr_reg;

  // --------------------------------------------------------------------------
  // Completion order
  // --------------------------------------------------------------------------
  // Writes finish in arrival order. A dropped write finishes as soon as every
  // earlier write has its B response. The B responses of writes left on AXI
  // by a link reset come first, and are counted off and discarded.
  reg [4:0] b_count_reg;
  reg [15:0] done_seq_reg;
  reg [CNT_W-1:0] b_owed_reg;
  reg [CNT_W-1:0] b_stale_reg;
  wire [FUNC_W:0] wq_head;
  wire wq_head_drop = wq_head[0];
  wire b_fire = m_mmio_bvalid && m_mmio_bready;
  wire [CNT_W-1:0] b_owed_next = b_owed_reg + {{(CNT_W - 1) {1'b0}}, p_axi} -
      {{(CNT_W - 1) {1'b0}}, b_fire};

  assign wq_pop = !wq_empty && (wq_head_drop || b_count_reg != 5'd0);
  assign b_stale = b_stale_reg != {CNT_W{1'b0}};

  spk_rx_stream_fifo #(
      .WIDTH(FUNC_W + 1),
      .DEPTH(WQ_N)
  ) u_write_queue (
      .clk      (clk),
      .rst      (flush),
      .push     (p_fire && !(p_msix && !p_fenced) || mx_w_go),
      .push_data(mx_w_go ? {w_func_reg, 1'b1} : {mq_p_func, p_fenced}),
      .pop      (wq_pop),
      .head     (wq_head),
      .empty    (wq_empty),
      .full     (wq_full)
  );

  always @(posedge clk) begin
    if (rst) begin
      b_count_reg  <= 5'd0;
      done_seq_reg <= 16'd0;
      b_owed_reg   <= {CNT_W{1'b0}};
      b_stale_reg  <= {CNT_W{1'b0}};
    end else if (link_reset) begin
      b_count_reg  <= 5'd0;
      done_seq_reg <= 16'd0;
      b_owed_reg   <= b_owed_next - {{(CNT_W - 1) {1'b0}}, aw_lost};
      b_stale_reg  <= b_owed_next - {{(CNT_W - 1) {1'b0}}, aw_lost};
    end else begin
      b_count_reg <= b_count_reg + {4'd0, b_fire && !b_stale} - {4'd0, wq_pop && !wq_head_drop};
      if (wq_pop) done_seq_reg <= done_seq_reg + 1'b1;
      b_owed_reg <= b_owed_next;
      if (b_fire && b_stale) b_stale_reg <= b_stale_reg - 1'b1;
    end
  end

  assign m_mmio_bready = !rst;
  assign wq_pop_func = wq_head[FUNC_W:1];
  assign p_done_seq = done_seq_reg;
  assign w_orphan = w_orphan_reg;
  assign w_func = w_func_reg;
  assign b_count = b_count_reg;

  // --------------------------------------------------------------------------
  // Error responses
  // --------------------------------------------------------------------------
  // Each write on AXI keeps its function and received header until its B
  // response, for the header log. The queue restarts with the link reset, and
  // the stale responses after it do not pop.
  /* verilator lint_off UNUSEDSIGNAL */
  wire aw_empty;
  wire aw_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign b_err = b_fire && !b_stale && m_mmio_bresp[1];

  spk_rx_stream_fifo #(
      .WIDTH(FUNC_W + 128),
      .DEPTH(WQ_N)
  ) u_aw_queue (
      .clk      (clk),
      .rst      (flush),
      .push     (p_axi),
      .push_data({mq_p_func, mq_p_hdr}),
      .pop      (b_fire && !b_stale),
      .head     ({b_err_func, b_err_hdr}),
      .empty    (aw_empty),
      .full     (aw_full)
  );

endmodule
