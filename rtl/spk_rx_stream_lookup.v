// ============================================================================
// spk_rx_stream_lookup.v : expected counters and stream lookup
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_lookup #(
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter CTR_W    = `SPK_CTR_W,
    parameter AHEAD_W  = 4
) (
    input wire clk,
    input wire rst,

    // descriptor taken by the GCM
    input wire             msg_fire,
    input wire [KEY_W-1:0] msg_key,

    // message entering stage 1
    input wire             in_fire,
    input wire             rd_en,
    input wire [KEY_W-1:0] rd_key,
    input wire [     63:0] msg_ctr,

    // malformed frame ends of the entering beat
    input wire open_bad,
    input wire msg_bad,

    // message in stage 1, looked up as its first beat enters the GCM
    input  wire [   KEY_W-1:0] s1_key,
    input  wire [STREAM_W-1:0] s1_stream,
    input  wire                lk_fire,
    output wire                lk_ok,
    output wire [         2:0] lk_cause,
    output wire                park_valid,

    // stream state and keys
    input wire [  STREAM_N-1:0] stream_active,
    input wire [  STREAM_N-1:0] stream_failed,
    input wire [  STREAM_N-1:0] lk_failed,
    input wire [(1<<KEY_W)-1:0] rx_key_valid,
    input wire                  rx_ctr_set_valid,
    input wire [     KEY_W-1:0] rx_ctr_set_key,
    input wire [     CTR_W-1:0] rx_ctr_set_value
);

  localparam KEY_N = 1 << KEY_W;
  localparam AHEAD_N = 1 << AHEAD_W;

  // --------------------------------------------------------------------------
  // Valid bit taken with the rows
  // --------------------------------------------------------------------------
  // The GCM reads a message's rows from the cycle it takes the descriptor, so
  // the valid bit is sampled then and queued until the lookup of that message.
  // A load that ends between the two would otherwise pass a message that read
  // the rows before the wave. Lookups follow descriptors in order, one each.
  reg [AHEAD_N-1:0] taken_valid_reg;
  reg [AHEAD_W-1:0] taken_push_reg;
  reg [AHEAD_W-1:0] taken_pop_reg;

  always @(posedge clk) begin
    if (rst) begin
      taken_push_reg <= {AHEAD_W{1'b0}};
      taken_pop_reg  <= {AHEAD_W{1'b0}};
    end else begin
      if (msg_fire) begin
        taken_push_reg <= taken_push_reg + 1'b1;
      end
      if (lk_fire) begin
        taken_pop_reg <= taken_pop_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (msg_fire) begin
      taken_valid_reg[taken_push_reg] <= rx_key_valid[msg_key];
    end
  end

  wire key_valid_now = rx_key_valid[s1_key] && taken_valid_reg[taken_pop_reg];

  // --------------------------------------------------------------------------
  // Stage 1 counter state
  // --------------------------------------------------------------------------
  reg [CTR_W-1:0] s1_ctr_reg;
  reg s1_ctr_hi_reg;
  reg s1_exp_fwd_reg;
  reg [CTR_W-1:0] s1_exp_fwd_value_reg;
  reg s1_exh_reg;
  reg s1_msg_bad_reg;
  reg [KEY_N-1:0] exh_reg;
  reg [KEY_N-1:0] written_reg;
  reg park_valid_reg;
  reg [KEY_W-1:0] park_key_reg;
  reg [CTR_W-1:0] park_value_reg;

  wire [CTR_W-1:0] ctr_low = msg_ctr[CTR_W-1:0];
  wire ctr_high = (CTR_W < 64) ? |(msg_ctr & ~{{(64 - CTR_W) {1'b0}}, {CTR_W{1'b1}}}) : 1'b0;

  // --------------------------------------------------------------------------
  // Expected counters
  // --------------------------------------------------------------------------
  wire [CTR_W-1:0] s1_ctr_inc = s1_ctr_reg + 1'b1;
  wire s1_ctr_last = &s1_ctr_reg;

  // expected counter of the message in stage 1
  wire [CTR_W-1:0] ram_rd_data;
  wire [CTR_W-1:0] s1_exp = s1_exp_fwd_reg ? s1_exp_fwd_value_reg : ram_rd_data;

  // lookup, evaluated in the cycle the message enters the GCM
  reg lk_ok_now;
  reg [2:0] lk_cause_now;
  always @* begin
    lk_ok_now = 1'b1;
    lk_cause_now = `SPK_SFAIL_NONE;
    if (!stream_active[s1_stream]) begin
      lk_ok_now = 1'b0;
      lk_cause_now = `SPK_SFAIL_INACTIVE;
    end else if (stream_failed[s1_stream] || lk_failed[s1_stream]) begin
      lk_ok_now = 1'b0;
      lk_cause_now = `SPK_SFAIL_NONE;
    end else if (!key_valid_now) begin
      lk_ok_now = 1'b0;
      lk_cause_now = `SPK_SFAIL_KEY;
    end else if (s1_exh_reg) begin
      lk_ok_now = 1'b0;
      lk_cause_now = `SPK_SFAIL_EXHAUST;
    end else if (s1_ctr_hi_reg || s1_ctr_reg != s1_exp) begin
      lk_ok_now = 1'b0;
      lk_cause_now = `SPK_SFAIL_COUNTER;
    end
  end

  wire ctr_wr = lk_fire && lk_ok_now;
  wire ctr_set_hit_s1 = rx_ctr_set_valid && (rx_ctr_set_key == s1_key);

  // --------------------------------------------------------------------------
  // Pending advance
  // --------------------------------------------------------------------------
  // A malformed TLP moves no counter, and its frame may end beats after its
  // lookup. A passed lookup therefore leaves its advance pending, and the
  // advance is dropped when the beat that ends the frame malformed enters
  // stage 1. A pending advance is written at the next lookup, so the table
  // keeps one write per lookup and the park below still covers every clash.
  // A key-load start for its key drops it, as the start wins.
  reg             pend_valid_reg;
  reg [KEY_W-1:0] pend_key_reg;
  reg [CTR_W-1:0] pend_value_reg;
  reg             pend_exh_reg;

  wire drop_open = in_fire && open_bad;
  wire pend_hit_set = rx_ctr_set_valid && (rx_ctr_set_key == pend_key_reg);
  wire pend_new = ctr_wr && !ctr_set_hit_s1 && !s1_msg_bad_reg && !drop_open;
  wire pend_wr = lk_fire && pend_valid_reg && !pend_hit_set;

  always @(posedge clk) begin
    if (rst) begin
      pend_valid_reg <= 1'b0;
    end else if (lk_fire) begin
      pend_valid_reg <= pend_new;
    end else if (drop_open || pend_hit_set) begin
      pend_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (lk_fire) begin
      pend_key_reg   <= s1_key;
      pend_value_reg <= s1_ctr_inc;
      pend_exh_reg   <= s1_ctr_last;
    end
  end

  // Counters sit in a 1R1W register file, with flops for the exhausted flag
  // and for a written flag, because an entry never written since reset reads
  // as zero. The key-load start and the pending write share the write port.
  // The start goes first and a clashing write is parked for a cycle, during
  // which no message is issued.
  wire park_hit_set = rx_ctr_set_valid && (rx_ctr_set_key == park_key_reg);

  wire ram_wr_en = rx_ctr_set_valid || park_valid_reg || pend_wr;
  wire [KEY_W-1:0] ram_wr_key = rx_ctr_set_valid ? rx_ctr_set_key :
      park_valid_reg ? park_key_reg : pend_key_reg;
  wire [CTR_W-1:0] ram_wr_value = rx_ctr_set_valid ? rx_ctr_set_value :
      park_valid_reg ? park_value_reg : pend_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      park_valid_reg <= 1'b0;
    end else if (rx_ctr_set_valid && pend_wr) begin
      park_valid_reg <= 1'b1;
    end else if (!rx_ctr_set_valid || park_hit_set) begin
      park_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rx_ctr_set_valid && pend_wr) begin
      park_key_reg   <= pend_key_reg;
      park_value_reg <= pend_value_reg;
    end
  end

  // Read for the arriving stream TLP, bypassing writes not yet in the RAM.
  // When the arriving beat ends the open TLP malformed, the advance of that
  // TLP is skipped, whether its lookup is made now or was made earlier, and
  // the read falls through to the value the TLP itself was checked against.
  reg rd_fwd;
  reg [CTR_W-1:0] rd_fwd_value;
  reg rd_exh;

  wire rd_hit_s1 = ctr_wr && !ctr_set_hit_s1 && !s1_msg_bad_reg && !open_bad &&
      s1_key == rd_key;
  wire rd_hit_pend = pend_valid_reg && !(open_bad && !lk_fire) && pend_key_reg == rd_key;

  always @* begin
    rd_fwd = 1'b1;
    rd_fwd_value = {CTR_W{1'b0}};
    rd_exh = exh_reg[rd_key];
    if (rx_ctr_set_valid && rx_ctr_set_key == rd_key) begin
      rd_fwd_value = rx_ctr_set_value;
      rd_exh = 1'b0;
    end else if (rd_hit_s1) begin
      rd_fwd_value = s1_ctr_inc;
      rd_exh = s1_ctr_last;
    end else if (rd_hit_pend) begin
      rd_fwd_value = pend_value_reg;
      rd_exh = pend_exh_reg;
    end else if (park_valid_reg && park_key_reg == rd_key) begin
      rd_fwd_value = park_value_reg;
    end else if (written_reg[rd_key]) begin
      rd_fwd = 1'b0;
    end
  end

  spk_ram_1r1w #(
      .WIDTH(CTR_W),
      .DEPTH(KEY_N)
  ) u_expected (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_key),
      .wr_data(ram_wr_value),
      .rd_en  (rd_en),
      .rd_addr(rd_key),
      .rd_data(ram_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      exh_reg <= {KEY_N{1'b0}};
      written_reg <= {KEY_N{1'b0}};
    end else begin
      if (pend_wr) begin
        exh_reg[pend_key_reg] <= pend_exh_reg;
        written_reg[pend_key_reg] <= 1'b1;
      end
      if (rx_ctr_set_valid) begin
        exh_reg[rx_ctr_set_key] <= 1'b0;
        written_reg[rx_ctr_set_key] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      s1_ctr_reg <= ctr_low;
      s1_ctr_hi_reg <= ctr_high;
      s1_exp_fwd_reg <= rd_fwd;
      s1_exp_fwd_value_reg <= rd_fwd_value;
      s1_exh_reg <= rd_exh;
      s1_msg_bad_reg <= msg_bad;
    end else if (ctr_set_hit_s1) begin
      s1_exp_fwd_reg <= 1'b1;
      s1_exp_fwd_value_reg <= rx_ctr_set_value;
      s1_exh_reg <= 1'b0;
    end
  end

  assign lk_ok = lk_ok_now;
  assign lk_cause = lk_cause_now;
  assign park_valid = park_valid_reg;

endmodule
