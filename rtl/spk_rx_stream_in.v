// ============================================================================
// spk_rx_stream_in.v : receive stream input stage and GCM feed
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_in #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W    = `SPK_TAG_W,
    parameter CTR_W    = `SPK_CTR_W,
    parameter ROW_W    = TAG_W + 3,
    parameter REC_W    = 8,
    parameter SE_W     = 8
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

    // parser beats as the router takes them
    input wire                        rxp_take,
    input wire [          DATA_W-1:0] rxp_data,
    input wire [           SEG_N-1:0] rxp_sop,
    input wire [           SEG_N-1:0] rxp_eop,
    input wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,

    // stream state and keys
    input wire [  STREAM_N-1:0] stream_active,
    input wire [  STREAM_N-1:0] stream_failed,
    input wire [  STREAM_N-1:0] lk_failed,
    input wire [(1<<KEY_W)-1:0] rx_key_valid,
    input wire                  rx_ctr_set_valid,
    input wire [     KEY_W-1:0] rx_ctr_set_key,
    input wire [     CTR_W-1:0] rx_ctr_set_value,

    // receive GCM
    output wire                        gcm_msg_valid,
    input  wire                        gcm_msg_ready,
    output wire [           KEY_W-1:0] gcm_msg_key,
    output wire [                95:0] gcm_msg_iv,
    output wire [                 5:0] gcm_msg_aad_bytes,
    output wire [                12:0] gcm_msg_text_bytes,
    output wire                        gcm_msg_decrypt,
    output wire                        gcm_msg_late_discard,
    output wire                        gcm_msg_discard,
    output wire                        gcm_beat_valid,
    input  wire                        gcm_beat_ready,
    output wire [          DATA_W-1:0] gcm_beat_data,
    output wire [        DATA_W/8-1:0] gcm_beat_aad_mask,
    output wire [        DATA_W/8-1:0] gcm_beat_text_mask,
    output wire                        gcm_beat_sop,
    output wire [$clog2(DATA_W/8)-1:0] gcm_beat_sop_byte,
    output wire                        gcm_disc_valid,
    output wire                        gcm_disc,

    // side record per GCM beat
    output wire            se_push,
    output wire [SE_W-1:0] se_data,

    // credits of TLPs that need no verdict
    output wire [1:0] in_cr_ph_n,
    output wire [9:0] in_cr_pd,
    output wire [1:0] in_cr_nph_n,
    output wire [9:0] in_cr_npd,

    // requests entering, for quiescence
    output wire [       SEG_N-1:0] inc_valid,
    output wire [SEG_N*FUNC_W-1:0] inc_func,

    // raw header of each TLP with an end record, in end record order, with
    // the router's report flag above it
    output wire         hq_push,
    output wire [128:0] hq_hdr,
    output wire [127:0] hq2_hdr,

    // lookup failure
    output wire                    lk_evt_valid,
    output wire [    STREAM_W-1:0] lk_evt_stream,
    output wire [`SPK_SFAIL_W-1:0] lk_evt_cause
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam DW_N = DATA_W / 32;
  localparam LDW = $clog2(DW_N);
  localparam LANE_W = LDW + 1;
  localparam SEG_DW = `SPK_SEG_DW;
  localparam BYTES = DATA_W / 8;
  localparam SEG1_AT = SEG_DW % DW_N;
  localparam [LDW-1:0] SEG1_FIRST = SEG1_AT[LDW-1:0];
  localparam [LDW-1:0] AAD_LANE0 = 2;
  localparam [LDW-1:0] AAD_LANE1 = SEG1_FIRST + AAD_LANE0;

  // --------------------------------------------------------------------------
  // Record fields (see spk_rx_stream_rec)
  // --------------------------------------------------------------------------
  localparam R_MSG = 0;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_KEY = R_STREAM + STREAM_W;
  localparam R_ROW = R_KEY + KEY_W;
  localparam R_T = R_ROW + ROW_W;
  localparam R_BADF = R_T + LDW;

  // --------------------------------------------------------------------------
  // Input skid register
  // --------------------------------------------------------------------------
  wire                        in_valid;
  wire [          DATA_W-1:0] in_data;
  wire [           SEG_N-1:0] in_sop;
  wire [           SEG_N-1:0] in_eop;
  wire [         3*SEG_N-1:0] in_eop_ptr;
  wire [SEG_N*`SPK_HDR_W-1:0] in_hdr;
  wire [           SEG_N-1:0] in_bad;
  wire [         SEG_N*2-1:0] in_disp;
  wire [         SEG_N*2-1:0] in_dest;
  wire [    SEG_N*FUNC_W-1:0] in_func;
  wire [     SEG_N*ROW_W-1:0] in_cpl_row;
  wire [           SEG_N-1:0] in_report;
  wire                        s1_free;

  spk_rx_stream_skid #(
      .DATA_W(DATA_W),
      .SEG_N (SEG_N),
      .FUNC_W(FUNC_W),
      .ROW_W (ROW_W)
  ) u_skid (
      .clk        (clk),
      .rst        (rst),
      .rtr_valid  (rtr_valid),
      .rtr_ready  (rtr_ready),
      .rtr_data   (rtr_data),
      .rtr_sop    (rtr_sop),
      .rtr_eop    (rtr_eop),
      .rtr_eop_ptr(rtr_eop_ptr),
      .rtr_hdr    (rtr_hdr),
      .rtr_bad    (rtr_bad),
      .rtr_disp   (rtr_disp),
      .rtr_dest   (rtr_dest),
      .rtr_func   (rtr_func),
      .rtr_cpl_row(rtr_cpl_row),
      .rtr_report (rtr_report),
      .s1_free    (s1_free),
      .in_valid   (in_valid),
      .in_data    (in_data),
      .in_sop     (in_sop),
      .in_eop     (in_eop),
      .in_eop_ptr (in_eop_ptr),
      .in_hdr     (in_hdr),
      .in_bad     (in_bad),
      .in_disp    (in_disp),
      .in_dest    (in_dest),
      .in_func    (in_func),
      .in_cpl_row (in_cpl_row),
      .in_report  (in_report)
  );

  // --------------------------------------------------------------------------
  // Early GCM descriptors
  // --------------------------------------------------------------------------
  spk_rx_stream_early #(
      .DATA_W  (DATA_W),
      .SEG_N   (SEG_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .ROW_W   (ROW_W),
      .REC_W   (REC_W)
  ) u_early (
      .clk               (clk),
      .rst               (rst),
      .rxp_take          (rxp_take),
      .rxp_data          (rxp_data),
      .rxp_sop           (rxp_sop),
      .rxp_eop           (rxp_eop),
      .rxp_hdr           (rxp_hdr),
      .gcm_msg_valid     (gcm_msg_valid),
      .gcm_msg_ready     (gcm_msg_ready),
      .gcm_msg_key       (gcm_msg_key),
      .gcm_msg_iv        (gcm_msg_iv),
      .gcm_msg_aad_bytes (gcm_msg_aad_bytes),
      .gcm_msg_text_bytes(gcm_msg_text_bytes),
      .gcm_msg_discard   (gcm_msg_discard)
  );

  // --------------------------------------------------------------------------
  // Beat decode
  // --------------------------------------------------------------------------
  localparam AHEAD_W = 4;

  wire [               1:0] dec_val;
  wire [               1:0] dec_new;
  wire [               1:0] dec_end;
  wire [               1:0] dec_bad;
  wire [               1:0] dec_act;
  wire [               1:0] dec_short;
  wire [       2*REC_W-1:0] dec_rec;
  wire [              21:0] dec_rem;
  wire [      2*LANE_W-1:0] dec_n;
  wire [         2*LDW-1:0] dec_p;
  wire [         2*LDW-1:0] dec_sh;
  wire [             255:0] dec_tag;
  wire [             255:0] dec_raw;
  wire [               1:0] dec_report;
  wire [        2*DW_N-1:0] dec_aad;
  wire [        2*DW_N-1:0] dec_text;
  wire [        DATA_W-1:0] beat_data;
  wire                      split;
  wire                      msg_here;
  wire                      msg_ctx;
  wire [              63:0] msg_ctr;
  wire [         SEG_N-1:0] dec_req;
  wire [  SEG_N*FUNC_W-1:0] dec_req_func;
  wire                      in_fire;

  spk_rx_stream_dec #(
      .DATA_W  (DATA_W),
      .SEG_N   (SEG_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .ROW_W   (ROW_W),
      .REC_W   (REC_W)
  ) u_dec (
      .clk               (clk),
      .rst               (rst),
      .in_fire           (in_fire),
      .in_data           (in_data),
      .in_sop            (in_sop),
      .in_eop            (in_eop),
      .in_eop_ptr        (in_eop_ptr),
      .in_hdr            (in_hdr),
      .in_bad            (in_bad),
      .in_disp           (in_disp),
      .in_dest           (in_dest),
      .in_func           (in_func),
      .in_cpl_row        (in_cpl_row),
      .in_report         (in_report),
      .dec_val           (dec_val),
      .dec_new           (dec_new),
      .dec_end           (dec_end),
      .dec_bad           (dec_bad),
      .dec_act           (dec_act),
      .dec_short         (dec_short),
      .dec_rec           (dec_rec),
      .dec_rem           (dec_rem),
      .dec_n             (dec_n),
      .dec_p             (dec_p),
      .dec_sh            (dec_sh),
      .dec_tag           (dec_tag),
      .dec_raw           (dec_raw),
      .dec_report        (dec_report),
      .dec_aad           (dec_aad),
      .dec_text          (dec_text),
      .dec_beat_data     (beat_data),
      .dec_split         (split),
      .dec_msg_here      (msg_here),
      .dec_msg_ctx       (msg_ctx),
      .dec_msg_ctr       (msg_ctr),
      .dec_req           (dec_req),
      .dec_req_func      (dec_req_func)
  );

  // contexts of the beat
  wire [ REC_W-1:0] c_rec  [0:1];
  wire [LANE_W-1:0] c_n    [0:1];
  wire [   LDW-1:0] c_p    [0:1];
  wire [   LDW-1:0] c_sh   [0:1];
  wire [      10:0] c_rem  [0:1];
  wire [     127:0] c_tag  [0:1];
  wire [     127:0] ctx_raw[0:1];
  wire [  DW_N-1:0] dw_aad [0:1];
  wire [  DW_N-1:0] dw_text[0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ctx
      assign c_rec[g]   = dec_rec[g*REC_W+:REC_W];
      assign c_n[g]     = dec_n[g*LANE_W+:LANE_W];
      assign c_p[g]     = dec_p[g*LDW+:LDW];
      assign c_sh[g]    = dec_sh[g*LDW+:LDW];
      assign c_rem[g]   = dec_rem[g*11+:11];
      assign c_tag[g]   = dec_tag[g*128+:128];
      assign ctx_raw[g] = dec_raw[g*128+:128];
      assign dw_aad[g]  = dec_aad[g*DW_N+:DW_N];
      assign dw_text[g] = dec_text[g*DW_N+:DW_N];
    end
  endgenerate

  // descriptors taken by the GCM whose first beat has not gone
  reg [AHEAD_W-1:0] msg_ahead_reg;

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------
  // Phase 0 carries context 0 (and context 1 unless split), phase 1 carries
  // context 1 of a split beat.
  reg s1_valid_reg;
  reg s1_phase_reg;
  reg s1_split_reg;
  reg [DATA_W-1:0] s1_data_reg;
  reg [DW_N-1:0] s1_aad_reg[0:1];
  reg [DW_N-1:0] s1_text_reg[0:1];
  reg s1_cval_reg[0:1];
  reg s1_cend_reg[0:1];
  reg s1_cnew_reg[0:1];
  reg s1_cact_reg[0:1];
  reg s1_cshort_reg[0:1];
  reg [10:0] s1_crem_reg[0:1];
  reg pad_reg;
  reg pad_phase1_reg;
  reg [10:0] pad_rem_reg;
  reg [REC_W-1:0] s1_crec_reg[0:1];
  reg [LDW-1:0] s1_csh_reg[0:1];
  reg [LDW-1:0] s1_cp_reg[0:1];
  reg [LDW:0] s1_cn_reg[0:1];
  reg [127:0] s1_ctag_reg[0:1];
  reg [127:0] s1_craw_reg[0:1];
  reg [1:0] s1_creport_reg;
  reg s1_msg_reg;
  reg s1_msg_ctx_reg;

  // lookup result of the open stream TLP
  wire park_valid;
  reg open_lk_ok_reg;
  reg [2:0] open_lk_cause_reg;

  // phase membership
  wire ph_c0 = !pad_reg && s1_cval_reg[0] && !s1_phase_reg;
  wire ph_c1 = !pad_reg && s1_cval_reg[1] && (s1_split_reg ? s1_phase_reg : !s1_phase_reg);
  wire ph_msg = s1_msg_reg && (s1_msg_ctx_reg ? ph_c1 : ph_c0);
  wire last_phase = !s1_split_reg || s1_phase_reg;

  // A message's first beat waits until the GCM has taken its descriptor in
  // an earlier cycle, which keeps the router's ready out of this beat's
  // handshake. It also waits for a parked counter write, because its lookup
  // is made as it goes.
  wire msg_fire = gcm_msg_valid && gcm_msg_ready;
  wire msg_issued = msg_ahead_reg != {AHEAD_W{1'b0}};
  wire beat_go = s1_valid_reg && (!ph_msg || (msg_issued && !park_valid));
  wire beat_fire = beat_go && gcm_beat_ready;
  wire ph_short = (ph_c0 && s1_cshort_reg[0]) || (ph_c1 && s1_cshort_reg[1]);
  wire [10:0] ph_rem = ph_c1 && s1_cshort_reg[1] ? s1_crem_reg[1] : s1_crem_reg[0];
  wire pad_last = pad_reg && (pad_rem_reg <= DW_N[10:0]);
  assign s1_free = !s1_valid_reg || (beat_fire && !pad_reg && last_phase && !ph_short) ||
      (beat_fire && pad_last && !pad_phase1_reg);
  assign in_fire = !rst && in_valid && s1_free;

  // --------------------------------------------------------------------------
  // Expected counters
  // --------------------------------------------------------------------------
  wire [KEY_W-1:0] s1_key = s1_crec_reg[s1_msg_ctx_reg][R_KEY+:KEY_W];
  wire [STREAM_W-1:0] s1_stream = s1_crec_reg[s1_msg_ctx_reg][R_STREAM+:STREAM_W];
  wire lk_fire = beat_fire && ph_msg;
  wire lk_ok_now;
  wire [2:0] lk_cause_now;

  spk_rx_stream_lookup #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .CTR_W   (CTR_W)
  ) u_lookup (
      .clk             (clk),
      .rst             (rst),
      .msg_fire        (msg_fire),
      .msg_key         (gcm_msg_key),
      .in_fire         (in_fire),
      .rd_en           (in_fire && msg_here),
      .rd_key          (c_rec[msg_ctx][R_KEY+:KEY_W]),
      .msg_ctr         (msg_ctr),
      .open_bad        (dec_val[0] && !dec_new[0] && dec_end[0] && dec_bad[0] && c_rec[0][R_MSG]),
      .msg_bad         (msg_here && dec_end[msg_ctx] && dec_bad[msg_ctx]),
      .s1_key          (s1_key),
      .s1_stream       (s1_stream),
      .lk_fire         (lk_fire),
      .lk_ok           (lk_ok_now),
      .lk_cause        (lk_cause_now),
      .park_valid      (park_valid),
      .stream_active   (stream_active),
      .stream_failed   (stream_failed),
      .lk_failed       (lk_failed),
      .rx_key_valid    (rx_key_valid),
      .rx_ctr_set_valid(rx_ctr_set_valid),
      .rx_ctr_set_key  (rx_ctr_set_key),
      .rx_ctr_set_value(rx_ctr_set_value)
  );

  integer e;

  // --------------------------------------------------------------------------
  // Stage 1 update
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      s1_valid_reg <= 1'b0;
      s1_phase_reg <= 1'b0;
      s1_split_reg <= 1'b0;
      s1_msg_reg <= 1'b0;
      s1_msg_ctx_reg <= 1'b0;
      msg_ahead_reg <= {AHEAD_W{1'b0}};
      open_lk_ok_reg <= 1'b0;
      open_lk_cause_reg <= 3'd0;
      pad_reg <= 1'b0;
      pad_phase1_reg <= 1'b0;
      for (e = 0; e < 2; e = e + 1) begin
        s1_cshort_reg[e] <= 1'b0;
        s1_cval_reg[e]   <= 1'b0;
        s1_cend_reg[e]   <= 1'b0;
        s1_cnew_reg[e]   <= 1'b0;
        s1_cact_reg[e]   <= 1'b0;
      end
    end else begin
      if (msg_fire && !lk_fire) msg_ahead_reg <= msg_ahead_reg + 1'b1;
      if (!msg_fire && lk_fire) msg_ahead_reg <= msg_ahead_reg - 1'b1;

      if (lk_fire) begin
        open_lk_ok_reg <= lk_ok_now;
        open_lk_cause_reg <= lk_cause_now;
      end
      if (beat_fire && !pad_reg && !last_phase && !ph_short) begin
        s1_phase_reg <= 1'b1;
      end

      // pad beats after a frame cut short inside its message
      if (beat_fire && !pad_reg && ph_short) begin
        pad_reg <= 1'b1;
        pad_phase1_reg <= !last_phase;
      end
      if (beat_fire && pad_last) begin
        pad_reg <= 1'b0;
        if (pad_phase1_reg) s1_phase_reg <= 1'b1;
      end

      if (in_fire) begin
        s1_valid_reg <= 1'b1;
        s1_phase_reg <= 1'b0;
        s1_split_reg <= split;
        s1_msg_reg <= msg_here;
        s1_msg_ctx_reg <= msg_ctx;
        for (e = 0; e < 2; e = e + 1) begin
          s1_cval_reg[e]   <= dec_val[e];
          s1_cend_reg[e]   <= dec_end[e];
          s1_cnew_reg[e]   <= dec_new[e];
          s1_cact_reg[e]   <= dec_act[e];
          s1_cshort_reg[e] <= dec_short[e];
        end
      end else if (s1_free) begin
        s1_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      s1_data_reg <= beat_data;
      for (e = 0; e < 2; e = e + 1) begin
        s1_aad_reg[e] <= dw_aad[e];
        s1_text_reg[e] <= dw_text[e];
        s1_crec_reg[e] <= c_rec[e];
        s1_csh_reg[e] <= c_sh[e];
        s1_cp_reg[e] <= c_p[e];
        s1_cn_reg[e] <= c_n[e];
        s1_ctag_reg[e] <= c_tag[e];
        s1_craw_reg[e] <= ctx_raw[e];
        s1_creport_reg[e] <= dec_report[e];
        s1_crem_reg[e] <= c_rem[e];
        s1_crec_reg[e][R_BADF] <= dec_bad[e];
      end
    end
    if (beat_fire && !pad_reg && ph_short) begin
      pad_rem_reg <= ph_rem;
    end else if (beat_fire && pad_reg) begin
      pad_rem_reg <= pad_rem_reg - DW_N[10:0];
    end
  end

  // --------------------------------------------------------------------------
  // GCM drive
  // --------------------------------------------------------------------------
  localparam [$clog2(BYTES)-1:0] SOP_BYTE0 = 4 * AAD_LANE0;
  localparam [$clog2(BYTES)-1:0] SOP_BYTE1 = 4 * AAD_LANE1;

  wire [BYTES-1:0] aad_mask;
  wire [BYTES-1:0] text_mask;

  spk_rx_stream_mask #(
      .DATA_W(DATA_W)
  ) u_mask (
      .ph_c0    (ph_c0),
      .ph_c1    (ph_c1),
      .aad0     (s1_aad_reg[0]),
      .aad1     (s1_aad_reg[1]),
      .text0    (s1_text_reg[0]),
      .text1    (s1_text_reg[1]),
      .pad      (pad_reg),
      .pad_last (pad_last),
      .pad_rem  (pad_rem_reg[LANE_W-1:0]),
      .aad_mask (aad_mask),
      .text_mask(text_mask)
  );

  assign gcm_msg_decrypt = 1'b1;
  assign gcm_msg_late_discard = 1'b0;
  assign gcm_beat_valid = beat_go;
  assign gcm_beat_data = pad_reg ? {DATA_W{1'b0}} : s1_data_reg;
  assign gcm_beat_aad_mask = aad_mask;
  assign gcm_beat_text_mask = text_mask;
  assign gcm_beat_sop = ph_msg;
  assign gcm_beat_sop_byte = s1_msg_ctx_reg ? SOP_BYTE1 : SOP_BYTE0;
  assign gcm_disc_valid = 1'b0;
  assign gcm_disc = 1'b0;

  // --------------------------------------------------------------------------
  // Side record
  // --------------------------------------------------------------------------
  wire [2*REC_W-1:0] side_rec = {s1_crec_reg[1], s1_crec_reg[0]};
  wire [1:0] side_new = {s1_cnew_reg[1], s1_cnew_reg[0]};
  wire [1:0] side_end = {s1_cend_reg[1], s1_cend_reg[0]};
  wire [1:0] side_act = {s1_cact_reg[1], s1_cact_reg[0]};
  wire [2*LDW-1:0] side_sh = {s1_csh_reg[1], s1_csh_reg[0]};
  wire [2*LDW-1:0] side_p = {s1_cp_reg[1], s1_cp_reg[0]};
  wire [2*LDW+1:0] side_n = {s1_cn_reg[1], s1_cn_reg[0]};
  wire [255:0] side_tag = {s1_ctag_reg[1], s1_ctag_reg[0]};
  wire [255:0] side_raw = {s1_craw_reg[1], s1_craw_reg[0]};

  spk_rx_stream_side #(
      .DATA_W  (DATA_W),
      .FUNC_W  (FUNC_W),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .ROW_W   (ROW_W),
      .REC_W   (REC_W),
      .SE_W    (SE_W)
  ) u_side (
      .beat_fire    (beat_fire),
      .ph_c0        (ph_c0),
      .ph_c1        (ph_c1),
      .msg          (s1_msg_reg),
      .msg_ctx      (s1_msg_ctx_reg),
      .lk_ok        (lk_ok_now),
      .lk_cause     (lk_cause_now),
      .open_lk_ok   (open_lk_ok_reg),
      .open_lk_cause(open_lk_cause_reg),
      .ctx_rec      (side_rec),
      .ctx_new      (side_new),
      .ctx_end      (side_end),
      .ctx_act      (side_act),
      .ctx_sh       (side_sh),
      .ctx_p        (side_p),
      .ctx_n        (side_n),
      .ctx_tag      (side_tag),
      .ctx_raw      (side_raw),
      .ctx_report   (s1_creport_reg),
      .se_push      (se_push),
      .se_data      (se_data),
      .hq_push      (hq_push),
      .hq_hdr       (hq_hdr),
      .hq2_hdr      (hq2_hdr),
      .in_cr_ph_n   (in_cr_ph_n),
      .in_cr_pd     (in_cr_pd),
      .in_cr_nph_n  (in_cr_nph_n),
      .in_cr_npd    (in_cr_npd)
  );

  // --------------------------------------------------------------------------
  // Requests entering and lookup failures
  // --------------------------------------------------------------------------
  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_inc
      assign inc_valid[g] = in_fire && in_sop[g] && dec_req[g];
      assign inc_func[g*FUNC_W+:FUNC_W] = dec_req_func[g*FUNC_W+:FUNC_W];
    end
  endgenerate

  assign lk_evt_valid = lk_fire && !lk_ok_now && (lk_cause_now != `SPK_SFAIL_INACTIVE) &&
      (lk_cause_now != `SPK_SFAIL_NONE);
  assign lk_evt_stream = s1_stream;
  assign lk_evt_cause = lk_cause_now;

endmodule
