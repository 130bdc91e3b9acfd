// ============================================================================
// spk_gcm_key_read.v : round-key and H-power reads of the key store
// ============================================================================

module spk_gcm_key_read #(
    parameter KEY_W  = 8,
    parameter SLOT_W = 4
) (
    input wire clk,
    input wire rst,

    // accepted message
    input wire              s_valid,
    input wire [ KEY_W-1:0] s_key,
    input wire              s_parity,
    input wire [SLOT_W-1:0] s_slot,

    // key store reads
    output wire [        14:0] ks_rk_rd_en,
    output wire [15*KEY_W-1:0] ks_rk_rd_key,
    output wire                ks_h_rd_en,
    output wire [   KEY_W-1:0] ks_h_rd_key,

    // loads into the AES stages and the power RAM
    output reg [      14:0] m_key_load,
    output reg [      14:0] m_key_parity,
    output reg              m_power_load,
    output reg [SLOT_W-1:0] m_power_slot
);

  // Stage k reads its round key k cycles after the start and loads it one
  // cycle later into the key slot of the TLP parity.
  reg     [     14:1] read_valid_reg;
  reg     [KEY_W-1:0] read_key_reg                              [1:14];
  reg     [     14:1] read_parity_reg;
  wire    [     14:0] read_valid = {read_valid_reg, s_valid};
  wire    [     14:0] read_parity = {read_parity_reg, s_parity};

  integer             stage;
  always @(posedge clk) begin
    if (rst) begin
      read_valid_reg <= 14'd0;
      m_key_load     <= 15'd0;
      m_power_load   <= 1'b0;
    end else begin
      read_valid_reg <= read_valid[13:0];
      m_key_load     <= read_valid;
      m_power_load   <= s_valid;
    end
    read_parity_reg <= read_parity[13:0];
    m_key_parity    <= read_parity;
    m_power_slot    <= s_slot;
    read_key_reg[1] <= s_key;
    for (stage = 2; stage < 15; stage = stage + 1) begin
      read_key_reg[stage] <= read_key_reg[stage-1];
    end
  end

  assign ks_rk_rd_en = read_valid;
  assign ks_rk_rd_key[KEY_W-1:0] = s_key;
  genvar key_stage;
  generate
    for (key_stage = 1; key_stage < 15; key_stage = key_stage + 1) begin : g_key_read
      assign ks_rk_rd_key[KEY_W*key_stage+:KEY_W] = read_key_reg[key_stage];
    end
  endgenerate

  assign ks_h_rd_en  = s_valid;
  assign ks_h_rd_key = s_key;

endmodule
