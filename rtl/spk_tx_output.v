// ============================================================================
// spk_tx_output.v : transmit discard decision, tag insertion, output queue
// ============================================================================
module spk_tx_output #(
    parameter DATA_W    = 512,
    parameter SEG_N     = 2,
    parameter FUNC_N    = 64,
    parameter FUNC_W    = 6,
    parameter TAG_W     = 7,
    parameter OUT_DEPTH = 32,
    parameter TAG_GAP   = 4,
    parameter SIDE_W    = SEG_N * (19 + 2 * FUNC_W + TAG_W) + (DATA_W / 32) * 3 + 1,
    parameter CHK_W     = SEG_N * (4 + FUNC_W)
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [      FUNC_N-1:0] if_fence,
    // framing of beats inside the GCM
    input  wire                    side_valid,
    input  wire [      SIDE_W-1:0] side_data,
    // GCM results
    input  wire                    gcm_out_beat_valid,
    input  wire [      DATA_W-1:0] gcm_out_beat_data,
    input  wire                    gcm_tag_valid,
    input  wire [           127:0] gcm_tag,
    input  wire [           127:0] gcm_tag_h,
    // discarded and dropped read requests
    output wire                    rep_valid,
    output wire [       TAG_W-1:0] rep_tag,
    // credits of dropped clear requests
    output reg  [             1:0] drop_ph,
    output reg  [             5:0] drop_pd,
    output reg  [             1:0] drop_nph,
    // transmit stream
    output wire [      DATA_W-1:0] m_tx_data,
    output wire                    m_tx_valid,
    input  wire                    m_tx_ready,
    output wire [       SEG_N-1:0] m_tx_sop,
    output wire [       SEG_N-1:0] m_tx_eop,
    output wire [     3*SEG_N-1:0] m_tx_eop_ptr,
    // per leaving beat
    output wire                    slot_free,
    output wire [       SEG_N-1:0] exit_valid,
    output wire [SEG_N*FUNC_W-1:0] exit_func,
    output wire [       SEG_N-1:0] exit_cfg,
    output wire [       CHK_W-1:0] out_check,
    output wire                    tag_missing
);

  localparam NDW = DATA_W / 32;
  localparam SEG_SIDE_W = 19 + 2 * FUNC_W + TAG_W;
  localparam OUT_W = 128 + SIDE_W + DATA_W;
  localparam DLY_W = DATA_W + SIDE_W;
  localparam DISC_BIT = 20;

  // segment side fields
  localparam S_SOP = 0;
  localparam S_EOP = 1;
  localparam S_PTR = 2;
  localparam S_DATA = 5;
  localparam S_STREAM = 6;
  localparam S_REQ = 7;
  localparam S_FUNC = 8;
  localparam S_TREP = 8 + FUNC_W;
  localparam S_TAG = 9 + FUNC_W;
  localparam S_BOUND = 9 + FUNC_W + TAG_W;
  localparam S_END_FUNC = 10 + FUNC_W + TAG_W;
  localparam S_NP = 10 + 2 * FUNC_W + TAG_W;
  localparam S_LEN = 11 + 2 * FUNC_W + TAG_W;
  localparam S_END_CFG = 18 + 2 * FUNC_W + TAG_W;

  integer                       s;
  integer                       p;

  // --------------------------------------------------------------------------
  // Framing queue
  // --------------------------------------------------------------------------
  // The packer credits keep the framing, tag and output queues from
  // overflowing, so their ready and count outputs go to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                          side_head_valid;
  wire                          side_s_ready;
  wire    [$clog2(OUT_DEPTH):0] side_count;
  wire                          tagq_s_ready;
  wire    [                2:0] tagq_count;
  wire                          out_s_ready;
  wire    [$clog2(OUT_DEPTH):0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [         SIDE_W-1:0] side_head;

  spk_tx_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(OUT_DEPTH)
  ) u_side_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(side_valid),
      .s_ready(side_s_ready),
      .s_data (side_data),
      .m_valid(side_head_valid),
      .m_ready(gcm_out_beat_valid),
      .m_data (side_head),
      .count  (side_count)
  );

  // --------------------------------------------------------------------------
  // Prefix order
  // --------------------------------------------------------------------------
  // The GCM sees the counter ahead of prefix DW0 so that the AAD is one run
  // of bytes. The prefix is put back in wire order here.
  reg [    DATA_W-1:0] wire_data;
  reg [SEG_SIDE_W-1:0] seg;

  always @* begin
    wire_data = gcm_out_beat_data;
    for (s = 0; s < SEG_N; s = s + 1) begin
      seg = side_head[s*SEG_SIDE_W+:SEG_SIDE_W];
      if (seg[S_STREAM]) begin
        wire_data[256*s+:32]    = gcm_out_beat_data[256*s+64+:32];
        wire_data[256*s+32+:64] = gcm_out_beat_data[256*s+:64];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tag delay
  // --------------------------------------------------------------------------
  // Beats wait TAG_GAP cycles so the tag of a TLP is present when its last
  // beat reaches the output queue.
  reg     [TAG_GAP-1:0] dly_valid_reg;
  reg     [  DLY_W-1:0] dly_reg       [0:TAG_GAP-1];

  integer               d;
  always @(posedge clk) begin
    if (rst) begin
      dly_valid_reg <= {TAG_GAP{1'b0}};
    end else begin
      dly_valid_reg[0] <= gcm_out_beat_valid;
      for (d = 1; d < TAG_GAP; d = d + 1) begin
        dly_valid_reg[d] <= dly_valid_reg[d-1];
      end
    end
  end

  always @(posedge clk) begin
    dly_reg[0] <= {side_head, wire_data};
    for (d = 1; d < TAG_GAP; d = d + 1) begin
      dly_reg[d] <= dly_reg[d-1];
    end
  end

  wire              last_valid = dly_valid_reg[TAG_GAP-1];
  wire [ DLY_W-1:0] last_beat = dly_reg[TAG_GAP-1];
  wire [DATA_W-1:0] last_data = last_beat[DATA_W-1:0];
  wire [SIDE_W-1:0] last_side = last_beat[DATA_W+:SIDE_W];
  wire [   NDW-1:0] tag_here = last_side[SEG_N*SEG_SIDE_W+:NDW];
  wire [ 2*NDW-1:0] tag_index = last_side[SEG_N*SEG_SIDE_W+NDW+:2*NDW];
  wire              tag_pop = last_valid && last_side[SIDE_W-1];
  wire              tag_need = last_valid && (tag_here != {NDW{1'b0}});

  // --------------------------------------------------------------------------
  // Tag merge
  // --------------------------------------------------------------------------
  // Each tag travels with the hash key of its TLP, which turns it into the
  // discard tag if the TLP is discarded at the output.
  wire              tagq_valid;
  wire [     255:0] tagq_head;
  wire              tag_live = !tagq_valid && gcm_tag_valid;
  wire [     255:0] tag_pair = tagq_valid ? tagq_head : {gcm_tag_h, gcm_tag};
  wire [     127:0] tag_value = tag_pair[127:0];
  wire [     127:0] tag_h = tag_pair[255:128];

  spk_tx_fifo #(
      .WIDTH(256),
      .DEPTH(4)
  ) u_tag_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(gcm_tag_valid && !(tag_pop && tag_live)),
      .s_ready(tagq_s_ready),
      .s_data ({gcm_tag_h, gcm_tag}),
      .m_valid(tagq_valid),
      .m_ready(tag_pop && tagq_valid),
      .m_data (tagq_head),
      .count  (tagq_count)
  );

  assign tag_missing = tag_need && !tagq_valid && !gcm_tag_valid;

  reg [DATA_W-1:0] merged;
  always @* begin
    merged = last_data;
    for (p = 0; p < NDW; p = p + 1) begin
      if (tag_here[p]) begin
        merged[32*p+:32] = tag_value[32*tag_index[2*p+:2]+:32];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  wire             out_valid;
  wire [OUT_W-1:0] out_head;
  wire             head_pop;

  spk_tx_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(last_valid),
      .s_ready(out_s_ready),
      .s_data ({tag_h, last_side, merged}),
      .m_valid(out_valid),
      .m_ready(head_pop),
      .m_data (out_head),
      .count  (out_count)
  );

  wire [    DATA_W-1:0] head_data = out_head[DATA_W-1:0];
  wire [    SIDE_W-1:0] head_side = out_head[DATA_W+:SIDE_W];
  wire [         127:0] head_h = out_head[DATA_W+SIDE_W+:128];
  wire [       NDW-1:0] head_tag_here = head_side[SEG_N*SEG_SIDE_W+:NDW];
  wire [     2*NDW-1:0] head_tag_index = head_side[SEG_N*SEG_SIDE_W+NDW+:2*NDW];

  // --------------------------------------------------------------------------
  // Head copy for the fence decision
  // --------------------------------------------------------------------------
  // The fence decision reaches m_tx_data, so the fields it reads are copied
  // into registers beside the output queue, with the function decoded, and not
  // taken through the RAM and the bypass select of the queue. The copy follows
  // the pointers of the queue and holds its head whenever it is not empty. The
  // pop comes late, so the rows for a held and a taken head are both decoded
  // and the pop only picks one of them.
  localparam OUT_AW = $clog2(OUT_DEPTH);
  localparam HEAD_W = 3 + FUNC_W;
  localparam H_SOP = 0;
  localparam H_REQ = 1;
  localparam H_STREAM = 2;
  localparam H_FUNC = 3;

  reg  [  SEG_N*HEAD_W-1:0] head_mem_reg      [0:OUT_DEPTH-1];
  reg  [          OUT_AW:0] head_wr_ptr_reg;
  reg  [          OUT_AW:0] head_rd_ptr_reg;
  reg  [         SEG_N-1:0] head_sop_reg;
  reg  [         SEG_N-1:0] head_req_reg;
  reg  [         SEG_N-1:0] head_stream_reg;
  reg  [  SEG_N*FUNC_N-1:0] head_func_hot_reg;

  reg  [  SEG_N*HEAD_W-1:0] head_in;
  reg  [  SEG_N*HEAD_W-1:0] head_row_stay;
  reg  [  SEG_N*HEAD_W-1:0] head_row_step;
  reg  [  SEG_N*FUNC_N-1:0] head_hot_stay;
  reg  [  SEG_N*FUNC_N-1:0] head_hot_step;
  reg  [    SEG_SIDE_W-1:0] in_seg;
  integer                   h;
  integer                   f;

  wire                      head_push = last_valid && out_s_ready;
  wire [        OUT_AW-1:0] head_wr_addr = head_wr_ptr_reg[OUT_AW-1:0];
  wire [        OUT_AW-1:0] head_stay_addr = head_rd_ptr_reg[OUT_AW-1:0];
  wire [        OUT_AW-1:0] head_step_addr = head_stay_addr + 1'b1;

  always @* begin
    for (h = 0; h < SEG_N; h = h + 1) begin
      in_seg = last_side[h*SEG_SIDE_W+:SEG_SIDE_W];
      head_in[h*HEAD_W+:HEAD_W] = {in_seg[S_FUNC+:FUNC_W], in_seg[S_STREAM], in_seg[S_REQ], in_seg[S_SOP]};
    end

    // row written this cycle bypasses the array
    head_row_stay = (head_push && head_wr_addr == head_stay_addr) ? head_in : head_mem_reg[head_stay_addr];
    head_row_step = (head_push && head_wr_addr == head_step_addr) ? head_in : head_mem_reg[head_step_addr];

    for (h = 0; h < SEG_N; h = h + 1) begin
      for (f = 0; f < FUNC_N; f = f + 1) begin
        head_hot_stay[h*FUNC_N+f] = (head_row_stay[h*HEAD_W+H_FUNC+:FUNC_W] == f[FUNC_W-1:0]);
        head_hot_step[h*FUNC_N+f] = (head_row_step[h*HEAD_W+H_FUNC+:FUNC_W] == f[FUNC_W-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (head_push) begin
      head_mem_reg[head_wr_addr] <= head_in;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      head_wr_ptr_reg   <= {(OUT_AW + 1) {1'b0}};
      head_rd_ptr_reg   <= {(OUT_AW + 1) {1'b0}};
      head_sop_reg      <= {SEG_N{1'b0}};
      head_req_reg      <= {SEG_N{1'b0}};
      head_stream_reg   <= {SEG_N{1'b0}};
      head_func_hot_reg <= {(SEG_N * FUNC_N) {1'b0}};
    end else begin
      if (head_push) begin
        head_wr_ptr_reg <= head_wr_ptr_reg + 1'b1;
      end
      if (head_pop) begin
        head_rd_ptr_reg <= head_rd_ptr_reg + 1'b1;
      end
      head_func_hot_reg <= head_pop ? head_hot_step : head_hot_stay;
      for (h = 0; h < SEG_N; h = h + 1) begin
        head_sop_reg[h]    <= head_pop ? head_row_step[h*HEAD_W+H_SOP] : head_row_stay[h*HEAD_W+H_SOP];
        head_req_reg[h]    <= head_pop ? head_row_step[h*HEAD_W+H_REQ] : head_row_stay[h*HEAD_W+H_REQ];
        head_stream_reg[h] <= head_pop ? head_row_step[h*HEAD_W+H_STREAM] :
            head_row_stay[h*HEAD_W+H_STREAM];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Fence decision at the transmit port
  // --------------------------------------------------------------------------
  // Each request reads the fence of its function in the first cycle its first
  // beat is at the head, and a beat held by the controller keeps that
  // decision, because an offered beat may not change. A fenced stream request
  // leaves as a discard TLP, with the tag in its last beat XORed with H of its
  // key. A fenced clear request has no discard bit, so its segments are
  // dropped here and a beat that holds nothing else is never offered.
  reg  [     SEG_N-1:0] held_fenced_reg;
  reg                   shown_reg;
  reg                   open_discard_reg;
  reg                   open_drop_reg;

  reg  [     SEG_N-1:0] fenced;
  reg  [     SEG_N-1:0] discard;
  reg  [     SEG_N-1:0] drop_start;
  reg  [     SEG_N-1:0] seg_drop;
  reg  [     SEG_N-1:0] rep_need;
  reg                   all_drop;
  reg                   owner_discard;
  reg  [    DATA_W-1:0] tx_data;
  reg  [SEG_SIDE_W-1:0] hseg;
  reg                   prev_eop;
  reg                   prev_drop;
  reg  [           1:0] ph_count;
  reg  [           5:0] pd_count;
  reg  [           1:0] nph_count;

  always @* begin
    tx_data   = head_data;
    all_drop  = 1'b1;
    prev_eop  = 1'b0;
    prev_drop = open_drop_reg;
    ph_count  = 2'd0;
    pd_count  = 6'd0;
    nph_count = 2'd0;
    for (s = 0; s < SEG_N; s = s + 1) begin
      hseg = head_side[s*SEG_SIDE_W+:SEG_SIDE_W];
      fenced[s] = shown_reg ? held_fenced_reg[s] :
          ((head_func_hot_reg[s*FUNC_N+:FUNC_N] & if_fence) != {FUNC_N{1'b0}});
      discard[s] = head_req_reg[s] && head_stream_reg[s] && fenced[s];
      drop_start[s] = head_req_reg[s] && !head_stream_reg[s] && fenced[s];
      rep_need[s] = (discard[s] || drop_start[s]) && hseg[S_TREP];
      tx_data[256*s+DISC_BIT] = head_data[256*s+DISC_BIT] | discard[s];

      // A segment without a start continues the TLP of the one before, or is
      // unused after an end.
      if (head_sop_reg[s]) begin
        seg_drop[s] = drop_start[s];
      end else begin
        seg_drop[s] = !prev_eop && prev_drop;
      end
      if (!seg_drop[s] && (head_sop_reg[s] || !prev_eop)) begin
        all_drop = 1'b0;
      end
      prev_eop  = hseg[S_EOP];
      prev_drop = seg_drop[s];

      // credits of a dropped request
      if (drop_start[s] && hseg[S_NP]) begin
        nph_count = nph_count + 2'd1;
      end else if (drop_start[s]) begin
        ph_count = ph_count + 2'd1;
        pd_count = pd_count + {1'b0, hseg[S_LEN+2+:5]} + {5'd0, hseg[S_LEN+:2] != 2'd0};
      end
    end

    // The tag DWs of a beat belong to one stream TLP, but a short one that
    // starts in segment 1 beside the end of a clear TLP has part of its tag
    // in that beat and the rest in the next. Each segment therefore takes the
    // decision of the TLP that owns it.
    owner_discard = open_discard_reg;
    for (p = 0; p < NDW; p = p + 1) begin
      if ((p % 8 == 0) && head_sop_reg[p/8]) begin
        owner_discard = discard[p/8];
      end
      if (head_tag_here[p] && owner_discard) begin
        tx_data[32*p+:32] = tx_data[32*p+:32] ^ head_h[32*head_tag_index[2*p+:2]+:32];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read tag reports
  // --------------------------------------------------------------------------
  // Each segment queues its own report, and a beat waits at the head until
  // every report it makes has room.
  wire [SEG_N-1:0] repq_valid;
  wire [SEG_N-1:0] repq_s_ready;
  wire [SEG_N-1:0] repq_pop;
  wire [TAG_W-1:0] repq_tag                                                 [0:SEG_N-1];
  wire             rep_room = ((rep_need & ~repq_s_ready) == {SEG_N{1'b0}});

  // Nothing is offered while in reset, including its first cycle.
  assign m_tx_valid = out_valid && !rst && !all_drop && rep_room;
  assign head_pop   = out_valid && !rst && rep_room && (m_tx_ready || all_drop);
  assign slot_free  = head_pop;

  genvar g;
  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_rep
      // The report queues are flow controlled by the room check.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] repq_count;
      /* verilator lint_on UNUSEDSIGNAL */

      spk_tx_fifo #(
          .WIDTH(TAG_W),
          .DEPTH(2)
      ) u_rep_fifo (
          .clk    (clk),
          .rst    (rst),
          .s_valid(head_pop && rep_need[g]),
          .s_ready(repq_s_ready[g]),
          .s_data (head_side[g*SEG_SIDE_W+S_TAG+:TAG_W]),
          .m_valid(repq_valid[g]),
          .m_ready(repq_pop[g]),
          .m_data (repq_tag[g]),
          .count  (repq_count)
      );

      if (g == 0) begin : g_first
        assign repq_pop[g] = repq_valid[g];
      end else begin : g_later
        assign repq_pop[g] = repq_valid[g] && !repq_valid[0];
      end
    end
  endgenerate

  assign rep_valid = |repq_valid;
  assign rep_tag   = repq_valid[0] ? repq_tag[0] : repq_tag[SEG_N-1];

  // --------------------------------------------------------------------------
  // Decision state
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      shown_reg        <= 1'b0;
      held_fenced_reg  <= {SEG_N{1'b0}};
      open_discard_reg <= 1'b0;
      open_drop_reg    <= 1'b0;
      drop_ph          <= 2'd0;
      drop_pd          <= 6'd0;
      drop_nph         <= 2'd0;
    end else begin
      shown_reg       <= m_tx_valid && !m_tx_ready;
      held_fenced_reg <= fenced;
      drop_ph         <= head_pop ? ph_count : 2'd0;
      drop_pd         <= head_pop ? pd_count : 6'd0;
      drop_nph        <= head_pop ? nph_count : 2'd0;
      if (head_pop) begin
        open_drop_reg <= seg_drop[SEG_N-1];
        for (s = 0; s < SEG_N; s = s + 1) begin
          if (head_side[s*SEG_SIDE_W+S_SOP]) open_discard_reg <= discard[s];
        end
      end
    end
  end

  assign m_tx_data = tx_data;

  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_seg
      wire [SEG_SIDE_W-1:0] oseg = head_side[g*SEG_SIDE_W+:SEG_SIDE_W];
      assign m_tx_sop[g] = oseg[S_SOP] && !seg_drop[g];
      assign m_tx_eop[g] = oseg[S_EOP] && !seg_drop[g];
      assign m_tx_eop_ptr[3*g+:3] = oseg[S_PTR+:3];
      assign exit_valid[g] = head_pop && oseg[S_EOP];
      assign exit_func[g*FUNC_W+:FUNC_W] = oseg[S_END_FUNC+:FUNC_W];
      assign exit_cfg[g] = oseg[S_END_CFG];
      assign out_check[g*(4+FUNC_W)+:4+FUNC_W] = {
        oseg[S_FUNC+:FUNC_W], discard[g], oseg[S_BOUND], oseg[S_STREAM], oseg[S_DATA]
      };
    end
  endgenerate

endmodule
