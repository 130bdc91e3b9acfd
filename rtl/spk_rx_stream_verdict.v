// ============================================================================
// spk_rx_stream_verdict.v : release verdict, credits and error events
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_verdict #(
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter TAG_W    = `SPK_TAG_W,
    parameter REC_W    = 8,
    parameter P_ROWS   = 160,
    parameter PH_W     = 8,
    parameter NQ_W     = 8
) (
    input wire clk,
    input wire rst,

    // head of the verdict queue and its tag check
    input wire                      vd_go,
    input wire                      vd_msg,
    input wire [         REC_W-1:0] v_rec,
    input wire [               1:0] v_cls,
    input wire                      v_lk_ok,
    input wire [               2:0] v_lk_cause,
    input wire                      v_tag_ok,
    input wire [               7:0] v_rows,
    input wire [$clog2(P_ROWS)-1:0] v_pstart,
    input wire                      b_valid,
    input wire [         REC_W-1:0] b_rec,
    input wire [               7:0] b_rows,
    input wire [$clog2(P_ROWS)-1:0] b_pstart,

    // verdicts, the second record of an entry in the second ports
    output wire             ph_push,
    output wire [ PH_W-1:0] ph_data,
    output wire             ph2_push,
    output wire [ PH_W-1:0] ph2_data,
    output wire             np_push,
    output wire [ NQ_W-1:0] np_data,
    output wire             np2_push,
    output wire [ NQ_W-1:0] np2_data,
    output wire             cv_valid,
    output wire [TAG_W-1:0] cv_tag,
    output wire             cv_ok,
    output wire             cv_fail,
    output wire [     15:0] cv_pseq,
    output wire             cv_relaxed,
    output wire             cv2_valid,
    output wire [TAG_W-1:0] cv2_tag,
    output wire             cv2_ok,
    output wire [     15:0] cv2_pseq,
    output wire             cv2_relaxed,
    output wire                ce_valid,
    output wire [   TAG_W-1:0] ce_tag,
    output wire [  FUNC_W-1:0] ce_func,
    output wire [STREAM_W-1:0] ce_stream,
    output wire                ce_ok,

    // credits and requests retired at the verdict
    output wire [       1:0] vd_cr_ph,
    output wire [       9:0] vd_cr_pd,
    output wire [       1:0] vd_cr_nph,
    output wire [       9:0] vd_cr_npd,
    output wire              vd_dec_valid,
    output wire [FUNC_W-1:0] vd_dec_func,
    output wire              vd_dec2_valid,
    output wire [FUNC_W-1:0] vd_dec2_func,

    // tag failure
    input  wire [    STREAM_N-1:0] stream_active,
    output wire                    vd_evt_valid,
    output wire [    STREAM_W-1:0] vd_evt_stream,
    output wire [`SPK_SFAIL_W-1:0] vd_evt_cause,
    input  wire                    count_rst,
    output wire [            31:0] rx_discard_count,

    // raw headers in verdict order, and the error event of each verdict
    output wire                       hq_pop,
    input  wire [              128:0] hq_head,
    input  wire [              127:0] hq2_head,
    output wire                       vd_log_valid,
    output wire [         FUNC_W-1:0] vd_log_func,
    output wire [`SPK_EVT_CODE_W-1:0] vd_log_code,
    output wire [              127:0] vd_log_hdr,

    // headers of the two records in log order, for the buffers
    output wire [              127:0] vd_hdr,
    output wire [              127:0] vd2_hdr
);

  // --------------------------------------------------------------------------
  // Record layout (see spk_rx_stream_rec)
  // --------------------------------------------------------------------------
  localparam R_DISC = 4;
  localparam R_CLS = 6;
  localparam R_CRP = 8;
  localparam R_CRNP = 9;
  localparam R_CRD = 10;
  localparam R_PFX = 1;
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
  localparam R_BADF = REC_W - 1;

  localparam CLS_DROP = 2'd0;
  localparam CLS_P = 2'd1;
  localparam CLS_NP = 2'd2;
  localparam CLS_CPL = 2'd3;

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  wire [STREAM_W-1:0] v_stream = v_rec[R_STREAM+:STREAM_W];
  wire v_disc = v_rec[R_DISC];

  reg [STREAM_N-1:0] vd_failed_reg;
  reg [15:0] pseq_reg;
  reg [31:0] disc_count_reg;

  wire v_active = stream_active[v_stream];
  wire v_good = !vd_msg || (v_lk_ok && v_tag_ok && !vd_failed_reg[v_stream]);
  wire v_bad = v_rec[R_BADF];
  wire v_deliver = v_good && !v_disc && !v_bad && (v_cls != CLS_DROP);
  wire v_skip = !v_deliver && (v_cls == CLS_P) && (v_rows != 8'd0);
  wire v_posted = v_deliver && (v_cls == CLS_P);

  // The second record is a clear TLP without a prefix, so it is good and
  // takes its verdict with the first one.
  wire [1:0] b_cls = b_rec[R_CLS+:2];
  wire b_deliver = !b_rec[R_BADF] && !b_rec[R_DISC] && (b_cls != CLS_DROP);
  wire b_skip = !b_deliver && (b_cls == CLS_P) && (b_rows != 8'd0);
  wire b_posted = b_valid && b_deliver && (b_cls == CLS_P);
  // The sums are formed ahead, so the tag compare only selects one.
  wire [15:0] pseq_one = pseq_reg + 16'd1;
  wire [15:0] pseq_two = pseq_reg + 16'd2;
  wire [15:0] b_pseq = v_posted ? pseq_one : pseq_reg;
  wire [15:0] pseq_next = v_posted ? (b_posted ? pseq_two : pseq_one) :
      (b_posted ? pseq_one : pseq_reg);

  // credits of both records that are not held by a buffer
  wire a_cr_ph = v_rec[R_CRP] && !(v_deliver || v_skip);
  wire a_cr_nph = v_rec[R_CRNP] && !v_deliver;
  wire b_cr_ph = b_valid && b_rec[R_CRP] && !(b_deliver || b_skip);
  wire b_cr_nph = b_valid && b_rec[R_CRNP] && !b_deliver;

  reg cv_valid_reg;
  reg [TAG_W-1:0] cv_tag_reg;
  reg cv_ok_reg;
  reg [15:0] cv_pseq_reg;
  reg cv_relaxed_reg;
  reg cv2_valid_reg;
  reg [TAG_W-1:0] cv2_tag_reg;
  reg cv2_ok_reg;
  reg [15:0] cv2_pseq_reg;
  reg cv2_relaxed_reg;
  reg [1:0] cr_ph_reg;
  reg [9:0] cr_pd_reg;
  reg [1:0] cr_nph_reg;
  reg [9:0] cr_npd_reg;
  reg dec_valid_reg;
  reg [FUNC_W-1:0] dec_func_reg;
  reg dec2_valid_reg;
  reg [FUNC_W-1:0] dec2_func_reg;
  reg evt_valid_reg;
  reg [STREAM_W-1:0] evt_stream_reg;
  integer f;

  always @(posedge clk) begin
    if (rst) begin
      vd_failed_reg <= {STREAM_N{1'b0}};
      pseq_reg <= 16'd0;
      cv_valid_reg <= 1'b0;
      cv2_valid_reg <= 1'b0;
      cr_ph_reg <= 2'd0;
      cr_nph_reg <= 2'd0;
      dec_valid_reg <= 1'b0;
      dec2_valid_reg <= 1'b0;
      evt_valid_reg <= 1'b0;
    end else begin
      for (f = 0; f < STREAM_N; f = f + 1) begin
        if (!stream_active[f]) vd_failed_reg[f] <= 1'b0;
      end
      cv_valid_reg <= vd_go && (v_cls == CLS_CPL);
      cv2_valid_reg <= vd_go && b_valid && (b_cls == CLS_CPL);
      cr_ph_reg <= vd_go ? {1'b0, a_cr_ph} + {1'b0, b_cr_ph} : 2'd0;
      cr_nph_reg <= vd_go ? {1'b0, a_cr_nph} + {1'b0, b_cr_nph} : 2'd0;
      dec_valid_reg <= vd_go && v_rec[R_REQ] && !v_deliver;
      dec2_valid_reg <= vd_go && b_valid && b_rec[R_REQ] && !b_deliver;
      evt_valid_reg <= vd_go && vd_msg && !v_bad && v_lk_ok && !v_tag_ok && v_active &&
          !vd_failed_reg[v_stream];
      if (vd_go) begin
        if (vd_msg && !v_good && !v_bad && v_active) vd_failed_reg[v_stream] <= 1'b1;
        pseq_reg <= pseq_next;
      end
    end
  end

  always @(posedge clk) begin
    cv_tag_reg <= v_rec[R_TAG+:TAG_W];
    cv_ok_reg <= v_deliver;
    cv_pseq_reg <= pseq_reg;
    cv_relaxed_reg <= v_rec[R_RO];
    cv2_tag_reg <= b_rec[R_TAG+:TAG_W];
    cv2_ok_reg <= b_deliver;
    cv2_pseq_reg <= b_pseq;
    cv2_relaxed_reg <= b_rec[R_RO];
    cr_pd_reg <= (a_cr_ph ? {1'b0, v_rec[R_CRD+:9]} : 10'd0) +
        (b_cr_ph ? {1'b0, b_rec[R_CRD+:9]} : 10'd0);
    cr_npd_reg <= (a_cr_nph ? {1'b0, v_rec[R_CRD+:9]} : 10'd0) +
        (b_cr_nph ? {1'b0, b_rec[R_CRD+:9]} : 10'd0);
    dec_func_reg <= v_rec[R_FUNC+:FUNC_W];
    dec2_func_reg <= b_rec[R_FUNC+:FUNC_W];
    evt_stream_reg <= v_stream;
  end

  // posted and non-posted entries are written in the verdict cycle itself
  assign ph_push = vd_go && (v_cls == CLS_P) && (v_deliver || v_skip);
  assign ph_data = {
    v_rec[R_TC+:3],
    v_rec[R_ATTR+:3],
    v_rec[R_TAG+:8],
    v_rec[R_REQID+:16],
    v_rows,
    v_pstart,
    v_rec[R_LBE+:4],
    v_rec[R_FBE+:4],
    v_rec[R_LEN+:11],
    v_rec[R_ADDR+:32],
    v_rec[R_FUNC+:FUNC_W],
    v_skip
  };
  assign np_push = vd_go && (v_cls == CLS_NP) && v_deliver;
  assign np_data = {
    pseq_reg,
    v_rec[R_TC+:3],
    v_rec[R_ATTR+:3],
    v_rec[R_TAG+:8],
    v_rec[R_REQID+:16],
    v_rec[R_LBE+:4],
    v_rec[R_FBE+:4],
    v_rec[R_LEN+:11],
    v_rec[R_ADDR+:32],
    v_rec[R_FUNC+:FUNC_W]
  };
  assign ph2_push = vd_go && b_valid && (b_cls == CLS_P) && (b_deliver || b_skip);
  assign ph2_data = {
    b_rec[R_TC+:3],
    b_rec[R_ATTR+:3],
    b_rec[R_TAG+:8],
    b_rec[R_REQID+:16],
    b_rows,
    b_pstart,
    b_rec[R_LBE+:4],
    b_rec[R_FBE+:4],
    b_rec[R_LEN+:11],
    b_rec[R_ADDR+:32],
    b_rec[R_FUNC+:FUNC_W],
    b_skip
  };
  assign np2_push = vd_go && b_valid && (b_cls == CLS_NP) && b_deliver;
  assign np2_data = {
    b_pseq,
    b_rec[R_TC+:3],
    b_rec[R_ATTR+:3],
    b_rec[R_TAG+:8],
    b_rec[R_REQID+:16],
    b_rec[R_LBE+:4],
    b_rec[R_FBE+:4],
    b_rec[R_LEN+:11],
    b_rec[R_ADDR+:32],
    b_rec[R_FUNC+:FUNC_W]
  };
  assign cv_valid = cv_valid_reg;
  assign cv_tag = cv_tag_reg;
  assign cv_ok = cv_valid_reg && cv_ok_reg;
  assign cv_fail = cv_valid_reg && !cv_ok_reg;
  assign cv_pseq = cv_pseq_reg;
  assign cv_relaxed = cv_relaxed_reg;
  assign cv2_valid = cv2_valid_reg;
  assign cv2_tag = cv2_tag_reg;
  assign cv2_ok = cv2_ok_reg;
  assign cv2_pseq = cv2_pseq_reg;
  assign cv2_relaxed = cv2_relaxed_reg;
  assign vd_cr_ph = cr_ph_reg;
  assign vd_cr_pd = (cr_ph_reg != 2'd0) ? cr_pd_reg : 10'd0;
  assign vd_cr_nph = cr_nph_reg;
  assign vd_cr_npd = (cr_nph_reg != 2'd0) ? cr_npd_reg : 10'd0;
  assign vd_dec_valid = dec_valid_reg;
  assign vd_dec_func = dec_func_reg;
  assign vd_dec2_valid = dec2_valid_reg;
  assign vd_dec2_func = dec2_func_reg;
  assign vd_evt_valid = evt_valid_reg;
  assign vd_evt_stream = evt_stream_reg;
  assign vd_evt_cause = `SPK_SFAIL_TAG;
  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------
  // A lookup failure is logged here rather than at the lookup, so that every
  // event of the engine comes from the one verdict per cycle. The contents of
  // a stream TLP (poison, completion status) are logged only once its tag has
  // verified, and for a completion only when the router found it matching
  // its tag and left the report here. Configuration requests skip the
  // stream checks.
  function automatic [127:0] log_order(input [127:0] header);
    integer d;
    integer k;
    begin
      for (d = 0; d < 4; d = d + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          log_order[d*32+(3-k)*8+:8] = header[(4*d+k)*8+:8];
        end
      end
      if (!header[5]) log_order[127:96] = 32'd0;
    end
  endfunction

  wire [4:0] h_type = hq_head[4:0];
  wire h_cfg = (h_type == `SPK_TYPE_CFG0) || (h_type == `SPK_TYPE_CFG1);
  wire h_poisoned = hq_head[22];
  wire [2:0] h_status = hq_head[55:53];
  wire h_report = hq_head[128];

  wire ide_lookup = vd_msg && !v_lk_ok && v_lk_cause != `SPK_SFAIL_NONE;
  wire ide_tag = vd_msg && v_lk_ok && !v_tag_ok && v_active && !vd_failed_reg[v_stream];
  wire ide_range = !vd_msg && v_rec[R_PFX];
  wire ide = !v_bad && !h_cfg && (ide_lookup || ide_tag || ide_range);
  wire verified = vd_msg && v_good && !v_bad && !v_disc && !h_cfg;
  wire content = verified && h_report;
  wire log_poison = content && h_poisoned;
  wire h_cpl = (h_type == `SPK_TYPE_CPL);
  wire log_crs = content && h_cpl && h_status == `SPK_CPL_CRS;
  wire log_ca = content && h_cpl && h_status == `SPK_CPL_CA;
  wire log_ur = content && h_cpl && h_status != `SPK_CPL_SC && !log_crs && !log_ca;

  reg log_valid_reg;
  reg [FUNC_W-1:0] log_func_reg;
  reg [`SPK_EVT_CODE_W-1:0] log_code_reg;
  reg [127:0] log_hdr_reg;

  always @(posedge clk) begin
    if (rst) begin
      log_valid_reg <= 1'b0;
    end else begin
      log_valid_reg <= vd_go && (ide || log_poison || log_ur || log_ca || log_crs);
    end
  end

  always @(posedge clk) begin
    log_func_reg <= v_rec[R_FUNC+:FUNC_W];
    log_code_reg <= ide ? `SPK_EVT_IDE : log_poison ? `SPK_EVT_POISON :
        log_crs ? `SPK_EVT_UNX_CPL : log_ur ? `SPK_EVT_RX_UR : `SPK_EVT_RX_CA;
    log_hdr_reg <= log_order(hq_head[127:0]);
  end

  // Error status of a stream completion
  // The tag table ends a stream read on its error status only here, once the
  // tag has verified, because a TLP that fails its tag may carry any header.
  // Every such completion gets a verdict, so that the table can let the tag
  // retire.
  reg ce_valid_reg;
  reg [TAG_W-1:0] ce_tag_reg;
  reg [FUNC_W-1:0] ce_func_reg;
  reg [STREAM_W-1:0] ce_stream_reg;
  reg ce_ok_reg;

  always @(posedge clk) begin
    if (rst) begin
      ce_valid_reg <= 1'b0;
    end else begin
      ce_valid_reg <= vd_go && v_rec[R_PFX] && h_cpl && (h_status != `SPK_CPL_SC);
    end
  end

  always @(posedge clk) begin
    ce_tag_reg    <= v_rec[R_TAG+:TAG_W];
    ce_func_reg   <= v_rec[R_FUNC+:FUNC_W];
    ce_stream_reg <= v_stream;
    ce_ok_reg     <= verified;
  end

  assign ce_valid = ce_valid_reg;
  assign ce_tag = ce_tag_reg;
  assign ce_func = ce_func_reg;
  assign ce_stream = ce_stream_reg;
  assign ce_ok = ce_ok_reg;

  assign hq_pop = vd_go;
  assign vd_log_valid = log_valid_reg;
  assign vd_log_func = log_func_reg;
  assign vd_log_code = log_code_reg;
  assign vd_log_hdr = log_hdr_reg;
  assign vd_hdr = log_order(hq_head[127:0]);
  assign vd2_hdr = log_order(hq2_head);

  // The count follows its verdict by a cycle, to keep the tag compare out of
  // the 32-bit increment.
  reg disc_inc_reg;

  always @(posedge clk) begin
    if (count_rst) begin
      disc_inc_reg   <= 1'b0;
      disc_count_reg <= 32'd0;
    end else begin
      disc_inc_reg <= vd_go && vd_msg && v_disc && v_good && !v_bad;
      if (disc_inc_reg) disc_count_reg <= disc_count_reg + 1'b1;
    end
  end

  assign rx_discard_count = disc_count_reg;

endmodule
