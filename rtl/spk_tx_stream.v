// ============================================================================
// spk_tx_stream.v : transmit stream engine
// ============================================================================
`include "spk_defs.vh"

module spk_tx_stream #(
    parameter DATA_W    = `SPK_DATA_W,
    parameter SEG_N     = `SPK_SEG_N,
    parameter FUNC_N    = `SPK_FUNC_N,
    parameter FUNC_W    = `SPK_FUNC_W,
    parameter STREAM_N  = `SPK_STREAM_N,
    parameter STREAM_W  = `SPK_STREAM_W,
    parameter KEY_W     = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W     = `SPK_TAG_W,
    parameter CTR_W     = `SPK_CTR_W,
    // tag gap bound of the encrypting GCM
    parameter TAG_GAP   = (`SPK_LANES == 4) ? 4 : 6,
    parameter OUT_DEPTH = 32,
    parameter HDR_DEPTH = 16,
    parameter P_ROWS    = 32768 / DATA_W,
    parameter CPL_ROWS  = 16384 / DATA_W
) (
    input  wire                        clk,
    input  wire                        rst,
    // posted requests from the DMA unit
    input  wire                        dma_p_tx_valid,
    output wire                        dma_p_tx_ready,
    input  wire [          FUNC_W-1:0] dma_p_tx_func,
    input  wire [               127:0] dma_p_tx_hdr,
    input  wire                        dma_p_tx_h4,
    input  wire [                10:0] dma_p_tx_len_dw,
    input  wire [          DATA_W-1:0] dma_p_tx_data,
    input  wire                        dma_p_tx_data_valid,
    output wire                        dma_p_tx_data_ready,
    input  wire                        dma_p_tx_data_last,
    // interrupt writes and error messages
    input  wire                        mx_p_tx_valid,
    output wire                        mx_p_tx_ready,
    input  wire [          FUNC_W-1:0] mx_p_tx_func,
    input  wire [               127:0] mx_p_tx_hdr,
    input  wire                        mx_p_tx_h4,
    input  wire [                10:0] mx_p_tx_len_dw,
    input  wire [          DATA_W-1:0] mx_p_tx_data,
    input  wire                        mx_p_tx_data_valid,
    output wire                        mx_p_tx_data_ready,
    input  wire                        mx_p_tx_data_last,
    // read requests from the DMA unit
    input  wire                        dma_np_tx_valid,
    output wire                        dma_np_tx_ready,
    input  wire [          FUNC_W-1:0] dma_np_tx_func,
    input  wire [               127:0] dma_np_tx_hdr,
    input  wire                        dma_np_tx_h4,
    // Read requests and router completions carry no payload, so their
    // lengths are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                10:0] dma_np_tx_len_dw,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        dma_np_tx_tag_report,
    // configuration completions
    input  wire                        cfg_cpl_tx_valid,
    output wire                        cfg_cpl_tx_ready,
    input  wire [          FUNC_W-1:0] cfg_cpl_tx_func,
    input  wire [               127:0] cfg_cpl_tx_hdr,
    input  wire                        cfg_cpl_tx_h4,
    input  wire [                10:0] cfg_cpl_tx_len_dw,
    input  wire [          DATA_W-1:0] cfg_cpl_tx_data,
    input  wire                        cfg_cpl_tx_data_valid,
    output wire                        cfg_cpl_tx_data_ready,
    input  wire                        cfg_cpl_tx_data_last,
    // router completions, no payload
    input  wire                        rtr_cpl_tx_valid,
    output wire                        rtr_cpl_tx_ready,
    input  wire [          FUNC_W-1:0] rtr_cpl_tx_func,
    input  wire [               127:0] rtr_cpl_tx_hdr,
    input  wire                        rtr_cpl_tx_h4,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                10:0] rtr_cpl_tx_len_dw,
    /* verilator lint_on UNUSEDSIGNAL */
    // MMIO read completions
    input  wire                        mmio_cpl_tx_valid,
    output wire                        mmio_cpl_tx_ready,
    input  wire [          FUNC_W-1:0] mmio_cpl_tx_func,
    input  wire [               127:0] mmio_cpl_tx_hdr,
    input  wire                        mmio_cpl_tx_h4,
    input  wire [                10:0] mmio_cpl_tx_len_dw,
    input  wire [          DATA_W-1:0] mmio_cpl_tx_data,
    input  wire                        mmio_cpl_tx_data_valid,
    output wire                        mmio_cpl_tx_data_ready,
    input  wire                        mmio_cpl_tx_data_last,
    // MSI-X table and PBA read completions
    input  wire                        mx_cpl_tx_valid,
    output wire                        mx_cpl_tx_ready,
    input  wire [          FUNC_W-1:0] mx_cpl_tx_func,
    input  wire [               127:0] mx_cpl_tx_hdr,
    input  wire                        mx_cpl_tx_h4,
    input  wire [                10:0] mx_cpl_tx_len_dw,
    input  wire [          DATA_W-1:0] mx_cpl_tx_data,
    input  wire                        mx_cpl_tx_data_valid,
    output wire                        mx_cpl_tx_data_ready,
    input  wire                        mx_cpl_tx_data_last,
    // interface and stream state
    input  wire [          FUNC_N-1:0] if_bound,
    input  wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input  wire [          FUNC_N-1:0] if_fence,
    input  wire [        STREAM_N-1:0] stream_active,
    input  wire [        STREAM_N-1:0] stream_failed,
    input  wire [        STREAM_N-1:0] stream_tx_set,
    // key store
    input  wire [      (1<<KEY_W)-1:0] tx_key_valid,
    output wire                        tx_key_hold_valid,
    output wire [           KEY_W-1:0] tx_key_hold_key,
    input  wire                        tx_ctr_set_valid,
    input  wire [           KEY_W-1:0] tx_ctr_set_key,
    input  wire [           CTR_W-1:0] tx_ctr_set_value,
    // transmit credit limits
    input  wire [                 7:0] tx_fc_ph_limit,
    input  wire [                 7:0] tx_fc_nph_limit,
    input  wire [                 7:0] tx_fc_cplh_limit,
    input  wire [                11:0] tx_fc_pd_limit,
    input  wire [                11:0] tx_fc_npd_limit,
    input  wire [                11:0] tx_fc_cpld_limit,
    input  wire [                 5:0] tx_fc_inf,
    // transmit TLP stream
    output wire [          DATA_W-1:0] m_tx_data,
    output wire                        m_tx_valid,
    input  wire                        m_tx_ready,
    output wire [           SEG_N-1:0] m_tx_sop,
    output wire [           SEG_N-1:0] m_tx_eop,
    output wire [         3*SEG_N-1:0] m_tx_eop_ptr,
    // transmit GCM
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
    input  wire                        gcm_out_beat_valid,
    input  wire [          DATA_W-1:0] gcm_out_beat_data,
    input  wire                        gcm_tag_valid,
    input  wire [               127:0] gcm_tag,
    input  wire [               127:0] gcm_tag_h,
    // stream failure
    output wire                        tx_sfail_valid,
    output wire [        STREAM_W-1:0] tx_sfail_stream,
    output wire [    `SPK_SFAIL_W-1:0] tx_sfail_cause,
    // read tags never sent
    output reg                         txr_tag_drop_valid,
    output reg  [           TAG_W-1:0] txr_tag_drop_tag,
    // quiescence
    output wire [          FUNC_N-1:0] txq_busy
);

  localparam SEQ_W = 16;
  localparam DESC_W = 265 + FUNC_W + TAG_W;
  localparam DESC_DEPTH = 8;
  localparam SIDE_W = SEG_N * (19 + 2 * FUNC_W + TAG_W) + (DATA_W / 32) * 3 + 1;
  localparam CHK_W = SEG_N * (4 + FUNC_W);

  // --------------------------------------------------------------------------
  // Queues and arbitration
  // --------------------------------------------------------------------------
  // Spare FIFO counts and signals that only the bound checker observes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(DESC_DEPTH):0] desc_count;
  wire [           CHK_W-1:0] out_check;
  wire                        tag_missing;
  wire [                 2:0] repq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                        p_acc_valid;
  wire [          FUNC_W-1:0] p_acc_func;
  wire                        np_acc_valid;
  wire [          FUNC_W-1:0] np_acc_func;
  wire                        cpl_acc_valid;
  wire [          FUNC_W-1:0] cpl_acc_func;
  wire                        cpl_acc_cfg;
  wire                        take_valid;
  wire                        take_ready;
  wire [                 1:0] take_class;
  wire [          FUNC_W-1:0] take_func;
  wire [               127:0] take_hdr;
  wire                        take_h4;
  wire [                 6:0] take_len;
  wire                        take_tag_report;
  wire                        take_bound;
  wire [        STREAM_W-1:0] take_stream;
  wire                        take_cfg;
  wire                        ret_valid;
  wire [                 1:0] drop_ph;
  wire [                 5:0] drop_pd;
  wire [                 1:0] drop_nph;
  wire                        ret_hdr;
  wire [                 1:0] ret_class;
  wire [                 6:0] ret_len;
  wire                        p_cmd_valid;
  wire                        p_cmd_ready;
  wire                        cpl_cmd_valid;
  wire                        cpl_cmd_ready;
  wire                        cmd_skip;
  wire [                 3:0] cmd_rows;
  wire                        p_row_valid;
  wire                        p_row_ready;
  wire [          DATA_W-1:0] p_row_data;
  wire                        cpl_row_valid;
  wire                        cpl_row_ready;
  wire [          DATA_W-1:0] cpl_row_data;

  spk_tx_queues #(
      .DATA_W   (DATA_W),
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .STREAM_W (STREAM_W),
      .HDR_DEPTH(HDR_DEPTH),
      .P_ROWS   (P_ROWS),
      .CPL_ROWS (CPL_ROWS),
      .SEQ_W    (SEQ_W)
  ) u_queues (
      .clk                   (clk),
      .rst                   (rst),
      .dma_p_tx_valid        (dma_p_tx_valid),
      .dma_p_tx_ready        (dma_p_tx_ready),
      .dma_p_tx_func         (dma_p_tx_func),
      .dma_p_tx_hdr          (dma_p_tx_hdr),
      .dma_p_tx_h4           (dma_p_tx_h4),
      .dma_p_tx_len_dw       (dma_p_tx_len_dw),
      .dma_p_tx_data         (dma_p_tx_data),
      .dma_p_tx_data_valid   (dma_p_tx_data_valid),
      .dma_p_tx_data_ready   (dma_p_tx_data_ready),
      .dma_p_tx_data_last    (dma_p_tx_data_last),
      .mx_p_tx_valid         (mx_p_tx_valid),
      .mx_p_tx_ready         (mx_p_tx_ready),
      .mx_p_tx_func          (mx_p_tx_func),
      .mx_p_tx_hdr           (mx_p_tx_hdr),
      .mx_p_tx_h4            (mx_p_tx_h4),
      .mx_p_tx_len_dw        (mx_p_tx_len_dw),
      .mx_p_tx_data          (mx_p_tx_data),
      .mx_p_tx_data_valid    (mx_p_tx_data_valid),
      .mx_p_tx_data_ready    (mx_p_tx_data_ready),
      .mx_p_tx_data_last     (mx_p_tx_data_last),
      .dma_np_tx_valid       (dma_np_tx_valid),
      .dma_np_tx_ready       (dma_np_tx_ready),
      .dma_np_tx_func        (dma_np_tx_func),
      .dma_np_tx_hdr         (dma_np_tx_hdr),
      .dma_np_tx_h4          (dma_np_tx_h4),
      .dma_np_tx_tag_report  (dma_np_tx_tag_report),
      .cfg_cpl_tx_valid      (cfg_cpl_tx_valid),
      .cfg_cpl_tx_ready      (cfg_cpl_tx_ready),
      .cfg_cpl_tx_func       (cfg_cpl_tx_func),
      .cfg_cpl_tx_hdr        (cfg_cpl_tx_hdr),
      .cfg_cpl_tx_h4         (cfg_cpl_tx_h4),
      .cfg_cpl_tx_len_dw     (cfg_cpl_tx_len_dw),
      .cfg_cpl_tx_data       (cfg_cpl_tx_data),
      .cfg_cpl_tx_data_valid (cfg_cpl_tx_data_valid),
      .cfg_cpl_tx_data_ready (cfg_cpl_tx_data_ready),
      .cfg_cpl_tx_data_last  (cfg_cpl_tx_data_last),
      .rtr_cpl_tx_valid      (rtr_cpl_tx_valid),
      .rtr_cpl_tx_ready      (rtr_cpl_tx_ready),
      .rtr_cpl_tx_func       (rtr_cpl_tx_func),
      .rtr_cpl_tx_hdr        (rtr_cpl_tx_hdr),
      .rtr_cpl_tx_h4         (rtr_cpl_tx_h4),
      .mmio_cpl_tx_valid     (mmio_cpl_tx_valid),
      .mmio_cpl_tx_ready     (mmio_cpl_tx_ready),
      .mmio_cpl_tx_func      (mmio_cpl_tx_func),
      .mmio_cpl_tx_hdr       (mmio_cpl_tx_hdr),
      .mmio_cpl_tx_h4        (mmio_cpl_tx_h4),
      .mmio_cpl_tx_len_dw    (mmio_cpl_tx_len_dw),
      .mmio_cpl_tx_data      (mmio_cpl_tx_data),
      .mmio_cpl_tx_data_valid(mmio_cpl_tx_data_valid),
      .mmio_cpl_tx_data_ready(mmio_cpl_tx_data_ready),
      .mmio_cpl_tx_data_last (mmio_cpl_tx_data_last),
      .mx_cpl_tx_valid       (mx_cpl_tx_valid),
      .mx_cpl_tx_ready       (mx_cpl_tx_ready),
      .mx_cpl_tx_func        (mx_cpl_tx_func),
      .mx_cpl_tx_hdr         (mx_cpl_tx_hdr),
      .mx_cpl_tx_h4          (mx_cpl_tx_h4),
      .mx_cpl_tx_len_dw      (mx_cpl_tx_len_dw),
      .mx_cpl_tx_data        (mx_cpl_tx_data),
      .mx_cpl_tx_data_valid  (mx_cpl_tx_data_valid),
      .mx_cpl_tx_data_ready  (mx_cpl_tx_data_ready),
      .mx_cpl_tx_data_last   (mx_cpl_tx_data_last),
      .if_bound              (if_bound),
      .if_stream             (if_stream),
      .tx_fc_ph_limit        (tx_fc_ph_limit),
      .tx_fc_nph_limit       (tx_fc_nph_limit),
      .tx_fc_cplh_limit      (tx_fc_cplh_limit),
      .tx_fc_pd_limit        (tx_fc_pd_limit),
      .tx_fc_npd_limit       (tx_fc_npd_limit),
      .tx_fc_cpld_limit      (tx_fc_cpld_limit),
      .tx_fc_inf             (tx_fc_inf),
      .p_acc_valid           (p_acc_valid),
      .p_acc_func            (p_acc_func),
      .np_acc_valid          (np_acc_valid),
      .np_acc_func           (np_acc_func),
      .cpl_acc_valid         (cpl_acc_valid),
      .cpl_acc_func          (cpl_acc_func),
      .cpl_acc_cfg           (cpl_acc_cfg),
      .take_valid            (take_valid),
      .take_ready            (take_ready),
      .take_class            (take_class),
      .take_func             (take_func),
      .take_hdr              (take_hdr),
      .take_h4               (take_h4),
      .take_len              (take_len),
      .take_tag_report       (take_tag_report),
      .take_bound            (take_bound),
      .take_stream           (take_stream),
      .take_cfg              (take_cfg),
      .ret_valid             (ret_valid),
      .ret_hdr               (ret_hdr),
      .ret_class             (ret_class),
      .ret_len               (ret_len),
      .drop_ph               (drop_ph),
      .drop_pd               (drop_pd),
      .drop_nph              (drop_nph),
      .p_cmd_valid           (p_cmd_valid),
      .p_cmd_ready           (p_cmd_ready),
      .cpl_cmd_valid         (cpl_cmd_valid),
      .cpl_cmd_ready         (cpl_cmd_ready),
      .cmd_skip              (cmd_skip),
      .cmd_rows              (cmd_rows),
      .p_row_valid           (p_row_valid),
      .p_row_ready           (p_row_ready),
      .p_row_data            (p_row_data),
      .cpl_row_valid         (cpl_row_valid),
      .cpl_row_ready         (cpl_row_ready),
      .cpl_row_data          (cpl_row_data)
  );

  // --------------------------------------------------------------------------
  // Stream stage
  // --------------------------------------------------------------------------
  wire              desc_in_valid;
  wire              desc_in_ready;
  wire [DESC_W-1:0] desc_in_data;
  wire              drop_valid;
  wire [FUNC_W-1:0] drop_func;
  wire              drop_cfg;
  wire              rep_room;
  wire              stage_rep_valid;
  wire [ TAG_W-1:0] stage_rep_tag;

  // Discards are decided at the transmit port and the tag corrected there, so
  // the GCM computes every tag as for a normal TLP. The request flag of the
  // stage goes to the bound checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire              stage_request;
  /* verilator lint_on UNUSEDSIGNAL */

  assign gcm_msg_late_discard = 1'b0;

  spk_tx_stage #(
      .DATA_W  (DATA_W),
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .TAG_W   (TAG_W),
      .CTR_W   (CTR_W),
      .DESC_W  (DESC_W)
  ) u_stage (
      .clk                 (clk),
      .rst                 (rst),
      .take_valid          (take_valid),
      .take_ready          (take_ready),
      .take_class          (take_class),
      .take_func           (take_func),
      .take_hdr            (take_hdr),
      .take_h4             (take_h4),
      .take_len            (take_len),
      .take_tag_report     (take_tag_report),
      .take_bound          (take_bound),
      .take_stream         (take_stream),
      .take_cfg            (take_cfg),
      .if_bound            (if_bound),
      .if_stream           (if_stream),
      .if_fence            (if_fence),
      .stream_active       (stream_active),
      .stream_failed       (stream_failed),
      .stream_tx_set       (stream_tx_set),
      .tx_key_valid        (tx_key_valid),
      .tx_ctr_set_valid    (tx_ctr_set_valid),
      .tx_ctr_set_key      (tx_ctr_set_key),
      .tx_ctr_set_value    (tx_ctr_set_value),
      .gcm_msg_valid       (gcm_msg_valid),
      .gcm_msg_ready       (gcm_msg_ready),
      .gcm_msg_key         (gcm_msg_key),
      .gcm_msg_iv          (gcm_msg_iv),
      .gcm_msg_aad_bytes   (gcm_msg_aad_bytes),
      .gcm_msg_text_bytes  (gcm_msg_text_bytes),
      .gcm_msg_decrypt     (gcm_msg_decrypt),
      .gcm_msg_late_discard(stage_request),
      .gcm_msg_discard     (gcm_msg_discard),
      .key_hold_valid      (tx_key_hold_valid),
      .key_hold_key        (tx_key_hold_key),
      .desc_valid          (desc_in_valid),
      .desc_ready          (desc_in_ready),
      .desc_data           (desc_in_data),
      .p_cmd_valid         (p_cmd_valid),
      .p_cmd_ready         (p_cmd_ready),
      .cpl_cmd_valid       (cpl_cmd_valid),
      .cpl_cmd_ready       (cpl_cmd_ready),
      .cmd_skip            (cmd_skip),
      .cmd_rows            (cmd_rows),
      .drop_valid          (drop_valid),
      .drop_func           (drop_func),
      .drop_cfg            (drop_cfg),
      .ret_valid           (ret_valid),
      .ret_hdr             (ret_hdr),
      .ret_class           (ret_class),
      .ret_len             (ret_len),
      .rep_room            (rep_room),
      .rep_valid           (stage_rep_valid),
      .rep_tag             (stage_rep_tag),
      .tx_sfail_valid      (tx_sfail_valid),
      .tx_sfail_stream     (tx_sfail_stream),
      .tx_sfail_cause      (tx_sfail_cause)
  );

  // --------------------------------------------------------------------------
  // Descriptor queue and packer
  // --------------------------------------------------------------------------
  wire              desc_valid;
  wire              desc_ready;
  wire [DESC_W-1:0] desc_data;
  wire              desc_next_valid;
  wire              desc_next_ready;
  wire [DESC_W-1:0] desc_next_data;
  wire              side_valid;
  wire [SIDE_W-1:0] side_data;
  wire              slot_free;

  spk_tx_desc_queue #(
      .DESC_W    (DESC_W),
      .DESC_DEPTH(DESC_DEPTH)
  ) u_desc_queue (
      .clk            (clk),
      .rst            (rst),
      .desc_in_valid  (desc_in_valid),
      .desc_in_ready  (desc_in_ready),
      .desc_in_data   (desc_in_data),
      .desc_valid     (desc_valid),
      .desc_ready     (desc_ready),
      .desc_data      (desc_data),
      .desc_next_valid(desc_next_valid),
      .desc_next_ready(desc_next_ready),
      .desc_next_data (desc_next_data),
      .desc_count     (desc_count)
  );

  spk_tx_packer #(
      .DATA_W   (DATA_W),
      .SEG_N    (SEG_N),
      .FUNC_W   (FUNC_W),
      .TAG_W    (TAG_W),
      .DESC_W   (DESC_W),
      .OUT_DEPTH(OUT_DEPTH),
      .SIDE_W   (SIDE_W)
  ) u_packer (
      .clk               (clk),
      .rst               (rst),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc_data         (desc_data),
      .desc_next_valid   (desc_next_valid),
      .desc_next_ready   (desc_next_ready),
      .desc_next_data    (desc_next_data),
      .p_row_valid       (p_row_valid),
      .p_row_ready       (p_row_ready),
      .p_row_data        (p_row_data),
      .cpl_row_valid     (cpl_row_valid),
      .cpl_row_ready     (cpl_row_ready),
      .cpl_row_data      (cpl_row_data),
      .slot_free         (slot_free),
      .gcm_beat_valid    (gcm_beat_valid),
      .gcm_beat_ready    (gcm_beat_ready),
      .gcm_beat_data     (gcm_beat_data),
      .gcm_beat_aad_mask (gcm_beat_aad_mask),
      .gcm_beat_text_mask(gcm_beat_text_mask),
      .gcm_beat_sop      (gcm_beat_sop),
      .gcm_beat_sop_byte (gcm_beat_sop_byte),
      .side_valid        (side_valid),
      .side_data         (side_data)
  );

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  wire                    out_rep_valid;
  wire [       TAG_W-1:0] out_rep_tag;
  wire [       SEG_N-1:0] exit_valid;
  wire [SEG_N*FUNC_W-1:0] exit_func;
  wire [       SEG_N-1:0] exit_cfg;

  spk_tx_output #(
      .DATA_W   (DATA_W),
      .SEG_N    (SEG_N),
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .TAG_W    (TAG_W),
      .OUT_DEPTH(OUT_DEPTH),
      .TAG_GAP  (TAG_GAP),
      .SIDE_W   (SIDE_W),
      .CHK_W    (CHK_W)
  ) u_output (
      .clk               (clk),
      .rst               (rst),
      .if_fence          (if_fence),
      .side_valid        (side_valid),
      .side_data         (side_data),
      .gcm_out_beat_valid(gcm_out_beat_valid),
      .gcm_out_beat_data (gcm_out_beat_data),
      .gcm_tag_valid     (gcm_tag_valid),
      .gcm_tag           (gcm_tag),
      .gcm_tag_h         (gcm_tag_h),
      .rep_valid         (out_rep_valid),
      .rep_tag           (out_rep_tag),
      .drop_ph           (drop_ph),
      .drop_pd           (drop_pd),
      .drop_nph          (drop_nph),
      .m_tx_data         (m_tx_data),
      .m_tx_valid        (m_tx_valid),
      .m_tx_ready        (m_tx_ready),
      .m_tx_sop          (m_tx_sop),
      .m_tx_eop          (m_tx_eop),
      .m_tx_eop_ptr      (m_tx_eop_ptr),
      .slot_free         (slot_free),
      .exit_valid        (exit_valid),
      .exit_func         (exit_func),
      .exit_cfg          (exit_cfg),
      .out_check         (out_check),
      .tag_missing       (tag_missing)
  );

  // --------------------------------------------------------------------------
  // Read tag report
  // --------------------------------------------------------------------------
  // Discards decided at the transmit port cannot wait, so drops from the stream
  // stage queue behind them and stall that stage when the queue is full.
  wire             repq_valid;
  wire [TAG_W-1:0] repq_tag;
  wire             repq_s_ready;

  spk_tx_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(4)
  ) u_rep_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(stage_rep_valid),
      .s_ready(repq_s_ready),
      .s_data (stage_rep_tag),
      .m_valid(repq_valid),
      .m_ready(!out_rep_valid),
      .m_data (repq_tag),
      .count  (repq_count)
  );

  assign rep_room = repq_s_ready;

  always @(posedge clk) begin
    if (rst) begin
      txr_tag_drop_valid <= 1'b0;
    end else begin
      txr_tag_drop_valid <= out_rep_valid || repq_valid;
    end
  end

  always @(posedge clk) begin
    txr_tag_drop_tag <= out_rep_valid ? out_rep_tag : repq_tag;
  end

  // --------------------------------------------------------------------------
  // Busy per function
  // --------------------------------------------------------------------------
  spk_tx_busy #(
      .SEG_N (SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W)
  ) u_busy (
      .clk          (clk),
      .rst          (rst),
      .p_acc_valid  (p_acc_valid),
      .p_acc_func   (p_acc_func),
      .np_acc_valid (np_acc_valid),
      .np_acc_func  (np_acc_func),
      .cpl_acc_valid(cpl_acc_valid),
      .cpl_acc_func (cpl_acc_func),
      .cpl_acc_cfg  (cpl_acc_cfg),
      .drop_valid   (drop_valid),
      .drop_func    (drop_func),
      .drop_cfg     (drop_cfg),
      .exit_valid   (exit_valid),
      .exit_func    (exit_func),
      .exit_cfg     (exit_cfg),
      .txq_busy     (txq_busy)
  );

endmodule
