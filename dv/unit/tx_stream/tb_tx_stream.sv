// ============================================================================
// tb_tx_stream.sv : transmit stream engine unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_tx_stream;

  localparam DATA_W = `SPK_DATA_W;
  localparam SEG_N = `SPK_SEG_N;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam KEY_W = `SPK_KEY_W(`SPK_STREAM_W);
  localparam KEY_N = 1 << KEY_W;
  localparam TAG_W = `SPK_TAG_W;
  localparam CTR_W = `SPK_CTR_W;
  localparam NDW = DATA_W / 32;
  localparam NB = DATA_W / 8;
  localparam SB_W = $clog2(NB);
  localparam SRC_N = 7;
  localparam TAG_GAP = 4;

  // sources
  localparam SRC_P = 0;
  localparam SRC_NP = 1;
  localparam SRC_CFG = 2;
  localparam SRC_RTR = 3;
  localparam SRC_MMIO = 4;
  localparam SRC_MXP = 5;
  localparam SRC_MXC = 6;

  // --------------------------------------------------------------------------
  // Clock, reset, cycle count
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  longint cyc = 0;
  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  string test_name;
  int seed;
  int log_fd;
  int errors = 0;
  int ks_lat = 15;
  int beat_lat = 2;
  int gcm_ctx = 4;
  int gcm_stall = 0;

  task automatic fail(input string text);
    errors++;
    $display("ERROR %0d: %s", cyc, text);
    $fdisplay(log_fd, "TBERR %0d %s", cyc, text);
  endtask

  // --------------------------------------------------------------------------
  // Cycle limit of the case
  // --------------------------------------------------------------------------
  // A case that keeps the output busy without ever finishing escapes the
  // progress watchdog of the monitor, so +max_cycles bounds the whole case.
  longint max_cycles = 0;
  initial void'($value$plusargs("max_cycles=%d", max_cycles));

  always @(posedge clk) begin
    if (max_cycles > 0 && cyc == max_cycles) begin
      fail($sformatf("watchdog: case still running after %0d cycles", max_cycles));
      $fdisplay(log_fd, "END %0d %0d", cyc, errors);
      $fclose(log_fd);
      $fatal(1, "watchdog");
    end
  end

  // --------------------------------------------------------------------------
  // DUT signals
  // --------------------------------------------------------------------------
  reg [SRC_N-1:0] src_valid;
  wire [SRC_N-1:0] src_ready;
  reg [FUNC_W-1:0] src_func[SRC_N];
  reg [127:0] src_hdr[SRC_N];
  reg [SRC_N-1:0] src_h4;
  reg [10:0] src_len[SRC_N];
  reg [SRC_N-1:0] src_trep;
  reg [DATA_W-1:0] src_data[SRC_N];
  reg [SRC_N-1:0] src_dvalid;
  wire [SRC_N-1:0] src_dready;
  reg [SRC_N-1:0] src_dlast;

  reg [FUNC_N-1:0] if_bound;
  reg [FUNC_N*STREAM_W-1:0] if_stream;
  reg [FUNC_N-1:0] if_fence;
  reg [STREAM_N-1:0] stream_active;
  reg [STREAM_N-1:0] stream_failed;
  reg [STREAM_N-1:0] stream_tx_set;
  reg [KEY_N-1:0] tx_key_valid;
  reg tx_ctr_set_valid;
  reg [KEY_W-1:0] tx_ctr_set_key;
  reg [CTR_W-1:0] tx_ctr_set_value;
  reg [7:0] ph_limit, nph_limit, cplh_limit;
  reg [11:0] pd_limit, npd_limit, cpld_limit;
  reg [5:0] fc_inf;

  wire [DATA_W-1:0] m_tx_data;
  wire m_tx_valid;
  reg m_tx_ready;
  wire [SEG_N-1:0] m_tx_sop;
  wire [SEG_N-1:0] m_tx_eop;
  wire [3*SEG_N-1:0] m_tx_eop_ptr;

  wire gcm_msg_valid;
  reg gcm_msg_ready;
  wire [KEY_W-1:0] gcm_msg_key;
  wire [95:0] gcm_msg_iv;
  wire [5:0] gcm_msg_aad_bytes;
  wire [12:0] gcm_msg_text_bytes;
  wire gcm_msg_decrypt;
  wire gcm_msg_late_discard;
  wire gcm_msg_discard;
  wire gcm_beat_valid;
  reg gcm_beat_ready;
  wire [DATA_W-1:0] gcm_beat_data;
  wire [NB-1:0] gcm_beat_aad_mask;
  wire [NB-1:0] gcm_beat_text_mask;
  wire gcm_beat_sop;
  wire [SB_W-1:0] gcm_beat_sop_byte;
  reg gcm_out_beat_valid;
  reg [DATA_W-1:0] gcm_out_beat_data;
  reg gcm_tag_valid;
  reg [127:0] gcm_tag;
  reg [127:0] gcm_tag_h;

  wire tx_sfail_valid;
  wire [STREAM_W-1:0] tx_sfail_stream;
  wire [`SPK_SFAIL_W-1:0] tx_sfail_cause;
  wire txr_tag_drop_valid;
  wire [TAG_W-1:0] txr_tag_drop_tag;
  wire [FUNC_N-1:0] txq_busy;
  wire tx_key_hold_valid;
  wire [KEY_W-1:0] tx_key_hold_key;
  wire rtr_data_ready_none = 1'b0;
  wire np_data_ready_none = 1'b0;

  assign src_dready[SRC_NP]  = np_data_ready_none;
  assign src_dready[SRC_RTR] = rtr_data_ready_none;

  spk_tx_stream #(
      .TAG_GAP(TAG_GAP)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .dma_p_tx_valid        (src_valid[SRC_P]),
      .dma_p_tx_ready        (src_ready[SRC_P]),
      .dma_p_tx_func         (src_func[SRC_P]),
      .dma_p_tx_hdr          (src_hdr[SRC_P]),
      .dma_p_tx_h4           (src_h4[SRC_P]),
      .dma_p_tx_len_dw       (src_len[SRC_P]),
      .dma_p_tx_data         (src_data[SRC_P]),
      .dma_p_tx_data_valid   (src_dvalid[SRC_P]),
      .dma_p_tx_data_ready   (src_dready[SRC_P]),
      .dma_p_tx_data_last    (src_dlast[SRC_P]),
      .mx_p_tx_valid         (src_valid[SRC_MXP]),
      .mx_p_tx_ready         (src_ready[SRC_MXP]),
      .mx_p_tx_func          (src_func[SRC_MXP]),
      .mx_p_tx_hdr           (src_hdr[SRC_MXP]),
      .mx_p_tx_h4            (src_h4[SRC_MXP]),
      .mx_p_tx_len_dw        (src_len[SRC_MXP]),
      .mx_p_tx_data          (src_data[SRC_MXP]),
      .mx_p_tx_data_valid    (src_dvalid[SRC_MXP]),
      .mx_p_tx_data_ready    (src_dready[SRC_MXP]),
      .mx_p_tx_data_last     (src_dlast[SRC_MXP]),
      .dma_np_tx_valid       (src_valid[SRC_NP]),
      .dma_np_tx_ready       (src_ready[SRC_NP]),
      .dma_np_tx_func        (src_func[SRC_NP]),
      .dma_np_tx_hdr         (src_hdr[SRC_NP]),
      .dma_np_tx_h4          (src_h4[SRC_NP]),
      .dma_np_tx_len_dw      (src_len[SRC_NP]),
      .dma_np_tx_tag_report  (src_trep[SRC_NP]),
      .cfg_cpl_tx_valid      (src_valid[SRC_CFG]),
      .cfg_cpl_tx_ready      (src_ready[SRC_CFG]),
      .cfg_cpl_tx_func       (src_func[SRC_CFG]),
      .cfg_cpl_tx_hdr        (src_hdr[SRC_CFG]),
      .cfg_cpl_tx_h4         (src_h4[SRC_CFG]),
      .cfg_cpl_tx_len_dw     (src_len[SRC_CFG]),
      .cfg_cpl_tx_data       (src_data[SRC_CFG]),
      .cfg_cpl_tx_data_valid (src_dvalid[SRC_CFG]),
      .cfg_cpl_tx_data_ready (src_dready[SRC_CFG]),
      .cfg_cpl_tx_data_last  (src_dlast[SRC_CFG]),
      .rtr_cpl_tx_valid      (src_valid[SRC_RTR]),
      .rtr_cpl_tx_ready      (src_ready[SRC_RTR]),
      .rtr_cpl_tx_func       (src_func[SRC_RTR]),
      .rtr_cpl_tx_hdr        (src_hdr[SRC_RTR]),
      .rtr_cpl_tx_h4         (src_h4[SRC_RTR]),
      .rtr_cpl_tx_len_dw     (src_len[SRC_RTR]),
      .mmio_cpl_tx_valid     (src_valid[SRC_MMIO]),
      .mmio_cpl_tx_ready     (src_ready[SRC_MMIO]),
      .mmio_cpl_tx_func      (src_func[SRC_MMIO]),
      .mmio_cpl_tx_hdr       (src_hdr[SRC_MMIO]),
      .mmio_cpl_tx_h4        (src_h4[SRC_MMIO]),
      .mmio_cpl_tx_len_dw    (src_len[SRC_MMIO]),
      .mmio_cpl_tx_data      (src_data[SRC_MMIO]),
      .mmio_cpl_tx_data_valid(src_dvalid[SRC_MMIO]),
      .mmio_cpl_tx_data_ready(src_dready[SRC_MMIO]),
      .mmio_cpl_tx_data_last (src_dlast[SRC_MMIO]),
      .mx_cpl_tx_valid       (src_valid[SRC_MXC]),
      .mx_cpl_tx_ready       (src_ready[SRC_MXC]),
      .mx_cpl_tx_func        (src_func[SRC_MXC]),
      .mx_cpl_tx_hdr         (src_hdr[SRC_MXC]),
      .mx_cpl_tx_h4          (src_h4[SRC_MXC]),
      .mx_cpl_tx_len_dw      (src_len[SRC_MXC]),
      .mx_cpl_tx_data        (src_data[SRC_MXC]),
      .mx_cpl_tx_data_valid  (src_dvalid[SRC_MXC]),
      .mx_cpl_tx_data_ready  (src_dready[SRC_MXC]),
      .mx_cpl_tx_data_last   (src_dlast[SRC_MXC]),
      .if_bound              (if_bound),
      .if_stream             (if_stream),
      .if_fence              (if_fence),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .stream_tx_set         (stream_tx_set),
      .tx_key_valid          (tx_key_valid),
      .tx_key_hold_valid     (tx_key_hold_valid),
      .tx_key_hold_key       (tx_key_hold_key),
      .tx_ctr_set_valid      (tx_ctr_set_valid),
      .tx_ctr_set_key        (tx_ctr_set_key),
      .tx_ctr_set_value      (tx_ctr_set_value),
      .tx_fc_ph_limit        (ph_limit),
      .tx_fc_nph_limit       (nph_limit),
      .tx_fc_cplh_limit      (cplh_limit),
      .tx_fc_pd_limit        (pd_limit),
      .tx_fc_npd_limit       (npd_limit),
      .tx_fc_cpld_limit      (cpld_limit),
      .tx_fc_inf             (fc_inf),
      .m_tx_data             (m_tx_data),
      .m_tx_valid            (m_tx_valid),
      .m_tx_ready            (m_tx_ready),
      .m_tx_sop              (m_tx_sop),
      .m_tx_eop              (m_tx_eop),
      .m_tx_eop_ptr          (m_tx_eop_ptr),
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
      .gcm_out_beat_valid    (gcm_out_beat_valid),
      .gcm_out_beat_data     (gcm_out_beat_data),
      .gcm_tag_valid         (gcm_tag_valid),
      .gcm_tag               (gcm_tag),
      .gcm_tag_h             (gcm_tag_h),
      .tx_sfail_valid        (tx_sfail_valid),
      .tx_sfail_stream       (tx_sfail_stream),
      .tx_sfail_cause        (tx_sfail_cause),
      .txr_tag_drop_valid    (txr_tag_drop_valid),
      .txr_tag_drop_tag      (txr_tag_drop_tag),
      .txq_busy              (txq_busy)
  );

  `include "tb_gcm_model.svh"
  `include "tb_sources.svh"
  `include "tb_monitor.svh"
  `include "tb_scenarios.svh"

endmodule
