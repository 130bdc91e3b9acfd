// ============================================================================
// spk_rx_parser_hdr.v : header record and checks of one segment
// ============================================================================
`include "spk_defs.vh"

module spk_rx_parser_hdr (
    input  wire [         223:0] seg_data,
    output wire [`SPK_HDR_W-1:0] hdr,
    output wire [         127:0] raw,
    output wire [          10:0] total_dw,
    output wire [           3:0] frame_dw,
    output wire [          10:0] body_dw
);

  // --------------------------------------------------------------------------
  // Prefix
  // --------------------------------------------------------------------------
  wire pfx = (seg_data[7:5] == 3'b100);
  wire [31:0] pfx_dw = seg_data[31:0];
  wire         pfx_bad = pfx && ((pfx_dw[7:0] != `SPK_PREFIX_TYPE) ||
                                 (pfx_dw[19:16] != 4'd0) || (pfx_dw[31:24] != 8'd0));
  wire [63:0] counter = {
    seg_data[39:32],
    seg_data[47:40],
    seg_data[55:48],
    seg_data[63:56],
    seg_data[71:64],
    seg_data[79:72],
    seg_data[87:80],
    seg_data[95:88]
  };

  // --------------------------------------------------------------------------
  // Header bytes
  // --------------------------------------------------------------------------
  assign raw = pfx ? seg_data[223:96] : seg_data[127:0];
  wire [2:0] fmt = raw[7:5];
  wire [4:0] tlp_type = raw[4:0];
  wire [9:0] length = {raw[17:16], raw[31:24]};
  wire [10:0] length_dw = (length == 10'd0) ? 11'd1024 : {1'b0, length};
  wire has_data = fmt[1];
  wire hdr4 = fmt[0];
  wire [31:0] dw2_value = {raw[71:64], raw[79:72], raw[87:80], raw[95:88]};
  wire [29:0] dw3_value = {raw[103:96], raw[111:104], raw[119:112], raw[127:122]};
  wire [63:0] address = hdr4 ? {dw2_value, dw3_value, 2'b00} : {32'd0, dw2_value[31:2], 2'b00};
  wire cpl_type = (tlp_type[4:1] == 4'b0101);

  // Sub-stream of the type: 0 posted, 2 completion, 1 other. A type 0
  // configuration request skips the stream checks and may name any.
  wire posted_type = ((tlp_type == `SPK_TYPE_MEM) && fmt[1]) || (tlp_type[4:3] == 2'b10);
  wire [1:0] type_sub = cpl_type ? 2'd2 : posted_type ? 2'd0 : 2'd1;
  wire [1:0] pfx_sub = pfx_dw[23:22];
  wire pfx_sub_bad = pfx && ((pfx_sub == 2'd3) ||
                             ((tlp_type != `SPK_TYPE_CFG0) && (pfx_sub != type_sub)));

  // --------------------------------------------------------------------------
  // Kind and legal format/type pairs
  // --------------------------------------------------------------------------
  reg [`SPK_KIND_W-1:0] kind;
  reg legal;

  wire fmt_nodata = (fmt[2:1] == 2'b00);
  wire fmt_data = (fmt[2:1] == 2'b01);
  wire fmt_3dw = !fmt[2] && !fmt[0];

  always @* begin
    kind  = `SPK_KIND_UNSUP_P;
    legal = 1'b0;
    case (tlp_type)
      `SPK_TYPE_MEM: begin
        kind  = fmt[1] ? `SPK_KIND_MWR : `SPK_KIND_MRD;
        legal = !fmt[2];
      end
      `SPK_TYPE_MEM_LOCK: begin
        kind  = `SPK_KIND_UNSUP_NP;
        legal = fmt_nodata;
      end
      `SPK_TYPE_IO, `SPK_TYPE_CFG1: begin
        kind  = `SPK_KIND_UNSUP_NP;
        legal = fmt_3dw;
      end
      `SPK_TYPE_CFG0: begin
        kind  = fmt[1] ? `SPK_KIND_CFGWR : `SPK_KIND_CFGRD;
        legal = fmt_3dw;
      end
      `SPK_TYPE_CPL: begin
        kind  = fmt[1] ? `SPK_KIND_CPLD : `SPK_KIND_CPL;
        legal = fmt_3dw;
      end
      `SPK_TYPE_CPL_LOCK: begin
        kind  = `SPK_KIND_CPL_LOCK;
        legal = fmt_3dw;
      end
      `SPK_TYPE_FETCH_ADD, `SPK_TYPE_SWAP, `SPK_TYPE_CAS: begin
        kind  = `SPK_KIND_UNSUP_NP;
        legal = fmt_data;
      end
      default: begin
        // Messages, routing 110 and 111 reserved
        if (tlp_type[4:3] == 2'b10) begin
          kind  = fmt[1] ? `SPK_KIND_MSGD : `SPK_KIND_MSG;
          legal = (fmt == 3'b001 || fmt == 3'b011) && (tlp_type[2:1] != 2'b11);
        end
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Header checks
  // --------------------------------------------------------------------------
  wire mem_request = (tlp_type[4:1] == 4'b0000) && !fmt[2];
  wire [11:0] end_dw = {2'b00, address[11:2]} + {1'b0, length_dw};
  wire crosses_4k = mem_request && (end_dw > 12'd1024);
  wire over_mps = has_data && (length_dw > (`SPK_MAX_PAYLOAD / 4));
  wire        single_dw = (tlp_type == `SPK_TYPE_CFG0) || (tlp_type == `SPK_TYPE_CFG1) ||
                          (tlp_type == `SPK_TYPE_IO);
  wire bad_single = single_dw && (length != 10'd1);
  wire bad = !legal || pfx_bad || pfx_sub_bad || raw[23] || over_mps || crosses_4k || bad_single;

  // --------------------------------------------------------------------------
  // Expected size on the wire
  // --------------------------------------------------------------------------
  // Prefix, header and tag apart from the payload, for the framing compare
  assign frame_dw = (pfx ? 4'd7 : 4'd0) + (hdr4 ? 4'd4 : 4'd3);
  assign body_dw = has_data ? length_dw : 11'd0;
  assign total_dw = {7'd0, frame_dw} + body_dw;

  // --------------------------------------------------------------------------
  // Record
  // --------------------------------------------------------------------------
  assign hdr[`SPK_HDR_KIND] = kind;
  assign hdr[`SPK_HDR_H4] = hdr4;
  assign hdr[`SPK_HDR_PFX] = pfx;
  assign hdr[`SPK_HDR_BAD] = bad;
  assign hdr[`SPK_HDR_DATA] = has_data;
  assign hdr[`SPK_HDR_LEN] = length;
  assign hdr[`SPK_HDR_FBE] = raw[59:56];
  assign hdr[`SPK_HDR_LBE] = raw[63:60];
  assign hdr[`SPK_HDR_TC] = raw[14:12];
  assign hdr[`SPK_HDR_ATTR] = {raw[10], raw[21:20]};
  assign hdr[`SPK_HDR_EP] = raw[22];
  assign hdr[`SPK_HDR_TD] = raw[23];
  assign hdr[`SPK_HDR_REQID] = cpl_type ? {raw[71:64], raw[79:72]} : {raw[39:32], raw[47:40]};
  assign hdr[`SPK_HDR_TAG] = cpl_type ? raw[87:80] : raw[55:48];
  assign hdr[`SPK_HDR_ADDR] = address;
  assign hdr[`SPK_HDR_CPLID] = cpl_type ? {raw[39:32], raw[47:40]} : {raw[71:64], raw[79:72]};
  assign hdr[`SPK_HDR_CPLST] = raw[55:53];
  assign hdr[`SPK_HDR_BCNT] = {raw[51:48], raw[63:56]};
  assign hdr[`SPK_HDR_LADDR] = raw[94:88];
  assign hdr[`SPK_HDR_MSGCODE] = raw[63:56];
  assign hdr[`SPK_HDR_CFGREG] = {raw[83:80], raw[95:90]};
  assign hdr[`SPK_HDR_STREAM] = pfx ? pfx_dw[15:8] : 8'd0;
  assign hdr[`SPK_HDR_SUB] = pfx ? pfx_dw[23:22] : 2'd0;
  assign hdr[`SPK_HDR_KSET] = pfx && pfx_dw[21];
  assign hdr[`SPK_HDR_DISC] = pfx && pfx_dw[20];
  assign hdr[`SPK_HDR_CTR] = pfx ? counter : 64'd0;
  assign hdr[`SPK_HDR_RAW] = raw;
  assign hdr[`SPK_HDR_PFXRAW] = pfx ? pfx_dw : 32'd0;
  assign hdr[`SPK_HDR_TOTAL_DW] = total_dw;

endmodule
