// ============================================================================
// spk_dma_rd_req.v : DMA read bursts to MRd requests
// ============================================================================
`include "spk_defs.vh"

module spk_dma_rd_req #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter TAG_W    = `SPK_TAG_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // AXI AR channel
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_arid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_araddr,
    input  wire [                7:0] s_dma_arlen,
    input  wire [                2:0] s_dma_arsize,
    input  wire [                1:0] s_dma_arburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_aruser,
    input  wire                       s_dma_arvalid,
    output wire                       s_dma_arready,

    // configuration and interface state
    input wire [                 7:0] cfg_bus,
    input wire [          FUNC_N-1:0] cfg_bm_en,
    input wire [        3*FUNC_N-1:0] cfg_mrrs,
    input wire [`SPK_IF_W*FUNC_N-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_dma_block,

    // tag allocation
    input  wire                     free_valid,
    input  wire [        TAG_W-1:0] free_tag,
    output wire                     alloc_valid,
    output wire [        TAG_W-1:0] alloc_tag,
    output wire [`SPK_AXI_ID_W-1:0] alloc_id,
    output wire [       FUNC_W-1:0] alloc_func,
    output wire                     alloc_prot_valid,
    output wire [     STREAM_W-1:0] alloc_prot_stream,
    output wire [              6:0] alloc_addr,
    output wire [              8:0] alloc_beats,
    output wire                     alloc_last,
    output wire                     alloc_fail,

    // non-posted transmit queue
    output wire              dma_np_tx_valid,
    input  wire              dma_np_tx_ready,
    output wire [FUNC_W-1:0] dma_np_tx_func,
    output wire [     127:0] dma_np_tx_hdr,
    output wire              dma_np_tx_h4
);

  localparam BYTES = DATA_W / 8;
  localparam ROW_SHIFT = $clog2(BYTES);
  localparam [2:0] FULL_SIZE = ROW_SHIFT[2:0];
  localparam MIN_BEATS_N = 128 / BYTES;
  localparam [8:0] MIN_BEATS = MIN_BEATS_N[8:0];
  localparam ID_W = `SPK_AXI_ID_W;
  localparam Q_N = 2;

  // --------------------------------------------------------------------------
  // Acceptance checks
  // --------------------------------------------------------------------------
  wire [FUNC_W-1:0] ar_func = s_dma_aruser[FUNC_W-1:0];
  wire [`SPK_IF_W-1:0] ar_state = if_state[`SPK_IF_W*ar_func+:`SPK_IF_W];
  wire [2:0] ar_mrrs = cfg_mrrs[3*ar_func+:3];
  wire ar_refused = link_reset || !cfg_bm_en[ar_func] || if_dma_block[ar_func] ||
      if_fence[ar_func] || (ar_state == `SPK_IF_LOCKED) || (ar_state == `SPK_IF_ERROR);
  wire ar_bad = (s_dma_arsize != FULL_SIZE) || (s_dma_arburst != 2'b01) ||
      (s_dma_araddr[ROW_SHIFT-1:0] != 0) || (s_dma_aruser[`SPK_AXI_USER_W-1:FUNC_W] != 0);

  // request size code: 0 = 128 bytes, 1 = 256, 2 = 512
  wire [1:0] ar_chunk = (ar_mrrs >= 3'd2) ? 2'd2 : ar_mrrs[1:0];

  // --------------------------------------------------------------------------
  // AR queue
  // --------------------------------------------------------------------------
  reg [ID_W-1:0] q_id_reg[0:Q_N-1];
  reg [FUNC_W-1:0] q_func_reg[0:Q_N-1];
  reg [63:0] q_addr_reg[0:Q_N-1];
  reg [8:0] q_beats_reg[0:Q_N-1];
  reg q_err_reg[0:Q_N-1];
  reg [1:0] q_chunk_reg[0:Q_N-1];
  reg q_wr_reg;
  reg q_rd_reg;
  reg [1:0] q_count_reg;

  wire q_push = s_dma_arvalid && s_dma_arready;
  wire q_pop;

  // gated by rst directly, as the count clears only at the first reset edge
  assign s_dma_arready = (q_count_reg != Q_N) && !rst;

  integer q;

  always @(posedge clk) begin
    if (rst) begin
      q_wr_reg    <= 1'b0;
      q_rd_reg    <= 1'b0;
      q_count_reg <= 2'd0;
      for (q = 0; q < Q_N; q = q + 1) begin
        q_func_reg[q]  <= {FUNC_W{1'b0}};
        q_beats_reg[q] <= 9'd0;
        q_err_reg[q]   <= 1'b0;
        q_chunk_reg[q] <= 2'd0;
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
      q_id_reg[q_wr_reg]    <= s_dma_arid;
      q_func_reg[q_wr_reg]  <= ar_func;
      q_addr_reg[q_wr_reg]  <= s_dma_araddr;
      q_beats_reg[q_wr_reg] <= {1'b0, s_dma_arlen} + 9'd1;
      q_err_reg[q_wr_reg]   <= ar_refused || ar_bad;
      q_chunk_reg[q_wr_reg] <= ar_chunk;
    end
    // bursts already accepted end with SLVERR after a link reset
    if (!rst && link_reset) begin
      for (q = 0; q < Q_N; q = q + 1) begin
        q_err_reg[q] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst split
  // --------------------------------------------------------------------------
  reg cur_valid_reg;
  reg [ID_W-1:0] cur_id_reg;
  reg [FUNC_W-1:0] cur_func_reg;
  reg [63:0] cur_addr_reg;
  reg [8:0] cur_left_reg;
  reg cur_err_reg;
  reg [1:0] cur_chunk_reg;

  // beats from the address to the next request boundary
  wire [8:0] chunk_beats = MIN_BEATS << cur_chunk_reg;
  wire [8:0] beat_index = {{ROW_SHIFT{1'b0}}, cur_addr_reg[8:ROW_SHIFT]};
  wire [8:0] to_boundary = chunk_beats - (beat_index & (chunk_beats - 9'd1));
  wire seg_err = cur_err_reg || link_reset || if_fence[cur_func_reg];
  wire [8:0] seg_beats = (seg_err || (cur_left_reg <= to_boundary)) ? cur_left_reg : to_boundary;
  wire seg_last = (seg_beats == cur_left_reg);

  // The segment is added to the low 16 address bits, and a carry out of them
  // takes the upper bits incremented by an OR prefix of log2 depth.
  function automatic [47:0] increment(input [47:0] value);
    reg [47:0] zero_below;
    integer k;
    begin
      zero_below = ~value << 1;
      for (k = 1; k < 48; k = k * 2) begin
        zero_below = zero_below | (zero_below << k);
      end
      increment = value ^ ~zero_below;
    end
  endfunction

  wire [16:0] seg_low = {1'b0, cur_addr_reg[15:0]} + ({8'd0, seg_beats} << ROW_SHIFT);
  wire [47:0] seg_high = seg_low[16] ? increment(cur_addr_reg[63:16]) : cur_addr_reg[63:16];

  reg [1:0] np_count_reg;
  wire np_room = (np_count_reg != 2'd2);
  wire issue = cur_valid_reg && free_valid && (seg_err || np_room);

  assign q_pop = (q_count_reg != 0) && (!cur_valid_reg || (issue && seg_last));

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
    end else if (q_pop) begin
      cur_valid_reg <= 1'b1;
    end else if (issue && seg_last) begin
      cur_valid_reg <= 1'b0;
    end

    if (rst) begin
      cur_func_reg  <= {FUNC_W{1'b0}};
      cur_left_reg  <= 9'd0;
      cur_err_reg   <= 1'b0;
      cur_chunk_reg <= 2'd0;
    end else if (q_pop) begin
      cur_id_reg    <= q_id_reg[q_rd_reg];
      cur_func_reg  <= q_func_reg[q_rd_reg];
      cur_addr_reg  <= q_addr_reg[q_rd_reg];
      cur_left_reg  <= q_beats_reg[q_rd_reg];
      cur_err_reg   <= q_err_reg[q_rd_reg] || link_reset;
      cur_chunk_reg <= q_chunk_reg[q_rd_reg];
    end else begin
      if (issue) begin
        cur_addr_reg <= {seg_high, seg_low[15:0]};
        cur_left_reg <= cur_left_reg - seg_beats;
      end
      if (link_reset) begin
        cur_err_reg <= 1'b1;
      end
    end
  end

  assign alloc_valid       = issue;
  assign alloc_tag         = free_tag;
  assign alloc_id          = cur_id_reg;
  assign alloc_func        = cur_func_reg;
  assign alloc_prot_valid  = if_bound[cur_func_reg];
  assign alloc_prot_stream = if_stream[STREAM_W*cur_func_reg+:STREAM_W];
  assign alloc_addr        = cur_addr_reg[6:0];
  assign alloc_beats       = seg_beats;
  assign alloc_last        = seg_last;
  assign alloc_fail        = seg_err;

  // --------------------------------------------------------------------------
  // MRd header
  // --------------------------------------------------------------------------
  wire [  9:0] seg_dw = {seg_beats[11-ROW_SHIFT:0], {(ROW_SHIFT - 2) {1'b0}}};
  wire         mrd_h4;
  wire [127:0] mrd_hdr;
  wire [  7:0] mrd_func = {{(8 - FUNC_W) {1'b0}}, cur_func_reg};
  wire [  7:0] mrd_tag = {{(8 - TAG_W) {1'b0}}, free_tag};

  spk_dma_hdr u_hdr (
      .write (1'b0),
      .addr  (cur_addr_reg[63:2]),
      .len_dw(seg_dw),
      .bus   (cfg_bus),
      .func  (mrd_func),
      .tag   (mrd_tag),
      .h4    (mrd_h4),
      .hdr   (mrd_hdr)
  );

  // --------------------------------------------------------------------------
  // Non-posted output queue
  // --------------------------------------------------------------------------
  reg  [     127:0] np_hdr_reg                                  [0:1];
  reg               np_h4_reg                                   [0:1];
  reg  [FUNC_W-1:0] np_func_reg                                 [0:1];
  reg               np_wr_reg;
  reg               np_rd_reg;

  wire              np_push = issue && !seg_err;
  wire              np_pop = dma_np_tx_valid && dma_np_tx_ready;

  // A link reset drops the queued MRds, and the tag table fails their tags.
  always @(posedge clk) begin
    if (rst || link_reset) begin
      np_wr_reg    <= 1'b0;
      np_rd_reg    <= 1'b0;
      np_count_reg <= 2'd0;
    end else begin
      if (np_push) begin
        np_wr_reg <= !np_wr_reg;
      end
      if (np_pop) begin
        np_rd_reg <= !np_rd_reg;
      end
      np_count_reg <= np_count_reg + {1'b0, np_push} - {1'b0, np_pop};
    end
    if (rst) begin
      np_h4_reg[0]   <= 1'b0;
      np_h4_reg[1]   <= 1'b0;
      np_func_reg[0] <= {FUNC_W{1'b0}};
      np_func_reg[1] <= {FUNC_W{1'b0}};
    end else if (np_push) begin
      np_hdr_reg[np_wr_reg]  <= mrd_hdr;
      np_h4_reg[np_wr_reg]   <= mrd_h4;
      np_func_reg[np_wr_reg] <= cur_func_reg;
    end
  end

  assign dma_np_tx_valid = (np_count_reg != 2'd0);
  assign dma_np_tx_hdr   = np_hdr_reg[np_rd_reg];
  assign dma_np_tx_h4    = np_h4_reg[np_rd_reg];
  assign dma_np_tx_func  = np_func_reg[np_rd_reg];

endmodule
