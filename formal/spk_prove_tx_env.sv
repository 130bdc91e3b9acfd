// ============================================================================
// spk_prove_tx_env.sv : transmit stream engine in a free environment
// ============================================================================
`include "spk_defs.vh"

module spk_prove_tx_env #(
    parameter DATA_W    = `SPK_DATA_W,
    parameter SEG_N     = `SPK_SEG_N,
    parameter FUNC_N    = `SPK_FUNC_N,
    parameter FUNC_W    = `SPK_FUNC_W,
    parameter STREAM_N  = `SPK_STREAM_N,
    parameter STREAM_W  = `SPK_STREAM_W,
    parameter KEY_W     = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W     = `SPK_TAG_W,
    parameter CTR_W     = `SPK_CTR_W,
    parameter HDR_DEPTH = 4,
    parameter OUT_DEPTH = 4,
    parameter ROWS      = 16
) (
    input wire                       clk,
    input wire                       rst,
    // sources
    input wire                       dma_p_tx_valid,
    input wire [         FUNC_W-1:0] dma_p_tx_func,
    input wire [              127:0] dma_p_tx_hdr,
    input wire                       dma_p_tx_h4,
    input wire [               10:0] dma_p_tx_len_dw,
    input wire [         DATA_W-1:0] dma_p_tx_data,
    input wire                       dma_p_tx_data_valid,
    input wire                       dma_p_tx_data_last,
    input wire                       dma_np_tx_valid,
    input wire [         FUNC_W-1:0] dma_np_tx_func,
    input wire [              127:0] dma_np_tx_hdr,
    input wire                       dma_np_tx_h4,
    input wire                       dma_np_tx_tag_report,
    input wire                       cfg_cpl_tx_valid,
    input wire [         FUNC_W-1:0] cfg_cpl_tx_func,
    input wire [              127:0] cfg_cpl_tx_hdr,
    input wire [               10:0] cfg_cpl_tx_len_dw,
    input wire [         DATA_W-1:0] cfg_cpl_tx_data,
    input wire                       cfg_cpl_tx_data_valid,
    input wire                       cfg_cpl_tx_data_last,
    input wire                       rtr_cpl_tx_valid,
    input wire [         FUNC_W-1:0] rtr_cpl_tx_func,
    input wire [              127:0] rtr_cpl_tx_hdr,
    input wire                       mmio_cpl_tx_valid,
    input wire [         FUNC_W-1:0] mmio_cpl_tx_func,
    input wire [              127:0] mmio_cpl_tx_hdr,
    input wire [               10:0] mmio_cpl_tx_len_dw,
    input wire [         DATA_W-1:0] mmio_cpl_tx_data,
    input wire                       mmio_cpl_tx_data_valid,
    input wire                       mmio_cpl_tx_data_last,
    // interface, stream and key state
    input wire [         FUNC_N-1:0] if_bound,
    input wire [FUNC_N*STREAM_W-1:0] if_stream,
    input wire [         FUNC_N-1:0] if_fence,
    input wire [       STREAM_N-1:0] stream_active,
    input wire [       STREAM_N-1:0] stream_failed,
    input wire [       STREAM_N-1:0] stream_tx_set,
    input wire [     (1<<KEY_W)-1:0] tx_key_valid,
    input wire                       tx_ctr_set_valid,
    input wire [          KEY_W-1:0] tx_ctr_set_key,
    input wire [          CTR_W-1:0] tx_ctr_set_value,
    // credits and link
    input wire [                7:0] tx_fc_ph_limit,
    input wire [                7:0] tx_fc_nph_limit,
    input wire [                7:0] tx_fc_cplh_limit,
    input wire [               11:0] tx_fc_pd_limit,
    input wire [               11:0] tx_fc_npd_limit,
    input wire [               11:0] tx_fc_cpld_limit,
    input wire [                5:0] tx_fc_inf,
    input wire                       m_tx_ready,
    // GCM abstraction
    input wire                       free_msg_ready,
    input wire                       free_beat_ready,
    input wire [         DATA_W-1:0] free_text,
    input wire [              127:0] free_tag,
    input wire [              127:0] free_tag_h,
    input wire                       free_tag_now,
    // watched key and counter
    input wire [          KEY_W-1:0] watch_key,
    input wire [               63:0] watch_ctr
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
  wire [          DATA_W-1:0] m_tx_data;
  wire                        m_tx_valid;
  wire [           SEG_N-1:0] m_tx_sop;
  wire [           SEG_N-1:0] m_tx_eop;
  wire [         3*SEG_N-1:0] m_tx_eop_ptr;
  wire                        dma_p_tx_ready;
  wire                        dma_p_tx_data_ready;
  wire                        dma_np_tx_ready;
  wire                        cfg_cpl_tx_ready;
  wire                        cfg_cpl_tx_data_ready;
  wire                        rtr_cpl_tx_ready;
  wire                        mmio_cpl_tx_ready;
  wire                        mmio_cpl_tx_data_ready;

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
  wire                        gcm_out_beat_valid;
  wire [          DATA_W-1:0] gcm_out_beat_data;
  wire                        gcm_tag_valid;
  wire [               127:0] gcm_tag;
  wire [               127:0] gcm_tag_h;

  /* verilator lint_off PINCONNECTEMPTY */
  spk_tx_stream #(
      .DATA_W   (DATA_W),
      .SEG_N    (SEG_N),
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .STREAM_N (STREAM_N),
      .STREAM_W (STREAM_W),
      .KEY_W    (KEY_W),
      .TAG_W    (TAG_W),
      .CTR_W    (CTR_W),
      .OUT_DEPTH(OUT_DEPTH),
      .HDR_DEPTH(HDR_DEPTH),
      .P_ROWS   (ROWS),
      .CPL_ROWS (ROWS)
  ) u_tx_stream (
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
      .dma_np_tx_valid       (dma_np_tx_valid),
      .dma_np_tx_ready       (dma_np_tx_ready),
      .dma_np_tx_func        (dma_np_tx_func),
      .dma_np_tx_hdr         (dma_np_tx_hdr),
      .dma_np_tx_h4          (dma_np_tx_h4),
      .dma_np_tx_len_dw      (11'd0),
      .dma_np_tx_tag_report  (dma_np_tx_tag_report),
      .cfg_cpl_tx_valid      (cfg_cpl_tx_valid),
      .cfg_cpl_tx_ready      (cfg_cpl_tx_ready),
      .cfg_cpl_tx_func       (cfg_cpl_tx_func),
      .cfg_cpl_tx_hdr        (cfg_cpl_tx_hdr),
      .cfg_cpl_tx_h4         (1'b0),
      .cfg_cpl_tx_len_dw     (cfg_cpl_tx_len_dw),
      .cfg_cpl_tx_data       (cfg_cpl_tx_data),
      .cfg_cpl_tx_data_valid (cfg_cpl_tx_data_valid),
      .cfg_cpl_tx_data_ready (cfg_cpl_tx_data_ready),
      .cfg_cpl_tx_data_last  (cfg_cpl_tx_data_last),
      .rtr_cpl_tx_valid      (rtr_cpl_tx_valid),
      .rtr_cpl_tx_ready      (rtr_cpl_tx_ready),
      .rtr_cpl_tx_func       (rtr_cpl_tx_func),
      .rtr_cpl_tx_hdr        (rtr_cpl_tx_hdr),
      .rtr_cpl_tx_h4         (1'b0),
      .rtr_cpl_tx_len_dw     (11'd0),
      .mmio_cpl_tx_valid     (mmio_cpl_tx_valid),
      .mmio_cpl_tx_ready     (mmio_cpl_tx_ready),
      .mmio_cpl_tx_func      (mmio_cpl_tx_func),
      .mmio_cpl_tx_hdr       (mmio_cpl_tx_hdr),
      .mmio_cpl_tx_h4        (1'b0),
      .mmio_cpl_tx_len_dw    (mmio_cpl_tx_len_dw),
      .mmio_cpl_tx_data      (mmio_cpl_tx_data),
      .mmio_cpl_tx_data_valid(mmio_cpl_tx_data_valid),
      .mmio_cpl_tx_data_ready(mmio_cpl_tx_data_ready),
      .mmio_cpl_tx_data_last (mmio_cpl_tx_data_last),
      // The MSI-X unit's sources take the same queue paths as the DMA posted
      // and MMIO completion sources, so they are held idle to keep the state
      // space of the transmit proofs as it was.
      .mx_cpl_tx_valid       (1'b0),
      .mx_cpl_tx_ready       (),
      .mx_cpl_tx_func        ({FUNC_W{1'b0}}),
      .mx_cpl_tx_hdr         (128'd0),
      .mx_cpl_tx_h4          (1'b0),
      .mx_cpl_tx_len_dw      (11'd0),
      .mx_cpl_tx_data        ({DATA_W{1'b0}}),
      .mx_cpl_tx_data_valid  (1'b0),
      .mx_cpl_tx_data_ready  (),
      .mx_cpl_tx_data_last   (1'b0),
      .mx_p_tx_valid         (1'b0),
      .mx_p_tx_ready         (),
      .mx_p_tx_func          ({FUNC_W{1'b0}}),
      .mx_p_tx_hdr           (128'd0),
      .mx_p_tx_h4            (1'b0),
      .mx_p_tx_len_dw        (11'd0),
      .mx_p_tx_data          ({DATA_W{1'b0}}),
      .mx_p_tx_data_valid    (1'b0),
      .mx_p_tx_data_ready    (),
      .mx_p_tx_data_last     (1'b0),
      .if_bound              (if_bound),
      .if_stream             (if_stream),
      .if_fence              (if_fence),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .stream_tx_set         (stream_tx_set),
      .tx_key_valid          (tx_key_valid),
      .tx_ctr_set_valid      (tx_ctr_set_valid),
      .tx_ctr_set_key        (tx_ctr_set_key),
      .tx_ctr_set_value      (tx_ctr_set_value),
      .tx_fc_ph_limit        (tx_fc_ph_limit),
      .tx_fc_nph_limit       (tx_fc_nph_limit),
      .tx_fc_cplh_limit      (tx_fc_cplh_limit),
      .tx_fc_pd_limit        (tx_fc_pd_limit),
      .tx_fc_npd_limit       (tx_fc_npd_limit),
      .tx_fc_cpld_limit      (tx_fc_cpld_limit),
      .tx_fc_inf             (tx_fc_inf),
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
      .tx_sfail_valid        (),
      .tx_sfail_stream       (),
      .tx_sfail_cause        (),
      .txr_tag_drop_valid    (),
      .txr_tag_drop_tag      (),
      .txq_busy              ()
  );

  spk_gcm_free #(
      .DATA_W(DATA_W),
      .KEY_W (KEY_W)
  ) u_gcm (
      .clk               (clk),
      .rst               (rst),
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
      .s_disc_valid      (1'b0),
      .s_disc            (1'b0),
      .m_beat_valid      (gcm_out_beat_valid),
      .m_beat_data       (gcm_out_beat_data),
      .m_beat_aad_mask   (),
      .m_beat_text_mask  (),
      .m_beat_sop        (),
      .m_beat_sop_byte   (),
      .m_tag_valid       (gcm_tag_valid),
      .m_tag             (gcm_tag),
      .m_tag_h           (gcm_tag_h),
      .free_msg_ready    (free_msg_ready),
      .free_beat_ready   (free_beat_ready),
      .free_text         (free_text),
      .free_tag          (free_tag),
      .free_tag_h        (free_tag_h),
      .free_tag_now      (free_tag_now)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Sources
  // --------------------------------------------------------------------------
  // Each header carries legal Fmt and Type for its queue and a length that
  // matches its payload. Header DW0 bit 15 (reserved) records whether the
  // function was bound when the header was taken, and bit 11 (reserved)
  // records its stream, so the record travels with the TLP to m_tx. Bit 9 is
  // set only in the completions of the configuration port.
  function automatic [9:0] hdr_length(input [127:0] hdr);
    hdr_length = {hdr[17:16], hdr[31:24]};
  endfunction

  function automatic marked(input [127:0] hdr, input [FUNC_W-1:0] func, input [FUNC_N-1:0] bound,
                            input [FUNC_N*STREAM_W-1:0] stream);
    marked = (hdr[15] == bound[func]) &&
        (!bound[func] || (hdr[11+:STREAM_W] == stream[func*STREAM_W+:STREAM_W]));
  endfunction

  // The key store writes a counter start only while its key is invalid.
  always @* begin
    if (tx_ctr_set_valid) assume (!tx_key_valid[tx_ctr_set_key]);
  end

  always @* begin
    assume (dma_p_tx_hdr[7:0] == (dma_p_tx_h4 ? 8'h60 : 8'h40));
    assume ((dma_p_tx_len_dw != 11'd0) && (dma_p_tx_len_dw <= 11'd64));
    assume (hdr_length(dma_p_tx_hdr) == dma_p_tx_len_dw[9:0]);
    assume (dma_np_tx_hdr[7:0] == (dma_np_tx_h4 ? 8'h20 : 8'h00));
    assume ((cfg_cpl_tx_hdr[7:0] == 8'h4A) || (cfg_cpl_tx_hdr[7:0] == 8'h0A));
    assume (cfg_cpl_tx_len_dw == ((cfg_cpl_tx_hdr[7:0] == 8'h4A) ? 11'd1 : 11'd0));
    assume (hdr_length(cfg_cpl_tx_hdr) == cfg_cpl_tx_len_dw[9:0]);
    assume (cfg_cpl_tx_hdr[9]);
    assume (rtr_cpl_tx_hdr[7:0] == 8'h0A);
    assume (!rtr_cpl_tx_hdr[9]);
    assume (mmio_cpl_tx_hdr[7:0] == 8'h4A);
    assume (!mmio_cpl_tx_hdr[9]);
    assume ((mmio_cpl_tx_len_dw != 11'd0) && (mmio_cpl_tx_len_dw <= 11'd16));
    assume (hdr_length(mmio_cpl_tx_hdr) == mmio_cpl_tx_len_dw[9:0]);
    if (dma_p_tx_valid && dma_p_tx_ready) begin
      assume (marked(dma_p_tx_hdr, dma_p_tx_func, if_bound, if_stream));
    end
    if (dma_np_tx_valid && dma_np_tx_ready) begin
      assume (marked(dma_np_tx_hdr, dma_np_tx_func, if_bound, if_stream));
    end
    if (cfg_cpl_tx_valid && cfg_cpl_tx_ready) begin
      assume (marked(cfg_cpl_tx_hdr, cfg_cpl_tx_func, if_bound, if_stream));
    end
    if (rtr_cpl_tx_valid && rtr_cpl_tx_ready) begin
      assume (marked(rtr_cpl_tx_hdr, rtr_cpl_tx_func, if_bound, if_stream));
    end
    if (mmio_cpl_tx_valid && mmio_cpl_tx_ready) begin
      assume (marked(mmio_cpl_tx_hdr, mmio_cpl_tx_func, if_bound, if_stream));
    end
  end

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------
  `SPK_TX_PROPERTY #(
      .DATA_W(DATA_W),
      .SEG_N (SEG_N),
      .KEY_W (KEY_W)
  ) u_property (
      .clk             (clk),
      .rst             (rst),
      .m_tx_data       (m_tx_data),
      .m_tx_valid      (m_tx_valid),
      .m_tx_ready      (m_tx_ready),
      .m_tx_sop        (m_tx_sop),
      .tx_ctr_set_valid(tx_ctr_set_valid),
      .tx_ctr_set_key  (tx_ctr_set_key),
      .commit_valid    (gcm_msg_valid && gcm_msg_ready),
      .commit_key      (gcm_msg_key),
      .commit_ctr      ({gcm_msg_iv[39:32], gcm_msg_iv[47:40], gcm_msg_iv[55:48], gcm_msg_iv[63:56],
                         gcm_msg_iv[71:64], gcm_msg_iv[79:72], gcm_msg_iv[87:80], gcm_msg_iv[95:88]}),
      .watch_key       (watch_key),
      .watch_ctr       (watch_ctr)
  );

`ifdef SPK_COUNTER_ONCE_INVARIANTS
`include "spk_prove_counter_once_inv.svh"
`endif

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{m_tx_eop, m_tx_eop_ptr, dma_p_tx_data_ready, cfg_cpl_tx_data_ready, mmio_cpl_tx_data_ready};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
