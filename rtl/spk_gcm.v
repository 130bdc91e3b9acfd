// ============================================================================
// spk_gcm.v : AES-256-GCM datapath, one per direction
// ============================================================================
`include "spk_defs.vh"

module spk_gcm #(
    parameter DATA_W = `SPK_DATA_W,
    parameter LANES = `SPK_LANES,
    parameter KEY_W = `SPK_KEY_W(`SPK_STREAM_W),
    // 1: every message decrypts and its input is hashed two cycles earlier,
    // so a late discard decision is due two cycles before the first output beat
    parameter HASH_INPUT = 0
) (
    input  wire                        clk,
    input  wire                        rst,
    // message descriptor
    input  wire                        s_msg_valid,
    output wire                        s_msg_ready,
    input  wire [           KEY_W-1:0] s_msg_key,
    input  wire [                95:0] s_msg_iv,
    input  wire [                 5:0] s_msg_aad_bytes,
    input  wire [                12:0] s_msg_text_bytes,
    input  wire                        s_msg_decrypt,
    input  wire                        s_msg_late_discard,
    input  wire                        s_msg_discard,
    // data beats
    input  wire                        s_beat_valid,
    output wire                        s_beat_ready,
    input  wire [          DATA_W-1:0] s_beat_data,
    input  wire [        DATA_W/8-1:0] s_beat_aad_mask,
    input  wire [        DATA_W/8-1:0] s_beat_text_mask,
    input  wire                        s_beat_sop,
    input  wire [$clog2(DATA_W/8)-1:0] s_beat_sop_byte,
    // late discard decisions
    input  wire                        s_disc_valid,
    input  wire                        s_disc,
    // output beats, fixed latency
    output wire                        m_beat_valid,
    output wire [          DATA_W-1:0] m_beat_data,
    output wire [        DATA_W/8-1:0] m_beat_aad_mask,
    output wire [        DATA_W/8-1:0] m_beat_text_mask,
    output wire                        m_beat_sop,
    output wire [$clog2(DATA_W/8)-1:0] m_beat_sop_byte,
    // tags in message order
    output wire                        m_tag_valid,
    output wire [               127:0] m_tag,
    output wire [               127:0] m_tag_h,
    // key store
    output wire [                14:0] ks_rk_rd_en,
    output wire [        15*KEY_W-1:0] ks_rk_rd_key,
    input  wire [          15*128-1:0] ks_rk_rd_data,
    output wire                        ks_h_rd_en,
    output wire [           KEY_W-1:0] ks_h_rd_key,
    input  wire [           8*128-1:0] ks_h_rd_data,
    input  wire                        ks_rst,
    input  wire                        ks_gap_req,
    output wire                        ks_gap_grant
);

  // The bound checker reads the beat width
  /* verilator lint_off UNUSEDPARAM */
  localparam BYTES = DATA_W / 8;
  /* verilator lint_on UNUSEDPARAM */
  localparam SLOT_N = 16;
  localparam SLOT_W = 4;
  localparam CNT_W = 6;
  localparam BLK_W = 16;
  localparam NB_W = 9;
  localparam KS_RING_N = 16;
  localparam HASH_RING_N = 16;
  // A beat is refused while more than HASH_LIMIT GHASH blocks wait after the
  // schedule's take, so at most two blocks wait beside the next beat's own.
  // A beat brings at most six at two lanes (a tail and a short TLP with AAD
  // and text ends a byte apart), and the last TLP that ends in it is planned
  // within the four-cycle tag gap. The limit stays above LANES, so a refused
  // beat never leaves the GHASH short of blocks in the next cycle.
  localparam [7:0] HASH_LIMIT = LANES[7:0] + 8'd2;
  localparam HASH_LEAD = (HASH_INPUT != 0) ? 2 : 0;
  localparam SCHED_N = 14 - HASH_LEAD;

  // --------------------------------------------------------------------------
  // Message slots
  // --------------------------------------------------------------------------
  reg  [       5:0] slot_aad_reg                                    [0:SLOT_N-1];
  reg  [      12:0] slot_text_reg                                   [0:SLOT_N-1];
  reg  [  NB_W-1:0] slot_nba_reg                                    [0:SLOT_N-1];
  reg  [  NB_W-1:0] slot_nbt_reg                                    [0:SLOT_N-1];
  reg  [  NB_W-1:0] slot_nb_reg                                     [0:SLOT_N-1];
  reg  [ BLK_W-1:0] slot_ks_base_reg                                [0:SLOT_N-1];
  reg  [ BLK_W-1:0] slot_h_base_reg                                 [0:SLOT_N-1];
  reg  [SLOT_N-1:0] slot_decrypt_reg;
  reg  [SLOT_N-1:0] slot_discard_reg;
  reg  [     127:0] slot_ej0_reg                                    [0:SLOT_N-1];
  reg  [  NB_W-1:0] slot_cmp_reg                                    [0:SLOT_N-1];
  reg  [  NB_W-1:0] slot_formed_reg                                 [0:SLOT_N-1];
  reg  [SLOT_N-1:0] slot_done_reg;
  reg  [SLOT_N-1:0] slot_started_reg;

  reg  [ CNT_W-1:0] accept_count_reg;
  reg  [ CNT_W-1:0] finish_count_reg;
  reg  [ BLK_W-1:0] ks_alloc_reg;
  reg  [ BLK_W-1:0] h_alloc_reg;
  reg               grant_reg;

  wire [ CNT_W-1:0] in_flight = accept_count_reg - finish_count_reg;
  wire [ CNT_W-1:0] gen_msg;
  wire [ CNT_W-1:0] not_issued = accept_count_reg - gen_msg;

  // A slot is free once its tag is out. Round-key slots hold two TLPs, so a
  // third may start only after the oldest has issued every counter block.
  assign s_msg_ready = !grant_reg && (in_flight < SLOT_N) && (not_issued < 2);

  wire                 msg_fire = s_msg_valid && s_msg_ready;
  wire    [SLOT_W-1:0] accept_slot = accept_count_reg[SLOT_W-1:0];
  wire    [  NB_W-1:0] accept_nba = {3'd0, (s_msg_aad_bytes + 6'd15) >> 4};
  wire    [  NB_W-1:0] accept_nbt = s_msg_text_bytes[12:4] + {8'd0, |s_msg_text_bytes[3:0]};
  wire    [  NB_W-1:0] accept_nb = accept_nba + accept_nbt;

  // --------------------------------------------------------------------------
  // Key store reads
  // --------------------------------------------------------------------------
  wire [      14:0] key_load;
  wire [      14:0] key_parity;
  wire              power_load;
  wire [SLOT_W-1:0] power_slot;

  spk_gcm_key_read #(
      .KEY_W (KEY_W),
      .SLOT_W(SLOT_W)
  ) u_key_read (
      .clk          (clk),
      .rst          (rst),
      .s_valid      (msg_fire),
      .s_key        (s_msg_key),
      .s_parity     (accept_count_reg[0]),
      .s_slot       (accept_slot),
      .ks_rk_rd_en  (ks_rk_rd_en),
      .ks_rk_rd_key (ks_rk_rd_key),
      .ks_h_rd_en   (ks_h_rd_en),
      .ks_h_rd_key  (ks_h_rd_key),
      .m_key_load   (key_load),
      .m_key_parity (key_parity),
      .m_power_load (power_load),
      .m_power_slot (power_slot)
  );

  // --------------------------------------------------------------------------
  // Write-wave gap
  // --------------------------------------------------------------------------
  // The grant cycle refuses descriptors, so no TLP starts in it. The grant
  // follows the key store's own reset, because the key bank zeroizes every
  // key while link_reset holds the datapath in reset.
  always @(posedge clk) begin
    if (ks_rst) begin
      grant_reg <= 1'b0;
    end else begin
      grant_reg <= ks_gap_req && !grant_reg;
    end
  end

  assign ks_gap_grant = grant_reg;

  // --------------------------------------------------------------------------
  // Input stage outputs
  // --------------------------------------------------------------------------
  wire              beat_fire = s_beat_valid && s_beat_ready;
  wire              old_here;
  wire              new_here;
  wire [SLOT_W-1:0] old_slot;
  wire [SLOT_W-1:0] new_slot;
  wire [  NB_W-1:0] old_blocks;
  wire [  NB_W-1:0] new_blocks;
  wire              old_ends;
  wire              new_ends;
  wire [ CNT_W-1:0] sop_count;
  wire [ BLK_W-1:0] ks_accepted;
  wire [SLOT_W-1:0] far_slot;
  wire              old_valid;
  wire [      12:0] old_seen;
  wire [       5:0] old_aad;
  wire [       5:0] new_aad;
  wire [       1:0] old_nba_low;
  wire [       1:0] new_nba_low;
  wire [       3:0] old_ks_low;
  wire [       3:0] new_ks_low;
  wire [       3:0] old_hash_low;
  wire [       3:0] new_hash_low;

  // --------------------------------------------------------------------------
  // Counter block issue
  // --------------------------------------------------------------------------
  wire [       BLK_W-1:0] ks_issued;
  wire [       LANES-1:0] issue_valid;
  wire [       LANES-1:0] issue_j0;
  wire [       LANES-1:0] issue_parity;
  wire [LANES*SLOT_W-1:0] issue_slot;
  wire [     LANES*4-1:0] issue_ring;
  wire [   LANES*128-1:0] issue_block;

  spk_gcm_issue #(
      .LANES    (LANES),
      .SLOT_W   (SLOT_W),
      .CNT_W    (CNT_W),
      .BLK_W    (BLK_W),
      .NB_W     (NB_W),
      .KS_RING_N(KS_RING_N)
  ) u_issue (
      .clk           (clk),
      .rst           (rst),
      .s_accept_count(accept_count_reg),
      .s_ks_accepted (ks_accepted),
      .s_accept_valid(msg_fire),
      .s_accept_iv   (s_msg_iv),
      .s_accept_nbt  (accept_nbt),
      .m_gen_msg     (gen_msg),
      .m_ks_issued   (ks_issued),
      .m_issue_valid (issue_valid),
      .m_issue_j0    (issue_j0),
      .m_issue_parity(issue_parity),
      .m_issue_slot  (issue_slot),
      .m_issue_ring  (issue_ring),
      .m_issue_block (issue_block)
  );

  integer                     lane;

  // --------------------------------------------------------------------------
  // AES lanes
  // --------------------------------------------------------------------------
  wire    [        LANES-1:0] ks_out_valid;
  wire    [        LANES-1:0] ks_out_j0;
  wire    [ LANES*SLOT_W-1:0] ks_out_slot;
  wire    [    LANES*128-1:0] ks_out_block;
  wire    [KS_RING_N*128-1:0] ks_ring;

  spk_gcm_keystream #(
      .LANES (LANES),
      .RING_N(KS_RING_N),
      .SLOT_W(SLOT_W)
  ) u_keystream (
      .clk           (clk),
      .rst           (rst),
      .s_issue_valid (issue_valid),
      .s_issue_j0    (issue_j0),
      .s_issue_parity(issue_parity),
      .s_issue_slot  (issue_slot),
      .s_issue_ring  (issue_ring),
      .s_issue_block (issue_block),
      .key_load      (key_load),
      .key_parity    (key_parity),
      .key_data      (ks_rk_rd_data),
      .m_out_valid   (ks_out_valid),
      .m_out_j0      (ks_out_j0),
      .m_out_slot    (ks_out_slot),
      .m_out_block   (ks_out_block),
      .ring          (ks_ring)
  );

  // --------------------------------------------------------------------------
  // Slot table writes
  // --------------------------------------------------------------------------
  reg     [SLOT_W-1:0] late_queue_reg                       [0:SLOT_N-1];
  reg     [  SLOT_W:0] late_head_reg;
  reg     [  SLOT_W:0] late_tail_reg;

  wire                 sched_valid_a;
  wire                 sched_take_b;
  wire    [SLOT_W-1:0] sched_slot_a;
  wire    [SLOT_W-1:0] sched_slot_b;
  wire    [  NB_W-1:0] sched_count_a;
  wire    [  NB_W-1:0] sched_count_b;
  wire    [ LANES-1:0] ej0_write = ks_out_valid & ks_out_j0;

  integer              slot;
  integer              entry;
  always @(posedge clk) begin
    if (msg_fire) begin
      slot_aad_reg[accept_slot]     <= s_msg_aad_bytes;
      slot_text_reg[accept_slot]    <= s_msg_text_bytes;
      slot_nba_reg[accept_slot]     <= accept_nba;
      slot_nbt_reg[accept_slot]     <= accept_nbt;
      slot_nb_reg[accept_slot]      <= accept_nb;
      slot_ks_base_reg[accept_slot] <= ks_alloc_reg;
      slot_h_base_reg[accept_slot]  <= h_alloc_reg;
    end
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (ej0_write[lane]) begin
        slot_ej0_reg[ks_out_slot[SLOT_W*lane+:SLOT_W]] <= ks_out_block[128*lane+:128];
      end
    end
    for (slot = 0; slot < SLOT_N; slot = slot + 1) begin
      if (msg_fire && accept_slot == slot[SLOT_W-1:0]) begin
        slot_cmp_reg[slot]    <= {NB_W{1'b0}};
        slot_formed_reg[slot] <= {NB_W{1'b0}};
      end else begin
        if (old_here && old_slot == slot[SLOT_W-1:0]) slot_cmp_reg[slot] <= old_blocks;
        if (new_here && new_slot == slot[SLOT_W-1:0]) slot_cmp_reg[slot] <= new_blocks;
        if (sched_valid_a && sched_slot_a == slot[SLOT_W-1:0]) begin
          slot_formed_reg[slot] <= slot_formed_reg[slot] + sched_count_a;
        end
        if (sched_take_b && sched_slot_b == slot[SLOT_W-1:0]) begin
          slot_formed_reg[slot] <= slot_formed_reg[slot] + sched_count_b;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      slot_done_reg    <= {SLOT_N{1'b0}};
      slot_started_reg <= {SLOT_N{1'b0}};
      slot_decrypt_reg <= {SLOT_N{1'b0}};
      slot_discard_reg <= {SLOT_N{1'b0}};
      accept_count_reg <= {CNT_W{1'b0}};
      ks_alloc_reg     <= {BLK_W{1'b0}};
      h_alloc_reg      <= {BLK_W{1'b0}};
      late_head_reg    <= {(SLOT_W + 1) {1'b0}};
      late_tail_reg    <= {(SLOT_W + 1) {1'b0}};
      // The queue entries select the slot written on a late decision, so they
      // are reset to keep that write index known from the first cycle.
      for (entry = 0; entry < SLOT_N; entry = entry + 1) begin
        late_queue_reg[entry] <= {SLOT_W{1'b0}};
      end
    end else begin
      if (msg_fire) begin
        accept_count_reg <= accept_count_reg + 1'b1;
        ks_alloc_reg <= ks_alloc_reg + {{(BLK_W - NB_W) {1'b0}}, accept_nbt};
        h_alloc_reg <= h_alloc_reg + {{(BLK_W - NB_W) {1'b0}}, accept_nb};
        slot_decrypt_reg[accept_slot] <= s_msg_decrypt;
        slot_discard_reg[accept_slot] <= s_msg_discard && !s_msg_late_discard;
        slot_done_reg[accept_slot] <= 1'b0;
        slot_started_reg[accept_slot] <= 1'b0;
        if (s_msg_late_discard) begin
          late_tail_reg <= late_tail_reg + 1'b1;
          late_queue_reg[late_tail_reg[SLOT_W-1:0]] <= accept_slot;
        end
      end
      if (s_disc_valid) begin
        late_head_reg <= late_head_reg + 1'b1;
        slot_discard_reg[late_queue_reg[late_head_reg[SLOT_W-1:0]]] <= s_disc;
      end
      if (old_here) slot_done_reg[old_slot] <= old_ends;
      if (new_here) slot_done_reg[new_slot] <= new_ends;
      if (sched_valid_a) slot_started_reg[sched_slot_a] <= 1'b1;
      if (sched_take_b) slot_started_reg[sched_slot_b] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // GHASH schedule
  // --------------------------------------------------------------------------
  localparam CTX_W = 6 + SLOT_W;

  // Blocks of every slot still to be planned, taken ahead of the slot select
  // so that the select does not wait for a subtraction
  reg  [ NB_W-1:0] slot_pending [0:SLOT_N-1];
  wire [ NB_W-1:0] hash_take;
  integer          pending_slot;

  always @* begin
    for (pending_slot = 0; pending_slot < SLOT_N; pending_slot = pending_slot + 1) begin
      slot_pending[pending_slot] = slot_cmp_reg[pending_slot] - slot_formed_reg[pending_slot];
    end
  end

  wire [ SLOT_W-1:0] slot_a;
  wire [ SLOT_W-1:0] slot_b;
  wire [  BLK_W-1:0] hash_ptr;
  wire [        3:0] f1_ptr;
  wire [  LANES-1:0] f1_lane_valid;
  wire [  LANES-1:0] f1_lane_ctx;
  wire [LANES*3-1:0] f1_lane_exp;
  wire [2*CTX_W-1:0] f1_ctx;
  wire               f1_order;
  wire [2*CTX_W-1:0] f0_ctx;
  wire [2*CTX_W-1:0] early_ctx;

  spk_gcm_sched #(
      .LANES  (LANES),
      .SLOT_W (SLOT_W),
      .CNT_W  (CNT_W),
      .BLK_W  (BLK_W),
      .NB_W   (NB_W),
      .SCHED_N(SCHED_N)
  ) u_sched (
      .clk            (clk),
      .rst            (rst),
      .s_sop_count    (sop_count),
      .m_slot_a       (slot_a),
      .m_slot_b       (slot_b),
      .s_pending_a    (slot_pending[slot_a]),
      .s_done_a       (slot_done_reg[slot_a]),
      .s_started_a    (slot_started_reg[slot_a]),
      .s_pending_b    (slot_pending[slot_b]),
      .s_done_b       (slot_done_reg[slot_b]),
      .s_started_b    (slot_started_reg[slot_b]),
      .m_valid_a      (sched_valid_a),
      .m_take_b       (sched_take_b),
      .m_count_a      (sched_count_a),
      .m_count_b      (sched_count_b),
      .m_take         (hash_take),
      .m_hash_ptr     (hash_ptr),
      .m_f1_ptr       (f1_ptr),
      .m_f1_lane_valid(f1_lane_valid),
      .m_f1_lane_ctx  (f1_lane_ctx),
      .m_f1_lane_exp  (f1_lane_exp),
      .m_f1_ctx       (f1_ctx),
      .m_f1_order     (f1_order),
      .m_f0_ctx       (f0_ctx),
      .m_early_ctx    (early_ctx)
  );

  assign sched_slot_a = slot_a;
  assign sched_slot_b = slot_b;

  // --------------------------------------------------------------------------
  // Input stage, TLP positions and beat readiness
  // --------------------------------------------------------------------------

  spk_gcm_input #(
      .DATA_W    (DATA_W),
      .LANES     (LANES),
      .SLOT_W    (SLOT_W),
      .CNT_W     (CNT_W),
      .BLK_W     (BLK_W),
      .NB_W      (NB_W),
      .HASH_LIMIT(HASH_LIMIT)
  ) u_input (
      .clk               (clk),
      .rst               (rst),
      .s_accept_valid    (msg_fire),
      .s_accept_slot     (accept_slot),
      .s_accept_aad      (s_msg_aad_bytes),
      .s_accept_text     (s_msg_text_bytes),
      .s_accept_nba      (accept_nba),
      .s_accept_nbt      (accept_nbt),
      .s_accept_nb       (accept_nb),
      .s_accept_ks_base  (ks_alloc_reg),
      .s_accept_hash_base(h_alloc_reg),
      .s_accept_count    (accept_count_reg),
      .m_far_slot        (far_slot),
      .s_far_aad         (slot_aad_reg[far_slot]),
      .s_far_text        (slot_text_reg[far_slot]),
      .s_far_nba         (slot_nba_reg[far_slot]),
      .s_far_nbt         (slot_nbt_reg[far_slot]),
      .s_far_nb          (slot_nb_reg[far_slot]),
      .s_far_ks_base     (slot_ks_base_reg[far_slot]),
      .s_far_hash_base   (slot_h_base_reg[far_slot]),
      .s_ks_issued       (ks_issued),
      .s_hash_ptr        (hash_ptr),
      .s_hash_take       (hash_take),
      .s_beat_valid      (s_beat_valid),
      .s_beat_ready      (s_beat_ready),
      .s_beat_sop        (s_beat_sop),
      .s_beat_sop_byte   (s_beat_sop_byte),
      .m_old_here        (old_here),
      .m_new_here        (new_here),
      .m_old_slot        (old_slot),
      .m_new_slot        (new_slot),
      .m_old_blocks      (old_blocks),
      .m_new_blocks      (new_blocks),
      .m_old_ends        (old_ends),
      .m_new_ends        (new_ends),
      .m_sop_count       (sop_count),
      .m_ks_accepted     (ks_accepted),
      .m_old_valid       (old_valid),
      .m_old_seen        (old_seen),
      .m_old_aad         (old_aad),
      .m_new_aad         (new_aad),
      .m_old_nba_low     (old_nba_low),
      .m_new_nba_low     (new_nba_low),
      .m_old_ks_low      (old_ks_low),
      .m_new_ks_low      (new_ks_low),
      .m_old_hash_low    (old_hash_low),
      .m_new_hash_low    (new_hash_low)
  );

  // --------------------------------------------------------------------------
  // Beat pipeline and aligner
  // --------------------------------------------------------------------------
  wire [LANES*128-1:0] hash_block;

  spk_gcm_beat #(
      .DATA_W     (DATA_W),
      .LANES      (LANES),
      .KS_RING_N  (KS_RING_N),
      .HASH_RING_N(HASH_RING_N),
      .HASH_INPUT (HASH_INPUT)
  ) u_beat (
      .clk             (clk),
      .rst             (rst),
      .s_fire          (beat_fire),
      .s_beat_data     (s_beat_data),
      .s_beat_aad_mask (s_beat_aad_mask),
      .s_beat_text_mask(s_beat_text_mask),
      .s_beat_sop      (s_beat_sop),
      .s_beat_sop_byte (s_beat_sop_byte),
      .s_old_valid     (old_valid),
      .s_old_decrypt   (slot_decrypt_reg[old_slot]),
      .s_new_decrypt   (slot_decrypt_reg[new_slot]),
      .s_old_seen      (old_seen),
      .s_old_aad       (old_aad),
      .s_new_aad       (new_aad),
      .s_old_nba_low   (old_nba_low),
      .s_new_nba_low   (new_nba_low),
      .s_old_ks_low    (old_ks_low),
      .s_new_ks_low    (new_ks_low),
      .s_old_hash_low  (old_hash_low),
      .s_new_hash_low  (new_hash_low),
      .ks_ring         (ks_ring),
      .s_hash_ptr      (f1_ptr),
      .s_hash_take     (f1_lane_valid),
      .m_hash_block    (hash_block),
      .m_beat_valid    (m_beat_valid),
      .m_beat_data     (m_beat_data),
      .m_beat_aad_mask (m_beat_aad_mask),
      .m_beat_text_mask(m_beat_text_mask),
      .m_beat_sop      (m_beat_sop),
      .m_beat_sop_byte (m_beat_sop_byte)
  );

  // --------------------------------------------------------------------------
  // GHASH and finishing
  // --------------------------------------------------------------------------
  wire [2*SLOT_W-1:0] fin_slot;
  wire [   2*128-1:0] fin_length;
  wire [   2*128-1:0] fin_ej0;
  wire [         1:0] tag_valid;
  wire [   2*128-1:0] tag_pair;
  wire [   2*128-1:0] tag_key_pair;

  // length block: be64(AAD bits, discard in bit 63) || be64(text bits)
  function [127:0] length_block;
    input [5:0] aad;
    input [12:0] text;
    input discard;
    reg [63:0] aad_bits;
    reg [63:0] text_bits;
    integer index;
    begin
      aad_bits  = {discard, 54'd0, aad, 3'd0};
      text_bits = {48'd0, text, 3'd0};
      for (index = 0; index < 8; index = index + 1) begin
        length_block[8*index+:8]    = aad_bits[63-8*index-:8];
        length_block[64+8*index+:8] = text_bits[63-8*index-:8];
      end
    end
  endfunction

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < 2; ctx_index = ctx_index + 1) begin : g_fin
      wire [SLOT_W-1:0] fin_index = fin_slot[SLOT_W*ctx_index+:SLOT_W];

      assign fin_length[128*ctx_index+:128] = length_block(
          slot_aad_reg[fin_index], slot_text_reg[fin_index], slot_discard_reg[fin_index]
      );
      assign fin_ej0[128*ctx_index+:128] = slot_ej0_reg[fin_index];
    end
  endgenerate

  spk_gcm_hash #(
      .LANES (LANES),
      .SLOT_N(SLOT_N),
      .SLOT_W(SLOT_W)
  ) u_hash (
      .clk          (clk),
      .rst          (rst),
      .f1_ctx       (f1_ctx),
      .f0_ctx       (f0_ctx),
      .early_ctx    (early_ctx),
      .f1_lane_valid(f1_lane_valid),
      .f1_lane_ctx  (f1_lane_ctx),
      .f1_lane_exp  (f1_lane_exp),
      .hash_block   (hash_block),
      .power_load   (power_load),
      .power_slot   (power_slot),
      .ks_h_rd_data (ks_h_rd_data),
      .fin_slot     (fin_slot),
      .fin_length   (fin_length),
      .fin_ej0      (fin_ej0),
      .tag_valid    (tag_valid),
      .tag_pair     (tag_pair),
      .tag_key_pair (tag_key_pair)
  );

  // --------------------------------------------------------------------------
  // Tag queue, message order
  // --------------------------------------------------------------------------
  wire [1:0] tag_push_count;

  spk_gcm_tag_queue u_tag_queue (
      .clk         (clk),
      .rst         (rst),
      .s_order     (f1_order),
      .s_tag_valid (tag_valid),
      .s_tag       (tag_pair),
      .s_tag_h     (tag_key_pair),
      .m_push_count(tag_push_count),
      .m_tag_valid (m_tag_valid),
      .m_tag       (m_tag),
      .m_tag_h     (m_tag_h)
  );

  always @(posedge clk) begin
    if (rst) begin
      finish_count_reg <= {CNT_W{1'b0}};
    end else begin
      finish_count_reg <= finish_count_reg + {{(CNT_W - 2) {1'b0}}, tag_push_count};
    end
  end

endmodule
