// ============================================================================
// spk_rx_stream_skid.v : receive stream input skid register
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_skid #(
    parameter DATA_W = `SPK_DATA_W,
    parameter SEG_N  = `SPK_SEG_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter ROW_W  = `SPK_TAG_W + 3
) (
    input wire clk,
    input wire rst,

    // router beats
    input  wire                        rtr_valid,
    output wire                        rtr_ready,
    input  wire [          DATA_W-1:0] rtr_data,
    input  wire [           SEG_N-1:0] rtr_sop,
    input  wire [           SEG_N-1:0] rtr_eop,
    input  wire [         3*SEG_N-1:0] rtr_eop_ptr,
    input  wire [SEG_N*`SPK_HDR_W-1:0] rtr_hdr,
    input  wire [           SEG_N-1:0] rtr_bad,
    input  wire [         SEG_N*2-1:0] rtr_disp,
    input  wire [         SEG_N*2-1:0] rtr_dest,
    input  wire [    SEG_N*FUNC_W-1:0] rtr_func,
    input  wire [     SEG_N*ROW_W-1:0] rtr_cpl_row,
    input  wire [           SEG_N-1:0] rtr_report,

    // beat offered to stage 1
    input  wire                        s1_free,
    output wire                        in_valid,
    output wire [          DATA_W-1:0] in_data,
    output wire [           SEG_N-1:0] in_sop,
    output wire [           SEG_N-1:0] in_eop,
    output wire [         3*SEG_N-1:0] in_eop_ptr,
    output wire [SEG_N*`SPK_HDR_W-1:0] in_hdr,
    output wire [           SEG_N-1:0] in_bad,
    output wire [         SEG_N*2-1:0] in_disp,
    output wire [         SEG_N*2-1:0] in_dest,
    output wire [    SEG_N*FUNC_W-1:0] in_func,
    output wire [     SEG_N*ROW_W-1:0] in_cpl_row,
    output wire [           SEG_N-1:0] in_report
);

  // A stream TLP's first beat can enter the GCM only four cycles after its
  // descriptor, one cycle after it reaches stage 1. The skid register takes
  // the router's next beat during that wait so the link keeps its rate. Once
  // full it stays full through back-to-back TLPs, and the first beat's wait
  // is then already spent in it.
  reg                        skid_valid_reg;
  reg [          DATA_W-1:0] skid_data_reg;
  reg [           SEG_N-1:0] skid_sop_reg;
  reg [           SEG_N-1:0] skid_eop_reg;
  reg [         3*SEG_N-1:0] skid_eop_ptr_reg;
  reg [SEG_N*`SPK_HDR_W-1:0] skid_hdr_reg;
  reg [           SEG_N-1:0] skid_bad_reg;
  reg [         SEG_N*2-1:0] skid_disp_reg;
  reg [         SEG_N*2-1:0] skid_dest_reg;
  reg [    SEG_N*FUNC_W-1:0] skid_func_reg;
  reg [     SEG_N*ROW_W-1:0] skid_cpl_row_reg;
  reg [           SEG_N-1:0] skid_report_reg;

  wire rtr_fire = rtr_valid && rtr_ready;

  // the router's beat waits when stage 1 holds or the skid is ahead of it
  wire skid_load = rtr_fire && (skid_valid_reg || !s1_free);

  always @(posedge clk) begin
    if (rst) begin
      skid_valid_reg <= 1'b0;
    end else if (skid_load) begin
      skid_valid_reg <= 1'b1;
    end else if (s1_free) begin
      skid_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (skid_load) begin
      skid_data_reg    <= rtr_data;
      skid_sop_reg     <= rtr_sop;
      skid_eop_reg     <= rtr_eop;
      skid_eop_ptr_reg <= rtr_eop_ptr;
      skid_hdr_reg     <= rtr_hdr;
      skid_bad_reg     <= rtr_bad;
      skid_disp_reg    <= rtr_disp;
      skid_dest_reg    <= rtr_dest;
      skid_func_reg    <= rtr_func;
      skid_cpl_row_reg <= rtr_cpl_row;
      skid_report_reg  <= rtr_report;
    end
  end

  assign rtr_ready  = !rst && (!skid_valid_reg || s1_free);
  assign in_valid   = skid_valid_reg || rtr_valid;
  assign in_data    = skid_valid_reg ? skid_data_reg : rtr_data;
  assign in_sop     = skid_valid_reg ? skid_sop_reg : rtr_sop;
  assign in_eop     = skid_valid_reg ? skid_eop_reg : rtr_eop;
  assign in_eop_ptr = skid_valid_reg ? skid_eop_ptr_reg : rtr_eop_ptr;
  assign in_hdr     = skid_valid_reg ? skid_hdr_reg : rtr_hdr;
  assign in_bad     = skid_valid_reg ? skid_bad_reg : rtr_bad;
  assign in_disp    = skid_valid_reg ? skid_disp_reg : rtr_disp;
  assign in_dest    = skid_valid_reg ? skid_dest_reg : rtr_dest;
  assign in_func    = skid_valid_reg ? skid_func_reg : rtr_func;
  assign in_cpl_row = skid_valid_reg ? skid_cpl_row_reg : rtr_cpl_row;
  assign in_report  = skid_valid_reg ? skid_report_reg : rtr_report;

endmodule
