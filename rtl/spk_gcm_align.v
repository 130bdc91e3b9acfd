// ============================================================================
// spk_gcm_align.v : keystream alignment, text XOR and GHASH block ring
// ============================================================================
module spk_gcm_align #(
    parameter DATA_W = 512,
    parameter LANES = 4,
    parameter KS_RING_N = 16,
    parameter HASH_RING_N = 16,
    parameter HASH_INPUT = 0
) (
    input  wire                              clk,
    input  wire                              rst,
    // beat at the keystream select stage
    input  wire                              s_valid,
    input  wire [                DATA_W-1:0] s_data,
    input  wire [              DATA_W/8-1:0] s_aad_mask,
    input  wire [              DATA_W/8-1:0] s_text_mask,
    input  wire                              s_sop,
    input  wire [      $clog2(DATA_W/8)-1:0] s_sop_byte,
    input  wire                              s_old_decrypt,
    input  wire                              s_new_decrypt,
    input  wire [     $clog2(KS_RING_N)-1:0] s_ks_start,
    input  wire [                       6:0] s_ks_shift_old,
    input  wire [                       6:0] s_ks_shift_new,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_rot_aad_old,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_rot_text_old,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_rot_aad_new,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_rot_text_new,
    // beat for the GHASH ring, used instead of the beat above with HASH_INPUT
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                              s_hash_valid,
    input  wire [                DATA_W-1:0] s_hash_data,
    input  wire [              DATA_W/8-1:0] s_hash_aad_mask,
    input  wire [              DATA_W/8-1:0] s_hash_text_mask,
    input  wire                              s_hash_sop,
    input  wire [      $clog2(DATA_W/8)-1:0] s_hash_sop_byte,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_hash_rot_aad_old,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_hash_rot_text_old,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_hash_rot_aad_new,
    input  wire [$clog2(HASH_RING_N*16)-1:0] s_hash_rot_text_new,
    /* verilator lint_on UNUSEDSIGNAL */
    // keystream ring
    input  wire [         KS_RING_N*128-1:0] ks_ring,
    // GHASH group read, cleared as it is taken
    input  wire [   $clog2(HASH_RING_N)-1:0] s_hash_ptr,
    input  wire [                 LANES-1:0] s_hash_take,
    output wire [             LANES*128-1:0] m_hash_block,
    // output beat
    output wire                              m_beat_valid,
    output wire [                DATA_W-1:0] m_beat_data,
    output wire [              DATA_W/8-1:0] m_beat_aad_mask,
    output wire [              DATA_W/8-1:0] m_beat_text_mask,
    output wire                              m_beat_sop,
    output wire [      $clog2(DATA_W/8)-1:0] m_beat_sop_byte
);

  localparam BYTES = DATA_W / 8;
  localparam POS_W = $clog2(BYTES);
  localparam KS_W = $clog2(KS_RING_N);
  localparam HASH_W = $clog2(HASH_RING_N);
  localparam RING_BYTES = HASH_RING_N * 16;
  localparam ROT_W = $clog2(RING_BYTES);
  localparam SEG_N = RING_BYTES / BYTES;
  localparam SEG_W = ROT_W - POS_W;
  localparam WINDOW_N = 8;

  // --------------------------------------------------------------------------
  // Byte ownership: the new TLP owns the bytes from its first byte on
  // --------------------------------------------------------------------------
  function [BYTES-1:0] new_owner;
    input sop;
    input [POS_W-1:0] first;
    integer position;
    begin
      for (position = 0; position < BYTES; position = position + 1) begin
        new_owner[position] = sop && (position >= first);
      end
    end
  endfunction

  function [DATA_W-1:0] byte_expand;
    input [BYTES-1:0] mask;
    integer position;
    begin
      for (position = 0; position < BYTES; position = position + 1) begin
        byte_expand[8*position+:8] = {8{mask[position]}};
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Keystream select
  // --------------------------------------------------------------------------
  // Eight ring blocks from the first block the beat needs, rotated per TLP so
  // that text byte t of the TLP meets keystream byte t.
  reg [WINDOW_N*128-1:0] window;

  reg [KS_W-1:0] window_slot;

  integer block;
  always @(*) begin
    for (block = 0; block < WINDOW_N; block = block + 1) begin
      window_slot = s_ks_start + block[KS_W-1:0];
      window[128*block+:128] = ks_ring[{window_slot, 7'd0}+:128];
    end
  end

  wire [2*WINDOW_N*128-1:0] window_twice = {window, window};
  wire [        DATA_W-1:0] ks_old = window_twice[{1'b0, s_ks_shift_old, 3'd0}+:DATA_W];
  wire [        DATA_W-1:0] ks_new = window_twice[{1'b0, s_ks_shift_new, 3'd0}+:DATA_W];
  wire [         BYTES-1:0] select_owner = new_owner(s_sop, s_sop_byte);
  wire [        DATA_W-1:0] select_new = byte_expand(select_owner);

  reg                       x_valid_reg;
  reg  [        DATA_W-1:0] x_data_reg;
  reg  [        DATA_W-1:0] x_ks_reg;
  reg  [         BYTES-1:0] x_aad_mask_reg;
  reg  [         BYTES-1:0] x_text_mask_reg;
  reg                       x_sop_reg;
  reg  [         POS_W-1:0] x_sop_byte_reg;
  reg                       x_old_decrypt_reg;
  reg                       x_new_decrypt_reg;
  // The rotations and the text owner are unused when the input is hashed.
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [         ROT_W-1:0] x_rot_reg                                                   [0:3];
  /* verilator lint_on UNUSEDSIGNAL */

  // The masks here and in the hashed beat below clear on reset. A one-cycle
  // reset would otherwise write the bytes of the beat it cut off into the
  // GHASH ring, where the next TLP hashes them as padding.
  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg <= 1'b0;
    end else begin
      x_valid_reg <= s_valid;
    end
    x_data_reg        <= s_data;
    x_ks_reg          <= (ks_new & select_new) | (ks_old & ~select_new);
    x_aad_mask_reg    <= s_aad_mask & {BYTES{s_valid && !rst}};
    x_text_mask_reg   <= s_text_mask & {BYTES{s_valid && !rst}};
    x_sop_reg         <= s_sop;
    x_sop_byte_reg    <= s_sop_byte;
    x_old_decrypt_reg <= s_old_decrypt;
    x_new_decrypt_reg <= s_new_decrypt;
    x_rot_reg[0]      <= s_valid ? s_rot_aad_old : {ROT_W{1'b0}};
    x_rot_reg[1]      <= s_valid ? s_rot_text_old : {ROT_W{1'b0}};
    x_rot_reg[2]      <= s_valid ? s_rot_aad_new : {ROT_W{1'b0}};
    x_rot_reg[3]      <= s_valid ? s_rot_text_new : {ROT_W{1'b0}};
  end

  // --------------------------------------------------------------------------
  // Text XOR
  // --------------------------------------------------------------------------
  wire [  BYTES-1:0] x_owner = new_owner(x_sop_reg, x_sop_byte_reg);
  wire [ DATA_W-1:0] x_out = x_data_reg ^ (x_ks_reg & byte_expand(x_text_mask_reg));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ DATA_W-1:0] x_new = byte_expand(x_owner);
  wire [ DATA_W-1:0] x_old_hash = x_old_decrypt_reg ? x_data_reg : x_out;
  wire [ DATA_W-1:0] x_new_hash = x_new_decrypt_reg ? x_data_reg : x_out;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Hashed beat
  // --------------------------------------------------------------------------
  // A datapath that only decrypts hashes its input, which it takes earlier
  // from the beat pipeline so that tags are ready sooner.
  wire [ DATA_W-1:0] h_hash;
  wire [  BYTES-1:0] h_owner;
  wire [  BYTES-1:0] h_aad_mask;
  wire [  BYTES-1:0] h_text_mask;
  wire [4*ROT_W-1:0] h_rot;

  generate
    if (HASH_INPUT != 0) begin : g_hash_input
      reg [DATA_W-1:0] h_data_reg;
      reg [ BYTES-1:0] h_aad_mask_reg;
      reg [ BYTES-1:0] h_text_mask_reg;
      reg              h_sop_reg;
      reg [ POS_W-1:0] h_sop_byte_reg;
      reg [ ROT_W-1:0] h_rot_reg       [0:3];

      always @(posedge clk) begin
        h_data_reg      <= s_hash_data;
        h_aad_mask_reg  <= s_hash_aad_mask & {BYTES{s_hash_valid && !rst}};
        h_text_mask_reg <= s_hash_text_mask & {BYTES{s_hash_valid && !rst}};
        h_sop_reg       <= s_hash_sop;
        h_sop_byte_reg  <= s_hash_sop_byte;
        h_rot_reg[0]    <= s_hash_valid ? s_hash_rot_aad_old : {ROT_W{1'b0}};
        h_rot_reg[1]    <= s_hash_valid ? s_hash_rot_text_old : {ROT_W{1'b0}};
        h_rot_reg[2]    <= s_hash_valid ? s_hash_rot_aad_new : {ROT_W{1'b0}};
        h_rot_reg[3]    <= s_hash_valid ? s_hash_rot_text_new : {ROT_W{1'b0}};
      end

      assign h_hash      = h_data_reg;
      assign h_owner     = new_owner(h_sop_reg, h_sop_byte_reg);
      assign h_aad_mask  = h_aad_mask_reg;
      assign h_text_mask = h_text_mask_reg;
      assign h_rot       = {h_rot_reg[3], h_rot_reg[2], h_rot_reg[1], h_rot_reg[0]};
    end else begin : g_hash_output
      assign h_hash      = (x_new_hash & x_new) | (x_old_hash & ~x_new);
      assign h_owner     = x_owner;
      assign h_aad_mask  = x_aad_mask_reg;
      assign h_text_mask = x_text_mask_reg;
      assign h_rot       = {x_rot_reg[3], x_rot_reg[2], x_rot_reg[1], x_rot_reg[0]};
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Placement into the GHASH ring
  // --------------------------------------------------------------------------
  // Each part (AAD or text of the older or newer TLP) lands at ring byte
  // p + rotation. The beat is turned by the rotation modulo the beat width,
  // then split across two consecutive ring segments.
  wire [BYTES-1:0] part_mask[0:3];
  assign part_mask[0] = h_aad_mask & ~h_owner;
  assign part_mask[1] = h_text_mask & ~h_owner;
  assign part_mask[2] = h_aad_mask & h_owner;
  assign part_mask[3] = h_text_mask & h_owner;

  wire [RING_BYTES*8-1:0] part_data[0:3];
  wire [RING_BYTES*8-1:0] part_bits[0:3];
  wire [  RING_BYTES-1:0] part_we  [0:3];

  genvar part;
  genvar segment;
  generate
    for (part = 0; part < 4; part = part + 1) begin : g_part
      wire [POS_W-1:0] turn = h_rot[ROT_W*part+:POS_W];
      wire [SEG_W-1:0] first_segment = h_rot[ROT_W*part+POS_W+:SEG_W];
      wire [SEG_W-1:0] next_segment = first_segment + 1'b1;
      wire [DATA_W-1:0] mask_bits = byte_expand(part_mask[part]);
      wire [2*DATA_W-1:0] data_twice = {h_hash & mask_bits, h_hash & mask_bits};
      wire [2*DATA_W-1:0] bits_twice = {mask_bits, mask_bits};
      wire [2*BYTES-1:0] mask_twice = {part_mask[part], part_mask[part]};
      wire [POS_W-1:0] mask_base = {POS_W{1'b0}} - turn;
      wire [POS_W+2:0] data_base = {mask_base, 3'd0};
      wire [DATA_W-1:0] turned_data = data_twice[{1'b0, data_base}+:DATA_W];
      wire [DATA_W-1:0] turned_bits = bits_twice[{1'b0, data_base}+:DATA_W];
      wire [BYTES-1:0] turned_mask = mask_twice[{1'b0, mask_base}+:BYTES];
      wire [BYTES-1:0] upper_bytes = {BYTES{1'b1}} << turn;
      wire [DATA_W-1:0] upper_bits = {DATA_W{1'b1}} << {turn, 3'd0};

      for (segment = 0; segment < SEG_N; segment = segment + 1) begin : g_segment
        wire in_first = (first_segment == segment);
        wire in_next = (next_segment == segment);
        wire [DATA_W-1:0] seg_bits = ({DATA_W{in_first}} & upper_bits) |
            ({DATA_W{in_next}} & ~upper_bits);
        assign part_we[part][BYTES*segment+:BYTES] = turned_mask &
            (({BYTES{in_first}} & upper_bytes) | ({BYTES{in_next}} & ~upper_bytes));
        assign part_data[part][DATA_W*segment+:DATA_W] = turned_data & seg_bits;
        assign part_bits[part][DATA_W*segment+:DATA_W] = turned_bits & seg_bits;
      end
    end
  endgenerate

  // Byte enables for the bound checker, unused by the logic
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RING_BYTES-1:0] ring_we = part_we[0] | part_we[1] | part_we[2] | part_we[3];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RING_BYTES*8-1:0] ring_wd = part_data[0] | part_data[1] | part_data[2] | part_data[3];
  wire [RING_BYTES*8-1:0] ring_wbits = part_bits[0] | part_bits[1] | part_bits[2] | part_bits[3];

  // --------------------------------------------------------------------------
  // GHASH ring
  // --------------------------------------------------------------------------
  reg [RING_BYTES*8-1:0] ring_reg;
  reg [HASH_RING_N-1:0] ring_clear;
  reg [RING_BYTES*8-1:0] clear_bits;

  integer lane;
  always @(*) begin
    ring_clear = {HASH_RING_N{1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (s_hash_take[lane]) begin
        ring_clear[s_hash_ptr+lane[HASH_W-1:0]] = 1'b1;
      end
    end
    for (lane = 0; lane < HASH_RING_N; lane = lane + 1) begin
      clear_bits[128*lane+:128] = {128{ring_clear[lane]}};
    end
  end

  // Writes and read-out clears never meet in one block.
  always @(posedge clk) begin
    if (rst) begin
      ring_reg <= {RING_BYTES * 8{1'b0}};
    end else begin
      ring_reg <= (ring_reg & ~(ring_wbits | clear_bits)) | ring_wd;
    end
  end

  genvar read_lane;
  generate
    for (read_lane = 0; read_lane < LANES; read_lane = read_lane + 1) begin : g_read
      wire [HASH_W-1:0] read_slot = s_hash_ptr + read_lane[HASH_W-1:0];
      assign m_hash_block[128*read_lane+:128] = ring_reg[128*read_slot+:128];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Output beat
  // --------------------------------------------------------------------------
  reg              out_valid_reg;
  reg [DATA_W-1:0] out_data_reg;
  reg [ BYTES-1:0] out_aad_mask_reg;
  reg [ BYTES-1:0] out_text_mask_reg;
  reg              out_sop_reg;
  reg [ POS_W-1:0] out_sop_byte_reg;

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= x_valid_reg;
    end
    out_data_reg      <= x_out;
    out_aad_mask_reg  <= x_aad_mask_reg;
    out_text_mask_reg <= x_text_mask_reg;
    out_sop_reg       <= x_sop_reg && x_valid_reg;
    out_sop_byte_reg  <= x_sop_byte_reg;
  end

  assign m_beat_valid     = out_valid_reg;
  assign m_beat_data      = out_data_reg;
  assign m_beat_aad_mask  = out_aad_mask_reg;
  assign m_beat_text_mask = out_text_mask_reg;
  assign m_beat_sop       = out_sop_reg;
  assign m_beat_sop_byte  = out_sop_byte_reg;

endmodule
