// ============================================================================
// spk_rx_stream.v : receive stream engine, buffers and credit return
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W    = `SPK_TAG_W,
    parameter CTR_W    = `SPK_CTR_W,
    parameter ROW_W    = TAG_W + $clog2(4096 / DATA_W),
    parameter PH_N     = 32,
    // advertised posted data credits, 16 bytes each
    parameter PD_N     = (DATA_W >= 512) ? 512 : 256,
    parameter NPH_N    = 16,
    parameter SIDE_N   = 32
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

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
    input  wire                        rtr_cfg_credit,
    input  wire                        rtr_cfg_credit_data,

    // parser beats as the router takes them
    input wire                        rxp_take,
    input wire [          DATA_W-1:0] rxp_data,
    input wire [           SEG_N-1:0] rxp_sop,
    input wire [           SEG_N-1:0] rxp_eop,
    input wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,

    // receive credit return
    output wire       rx_fc_ph_ret,
    output wire [4:0] rx_fc_pd_ret,
    output wire       rx_fc_nph_ret,
    output wire [4:0] rx_fc_npd_ret,

    // stream state and keys
    input  wire [    STREAM_N-1:0] stream_active,
    input  wire [    STREAM_N-1:0] stream_failed,
    input  wire [  (1<<KEY_W)-1:0] rx_key_valid,
    input  wire                    rx_ctr_set_valid,
    input  wire [       KEY_W-1:0] rx_ctr_set_key,
    input  wire [       CTR_W-1:0] rx_ctr_set_value,
    output wire                    rx_sfail_valid,
    output wire [    STREAM_W-1:0] rx_sfail_stream,
    output wire [`SPK_SFAIL_W-1:0] rx_sfail_cause,
    output wire [            31:0] rx_discard_count,
    output wire [      FUNC_N-1:0] rxs_rx_busy,

    // error events
    output wire                       rxs_evt_valid,
    output wire [         FUNC_W-1:0] rxs_evt_func,
    output wire [`SPK_EVT_CODE_W-1:0] rxs_evt_code,
    output wire [              127:0] rxs_evt_hdr,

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
    input  wire                        gcm_out_beat_valid,
    input  wire [          DATA_W-1:0] gcm_out_beat_data,
    // positions are known from the side record
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        DATA_W/8-1:0] gcm_out_beat_aad_mask,
    input  wire [        DATA_W/8-1:0] gcm_out_beat_text_mask,
    input  wire                        gcm_out_beat_sop,
    input  wire [$clog2(DATA_W/8)-1:0] gcm_out_beat_sop_byte,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        gcm_tag_valid,
    input  wire [               127:0] gcm_tag,

    // posted requests to MMIO
    output wire              mq_p_valid,
    input  wire              mq_p_ready,
    output wire [FUNC_W-1:0] mq_p_func,
    output wire [      31:0] mq_p_addr,
    output wire [      10:0] mq_p_len_dw,
    output wire [       3:0] mq_p_fbe,
    output wire [       3:0] mq_p_lbe,
    output wire [      15:0] mq_p_reqid,
    output wire [       7:0] mq_p_tag,
    output wire [       2:0] mq_p_attr,
    output wire [       2:0] mq_p_tc,
    output wire [     127:0] mq_p_hdr,
    output wire [DATA_W-1:0] mq_p_data,
    output wire              mq_p_data_valid,
    input  wire              mq_p_data_ready,
    output wire              mq_p_data_last,

    // non-posted requests to MMIO
    output wire              mq_np_valid,
    input  wire              mq_np_ready,
    output wire [FUNC_W-1:0] mq_np_func,
    output wire [      31:0] mq_np_addr,
    output wire [      10:0] mq_np_len_dw,
    output wire [       3:0] mq_np_fbe,
    output wire [       3:0] mq_np_lbe,
    output wire [      15:0] mq_np_reqid,
    output wire [       7:0] mq_np_tag,
    output wire [       2:0] mq_np_attr,
    output wire [       2:0] mq_np_tc,
    output wire [     127:0] mq_np_hdr,
    output wire [      15:0] mq_np_seq,

    // completion buffer and verdicts
    output wire              cb_wr_valid,
    output wire [ ROW_W-1:0] cb_wr_row,
    output wire [DATA_W-1:0] cb_wr_data,
    output wire              cb_wr2_valid,
    output wire [ ROW_W-1:0] cb_wr2_row,
    output wire [DATA_W-1:0] cb_wr2_data,
    output wire              cv_valid,
    output wire [ TAG_W-1:0] cv_tag,
    output wire              cv_ok,
    output wire              cv_fail,
    output wire [      15:0] cv_pseq,
    output wire              cv_relaxed,

    // error status of stream completions
    output wire                ce_valid,
    output wire [   TAG_W-1:0] ce_tag,
    output wire [  FUNC_W-1:0] ce_func,
    output wire [STREAM_W-1:0] ce_stream,
    output wire                ce_ok
);

  // Link reset discards every TLP in flight and restarts the credit count,
  // like the block reset, but keeps the discard counter for firmware.
  wire flush = rst || link_reset;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam DW_N = DATA_W / 32;
  localparam LDW = $clog2(DW_N);
  localparam REC_W = 103 + FUNC_W + STREAM_W + KEY_W + ROW_W + LDW;
  localparam SE_W = 4 + 3 * LDW + 1 + ROW_W + 1 + 1 + 3 + 128 + REC_W + 2 + 3 * LDW + 1 + ROW_W +
      3 + REC_W;
  // Every posted TLP may leave one partial row.
  localparam P_ROWS = (PD_N * 16) / (DATA_W / 8) + PH_N;
  localparam PA_W = $clog2(P_ROWS);
  localparam VQ_W = 2 * REC_W + 149 + 2 * PA_W;
  localparam PH_W = 1 + FUNC_W + 32 + 11 + 4 + 4 + PA_W + 8 + 16 + 8 + 3 + 3;
  localparam NQ_W = FUNC_W + 32 + 11 + 4 + 4 + 16 + 8 + 3 + 3 + 16;

  // --------------------------------------------------------------------------
  // Input stage
  // --------------------------------------------------------------------------
  wire                    se_push;
  wire [        SE_W-1:0] se_data;
  wire                    se_pop;
  wire [        SE_W-1:0] se_head;
  wire [             1:0] in_cr_ph_n;
  wire [             9:0] in_cr_pd;
  wire [             1:0] in_cr_nph_n;
  wire [             9:0] in_cr_npd;
  wire [       SEG_N-1:0] inc_valid;
  wire [SEG_N*FUNC_W-1:0] inc_func;
  wire                    lk_evt_valid;
  wire [    STREAM_W-1:0] lk_evt_stream;
  wire [`SPK_SFAIL_W-1:0] lk_evt_cause;
  wire [    STREAM_N-1:0] lk_failed;
  wire                    hq_push;
  wire [           128:0] hq_hdr;
  wire [           127:0] hq2_hdr;

  spk_rx_stream_in #(
      .DATA_W  (DATA_W),
      .SEG_N   (SEG_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .TAG_W   (TAG_W),
      .CTR_W   (CTR_W),
      .ROW_W   (ROW_W),
      .REC_W   (REC_W),
      .SE_W    (SE_W)
  ) u_in (
      .clk                 (clk),
      .rst                 (flush),
      .rtr_valid           (rtr_valid),
      .rtr_ready           (rtr_ready),
      .rtr_data            (rtr_data),
      .rtr_sop             (rtr_sop),
      .rtr_eop             (rtr_eop),
      .rtr_eop_ptr         (rtr_eop_ptr),
      .rtr_hdr             (rtr_hdr),
      .rtr_bad             (rtr_bad),
      .rtr_disp            (rtr_disp),
      .rtr_dest            (rtr_dest),
      .rtr_func            (rtr_func),
      .rtr_cpl_row         (rtr_cpl_row),
      .rtr_report          (rtr_report),
      .rxp_take            (rxp_take),
      .rxp_data            (rxp_data),
      .rxp_sop             (rxp_sop),
      .rxp_eop             (rxp_eop),
      .rxp_hdr             (rxp_hdr),
      .stream_active       (stream_active),
      .stream_failed       (stream_failed),
      .lk_failed           (lk_failed),
      .rx_key_valid        (rx_key_valid),
      .rx_ctr_set_valid    (rx_ctr_set_valid),
      .rx_ctr_set_key      (rx_ctr_set_key),
      .rx_ctr_set_value    (rx_ctr_set_value),
      .gcm_msg_valid       (gcm_msg_valid),
      .gcm_msg_ready       (gcm_msg_ready),
      .gcm_msg_key         (gcm_msg_key),
      .gcm_msg_iv          (gcm_msg_iv),
      .gcm_msg_aad_bytes   (gcm_msg_aad_bytes),
      .gcm_msg_text_bytes  (gcm_msg_text_bytes),
      .gcm_msg_decrypt     (gcm_msg_decrypt),
      .gcm_msg_late_discard(gcm_msg_late_discard),
      .gcm_msg_discard     (gcm_msg_discard),
      .gcm_beat_valid      (gcm_beat_valid),
      .gcm_beat_ready      (gcm_beat_ready),
      .gcm_beat_data       (gcm_beat_data),
      .gcm_beat_aad_mask   (gcm_beat_aad_mask),
      .gcm_beat_text_mask  (gcm_beat_text_mask),
      .gcm_beat_sop        (gcm_beat_sop),
      .gcm_beat_sop_byte   (gcm_beat_sop_byte),
      .gcm_disc_valid      (gcm_disc_valid),
      .gcm_disc            (gcm_disc),
      .se_push             (se_push),
      .se_data             (se_data),
      .in_cr_ph_n          (in_cr_ph_n),
      .in_cr_pd            (in_cr_pd),
      .in_cr_nph_n         (in_cr_nph_n),
      .in_cr_npd           (in_cr_npd),
      .inc_valid           (inc_valid),
      .inc_func            (inc_func),
      .hq_push             (hq_push),
      .hq_hdr              (hq_hdr),
      .hq2_hdr             (hq2_hdr),
      .lk_evt_valid        (lk_evt_valid),
      .lk_evt_stream       (lk_evt_stream),
      .lk_evt_cause        (lk_evt_cause)
  );

  // --------------------------------------------------------------------------
  // Side records across the GCM
  // --------------------------------------------------------------------------
  // Buffers are sized by the credits and the GCM latency, so their full and
  // empty flags are only watched by the bound checkers.
  /* verilator lint_off UNUSEDSIGNAL */
  wire se_empty;
  wire se_full;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_stream_fifo #(
      .WIDTH(SE_W),
      .DEPTH(SIDE_N)
  ) u_side (
      .clk      (clk),
      .rst      (flush),
      .push     (se_push),
      .push_data(se_data),
      .pop      (se_pop),
      .head     (se_head),
      .empty    (se_empty),
      .full     (se_full)
  );

  // --------------------------------------------------------------------------
  // Rows and verdicts
  // --------------------------------------------------------------------------
  wire                    pw_valid;
  wire [        PA_W-1:0] pw_row;
  wire [      DATA_W-1:0] pw_data;
  wire                    pw2_valid;
  wire [        PA_W-1:0] pw2_row;
  wire [      DATA_W-1:0] pw2_data;
  wire                    ph_push;
  wire [        PH_W-1:0] ph_data;
  wire                    ph2_push;
  wire [        PH_W-1:0] ph2_data;
  wire                    np_push;
  wire [        NQ_W-1:0] np_data;
  wire                    np2_push;
  wire [        NQ_W-1:0] np2_data;
  wire                    vd_cv_valid;
  wire [       TAG_W-1:0] vd_cv_tag;
  wire                    vd_cv_ok;
  // the valid flag carries the failure
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    vd_cv_fail;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            15:0] vd_cv_pseq;
  wire                    vd_cv_relaxed;
  wire                    vd_cv2_valid;
  wire [       TAG_W-1:0] vd_cv2_tag;
  wire                    vd_cv2_ok;
  wire [            15:0] vd_cv2_pseq;
  wire                    vd_cv2_relaxed;
  wire [             1:0] vd_cr_ph;
  wire [             9:0] vd_cr_pd;
  wire [             1:0] vd_cr_nph;
  wire [             9:0] vd_cr_npd;
  wire                    vd_dec_valid;
  wire [      FUNC_W-1:0] vd_dec_func;
  wire                    vd_dec2_valid;
  wire [      FUNC_W-1:0] vd_dec2_func;
  wire                    vd_evt_valid;
  wire [    STREAM_W-1:0] vd_evt_stream;
  wire [`SPK_SFAIL_W-1:0] vd_evt_cause;
  wire [           127:0] vd_hdr;
  wire [           127:0] vd2_hdr;

  spk_rx_stream_out #(
      .DATA_W  (DATA_W),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .TAG_W   (TAG_W),
      .ROW_W   (ROW_W),
      .REC_W   (REC_W),
      .SE_W    (SE_W),
      .P_ROWS  (P_ROWS),
      .PH_W    (PH_W),
      .NQ_W    (NQ_W),
      .VQ_W    (VQ_W),
      .HQ_N    (SIDE_N + 16),
      .SEG_N   (SEG_N)
  ) u_out (
      .clk               (clk),
      .rst               (flush),
      .gcm_out_beat_valid(gcm_out_beat_valid),
      .gcm_out_beat_data (gcm_out_beat_data),
      .gcm_tag_valid     (gcm_tag_valid),
      .gcm_tag           (gcm_tag),
      .se_pop            (se_pop),
      .se_head           (se_head),
      .pw_valid          (pw_valid),
      .pw_row            (pw_row),
      .pw_data           (pw_data),
      .pw2_valid         (pw2_valid),
      .pw2_row           (pw2_row),
      .pw2_data          (pw2_data),
      .cb_wr_valid       (cb_wr_valid),
      .cb_wr_row         (cb_wr_row),
      .cb_wr_data        (cb_wr_data),
      .cb_wr2_valid      (cb_wr2_valid),
      .cb_wr2_row        (cb_wr2_row),
      .cb_wr2_data       (cb_wr2_data),
      .ph_push           (ph_push),
      .ph_data           (ph_data),
      .ph2_push          (ph2_push),
      .ph2_data          (ph2_data),
      .np_push           (np_push),
      .np_data           (np_data),
      .np2_push          (np2_push),
      .np2_data          (np2_data),
      .cv_valid          (vd_cv_valid),
      .cv_tag            (vd_cv_tag),
      .cv_ok             (vd_cv_ok),
      .cv_fail           (vd_cv_fail),
      .cv_pseq           (vd_cv_pseq),
      .cv_relaxed        (vd_cv_relaxed),
      .cv2_valid         (vd_cv2_valid),
      .cv2_tag           (vd_cv2_tag),
      .cv2_ok            (vd_cv2_ok),
      .cv2_pseq          (vd_cv2_pseq),
      .cv2_relaxed       (vd_cv2_relaxed),
      .ce_valid          (ce_valid),
      .ce_tag            (ce_tag),
      .ce_func           (ce_func),
      .ce_stream         (ce_stream),
      .ce_ok             (ce_ok),
      .vd_cr_ph          (vd_cr_ph),
      .vd_cr_pd          (vd_cr_pd),
      .vd_cr_nph         (vd_cr_nph),
      .vd_cr_npd         (vd_cr_npd),
      .vd_dec_valid      (vd_dec_valid),
      .vd_dec_func       (vd_dec_func),
      .vd_dec2_valid     (vd_dec2_valid),
      .vd_dec2_func      (vd_dec2_func),
      .stream_active     (stream_active),
      .vd_evt_valid      (vd_evt_valid),
      .vd_evt_stream     (vd_evt_stream),
      .vd_evt_cause      (vd_evt_cause),
      .count_rst         (rst),
      .rx_discard_count  (rx_discard_count),
      .hq_push           (hq_push),
      .hq_hdr            (hq_hdr),
      .hq2_hdr           (hq2_hdr),
      .vd_log_valid      (rxs_evt_valid),
      .vd_log_func       (rxs_evt_func),
      .vd_log_code       (rxs_evt_code),
      .vd_log_hdr        (rxs_evt_hdr),
      .vd_hdr            (vd_hdr),
      .vd2_hdr           (vd2_hdr)
  );

  // --------------------------------------------------------------------------
  // Completion verdicts to the DMA unit
  // --------------------------------------------------------------------------
  // An entry with two completions adds one waiting verdict, and its second
  // completion carries no data and ends its read, so half the read tags
  // bound the queue. Four more entries cover the first entry of such a run,
  // whose first completion may carry data.
  localparam CVQ_N = (SEG_N > 1) ? (1 << TAG_W) / 2 + 4 : 2;

  spk_rx_stream_cvq #(
      .TAG_W(TAG_W),
      .DEPTH(CVQ_N)
  ) u_cvq (
      .clk           (clk),
      .rst           (flush),
      .first_valid   (vd_cv_valid),
      .first_tag     (vd_cv_tag),
      .first_ok      (vd_cv_ok),
      .first_pseq    (vd_cv_pseq),
      .first_relaxed (vd_cv_relaxed),
      .second_valid  (vd_cv2_valid),
      .second_tag    (vd_cv2_tag),
      .second_ok     (vd_cv2_ok),
      .second_pseq   (vd_cv2_pseq),
      .second_relaxed(vd_cv2_relaxed),
      .cv_valid      (cv_valid),
      .cv_tag        (cv_tag),
      .cv_ok         (cv_ok),
      .cv_fail       (cv_fail),
      .cv_pseq       (cv_pseq),
      .cv_relaxed    (cv_relaxed)
  );

  // --------------------------------------------------------------------------
  // Posted and non-posted buffers
  // --------------------------------------------------------------------------
  wire              ph_skip;
  wire              ph_pop;
  wire [FUNC_W-1:0] ph_func;
  wire [      10:0] ph_len;
  wire              np_pop;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire              ph_empty;
  wire [       7:0] ph_rows;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_stream_buf #(
      .DATA_W(DATA_W),
      .FUNC_W(FUNC_W),
      .PH_N  (PH_N),
      .NPH_N (NPH_N),
      .P_ROWS(P_ROWS),
      .PH_W  (PH_W),
      .NQ_W  (NQ_W)
  ) u_buf (
      .clk            (clk),
      .flush          (flush),
      .ph_push        (ph_push),
      .ph_data        (ph_data),
      .ph2_push       (ph2_push),
      .ph2_data       (ph2_data),
      .np_push        (np_push),
      .np_data        (np_data),
      .np2_push       (np2_push),
      .np2_data       (np2_data),
      .pw_valid       (pw_valid),
      .pw_row         (pw_row),
      .pw_data        (pw_data),
      .pw2_valid      (pw2_valid),
      .pw2_row        (pw2_row),
      .pw2_data       (pw2_data),
      .vd_hdr         (vd_hdr),
      .vd2_hdr        (vd2_hdr),
      .mq_p_valid     (mq_p_valid),
      .mq_p_ready     (mq_p_ready),
      .mq_p_func      (mq_p_func),
      .mq_p_addr      (mq_p_addr),
      .mq_p_len_dw    (mq_p_len_dw),
      .mq_p_fbe       (mq_p_fbe),
      .mq_p_lbe       (mq_p_lbe),
      .mq_p_reqid     (mq_p_reqid),
      .mq_p_tag       (mq_p_tag),
      .mq_p_attr      (mq_p_attr),
      .mq_p_tc        (mq_p_tc),
      .mq_p_hdr       (mq_p_hdr),
      .mq_p_data      (mq_p_data),
      .mq_p_data_valid(mq_p_data_valid),
      .mq_p_data_ready(mq_p_data_ready),
      .mq_p_data_last (mq_p_data_last),
      .mq_np_valid    (mq_np_valid),
      .mq_np_ready    (mq_np_ready),
      .mq_np_func     (mq_np_func),
      .mq_np_addr     (mq_np_addr),
      .mq_np_len_dw   (mq_np_len_dw),
      .mq_np_fbe      (mq_np_fbe),
      .mq_np_lbe      (mq_np_lbe),
      .mq_np_reqid    (mq_np_reqid),
      .mq_np_tag      (mq_np_tag),
      .mq_np_attr     (mq_np_attr),
      .mq_np_tc       (mq_np_tc),
      .mq_np_hdr      (mq_np_hdr),
      .mq_np_seq      (mq_np_seq),
      .ph_empty       (ph_empty),
      .ph_skip        (ph_skip),
      .ph_pop         (ph_pop),
      .ph_func        (ph_func),
      .ph_len         (ph_len),
      .ph_rows        (ph_rows),
      .np_pop         (np_pop)
  );

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  wire [10:0] pop_len3 = ph_len + 11'd3;
  wire        pop_cr = ph_pop;
  wire [ 8:0] pop_pd = pop_len3[10:2];
  // carry bits of the rounding add
  /* verilator lint_off UNUSEDSIGNAL */
  wire        unused_pop_low = ^pop_len3[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [ 6:0] ph_pend_reg;
  reg  [11:0] pd_pend_reg;
  reg  [ 5:0] nph_pend_reg;
  reg  [ 9:0] npd_pend_reg;

  wire [ 4:0] pd_ret = (pd_pend_reg > 12'd31) ? 5'd31 : pd_pend_reg[4:0];
  wire [ 4:0] npd_ret = (npd_pend_reg > 10'd31) ? 5'd31 : npd_pend_reg[4:0];
  wire        ph_ret = ph_pend_reg != 7'd0;
  wire        nph_ret = nph_pend_reg != 6'd0;

  always @(posedge clk) begin
    if (flush) begin
      ph_pend_reg  <= 7'd0;
      pd_pend_reg  <= 12'd0;
      nph_pend_reg <= 6'd0;
      npd_pend_reg <= 10'd0;
    end else begin
      ph_pend_reg <= ph_pend_reg + {5'd0, in_cr_ph_n} + {5'd0, vd_cr_ph} + {6'd0, pop_cr} -
          {6'd0, ph_ret};
      pd_pend_reg <= pd_pend_reg + {2'd0, in_cr_pd} + {2'd0, vd_cr_pd} +
          (pop_cr ? {3'd0, pop_pd} : 12'd0) - {7'd0, pd_ret};
      nph_pend_reg <= nph_pend_reg + {4'd0, in_cr_nph_n} + {4'd0, vd_cr_nph} + {5'd0, np_pop} +
          {5'd0, rtr_cfg_credit} - {5'd0, nph_ret};
      npd_pend_reg <= npd_pend_reg + in_cr_npd + vd_cr_npd +
          {9'd0, rtr_cfg_credit && rtr_cfg_credit_data} - {5'd0, npd_ret};
    end
  end

  // The reset is synchronous and the pending registers clear only at its
  // first edge, so the returns are gated by it directly. A return cut off
  // this way is lost with the pending count, as the controller restarts its
  // flow control.
  assign rx_fc_ph_ret  = ph_ret && !flush;
  assign rx_fc_pd_ret  = flush ? 5'd0 : pd_ret;
  assign rx_fc_nph_ret = nph_ret && !flush;
  assign rx_fc_npd_ret = flush ? 5'd0 : npd_ret;

  // --------------------------------------------------------------------------
  // Requests held per function
  // --------------------------------------------------------------------------
  spk_rx_stream_busy #(
      .SEG_N (SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W)
  ) u_busy (
      .clk          (clk),
      .flush        (flush),
      .inc_valid    (inc_valid),
      .inc_func     (inc_func),
      .vd_dec_valid (vd_dec_valid),
      .vd_dec_func  (vd_dec_func),
      .vd_dec2_valid(vd_dec2_valid),
      .vd_dec2_func (vd_dec2_func),
      .ph_pop       (ph_pop),
      .ph_skip      (ph_skip),
      .ph_func      (ph_func),
      .np_pop       (np_pop),
      .np_func      (mq_np_func),
      .rxs_rx_busy  (rxs_rx_busy)
  );

  // --------------------------------------------------------------------------
  // Stream failures
  // --------------------------------------------------------------------------
  spk_rx_stream_fail #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W)
  ) u_fail (
      .clk            (clk),
      .flush          (flush),
      .stream_active  (stream_active),
      .stream_failed  (stream_failed),
      .lk_failed      (lk_failed),
      .lk_evt_valid   (lk_evt_valid),
      .lk_evt_stream  (lk_evt_stream),
      .lk_evt_cause   (lk_evt_cause),
      .vd_evt_valid   (vd_evt_valid),
      .vd_evt_stream  (vd_evt_stream),
      .vd_evt_cause   (vd_evt_cause),
      .rx_sfail_valid (rx_sfail_valid),
      .rx_sfail_stream(rx_sfail_stream),
      .rx_sfail_cause (rx_sfail_cause)
  );

endmodule
