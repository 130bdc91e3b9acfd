// ============================================================================
// spk_prove_tag_fail.sv : no byte of a TLP that failed its tag leaves
// ============================================================================
`include "spk_defs.vh"

module spk_prove_tag_fail #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W    = `SPK_TAG_W,
    parameter CTR_W    = `SPK_CTR_W,
    parameter ROW_W    = TAG_W + $clog2(4096 / DATA_W)
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        link_reset,
    // parser beats
    input wire                        rxp_valid,
    input wire [          DATA_W-1:0] rxp_data,
    input wire [           SEG_N-1:0] rxp_sop,
    input wire [           SEG_N-1:0] rxp_eop,
    input wire [         3*SEG_N-1:0] rxp_eop_ptr,
    input wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,
    input wire [           SEG_N-1:0] rxp_bad,
    // router decisions
    input wire [         SEG_N*2-1:0] rtr_disp,
    input wire [         SEG_N*2-1:0] rtr_dest,
    input wire [    SEG_N*FUNC_W-1:0] rtr_func,
    input wire [     SEG_N*ROW_W-1:0] rtr_cpl_row,
    input wire [           SEG_N-1:0] rtr_report,
    input wire                        rtr_cfg_credit,
    input wire                        rtr_cfg_credit_data,
    // stream state and keys
    input wire [        STREAM_N-1:0] stream_active,
    input wire [        STREAM_N-1:0] stream_failed,
    input wire [      (1<<KEY_W)-1:0] rx_key_valid,
    input wire                        rx_ctr_set_valid,
    input wire [           KEY_W-1:0] rx_ctr_set_key,
    input wire [           CTR_W-1:0] rx_ctr_set_value,
    // MMIO side
    input wire                        mq_p_ready,
    input wire                        mq_p_data_ready,
    input wire                        mq_np_ready,
    // GCM abstraction
    input wire                        free_msg_ready,
    input wire                        free_beat_ready,
    input wire [          DATA_W-1:0] free_text,
    input wire [               127:0] free_tag,
    input wire [               127:0] free_tag_h,
    input wire                        free_tag_now,
    // watched completion tag
    input wire [           TAG_W-1:0] watch_tag
);

  // --------------------------------------------------------------------------
  // Reset at the first cycle
  // --------------------------------------------------------------------------
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Engine and GCM
  // --------------------------------------------------------------------------
  wire                        rtr_ready;
  wire                        rtr_valid;
  wire [          DATA_W-1:0] rtr_data;
  wire [           SEG_N-1:0] rtr_sop;
  wire [           SEG_N-1:0] rtr_eop;
  wire [         3*SEG_N-1:0] rtr_eop_ptr;
  wire [SEG_N*`SPK_HDR_W-1:0] rtr_hdr;
  wire [           SEG_N-1:0] rtr_bad;
  wire                        rxp_ready;
  wire                        rxp_take = rxp_valid && rxp_ready;
  wire                        mq_p_valid;
  wire [                31:0] mq_p_addr;
  wire                        mq_p_data_valid;
  wire                        mq_np_valid;
  wire [                31:0] mq_np_addr;
  wire                        cv_valid;
  wire [           TAG_W-1:0] cv_tag;
  wire                        cv_ok;

  wire                        gcm_msg_valid;
  wire                        gcm_msg_ready;
  wire [           KEY_W-1:0] gcm_msg_key;
  wire [                95:0] gcm_msg_iv;
  wire [                 5:0] gcm_msg_aad_bytes;
  wire [                12:0] gcm_msg_text_bytes;
  wire                        gcm_msg_decrypt;
  wire                        gcm_msg_late_discard;
  wire                        gcm_msg_discard;
  wire                        gcm_beat_valid;
  wire                        gcm_beat_ready;
  wire [          DATA_W-1:0] gcm_beat_data;
  wire [        DATA_W/8-1:0] gcm_beat_aad_mask;
  wire [        DATA_W/8-1:0] gcm_beat_text_mask;
  wire                        gcm_beat_sop;
  wire [$clog2(DATA_W/8)-1:0] gcm_beat_sop_byte;
  wire                        gcm_disc_valid;
  wire                        gcm_disc;
  wire                        gcm_out_beat_valid;
  wire [          DATA_W-1:0] gcm_out_beat_data;
  wire [        DATA_W/8-1:0] gcm_out_beat_aad_mask;
  wire [        DATA_W/8-1:0] gcm_out_beat_text_mask;
  wire                        gcm_out_beat_sop;
  wire [$clog2(DATA_W/8)-1:0] gcm_out_beat_sop_byte;
  wire                        gcm_tag_valid;
  wire [               127:0] gcm_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  spk_rx_stream #(
      .DATA_W  (DATA_W),
      .SEG_N   (SEG_N),
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .TAG_W   (TAG_W),
      .CTR_W   (CTR_W),
      .ROW_W   (ROW_W),
      .PH_N    (4),
      .PD_N    (32),
      .NPH_N   (4),
      .SIDE_N  (8)
  ) u_rx (
      .clk                   (clk),
      .rst                   (rst),
      .link_reset            (link_reset),
      .rtr_valid             (rtr_valid),
      .rtr_ready             (rtr_ready),
      .rtr_data              (rtr_data),
      .rtr_sop               (rtr_sop),
      .rtr_eop               (rtr_eop),
      .rtr_eop_ptr           (rtr_eop_ptr),
      .rtr_hdr               (rtr_hdr),
      .rtr_bad               (rtr_bad),
      .rtr_disp              (rtr_disp),
      .rtr_dest              (rtr_dest),
      .rtr_func              (rtr_func),
      .rtr_cpl_row           (rtr_cpl_row),
      .rtr_report            (rtr_report),
      .rtr_cfg_credit        (rtr_cfg_credit),
      .rtr_cfg_credit_data   (rtr_cfg_credit_data),
      .rxp_take              (rxp_take),
      .rxp_data              (rxp_data),
      .rxp_sop               (rxp_sop),
      .rxp_eop               (rxp_eop),
      .rxp_hdr               (rxp_hdr),
      .rx_fc_ph_ret          (),
      .rx_fc_pd_ret          (),
      .rx_fc_nph_ret         (),
      .rx_fc_npd_ret         (),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .rx_key_valid          (rx_key_valid),
      .rx_ctr_set_valid      (rx_ctr_set_valid),
      .rx_ctr_set_key        (rx_ctr_set_key),
      .rx_ctr_set_value      (rx_ctr_set_value),
      .rx_sfail_valid        (),
      .rx_sfail_stream       (),
      .rx_sfail_cause        (),
      .rx_discard_count      (),
      .rxs_rx_busy           (),
      .gcm_msg_valid         (gcm_msg_valid),
      .gcm_msg_ready         (gcm_msg_ready),
      .gcm_msg_key           (gcm_msg_key),
      .gcm_msg_iv            (gcm_msg_iv),
      .gcm_msg_aad_bytes     (gcm_msg_aad_bytes),
      .gcm_msg_text_bytes    (gcm_msg_text_bytes),
      .gcm_msg_decrypt       (gcm_msg_decrypt),
      .gcm_msg_late_discard  (gcm_msg_late_discard),
      .gcm_msg_discard       (gcm_msg_discard),
      .gcm_beat_valid        (gcm_beat_valid),
      .gcm_beat_ready        (gcm_beat_ready),
      .gcm_beat_data         (gcm_beat_data),
      .gcm_beat_aad_mask     (gcm_beat_aad_mask),
      .gcm_beat_text_mask    (gcm_beat_text_mask),
      .gcm_beat_sop          (gcm_beat_sop),
      .gcm_beat_sop_byte     (gcm_beat_sop_byte),
      .gcm_disc_valid        (gcm_disc_valid),
      .gcm_disc              (gcm_disc),
      .gcm_out_beat_valid    (gcm_out_beat_valid),
      .gcm_out_beat_data     (gcm_out_beat_data),
      .gcm_out_beat_aad_mask (gcm_out_beat_aad_mask),
      .gcm_out_beat_text_mask(gcm_out_beat_text_mask),
      .gcm_out_beat_sop      (gcm_out_beat_sop),
      .gcm_out_beat_sop_byte (gcm_out_beat_sop_byte),
      .gcm_tag_valid         (gcm_tag_valid),
      .gcm_tag               (gcm_tag),
      .mq_p_valid            (mq_p_valid),
      .mq_p_ready            (mq_p_ready),
      .mq_p_func             (),
      .mq_p_addr             (mq_p_addr),
      .mq_p_len_dw           (),
      .mq_p_fbe              (),
      .mq_p_lbe              (),
      .mq_p_data             (),
      .mq_p_data_valid       (mq_p_data_valid),
      .mq_p_data_ready       (mq_p_data_ready),
      .mq_p_data_last        (),
      .mq_np_valid           (mq_np_valid),
      .mq_np_ready           (mq_np_ready),
      .mq_np_func            (),
      .mq_np_addr            (mq_np_addr),
      .mq_np_len_dw          (),
      .mq_np_fbe             (),
      .mq_np_lbe             (),
      .mq_np_reqid           (),
      .mq_np_tag             (),
      .mq_np_attr            (),
      .mq_np_tc              (),
      .mq_np_seq             (),
      .cb_wr_valid           (),
      .cb_wr_row             (),
      .cb_wr_data            (),
      .cb_wr2_valid          (),
      .cb_wr2_row            (),
      .cb_wr2_data           (),
      .cv_valid              (cv_valid),
      .cv_tag                (cv_tag),
      .cv_ok                 (cv_ok),
      .cv_fail               (),
      .cv_pseq               (),
      .cv_relaxed            ()
  );

  spk_gcm_free #(
      .DATA_W(DATA_W),
      .KEY_W (KEY_W)
  ) u_gcm (
      .clk               (clk),
      .rst               (rst || link_reset),
      .s_msg_valid       (gcm_msg_valid),
      .s_msg_ready       (gcm_msg_ready),
      .s_msg_key         (gcm_msg_key),
      .s_msg_iv          (gcm_msg_iv),
      .s_msg_aad_bytes   (gcm_msg_aad_bytes),
      .s_msg_text_bytes  (gcm_msg_text_bytes),
      .s_msg_decrypt     (gcm_msg_decrypt),
      .s_msg_late_discard(gcm_msg_late_discard),
      .s_msg_discard     (gcm_msg_discard),
      .s_beat_valid      (gcm_beat_valid),
      .s_beat_ready      (gcm_beat_ready),
      .s_beat_data       (gcm_beat_data),
      .s_beat_aad_mask   (gcm_beat_aad_mask),
      .s_beat_text_mask  (gcm_beat_text_mask),
      .s_beat_sop        (gcm_beat_sop),
      .s_beat_sop_byte   (gcm_beat_sop_byte),
      .s_disc_valid      (gcm_disc_valid),
      .s_disc            (gcm_disc),
      .m_beat_valid      (gcm_out_beat_valid),
      .m_beat_data       (gcm_out_beat_data),
      .m_beat_aad_mask   (gcm_out_beat_aad_mask),
      .m_beat_text_mask  (gcm_out_beat_text_mask),
      .m_beat_sop        (gcm_out_beat_sop),
      .m_beat_sop_byte   (gcm_out_beat_sop_byte),
      .m_tag_valid       (gcm_tag_valid),
      .m_tag             (gcm_tag),
      .m_tag_h           (),
      .free_msg_ready    (free_msg_ready),
      .free_beat_ready   (free_beat_ready),
      .free_text         (free_text),
      .free_tag          (free_tag),
      .free_tag_h        (free_tag_h),
      .free_tag_now      (free_tag_now)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Router
  // --------------------------------------------------------------------------
  // The router passes every parser beat on, in order, through two register
  // stages as the design's router does. Its decisions stay free inputs.
  localparam BEAT_W = DATA_W + 6 * SEG_N + SEG_N * `SPK_HDR_W;

  wire [BEAT_W-1:0] rxp_beat = {rxp_data, rxp_sop, rxp_eop, rxp_eop_ptr, rxp_hdr, rxp_bad};
  reg               stage_valid_reg;
  reg  [BEAT_W-1:0] stage_beat_reg;
  reg               out_valid_reg;
  reg  [BEAT_W-1:0] out_beat_reg;
  wire              out_free = !out_valid_reg || rtr_ready;
  wire              stage_free = !stage_valid_reg || out_free;

  assign rxp_ready = stage_free;
  assign rtr_valid = out_valid_reg;
  assign {rtr_data, rtr_sop, rtr_eop, rtr_eop_ptr, rtr_hdr, rtr_bad} = out_beat_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      stage_valid_reg <= 1'b0;
      out_valid_reg   <= 1'b0;
    end else begin
      if (out_free) out_valid_reg <= stage_valid_reg;
      if (stage_free) stage_valid_reg <= rxp_valid;
    end
    if (out_free) out_beat_reg <= stage_beat_reg;
    if (stage_free) stage_beat_reg <= rxp_beat;
  end

  // --------------------------------------------------------------------------
  // Parser framing
  // --------------------------------------------------------------------------
  // One segment per beat. Each TLP starts with its header record and spans
  // exactly the DWs its prefix, header, payload and tag need.
  wire [`SPK_HDR_W-1:0] hdr = rxp_hdr[0+:`SPK_HDR_W];
  wire pfx = hdr[`SPK_HDR_PFX];
  wire [9:0] len = hdr[`SPK_HDR_LEN];
  wire [          10:0] need = (pfx ? 11'd7 : 11'd0) + (hdr[`SPK_HDR_H4] ? 11'd4 : 11'd3) +
      (hdr[`SPK_HDR_DATA] ? {1'b0, len} : 11'd0);
  wire take = rxp_take;

  reg open_reg;
  reg [10:0] left_reg;
  wire [10:0] left = rxp_sop[0] ? need : left_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      open_reg <= 1'b0;
      left_reg <= 11'd0;
    end else if (take) begin
      open_reg <= !rxp_eop[0];
      left_reg <= left - 11'd8;
    end
  end

  always @* begin
    if (!rst && rxp_valid) begin
      assume (rxp_sop[0] == !open_reg);
      assume (rxp_eop[0] == (left <= 11'd8));
      if (rxp_eop[0]) assume ({8'd0, rxp_eop_ptr[2:0]} == left - 11'd1);
      if (rxp_sop[0]) begin
        assume (!hdr[`SPK_HDR_DATA] || ((len != 10'd0) && (len <= 10'd64)));
        assume (!hdr[`SPK_HDR_BAD] && !rxp_bad[0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Watched TLPs
  // --------------------------------------------------------------------------
  // At most one memory request ever carries BAR offset bit 15, and at most one
  // completion ever carries the watched tag, so each is followed by identity.
  wire is_req = (hdr[`SPK_HDR_KIND] == `SPK_KIND_MWR) || (hdr[`SPK_HDR_KIND] == `SPK_KIND_MRD);
  wire is_cpl = (hdr[`SPK_HDR_KIND] == `SPK_KIND_CPL) || (hdr[`SPK_HDR_KIND] == `SPK_KIND_CPLD);
  wire [63:0] addr64 = hdr[`SPK_HDR_ADDR];
  wire req_mark = is_req && addr64[15];
  wire cpl_mark = is_cpl && (hdr[`SPK_HDR_TAG] == {{(8 - TAG_W) {1'b0}}, watch_tag});
  reg req_seen_reg;
  reg cpl_seen_reg;
  reg [TAG_W-1:0] watch_tag_reg;

  always @(posedge clk) begin
    watch_tag_reg <= watch_tag;
    if (rst) begin
      req_seen_reg <= 1'b0;
      cpl_seen_reg <= 1'b0;
    end else if (take && rxp_sop[0]) begin
      req_seen_reg <= req_seen_reg || req_mark;
      cpl_seen_reg <= cpl_seen_reg || cpl_mark;
    end
  end

  always @* begin
    if (!init_reg) assume (watch_tag == watch_tag_reg);
    if (!rst && rxp_valid && rxp_sop[0]) begin
      assume (!(req_seen_reg && req_mark));
      assume (!(cpl_seen_reg && cpl_mark));
      assume (is_req || !addr64[15]);
      // the router delivers only completions whose tag is below TAG_N
      if (is_cpl) assume ((hdr[`SPK_HDR_TAG] >> TAG_W) == 8'd0);
    end
  end

  // --------------------------------------------------------------------------
  // Verdicts
  // --------------------------------------------------------------------------
  // The verdict of the watched TLP is taken where the engine compares the
  // GCM tag with the received one.
  localparam R_ADDR = 40;
  localparam R_TAG = 88;
  wire vd_go = u_rx.u_out.vd_go;
  wire vd_msg = u_rx.u_out.vd_msg;
  wire v_tag_ok = u_rx.u_out.v_tag_ok;
  wire [R_TAG+7:0] v_rec = u_rx.u_out.v_rec[R_TAG+7:0];
  wire vd_req = vd_go && v_rec[R_ADDR+15];
  wire vd_cpl = vd_go && (v_rec[R_TAG+:TAG_W] == watch_tag) && (u_rx.u_out.v_cls == 2'd3);
  wire tag_bad = vd_msg && !v_tag_ok;

  reg req_passed_reg;
  reg req_failed_reg;
  reg cpl_failed_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      req_passed_reg <= 1'b0;
      req_failed_reg <= 1'b0;
      cpl_failed_reg <= 1'b0;
    end else begin
      if (vd_req) begin
        req_passed_reg <= !tag_bad;
        req_failed_reg <= tag_bad;
      end
      if (vd_cpl && tag_bad) cpl_failed_reg <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------
  wire req_passed = (req_passed_reg && !req_failed_reg) || (vd_req && !tag_bad);

  always @* begin
    if (!rst && !link_reset) begin
      if (mq_p_valid && mq_p_addr[15]) assert (req_passed);
      if (mq_np_valid && mq_np_addr[15]) assert (req_passed);
      if (cv_valid && cv_ok && (cv_tag == watch_tag)) assert (!cpl_failed_reg);
      cover (vd_req && tag_bad);
      cover (vd_cpl && tag_bad);
      cover (mq_p_valid && mq_p_addr[15]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{mq_p_data_valid, v_rec};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
