// ============================================================================
// spk_rx_router_cpl.v : header of a data-free error completion
// ============================================================================
`include "spk_defs.vh"

module spk_rx_router_cpl (
    // Only the request fields of the record are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SPK_HDR_W-1:0] hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [          15:0] completer_id,
    input  wire [           2:0] status,
    output wire [         127:0] cpl_hdr
);

  // --------------------------------------------------------------------------
  // Request fields
  // --------------------------------------------------------------------------
  // Only the type bits of the raw header, the low address bits and the
  // upper three last enables are needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] raw = hdr[`SPK_HDR_RAW];
  wire [4:0] req_type = raw[4:0];
  wire [9:0] length = hdr[`SPK_HDR_LEN];
  wire [10:0] length_dw = (length == 10'd0) ? 11'd1024 : {1'b0, length};
  wire [3:0] first_be = hdr[`SPK_HDR_FBE];
  wire [3:0] last_be = hdr[`SPK_HDR_LBE];
  wire [63:0] address = hdr[`SPK_HDR_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] attr = hdr[`SPK_HDR_ATTR];
  wire [15:0] requester_id = hdr[`SPK_HDR_REQID];
  wire mem_read = (req_type[4:1] == 4'b0000);

  // --------------------------------------------------------------------------
  // Byte count and lower address
  // --------------------------------------------------------------------------
  // Enabled bytes of a one-DW request span from the lowest to the highest
  // set enable. Longer requests lose the leading disabled bytes of the
  // first DW and the trailing disabled bytes of the last.
  wire [  1:0] first_skip = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 :
                                          first_be[3] ? 2'd3 : 2'd0;
  wire [1:0] first_top = first_be[3] ? 2'd3 : first_be[2] ? 2'd2 : first_be[1] ? 2'd1 : 2'd0;
  wire [1:0] last_top = last_be[3] ? 2'd3 : last_be[2] ? 2'd2 : last_be[1] ? 2'd1 : 2'd0;
  wire [ 12:0] one_dw_bytes = (first_be == 4'd0) ? 13'd1 :
                              ({11'd0, first_top} - {11'd0, first_skip} + 13'd1);
  wire [ 12:0] many_dw_bytes = {length_dw, 2'b00} - {11'd0, first_skip} -
                               (13'd3 - {11'd0, last_top});
  wire [12:0] read_bytes = (length_dw == 11'd1) ? one_dw_bytes : many_dw_bytes;
  // An atomic op is answered with byte count 4 like every other non-read,
  // not with its operand size. A 4 KiB read encodes its byte count as zero,
  // so bit 12 is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] byte_count = mem_read ? read_bytes : 13'd4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] lower_addr = mem_read ? {address[6:2], first_skip} : 7'd0;

  // --------------------------------------------------------------------------
  // Header, wire byte order
  // --------------------------------------------------------------------------
  // An MRdLk is answered with a plain Cpl, not a CplLk
  assign cpl_hdr[7:0]    = {3'b000, `SPK_TYPE_CPL};
  assign cpl_hdr[15:8]   = {1'b0, hdr[`SPK_HDR_TC], 1'b0, attr[2], 2'b00};
  assign cpl_hdr[23:16]  = {2'b00, attr[1:0], 4'b0000};
  assign cpl_hdr[31:24]  = 8'd0;
  assign cpl_hdr[39:32]  = completer_id[15:8];
  assign cpl_hdr[47:40]  = completer_id[7:0];
  assign cpl_hdr[55:48]  = {status, 1'b0, byte_count[11:8]};
  assign cpl_hdr[63:56]  = byte_count[7:0];
  assign cpl_hdr[71:64]  = requester_id[15:8];
  assign cpl_hdr[79:72]  = requester_id[7:0];
  assign cpl_hdr[87:80]  = hdr[`SPK_HDR_TAG];
  assign cpl_hdr[95:88]  = {1'b0, lower_addr};
  assign cpl_hdr[127:96] = 32'd0;

endmodule
