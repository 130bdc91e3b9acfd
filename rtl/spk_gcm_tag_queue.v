// ============================================================================
// spk_gcm_tag_queue.v : GCM tags in message order
// ============================================================================

module spk_gcm_tag_queue (
    input wire clk,
    input wire rst,

    // tags of the two contexts, and which context holds the older TLP
    input wire         s_order,
    input wire [  1:0] s_tag_valid,
    input wire [255:0] s_tag,
    input wire [255:0] s_tag_h,

    output wire [  1:0] m_push_count,
    output wire         m_tag_valid,
    output wire [127:0] m_tag,
    output wire [127:0] m_tag_h
);

  // When both contexts finish together the older TLP goes first. H of the
  // key travels with each tag.
  reg  [  1:0] order_reg;
  reg  [255:0] tag_queue_reg                                                              [0:3];
  reg  [  2:0] tag_head_reg;
  reg  [  2:0] tag_tail_reg;

  wire         older_ctx = order_reg[1];
  wire         push_first = s_tag_valid[older_ctx];
  wire         push_second = s_tag_valid[!older_ctx];
  wire [  1:0] push_count = {1'b0, push_first} + {1'b0, push_second};
  wire [255:0] tag_older = {s_tag_h[128*older_ctx+:128], s_tag[128*older_ctx+:128]};
  wire [255:0] tag_newer = {s_tag_h[128*(!older_ctx)+:128], s_tag[128*(!older_ctx)+:128]};
  wire         tag_present = (tag_head_reg != tag_tail_reg);

  always @(posedge clk) begin
    if (rst) begin
      order_reg    <= 2'd0;
      tag_head_reg <= 3'd0;
      tag_tail_reg <= 3'd0;
    end else begin
      order_reg    <= {order_reg[0], s_order};
      tag_tail_reg <= tag_tail_reg + {1'b0, push_count};
      if (tag_present) tag_head_reg <= tag_head_reg + 1'b1;
    end
    if (push_first) tag_queue_reg[tag_tail_reg[1:0]] <= tag_older;
    if (push_second && push_first) tag_queue_reg[tag_tail_reg[1:0]+2'd1] <= tag_newer;
    if (push_second && !push_first) tag_queue_reg[tag_tail_reg[1:0]] <= tag_newer;
  end

  wire [255:0] tag_head = tag_queue_reg[tag_head_reg[1:0]];

  assign m_push_count = push_count;
  assign m_tag_valid  = tag_present;
  assign m_tag        = tag_head[127:0];
  assign m_tag_h      = tag_head[255:128];

endmodule
