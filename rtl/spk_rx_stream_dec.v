// ============================================================================
// spk_rx_stream_dec.v : receive stream beat decode and GCM descriptors
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_dec #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter ROW_W    = `SPK_TAG_W + 3,
    parameter REC_W    = 8
) (
    input wire clk,
    input wire rst,

    // beat entering stage 1
    input wire                        in_fire,
    input wire [          DATA_W-1:0] in_data,
    input wire [           SEG_N-1:0] in_sop,
    input wire [           SEG_N-1:0] in_eop,
    input wire [         3*SEG_N-1:0] in_eop_ptr,
    input wire [SEG_N*`SPK_HDR_W-1:0] in_hdr,
    input wire [           SEG_N-1:0] in_bad,
    input wire [         SEG_N*2-1:0] in_disp,
    input wire [         SEG_N*2-1:0] in_dest,
    input wire [    SEG_N*FUNC_W-1:0] in_func,
    input wire [     SEG_N*ROW_W-1:0] in_cpl_row,
    input wire [           SEG_N-1:0] in_report,

    // two contexts per beat, context 1 in the upper half
    output wire [                  1:0] dec_val,
    output wire [                  1:0] dec_new,
    output wire [                  1:0] dec_end,
    output wire [                  1:0] dec_bad,
    output wire [                  1:0] dec_act,
    output wire [                  1:0] dec_short,
    output wire [          2*REC_W-1:0] dec_rec,
    output wire [                 21:0] dec_rem,
    output wire [2*($clog2(DATA_W/32)+1)-1:0] dec_n,
    output wire [  2*$clog2(DATA_W/32)-1:0] dec_p,
    output wire [  2*$clog2(DATA_W/32)-1:0] dec_sh,
    output wire [                255:0] dec_tag,
    output wire [                255:0] dec_raw,
    output wire [                  1:0] dec_report,
    output wire [        2*DATA_W/32-1:0] dec_aad,
    output wire [        2*DATA_W/32-1:0] dec_text,

    // beat to the GCM and its message
    output wire [DATA_W-1:0] dec_beat_data,
    output wire              dec_split,
    output wire              dec_msg_here,
    output wire              dec_msg_ctx,
    output wire [      63:0] dec_msg_ctr,

    // requests starting in each segment
    output wire [       SEG_N-1:0] dec_req,
    output wire [SEG_N*FUNC_W-1:0] dec_req_func
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam DW_N = DATA_W / 32;
  localparam LDW = $clog2(DW_N);
  localparam LANE_W = LDW + 1;
  localparam SEG_DW = `SPK_SEG_DW;
  localparam HW = `SPK_HDR_W;

  // Frame positions count DWs from the first DW of a TLP. The longest frame
  // is 3 + 4 + 1024 + 4 DWs, and longer malformed frames saturate.
  localparam POS_W = 11;
  localparam [POS_W-1:0] POS_MAX = {POS_W{1'b1}};
  localparam SEG1_DW_N = DW_N - SEG_DW;
  localparam SEG1_AT = SEG_DW % DW_N;
  localparam [LANE_W-1:0] BEAT_LANES = DW_N[LANE_W-1:0];
  localparam [LANE_W-1:0] SEG1_LANES = SEG1_DW_N[LANE_W-1:0];
  localparam [LDW-1:0] SEG1_FIRST = SEG1_AT[LDW-1:0];
  localparam [LANE_W-1:0] AAD_FIRST = 2;
  localparam [LDW-1:0] AAD_LANE0 = 2;
  localparam [LDW-1:0] AAD_LANE1 = SEG1_FIRST + AAD_LANE0;

  // --------------------------------------------------------------------------
  // Record fields (see spk_rx_stream_rec)
  // --------------------------------------------------------------------------
  localparam R_MSG = 0;
  localparam R_PFX = 1;
  localparam R_H4 = 2;
  localparam R_DATA = 3;
  localparam R_DISC = 4;
  localparam R_CAND = 5;
  localparam R_CLS = 6;
  localparam R_REQ = 19;
  localparam R_LEN = 21;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_KEY = R_STREAM + STREAM_W;
  localparam R_ROW = R_KEY + KEY_W;
  localparam R_T = R_ROW + ROW_W;

  localparam CLS_DROP = 2'd0;
  localparam CLS_P = 2'd1;
  localparam CLS_CPL = 2'd3;

  // discard flag of prefix DW0
  localparam [31:0] PFX_DISC_CLEAR = 32'hFFEF_FFFF;

  // --------------------------------------------------------------------------
  // Decode functions
  // --------------------------------------------------------------------------
  // A stream frame that ends in the segment it starts in is shorter than any
  // stream TLP. It is dropped without decryption, which also keeps to one
  // message start per beat.
  function [REC_W-1:0] drop_message;
    input [REC_W-1:0] rec;
    begin
      drop_message = rec;
      drop_message[R_MSG] = 1'b0;
      drop_message[R_CAND] = 1'b0;
      drop_message[R_DISC] = 1'b0;
    end
  endfunction

  // frame position of the first payload DW, after prefix and header
  function [POS_W-1:0] payload_start;
    input [REC_W-1:0] rec;
    begin
      payload_start = {{(POS_W - 3) {1'b0}}, (rec[R_PFX] ? 3'd3 : 3'd0) + (rec[R_H4] ? 3'd4 : 3'd3)};
    end
  endfunction

  function [POS_W-1:0] payload_dws;
    input [REC_W-1:0] rec;
    begin
      payload_dws = rec[R_DATA] ? rec[R_LEN+:11] : {POS_W{1'b0}};
    end
  endfunction

  // Lanes of a context, counted from its first lane, that lie before frame
  // position pos. The context's first lane holds frame position first.
  function [LANE_W-1:0] lanes_before;
    input [POS_W-1:0] pos;
    input [POS_W-1:0] first;
    reg [POS_W-1:0] distance;
    begin
      distance = pos - first;
      if (pos <= first) lanes_before = {LANE_W{1'b0}};
      else if (distance >= {{(POS_W - LANE_W) {1'b0}}, BEAT_LANES}) lanes_before = BEAT_LANES;
      else lanes_before = distance[LANE_W-1:0];
    end
  endfunction

  // lanes from up to, not including, to
  function [DW_N-1:0] lane_run;
    input [LANE_W-1:0] from;
    input [LANE_W-1:0] to;
    begin
      lane_run = ({DW_N{1'b1}} << from) & ~({DW_N{1'b1}} << to);
    end
  endfunction

  function [LANE_W-1:0] lane_min;
    input [LANE_W-1:0] a;
    input [LANE_W-1:0] b;
    begin
      lane_min = (a < b) ? a : b;
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function [63:0] header_counter;
    input [HW-1:0] hdr;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      header_counter = hdr[`SPK_HDR_CTR];
    end
  endfunction

  function [LDW-1:0] pointer_lane;
    input [2:0] pointer;
    begin
      pointer_lane = {LDW{1'b0}};
      pointer_lane[2:0] = pointer;
    end
  endfunction

  // beat data with one DW replaced when enabled
  function [DATA_W-1:0] put_dw;
    input [DATA_W-1:0] data;
    input enable;
    input [LDW-1:0] lane;
    input [31:0] dw;
    begin
      put_dw = data;
      if (enable) put_dw[32*lane+:32] = dw;
    end
  endfunction

  function [31:0] lane_dw;
    input [DATA_W-1:0] data;
    input [LDW-1:0] lane;
    begin
      lane_dw = data[32*lane+:32];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Header records per segment
  // --------------------------------------------------------------------------
  wire [REC_W-1:0] rec_new[0:SEG_N-1];
  wire [     63:0] ctr_new[0:SEG_N-1];

  genvar g;
  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_seg
      spk_rx_stream_rec #(
          .DATA_W  (DATA_W),
          .FUNC_W  (FUNC_W),
          .STREAM_N(STREAM_N),
          .STREAM_W(STREAM_W),
          .KEY_W   (KEY_W),
          .ROW_W   (ROW_W),
          .REC_W   (REC_W)
      ) u_rec (
          .hdr   (in_hdr[g*HW+:HW]),
          .disp  (in_disp[2*g+:2]),
          .dest  (in_dest[2*g+:2]),
          .func  (in_func[g*FUNC_W+:FUNC_W]),
          .row   (in_cpl_row[g*ROW_W+:ROW_W]),
          .record(rec_new[g])
      );

      assign ctr_new[g] = header_counter(in_hdr[g*HW+:HW]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Contexts of the arriving beat
  // --------------------------------------------------------------------------
  // Context 0 is the open TLP or one starting in segment 0, and owns the
  // whole beat unless a TLP starts in segment 1, which is context 1. Lanes of
  // a context count from its first lane, DW 0 or DW 8 of the beat.
  reg               open_valid_reg;
  reg  [ REC_W-1:0] open_rec_reg;
  reg  [ POS_W-1:0] open_pos_reg;
  reg  [   LDW-1:0] open_p_reg;
  reg  [     127:0] open_tag_reg;
  reg  [     127:0] open_raw_reg;
  reg               open_report_reg;

  wire [ REC_W-1:0] ctx_rec_in    [0:1];
  wire              ctx_val       [0:1];
  wire              ctx_new       [0:1];
  wire              ctx_end       [0:1];
  wire              ctx_bad_in    [0:1];
  wire              ctx_start_seg [0:1];
  wire [ POS_W-1:0] ctx_first     [0:1];
  wire [   LDW-1:0] ctx_last      [0:1];
  wire [LANE_W-1:0] ctx_lanes     [0:1];
  wire [DATA_W-1:0] ctx_data      [0:1];
  wire [     127:0] ctx_raw       [0:1];
  wire              ctx_report    [0:1];

  assign ctx_val[0]    = in_sop[0] || open_valid_reg;
  assign ctx_new[0]    = in_sop[0];
  assign ctx_rec_in[0] = in_sop[0] ? rec_new[0] : open_rec_reg;
  assign ctx_first[0]  = in_sop[0] ? {POS_W{1'b0}} : open_pos_reg;
  assign ctx_lanes[0]  = BEAT_LANES;
  assign ctx_data[0]   = in_data;
  assign ctx_raw[0]    = in_sop[0] ? in_hdr[`SPK_HDR_RAW] : open_raw_reg;
  assign ctx_report[0] = in_sop[0] ? in_report[0] : open_report_reg;

  generate
    if (SEG_N > 1) begin : g_two_seg
      assign ctx_end[0] = in_eop[0] || in_eop[1];
      assign ctx_bad_in[0] = in_eop[0] ? in_bad[0] : in_bad[1];
      assign ctx_start_seg[0] = in_eop[0];
      assign ctx_last[0] = in_eop[0] ? pointer_lane(in_eop_ptr[2:0]) :
          in_eop[1] ? SEG1_FIRST + pointer_lane(in_eop_ptr[5:3]) : {LDW{1'b1}};

      assign ctx_val[1] = in_sop[1];
      assign ctx_new[1] = in_sop[1];
      assign ctx_rec_in[1] = rec_new[1];
      assign ctx_first[1] = {POS_W{1'b0}};
      assign ctx_end[1] = in_eop[1];
      assign ctx_bad_in[1] = in_bad[1];
      assign ctx_start_seg[1] = 1'b1;
      assign ctx_last[1] = in_eop[1] ? pointer_lane(in_eop_ptr[5:3]) : SEG1_FIRST - 1'b1;
      assign ctx_lanes[1] = SEG1_LANES;
      assign ctx_data[1] = in_data >> (32 * SEG_DW);
      assign ctx_raw[1] = in_hdr[HW+254+:128];
      assign ctx_report[1] = in_report[SEG_N-1];
    end else begin : g_one_seg
      assign ctx_end[0] = in_eop[0];
      assign ctx_bad_in[0] = in_eop[0] && in_bad[0];
      assign ctx_start_seg[0] = in_eop[0];
      assign ctx_last[0] = in_eop[0] ? pointer_lane(in_eop_ptr[2:0]) : {LDW{1'b1}};

      assign ctx_val[1] = 1'b0;
      assign ctx_new[1] = 1'b0;
      assign ctx_rec_in[1] = {REC_W{1'b0}};
      assign ctx_first[1] = {POS_W{1'b0}};
      assign ctx_end[1] = 1'b0;
      assign ctx_bad_in[1] = 1'b0;
      assign ctx_start_seg[1] = 1'b0;
      assign ctx_last[1] = {LDW{1'b0}};
      assign ctx_lanes[1] = {LANE_W{1'b0}};
      assign ctx_data[1] = {DATA_W{1'b0}};
      assign ctx_raw[1] = 128'd0;
      assign ctx_report[1] = 1'b0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Regions, payload count, row lane and tag per context
  // --------------------------------------------------------------------------
  wire [ REC_W-1:0] c_rec      [0:1];
  wire              c_bad      [0:1];
  wire              c_start    [0:1];
  wire              c_act      [0:1];
  wire              c_cut      [0:1];
  wire              c_short    [0:1];
  wire [LANE_W-1:0] c_n        [0:1];
  wire [   LDW-1:0] c_p        [0:1];
  wire [   LDW-1:0] c_q        [0:1];
  wire [   LDW-1:0] c_sh       [0:1];
  wire [      10:0] c_rem      [0:1];
  wire [     127:0] c_tag      [0:1];
  wire [  DW_N-1:0] dw_aad     [0:1];
  wire [  DW_N-1:0] dw_text    [0:1];
  wire [      95:0] c_iv       [0:1];
  wire [ POS_W-1:0] c_next_pos [0:1];
  wire              c_row_full [0:1];

  genvar k;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ctx
      localparam [LDW-1:0] FIRST_LANE = (g == 0) ? {LDW{1'b0}} : SEG1_FIRST;

      wire tiny = ctx_val[g] && ctx_new[g] && ctx_end[g] && ctx_start_seg[g] &&
          ctx_rec_in[g][R_MSG];
      wire [REC_W-1:0] rec = tiny ? drop_message(ctx_rec_in[g]) : ctx_rec_in[g];
      wire [POS_W-1:0] first = ctx_first[g];
      wire msg = ctx_val[g] && rec[R_MSG];
      wire ends = ctx_val[g] && ctx_end[g];

      // payload positions in the frame and in the context
      wire [POS_W-1:0] start = payload_start(rec);
      wire [POS_W-1:0] stop = start + payload_dws(rec);
      wire [LANE_W-1:0] span = {1'b0, ctx_last[g]} + 1'b1;
      wire [LANE_W-1:0] text_from = lanes_before(start, first);
      wire [LANE_W-1:0] text_to = lanes_before(stop, first);

      // payload DWs of the beat and their place in the row
      wire [LANE_W-1:0] count = lane_min(text_to, span) - lane_min(text_from, span);
      wire [LDW-1:0] lane = ctx_new[g] ? rec[R_T+:LDW] : open_p_reg;
      wire [LANE_W-1:0] fill = {1'b0, lane} + count;

      // frame and beat ends against the end of the message
      wire [POS_W:0] frame_end = {1'b0, first} + {{(POS_W + 1 - LANE_W) {1'b0}}, span};
      wire [POS_W:0] beat_end = {1'b0, first} + {{(POS_W + 1 - LANE_W) {1'b0}}, ctx_lanes[g]};
      wire [POS_W-1:0] rest = stop - beat_end[POS_W-1:0];
      wire cut = ends && msg && (frame_end < {1'b0, stop});
      wire past_beat = beat_end < {1'b0, stop};

      // A frame cut short keeps its message running to the end of the beat
      wire [LANE_W-1:0] keep_to = cut ? ctx_lanes[g] : span;
      wire [DW_N-1:0] keep = lane_run({LANE_W{1'b0}}, keep_to);
      wire [DW_N-1:0] aad_run = lane_run(AAD_FIRST, start[LANE_W-1:0]) & keep;
      wire [DW_N-1:0] text_run = lane_run(text_from, text_to) & keep;

      assign c_rec[g] = rec;
      assign c_bad[g] = ctx_bad_in[g] || tiny;
      assign c_start[g] = msg && ctx_new[g];
      assign c_act[g] = ends && (rec[R_MSG] || rec[R_PFX] || rec[R_CLS+:2] != CLS_DROP);
      assign c_cut[g] = cut;
      assign c_short[g] = ends && msg && past_beat;
      assign c_rem[g] = past_beat ? rest[10:0] : 11'd0;
      assign c_n[g] = count;
      assign c_p[g] = lane;
      assign c_q[g] = fill[LDW-1:0];
      assign c_row_full[g] = fill >= BEAT_LANES;
      assign c_sh[g] = rec[R_T+:LDW] + first[LDW-1:0] - start[LDW-1:0] - FIRST_LANE;
      assign dw_aad[g] = c_start[g] ? aad_run << FIRST_LANE : {DW_N{1'b0}};
      assign dw_text[g] = msg ? text_run << FIRST_LANE : {DW_N{1'b0}};
      assign c_iv[g] = {ctx_data[g][95:32], ctx_data[g][31:0] & PFX_DISC_CLEAR};

      // Next frame position of a TLP still open after this beat
      wire [POS_W:0] next_pos = beat_end;
      assign c_next_pos[g] = next_pos[POS_W] ? POS_MAX : next_pos[POS_W-1:0];

      // tag DWs follow the payload, possibly over two beats
      for (k = 0; k < 4; k = k + 1) begin : g_tag
        localparam [POS_W:0] TAG_DW = k;
        wire [POS_W:0] pos = {1'b0, stop} + TAG_DW;
        wire [POS_W:0] from_first = pos - {1'b0, first};
        wire hit = (pos >= {1'b0, first}) && (from_first <= {{(POS_W + 1 - LDW) {1'b0}}, ctx_last[g]});
        wire [31:0] prior = ctx_new[g] ? 32'd0 : open_tag_reg[32*k+:32];
        assign c_tag[g][32*k+:32] = hit ? lane_dw(ctx_data[g], from_first[LDW-1:0]) : prior;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Beat to the GCM
  // --------------------------------------------------------------------------
  // Prefix DW0 with the discard flag cleared replaces the low counter DW, so
  // the AAD is one contiguous run from lane 2.
  wire [DATA_W-1:0] beat_data = put_dw(
      put_dw(in_data, c_start[0], AAD_LANE0, c_iv[0][31:0]), c_start[1], AAD_LANE1, c_iv[1][31:0]
  );

  wire open_second = ctx_val[1] && !ctx_end[1];
  wire msg_here = c_start[0] || c_start[1];
  wire msg_ctx = c_start[1];

  // A beat splits into two GCM beats when the first context's message runs
  // over the second one's lanes, or when both need an end record and the
  // second has a prefix or completion data, because the second end record
  // carries no tag, header or completion rows. It also splits when both
  // have rows and the second is a clear completion head that fills a row. A
  // stream head holds at most two payload DWs, so it fills at most one row,
  // which the row assembly holds for a beat.
  wire second_head = !ctx_end[1] && (c_rec[1][R_MSG] || !c_row_full[1]);
  wire second_posted = ctx_end[1] && (c_rec[1][R_CLS+:2] == CLS_P) && !c_row_full[1];
  wire second_clear = !c_rec[1][R_PFX] &&
      !(c_rec[1][R_CAND] && (c_rec[1][R_CLS+:2] == CLS_CPL));
  wire split = (SEG_N > 1) && ctx_val[0] && ctx_val[1] &&
      ((c_rec[0][R_CAND] && c_rec[1][R_CAND] && !second_head && !second_posted) ||
       (c_act[0] && c_act[1] && !second_clear) || c_cut[0]);

  // --------------------------------------------------------------------------
  // Open TLP tracker
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      open_valid_reg <= 1'b0;
    end else if (in_fire) begin
      open_valid_reg <= open_second || (ctx_val[0] && !ctx_end[0]);
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      open_rec_reg    <= c_rec[open_second];
      open_pos_reg    <= c_next_pos[open_second];
      open_p_reg      <= c_q[open_second];
      open_tag_reg    <= c_tag[open_second];
      open_raw_reg    <= ctx_raw[open_second];
      open_report_reg <= ctx_report[open_second];
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_out
      assign dec_val[g] = ctx_val[g];
      assign dec_new[g] = ctx_new[g];
      assign dec_end[g] = ctx_end[g];
      assign dec_bad[g] = c_bad[g];
      assign dec_act[g] = c_act[g];
      assign dec_short[g] = c_short[g];
      assign dec_rec[g*REC_W+:REC_W] = c_rec[g];
      assign dec_rem[g*11+:11] = c_rem[g];
      assign dec_n[g*LANE_W+:LANE_W] = c_n[g];
      assign dec_p[g*LDW+:LDW] = c_p[g];
      assign dec_sh[g*LDW+:LDW] = c_sh[g];
      assign dec_tag[g*128+:128] = c_tag[g];
      assign dec_raw[g*128+:128] = ctx_raw[g];
      assign dec_report[g] = ctx_report[g];
      assign dec_aad[g*DW_N+:DW_N] = dw_aad[g];
      assign dec_text[g*DW_N+:DW_N] = dw_text[g];
    end

    for (g = 0; g < SEG_N; g = g + 1) begin : g_req
      assign dec_req[g] = rec_new[g][R_REQ];
      assign dec_req_func[g*FUNC_W+:FUNC_W] = rec_new[g][R_FUNC+:FUNC_W];
    end
  endgenerate

  assign dec_beat_data = beat_data;
  assign dec_split = split;
  assign dec_msg_here = msg_here;
  assign dec_msg_ctx = msg_ctx;
  assign dec_msg_ctr = ctr_new[(SEG_N>1)?msg_ctx : 1'b0];

endmodule
