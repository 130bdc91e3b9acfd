// ============================================================================
// spk_gcm_beat.v : GCM beat pipeline from input stage to aligner
// ============================================================================

module spk_gcm_beat #(
    parameter DATA_W      = 512,
    parameter LANES       = 4,
    parameter KS_RING_N   = 16,
    parameter HASH_RING_N = 16,
    parameter HASH_INPUT  = 0
) (
    input wire clk,
    input wire rst,

    // beat taken by the input stage
    input wire                        s_fire,
    input wire [          DATA_W-1:0] s_beat_data,
    input wire [        DATA_W/8-1:0] s_beat_aad_mask,
    input wire [        DATA_W/8-1:0] s_beat_text_mask,
    input wire                        s_beat_sop,
    input wire [$clog2(DATA_W/8)-1:0] s_beat_sop_byte,

    // positions of the TLP in progress and of the TLP that starts
    input wire        s_old_valid,
    input wire        s_old_decrypt,
    input wire        s_new_decrypt,
    input wire [12:0] s_old_seen,
    input wire [ 5:0] s_old_aad,
    input wire [ 5:0] s_new_aad,
    input wire [ 1:0] s_old_nba_low,
    input wire [ 1:0] s_new_nba_low,
    input wire [ 3:0] s_old_ks_low,
    input wire [ 3:0] s_new_ks_low,
    input wire [ 3:0] s_old_hash_low,
    input wire [ 3:0] s_new_hash_low,

    // keystream ring and GHASH ring reads
    input  wire [KS_RING_N*128-1:0] ks_ring,
    input  wire [              3:0] s_hash_ptr,
    input  wire [        LANES-1:0] s_hash_take,
    output wire [    LANES*128-1:0] m_hash_block,

    // output beats
    output wire                        m_beat_valid,
    output wire [          DATA_W-1:0] m_beat_data,
    output wire [        DATA_W/8-1:0] m_beat_aad_mask,
    output wire [        DATA_W/8-1:0] m_beat_text_mask,
    output wire                        m_beat_sop,
    output wire [$clog2(DATA_W/8)-1:0] m_beat_sop_byte
);

  localparam BYTES = DATA_W / 8;
  localparam POS_W = $clog2(BYTES);
  localparam OFF_W = 14;
  localparam DELAY_N = 11;
  localparam HASH_LEAD = (HASH_INPUT != 0) ? 2 : 0;

  // --------------------------------------------------------------------------
  // Beat pipeline, first stage
  // --------------------------------------------------------------------------
  reg              p1_valid_reg;
  reg [DATA_W-1:0] p1_data_reg;
  reg [ BYTES-1:0] p1_aad_mask_reg;
  reg [ BYTES-1:0] p1_text_mask_reg;
  reg              p1_sop_reg;
  reg [ POS_W-1:0] p1_sop_byte_reg;
  reg              p1_old_reg;
  reg              p1_old_decrypt_reg;
  reg              p1_new_decrypt_reg;
  reg [      12:0] p1_old_seen_reg;
  reg [       5:0] p1_old_aad_reg;
  reg [       5:0] p1_new_aad_reg;
  reg [       5:0] p1_old_aad16_reg;
  reg [       5:0] p1_new_aad16_reg;
  reg [       3:0] p1_old_ks_reg;
  reg [       3:0] p1_new_ks_reg;
  reg [       3:0] p1_old_hash_reg;
  reg [       3:0] p1_new_hash_reg;

  always @(posedge clk) begin
    if (rst) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= s_fire;
    end
    p1_data_reg        <= s_beat_data;
    p1_aad_mask_reg    <= s_beat_aad_mask;
    p1_text_mask_reg   <= s_beat_text_mask;
    p1_sop_reg         <= s_beat_sop;
    p1_sop_byte_reg    <= s_beat_sop_byte;
    p1_old_reg         <= s_old_valid;
    p1_old_decrypt_reg <= s_old_decrypt;
    p1_new_decrypt_reg <= s_new_decrypt;
    p1_old_seen_reg    <= s_old_seen;
    p1_old_aad_reg     <= s_old_aad;
    p1_new_aad_reg     <= s_new_aad;
    p1_old_aad16_reg   <= {s_old_nba_low, 4'd0};
    p1_new_aad16_reg   <= {s_new_nba_low, 4'd0};
    p1_old_ks_reg      <= s_old_ks_low;
    p1_new_ks_reg      <= s_new_ks_low;
    p1_old_hash_reg    <= s_old_hash_low;
    p1_new_hash_reg    <= s_new_hash_low;
  end

  // --------------------------------------------------------------------------
  // Beat pipeline, rotations
  // --------------------------------------------------------------------------
  // Text byte at beat position p has TLP text offset p + text_at_zero. The
  // keystream window starts at the first ring block the older TLP needs.
  wire [OFF_W-1:0] old_text_at_zero = {1'b0, p1_old_seen_reg} - {8'd0, p1_old_aad_reg};
  wire [      6:0] new_text_at_zero = 7'd0 - {{(7 - POS_W) {1'b0}}, p1_sop_byte_reg} -
      {1'b0, p1_new_aad_reg};
  wire old_text_started = !old_text_at_zero[OFF_W-1] && (old_text_at_zero != 0);
  wire [      3:0] window_start = !p1_old_reg ? p1_new_ks_reg :
      old_text_started ? p1_old_ks_reg + old_text_at_zero[7:4] : p1_old_ks_reg;
  wire [6:0] shift_old = old_text_started ? {3'd0, old_text_at_zero[3:0]} : old_text_at_zero[6:0];
  wire [2:0] new_gap = p1_new_ks_reg[2:0] - window_start[2:0];
  wire [6:0] shift_new = new_text_at_zero + {new_gap, 4'd0};

  wire [7:0] old_hash_start = {p1_old_hash_reg, 4'd0} + p1_old_seen_reg[7:0];
  wire [7:0] new_hash_start = {p1_new_hash_reg, 4'd0} - {{(8 - POS_W) {1'b0}}, p1_sop_byte_reg};
  // An absent part gets rotation zero, so its slot fields never matter.
  wire [7:0] rot_aad_old = p1_old_reg ? old_hash_start : 8'd0;
  wire [7:0] rot_text_old = p1_old_reg ?
      old_hash_start + {2'd0, p1_old_aad16_reg} - {2'd0, p1_old_aad_reg} : 8'd0;
  wire [7:0] rot_aad_new = p1_sop_reg ? new_hash_start : 8'd0;
  wire [7:0] rot_text_new = p1_sop_reg ?
      new_hash_start + {2'd0, p1_new_aad16_reg} - {2'd0, p1_new_aad_reg} : 8'd0;

  localparam BUNDLE_W = 1 + DATA_W + 2 * BYTES + 1 + POS_W + 2 + 4 + 7 + 7 + 4 * 8;

  wire [BUNDLE_W-1:0] p2_bundle = {
    p1_valid_reg,
    p1_data_reg,
    p1_aad_mask_reg,
    p1_text_mask_reg,
    p1_sop_reg,
    p1_sop_byte_reg,
    p1_old_decrypt_reg,
    p1_new_decrypt_reg,
    window_start,
    shift_old,
    shift_new,
    rot_aad_old,
    rot_text_old,
    rot_aad_new,
    rot_text_new
  };

  reg [BUNDLE_W-1:0] delay_reg[0:DELAY_N];
  integer stage;

  always @(posedge clk) begin
    delay_reg[0] <= p2_bundle;
    for (stage = 1; stage <= DELAY_N; stage = stage + 1) begin
      delay_reg[stage] <= delay_reg[stage-1];
    end
    if (rst) begin
      for (stage = 0; stage <= DELAY_N; stage = stage + 1) begin
        delay_reg[stage][BUNDLE_W-1] <= 1'b0;
      end
    end
  end

  wire [BUNDLE_W-1:0] ksx = delay_reg[DELAY_N];
  wire [BUNDLE_W-1:0] hsx = delay_reg[DELAY_N-HASH_LEAD];

  // --------------------------------------------------------------------------
  // Aligner, text XOR and GHASH ring
  // --------------------------------------------------------------------------
  localparam B_ROT = 0;
  localparam B_SHIFT_NEW = B_ROT + 32;
  localparam B_SHIFT_OLD = B_SHIFT_NEW + 7;
  localparam B_START = B_SHIFT_OLD + 7;
  localparam B_NEW_DEC = B_START + 4;
  localparam B_OLD_DEC = B_NEW_DEC + 1;
  localparam B_SOP_BYTE = B_OLD_DEC + 1;
  localparam B_SOP = B_SOP_BYTE + POS_W;
  localparam B_TEXT = B_SOP + 1;
  localparam B_AAD = B_TEXT + BYTES;
  localparam B_DATA = B_AAD + BYTES;
  localparam B_VALID = B_DATA + DATA_W;

  spk_gcm_align #(
      .DATA_W     (DATA_W),
      .LANES      (LANES),
      .KS_RING_N  (KS_RING_N),
      .HASH_RING_N(HASH_RING_N),
      .HASH_INPUT (HASH_INPUT)
  ) u_align (
      .clk                (clk),
      .rst                (rst),
      .s_valid            (ksx[B_VALID]),
      .s_data             (ksx[B_DATA+:DATA_W]),
      .s_aad_mask         (ksx[B_AAD+:BYTES]),
      .s_text_mask        (ksx[B_TEXT+:BYTES]),
      .s_sop              (ksx[B_SOP]),
      .s_sop_byte         (ksx[B_SOP_BYTE+:POS_W]),
      .s_old_decrypt      (ksx[B_OLD_DEC]),
      .s_new_decrypt      (ksx[B_NEW_DEC]),
      .s_ks_start         (ksx[B_START+:4]),
      .s_ks_shift_old     (ksx[B_SHIFT_OLD+:7]),
      .s_ks_shift_new     (ksx[B_SHIFT_NEW+:7]),
      .s_rot_aad_old      (ksx[B_ROT+24+:8]),
      .s_rot_text_old     (ksx[B_ROT+16+:8]),
      .s_rot_aad_new      (ksx[B_ROT+8+:8]),
      .s_rot_text_new     (ksx[B_ROT+:8]),
      .s_hash_valid       (hsx[B_VALID]),
      .s_hash_data        (hsx[B_DATA+:DATA_W]),
      .s_hash_aad_mask    (hsx[B_AAD+:BYTES]),
      .s_hash_text_mask   (hsx[B_TEXT+:BYTES]),
      .s_hash_sop         (hsx[B_SOP]),
      .s_hash_sop_byte    (hsx[B_SOP_BYTE+:POS_W]),
      .s_hash_rot_aad_old (hsx[B_ROT+24+:8]),
      .s_hash_rot_text_old(hsx[B_ROT+16+:8]),
      .s_hash_rot_aad_new (hsx[B_ROT+8+:8]),
      .s_hash_rot_text_new(hsx[B_ROT+:8]),
      .ks_ring            (ks_ring),
      .s_hash_ptr         (s_hash_ptr),
      .s_hash_take        (s_hash_take),
      .m_hash_block       (m_hash_block),
      .m_beat_valid       (m_beat_valid),
      .m_beat_data        (m_beat_data),
      .m_beat_aad_mask    (m_beat_aad_mask),
      .m_beat_text_mask   (m_beat_text_mask),
      .m_beat_sop         (m_beat_sop),
      .m_beat_sop_byte    (m_beat_sop_byte)
  );

endmodule
