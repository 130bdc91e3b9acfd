// ============================================================================
// spk_msix_err_entry.v : MSI-X table entry RAMs and host writes
// ============================================================================

module spk_msix_err_entry #(
    parameter ENTRY_W = 9,
    parameter ENTRY_P = 512
) (
    input wire clk,

    // host write, decoded in the cycle of its take
    input wire        host_wr,
    input wire        host_two,
    input wire [ 1:0] host_dw,
    input wire [ 3:0] mx_req_fbe,
    input wire [ 3:0] mx_req_lbe,
    input wire [63:0] mx_req_data,

    // entry access
    input  wire               ram_read,
    input  wire [ENTRY_W-1:0] ram_addr,
    output wire [       31:2] ram_lo,
    output wire [       31:0] ram_hi,
    output wire [       31:0] ram_data,

    // vector control write
    output wire mask_we,
    output wire mask_wdata
);

  // --------------------------------------------------------------------------
  // Host write decode
  // --------------------------------------------------------------------------
  wire dw0_full = mx_req_fbe == 4'hF;
  wire dw1_full = mx_req_lbe == 4'hF;

  // DW n of the entry written by this request
  reg [3:0] wr_dw;
  reg [31:2] wr_val0;
  reg [31:0] wr_val1;
  reg [31:0] wr_val2;
  reg wr_mask;

  always @* begin
    wr_dw   = 4'd0;
    wr_val0 = mx_req_data[31:2];
    wr_val1 = mx_req_data[31:0];
    wr_val2 = mx_req_data[31:0];
    wr_mask = mx_req_data[0];
    if (host_wr) begin
      if (host_two) begin
        if (host_dw[1]) begin
          wr_dw[2] = dw0_full;
          wr_dw[3] = dw1_full;
          wr_mask  = mx_req_data[32];
        end else begin
          wr_dw[0] = dw0_full;
          wr_dw[1] = dw1_full;
          wr_val1  = mx_req_data[63:32];
        end
      end else begin
        wr_dw[host_dw] = dw0_full;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAMs
  // --------------------------------------------------------------------------
  // The depth is padded to a power of two because the wrapper reads with a
  // full-width address. The rows above ENTRY_N are never addressed.
  spk_ram_sp #(
      .WIDTH(30),
      .DEPTH(ENTRY_P)
  ) u_addr_lo (
      .clk  (clk),
      .en   (ram_read || wr_dw[0]),
      .we   (wr_dw[0]),
      .addr (ram_addr),
      .wdata(wr_val0),
      .rdata(ram_lo)
  );

  spk_ram_sp #(
      .WIDTH(32),
      .DEPTH(ENTRY_P)
  ) u_addr_hi (
      .clk  (clk),
      .en   (ram_read || wr_dw[1]),
      .we   (wr_dw[1]),
      .addr (ram_addr),
      .wdata(wr_val1),
      .rdata(ram_hi)
  );

  spk_ram_sp #(
      .WIDTH(32),
      .DEPTH(ENTRY_P)
  ) u_data (
      .clk  (clk),
      .en   (ram_read || wr_dw[2]),
      .we   (wr_dw[2]),
      .addr (ram_addr),
      .wdata(wr_val2),
      .rdata(ram_data)
  );

  assign mask_we    = wr_dw[3];
  assign mask_wdata = wr_mask;

endmodule
