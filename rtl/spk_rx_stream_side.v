// ============================================================================
// spk_rx_stream_side.v : side record and credits of a GCM beat
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_side #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter ROW_W    = `SPK_TAG_W + 3,
    parameter REC_W    = 8,
    parameter SE_W     = 8
) (
    // beat leaving stage 1 and the contexts in its phase
    input wire beat_fire,
    input wire ph_c0,
    input wire ph_c1,

    // lookup of the message starting in this beat, and of the open one
    input wire       msg,
    input wire       msg_ctx,
    input wire       lk_ok,
    input wire [2:0] lk_cause,
    input wire       open_lk_ok,
    input wire [2:0] open_lk_cause,

    // two contexts, context 1 in the upper half
    input wire [             2*REC_W-1:0] ctx_rec,
    input wire [                     1:0] ctx_new,
    input wire [                     1:0] ctx_end,
    input wire [                     1:0] ctx_act,
    input wire [2*$clog2(DATA_W/32)-1:0]  ctx_sh,
    input wire [2*$clog2(DATA_W/32)-1:0]  ctx_p,
    input wire [2*$clog2(DATA_W/32)+1:0]  ctx_n,
    input wire [                   255:0] ctx_tag,
    input wire [                   255:0] ctx_raw,
    input wire [                     1:0] ctx_report,

    // side record per GCM beat
    output wire            se_push,
    output wire [SE_W-1:0] se_data,

    // raw header of each TLP with an end record, the second one beside it
    output wire         hq_push,
    output wire [128:0] hq_hdr,
    output wire [127:0] hq2_hdr,

    // credits of TLPs that need no verdict
    output wire [1:0] in_cr_ph_n,
    output wire [9:0] in_cr_pd,
    output wire [1:0] in_cr_nph_n,
    output wire [9:0] in_cr_npd
);

  // --------------------------------------------------------------------------
  // Layouts
  // --------------------------------------------------------------------------
  localparam LDW = $clog2(DATA_W / 32);

  localparam R_MSG = 0;
  localparam R_CAND = 5;
  localparam R_CLS = 6;
  localparam R_CRP = 8;
  localparam R_CRNP = 9;
  localparam R_CRD = 10;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_KEY = R_STREAM + STREAM_W;
  localparam R_ROW = R_KEY + KEY_W;

  localparam CLS_CPL = 2'd3;

  // side record: store context, then end record
  localparam S_EN = 0;
  localparam S_FIRST = 1;
  localparam S_END = 2;
  localparam S_CPL = 3;
  localparam S_SH = 4;
  localparam S_P = S_SH + LDW;
  localparam S_N = S_P + LDW;
  localparam S_ROW = S_N + LDW + 1;
  localparam S_EV = S_ROW + ROW_W;
  localparam S_LKOK = S_EV + 1;
  localparam S_LKC = S_LKOK + 1;
  localparam S_RXTAG = S_LKC + 3;
  localparam S_REC = S_RXTAG + 128;
  // second store context: a TLP that starts in segment 1 beside a stored one
  localparam S_B_EN = S_REC + REC_W;
  localparam S_B_CPL = S_B_EN + 1;
  localparam S_B_SH = S_B_CPL + 1;
  localparam S_B_P = S_B_SH + LDW;
  localparam S_B_N = S_B_P + LDW;
  localparam S_B_ROW = S_B_N + LDW + 1;
  localparam S_B_END = S_B_ROW + ROW_W;
  // end record of a TLP that starts and ends in segment 1 beside another end
  localparam S_SWAP = S_B_END + 1;
  localparam S_C_EV = S_SWAP + 1;
  localparam S_C_REC = S_C_EV + 1;

  // --------------------------------------------------------------------------
  // Contexts
  // --------------------------------------------------------------------------
  wire [REC_W-1:0] rec    [0:1];
  wire [  LDW-1:0] sh     [0:1];
  wire [  LDW-1:0] p      [0:1];
  wire [    LDW:0] n      [0:1];
  wire [    127:0] tag    [0:1];
  wire             active [0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ctx
      assign rec[g]    = ctx_rec[g*REC_W+:REC_W];
      assign sh[g]     = ctx_sh[g*LDW+:LDW];
      assign p[g]      = ctx_p[g*LDW+:LDW];
      assign n[g]      = ctx_n[g*(LDW+1)+:LDW+1];
      assign tag[g]    = ctx_tag[g*128+:128];
      assign active[g] = (g == 0) ? ph_c0 : ph_c1;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Record assembly
  // --------------------------------------------------------------------------
  reg [SE_W-1:0] se;
  reg store_second;
  integer c;
  reg [1:0] cr_ph_n;
  reg [9:0] cr_pd;
  reg [1:0] cr_nph_n;
  reg [9:0] cr_npd;
  always @* begin
    se = {SE_W{1'b0}};
    store_second = 1'b0;
    cr_ph_n = 2'd0;
    cr_pd = 10'd0;
    cr_nph_n = 2'd0;
    cr_npd = 10'd0;
    for (c = 0; c < 2; c = c + 1) begin
      if (active[c]) begin
        // own lookup when the context starts a stream TLP in this phase
        if (rec[c][R_CAND] && c == 1 && ph_c0 && rec[0][R_CAND]) begin
          se[S_B_EN] = !rec[c][R_MSG] || (msg_ctx ? lk_ok : open_lk_ok);
          se[S_B_CPL] = rec[c][R_CLS+:2] == CLS_CPL;
          se[S_B_SH+:LDW] = sh[c];
          se[S_B_P+:LDW] = p[c];
          se[S_B_N+:LDW+1] = n[c];
          se[S_B_ROW+:ROW_W] = rec[c][R_ROW+:ROW_W];
          se[S_B_END] = ctx_end[c];
        end else if (rec[c][R_CAND]) begin
          store_second = c == 1;
          se[S_EN] = !rec[c][R_MSG] || ((ctx_new[c] && msg_ctx == c[0]) ? lk_ok : open_lk_ok);
          se[S_FIRST] = ctx_new[c];
          se[S_END] = ctx_end[c];
          se[S_CPL] = rec[c][R_CLS+:2] == CLS_CPL;
          se[S_SH+:LDW] = sh[c];
          se[S_P+:LDW] = p[c];
          se[S_N+:LDW+1] = n[c];
          se[S_ROW+:ROW_W] = rec[c][R_ROW+:ROW_W];
        end
        // The second context's end record goes beside the first one's. It is
        // a clear TLP, which needs no lookup, tag or header.
        if (ctx_act[c] && c == 1 && ph_c0 && ctx_act[0]) begin
          se[S_C_EV] = 1'b1;
          se[S_C_REC+:REC_W] = rec[c];
        end else if (ctx_act[c]) begin
          se[S_EV] = 1'b1;
          se[S_LKOK] = (ctx_new[c] && msg_ctx == c[0] && msg) ? lk_ok : open_lk_ok;
          se[S_LKC+:3] = (ctx_new[c] && msg_ctx == c[0] && msg) ? lk_cause : open_lk_cause;
          se[S_RXTAG+:128] = tag[c];
          se[S_REC+:REC_W] = rec[c];
        end else if (ctx_end[c]) begin
          if (rec[c][R_CRP]) begin
            cr_ph_n = cr_ph_n + 1'b1;
            cr_pd   = cr_pd + {1'b0, rec[c][R_CRD+:9]};
          end
          if (rec[c][R_CRNP]) begin
            cr_nph_n = cr_nph_n + 1'b1;
            cr_npd   = cr_npd + {1'b0, rec[c][R_CRD+:9]};
          end
        end
      end
    end
    se[S_SWAP] = store_second && se[S_C_EV];
  end

  assign se_push = beat_fire;
  assign se_data = se;
  assign hq_push = beat_fire && se[S_EV];
  assign hq_hdr = (ph_c1 && ctx_act[1] && !(ph_c0 && ctx_act[0])) ?
      {ctx_report[1], ctx_raw[255:128]} :
                                          {ctx_report[0], ctx_raw[127:0]};
  assign hq2_hdr = ctx_raw[255:128];
  assign in_cr_ph_n = beat_fire ? cr_ph_n : 2'd0;
  assign in_cr_pd = beat_fire ? cr_pd : 10'd0;
  assign in_cr_nph_n = beat_fire ? cr_nph_n : 2'd0;
  assign in_cr_npd = beat_fire ? cr_npd : 10'd0;

endmodule
