// ============================================================================
// spk_dma_rel.v : DMA read release, per-ID order and R channel
// ============================================================================
`include "spk_defs.vh"

module spk_dma_rel #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter TAG_N  = `SPK_TAG_N,
    parameter TAG_W  = `SPK_TAG_W,
    parameter WR_N   = 1,
    parameter R_N    = 4
) (
    input wire clk,
    input wire rst,

    // list append at allocation
    input wire                     alloc_valid,
    input wire [        TAG_W-1:0] alloc_tag,
    input wire [`SPK_AXI_ID_W-1:0] alloc_id,

    // tag table view
    input wire [       TAG_N-1:0] tag_ready,
    input wire [       TAG_N-1:0] tag_failed,
    input wire [     TAG_N*9-1:0] tag_beats,
    input wire [TAG_N*FUNC_W-1:0] tag_func,
    input wire [       TAG_N-1:0] tag_last,
    input wire [      FUNC_N-1:0] if_fence,
    input wire                    verdict_ready_valid,
    input wire [       TAG_W-1:0] verdict_ready_tag,

    output wire             rel_done_valid,
    output wire [TAG_W-1:0] rel_done_tag,

    // completion buffer read port
    output wire                                  rd_req,
    output wire [TAG_W+$clog2(512*8/DATA_W)-1:0] rd_row,
    input  wire                                  rd_grant,
    input  wire [                    DATA_W-1:0] rd_data,

    // completion buffer writes, observed
    input wire [                           WR_N-1:0] wr_valid,
    input wire [WR_N*(TAG_W+$clog2(512*8/DATA_W))-1:0] wr_row,
    input wire [                    WR_N*DATA_W-1:0] wr_data,

    // AXI R channel
    output wire [`SPK_AXI_ID_W-1:0] s_dma_rid,
    output wire [       DATA_W-1:0] s_dma_rdata,
    output wire [              1:0] s_dma_rresp,
    output wire                     s_dma_rlast,
    output wire                     s_dma_rvalid,
    input  wire                     s_dma_rready,

    output wire              r_done_valid,
    output wire [FUNC_W-1:0] r_done_func
);

  localparam ID_W = `SPK_AXI_ID_W;
  localparam ID_N = 1 << ID_W;
  localparam SLOT_W = $clog2(512 * 8 / DATA_W);
  localparam ROW_W = TAG_W + SLOT_W;
  localparam R_W = $clog2(R_N);
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  integer i;
  integer w;

  // --------------------------------------------------------------------------
  // Per-ID lists of outstanding reads
  // --------------------------------------------------------------------------
  // Each list keeps a head flag on its oldest tag, so the pick works on the
  // tag vector directly. A taken head leaves its list in the next cycle and
  // its successor becomes head then.
  reg [TAG_W-1:0] next_reg[0:TAG_N-1];
  reg [ID_W-1:0] id_reg[0:TAG_N-1];
  reg [TAG_N-1:0] head_reg;
  reg [TAG_W-1:0] tail_reg[0:ID_N-1];
  reg [TAG_W:0] count_reg[0:ID_N-1];

  reg [TAG_N-1:0] staged_reg;
  reg [TAG_N-1:0] row_zero_reg;
  reg stage_wr_en;
  reg [TAG_W-1:0] stage_wr_tag;
  reg [DATA_W-1:0] stage_wr_data;
  wire [DATA_W-1:0] stage_rd_data;

  reg took_reg;
  reg [TAG_W-1:0] took_tag_reg;
  wire [ID_W-1:0] took_id = id_reg[took_tag_reg];
  wire took_more = (count_reg[took_id] != 1);
  wire took_join = took_reg && alloc_valid && (alloc_id == took_id) && !took_more;

  // --------------------------------------------------------------------------
  // Round-robin pick over list heads
  // --------------------------------------------------------------------------
  wire [TAG_N-1:0] candidate = head_reg & tag_ready;
  reg [TAG_N-1:0] upper_mask;
  reg [TAG_W-1:0] rr_reg;
  reg [TAG_W-1:0] pick_upper;
  reg [TAG_W-1:0] pick_any;
  wire [TAG_N-1:0] candidate_upper = candidate & upper_mask;
  wire pick_found = |candidate;
  wire [TAG_W-1:0] pick = (|candidate_upper) ? pick_upper : pick_any;

  // Index of the lowest set bit. The bits below each position are found by
  // an OR prefix of log2 depth, so no priority chain runs across the vector.
  function automatic [TAG_W-1:0] lowest_set(input [TAG_N-1:0] vec);
    reg [TAG_N-1:0] below;
    reg [TAG_N-1:0] first;
    reg [TAG_N-1:0] mask;
    integer k;
    integer b;
    begin
      below = vec << 1;
      for (k = 1; k < TAG_N; k = k * 2) begin
        below = below | (below << k);
      end
      first = vec & ~below;
      for (b = 0; b < TAG_W; b = b + 1) begin
        for (k = 0; k < TAG_N; k = k + 1) begin
          mask[k] = ((k >> b) & 1) != 0;
        end
        lowest_set[b] = |(first & mask);
      end
    end
  endfunction

  always @(*) begin
    for (i = 0; i < TAG_N; i = i + 1) begin
      upper_mask[i] = (i[TAG_W-1:0] >= rr_reg);
    end
    pick_upper = lowest_set(candidate & upper_mask);
    pick_any   = lowest_set(candidate);
  end

  // --------------------------------------------------------------------------
  // Current read
  // --------------------------------------------------------------------------
  // The tag's attributes are read in its first issue cycle, which keeps the
  // table multiplexers out of the pick path.
  reg               cur_valid_reg;
  reg               cur_first_reg;
  reg  [ TAG_W-1:0] cur_tag_reg;
  reg  [  ID_W-1:0] cur_id_reg;
  reg  [FUNC_W-1:0] cur_func_reg;
  reg  [       8:0] cur_left_reg;
  reg  [SLOT_W-1:0] cur_row_reg;
  reg               cur_last_reg;
  reg               cur_fail_reg;

  reg               pipe_valid_reg;
  reg               pipe_data_reg;
  reg  [       1:0] pipe_resp_reg;
  reg               pipe_last_reg;
  reg               pipe_end_reg;
  reg  [ TAG_W-1:0] pipe_tag_reg;
  reg  [  ID_W-1:0] pipe_id_reg;
  reg  [FUNC_W-1:0] pipe_func_reg;

  reg  [     R_W:0] r_count_reg;

  wire [FUNC_W-1:0] cur_func = cur_first_reg ? tag_func[FUNC_W*cur_tag_reg+:FUNC_W] : cur_func_reg;
  reg               cur_fast_reg;
  wire [       8:0] cur_left = (cur_first_reg && !cur_fast_reg) ? tag_beats[9*cur_tag_reg+:9] :
      cur_left_reg;
  wire              cur_last = cur_first_reg ? tag_last[cur_tag_reg] : cur_last_reg;
  wire              cur_fail = cur_first_reg ? tag_failed[cur_tag_reg] : cur_fail_reg;
  wire [  ID_W-1:0] cur_id = cur_first_reg ? id_reg[cur_tag_reg] : cur_id_reg;

  // A first beat always asks for its row, so the issue decision does not wait
  // for the fence lookup. An unneeded read is discarded.
  wire              room = ({1'b0, r_count_reg} + {{R_W{1'b0}}, pipe_valid_reg}) < R_N;
  wire              zero_beat = cur_fail || if_fence[cur_func];
  wire              zero_fast = !cur_first_reg && zero_beat;
  wire              rel_rd_req = cur_valid_reg && room && !zero_fast;
  wire              issue = cur_valid_reg && room && (zero_fast || (rd_grant && rel_rd_req));
  wire              final_beat = issue && (cur_left == 9'd1);
  wire              take = (!cur_valid_reg || final_beat) && pick_found;

  // Fast start. The last verdict of a read at the head of its list, with its
  // first row staged or being staged, puts that row at the head of an empty R
  // FIFO in the verdict cycle. Only an idle release path takes it, which keeps
  // the beats in order. A row staged in the verdict cycle itself goes straight
  // into the FIFO, since the stage RAM returns the old row then.
  wire [  ID_W-1:0] fast_id = id_reg[verdict_ready_tag];
  wire [FUNC_W-1:0] fast_func = tag_func[FUNC_W*verdict_ready_tag+:FUNC_W];
  wire [       8:0] fast_beats = tag_beats[9*verdict_ready_tag+:9];
  wire fast_bypass = stage_wr_en && (stage_wr_tag == verdict_ready_tag);
  wire fast = verdict_ready_valid && head_reg[verdict_ready_tag] &&
      (staged_reg[verdict_ready_tag] || fast_bypass) && !if_fence[fast_func] && !cur_valid_reg &&
      !pick_found &&
      !pipe_valid_reg && (r_count_reg == {(R_W + 1) {1'b0}});
  wire fast_final = fast && (fast_beats == 9'd1);
  wire take_any = take || fast;
  wire [TAG_W-1:0] take_tag = fast ? verdict_ready_tag : pick;

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg <= 1'b0;
      cur_first_reg <= 1'b0;
      cur_fast_reg  <= 1'b0;
      rr_reg        <= {TAG_W{1'b0}};
    end else if (take) begin
      cur_valid_reg <= 1'b1;
      cur_first_reg <= 1'b1;
      cur_fast_reg  <= 1'b0;
      rr_reg        <= pick + 1'b1;
    end else if (fast) begin
      cur_valid_reg <= !fast_final;
      cur_first_reg <= 1'b1;
      cur_fast_reg  <= 1'b1;
    end else if (final_beat) begin
      cur_valid_reg <= 1'b0;
    end else if (issue) begin
      cur_first_reg <= 1'b0;
      cur_fast_reg  <= 1'b0;
    end

    if (rst) begin
      cur_tag_reg  <= {TAG_W{1'b0}};
      cur_row_reg  <= {SLOT_W{1'b0}};
      cur_left_reg <= 9'd0;
      cur_func_reg <= {FUNC_W{1'b0}};
      cur_last_reg <= 1'b0;
      cur_fail_reg <= 1'b0;
      cur_id_reg   <= {ID_W{1'b0}};
    end else begin
      if (take) begin
        cur_tag_reg <= pick;
        cur_row_reg <= {SLOT_W{1'b0}};
      end else if (fast) begin
        cur_tag_reg <= verdict_ready_tag;
        cur_row_reg <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      end else if (issue) begin
        cur_row_reg <= cur_row_reg + 1'b1;
      end

      if (fast) begin
        cur_left_reg <= fast_beats - 1'b1;
      end else if (issue) begin
        cur_left_reg <= cur_left - 1'b1;
      end
      if (cur_first_reg) begin
        cur_func_reg <= cur_func;
        cur_last_reg <= cur_last;
        cur_fail_reg <= cur_fail;
        cur_id_reg   <= cur_id;
      end
    end
  end

  // list update
  always @(posedge clk) begin
    if (rst) begin
      took_reg     <= 1'b0;
      took_tag_reg <= {TAG_W{1'b0}};
    end else begin
      took_reg <= take_any;
      if (take_any) begin
        took_tag_reg <= take_tag;
      end
    end

    for (i = 0; i < ID_N; i = i + 1) begin
      if (rst) begin
        count_reg[i] <= {(TAG_W + 1) {1'b0}};
        tail_reg[i]  <= {TAG_W{1'b0}};
      end else begin
        count_reg[i] <= count_reg[i] +
            {{TAG_W{1'b0}}, (alloc_valid && (alloc_id == i[ID_W-1:0]))} -
            {{TAG_W{1'b0}}, (took_reg && (took_id == i[ID_W-1:0]))};
        if (alloc_valid && (alloc_id == i[ID_W-1:0])) begin
          tail_reg[i] <= alloc_tag;
        end
      end
    end

    if (rst) begin
      for (i = 0; i < TAG_N; i = i + 1) begin
        id_reg[i]   <= {ID_W{1'b0}};
        next_reg[i] <= {TAG_W{1'b0}};
      end
    end else begin
      if (alloc_valid) begin
        id_reg[alloc_tag] <= alloc_id;
      end

      // an empty list's tail is stale and may belong to another list
      if (alloc_valid && (count_reg[alloc_id] != 0)) begin
        next_reg[tail_reg[alloc_id]] <= alloc_tag;
      end
    end

    for (i = 0; i < TAG_N; i = i + 1) begin
      if (rst) begin
        head_reg[i] <= 1'b0;
      end else if (take_any && (take_tag == i[TAG_W-1:0])) begin
        head_reg[i] <= 1'b0;
      end else if (alloc_valid && (alloc_tag == i[TAG_W-1:0]) &&
                   ((count_reg[alloc_id] == 0) || took_join)) begin
        head_reg[i] <= 1'b1;
      end else if (took_reg && took_more && (next_reg[took_tag_reg] == i[TAG_W-1:0])) begin
        head_reg[i] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // First row of each list head
  // --------------------------------------------------------------------------
  // Row 0 of a head is taken from the buffer write that brings it. A read
  // that becomes head after its row 0 was written, or whose row 0 lost the
  // stage write port to another lane, gets the row through the buffer read
  // port in a cycle the release does not use.
  reg               prefetch_valid_reg;
  reg  [ TAG_W-1:0] prefetch_tag_reg;
  reg               prefetch_back_reg;
  reg  [ TAG_W-1:0] prefetch_back_tag_reg;

  wire [ TAG_N-1:0] prefetch_candidate = head_reg & row_zero_reg & ~staged_reg;
  wire              prefetch_live = head_reg[prefetch_tag_reg] && !staged_reg[prefetch_tag_reg];
  wire              prefetch_req = prefetch_valid_reg && prefetch_live && !rel_rd_req;
  wire              prefetch_grant = prefetch_req && rd_grant;

  assign rd_req = rel_rd_req || prefetch_req;
  assign rd_row = rel_rd_req ? {cur_tag_reg, cur_row_reg} : {prefetch_tag_reg, {SLOT_W{1'b0}}};

  always @(posedge clk) begin
    if (rst) begin
      prefetch_valid_reg    <= 1'b0;
      prefetch_tag_reg      <= {TAG_W{1'b0}};
      prefetch_back_reg     <= 1'b0;
      prefetch_back_tag_reg <= {TAG_W{1'b0}};
    end else begin
      if (prefetch_valid_reg) begin
        if (prefetch_grant || !prefetch_live) begin
          prefetch_valid_reg <= 1'b0;
        end
      end else if (!prefetch_back_reg && (|prefetch_candidate)) begin
        prefetch_valid_reg <= 1'b1;
        prefetch_tag_reg   <= lowest_set(prefetch_candidate);
      end
      prefetch_back_reg <= prefetch_grant;
      if (prefetch_grant) begin
        prefetch_back_tag_reg <= prefetch_tag_reg;
      end
    end
  end

  // stage write, first lane first

  always @(*) begin
    stage_wr_en   = prefetch_back_reg && head_reg[prefetch_back_tag_reg];
    stage_wr_tag  = prefetch_back_tag_reg;
    stage_wr_data = rd_data;
    for (w = WR_N - 1; w >= 0; w = w - 1) begin
      if (wr_valid[w] && (wr_row[ROW_W*w+:SLOT_W] == {SLOT_W{1'b0}}) &&
          head_reg[wr_row[ROW_W*w+SLOT_W+:TAG_W]]) begin
        stage_wr_en   = 1'b1;
        stage_wr_tag  = wr_row[ROW_W*w+SLOT_W+:TAG_W];
        stage_wr_data = wr_data[DATA_W*w+:DATA_W];
      end
    end
  end

  spk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(ID_N)
  ) u_stage (
      .clk    (clk),
      .wr_en  (stage_wr_en),
      .wr_addr(id_reg[stage_wr_tag]),
      .wr_data(stage_wr_data),
      .rd_en  (fast),
      .rd_addr(fast_id),
      .rd_data(stage_rd_data)
  );

  always @(posedge clk) begin
    for (i = 0; i < TAG_N; i = i + 1) begin
      if (rst || (alloc_valid && (alloc_tag == i[TAG_W-1:0]))) begin
        row_zero_reg[i] <= 1'b0;
        staged_reg[i]   <= 1'b0;
      end else begin
        for (w = 0; w < WR_N; w = w + 1) begin
          if (wr_valid[w] && (wr_row[ROW_W*w+:ROW_W] == {i[TAG_W-1:0], {SLOT_W{1'b0}}})) begin
            row_zero_reg[i] <= 1'b1;
          end
        end
        if (stage_wr_en && (stage_wr_tag == i[TAG_W-1:0])) begin
          staged_reg[i] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Beat pipeline
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= 1'b0;
    end else begin
      pipe_valid_reg <= issue;
    end
    if (rst) begin
      pipe_data_reg <= 1'b0;
      pipe_resp_reg <= RESP_OKAY;
      pipe_last_reg <= 1'b0;
      pipe_end_reg  <= 1'b0;
      pipe_tag_reg  <= {TAG_W{1'b0}};
      pipe_id_reg   <= {ID_W{1'b0}};
      pipe_func_reg <= {FUNC_W{1'b0}};
    end else if (issue) begin
      pipe_data_reg <= !zero_beat;
      pipe_resp_reg <= zero_beat ? RESP_SLVERR : RESP_OKAY;
      pipe_last_reg <= cur_last && (cur_left == 9'd1);
      pipe_end_reg  <= (cur_left == 9'd1);
      pipe_tag_reg  <= cur_tag_reg;
      pipe_id_reg   <= cur_id;
      pipe_func_reg <= cur_func;
    end
  end

  // --------------------------------------------------------------------------
  // R FIFO
  // --------------------------------------------------------------------------
  reg  [DATA_W-1:0] r_data_reg                           [0:R_N-1];
  reg  [       1:0] r_resp_reg                           [0:R_N-1];
  reg               r_last_reg                           [0:R_N-1];
  reg               r_end_reg                            [0:R_N-1];
  reg  [ TAG_W-1:0] r_tag_reg                            [0:R_N-1];
  reg  [  ID_W-1:0] r_id_reg                             [0:R_N-1];
  reg  [FUNC_W-1:0] r_func_reg                           [0:R_N-1];
  reg  [   R_W-1:0] r_wr_reg;
  reg  [   R_W-1:0] r_rd_reg;

  wire              r_pop = s_dma_rvalid && s_dma_rready;
  wire              r_push = pipe_valid_reg || fast;

  always @(posedge clk) begin
    if (rst) begin
      r_wr_reg    <= {R_W{1'b0}};
      r_rd_reg    <= {R_W{1'b0}};
      r_count_reg <= {(R_W + 1) {1'b0}};
      for (i = 0; i < R_N; i = i + 1) begin
        r_resp_reg[i] <= RESP_OKAY;
        r_last_reg[i] <= 1'b0;
        r_end_reg[i]  <= 1'b0;
        r_tag_reg[i]  <= {TAG_W{1'b0}};
        r_id_reg[i]   <= {ID_W{1'b0}};
        r_func_reg[i] <= {FUNC_W{1'b0}};
      end
    end else begin
      if (r_push) begin
        r_wr_reg <= r_wr_reg + 1'b1;
      end
      if (r_pop) begin
        r_rd_reg <= r_rd_reg + 1'b1;
      end
      r_count_reg <= r_count_reg + {{R_W{1'b0}}, r_push} - {{R_W{1'b0}}, r_pop};
    end

    if (fast && fast_bypass) begin
      r_data_reg[r_wr_reg] <= stage_wr_data;
    end else if (pipe_valid_reg) begin
      r_data_reg[r_wr_reg] <= pipe_data_reg ? rd_data : {DATA_W{1'b0}};
    end

    if (!rst && fast) begin
      r_resp_reg[r_wr_reg] <= RESP_OKAY;
      r_last_reg[r_wr_reg] <= tag_last[verdict_ready_tag] && fast_final;
      r_end_reg[r_wr_reg]  <= fast_final;
      r_tag_reg[r_wr_reg]  <= verdict_ready_tag;
      r_id_reg[r_wr_reg]   <= fast_id;
      r_func_reg[r_wr_reg] <= fast_func;
    end else if (!rst && pipe_valid_reg) begin
      r_resp_reg[r_wr_reg] <= pipe_resp_reg;
      r_last_reg[r_wr_reg] <= pipe_last_reg;
      r_end_reg[r_wr_reg]  <= pipe_end_reg;
      r_tag_reg[r_wr_reg]  <= pipe_tag_reg;
      r_id_reg[r_wr_reg]   <= pipe_id_reg;
      r_func_reg[r_wr_reg] <= pipe_func_reg;
    end
  end

  // The data of a fast beat stays in the stage RAM, whose output holds until
  // the next fast start, and that needs an empty FIFO.
  reg r_stage_reg;

  always @(posedge clk) begin
    if (rst) begin
      r_stage_reg <= 1'b0;
    end else if (fast) begin
      r_stage_reg <= !fast_bypass;
    end else if (r_pop) begin
      r_stage_reg <= 1'b0;
    end
  end

  // A beat that waited in the FIFO across a fence leaves with zero data and
  // SLVERR. The fence is read in the first cycle the beat is offered and the
  // decision is kept while the beat is held.
  reg  r_held_reg;
  reg  r_held_zero_reg;
  wire r_zero = r_held_reg ? r_held_zero_reg : if_fence[r_func_reg[r_rd_reg]];

  always @(posedge clk) begin
    if (rst) begin
      r_held_reg      <= 1'b0;
      r_held_zero_reg <= 1'b0;
    end else begin
      r_held_reg      <= s_dma_rvalid && !s_dma_rready;
      r_held_zero_reg <= r_zero;
    end
  end

  // The reset is synchronous, so the count still shows the cycle before in
  // the first cycle of rst. The valid is gated by rst itself for that cycle.
  assign s_dma_rvalid = (r_count_reg != 0) && !rst;
  assign s_dma_rid    = r_id_reg[r_rd_reg];
  assign s_dma_rdata  = r_zero ? {DATA_W{1'b0}} : r_stage_reg ? stage_rd_data : r_data_reg[r_rd_reg];
  assign s_dma_rresp  = r_zero ? RESP_SLVERR : r_resp_reg[r_rd_reg];
  assign s_dma_rlast  = r_last_reg[r_rd_reg];
  assign r_done_valid = r_pop && s_dma_rlast;
  assign r_done_func  = r_func_reg[r_rd_reg];

  // A read is released when its final beat leaves on R, not when it enters
  // the FIFO, because its tag must stay taken while its beats are held.
  assign rel_done_valid = r_pop && r_end_reg[r_rd_reg];
  assign rel_done_tag   = r_tag_reg[r_rd_reg];

endmodule
