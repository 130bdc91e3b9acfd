// ============================================================================
// spk_tx_fifo.v : first-word-fall-through FIFO on a 1R1W RAM
// ============================================================================
module spk_tx_fifo #(
    parameter WIDTH = 64,
    parameter DEPTH = 16
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam ADDR_W = $clog2(DEPTH);
  // The bypass select drives every data bit, so it is kept in one copy per
  // slice of 64 bits to keep its fan-out short.
  localparam SLICE_W = 64;
  localparam SLICE_N = (WIDTH + SLICE_W - 1) / SLICE_W;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  reg  [ ADDR_W:0] wr_ptr_reg;
  reg  [ ADDR_W:0] rd_ptr_reg;
  reg  [SLICE_N-1:0] bypass_reg;
  reg  [WIDTH-1:0] bypass_data_reg;
  wire [WIDTH-1:0] ram_rd_data;

  wire             push = s_valid && s_ready;
  wire             pop = m_valid && m_ready;
  wire [ ADDR_W:0] rd_ptr_next = rd_ptr_reg + {{ADDR_W{1'b0}}, pop};

  assign count   = wr_ptr_reg - rd_ptr_reg;
  assign s_ready = (count != DEPTH[ADDR_W:0]);
  assign m_valid = (count != {(ADDR_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      wr_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      rd_ptr_reg <= {(ADDR_W + 1) {1'b0}};
      bypass_reg <= {SLICE_N{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_reg <= wr_ptr_reg + 1'b1;
      end
      rd_ptr_reg <= rd_ptr_next;
      bypass_reg <= {SLICE_N{push && (wr_ptr_reg[ADDR_W-1:0] == rd_ptr_next[ADDR_W-1:0])}};
    end
  end

  // The RAM is read every cycle at the next head, so a row written in the
  // same cycle returns old data and is taken from the bypass register.
  always @(posedge clk) begin
    bypass_data_reg <= s_data;
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  spk_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg[ADDR_W-1:0]),
      .wr_data(s_data),
      .rd_en  (1'b1),
      .rd_addr(rd_ptr_next[ADDR_W-1:0]),
      .rd_data(ram_rd_data)
  );

  genvar slice;
  generate
    for (slice = 0; slice < SLICE_N; slice = slice + 1) begin : g_slice
      localparam LOW = slice * SLICE_W;
      localparam HIGH = (LOW + SLICE_W > WIDTH) ? WIDTH - 1 : LOW + SLICE_W - 1;

      assign m_data[HIGH:LOW] = bypass_reg[slice] ? bypass_data_reg[HIGH:LOW] : ram_rd_data[HIGH:LOW];
    end
  endgenerate

endmodule
