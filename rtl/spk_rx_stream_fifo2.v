// ============================================================================
// spk_rx_stream_fifo2.v : show-ahead register FIFO, two pushes per cycle
// ============================================================================
module spk_rx_stream_fifo2 #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             push2,
    input  wire [WIDTH-1:0] push2_data,
    input  wire             pop,
    output wire [WIDTH-1:0] head,
    output wire             empty,
    output wire             full
);

  localparam PTR_W = $clog2(DEPTH);
  localparam MEM_N = 1 << PTR_W;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST = LAST_INDEX[PTR_W-1:0];

  function [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next = (ptr == LAST) ? {PTR_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  // The second push is written after the first one, or alone in its place.
  reg  [CNT_W-1:0] count_reg;
  reg  [PTR_W-1:0] wr_ptr_reg;
  reg  [PTR_W-1:0] rd_ptr_reg;
  // The array is a power of two deep, so no pointer value reads past its
  // end. Entries from DEPTH up are never written.
  reg  [WIDTH-1:0] mem_reg    [0:MEM_N-1];

  wire             do_pop = pop && (count_reg != {CNT_W{1'b0}});
  wire [      1:0] pushes = {1'b0, push} + {1'b0, push2};
  wire [PTR_W-1:0] wr_ptr_second = ptr_next(wr_ptr_reg);
  wire [WIDTH-1:0] first_data = push ? push_data : push2_data;

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {CNT_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      count_reg <= count_reg + {{(CNT_W - 2) {1'b0}}, pushes} - {{(CNT_W - 1) {1'b0}}, do_pop};
      if (pushes == 2'd1) wr_ptr_reg <= wr_ptr_second;
      if (pushes == 2'd2) wr_ptr_reg <= ptr_next(wr_ptr_second);
      if (do_pop) rd_ptr_reg <= ptr_next(rd_ptr_reg);
    end
  end

  // --------------------------------------------------------------------------
  // Register array
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (pushes != 2'd0) mem_reg[wr_ptr_reg] <= first_data;
    if (pushes == 2'd2) mem_reg[wr_ptr_second] <= push2_data;
  end

  assign head  = mem_reg[rd_ptr_reg];
  assign empty = (count_reg == {CNT_W{1'b0}});
  assign full  = (count_reg == DEPTH[CNT_W-1:0]);

endmodule
