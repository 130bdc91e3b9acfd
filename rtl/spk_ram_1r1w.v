// ============================================================================
// spk_ram_1r1w.v : one-read one-write RAM wrapper
// ============================================================================
module spk_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  // Only the synthesis flow defines SPK_MACROS. Simulation keeps the array.
  // Arrays of 4,096 bits or more go to macros, so that the small key store's
  // 128 x 32 arrays are RAMs and not registers.
`ifdef SPK_MACROS
  localparam ADDR_W = $clog2(DEPTH);
  localparam MACRO_BITS = 4096;
  localparam MACRO_MAP = (WIDTH * DEPTH >= MACRO_BITS);

  // --------------------------------------------------------------------------
  // Macro table
  // --------------------------------------------------------------------------
  // Cost is the footprint with its 2 um halo in um^2, plus 200 um^2 for each
  // instance so that a few large macros win over many small ones.
  localparam KIND_N = 3;

  function integer tile_depth(input integer kind);
    case (kind)
      0:       tile_depth = 128;
      1:       tile_depth = 64;
      default: tile_depth = 32;
    endcase
  endfunction

  function integer tile_width(input integer kind);
    case (kind)
      0:       tile_width = 64;
      1:       tile_width = 64;
      default: tile_width = 46;
    endcase
  endfunction

  function integer tile_cost(input integer kind);
    case (kind)
      0:       tile_cost = 465;
      1:       tile_cost = 396;
      default: tile_cost = 210;
    endcase
  endfunction

  function integer best_kind(input integer width, input integer depth);
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < KIND_N; kind = kind + 1) begin
        cost = ((width + tile_width(kind) - 1) / tile_width(kind)) *
            ((depth + tile_depth(kind) - 1) / tile_depth(kind)) * (tile_cost(kind) + 200);
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam KIND = best_kind(WIDTH, DEPTH);
  localparam TILE_D = tile_depth(KIND);
  localparam TILE_W = tile_width(KIND);
  localparam TILE_AW = $clog2(TILE_D);
  localparam SLICE_N = (WIDTH + TILE_W - 1) / TILE_W;
  localparam BANK_N = (DEPTH + TILE_D - 1) / TILE_D;
  localparam PAD_W = SLICE_N * TILE_W - WIDTH;
  localparam BANK_W = (ADDR_W > TILE_AW) ? ADDR_W - TILE_AW : 1;
`else
  localparam MACRO_MAP = 0;
`endif

  generate
    if (MACRO_MAP) begin : g_macro
`ifdef SPK_MACROS
      // ----------------------------------------------------------------------
      // Macro tiles
      // ----------------------------------------------------------------------
      wire [       TILE_AW-1:0] tile_wr_addr;
      wire [       TILE_AW-1:0] tile_rd_addr;
      wire [        BANK_W-1:0] wr_bank;
      wire [        BANK_W-1:0] rd_bank;
      wire [SLICE_N*TILE_W-1:0] tile_wr_data;
      wire [SLICE_N*TILE_W-1:0] bank_rd_data [0:(1<<BANK_W)-1];

      // Address split
      if (ADDR_W > TILE_AW) begin : g_banked
        assign tile_wr_addr = wr_addr[TILE_AW-1:0];
        assign tile_rd_addr = rd_addr[TILE_AW-1:0];
        assign wr_bank      = wr_addr[ADDR_W-1:TILE_AW];
        assign rd_bank      = rd_addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W == TILE_AW) begin : g_exact
        assign tile_wr_addr = wr_addr;
        assign tile_rd_addr = rd_addr;
        assign wr_bank      = 1'b0;
        assign rd_bank      = 1'b0;
      end else begin : g_short
        assign tile_wr_addr = {{(TILE_AW - ADDR_W) {1'b0}}, wr_addr};
        assign tile_rd_addr = {{(TILE_AW - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank      = 1'b0;
        assign rd_bank      = 1'b0;
      end

      // Write data padding
      if (PAD_W > 0) begin : g_pad
        assign tile_wr_data = {{PAD_W{1'b0}}, wr_data};
      end else begin : g_no_pad
        assign tile_wr_data = wr_data;
      end

      genvar b;
      genvar s;

      // Bank numbers past the last bank read zero.
      for (b = BANK_N; b < (1 << BANK_W); b = b + 1) begin : g_bank_pad
        assign bank_rd_data[b] = {(SLICE_N * TILE_W) {1'b0}};
      end
      for (b = 0; b < BANK_N; b = b + 1) begin : g_bank
        wire tile_wen = wr_en && (wr_bank == b);
        wire tile_ren = rd_en && (rd_bank == b);

        for (s = 0; s < SLICE_N; s = s + 1) begin : g_slice
          wire [TILE_W-1:0] tile_wd = tile_wr_data[s*TILE_W+:TILE_W];
          wire [TILE_W-1:0] tile_rd;

          assign bank_rd_data[b][s*TILE_W+:TILE_W] = tile_rd;

          // Every bit is written, so the write mask is tied high.
          case (KIND)
            0: begin : g_128x64
              fakeregfile_128x64 u_tile (
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_W{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd)
              );
            end
            1: begin : g_64x64
              fakeregfile_64x64 u_tile (
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_W{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd)
              );
            end
            default:
            begin : g_32x46
              fakeregfile_32x46 u_tile (
                  .wclk     (clk),
                  .wen_in   (tile_wen),
                  .waddr_in (tile_wr_addr),
                  .wdata_in (tile_wd),
                  .wmask_in ({TILE_W{1'b1}}),
                  .rclk     (clk),
                  .ren_in   (tile_ren),
                  .raddr_in (tile_rd_addr),
                  .rdata_out(tile_rd)
              );
            end
          endcase
        end
      end

      // Read bank select
      // The macros hold their output between reads, so the select only moves
      // on a read and rd_data holds as the array model does.
      if (BANK_N > 1) begin : g_select
        reg [BANK_W-1:0] rd_bank_reg;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_bank_reg <= rd_bank;
          end
        end

        assign rd_data = bank_rd_data[rd_bank_reg][WIDTH-1:0];
      end else begin : g_one_bank
        assign rd_data = bank_rd_data[0][WIDTH-1:0];
      end
`endif
    end else begin : g_array
      // ----------------------------------------------------------------------
      // Storage
      // ----------------------------------------------------------------------
      // A read of the row written in the same cycle returns the old contents.
      localparam ADDR_BITS = $clog2(DEPTH);
      localparam integer LAST_ROW = DEPTH - 1;

      reg  [WIDTH-1:0] mem_reg     [0:DEPTH-1];
      reg  [WIDTH-1:0] rd_data_reg;
      reg  [WIDTH-1:0] rd_row;
      wire             wr_in_range = ({1'b0, wr_addr} <= LAST_ROW[ADDR_BITS:0]);
      integer          row;

      // Row select
      // Where DEPTH is not a power of two the row is picked by compare, so an
      // address past the last row reads zero instead of an undefined value.
      always @(*) begin
        rd_row = {WIDTH{1'b0}};
        if (DEPTH == (1 << ADDR_BITS)) begin
          rd_row = mem_reg[rd_addr];
        end else begin
          for (row = 0; row < DEPTH; row = row + 1) begin
            if ({1'b0, rd_addr} == row[ADDR_BITS:0]) rd_row = mem_reg[row];
          end
        end
      end

      always @(posedge clk) begin
        if (wr_en && wr_in_range) begin
          mem_reg[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= rd_row;
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
