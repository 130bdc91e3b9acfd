// ============================================================================
// spk_tx_desc_queue.v : two-bank transmit descriptor queue
// ============================================================================
`include "spk_defs.vh"

module spk_tx_desc_queue #(
    parameter DESC_W     = 264 + `SPK_FUNC_W + `SPK_TAG_W,
    parameter DESC_DEPTH = 8
) (
    input wire clk,
    input wire rst,

    // descriptors from the stream stage
    input  wire              desc_in_valid,
    output wire              desc_in_ready,
    input  wire [DESC_W-1:0] desc_in_data,

    // next two descriptors, in order
    output wire              desc_valid,
    input  wire              desc_ready,
    output wire [DESC_W-1:0] desc_data,
    output wire              desc_next_valid,
    input  wire              desc_next_ready,
    output wire [DESC_W-1:0] desc_next_data,

    output wire [$clog2(DESC_DEPTH):0] desc_count
);

  localparam BANK_DEPTH = DESC_DEPTH / 2;

  // Descriptors alternate between two banks, so the packer sees the next two
  // in order and can take both in one beat.
  wire [                 1:0] bank_in_ready;
  wire [                 1:0] bank_valid;
  wire [          DESC_W-1:0] bank_data                                     [0:1];
  wire [$clog2(BANK_DEPTH):0] bank_count                                    [0:1];
  reg                         desc_wr_bank_reg;
  reg                         desc_rd_bank_reg;

  wire                        desc_push = desc_in_valid && desc_in_ready;
  wire                        desc_pop_one = desc_ready && !desc_next_ready;

  assign desc_in_ready   = bank_in_ready[desc_wr_bank_reg];
  assign desc_valid      = bank_valid[desc_rd_bank_reg];
  assign desc_data       = bank_data[desc_rd_bank_reg];
  assign desc_next_valid = &bank_valid;
  assign desc_next_data  = bank_data[!desc_rd_bank_reg];
  assign desc_count      = {1'b0, bank_count[0]} + {1'b0, bank_count[1]};

  always @(posedge clk) begin
    if (rst) begin
      desc_wr_bank_reg <= 1'b0;
      desc_rd_bank_reg <= 1'b0;
    end else begin
      desc_wr_bank_reg <= desc_wr_bank_reg ^ desc_push;
      desc_rd_bank_reg <= desc_rd_bank_reg ^ desc_pop_one;
    end
  end

  // Bank 0 holds the even descriptors and bank 1 the odd ones.
  spk_tx_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(BANK_DEPTH)
  ) u_desc_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_in_valid && !desc_wr_bank_reg),
      .s_ready(bank_in_ready[0]),
      .s_data (desc_in_data),
      .m_valid(bank_valid[0]),
      .m_ready(desc_next_ready || (desc_ready && !desc_rd_bank_reg)),
      .m_data (bank_data[0]),
      .count  (bank_count[0])
  );

  spk_tx_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(BANK_DEPTH)
  ) u_desc_fifo_odd (
      .clk    (clk),
      .rst    (rst),
      .s_valid(desc_in_valid && desc_wr_bank_reg),
      .s_ready(bank_in_ready[1]),
      .s_data (desc_in_data),
      .m_valid(bank_valid[1]),
      .m_ready(desc_next_ready || (desc_ready && desc_rd_bank_reg)),
      .m_data (bank_data[1]),
      .count  (bank_count[1])
  );

endmodule
