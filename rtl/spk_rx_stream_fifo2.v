// ============================================================================
// spk_rx_stream_fifo2.v : show-ahead register FIFO, two pushes per cycle
// ============================================================================
module spk_rx_stream_fifo2 #(
    parameter WIDTH    = 8,
    parameter DEPTH    = 4,
    parameter HEAD_REG = 0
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
  wire [CNT_W-1:0] count_next = count_reg + {{(CNT_W - 2) {1'b0}}, pushes} -
      {{(CNT_W - 1) {1'b0}}, do_pop};
  wire [PTR_W-1:0] rd_ptr_next = do_pop ? ptr_next(rd_ptr_reg) : rd_ptr_reg;

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {CNT_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
    end else begin
      count_reg <= count_next;
      if (pushes == 2'd1) wr_ptr_reg <= wr_ptr_second;
      if (pushes == 2'd2) wr_ptr_reg <= ptr_next(wr_ptr_second);
      rd_ptr_reg <= rd_ptr_next;
    end
  end

  // --------------------------------------------------------------------------
  // Register array
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (pushes != 2'd0) mem_reg[wr_ptr_reg] <= first_data;
    if (pushes == 2'd2) mem_reg[wr_ptr_second] <= push2_data;
  end

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  // With HEAD_REG the head and the empty flag are loaded a cycle ahead, with
  // this cycle's writes forwarded, so the array read and the count compare
  // stay off the paths that start at the head.
  generate
    if (HEAD_REG != 0) begin : g_head_reg
      reg [WIDTH-1:0] head_reg;
      reg             empty_reg;

      always @(posedge clk) begin
        if (rst) begin
          empty_reg <= 1'b1;
        end else begin
          empty_reg <= (count_next == {CNT_W{1'b0}});
        end

        if ((pushes == 2'd2) && (rd_ptr_next == wr_ptr_second)) begin
          head_reg <= push2_data;
        end else if ((pushes != 2'd0) && (rd_ptr_next == wr_ptr_reg)) begin
          head_reg <= first_data;
        end else begin
          head_reg <= mem_reg[rd_ptr_next];
        end
      end

      assign head  = head_reg;
      assign empty = empty_reg;
    end else begin : g_head_array
      assign head  = mem_reg[rd_ptr_reg];
      assign empty = (count_reg == {CNT_W{1'b0}});
    end
  endgenerate

  assign full = (count_reg == DEPTH[CNT_W-1:0]);

endmodule
