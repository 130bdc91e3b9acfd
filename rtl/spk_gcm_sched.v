// ============================================================================
// spk_gcm_sched.v : GHASH group plan from block counts
// ============================================================================
module spk_gcm_sched #(
    parameter LANES = 4,
    parameter SLOT_W = 4,
    parameter CNT_W = 6,
    parameter BLK_W = 16,
    parameter NB_W = 9,
    parameter SCHED_N = 16
) (
    input  wire                    clk,
    input  wire                    rst,
    // TLPs whose first beat has been taken
    input  wire [       CNT_W-1:0] s_sop_count,
    // the two oldest TLPs still hashing, by slot
    output wire [      SLOT_W-1:0] m_slot_a,
    output wire [      SLOT_W-1:0] m_slot_b,
    input  wire [        NB_W-1:0] s_pending_a,
    input  wire                    s_done_a,
    input  wire                    s_started_a,
    input  wire [        NB_W-1:0] s_pending_b,
    input  wire                    s_done_b,
    input  wire                    s_started_b,
    // group planned this cycle
    output wire                    m_valid_a,
    output wire                    m_take_b,
    output wire [        NB_W-1:0] m_count_a,
    output wire [        NB_W-1:0] m_count_b,
    output wire [        NB_W-1:0] m_take,
    output wire [       BLK_W-1:0] m_hash_ptr,
    // the plan SCHED_N cycles later, and the context fields one and two before
    output wire [             3:0] m_f1_ptr,
    output wire [       LANES-1:0] m_f1_lane_valid,
    output wire [       LANES-1:0] m_f1_lane_ctx,
    output wire [     LANES*3-1:0] m_f1_lane_exp,
    output wire [2*(6+SLOT_W)-1:0] m_f1_ctx,
    output wire                    m_f1_order,
    output wire [2*(6+SLOT_W)-1:0] m_f0_ctx,
    output wire [2*(6+SLOT_W)-1:0] m_early_ctx
);

  reg  [ CNT_W-1:0] hash_head_reg;
  reg  [ BLK_W-1:0] hash_ptr_reg;

  // Groups are planned here from block counts alone and replayed when the
  // blocks reach the ring, SCHED_N cycles later. A group takes up to LANES
  // blocks from the oldest TLP and, once that one ends, from the next.
  wire [ CNT_W-1:0] hash_waiting = s_sop_count - hash_head_reg;
  wire [SLOT_W-1:0] slot_a = hash_head_reg[SLOT_W-1:0];
  wire [SLOT_W-1:0] slot_b = slot_a + 1'b1;
  wire              valid_a = (hash_waiting != 0);
  wire              valid_b = (hash_waiting >= 2);
  wire [  NB_W-1:0] pending_a = s_pending_a;
  wire [  NB_W-1:0] pending_b = s_pending_b;
  wire [  NB_W-1:0] count_a = !valid_a ? {NB_W{1'b0}} : (pending_a > LANES) ? LANES : pending_a;
  wire              last_a = valid_a && s_done_a && (pending_a <= LANES);
  wire              take_b = last_a && valid_b;
  wire [  NB_W-1:0] room_b = LANES - count_a;
  wire [  NB_W-1:0] count_b = !take_b ? {NB_W{1'b0}} : (pending_b > room_b) ? room_b : pending_b;
  wire              last_b = take_b && s_done_b && (pending_b <= room_b);


  // The blocks taken in all, count_a + count_b, without the room subtraction.
  // When the second TLP is taken the first one is taken whole.
  wire [    NB_W:0] pending_ab = {1'b0, pending_a} + {1'b0, pending_b};
  wire [  NB_W-1:0] take = !valid_a ? {NB_W{1'b0}} :
      !take_b ? count_a : (pending_ab > LANES) ? LANES : pending_ab[NB_W-1:0];

  wire [ BLK_W-1:0] hash_ptr_next = hash_ptr_reg + {{(BLK_W - NB_W) {1'b0}}, count_a + count_b};

  // control word: lanes, then per context {active, first, last, count, slot}
  localparam CTX_W = 3 + 3 + SLOT_W;
  localparam WORD_W = 4 + LANES * 5 + 2 * CTX_W + 1;

  reg [LANES-1:0] word_lane_valid;
  reg [LANES-1:0] word_lane_ctx;
  reg [LANES*3-1:0] word_lane_exp;
  reg [2*CTX_W-1:0] word_ctx;
  reg [NB_W-1:0] lane_offset;

  integer lane;
  integer stage;

  always @(*) begin
    word_lane_valid = {LANES{1'b0}};
    word_lane_ctx   = {LANES{1'b0}};
    word_lane_exp   = {LANES * 3{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      lane_offset = lane[NB_W-1:0];
      if (lane_offset < count_a) begin
        word_lane_valid[lane] = 1'b1;
        word_lane_ctx[lane] = slot_a[0];
        word_lane_exp[3*lane+:3] = count_a[2:0] - lane_offset[2:0] + 3'd1;
      end else if (lane_offset < count_a + count_b) begin
        word_lane_valid[lane] = 1'b1;
        word_lane_ctx[lane] = slot_b[0];
        word_lane_exp[3*lane+:3] = count_a[2:0] + count_b[2:0] - lane_offset[2:0] + 3'd1;
      end
    end
    word_ctx = {2 * CTX_W{1'b0}};
    if (valid_a) begin
      word_ctx[CTX_W*slot_a[0]+:CTX_W] = {1'b1, !s_started_a, last_a, count_a[2:0], slot_a};
    end
    if (take_b) begin
      word_ctx[CTX_W*slot_b[0]+:CTX_W] = {1'b1, !s_started_b, last_b, count_b[2:0], slot_b};
    end
  end

  wire [WORD_W-1:0] sched_word = {
    slot_a[0], hash_ptr_reg[3:0], word_lane_valid, word_lane_ctx, word_lane_exp, word_ctx
  };

  reg [WORD_W-1:0] sched_line_reg[1:SCHED_N];

  always @(posedge clk) begin
    if (rst) begin
      hash_head_reg <= {CNT_W{1'b0}};
      hash_ptr_reg  <= {BLK_W{1'b0}};
      for (stage = 1; stage <= SCHED_N; stage = stage + 1) begin
        sched_line_reg[stage] <= {WORD_W{1'b0}};
      end
    end else begin
      hash_head_reg <= hash_head_reg + {{(CNT_W - 1) {1'b0}}, last_a} +
          {{(CNT_W - 1) {1'b0}}, last_b};
      hash_ptr_reg <= hash_ptr_next;
      sched_line_reg[1] <= sched_word;
      for (stage = 2; stage <= SCHED_N; stage = stage + 1) begin
        sched_line_reg[stage] <= sched_line_reg[stage-1];
      end
    end
  end

  assign m_slot_a        = slot_a;
  assign m_slot_b        = slot_b;
  assign m_valid_a       = valid_a;
  assign m_take_b        = take_b;
  assign m_count_a       = count_a;
  assign m_count_b       = count_b;
  assign m_take          = take;
  assign m_hash_ptr      = hash_ptr_reg;

  // word layout {order, pointer, lane valid, lane context, lane exponent, contexts}
  wire [WORD_W-1:0] f1_word = sched_line_reg[SCHED_N];

  assign m_f1_ctx        = f1_word[2*CTX_W-1:0];
  assign m_f1_lane_exp   = f1_word[2*CTX_W+:3*LANES];
  assign m_f1_lane_ctx   = f1_word[2*CTX_W+3*LANES+:LANES];
  assign m_f1_lane_valid = f1_word[2*CTX_W+4*LANES+:LANES];
  assign m_f1_ptr        = f1_word[2*CTX_W+5*LANES+:4];
  assign m_f1_order      = f1_word[WORD_W-1];
  assign m_f0_ctx        = sched_line_reg[SCHED_N-1][2*CTX_W-1:0];
  assign m_early_ctx     = sched_line_reg[SCHED_N-2][2*CTX_W-1:0];

endmodule
