// ============================================================================
// spk_dma_cpl_buf.v : completion buffer, four one-port banks
// ============================================================================
module spk_dma_cpl_buf #(
    parameter DATA_W = 512,
    parameter ROW_W  = 10
) (
    input wire clk,
    input wire rst,

    // two writers, never stalled, rows of different banks
    input wire              wr_valid,
    input wire [ ROW_W-1:0] wr_row,
    input wire [DATA_W-1:0] wr_data,
    input wire              wr2_valid,
    input wire [ ROW_W-1:0] wr2_row,
    input wire [DATA_W-1:0] wr2_data,

    // reader, data the cycle after the grant
    input  wire              rd_req,
    input  wire [ ROW_W-1:0] rd_row,
    output wire              rd_grant,
    output wire [DATA_W-1:0] rd_data
);

  localparam BANK_N = 4;
  localparam DEPTH = (1 << ROW_W) / BANK_N;

  // --------------------------------------------------------------------------
  // Bypass of the previous writes
  // --------------------------------------------------------------------------
  reg              last_valid_reg;
  reg [ ROW_W-1:0] last_row_reg;
  reg [DATA_W-1:0] last_data_reg;
  reg              last2_valid_reg;
  reg [ ROW_W-1:0] last2_row_reg;
  reg [DATA_W-1:0] last2_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      last_valid_reg  <= 1'b0;
      last_row_reg    <= {ROW_W{1'b0}};
      last2_valid_reg <= 1'b0;
      last2_row_reg   <= {ROW_W{1'b0}};
    end else begin
      last_valid_reg  <= wr_valid;
      last2_valid_reg <= wr2_valid;
      if (wr_valid) begin
        last_row_reg <= wr_row;
      end
      if (wr2_valid) begin
        last2_row_reg <= wr2_row;
      end
    end
    if (wr_valid) begin
      last_data_reg <= wr_data;
    end
    if (wr2_valid) begin
      last2_data_reg <= wr2_data;
    end
  end

  // --------------------------------------------------------------------------
  // Bank arbitration
  // --------------------------------------------------------------------------
  // The writers always win their banks. The reader takes its bank when both
  // writers are elsewhere, or needs no bank when the row was just written.
  wire bypass_hit = rd_req && last_valid_reg && (last_row_reg == rd_row);
  wire bypass2_hit = rd_req && last2_valid_reg && (last2_row_reg == rd_row);
  wire conflict = (wr_valid && (wr_row[1:0] == rd_row[1:0])) ||
      (wr2_valid && (wr2_row[1:0] == rd_row[1:0]));
  wire bank_read = rd_req && !bypass_hit && !bypass2_hit && !conflict;

  assign rd_grant = bypass_hit || bypass2_hit || bank_read;

  reg              bypass_reg;
  reg [       1:0] bank_reg;
  reg [DATA_W-1:0] bypass_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      bypass_reg <= 1'b0;
      bank_reg   <= 2'd0;
    end else begin
      bypass_reg <= bypass_hit || bypass2_hit;
      bank_reg   <= rd_row[1:0];
    end
    if (bypass_hit) begin
      bypass_data_reg <= last_data_reg;
    end else if (bypass2_hit) begin
      bypass_data_reg <= last2_data_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  wire [BANK_N*DATA_W-1:0] bank_rdata;

  genvar b;
  generate
    for (b = 0; b < BANK_N; b = b + 1) begin : g_bank
      wire write = wr_valid && (wr_row[1:0] == b);
      wire write2 = wr2_valid && (wr2_row[1:0] == b);
      wire read = bank_read && (rd_row[1:0] == b);
      wire [ROW_W-3:0] write_addr = write2 ? wr2_row[ROW_W-1:2] : wr_row[ROW_W-1:2];

      spk_ram_sp #(
          .WIDTH(DATA_W),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (write || write2 || read),
          .we   (write || write2),
          .addr ((write || write2) ? write_addr : rd_row[ROW_W-1:2]),
          .wdata(write2 ? wr2_data : wr_data),
          .rdata(bank_rdata[DATA_W*b+:DATA_W])
      );
    end
  endgenerate

  assign rd_data = bypass_reg ? bypass_data_reg : bank_rdata[DATA_W*bank_reg+:DATA_W];

endmodule
