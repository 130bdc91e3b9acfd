// ============================================================================
// spk_gcm_hash.v : GHASH contexts, H power RAMs and tag finishing
// ============================================================================
`include "spk_defs.vh"

module spk_gcm_hash #(
    parameter LANES  = `SPK_LANES,
    parameter SLOT_N = 16,
    parameter SLOT_W = 4
) (
    input wire clk,
    input wire rst,

    // schedule contexts, {active, first, last, count[2:0], slot} each
    input wire [2*(6+SLOT_W)-1:0] f1_ctx,
    input wire [2*(6+SLOT_W)-1:0] f0_ctx,
    input wire [2*(6+SLOT_W)-1:0] early_ctx,
    input wire [       LANES-1:0] f1_lane_valid,
    input wire [       LANES-1:0] f1_lane_ctx,
    input wire [     LANES*3-1:0] f1_lane_exp,
    input wire [   LANES*128-1:0] hash_block,

    // H powers from the key store
    input wire              power_load,
    input wire [SLOT_W-1:0] power_slot,
    input wire [ 8*128-1:0] ks_h_rd_data,

    // slot of each finishing context, with its length block and E(K, J0)
    output wire [2*SLOT_W-1:0] fin_slot,
    input  wire [   2*128-1:0] fin_length,
    input  wire [   2*128-1:0] fin_ej0,

    // tags of both contexts
    output wire [      1:0] tag_valid,
    output wire [2*128-1:0] tag_pair,
    output wire [2*128-1:0] tag_key_pair
);

  localparam CTX_W = 6 + SLOT_W;

  // --------------------------------------------------------------------------
  // Contexts and H powers
  // --------------------------------------------------------------------------
  wire [1:0] f1_active;
  wire [1:0] f1_first;
  wire [1:0] f1_last;
  wire [5:0] f1_count;
  wire [1:0] f0_load;
  wire [2*8*128-1:0] f0_power;
  reg [SLOT_W-1:0] fin_slot_reg[0:1];

  genvar ctx_index;
  generate
    for (ctx_index = 0; ctx_index < 2; ctx_index = ctx_index + 1) begin : g_ctx
      wire [CTX_W-1:0] field = f1_ctx[CTX_W*ctx_index+:CTX_W];
      wire [CTX_W-1:0] next_field = f0_ctx[CTX_W*ctx_index+:CTX_W];

      assign f1_active[ctx_index] = field[CTX_W-1];
      assign f1_first[ctx_index] = field[CTX_W-2];
      assign f1_last[ctx_index] = field[CTX_W-3];
      assign f1_count[3*ctx_index+:3] = field[SLOT_W+:3];
      assign f0_load[ctx_index] = next_field[CTX_W-1] && next_field[CTX_W-2];
      wire [CTX_W-1:0] early_field = early_ctx[CTX_W*ctx_index+:CTX_W];

      // H powers of the TLPs of this parity, read the cycle before the load
      spk_ram_1r1w #(
          .WIDTH(8 * 128),
          .DEPTH(SLOT_N / 2)
      ) u_power_ram (
          .clk    (clk),
          .wr_en  (power_load && power_slot[0] == ctx_index),
          .wr_addr(power_slot[SLOT_W-1:1]),
          .wr_data(ks_h_rd_data),
          .rd_en  (early_field[CTX_W-1] && early_field[CTX_W-2]),
          .rd_addr(early_field[SLOT_W-1:1]),
          .rd_data(f0_power[8*128*ctx_index+:8*128])
      );

      always @(posedge clk) begin
        if (f1_last[ctx_index]) fin_slot_reg[ctx_index] <= field[SLOT_W-1:0];
      end

      assign fin_slot[SLOT_W*ctx_index+:SLOT_W] = fin_slot_reg[ctx_index];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // GHASH
  // --------------------------------------------------------------------------
  spk_gcm_ghash #(
      .LANES(LANES)
  ) u_ghash (
      .clk         (clk),
      .rst         (rst),
      .s_block     (hash_block),
      .s_lane_valid(f1_lane_valid),
      .s_lane_ctx  (f1_lane_ctx),
      .s_lane_exp  (f1_lane_exp),
      .s_ctx_active(f1_active),
      .s_ctx_count (f1_count),
      .s_ctx_first (f1_first),
      .s_ctx_last  (f1_last),
      .s_power_load(f0_load),
      .s_power_data(f0_power),
      .s_fin_length(fin_length),
      .s_fin_ej0   (fin_ej0),
      .m_tag_valid (tag_valid),
      .m_tag       (tag_pair),
      .m_tag_h     (tag_key_pair)
  );

endmodule
