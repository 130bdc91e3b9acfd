// ============================================================================
// spk_rx_router_queue.v : small flop queue with several writes per cycle
// ============================================================================
module spk_rx_router_queue #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter WR_N  = 2,
    // writes already granted that reach the queue a cycle later
    parameter HOLD_N = 0
) (
    input wire clk,
    input wire rst,

    // writes, packed from slot 0 upwards
    input  wire [      WR_N-1:0] push_valid,
    input  wire [WR_N*WIDTH-1:0] push_data,
    output wire                  room,

    // read side
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,

    // contents, for the busy vector
    output wire [      DEPTH-1:0] entry_valid,
    output wire [DEPTH*WIDTH-1:0] entry_data
);

  localparam PTR_W = $clog2(DEPTH);

  reg     [WIDTH-1:0] entry_reg                [0:DEPTH-1];
  reg     [PTR_W-1:0] head_reg;
  reg     [PTR_W-1:0] tail_reg;
  reg     [  PTR_W:0] count_reg;

  wire                pop = m_valid && m_ready;
  reg     [  PTR_W:0] push_count;
  integer             k;

  always @* begin
    push_count = {(PTR_W + 1) {1'b0}};
    for (k = 0; k < WR_N; k = k + 1) begin
      push_count = push_count + {{PTR_W{1'b0}}, push_valid[k]};
    end
  end

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // The room flag is registered from the next count, because it gates the
  // advance of the whole router pipeline.
  localparam [PTR_W:0] ROOM_LIMIT = DEPTH - WR_N - HOLD_N;

  reg            room_reg;
  wire [PTR_W:0] count_next = count_reg + push_count - {{PTR_W{1'b0}}, pop};

  always @(posedge clk) begin
    if (rst) begin
      head_reg  <= {PTR_W{1'b0}};
      tail_reg  <= {PTR_W{1'b0}};
      count_reg <= {(PTR_W + 1) {1'b0}};
      room_reg  <= 1'b1;
    end else begin
      tail_reg  <= tail_reg + push_count[PTR_W-1:0];
      count_reg <= count_next;
      room_reg  <= (count_next <= ROOM_LIMIT);
      if (pop) begin
        head_reg <= head_reg + 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    for (k = 0; k < WR_N; k = k + 1) begin
      if (push_valid[k]) begin
        entry_reg[tail_reg+k[PTR_W-1:0]] <= push_data[k*WIDTH+:WIDTH];
      end
    end
  end

  assign room    = room_reg;
  assign m_valid = (count_reg != 0);
  assign m_data  = entry_reg[head_reg];

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  genvar g;
  generate
    for (g = 0; g < DEPTH; g = g + 1) begin : g_entry
      wire [PTR_W-1:0] offset = g[PTR_W-1:0] - head_reg;
      assign entry_valid[g] = ({1'b0, offset} < count_reg);
      assign entry_data[g*WIDTH+:WIDTH] = entry_reg[g];
    end
  endgenerate

endmodule
