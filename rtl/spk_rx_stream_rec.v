// ============================================================================
// spk_rx_stream_rec.v : receive engine record of one TLP header
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_rec #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter ROW_W    = `SPK_TAG_W + 3,
    parameter REC_W    = 8
) (
    // the header also carries fields for the router and the error log
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SPK_HDR_W-1:0] hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           1:0] disp,
    input  wire [           1:0] dest,
    input  wire [    FUNC_W-1:0] func,
    input  wire [     ROW_W-1:0] row,
    output reg  [     REC_W-1:0] record
);

  // --------------------------------------------------------------------------
  // Record layout
  // --------------------------------------------------------------------------
  localparam LDW = $clog2(DATA_W / 32);
  localparam [8:0] STREAM_LIMIT = STREAM_N;

  localparam R_MSG = 0;
  localparam R_PFX = 1;
  localparam R_H4 = 2;
  localparam R_DATA = 3;
  localparam R_DISC = 4;
  localparam R_CAND = 5;
  localparam R_CLS = 6;
  localparam R_CRP = 8;
  localparam R_CRNP = 9;
  localparam R_CRD = 10;
  localparam R_REQ = 19;
  localparam R_RO = 20;
  localparam R_LEN = 21;
  localparam R_FBE = 32;
  localparam R_LBE = 36;
  localparam R_ADDR = 40;
  localparam R_REQID = 72;
  localparam R_TAG = 88;
  localparam R_ATTR = 96;
  localparam R_TC = 99;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_KEY = R_STREAM + STREAM_W;
  localparam R_ROW = R_KEY + KEY_W;
  localparam R_T = R_ROW + ROW_W;

  localparam CLS_DROP = 2'd0;
  localparam CLS_P = 2'd1;
  localparam CLS_NP = 2'd2;
  localparam CLS_CPL = 2'd3;

  // --------------------------------------------------------------------------
  // Header decode
  // --------------------------------------------------------------------------
  reg [3:0] kind;
  reg [10:0] len;
  // carry bits of the rounding add
  /* verilator lint_off UNUSEDSIGNAL */
  reg [10:0] len_round;
  reg [6:0] low_addr;
  reg [63:0] addr;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] stream;
  reg [2:0] attr;
  reg [31:0] bar_mask;
  reg prefix_ok;
  reg disc;
  reg [1:0] cls;

  always @* begin
    kind = hdr[`SPK_HDR_KIND];
    stream = hdr[`SPK_HDR_STREAM];
    attr = hdr[`SPK_HDR_ATTR];
    low_addr = hdr[`SPK_HDR_LADDR];
    addr = hdr[`SPK_HDR_ADDR];
    len = (hdr[`SPK_HDR_LEN] == 10'd0) ? 11'd1024 : {1'b0, hdr[`SPK_HDR_LEN]};
    len_round = len + 11'd3;

    // A stream number beyond the build is never looked up, and neither is
    // a configuration request, which skips the stream checks.
    prefix_ok = hdr[`SPK_HDR_PFX] && !hdr[`SPK_HDR_BAD] && ({1'b0, stream} < STREAM_LIMIT) &&
        kind != `SPK_KIND_CFGRD && kind != `SPK_KIND_CFGWR;
    disc = prefix_ok && hdr[`SPK_HDR_DISC];

    cls = CLS_DROP;
    if (disp == `SPK_DISP_DELIVER && !hdr[`SPK_HDR_BAD] && (prefix_ok || !hdr[`SPK_HDR_PFX])) begin
      if (dest == `SPK_DEST_POSTED && kind == `SPK_KIND_MWR) cls = CLS_P;
      if (dest == `SPK_DEST_NONPOSTED && kind == `SPK_KIND_MRD) cls = CLS_NP;
      if (dest == `SPK_DEST_CPL && (kind == `SPK_KIND_CPL || kind == `SPK_KIND_CPLD))
        cls = CLS_CPL;
    end

    // BAR offset: 1 MiB PF aperture, 64 KiB per VF
    bar_mask = (func == {FUNC_W{1'b0}}) ? 32'h000F_FFFF : 32'h0000_FFFF;

    record = {REC_W{1'b0}};
    record[R_MSG] = prefix_ok;
    record[R_PFX] = hdr[`SPK_HDR_PFX];
    record[R_H4] = hdr[`SPK_HDR_H4];
    record[R_DATA] = hdr[`SPK_HDR_DATA];
    record[R_DISC] = disc;
    record[R_CAND] = (cls == CLS_P || cls == CLS_CPL) && hdr[`SPK_HDR_DATA] && !disc;
    record[R_CLS+:2] = cls;
    record[R_CRP] = (kind == `SPK_KIND_MWR) || (kind == `SPK_KIND_MSG) ||
        (kind == `SPK_KIND_MSGD) || (kind == `SPK_KIND_UNSUP_P);
    record[R_CRNP] = (kind == `SPK_KIND_MRD) || (kind == `SPK_KIND_UNSUP_NP) ||
        (kind == `SPK_KIND_CFGRD) || (kind == `SPK_KIND_CFGWR);
    record[R_CRD+:9] = hdr[`SPK_HDR_DATA] ? len_round[10:2] : 9'd0;
    record[R_REQ] = (cls == CLS_P) || (cls == CLS_NP);
    record[R_RO] = attr[`SPK_ATTR_RO];
    record[R_LEN+:11] = len;
    record[R_FBE+:4] = hdr[`SPK_HDR_FBE];
    record[R_LBE+:4] = hdr[`SPK_HDR_LBE];
    record[R_ADDR+:32] = addr[31:0] & bar_mask;
    record[R_REQID+:16] = hdr[`SPK_HDR_REQID];
    record[R_TAG+:8] = hdr[`SPK_HDR_TAG];
    record[R_ATTR+:3] = attr;
    record[R_TC+:3] = hdr[`SPK_HDR_TC];
    record[R_FUNC+:FUNC_W] = func;
    record[R_STREAM+:STREAM_W] = stream[STREAM_W-1:0];
    record[R_KEY+:KEY_W] = {stream[STREAM_W-1:0], hdr[`SPK_HDR_SUB], hdr[`SPK_HDR_KSET]};
    record[R_ROW+:ROW_W] = row;
    record[R_T+:LDW] = (cls == CLS_CPL) ? low_addr[LDW+1:2] : {LDW{1'b0}};
  end

endmodule
