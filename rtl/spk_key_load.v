// ============================================================================
// spk_key_load.v : key expansion, hash key and its powers
// ============================================================================
module spk_key_load #(
    parameter KEY_W = 7,
    parameter CTR_W = 64
) (
    input wire clk,
    input wire rst,

    // start and abort
    input  wire             start,
    input  wire             start_dir,
    input  wire [KEY_W-1:0] start_key,
    input  wire [    255:0] start_data,
    input  wire [CTR_W-1:0] start_ctr,
    input  wire             abort,
    output wire             busy,

    // write wave toward the bank of load_dir
    output wire             wave_req,
    input  wire             wave_grant,
    output wire             load_dir,
    output wire [KEY_W-1:0] load_key,
    output wire [CTR_W-1:0] load_ctr,
    output wire [   1919:0] load_rk,
    output wire [   1023:0] load_h
);

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_EXPAND = 3'd1;
  localparam [STATE_W-1:0] ST_POWER = 3'd2;
  localparam [STATE_W-1:0] ST_WAIT = 3'd3;
  localparam [STATE_W-1:0] ST_WAVE = 3'd4;

  localparam ROUND_N = 15;
  localparam LAST_ROUND = 14;
  localparam POWER_N = 8;
  localparam LAST_STAGE = 14;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [3:0] step_reg;
  reg [3:0] step_next;
  reg second_reg;
  reg second_next;
  reg dir_reg;
  reg [KEY_W-1:0] key_reg;
  reg [CTR_W-1:0] ctr_reg;

  // Datapath registers, not reset
  reg [127:0] rk_reg[0:ROUND_N-1];
  reg [127:0] aes_reg;
  reg [31:0] sub_word_reg;
  reg [63:0] sbox_high_reg;
  reg [255:0] sbox_low_reg;
  reg [127:0] power_reg;
  reg [254:0] wide_reg;
  reg [127:0] h_reg[0:POWER_N-1];

  // --------------------------------------------------------------------------
  // Next round key
  // --------------------------------------------------------------------------
  // rk_reg[13] and rk_reg[14] hold the two newest round keys. In round r the
  // pair is (r-1, r) and round key r+1 is formed. The S-box output is
  // registered in the first cycle of the round, because the pair only
  // changes at its end.
  wire [127:0] older_rk = rk_reg[ROUND_N-2];
  wire [127:0] newer_rk = rk_reg[ROUND_N-1];
  wire [31:0] sub_word;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < 4; byte_index = byte_index + 1) begin : g_sub
      spk_aes_sbox u_sbox (
          .in_byte (newer_rk[96+8*byte_index+:8]),
          .out_byte(sub_word[8*byte_index+:8])
      );
    end
  endgenerate

  // An even round key (odd r) also rotates the word and adds the round constant
  reg [7:0] rcon;
  always @(*) begin
    case (step_reg)
      4'd1:    rcon = 8'h01;
      4'd3:    rcon = 8'h02;
      4'd5:    rcon = 8'h04;
      4'd7:    rcon = 8'h08;
      4'd9:    rcon = 8'h10;
      4'd11:   rcon = 8'h20;
      4'd13:   rcon = 8'h40;
      default: rcon = 8'h00;
    endcase
  end

  // The running XOR of the older words is formed beside the S-box, so the
  // substituted word passes a single XOR on its way to every word
  wire [ 31:0] rot_word = {sub_word_reg[7:0], sub_word_reg[31:8]};
  wire [ 31:0] temp_word = step_reg[0] ? (rot_word ^ {24'd0, rcon}) : sub_word_reg;
  wire [ 31:0] older01 = older_rk[31:0] ^ older_rk[63:32];
  wire [ 31:0] older012 = older01 ^ older_rk[95:64];
  wire [ 31:0] older0123 = older012 ^ older_rk[127:96];
  wire [ 31:0] word0 = older_rk[31:0] ^ temp_word;
  wire [ 31:0] word1 = older01 ^ temp_word;
  wire [ 31:0] word2 = older012 ^ temp_word;
  wire [ 31:0] word3 = older0123 ^ temp_word;
  wire [127:0] next_rk = {word3, word2, word1, word0};

  // --------------------------------------------------------------------------
  // Hash key round and power multiply
  // --------------------------------------------------------------------------
  // A hash key round and a power each take two cycles, because neither fits
  // one. The power registers its partial products. The round splits SubBytes
  // across both cycles: the first registers the high nibble of each byte and
  // the low nibble decoded one-hot, and the second looks up the sixteen
  // entries of the high nibble and picks one by the decoded low nibble.
  wire [ 63:0] sbox_high_next;
  wire [255:0] sbox_low_next;
  wire [127:0] sub_state;
  wire [127:0] round_out;
  wire [190:0] low_half;
  wire [190:0] high_half;
  wire [254:0] wide = {64'd0, low_half} ^ {high_half, 64'd0};
  wire [127:0] product;

  genvar low;
  generate
    for (byte_index = 0; byte_index < 16; byte_index = byte_index + 1) begin : g_round_sbox
      wire [  3:0] high = sbox_high_reg[4*byte_index+:4];
      wire [ 15:0] low_onehot = sbox_low_reg[16*byte_index+:16];
      wire [127:0] entries;
      reg  [  7:0] value;

      assign sbox_high_next[4*byte_index+:4]  = aes_reg[8*byte_index+4+:4];
      assign sbox_low_next[16*byte_index+:16] = 16'd1 << aes_reg[8*byte_index+:4];

      for (low = 0; low < 16; low = low + 1) begin : g_entry
        spk_aes_sbox u_sbox (
            .in_byte ({high, low[3:0]}),
            .out_byte(entries[8*low+:8])
        );
      end

      integer entry;
      always @(*) begin
        value = 8'd0;
        for (entry = 0; entry < 16; entry = entry + 1) begin
          value = value | ({8{low_onehot[entry]}} & entries[8*entry+:8]);
        end
      end

      assign sub_state[8*byte_index+:8] = value;
    end
  endgenerate

  // ShiftRows: byte 4c+r comes from byte 4((c+r) mod 4)+r
  wire [127:0] shift_state = {
    sub_state[95:88],
    sub_state[55:48],
    sub_state[15:8],
    sub_state[103:96],
    sub_state[63:56],
    sub_state[23:16],
    sub_state[111:104],
    sub_state[71:64],
    sub_state[31:24],
    sub_state[119:112],
    sub_state[79:72],
    sub_state[39:32],
    sub_state[127:120],
    sub_state[87:80],
    sub_state[47:40],
    sub_state[7:0]
  };

  // MixColumns
  wire [127:0] carry = (shift_state >> 7) & {16{8'h01}};
  wire [127:0] doubled = ((shift_state & {16{8'h7f}}) << 1) ^ carry ^ (carry << 1) ^
      (carry << 3) ^ (carry << 4);
  wire [127:0] mix_state;

  genvar column;
  generate
    for (column = 0; column < 4; column = column + 1) begin : g_mix
      wire [31:0] a = shift_state[32*column+:32];
      wire [31:0] d = doubled[32*column+:32];
      assign mix_state[32*column+:32] = d ^ {d[7:0], d[31:8]} ^ {a[7:0], a[31:8]} ^
          {a[15:0], a[31:16]} ^ {a[23:0], a[31:24]};
    end
  endgenerate

  assign round_out = (step_reg == LAST_ROUND ? shift_state : mix_state) ^ newer_rk;

  spk_gf128_mul_part u_low (
      .a      (power_reg),
      .b_half (h_reg[0][63:0]),
      .partial(low_half)
  );

  spk_gf128_mul_part u_high (
      .a      (power_reg),
      .b_half (h_reg[0][127:64]),
      .partial(high_half)
  );

  spk_gf128_reduce u_reduce (
      .wide   (wide_reg),
      .product(product)
  );

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  always @(*) begin
    state_next  = state_reg;
    step_next   = step_reg;
    second_next = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next = ST_EXPAND;
          step_next  = 4'd1;
        end
      end
      ST_EXPAND: begin
        second_next = !second_reg;
        if (second_reg) begin
          step_next = step_reg + 4'd1;
          if (step_reg == LAST_ROUND) begin
            state_next = ST_POWER;
            step_next  = 4'd1;
          end
        end
      end
      ST_POWER: begin
        second_next = !second_reg;
        if (second_reg) begin
          step_next = step_reg + 4'd1;
          if (step_reg == POWER_N - 1) begin
            state_next = ST_WAIT;
          end
        end
      end
      ST_WAIT: begin
        if (wave_grant) begin
          state_next = ST_WAVE;
          step_next  = 4'd1;
        end
      end
      ST_WAVE: begin
        step_next = step_reg + 4'd1;
        if (step_reg == LAST_STAGE) begin
          state_next = ST_IDLE;
        end
      end
      default: state_next = ST_IDLE;
    endcase

    // The staging registers feed a wave in flight, so a granted wave always
    // runs to its end. The bank then leaves the key invalid.
    if (abort && state_reg != ST_WAVE && !(state_reg == ST_WAIT && wave_grant)) begin
      state_next  = ST_IDLE;
      second_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg  <= ST_IDLE;
      step_reg   <= 4'd0;
      second_reg <= 1'b0;
    end else begin
      state_reg  <= state_next;
      step_reg   <= step_next;
      second_reg <= second_next;
    end
  end

  // Target
  always @(posedge clk) begin
    if (rst) begin
      dir_reg <= 1'b0;
      key_reg <= {KEY_W{1'b0}};
      ctr_reg <= {CTR_W{1'b0}};
    end else if (state_reg == ST_IDLE && start) begin
      dir_reg <= start_dir;
      key_reg <= start_key;
      ctr_reg <= start_ctr;
    end
  end

  // --------------------------------------------------------------------------
  // Datapath
  // --------------------------------------------------------------------------
  // Round keys enter at the top of the chain and move down one place per
  // round, so round key k rests in rk_reg[k] once expansion ends. Key
  // material is wiped when a load ends or is aborted, so no copy of a key
  // outlives its rows.
  wire wipe = rst || (state_reg != ST_IDLE && state_next == ST_IDLE);

  integer index;
  always @(posedge clk) begin
    if (wipe) begin
      for (index = 0; index < ROUND_N; index = index + 1) begin
        rk_reg[index] <= 128'd0;
      end
      for (index = 0; index < POWER_N; index = index + 1) begin
        h_reg[index] <= 128'd0;
      end
      aes_reg       <= 128'd0;
      sub_word_reg  <= 32'd0;
      sbox_high_reg <= 64'd0;
      sbox_low_reg  <= 256'd0;
      power_reg     <= 128'd0;
      wide_reg      <= 255'd0;
    end else begin
      if (state_reg == ST_IDLE && start) begin
        rk_reg[ROUND_N-2] <= start_data[127:0];
        rk_reg[ROUND_N-1] <= start_data[255:128];
        aes_reg           <= start_data[127:0];
      end

      if (state_reg == ST_EXPAND && !second_reg) begin
        sub_word_reg  <= sub_word;
        sbox_high_reg <= sbox_high_next;
        sbox_low_reg  <= sbox_low_next;
      end
      if (state_reg == ST_EXPAND && second_reg) begin
        aes_reg <= round_out;
        if (step_reg != LAST_ROUND) begin
          for (index = 0; index < ROUND_N - 1; index = index + 1) begin
            rk_reg[index] <= rk_reg[index+1];
          end
          rk_reg[ROUND_N-1] <= next_rk;
        end
      end

      // H from the last round, then H^2 to H^8
      if (state_reg == ST_EXPAND && second_reg && step_reg == LAST_ROUND) begin
        h_reg[0]  <= round_out;
        power_reg <= round_out;
      end
      if (state_reg == ST_POWER && !second_reg) begin
        wide_reg <= wide;
      end
      if (state_reg == ST_POWER && second_reg) begin
        power_reg <= product;
        for (index = 1; index < POWER_N; index = index + 1) begin
          if (step_reg == index[3:0]) begin
            h_reg[index] <= product;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar slot;
  generate
    for (slot = 0; slot < ROUND_N; slot = slot + 1) begin : g_rk_out
      assign load_rk[128*slot+:128] = rk_reg[slot];
    end
    for (slot = 0; slot < POWER_N; slot = slot + 1) begin : g_h_out
      assign load_h[128*slot+:128] = h_reg[slot];
    end
  endgenerate

  assign busy     = state_reg != ST_IDLE;
  assign wave_req = state_reg == ST_WAIT;
  assign load_dir = dir_reg;
  assign load_key = key_reg;
  assign load_ctr = ctr_reg;

endmodule
