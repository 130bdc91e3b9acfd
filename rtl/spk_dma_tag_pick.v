// ============================================================================
// spk_dma_tag_pick.v : retiring and free read tag picks
// ============================================================================
module spk_dma_tag_pick #(
    parameter TAG_N = 128,
    parameter TAG_W = 7
) (
    input wire clk,
    input wire rst,

    input wire [TAG_N-1:0] retire_ready,
    input wire [TAG_N-1:0] free_vec,
    input wire             alloc_valid,

    output wire             retire_valid,
    output wire [TAG_W-1:0] retire_tag,
    output wire             free_valid,
    output wire [TAG_W-1:0] free_tag
);

  integer t;

  // Index of the lowest set bit. The bits below each position are found by
  // an OR prefix of log2 depth, so no priority chain runs across the vector.
  function automatic [TAG_W-1:0] lowest_set(input [TAG_N-1:0] vec);
    reg [TAG_N-1:0] below;
    reg [TAG_N-1:0] first;
    reg [TAG_N-1:0] mask;
    integer k;
    integer b;
    begin
      below = vec << 1;
      for (k = 1; k < TAG_N; k = k * 2) begin
        below = below | (below << k);
      end
      first = vec & ~below;
      for (b = 0; b < TAG_W; b = b + 1) begin
        for (k = 0; k < TAG_N; k = k + 1) begin
          mask[k] = ((k >> b) & 1) != 0;
        end
        lowest_set[b] = |(first & mask);
      end
    end
  endfunction

  // Both picks are registered. A tag ready to retire stays ready until it
  // retires, so the pick of one cycle retires in the next, and that tag is
  // left out of the next pick. The lowest free tag is picked twice, with and
  // without the tag offered now, and the allocation selects between them.
  reg [TAG_N-1:0] retire_req;
  reg [TAG_N-1:0] free_other;
  reg [TAG_W-1:0] retire_pick;
  reg [TAG_W-1:0] free_pick;
  reg [TAG_W-1:0] free_other_pick;
  reg             retire_valid_reg;
  reg [TAG_W-1:0] retire_tag_reg;
  reg             free_valid_reg;
  reg [TAG_W-1:0] free_tag_reg;

  always @(*) begin
    for (t = 0; t < TAG_N; t = t + 1) begin
      free_other[t] = free_vec[t] && !(free_valid_reg && (free_tag_reg == t[TAG_W-1:0]));
      retire_req[t] = retire_ready[t] && !(retire_valid_reg && (retire_tag_reg == t[TAG_W-1:0]));
    end
  end

  // lowest tag first
  always @(*) begin
    retire_pick     = lowest_set(retire_req);
    free_pick       = lowest_set(free_vec);
    free_other_pick = lowest_set(free_other);
  end

  always @(posedge clk) begin
    if (rst) begin
      retire_valid_reg <= 1'b0;
      retire_tag_reg   <= {TAG_W{1'b0}};
      free_valid_reg   <= 1'b0;
      free_tag_reg     <= {TAG_W{1'b0}};
    end else begin
      retire_valid_reg <= |retire_req;
      retire_tag_reg   <= retire_pick;
      if (alloc_valid) begin
        free_valid_reg <= |free_other;
        free_tag_reg   <= free_other_pick;
      end else begin
        free_valid_reg <= |free_vec;
        free_tag_reg   <= free_pick;
      end
    end
  end

  assign retire_valid = retire_valid_reg;
  assign retire_tag   = retire_tag_reg;
  assign free_valid   = free_valid_reg;
  assign free_tag     = free_tag_reg;

endmodule
