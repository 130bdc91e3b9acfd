// ============================================================================
// spk_ram_sp.v : one-port RAM wrapper, registered read
// ============================================================================
module spk_ram_sp #(
    parameter WIDTH = 64,
    parameter DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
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
  localparam KIND_N = 15;

  function integer tile_depth(input integer kind);
    case (kind)
      0:       tile_depth = 256;
      1:       tile_depth = 64;
      2:       tile_depth = 256;
      3:       tile_depth = 256;
      4:       tile_depth = 128;
      5:       tile_depth = 2048;
      6:       tile_depth = 256;
      7:       tile_depth = 256;
      8:       tile_depth = 512;
      9:       tile_depth = 64;
      10:      tile_depth = 64;
      11:      tile_depth = 64;
      12:      tile_depth = 64;
      13:      tile_depth = 64;
      default: tile_depth = 32;
    endcase
  endfunction

  function integer tile_width(input integer kind);
    case (kind)
      0:       tile_width = 256;
      1:       tile_width = 256;
      2:       tile_width = 128;
      3:       tile_width = 64;
      4:       tile_width = 64;
      5:       tile_width = 39;
      6:       tile_width = 32;
      7:       tile_width = 34;
      8:       tile_width = 8;
      9:       tile_width = 21;
      10:      tile_width = 25;
      11:      tile_width = 28;
      12:      tile_width = 20;
      13:      tile_width = 22;
      default: tile_width = 46;
    endcase
  endfunction

  function integer tile_cost(input integer kind);
    case (kind)
      0:       tile_cost = 3278;
      1:       tile_cost = 1892;
      2:       tile_cost = 1823;
      3:       tile_cost = 953;
      4:       tile_cost = 530;
      5:       tile_cost = 4151;
      6:       tile_cost = 569;
      7:       tile_cost = 595;
      8:       tile_cost = 376;
      9:       tile_cost = 145;
      10:      tile_cost = 171;
      11:      tile_cost = 186;
      12:      tile_cost = 142;
      13:      tile_cost = 150;
      default: tile_cost = 153;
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
      wire [       TILE_AW-1:0] tile_addr;
      wire [        BANK_W-1:0] bank;
      wire [SLICE_N*TILE_W-1:0] tile_wdata;
      wire [SLICE_N*TILE_W-1:0] bank_rdata [0:BANK_N-1];

      // Address split
      if (ADDR_W > TILE_AW) begin : g_banked
        assign tile_addr = addr[TILE_AW-1:0];
        assign bank      = addr[ADDR_W-1:TILE_AW];
      end else if (ADDR_W == TILE_AW) begin : g_exact
        assign tile_addr = addr;
        assign bank      = 1'b0;
      end else begin : g_short
        assign tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, addr};
        assign bank      = 1'b0;
      end

      // Write data padding
      if (PAD_W > 0) begin : g_pad
        assign tile_wdata = {{PAD_W{1'b0}}, wdata};
      end else begin : g_no_pad
        assign tile_wdata = wdata;
      end

      genvar b;
      genvar s;
      for (b = 0; b < BANK_N; b = b + 1) begin : g_bank
        wire tile_ce = en && (bank == b);

        for (s = 0; s < SLICE_N; s = s + 1) begin : g_slice
          wire [TILE_W-1:0] tile_wd = tile_wdata[s*TILE_W+:TILE_W];
          wire [TILE_W-1:0] tile_rd;

          assign bank_rdata[b][s*TILE_W+:TILE_W] = tile_rd;

          case (KIND)
            0: begin : g_256x256
              fakeram7_256x256 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            1: begin : g_64x256
              fakeram7_64x256 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            2: begin : g_256x128
              fakeram_256x128 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            3: begin : g_256x64
              fakeram_256x64 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            4: begin : g_128x64
              fakeram7_128x64 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            5: begin : g_2048x39
              fakeram7_2048x39 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            6: begin : g_256x32
              fakeram7_256x32 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            7: begin : g_256x34
              fakeram7_256x34 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            8: begin : g_512x8
              fakeram_512x8 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            9: begin : g_64x21
              fakeram7_64x21 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            10: begin : g_64x25
              fakeram7_64x25 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            11: begin : g_64x28
              fakeram7_64x28 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            12: begin : g_64x20
              fakeram_64x20 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            13: begin : g_64x22
              fakeram_64x22 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
            default:
            begin : g_32x46
              fakeram_32x46 u_tile (
                  .clk    (clk),
                  .ce_in  (tile_ce),
                  .we_in  (we),
                  .addr_in(tile_addr),
                  .wd_in  (tile_wd),
                  .rd_out (tile_rd)
              );
            end
          endcase
        end
      end

      // Read bank select
      // The macros hold their output between reads, so the select only moves
      // on a read and rdata holds as the array model does.
      if (BANK_N > 1) begin : g_select
        reg [BANK_W-1:0] bank_reg;

        always @(posedge clk) begin
          if (en && !we) begin
            bank_reg <= bank;
          end
        end

        assign rdata = bank_rdata[bank_reg][WIDTH-1:0];
      end else begin : g_one_bank
        assign rdata = bank_rdata[0][WIDTH-1:0];
      end
`endif
    end else begin : g_array
      // ----------------------------------------------------------------------
      // Storage
      // ----------------------------------------------------------------------
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en && we) begin
          mem_reg[addr] <= wdata;
        end
        if (en && !we) begin
          rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
