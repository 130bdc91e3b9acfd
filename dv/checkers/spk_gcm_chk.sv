// ============================================================================
// spk_gcm_chk.sv : handshake and invariant assertions for spk_gcm
// ============================================================================
module spk_gcm_chk #(
    parameter DATA_W  = 512,
    parameter LANES   = 4,
    parameter KEY_W   = 7,
    parameter SLOT_W  = 4,
    parameter CNT_W   = 6,
    parameter BLK_W   = 16,
    parameter LATENCY    = 15,
    parameter HASH_INPUT = 0,
    parameter TAG_GAP    = ((HASH_INPUT != 0) ? 2 : 4) + ((LANES == 4) ? 0 : 2)
) (
    input logic                        clk,
    input logic                        rst,
    // ports
    input logic                        s_msg_valid,
    input logic                        s_msg_ready,
    input logic [           KEY_W-1:0] s_msg_key,
    input logic [                95:0] s_msg_iv,
    input logic [                 5:0] s_msg_aad_bytes,
    input logic [                12:0] s_msg_text_bytes,
    input logic                        s_msg_decrypt,
    input logic                        s_msg_late_discard,
    input logic                        s_msg_discard,
    input logic                        s_beat_valid,
    input logic                        s_beat_ready,
    input logic [          DATA_W-1:0] s_beat_data,
    input logic [        DATA_W/8-1:0] s_beat_aad_mask,
    input logic [        DATA_W/8-1:0] s_beat_text_mask,
    input logic                        s_beat_sop,
    input logic                        s_disc_valid,
    input logic                        m_beat_valid,
    input logic                        m_tag_valid,
    input logic                        beat_ends_old,
    input logic                        beat_ends_new,
    input logic [                14:0] ks_rk_rd_en,
    input logic                        ks_h_rd_en,
    input logic                        ks_gap_req,
    input logic                        ks_gap_grant,
    // internal state
    input logic [           CNT_W-1:0] accept_count,
    input logic [           CNT_W-1:0] finish_count,
    input logic [           CNT_W-1:0] sop_count,
    input logic [            SLOT_W:0] late_head,
    input logic [            SLOT_W:0] late_tail,
    input logic [           BLK_W-1:0] ks_issued,
    input logic [           BLK_W-1:0] ks_accepted,
    input logic [           BLK_W-1:0] hash_backlog,
    input logic [                 2:0] tag_head,
    input logic [                 2:0] tag_tail,
    input logic [                14:0] key_load,
    input logic [                14:0] key_parity,
    input logic [        15*LANES-1:0] stage_valid,
    input logic [        15*LANES-1:0] stage_parity,
    input logic [ 15*LANES*SLOT_W-1:0] stage_slot,
    input logic [                15:0] hash_clear,
    input logic [               255:0] hash_write,
    // beat positions derived from the descriptor lengths
    input logic                        old_valid,
    input logic [                12:0] old_seen,
    input logic [                12:0] old_after,
    input logic [                 5:0] old_aad,
    input logic [                12:0] new_after,
    input logic [                 5:0] new_aad,
    input logic [$clog2(DATA_W/8)-1:0] s_beat_sop_byte,
    // slot indices kept beside the start count
    input logic [          SLOT_W-1:0] old_slot,
    input logic [          SLOT_W-1:0] new_slot,
    input logic [          SLOT_W-1:0] after_slot,
    // block counts of the two oldest TLPs still issuing
    input logic [           CNT_W-1:0] gen_msg,
    input logic [                 8:0] issue_nbt0,
    input logic [                 8:0] issue_nbt1,
    input logic [                 8:0] table_nbt0,
    input logic [                 8:0] table_nbt1,
    // GHASH blocks the schedule takes this cycle
    input logic [                 8:0] hash_take,
    // full-width backlog leads: stay, old, start base, start end
    input logic [         4*BLK_W-1:0] hash_leads,
    // slot records of the input stage against the slot table
    input logic [    3*(BLK_W+14)-1:0] record_fields,
    input logic [    3*(BLK_W+14)-1:0] table_fields,
    // a start worked out by its span against the plain arithmetic
    input logic                        start_fits,
    input logic                        start_ends,
    input logic [                 8:0] start_blocks,
    input logic [                 8:0] start_blocks_plain,
    // lookahead of the TLP in progress against the plain arithmetic
    input logic [                28:0] look_fields,
    input logic [                28:0] look_fields_plain
);

  localparam SLOT_N = 1 << SLOT_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_msg_hold :
  assert property (s_msg_valid && !s_msg_ready |=> s_msg_valid && $stable(
      {s_msg_key, s_msg_iv, s_msg_aad_bytes, s_msg_text_bytes,
                            s_msg_decrypt, s_msg_late_discard, s_msg_discard}
  ));

  a_hash_input_decrypts :
  assert property (s_msg_valid && HASH_INPUT != 0 |-> s_msg_decrypt);

  a_msg_lengths :
  assert property (s_msg_valid |-> s_msg_aad_bytes <= 32 && s_msg_text_bytes <= 4096);

  a_beat_hold :
  assert property (s_beat_valid && !s_beat_ready |=> s_beat_valid && $stable(
      {s_beat_data, s_beat_aad_mask, s_beat_text_mask, s_beat_sop}
  ));

  a_beat_masks :
  assert property (s_beat_valid |-> (s_beat_aad_mask & s_beat_text_mask) == 0);

  // a TLP starts only after its descriptor
  a_sop_after_descriptor :
  assert property (s_beat_valid && s_beat_ready && s_beat_sop |-> accept_count != sop_count);

  // one late decision per late TLP, in order
  a_disc_expected :
  assert property (s_disc_valid |-> late_head != late_tail);

  // A late decision is due by the first output beat of its TLP, two cycles
  // earlier when the input is hashed.
  localparam DISC_DUE = LATENCY - 2 * HASH_INPUT;

  logic       late_of        [1 << CNT_W];
  logic       late_line      [DISC_DUE+1];
  logic [31:0] late_due_count;
  logic [31:0] late_done_count;

  always_ff @(posedge clk) begin
    if (s_msg_valid && s_msg_ready) late_of[accept_count] <= s_msg_late_discard;
    if (rst) begin
      for (int k = 0; k <= DISC_DUE; k++) late_line[k] <= 1'b0;
      late_due_count  <= '0;
      late_done_count <= '0;
    end else begin
      late_line[0] <= s_beat_valid && s_beat_ready && s_beat_sop && late_of[sop_count];
      for (int k = 1; k <= DISC_DUE; k++) late_line[k] <= late_line[k-1];
      late_due_count  <= late_due_count + 32'(late_line[DISC_DUE]);
      late_done_count <= late_done_count + 32'(s_disc_valid);
    end
  end

  a_disc_in_time :
  assert property (late_done_count >= late_due_count + 32'(late_line[DISC_DUE]));

  // The masks must match the positions implied by the lengths, since the
  // aligner places bytes by length and start byte.
  localparam BYTES = DATA_W / 8;
  logic [BYTES-1:0] expect_aad;
  logic [BYTES-1:0] expect_text;

  always_comb begin
    expect_aad  = '0;
    expect_text = '0;
    for (int p = 0; p < BYTES; p++) begin
      int first;
      int offset;
      first  = int'(s_beat_sop_byte);
      offset = int'(old_seen) + p;
      if (old_valid && (!s_beat_sop || p < first) && offset < int'(old_after)) begin
        if (offset < int'(old_aad)) expect_aad[p] = 1'b1;
        else expect_text[p] = 1'b1;
      end
      offset = p - first;
      if (s_beat_sop && p >= first && offset < int'(new_after)) begin
        if (offset < int'(new_aad)) expect_aad[p] = 1'b1;
        else expect_text[p] = 1'b1;
      end
    end
  end

  a_beat_positions :
  assert property (s_beat_valid && s_beat_ready |->
                   s_beat_aad_mask == expect_aad && s_beat_text_mask == expect_text);

  // fixed latency, no backpressure on the output
  a_latency_on :
  assert property (s_beat_valid && s_beat_ready |-> ##LATENCY m_beat_valid);

  a_latency_off :
  assert property (!(s_beat_valid && s_beat_ready) |-> ##LATENCY !m_beat_valid);

  // --------------------------------------------------------------------------
  // Tag gap
  // --------------------------------------------------------------------------
  // The TLPs that end in a beat taken at cycle a end on the output at
  // a + LATENCY. Each tag comes in TLP order, no earlier than that last beat
  // and at most TAG_GAP cycles after it.
  logic [1:0] end_line[LATENCY];
  logic [CNT_W-1:0] out_end_count;
  logic [CNT_W-1:0] tag_count;
  logic [31:0] cycle;
  logic [31:0] end_cycle[1 << CNT_W];
  logic [1:0] out_ends;

  assign out_ends = end_line[LATENCY-1];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int k = 0; k < LATENCY; k++) end_line[k] <= 2'd0;
      out_end_count <= '0;
      tag_count <= '0;
      cycle <= '0;
    end else begin
      end_line[0] <= {1'b0, beat_ends_old} + {1'b0, beat_ends_new};
      for (int k = 1; k < LATENCY; k++) end_line[k] <= end_line[k-1];
      for (int k = 0; k < 2; k++) begin
        if (k < int'(out_ends)) end_cycle[CNT_W'(out_end_count+k)] <= cycle;
      end
      out_end_count <= out_end_count + CNT_W'(out_ends);
      tag_count <= tag_count + CNT_W'(m_tag_valid);
      cycle <= cycle + 1;
    end
  end

  logic tag_ok;
  always_comb begin
    if (tag_count == out_end_count) begin
      // the only TLP that may be finishing ends on the output this cycle
      tag_ok = (out_ends != 2'd0);
    end else begin
      tag_ok = (cycle - end_cycle[tag_count] <= TAG_GAP);
    end
  end

  a_tag_gap :
  assert property (m_tag_valid |-> tag_ok);

  // --------------------------------------------------------------------------
  // Key store protocol
  // --------------------------------------------------------------------------
  a_grant_pulse :
  assert property (ks_gap_grant |=> !ks_gap_grant);

  a_grant_no_start :
  assert property (ks_gap_grant |-> !s_msg_ready);

  a_grant_bound :
  assert property (ks_gap_req && !ks_gap_grant |=> ks_gap_grant);

  a_grant_no_h_read :
  assert property (ks_gap_grant |-> !ks_h_rd_en);

  a_start_reads :
  assert property (ks_h_rd_en |-> ks_rk_rd_en[0]);

  genvar stage;
  generate
    for (stage = 0; stage < 15; stage = stage + 1) begin : g_wave
      a_grant_no_rk_read :
      assert property (ks_gap_grant |-> ##stage !ks_rk_rd_en[stage]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // One key per stage per TLP
  // --------------------------------------------------------------------------
  // Shadow of which TLP owns each stage key slot, loaded with the key itself.
  logic [CNT_W-1:0] start_msg_reg[1:15];
  logic [CNT_W-1:0] owner_reg[15][2];

  always_ff @(posedge clk) begin
    start_msg_reg[1] <= accept_count;
    for (int k = 2; k <= 15; k++) start_msg_reg[k] <= start_msg_reg[k-1];
    for (int k = 0; k < 15; k++) begin
      if (key_load[k]) owner_reg[k][key_parity[k]] <= start_msg_reg[k+1];
    end
  end

  // A stage uses the key being loaded in the same cycle. The owner is kept
  // in a net rather than a function, because a function called from an
  // assertion reads the module's variables after the edge in the event
  // simulator.
  logic [CNT_W-1:0] owner_now[15][2];

  always_comb begin
    for (int k = 0; k < 15; k++) begin
      for (int parity = 0; parity < 2; parity++) begin
        owner_now[k][parity] = (key_load[k] && key_parity[k] == parity) ?
            start_msg_reg[k+1] : owner_reg[k][parity];
      end
    end
  end

  generate
    for (stage = 0; stage < 15; stage = stage + 1) begin : g_owner
      for (genvar lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam INDEX = stage * LANES + lane;
        a_key_owner :
        assert property (stage_valid[INDEX] |->
                         owner_now[stage][stage_parity[INDEX]][SLOT_W-1:0] ==
                         stage_slot[SLOT_W*INDEX+:SLOT_W]);
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  a_slots :
  assert property (CNT_W'(accept_count - finish_count) <= SLOT_N);

  a_keystream_credit :
  assert property (BLK_W'(ks_issued - ks_accepted) <= 16);

  a_hash_backlog :
  assert property (hash_backlog <= 14);

  a_tag_queue :
  assert property (3'(tag_tail - tag_head) <= 3'd4);

  // --------------------------------------------------------------------------
  // Copies of slot fields
  // --------------------------------------------------------------------------
  a_old_slot :
  assert property (old_slot == SLOT_W'(sop_count - 1'b1));

  a_new_slot :
  assert property (new_slot == SLOT_W'(sop_count));

  a_after_slot :
  assert property (after_slot == SLOT_W'(sop_count + 1'b1));

  a_issue_nbt0 :
  assert property (CNT_W'(accept_count - gen_msg) >= 1 |-> issue_nbt0 == table_nbt0);

  // each record holds its slot's key-stream base and length once accepted
  a_old_record :
  assert property (old_valid |->
      record_fields[0+:BLK_W+14] == table_fields[0+:BLK_W+14]);

  a_new_record :
  assert property (CNT_W'(accept_count - sop_count) >= 1 |->
      record_fields[BLK_W+14+:BLK_W+14] == table_fields[BLK_W+14+:BLK_W+14]);

  a_after_record :
  assert property (CNT_W'(accept_count - sop_count) >= 2 |->
      record_fields[2*(BLK_W+14)+:BLK_W+14] == table_fields[2*(BLK_W+14)+:BLK_W+14]);

  a_start_fits :
  assert property (s_beat_valid && s_beat_sop && accept_count != sop_count |->
      start_fits == start_ends && start_blocks == start_blocks_plain);

  a_lookahead :
  assert property (old_valid |-> look_fields == look_fields_plain);

  a_hash_take :
  assert property (hash_take <= LANES);

  // The ready logic keeps eight bits of each lead, so a lead that can be
  // selected must stay below 128, with room for a start's 15 blocks. The end
  // of a starting TLP counts only when it fits in the beat.
  a_lead_stay :
  assert property (hash_leads[0+:BLK_W] < 128);

  a_lead_old :
  assert property (old_valid |-> hash_leads[BLK_W+:BLK_W] < 128);

  a_lead_start :
  assert property (s_beat_valid && s_beat_sop && accept_count != sop_count |->
      hash_leads[2*BLK_W+:BLK_W] < 112 && (!start_fits || hash_leads[3*BLK_W+:BLK_W] < 128));

  a_issue_nbt1 :
  assert property (CNT_W'(accept_count - gen_msg) >= 2 |-> issue_nbt1 == table_nbt1);

  // the GHASH ring never takes a write into a block being read out
  generate
    for (stage = 0; stage < 16; stage = stage + 1) begin : g_ring
      a_ring_clear :
      assert property (hash_clear[stage] |-> hash_write[16*stage+:16] == 16'd0);
    end
  endgenerate

endmodule

bind spk_gcm spk_gcm_chk #(
    .DATA_W    (DATA_W),
    .LANES     (LANES),
    .KEY_W     (KEY_W),
    .SLOT_W    (SLOT_W),
    .CNT_W     (CNT_W),
    .BLK_W     (BLK_W),
    .HASH_INPUT(HASH_INPUT)
) u_gcm_chk (
    .clk               (clk),
    .rst               (rst),
    .s_msg_valid       (s_msg_valid),
    .s_msg_ready       (s_msg_ready),
    .s_msg_key         (s_msg_key),
    .s_msg_iv          (s_msg_iv),
    .s_msg_aad_bytes   (s_msg_aad_bytes),
    .s_msg_text_bytes  (s_msg_text_bytes),
    .s_msg_decrypt     (s_msg_decrypt),
    .s_msg_late_discard(s_msg_late_discard),
    .s_msg_discard     (s_msg_discard),
    .s_beat_valid      (s_beat_valid),
    .s_beat_ready      (s_beat_ready),
    .s_beat_data       (s_beat_data),
    .s_beat_aad_mask   (s_beat_aad_mask),
    .s_beat_text_mask  (s_beat_text_mask),
    .s_beat_sop        (s_beat_sop),
    .s_disc_valid      (s_disc_valid),
    .m_beat_valid      (m_beat_valid),
    .m_tag_valid       (m_tag_valid),
    .beat_ends_old     (old_here && old_ends),
    .beat_ends_new     (new_here && new_ends),
    .ks_rk_rd_en       (ks_rk_rd_en),
    .ks_h_rd_en        (ks_h_rd_en),
    .ks_gap_req        (ks_gap_req),
    .ks_gap_grant      (ks_gap_grant),
    .accept_count      (accept_count_reg),
    .finish_count      (finish_count_reg),
    .sop_count         (sop_count),
    .late_head         (late_head_reg),
    .late_tail         (late_tail_reg),
    .ks_issued         (u_issue.ks_issued_reg),
    .ks_accepted       (ks_accepted),
    .hash_backlog      (u_input.hash_done_next - u_sched.hash_ptr_next),
    .tag_head          (u_tag_queue.tag_head_reg),
    .tag_tail          (u_tag_queue.tag_tail_reg),
    .key_load          (key_load),
    .key_parity        (key_parity),
    .stage_valid       (u_keystream.stage_valid),
    .stage_parity      (u_keystream.stage_parity),
    .stage_slot        (u_keystream.stage_slot),
    .hash_clear        (u_beat.u_align.ring_clear),
    .hash_write        (u_beat.u_align.ring_we),
    .old_valid         (old_valid),
    .old_seen          (old_seen),
    .old_after         (u_input.seen_after(old_seen, BYTES[13:0], u_input.old_total)),
    .old_aad           (slot_aad_reg[old_slot]),
    .new_after         (u_input.new_after),
    .new_aad           (slot_aad_reg[new_slot]),
    .s_beat_sop_byte   (s_beat_sop_byte),
    .old_slot          (u_input.old_slot_reg),
    .new_slot          (u_input.new_slot_reg),
    .after_slot        (u_input.after_slot_reg),
    .gen_msg           (gen_msg),
    .issue_nbt0        (u_issue.nbt0_reg),
    .issue_nbt1        (u_issue.nbt1_reg),
    .table_nbt0        (slot_nbt_reg[gen_msg[SLOT_W-1:0]]),
    .table_nbt1        (slot_nbt_reg[SLOT_W'(gen_msg + 1'b1)]),
    .hash_take         (hash_take),
    .hash_leads        ({u_input.new_hash_end - hash_ptr, u_input.new_hash_base - hash_ptr,
                         u_input.old_hash_base - hash_ptr + {{(BLK_W - NB_W) {1'b0}}, old_blocks},
                         u_input.hash_done_reg - hash_ptr}),
    .record_fields     ({u_input.after_ks_base, u_input.after_rec_reg[u_input.R_TOTAL+:14],
                         u_input.new_ks_base, u_input.new_total, u_input.old_ks_base,
                         u_input.old_total}),
    .table_fields      ({slot_ks_base_reg[u_input.after_slot_reg],
                         {8'd0, slot_aad_reg[u_input.after_slot_reg]} +
                         {1'b0, slot_text_reg[u_input.after_slot_reg]},
                         slot_ks_base_reg[u_input.new_slot_reg],
                         {8'd0, slot_aad_reg[u_input.new_slot_reg]} +
                         {1'b0, slot_text_reg[u_input.new_slot_reg]},
                         slot_ks_base_reg[u_input.old_slot_reg],
                         {8'd0, slot_aad_reg[u_input.old_slot_reg]} +
                         {1'b0, slot_text_reg[u_input.old_slot_reg]}}),
    .start_fits        (u_input.new_fits),
    .start_ends        (new_ends),
    .start_blocks      (u_input.new_fits ? u_input.new_nb : {5'd0, u_input.small_blocks}),
    .start_blocks_plain(new_blocks),
    .look_fields       ({u_input.old_ends_reg, u_input.old_blocks_reg, u_input.old_text_blocks_reg,
                         u_input.need_old_reg}),
    .look_fields_plain ({
      {1'b0, u_input.seen_after(old_seen, BYTES[13:0], u_input.old_total)} == u_input.old_total,
      u_input.blocks_done(u_input.seen_after(old_seen, BYTES[13:0], u_input.old_total),
                          u_input.old_aad, u_input.old_total, u_input.old_nba, u_input.old_nb),
      u_input.text_blocks_done(u_input.seen_after(old_seen, BYTES[13:0], u_input.old_total),
                               u_input.old_aad, u_input.old_total, u_input.old_nbt),
      u_input.blocks_needed(old_seen + BYTES[12:0], u_input.old_aad, u_input.old_nbt)
    })
);
