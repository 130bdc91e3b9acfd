// ============================================================================
// spk_mmio_read.v : MMIO read requests onto AXI4 AR
// ============================================================================
`include "spk_defs.vh"

module spk_mmio_read #(
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter RQ_N   = 8,
    parameter CQ_N   = 4
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // non-posted requests
    input  wire              mq_np_valid,
    output wire              mq_np_ready,
    input  wire [FUNC_W-1:0] mq_np_func,
    input  wire [      31:0] mq_np_addr,
    input  wire [      10:0] mq_np_len_dw,
    input  wire [       3:0] mq_np_fbe,
    // bit 0 of the last enables never sets the byte count
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       3:0] mq_np_lbe,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      15:0] mq_np_reqid,
    input  wire [       7:0] mq_np_tag,
    input  wire [       2:0] mq_np_attr,
    input  wire [       2:0] mq_np_tc,
    input  wire [     127:0] mq_np_hdr,
    input  wire [      15:0] mq_np_seq,
    input  wire              np_msix,
    input  wire [FUNC_N-1:0] if_fence,

    // write order and the MSI-X stage
    input  wire [      15:0] p_done_seq,
    input  wire              b_stale,
    input  wire              mx_free,
    output wire              np_fire,
    output wire              np_take,
    output wire              np_mx,
    output wire              np_order_ok,

    // AXI4 read address and the R handshake
    output wire [ 3:0] m_mmio_arid,
    output wire [31:0] m_mmio_araddr,
    output wire [ 7:0] m_mmio_arlen,
    output wire [ 2:0] m_mmio_arsize,
    output wire [ 1:0] m_mmio_arburst,
    output wire [ 7:0] m_mmio_aruser,
    output wire        m_mmio_arvalid,
    input  wire        m_mmio_arready,
    input  wire        m_mmio_rlast,
    input  wire        m_mmio_rvalid,
    input  wire        m_mmio_rready,

    // completion slots
    input  wire cq_pop,
    input  wire slot_unused,
    input  wire skip_slot,
    output wire slot_ok,
    output wire r_stale,

    // head of the read queue
    input  wire              rq_pop,
    output wire              rq_empty,
    output wire [FUNC_W-1:0] r_func,
    output wire [      31:0] r_addr,
    output wire [      10:0] r_len,
    output wire [       1:0] r_fb,
    output wire [      12:0] r_bytes,
    output wire [      15:0] r_reqid,
    output wire [       7:0] r_tag,
    output wire [       2:0] r_attr,
    output wire [       2:0] r_tc,
    output wire [      12:0] r_bytes_from_dw,
    output wire [     127:0] r_hdr,
    output wire [       9:0] r_beats,
    output wire              r_cut,

    // AR state for the checker
    output wire              ar_held,
    output wire [FUNC_W-1:0] ar_user
);

  localparam CNT_W = 6;
  localparam RQ_PW = $clog2(RQ_N);
  localparam RQ_CW = $clog2(RQ_N + 1);
  localparam RQ_W = FUNC_W + 32 + 11 + 2 + 13 + 16 + 8 + 3 + 3 + 13;

  wire flush = rst || link_reset;

  // --------------------------------------------------------------------------
  // AR issue
  // --------------------------------------------------------------------------
  // One burst per 64-byte block. The first starts at the DW address of the
  // request and the others at their block start.
  wire rq_full;
  reg ar_active_reg;
  reg [31:0] ar_addr_reg;
  reg [9:0] ar_left_reg;
  reg [FUNC_W-1:0] ar_user_reg;

  // A burst is issued only with a completion slot reserved for it, so every
  // R beat can be taken at once. A burst makes at most one completion,
  // because it stays inside its 64-byte block. After a link reset every burst
  // still on AXI holds a slot until its last beat, and the free count can be
  // one below zero while a burst that was already offered goes out.
  reg [CNT_W-1:0] slot_free_reg;
  reg ar_orphan_reg;
  reg [CNT_W-1:0] ar_out_reg;
  reg [CNT_W-1:0] r_stale_reg;
  reg [RQ_PW-1:0] rq_wr_ptr_reg;
  wire r_hs = m_mmio_rvalid && m_mmio_rready;
  wire r_end = r_hs && m_mmio_rlast;

  assign r_stale = r_stale_reg != {CNT_W{1'b0}};
  assign slot_ok = !slot_free_reg[CNT_W-1] && (slot_free_reg != {CNT_W{1'b0}});

  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] seq_diff = p_done_seq - mq_np_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  // reads also wait for the writes left on AXI by a link reset
  assign np_order_ok = !seq_diff[15] && !b_stale;

  // A read of a fenced function, or one whose bursts a fence has cut, holds
  // back the reads behind it until it closes. No R beat can then arrive while
  // it sits at the head of the read queue waiting to close without a beat.
  reg [RQ_CW-1:0] cut_count_reg;
  wire np_fenced = if_fence[mq_np_func];
  wire cut_clear = cut_count_reg == {RQ_CW{1'b0}};
  assign mq_np_ready = !flush && !ar_active_reg && !rq_full &&
      (np_fenced || (np_order_ok && (np_msix ? mx_free : cut_clear)));
  assign np_fire = mq_np_valid && mq_np_ready;
  assign np_take = np_fire && !np_fenced && !np_msix;
  assign np_mx = np_fire && !np_fenced && np_msix;
  wire np_queue = np_fire && !np_mx;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [11:0] np_dws = {1'b0, mq_np_len_dw} + {11'd0, mq_np_addr[2]};
  wire [11:0] np_beats = np_dws + 12'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [3:0] ar_room = 4'd8 - {1'b0, ar_addr_reg[5:3]};
  wire [9:0] ar_burst = (ar_left_reg > {6'd0, ar_room}) ? {6'd0, ar_room} : ar_left_reg;
  wire ar_fire = m_mmio_arvalid && m_mmio_arready;
  wire ar_keep = m_mmio_arvalid && !m_mmio_arready;
  reg ar_held_reg;
  reg [RQ_PW-1:0] ar_ptr_reg;
  wire ar_fenced = if_fence[ar_user_reg];
  wire ar_cut = ar_active_reg && ar_fenced && !ar_held_reg && !ar_orphan_reg && !link_reset;
  wire [CNT_W-1:0] ar_out_next = ar_out_reg + {{(CNT_W - 1) {1'b0}}, ar_fire} -
      {{(CNT_W - 1) {1'b0}}, r_end};

  // slot and burst counts
  always @(posedge clk) begin
    if (rst) begin
      slot_free_reg <= CQ_N[CNT_W-1:0];
      ar_out_reg    <= {CNT_W{1'b0}};
      r_stale_reg   <= {CNT_W{1'b0}};
    end else if (link_reset) begin
      slot_free_reg <= CQ_N[CNT_W-1:0] - ar_out_next;
      ar_out_reg    <= ar_out_next;
      r_stale_reg   <= ar_out_next + {{(CNT_W - 1) {1'b0}}, ar_keep};
    end else begin
      slot_free_reg <= slot_free_reg - {{(CNT_W - 1) {1'b0}}, ar_fire} -
          {{(CNT_W - 1) {1'b0}}, skip_slot} +
          {{(CNT_W - 1) {1'b0}}, cq_pop} + {{(CNT_W - 1) {1'b0}}, slot_unused} +
          {{(CNT_W - 1) {1'b0}}, r_end && r_stale};
      ar_out_reg <= ar_out_next;
      if (r_end && r_stale) r_stale_reg <= r_stale_reg - 1'b1;
    end
  end

  // A link reset keeps only a burst already offered on AR
  always @(posedge clk) begin
    if (rst) begin
      ar_active_reg <= 1'b0;
      ar_left_reg   <= 10'd0;
      ar_orphan_reg <= 1'b0;
    end else if (link_reset) begin
      ar_active_reg <= ar_keep;
      ar_left_reg   <= ar_burst;
      ar_orphan_reg <= ar_keep;
    end else if (np_take) begin
      ar_active_reg <= 1'b1;
      ar_left_reg   <= np_beats[10:1];
    end else if (ar_cut) begin
      ar_active_reg <= 1'b0;
    end else if (ar_fire) begin
      ar_left_reg <= ar_left_reg - ar_burst;
      ar_orphan_reg <= 1'b0;
      if (ar_left_reg == ar_burst) ar_active_reg <= 1'b0;
    end
  end

  // a burst offered before the fence still goes out
  always @(posedge clk) begin
    if (rst) ar_held_reg <= 1'b0;
    else ar_held_reg <= ar_keep;
  end

  always @(posedge clk) begin
    if (np_take) begin
      ar_addr_reg <= {mq_np_addr[31:2], 2'b00};
      ar_user_reg <= mq_np_func;
      ar_ptr_reg  <= rq_wr_ptr_reg;
    end else if (ar_fire) begin
      ar_addr_reg <= {ar_addr_reg[31:6] + 26'd1, 6'd0};
    end
  end

  assign m_mmio_arid = 4'd0;
  assign m_mmio_araddr = ar_addr_reg;
  assign m_mmio_arlen = ar_burst[7:0] - 8'd1;
  assign m_mmio_arsize = 3'd3;
  assign m_mmio_arburst = 2'b01;
  assign m_mmio_aruser = {{(8 - FUNC_W) {1'b0}}, ar_user_reg};
  // only a burst already offered stays on AR through a link reset
  assign m_mmio_arvalid = !rst && ar_active_reg &&
      (ar_held_reg || !link_reset && (ar_orphan_reg || (slot_ok && !ar_fenced)));
  assign ar_held = ar_held_reg;
  assign ar_user = ar_user_reg;

  // --------------------------------------------------------------------------
  // Outstanding requests
  // --------------------------------------------------------------------------
  // total byte count and first enabled byte of the request
  reg [ 1:0] fb;
  reg [ 1:0] lb;
  reg [12:0] np_bytes;
  always @* begin
    fb = mq_np_fbe[0] ? 2'd0 : mq_np_fbe[1] ? 2'd1 : mq_np_fbe[2] ? 2'd2 : mq_np_fbe[3] ? 2'd3 : 2'd0;
    if (mq_np_len_dw == 11'd1) begin
      lb = mq_np_fbe[3] ? 2'd3 : mq_np_fbe[2] ? 2'd2 : mq_np_fbe[1] ? 2'd1 : 2'd0;
      np_bytes = {11'd0, lb} - {11'd0, fb} + 13'd1;
    end else begin
      lb = mq_np_lbe[3] ? 2'd3 : mq_np_lbe[2] ? 2'd2 : mq_np_lbe[1] ? 2'd1 : 2'd0;
      np_bytes = {mq_np_len_dw, 2'b00} - {11'd0, fb} - 13'd3 + {11'd0, lb};
    end
  end

  // byte count plus the first byte offset, so a later completion's count
  // takes one subtraction
  wire [12:0] np_bytes_from_dw = np_bytes + {11'd0, fb};
  // --------------------------------------------------------------------------
  // Read queue
  // --------------------------------------------------------------------------
  // Show-ahead queue whose head entry is kept in its own register, loaded
  // with the entry that will be at the head in the next cycle. The completion
  // logic then starts at a flop instead of behind the queue read mux.
  wire [RQ_W-1:0] rq_push_data = {
    np_bytes_from_dw,
    mq_np_tc,
    mq_np_attr,
    mq_np_tag,
    mq_np_reqid,
    np_bytes,
    fb,
    mq_np_len_dw,
    mq_np_addr,
    mq_np_func
  };

  reg  [RQ_W-1:0] rq_mem_reg       [0:RQ_N-1];
  reg  [RQ_W-1:0] rq_head_reg;
  reg  [RQ_CW-1:0] rq_count_reg;
  reg  [RQ_PW-1:0] rq_put_ptr_reg;
  reg  [RQ_PW-1:0] rq_get_ptr_reg;

  wire rq_do_push = np_queue && (rq_count_reg != RQ_N[RQ_CW-1:0]);
  wire rq_do_pop = rq_pop && (rq_count_reg != {RQ_CW{1'b0}});
  wire [RQ_PW-1:0] rq_put_ptr_inc = (rq_put_ptr_reg == RQ_N[RQ_PW-1:0] - 1'b1) ? {RQ_PW{1'b0}} :
      rq_put_ptr_reg + 1'b1;
  wire [RQ_PW-1:0] rq_get_ptr_inc = (rq_get_ptr_reg == RQ_N[RQ_PW-1:0] - 1'b1) ? {RQ_PW{1'b0}} :
      rq_get_ptr_reg + 1'b1;

  // Head candidates for a pop and for no pop. Where the queue is left empty
  // the head is not looked at, so the push data is loaded whether or not a
  // push comes, which keeps the push decision off the select.
  wire [RQ_W-1:0] rq_head_after_pop = (rq_put_ptr_reg == rq_get_ptr_inc) ?
      rq_push_data : rq_mem_reg[rq_get_ptr_inc];
  wire [RQ_W-1:0] rq_head_kept = (rq_count_reg == {RQ_CW{1'b0}}) ? rq_push_data : rq_head_reg;

  always @(posedge clk) begin
    if (flush) begin
      rq_count_reg   <= {RQ_CW{1'b0}};
      rq_put_ptr_reg <= {RQ_PW{1'b0}};
      rq_get_ptr_reg <= {RQ_PW{1'b0}};
    end else begin
      if (rq_do_push && !rq_do_pop) rq_count_reg <= rq_count_reg + 1'b1;
      else if (!rq_do_push && rq_do_pop) rq_count_reg <= rq_count_reg - 1'b1;
      if (rq_do_push) rq_put_ptr_reg <= rq_put_ptr_inc;
      if (rq_do_pop) rq_get_ptr_reg <= rq_get_ptr_inc;
    end
    if (rq_do_push) rq_mem_reg[rq_put_ptr_reg] <= rq_push_data;
    rq_head_reg <= rq_do_pop ? rq_head_after_pop : rq_head_kept;
  end

  wire [RQ_W-1:0] rq_head = rq_head_reg;

  assign rq_empty = rq_count_reg == {RQ_CW{1'b0}};
  assign rq_full  = rq_count_reg == RQ_N[RQ_CW-1:0];

  assign r_func = rq_head[0+:FUNC_W];
  assign r_addr = rq_head[FUNC_W+:32];
  assign r_len = rq_head[FUNC_W+32+:11];
  assign r_fb = rq_head[FUNC_W+43+:2];
  assign r_bytes = rq_head[FUNC_W+45+:13];
  assign r_reqid = rq_head[FUNC_W+58+:16];
  assign r_tag = rq_head[FUNC_W+74+:8];
  assign r_attr = rq_head[FUNC_W+82+:3];
  assign r_tc = rq_head[FUNC_W+85+:3];
  assign r_bytes_from_dw = rq_head[FUNC_W+88+:13];

  // Headers for the error log sit beside the queue, outside its head
  // register, because only the error event reads them.
  reg [127:0] rq_hdr_mem_reg[0:RQ_N-1];

  always @(posedge clk) begin
    if (rq_do_push) rq_hdr_mem_reg[rq_put_ptr_reg] <= mq_np_hdr;
  end

  assign r_hdr = rq_hdr_mem_reg[rq_get_ptr_reg];

  // --------------------------------------------------------------------------
  // Beats owed per request
  // --------------------------------------------------------------------------
  // A fence cuts the request on AR down to the bursts already issued. A read
  // of a fenced function issues none.
  reg [RQ_PW-1:0] rq_rd_ptr_reg;
  reg [RQ_N-1:0] rq_cut_reg;
  reg [9:0] rq_beats_reg[0:RQ_N-1];

  // The head entry is also kept in registers, each loaded with the value its
  // entry will hold in the next cycle.
  reg  [      9:0] head_beats_reg;
  reg              head_cut_reg;
  wire [RQ_PW-1:0] rq_rd_ptr_inc = (rq_rd_ptr_reg == RQ_N[RQ_PW-1:0] - 1'b1) ? {RQ_PW{1'b0}} :
      rq_rd_ptr_reg + 1'b1;
  wire [      9:0] np_beats_entry = np_fenced ? 10'd0 : np_beats[10:1];

  function [10:0] entry_next(input [RQ_PW-1:0] index, input [9:0] beats, input cut,
                             input queue, input [RQ_PW-1:0] queue_index, input queue_cut,
                             input [9:0] queue_beats, input cut_now,
                             input [RQ_PW-1:0] cut_index, input [9:0] cut_beats);
    begin
      if (queue) begin
        entry_next = (queue_index == index) ? {queue_cut, queue_beats} : {cut, beats};
      end else if (cut_now && cut_index == index) begin
        entry_next = {1'b1, beats - cut_beats};
      end else begin
        entry_next = {cut, beats};
      end
    end
  endfunction

  wire [10:0] head_stay = entry_next(
      rq_rd_ptr_reg, rq_beats_reg[rq_rd_ptr_reg], rq_cut_reg[rq_rd_ptr_reg], np_queue,
      rq_wr_ptr_reg, np_fenced, np_beats_entry, ar_cut, ar_ptr_reg, ar_left_reg
  );
  wire [10:0] head_pop = entry_next(
      rq_rd_ptr_inc, rq_beats_reg[rq_rd_ptr_inc], rq_cut_reg[rq_rd_ptr_inc], np_queue,
      rq_wr_ptr_reg, np_fenced, np_beats_entry, ar_cut, ar_ptr_reg, ar_left_reg
  );

  always @(posedge clk) begin
    if (flush) begin
      {head_cut_reg, head_beats_reg} <= {rq_cut_reg[0], rq_beats_reg[0]};
    end else begin
      {head_cut_reg, head_beats_reg} <= rq_pop ? head_pop : head_stay;
    end
  end

  assign r_beats = head_beats_reg;
  assign r_cut = head_cut_reg;

  always @(posedge clk) begin
    if (flush) begin
      rq_wr_ptr_reg <= {RQ_PW{1'b0}};
      rq_rd_ptr_reg <= {RQ_PW{1'b0}};
    end else begin
      if (np_queue) begin
        rq_wr_ptr_reg <= (rq_wr_ptr_reg == RQ_N[RQ_PW-1:0] - 1'b1) ? {RQ_PW{1'b0}} :
            rq_wr_ptr_reg + 1'b1;
      end
      if (rq_pop) begin
        rq_rd_ptr_reg <= (rq_rd_ptr_reg == RQ_N[RQ_PW-1:0] - 1'b1) ? {RQ_PW{1'b0}} :
            rq_rd_ptr_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (np_queue) begin
      rq_cut_reg[rq_wr_ptr_reg]   <= np_fenced;
      rq_beats_reg[rq_wr_ptr_reg] <= np_fenced ? 10'd0 : np_beats[10:1];
    end else if (ar_cut) begin
      rq_cut_reg[ar_ptr_reg]   <= 1'b1;
      rq_beats_reg[ar_ptr_reg] <= rq_beats_reg[ar_ptr_reg] - ar_left_reg;
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      cut_count_reg <= {RQ_CW{1'b0}};
    end else begin
      cut_count_reg <= cut_count_reg + {{(RQ_CW - 1) {1'b0}}, np_queue && np_fenced || ar_cut} -
          {{(RQ_CW - 1) {1'b0}}, rq_pop && r_cut};
    end
  end

endmodule
