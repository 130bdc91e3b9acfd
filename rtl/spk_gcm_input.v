// ============================================================================
// spk_gcm_input.v : GCM input stage, TLP positions and beat readiness
// ============================================================================
module spk_gcm_input #(
    parameter DATA_W = 512,
    parameter LANES = 4,
    parameter SLOT_W = 4,
    parameter CNT_W = 6,
    parameter BLK_W = 16,
    parameter NB_W = 9,
    parameter [7:0] HASH_LIMIT = 6
) (
    input  wire                        clk,
    input  wire                        rst,
    // descriptor accepted this cycle
    input  wire                        s_accept_valid,
    input  wire [          SLOT_W-1:0] s_accept_slot,
    input  wire [                 5:0] s_accept_aad,
    input  wire [                12:0] s_accept_text,
    input  wire [            NB_W-1:0] s_accept_nba,
    input  wire [            NB_W-1:0] s_accept_nbt,
    input  wire [            NB_W-1:0] s_accept_nb,
    input  wire [           BLK_W-1:0] s_accept_ks_base,
    input  wire [           BLK_W-1:0] s_accept_hash_base,
    input  wire [           CNT_W-1:0] s_accept_count,
    // slot table fields of the start after next
    output wire [          SLOT_W-1:0] m_far_slot,
    input  wire [                 5:0] s_far_aad,
    input  wire [                12:0] s_far_text,
    input  wire [            NB_W-1:0] s_far_nba,
    input  wire [            NB_W-1:0] s_far_nbt,
    input  wire [            NB_W-1:0] s_far_nb,
    input  wire [           BLK_W-1:0] s_far_ks_base,
    input  wire [           BLK_W-1:0] s_far_hash_base,
    // keystream and GHASH progress
    input  wire [           BLK_W-1:0] s_ks_issued,
    // only the low bits of the pointer enter the backlog leads
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           BLK_W-1:0] s_hash_ptr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [            NB_W-1:0] s_hash_take,
    // data beat handshake
    input  wire                        s_beat_valid,
    output wire                        s_beat_ready,
    input  wire                        s_beat_sop,
    input  wire [$clog2(DATA_W/8)-1:0] s_beat_sop_byte,
    // the beat taken and the TLPs in it
    output wire                        m_old_here,
    output wire                        m_new_here,
    output wire [          SLOT_W-1:0] m_old_slot,
    output wire [          SLOT_W-1:0] m_new_slot,
    output wire [            NB_W-1:0] m_old_blocks,
    output wire [            NB_W-1:0] m_new_blocks,
    output wire                        m_old_ends,
    output wire                        m_new_ends,
    output wire [           CNT_W-1:0] m_sop_count,
    output wire [           BLK_W-1:0] m_ks_accepted,
    // fields of both TLPs for the beat pipeline
    output wire                        m_old_valid,
    output wire [                12:0] m_old_seen,
    output wire [                 5:0] m_old_aad,
    output wire [                 5:0] m_new_aad,
    output wire [                 1:0] m_old_nba_low,
    output wire [                 1:0] m_new_nba_low,
    output wire [                 3:0] m_old_ks_low,
    output wire [                 3:0] m_new_ks_low,
    output wire [                 3:0] m_old_hash_low,
    output wire [                 3:0] m_new_hash_low
);

  localparam BYTES = DATA_W / 8;
  localparam POS_W = $clog2(BYTES);

  // --------------------------------------------------------------------------
  // TLP positions within the beat
  // --------------------------------------------------------------------------
  reg [CNT_W-1:0] sop_count_reg;
  reg             cur_valid_reg;
  reg [     12:0] cur_seen_reg;
  reg [BLK_W-1:0] hash_done_reg;
  reg [BLK_W-1:0] ks_accepted_reg;
  reg             ready_old_reg;
  reg             ready_new_reg;

  assign s_beat_ready = ready_old_reg && (!s_beat_sop || ready_new_reg);

  // The slots of the TLP in progress, of the next start and of the one after
  // are kept as registers beside sop_count_reg, so every slot read of the
  // input stage starts from a flop.
  reg  [SLOT_W-1:0] old_slot_reg;
  reg  [SLOT_W-1:0] new_slot_reg;
  reg  [SLOT_W-1:0] after_slot_reg;

  wire              beat_fire = s_beat_valid && s_beat_ready;
  wire [SLOT_W-1:0] old_slot = old_slot_reg;
  wire [SLOT_W-1:0] new_slot = new_slot_reg;
  wire              old_here = beat_fire && cur_valid_reg;
  wire              new_here = beat_fire && s_beat_sop;

  // --------------------------------------------------------------------------
  // Slot records of the input stage
  // --------------------------------------------------------------------------
  // The accept-time fields of those three slots are copied into registers
  // as well. A record moves down on each start, the one after is read from
  // the slot table by a registered index, and a descriptor accepted into a
  // slot that has a record writes the record directly.
  localparam R_AAD = 0;
  localparam R_TOTAL = R_AAD + 6;
  localparam R_NBA = R_TOTAL + 14;
  localparam R_NBT = R_NBA + NB_W;
  localparam R_NB = R_NBT + NB_W;
  localparam R_KS = R_NB + NB_W;
  localparam R_HASH = R_KS + BLK_W;
  localparam R_KS_END = R_HASH + BLK_W;
  localparam R_HASH_END = R_KS_END + BLK_W;
  localparam REC_W = R_HASH_END + BLK_W;

  function [REC_W-1:0] slot_record;
    input [5:0] aad;
    input [12:0] text;
    input [NB_W-1:0] nba;
    input [NB_W-1:0] nbt;
    input [NB_W-1:0] nb;
    input [BLK_W-1:0] ks_base;
    input [BLK_W-1:0] hash_base;
    begin
      slot_record = {
        hash_base + {{(BLK_W - NB_W) {1'b0}}, nb},
        ks_base + {{(BLK_W - NB_W) {1'b0}}, nbt},
        hash_base,
        ks_base,
        nb,
        nbt,
        nba,
        {8'd0, aad} + {1'b0, text},
        aad
      };
    end
  endfunction

  // The end counts are needed only before a TLP starts.
  reg  [  SLOT_W-1:0] far_slot_reg;
  reg  [R_KS_END-1:0] old_rec_reg;
  reg  [   REC_W-1:0] new_rec_reg;
  reg  [   REC_W-1:0] after_rec_reg;

  wire [ REC_W-1:0] accept_rec = slot_record(
      s_accept_aad,
      s_accept_text,
      s_accept_nba,
      s_accept_nbt,
      s_accept_nb,
      s_accept_ks_base,
      s_accept_hash_base
  );
  wire [ REC_W-1:0] far_rec = slot_record(
      s_far_aad,
      s_far_text,
      s_far_nba,
      s_far_nbt,
      s_far_nb,
      s_far_ks_base,
      s_far_hash_base
  );
  wire accept_new = s_accept_valid && (s_accept_slot == (new_here ? after_slot_reg : new_slot_reg));
  wire accept_after = s_accept_valid && (s_accept_slot == (new_here ? far_slot_reg : after_slot_reg));

  always @(posedge clk) begin
    if (rst) begin
      far_slot_reg  <= {{(SLOT_W - 2) {1'b0}}, 2'd2};
      old_rec_reg   <= {R_KS_END{1'b0}};
      new_rec_reg   <= {REC_W{1'b0}};
      after_rec_reg <= {REC_W{1'b0}};
    end else begin
      if (new_here) begin
        far_slot_reg <= far_slot_reg + 1'b1;
        old_rec_reg  <= new_rec_reg[R_KS_END-1:0];
      end
      if (accept_new) begin
        new_rec_reg <= accept_rec;
      end else if (new_here) begin
        new_rec_reg <= after_rec_reg;
      end
      if (accept_after) begin
        after_rec_reg <= accept_rec;
      end else if (new_here) begin
        after_rec_reg <= far_rec;
      end
    end
  end

  wire [      5:0] old_aad = old_rec_reg[R_AAD+:6];
  wire [     13:0] old_total = old_rec_reg[R_TOTAL+:14];
  wire [ NB_W-1:0] old_nba = old_rec_reg[R_NBA+:NB_W];
  wire [ NB_W-1:0] old_nbt = old_rec_reg[R_NBT+:NB_W];
  wire [ NB_W-1:0] old_nb = old_rec_reg[R_NB+:NB_W];
  wire [BLK_W-1:0] old_ks_base = old_rec_reg[R_KS+:BLK_W];
  wire [BLK_W-1:0] old_hash_base = old_rec_reg[R_HASH+:BLK_W];
  wire [      5:0] new_aad = new_rec_reg[R_AAD+:6];
  wire [     13:0] new_total = new_rec_reg[R_TOTAL+:14];
  wire [ NB_W-1:0] new_nba = new_rec_reg[R_NBA+:NB_W];
  wire [ NB_W-1:0] new_nbt = new_rec_reg[R_NBT+:NB_W];
  wire [ NB_W-1:0] new_nb = new_rec_reg[R_NB+:NB_W];
  wire [BLK_W-1:0] new_ks_base = new_rec_reg[R_KS+:BLK_W];
  wire [BLK_W-1:0] new_hash_base = new_rec_reg[R_HASH+:BLK_W];
  wire [BLK_W-1:0] new_ks_end = new_rec_reg[R_KS_END+:BLK_W];
  wire [BLK_W-1:0] new_hash_end = new_rec_reg[R_HASH_END+:BLK_W];
  wire [ NB_W-1:0] after_nbt = after_rec_reg[R_NBT+:NB_W];
  wire [BLK_W-1:0] after_ks_base = after_rec_reg[R_KS+:BLK_W];

  // bytes of a TLP seen after this beat, completed GHASH blocks, text blocks
  function [12:0] seen_after;
    input [12:0] seen;
    input [13:0] span;
    input [13:0] total;
    reg [13:0] reach;
    begin
      reach = {1'b0, seen} + span;
      seen_after = (reach >= total) ? total[12:0] : reach[12:0];
    end
  endfunction

  function [NB_W-1:0] blocks_done;
    input [12:0] seen;
    input [5:0] aad;
    input [13:0] total;
    input [NB_W-1:0] nba;
    input [NB_W-1:0] nb;
    // Bits 3:0 index the byte within a block and are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [12:0] text_seen;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      text_seen = seen - {7'd0, aad};
      if ({1'b0, seen} == total) blocks_done = nb;
      else if (seen >= {7'd0, aad}) blocks_done = nba + text_seen[12:4];
      else blocks_done = {3'd0, seen[9:4]};
    end
  endfunction

  function [NB_W-1:0] text_blocks_done;
    input [12:0] seen;
    input [5:0] aad;
    input [13:0] total;
    input [NB_W-1:0] nbt;
    // Bits 3:0 index the byte within a block and are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [12:0] text_seen;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      text_seen = seen - {7'd0, aad};
      if ({1'b0, seen} == total) text_blocks_done = nbt;
      else if (seen > {7'd0, aad}) text_blocks_done = text_seen[12:4];
      else text_blocks_done = {NB_W{1'b0}};
    end
  endfunction

  wire [13:0] new_span = BYTES[13:0] - {{(14 - POS_W) {1'b0}}, s_beat_sop_byte};
  // The outcome of the next beat of the TLP in progress depends on registers
  // only, so it is worked out a cycle ahead and kept in registers (see the
  // lookahead below).
  reg              old_ends_reg;
  reg  [ NB_W-1:0] old_blocks_reg;
  reg  [ NB_W-1:0] old_text_blocks_reg;
  reg  [ NB_W-1:0] need_stay_reg;
  reg  [ NB_W-1:0] need_old_reg;

  wire [12:0] new_after = seen_after(13'd0, new_span, new_total);
  wire old_ends = old_ends_reg;
  wire new_ends = ({1'b0, new_after} == new_total);
  wire [NB_W-1:0] old_blocks = old_blocks_reg;
  wire [NB_W-1:0] new_blocks = blocks_done(new_after, new_aad, new_total, new_nba, new_nb);
  wire [NB_W-1:0] old_text_blocks = old_text_blocks_reg;

  // --------------------------------------------------------------------------
  // Beat readiness
  // --------------------------------------------------------------------------
  // A beat is taken when the GHASH backlog is small and every keystream block
  // it may need was issued at least two cycles earlier, so both meet it at
  // fixed latency. A block issued at cycle i is in the ring from i + 15 and
  // the beat taken at cycle a reads the ring at a + 13.
  //
  // The state after the beat is one of three: unchanged, the TLP in progress
  // moved on by a beat, or a new TLP started. Readiness is worked out for all
  // three from registers and the beat handshake picks one at the end, which
  // keeps the slot reads and the arithmetic off the handshake path.
  function [NB_W-1:0] blocks_needed;
    input [12:0] seen;
    input [5:0] aad;
    input [NB_W-1:0] nbt;
    reg [12:0] text_seen;
    // Bits 3:0 index the byte within a block and are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    reg [12:0] reach;
    /* verilator lint_on UNUSEDSIGNAL */
    reg [NB_W-1:0] reach_blocks;
    begin
      text_seen = seen - {7'd0, aad};
      reach = (seen > {7'd0, aad}) ? text_seen + BYTES[12:0] - 13'd1 : BYTES[12:0] - 13'd1;
      reach_blocks = reach[12:4] + 1'b1;
      blocks_needed = (reach_blocks > nbt) ? nbt : reach_blocks;
    end
  endfunction

  function [NB_W-1:0] first_blocks_needed;
    input [NB_W-1:0] nbt;
    begin
      first_blocks_needed = (nbt > LANES) ? LANES : nbt;
    end
  endfunction

  function covered;
    input [BLK_W-1:0] avail;
    input [NB_W-1:0] need;
    reg [BLK_W-1:0] margin;
    begin
      margin  = avail - {{(BLK_W - NB_W) {1'b0}}, need};
      covered = !margin[BLK_W-1];
    end
  endfunction

  wire [BLK_W-1:0] avail_old = s_ks_issued - old_ks_base;
  wire [BLK_W-1:0] avail_new = s_ks_issued - new_ks_base;
  wire [BLK_W-1:0] avail_after = s_ks_issued - after_ks_base;

  wire [NB_W-1:0] need_stay = need_stay_reg;
  wire [NB_W-1:0] need_old = need_old_reg;
  wire [NB_W-1:0] first_need_new = first_blocks_needed(new_nbt);
  wire [NB_W-1:0] first_need_after = first_blocks_needed(after_nbt);

  wire [CNT_W-1:0] waiting_stay = s_accept_count - sop_count_reg;
  wire [CNT_W-1:0] waiting_new = waiting_stay - 1'b1;

  // GHASH backlog after this cycle. The blocks the schedule takes in this
  // cycle are known late, so the limit is tested for every count from 0 to
  // LANES and the count selects the result.
  //
  // The leads are taken modulo 2^LEAD_W to keep a 16-bit carry chain off the
  // ready path. A lead that is selected is never negative and stays below
  // 2^(LEAD_W-1), so the low bits give the same answer.
  localparam LEAD_W = 8;

  wire [LEAD_W-1:0] ptr_low = s_hash_ptr[LEAD_W-1:0];
  wire [LEAD_W-1:0] lead_stay = hash_done_reg[LEAD_W-1:0] - ptr_low;
  wire [LEAD_W-1:0] lead_old = old_hash_base[LEAD_W-1:0] - ptr_low +
      old_blocks[LEAD_W-1:0];

  function hash_room;
    input [LEAD_W-1:0] lead;
    input [NB_W-1:0] take;
    integer count;
    begin
      hash_room = 1'b0;
      for (count = 0; count <= LANES; count = count + 1) begin
        if (take == count[NB_W-1:0]) begin
          hash_room = (lead >= count[LEAD_W-1:0]) && (lead <= count[LEAD_W-1:0] + HASH_LIMIT);
        end
      end
    end
  endfunction

  // A start is worked out for every block count that the span of its first
  // beat can give, because the span arrives late with the beat. A TLP that
  // goes on past the beat has only a few blocks in it, and the span selects
  // among the results.
  localparam SPAN_W = POS_W + 1;
  localparam SMALL_N = 16;

  wire [ 7:0] span = {{(8 - SPAN_W) {1'b0}}, new_span[SPAN_W-1:0]};
  wire [ 7:0] span_aad = {2'd0, new_aad};
  // Bits 3:0 index the byte within a block and are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 7:0] span_text = span - span_aad;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        new_fits = (new_total <= {6'd0, span});
  wire [ 3:0] small_blocks = (span >= span_aad) ? new_nba[3:0] + {1'b0, span_text[6:4]} :
      {1'b0, span[6:4]};
  wire [ 2:0] small_text_blocks = (span > span_aad) ? span_text[6:4] : 3'd0;

  wire [LEAD_W-1:0] lead_new_base = new_hash_base[LEAD_W-1:0] - ptr_low;
  wire [SMALL_N-1:0] room_small;
  wire [SMALL_N-1:0] cover_small;

  genvar option;
  generate
    for (option = 0; option < SMALL_N; option = option + 1) begin : g_small
      assign room_small[option] = hash_room(lead_new_base + option[LEAD_W-1:0], s_hash_take);
      assign cover_small[option] = covered(avail_new, option);
    end
  endgenerate

  // Readiness after a start is also worked out for every start byte, and the
  // start byte of the beat selects it.
  wire room_fit = hash_room(new_hash_end[LEAD_W-1:0] - ptr_low, s_hash_take);
  wire cover_all = covered(avail_new, new_nbt);
  wire [BYTES-1:0] start_ok_at;

  genvar position;
  generate
    for (position = 0; position < BYTES; position = position + 1) begin : g_start
      localparam integer START_BYTES = BYTES - position;
      localparam [7:0] START_SPAN = START_BYTES[7:0];

      wire [7:0] text = START_SPAN - span_aad;
      wire fits = (new_total <= {6'd0, START_SPAN});
      wire [3:0] blocks = (START_SPAN >= span_aad) ? new_nba[3:0] + {1'b0, text[6:4]} :
          {1'b0, START_SPAN[6:4]};
      // Bits 3:0 index the byte within a block and are not needed here.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [7:0] reach = (START_SPAN > span_aad) ? text + BYTES[7:0] - 8'd1 : BYTES[7:0] - 8'd1;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [3:0] need = reach[7:4] + 1'b1;
      wire room = fits ? room_fit : room_small[blocks];
      wire covers = fits || (({5'd0, need} > new_nbt) ? cover_all : cover_small[need]);

      assign start_ok_at[position] = room && covers;
    end
  endgenerate

  // The end counts of a TLP that fits come with its record. A few blocks are
  // added to the base by carry select, so only four bits wait for the span.
  wire [           4:0] hash_low = {1'b0, new_hash_base[3:0]} + {1'b0, small_blocks};
  wire [           4:0] ks_low = {1'b0, new_ks_base[3:0]} + {2'b0, small_text_blocks};
  wire [BLK_W-1:4] hash_high_next = new_hash_base[BLK_W-1:4] + 1'b1;
  wire [BLK_W-1:4] ks_high_next = new_ks_base[BLK_W-1:4] + 1'b1;
  wire [BLK_W-1:0] hash_done_new = new_fits ? new_hash_end :
      {hash_low[4] ? hash_high_next : new_hash_base[BLK_W-1:4], hash_low[3:0]};
  wire [BLK_W-1:0] ks_accepted_new = new_fits ? new_ks_end :
      {ks_low[4] ? ks_high_next : new_ks_base[BLK_W-1:4], ks_low[3:0]};

  wire old_ok_stay = hash_room(lead_stay, s_hash_take) &&
      (!cur_valid_reg || covered(avail_old, need_stay));
  wire old_ok_old = hash_room(lead_old, s_hash_take) && (old_ends || covered(avail_old, need_old));
  wire old_ok_new = start_ok_at[s_beat_sop_byte];
  wire new_ok_stay = (waiting_stay != 0) && !waiting_stay[CNT_W-1] &&
      covered(avail_new, first_need_new);
  wire new_ok_new = (waiting_new != 0) && !waiting_new[CNT_W-1] &&
      covered(avail_after, first_need_after);

  wire ready_old_next = new_here ? old_ok_new : old_here ? old_ok_old : old_ok_stay;
  wire ready_new_next = new_here ? new_ok_new : new_ok_stay;

  // --------------------------------------------------------------------------
  // Lookahead of the next beat of the TLP in progress
  // --------------------------------------------------------------------------
  // After a beat that continues a TLP, its next beat starts BYTES further on.
  // After a start, the new TLP's next beat starts at the span.
  wire [12:0] seen_old_next = cur_seen_reg + BYTES[12:0];
  wire [12:0] after_old_next = seen_after(seen_old_next, BYTES[13:0], old_total);
  wire [12:0] after_new_next = seen_after(new_span[12:0], BYTES[13:0], new_total);

  always @(posedge clk) begin
    if (rst) begin
      old_ends_reg        <= 1'b0;
      old_blocks_reg      <= {NB_W{1'b0}};
      old_text_blocks_reg <= {NB_W{1'b0}};
      need_stay_reg       <= {NB_W{1'b0}};
      need_old_reg        <= {NB_W{1'b0}};
    end else if (new_here) begin
      old_ends_reg        <= ({1'b0, after_new_next} == new_total);
      old_blocks_reg      <= blocks_done(after_new_next, new_aad, new_total, new_nba, new_nb);
      old_text_blocks_reg <= text_blocks_done(after_new_next, new_aad, new_total, new_nbt);
      need_stay_reg       <= blocks_needed(new_span[12:0], new_aad, new_nbt);
      need_old_reg        <= blocks_needed(new_span[12:0] + BYTES[12:0], new_aad, new_nbt);
    end else if (old_here) begin
      old_ends_reg        <= ({1'b0, after_old_next} == old_total);
      old_blocks_reg      <= blocks_done(after_old_next, old_aad, old_total, old_nba, old_nb);
      old_text_blocks_reg <= text_blocks_done(after_old_next, old_aad, old_total, old_nbt);
      need_stay_reg       <= need_old_reg;
      need_old_reg        <= blocks_needed(seen_old_next + BYTES[12:0], old_aad, old_nbt);
    end
  end

  // state after this beat
  reg cur_valid_next;
  reg [12:0] cur_seen_next;
  reg [BLK_W-1:0] ks_accepted_next;

  always @(*) begin
    cur_valid_next   = cur_valid_reg;
    cur_seen_next    = cur_seen_reg;
    ks_accepted_next = ks_accepted_reg;
    if (new_here) begin
      cur_valid_next = !new_fits;
      cur_seen_next = new_span[12:0];
      ks_accepted_next = ks_accepted_new;
    end else if (old_here) begin
      cur_valid_next = !old_ends;
      cur_seen_next = cur_seen_reg + BYTES[12:0];
      ks_accepted_next = old_ks_base + {{(BLK_W - NB_W) {1'b0}}, old_text_blocks};
    end
  end

  // Every TLP before the current one is complete, so the GHASH block count
  // is the current TLP's base plus its own blocks done. This keeps the slot
  // compare count out of the sum.
  wire [BLK_W-1:0] hash_done_old = old_hash_base + {{(BLK_W - NB_W) {1'b0}}, old_blocks};
  wire [BLK_W-1:0] hash_done_next = new_here ? hash_done_new :
      old_here ? hash_done_old : hash_done_reg;
  wire [CNT_W-1:0] sop_count_next = sop_count_reg + {{(CNT_W - 1) {1'b0}}, new_here};

  always @(posedge clk) begin
    if (rst) begin
      sop_count_reg   <= {CNT_W{1'b0}};
      old_slot_reg    <= {SLOT_W{1'b1}};
      new_slot_reg    <= {SLOT_W{1'b0}};
      after_slot_reg  <= {{(SLOT_W - 1) {1'b0}}, 1'b1};
      cur_valid_reg   <= 1'b0;
      cur_seen_reg    <= 13'd0;
      hash_done_reg   <= {BLK_W{1'b0}};
      ks_accepted_reg <= {BLK_W{1'b0}};
    end else begin
      sop_count_reg   <= sop_count_next;
      if (new_here) begin
        old_slot_reg   <= new_slot_reg;
        new_slot_reg   <= after_slot_reg;
        after_slot_reg <= after_slot_reg + 1'b1;
      end
      cur_valid_reg   <= cur_valid_next;
      cur_seen_reg    <= cur_seen_next;
      hash_done_reg   <= hash_done_next;
      ks_accepted_reg <= ks_accepted_next;
    end
  end


  always @(posedge clk) begin
    if (rst) begin
      ready_old_reg <= 1'b0;
      ready_new_reg <= 1'b0;
    end else begin
      ready_old_reg <= ready_old_next;
      ready_new_reg <= ready_new_next;
    end
  end

  assign m_far_slot     = far_slot_reg;
  assign m_old_here     = old_here;
  assign m_new_here     = new_here;
  assign m_old_slot     = old_slot;
  assign m_new_slot     = new_slot;
  assign m_old_blocks   = old_blocks;
  assign m_new_blocks   = new_blocks;
  assign m_old_ends     = old_ends;
  assign m_new_ends     = new_ends;
  assign m_sop_count    = sop_count_reg;
  assign m_ks_accepted  = ks_accepted_reg;
  assign m_old_valid    = cur_valid_reg;
  assign m_old_seen     = cur_seen_reg;
  assign m_old_aad      = old_aad;
  assign m_new_aad      = new_aad;
  assign m_old_nba_low  = old_nba[1:0];
  assign m_new_nba_low  = new_nba[1:0];
  assign m_old_ks_low   = old_ks_base[3:0];
  assign m_new_ks_low   = new_ks_base[3:0];
  assign m_old_hash_low = old_hash_base[3:0];
  assign m_new_hash_low = new_hash_base[3:0];

endmodule
