// ============================================================================
// spk_dma_wr.v : DMA write bursts to MWr requests
// ============================================================================
`include "spk_defs.vh"

module spk_dma_wr #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // AXI AW, W and B channels
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_awid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_awaddr,
    input  wire [                7:0] s_dma_awlen,
    input  wire [                2:0] s_dma_awsize,
    input  wire [                1:0] s_dma_awburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_awuser,
    input  wire                       s_dma_awvalid,
    output wire                       s_dma_awready,
    input  wire [         DATA_W-1:0] s_dma_wdata,
    input  wire                       s_dma_wvalid,
    output wire                       s_dma_wready,
    output wire [  `SPK_AXI_ID_W-1:0] s_dma_bid,
    output wire [                1:0] s_dma_bresp,
    output wire                       s_dma_bvalid,
    input  wire                       s_dma_bready,

    // configuration and interface state
    input wire [                 7:0] cfg_bus,
    input wire [          FUNC_N-1:0] cfg_bm_en,
    input wire [        3*FUNC_N-1:0] cfg_mps,
    input wire [`SPK_IF_W*FUNC_N-1:0] if_state,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_dma_block,

    // posted transmit queue
    output wire              dma_p_tx_valid,
    input  wire              dma_p_tx_ready,
    output wire [FUNC_W-1:0] dma_p_tx_func,
    output wire [     127:0] dma_p_tx_hdr,
    output wire              dma_p_tx_h4,
    output wire [      10:0] dma_p_tx_len_dw,
    output wire [DATA_W-1:0] dma_p_tx_data,
    output wire              dma_p_tx_data_valid,
    input  wire              dma_p_tx_data_ready,
    output wire              dma_p_tx_data_last,

    output wire              b_done_valid,
    output wire [FUNC_W-1:0] b_done_func
);

  localparam BYTES = DATA_W / 8;
  localparam ROW_SHIFT = $clog2(BYTES);
  localparam [2:0] FULL_SIZE = ROW_SHIFT[2:0];
  localparam MIN_BEATS_N = 128 / BYTES;
  localparam [8:0] MIN_BEATS = MIN_BEATS_N[8:0];
  localparam ID_W = `SPK_AXI_ID_W;
  localparam B_N = 4;
  localparam B_W = $clog2(B_N);
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  // --------------------------------------------------------------------------
  // Acceptance checks
  // --------------------------------------------------------------------------
  wire [FUNC_W-1:0] aw_func = s_dma_awuser[FUNC_W-1:0];
  wire [`SPK_IF_W-1:0] aw_state = if_state[`SPK_IF_W*aw_func+:`SPK_IF_W];
  wire aw_refused = link_reset || !cfg_bm_en[aw_func] || if_dma_block[aw_func] ||
      if_fence[aw_func] || (aw_state == `SPK_IF_LOCKED) || (aw_state == `SPK_IF_ERROR);
  wire aw_bad = (s_dma_awsize != FULL_SIZE) || (s_dma_awburst != 2'b01) ||
      (s_dma_awaddr[ROW_SHIFT-1:0] != 0) || (s_dma_awuser[`SPK_AXI_USER_W-1:FUNC_W] != 0);

  // payload size code: 0 = 128 bytes, 1 = 256
  wire aw_chunk = (cfg_mps[3*aw_func+:3] != 3'd0);

  // --------------------------------------------------------------------------
  // AW queue
  // --------------------------------------------------------------------------
  reg [ID_W-1:0] q_id_reg[0:1];
  reg [FUNC_W-1:0] q_func_reg[0:1];
  reg [63:0] q_addr_reg[0:1];
  reg [8:0] q_beats_reg[0:1];
  reg q_err_reg[0:1];
  reg q_chunk_reg[0:1];
  reg q_wr_reg;
  reg q_rd_reg;
  reg [1:0] q_count_reg;

  wire q_push = s_dma_awvalid && s_dma_awready;
  wire q_pop;

  // The AXI outputs are gated by rst directly, because the registers behind
  // them clear only at the first edge of the reset.
  assign s_dma_awready = (q_count_reg != 2'd2) && !rst;

  integer q;

  always @(posedge clk) begin
    if (rst) begin
      q_wr_reg    <= 1'b0;
      q_rd_reg    <= 1'b0;
      q_count_reg <= 2'd0;
      for (q = 0; q < 2; q = q + 1) begin
        q_func_reg[q]  <= {FUNC_W{1'b0}};
        q_beats_reg[q] <= 9'd0;
        q_err_reg[q]   <= 1'b0;
        q_chunk_reg[q] <= 1'b0;
      end
    end else begin
      if (q_push) begin
        q_wr_reg <= !q_wr_reg;
      end
      if (q_pop) begin
        q_rd_reg <= !q_rd_reg;
      end
      q_count_reg <= q_count_reg + {1'b0, q_push} - {1'b0, q_pop};
    end
    if (!rst && q_push) begin
      q_id_reg[q_wr_reg]    <= s_dma_awid;
      q_func_reg[q_wr_reg]  <= aw_func;
      q_addr_reg[q_wr_reg]  <= s_dma_awaddr;
      q_beats_reg[q_wr_reg] <= {1'b0, s_dma_awlen} + 9'd1;
      q_err_reg[q_wr_reg]   <= aw_refused || aw_bad;
      q_chunk_reg[q_wr_reg] <= aw_chunk;
    end
    // bursts already accepted take their W beats and end with SLVERR
    if (!rst && link_reset) begin
      for (q = 0; q < 2; q = q + 1) begin
        q_err_reg[q] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst split
  // --------------------------------------------------------------------------
  reg               cur_valid_reg;
  reg  [  ID_W-1:0] cur_id_reg;
  reg  [FUNC_W-1:0] cur_func_reg;
  reg  [      63:0] cur_addr_reg;
  reg  [       8:0] cur_left_reg;
  reg               cur_err_reg;
  reg               cur_chunk_reg;
  reg               cur_fail_reg;
  reg  [       8:0] tlp_left_reg;
  reg               tlp_drop_reg;

  reg  [       1:0] o_count_reg;
  wire              o_room = (o_count_reg != 2'd2);
  wire              w_fire = s_dma_wvalid && s_dma_wready;

  wire [       8:0] chunk_beats = MIN_BEATS << cur_chunk_reg;
  wire [       8:0] beat_index = {{ROW_SHIFT{1'b0}}, cur_addr_reg[8:ROW_SHIFT]};
  wire [       8:0] to_boundary = chunk_beats - (beat_index & (chunk_beats - 9'd1));
  wire [       8:0] tlp_beats = (cur_left_reg <= to_boundary) ? cur_left_reg : to_boundary;
  wire              tlp_first = (tlp_left_reg == 9'd0);
  wire              tlp_drop = link_reset ||
      (tlp_first ? (cur_err_reg || if_fence[cur_func_reg]) : tlp_drop_reg);
  wire              tlp_end = tlp_first ? (tlp_beats == 9'd1) : (tlp_left_reg == 9'd1);
  wire              burst_end = (cur_left_reg == 9'd1);
  wire              burst_fail = cur_fail_reg || tlp_drop;

  // The carry into each address bit is found by an OR prefix of log2 depth,
  // because a ripple through the 58 upper bits does not fit the cycle.
  function automatic [63:0] next_beat_addr(input [63:0] addr);
    reg [63-ROW_SHIFT:0] upper;
    reg [63-ROW_SHIFT:0] zero_below;
    integer k;
    begin
      upper = addr[63:ROW_SHIFT];
      zero_below = ~upper << 1;
      for (k = 1; k < 64 - ROW_SHIFT; k = k * 2) begin
        zero_below = zero_below | (zero_below << k);
      end
      next_beat_addr = {upper ^ ~zero_below, addr[ROW_SHIFT-1:0]};
    end
  endfunction

  assign s_dma_wready = cur_valid_reg && o_room && !rst;
  assign q_pop = (q_count_reg != 2'd0) && (!cur_valid_reg || (w_fire && burst_end));

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
    end else if (q_pop) begin
      cur_valid_reg <= 1'b1;
    end else if (w_fire && burst_end) begin
      cur_valid_reg <= 1'b0;
    end

    if (rst) begin
      cur_func_reg  <= {FUNC_W{1'b0}};
      cur_left_reg  <= 9'd0;
      cur_err_reg   <= 1'b0;
      cur_chunk_reg <= 1'b0;
      cur_fail_reg  <= 1'b0;
      tlp_left_reg  <= 9'd0;
      tlp_drop_reg  <= 1'b0;
    end else if (q_pop) begin
      cur_id_reg    <= q_id_reg[q_rd_reg];
      cur_func_reg  <= q_func_reg[q_rd_reg];
      cur_addr_reg  <= q_addr_reg[q_rd_reg];
      cur_left_reg  <= q_beats_reg[q_rd_reg];
      cur_err_reg   <= q_err_reg[q_rd_reg] || link_reset;
      cur_chunk_reg <= q_chunk_reg[q_rd_reg];
      cur_fail_reg  <= 1'b0;
      tlp_left_reg  <= 9'd0;
    end else if (w_fire) begin
      cur_addr_reg <= next_beat_addr(cur_addr_reg);
      cur_left_reg <= cur_left_reg - 1'b1;
      cur_err_reg  <= cur_err_reg || link_reset;
      cur_fail_reg <= burst_fail;
      tlp_left_reg <= (tlp_first ? tlp_beats : tlp_left_reg) - 1'b1;
      tlp_drop_reg <= tlp_drop;
    end else if (link_reset) begin
      cur_err_reg  <= 1'b1;
      cur_fail_reg <= 1'b1;
      tlp_drop_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // MWr header
  // --------------------------------------------------------------------------
  wire [  9:0] tlp_dw = {tlp_beats[11-ROW_SHIFT:0], {(ROW_SHIFT - 2) {1'b0}}};
  wire         mwr_h4;
  wire [127:0] mwr_hdr;
  wire [  7:0] mwr_func = {{(8 - FUNC_W) {1'b0}}, cur_func_reg};

  spk_dma_hdr u_hdr (
      .write (1'b1),
      .addr  (cur_addr_reg[63:2]),
      .len_dw(tlp_dw),
      .bus   (cfg_bus),
      .func  (mwr_func),
      .tag   (8'd0),
      .h4    (mwr_h4),
      .hdr   (mwr_hdr)
  );

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  // One entry per W beat. A dropped beat leaves without a handshake, and the
  // entry that ends a burst pushes its B response. A link reset empties the
  // transmit queue, so every beat still held here is dropped then.
  reg [DATA_W-1:0] o_data_reg[0:1];
  reg o_head_reg[0:1];
  reg [127:0] o_hdr_reg[0:1];
  reg o_h4_reg[0:1];
  reg [10:0] o_len_reg[0:1];
  reg o_end_reg[0:1];
  reg o_drop_reg[0:1];
  reg o_burst_end_reg[0:1];
  reg [ID_W-1:0] o_id_reg[0:1];
  reg [1:0] o_resp_reg[0:1];
  reg [FUNC_W-1:0] o_func_reg[0:1];
  reg o_wr_reg;
  reg o_rd_reg;
  reg hdr_sent_reg;
  reg data_sent_reg;

  reg [B_W:0] b_count_reg;
  wire b_room = (b_count_reg != B_N);

  wire head_drop = o_drop_reg[o_rd_reg];
  wire head_hdr = o_head_reg[o_rd_reg] && !hdr_sent_reg;
  wire hdr_fire = dma_p_tx_valid && dma_p_tx_ready;
  wire data_fire = dma_p_tx_data_valid && dma_p_tx_data_ready;
  wire              o_pop = (o_count_reg != 2'd0) && (!o_burst_end_reg[o_rd_reg] || b_room) &&
      (head_drop || ((!head_hdr || hdr_fire) && (data_sent_reg || data_fire)));
  wire b_push = o_pop && o_burst_end_reg[o_rd_reg];

  always @(posedge clk) begin
    if (rst) begin
      o_wr_reg      <= 1'b0;
      o_rd_reg      <= 1'b0;
      o_count_reg   <= 2'd0;
      hdr_sent_reg  <= 1'b0;
      data_sent_reg <= 1'b0;
      for (q = 0; q < 2; q = q + 1) begin
        o_head_reg[q]      <= 1'b0;
        o_end_reg[q]       <= 1'b0;
        o_drop_reg[q]      <= 1'b0;
        o_burst_end_reg[q] <= 1'b0;
        o_resp_reg[q]      <= RESP_OKAY;
        o_func_reg[q]      <= {FUNC_W{1'b0}};
      end
    end else begin
      if (w_fire) begin
        o_wr_reg <= !o_wr_reg;
      end
      if (o_pop) begin
        o_rd_reg <= !o_rd_reg;
      end
      o_count_reg <= o_count_reg + {1'b0, w_fire} - {1'b0, o_pop};
      if (o_pop || link_reset) begin
        hdr_sent_reg  <= 1'b0;
        data_sent_reg <= 1'b0;
      end else begin
        if (hdr_fire) begin
          hdr_sent_reg <= 1'b1;
        end
        if (data_fire) begin
          data_sent_reg <= 1'b1;
        end
      end
    end
    if (!rst && w_fire) begin
      o_data_reg[o_wr_reg]      <= s_dma_wdata;
      o_head_reg[o_wr_reg]      <= tlp_first;
      o_hdr_reg[o_wr_reg]       <= mwr_hdr;
      o_h4_reg[o_wr_reg]        <= mwr_h4;
      o_len_reg[o_wr_reg]       <= {1'b0, tlp_dw};
      o_end_reg[o_wr_reg]       <= tlp_end;
      o_drop_reg[o_wr_reg]      <= tlp_drop;
      o_burst_end_reg[o_wr_reg] <= burst_end;
      o_id_reg[o_wr_reg]        <= cur_id_reg;
      o_resp_reg[o_wr_reg]      <= (cur_err_reg || burst_fail) ? RESP_SLVERR : RESP_OKAY;
      o_func_reg[o_wr_reg]      <= cur_func_reg;
    end
    if (!rst && link_reset) begin
      for (q = 0; q < 2; q = q + 1) begin
        o_drop_reg[q] <= 1'b1;
        o_resp_reg[q] <= RESP_SLVERR;
      end
    end
  end

  assign dma_p_tx_valid      = (o_count_reg != 2'd0) && !head_drop && head_hdr;
  assign dma_p_tx_func       = o_func_reg[o_rd_reg];
  assign dma_p_tx_hdr        = o_hdr_reg[o_rd_reg];
  assign dma_p_tx_h4         = o_h4_reg[o_rd_reg];
  assign dma_p_tx_len_dw     = o_len_reg[o_rd_reg];
  assign dma_p_tx_data       = o_data_reg[o_rd_reg];
  assign dma_p_tx_data_valid = (o_count_reg != 2'd0) && !head_drop && !data_sent_reg;
  assign dma_p_tx_data_last  = o_end_reg[o_rd_reg];

  // --------------------------------------------------------------------------
  // B queue
  // --------------------------------------------------------------------------
  reg  [  ID_W-1:0] b_id_reg                             [0:B_N-1];
  reg  [       1:0] b_resp_reg                           [0:B_N-1];
  reg  [FUNC_W-1:0] b_func_reg                           [0:B_N-1];
  reg  [   B_W-1:0] b_wr_reg;
  reg  [   B_W-1:0] b_rd_reg;

  wire              b_pop = s_dma_bvalid && s_dma_bready;

  always @(posedge clk) begin
    if (rst) begin
      b_wr_reg    <= {B_W{1'b0}};
      b_rd_reg    <= {B_W{1'b0}};
      b_count_reg <= {(B_W + 1) {1'b0}};
      for (q = 0; q < B_N; q = q + 1) begin
        b_resp_reg[q] <= RESP_OKAY;
        b_func_reg[q] <= {FUNC_W{1'b0}};
      end
    end else begin
      if (b_push) begin
        b_wr_reg <= b_wr_reg + 1'b1;
      end
      if (b_pop) begin
        b_rd_reg <= b_rd_reg + 1'b1;
      end
      b_count_reg <= b_count_reg + {{B_W{1'b0}}, b_push} - {{B_W{1'b0}}, b_pop};
    end
    if (!rst && b_push) begin
      b_id_reg[b_wr_reg]   <= o_id_reg[o_rd_reg];
      b_resp_reg[b_wr_reg] <= o_resp_reg[o_rd_reg];
      b_func_reg[b_wr_reg] <= o_func_reg[o_rd_reg];
    end
  end

  assign s_dma_bvalid = (b_count_reg != 0) && !rst;
  assign s_dma_bid    = b_id_reg[b_rd_reg];
  assign s_dma_bresp  = b_resp_reg[b_rd_reg];
  assign b_done_valid = b_pop;
  assign b_done_func  = b_func_reg[b_rd_reg];

endmodule
