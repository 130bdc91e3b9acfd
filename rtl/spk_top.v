// ============================================================================
// spk_top.v : Spica-EP transaction layer top level
// ============================================================================
`include "spk_defs.vh"

module spk_top #(
    parameter        DATA_W      = `SPK_DATA_W,
    parameter        SEG_N       = `SPK_SEG_N,
    parameter        FUNC_N      = `SPK_FUNC_N,
    parameter        FUNC_W      = `SPK_FUNC_W,
    parameter        STREAM_N    = `SPK_STREAM_N,
    parameter        STREAM_W    = `SPK_STREAM_W,
    parameter        LANES       = `SPK_LANES,
    parameter        TAG_N       = `SPK_TAG_N,
    parameter        TAG_W       = `SPK_TAG_W,
    parameter        CTR_W       = `SPK_CTR_W,
    parameter        CPL_TIMEOUT = 65536,
    parameter [15:0] VENDOR_ID   = 16'h1234
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // Receive TLP stream
    input  wire [          DATA_W-1:0] s_rx_data,
    input  wire                        s_rx_valid,
    output wire                        s_rx_ready,
    input  wire [           SEG_N-1:0] s_rx_sop,
    input  wire [           SEG_N-1:0] s_rx_eop,
    input  wire [`SPK_PTR_W*SEG_N-1:0] s_rx_eop_ptr,

    // Receive credit return
    output wire       rx_fc_ph_ret,
    output wire [4:0] rx_fc_pd_ret,
    output wire       rx_fc_nph_ret,
    output wire [4:0] rx_fc_npd_ret,

    // Transmit TLP stream
    output wire [          DATA_W-1:0] m_tx_data,
    output wire                        m_tx_valid,
    input  wire                        m_tx_ready,
    output wire [           SEG_N-1:0] m_tx_sop,
    output wire [           SEG_N-1:0] m_tx_eop,
    output wire [`SPK_PTR_W*SEG_N-1:0] m_tx_eop_ptr,

    // Transmit credit limits
    input wire [ 7:0] tx_fc_ph_limit,
    input wire [ 7:0] tx_fc_nph_limit,
    input wire [ 7:0] tx_fc_cplh_limit,
    input wire [11:0] tx_fc_pd_limit,
    input wire [11:0] tx_fc_npd_limit,
    input wire [11:0] tx_fc_cpld_limit,
    input wire [ 5:0] tx_fc_inf,

    // MMIO AXI4 master
    output wire [   `SPK_AXI_ID_W-1:0] m_mmio_awid,
    output wire [`SPK_MMIO_ADDR_W-1:0] m_mmio_awaddr,
    output wire [                 7:0] m_mmio_awlen,
    output wire [                 2:0] m_mmio_awsize,
    output wire [                 1:0] m_mmio_awburst,
    output wire [ `SPK_AXI_USER_W-1:0] m_mmio_awuser,
    output wire                        m_mmio_awvalid,
    input  wire                        m_mmio_awready,
    output wire [`SPK_MMIO_DATA_W-1:0] m_mmio_wdata,
    output wire [                 7:0] m_mmio_wstrb,
    output wire                        m_mmio_wlast,
    output wire                        m_mmio_wvalid,
    input  wire                        m_mmio_wready,
    input  wire [   `SPK_AXI_ID_W-1:0] m_mmio_bid,
    input  wire [                 1:0] m_mmio_bresp,
    input  wire                        m_mmio_bvalid,
    output wire                        m_mmio_bready,
    output wire [   `SPK_AXI_ID_W-1:0] m_mmio_arid,
    output wire [`SPK_MMIO_ADDR_W-1:0] m_mmio_araddr,
    output wire [                 7:0] m_mmio_arlen,
    output wire [                 2:0] m_mmio_arsize,
    output wire [                 1:0] m_mmio_arburst,
    output wire [ `SPK_AXI_USER_W-1:0] m_mmio_aruser,
    output wire                        m_mmio_arvalid,
    input  wire                        m_mmio_arready,
    input  wire [   `SPK_AXI_ID_W-1:0] m_mmio_rid,
    input  wire [`SPK_MMIO_DATA_W-1:0] m_mmio_rdata,
    input  wire [                 1:0] m_mmio_rresp,
    input  wire                        m_mmio_rlast,
    input  wire                        m_mmio_rvalid,
    output wire                        m_mmio_rready,

    // DMA AXI4 slave
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_awid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_awaddr,
    input  wire [                7:0] s_dma_awlen,
    input  wire [                2:0] s_dma_awsize,
    input  wire [                1:0] s_dma_awburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_awuser,
    input  wire                       s_dma_awvalid,
    output wire                       s_dma_awready,
    input  wire [         DATA_W-1:0] s_dma_wdata,
    input  wire [       DATA_W/8-1:0] s_dma_wstrb,
    input  wire                       s_dma_wlast,
    input  wire                       s_dma_wvalid,
    output wire                       s_dma_wready,
    output wire [  `SPK_AXI_ID_W-1:0] s_dma_bid,
    output wire [                1:0] s_dma_bresp,
    output wire                       s_dma_bvalid,
    input  wire                       s_dma_bready,
    input  wire [  `SPK_AXI_ID_W-1:0] s_dma_arid,
    input  wire [`SPK_DMA_ADDR_W-1:0] s_dma_araddr,
    input  wire [                7:0] s_dma_arlen,
    input  wire [                2:0] s_dma_arsize,
    input  wire [                1:0] s_dma_arburst,
    input  wire [`SPK_AXI_USER_W-1:0] s_dma_aruser,
    input  wire                       s_dma_arvalid,
    output wire                       s_dma_arready,
    output wire [  `SPK_AXI_ID_W-1:0] s_dma_rid,
    output wire [         DATA_W-1:0] s_dma_rdata,
    output wire [                1:0] s_dma_rresp,
    output wire                       s_dma_rlast,
    output wire                       s_dma_rvalid,
    input  wire                       s_dma_rready,

    // Accelerator scrub handshake
    output wire [FUNC_N-1:0] scrub_req,
    input  wire [FUNC_N-1:0] scrub_ack,

    // MSI-X request
    input  wire                     s_msix_valid,
    output wire                     s_msix_ready,
    input  wire [              7:0] s_msix_func,
    input  wire [`SPK_VECTOR_W-1:0] s_msix_vector,

    // Firmware APB
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`SPK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq
);

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  localparam KEY_W = `SPK_KEY_W(STREAM_W);
  localparam ROW_W = TAG_W + $clog2(`SPK_SLOT_BYTES * 8 / DATA_W);
  localparam EVT_N = `SPK_EVT_LANES;

  // --------------------------------------------------------------------------
  // Nets between units
  // --------------------------------------------------------------------------
  wire                                  rxp_valid;
  wire [                    DATA_W-1:0] rxp_data;
  wire [                     SEG_N-1:0] rxp_sop;
  wire [                     SEG_N-1:0] rxp_eop;
  wire [          `SPK_PTR_W*SEG_N-1:0] rxp_eop_ptr;
  wire [          SEG_N*`SPK_HDR_W-1:0] rxp_hdr;
  wire [                     SEG_N-1:0] rxp_bad;
  wire                                  rxp_err_valid;
  wire [                         127:0] rxp_err_hdr;
  wire                                  rxp_ready;
  wire                                  rtr_valid;
  wire [                    DATA_W-1:0] rtr_data;
  wire [                     SEG_N-1:0] rtr_sop;
  wire [                     SEG_N-1:0] rtr_eop;
  wire [          `SPK_PTR_W*SEG_N-1:0] rtr_eop_ptr;
  wire [          SEG_N*`SPK_HDR_W-1:0] rtr_hdr;
  wire [                     SEG_N-1:0] rtr_bad;
  wire [         `SPK_DISP_W*SEG_N-1:0] rtr_disp;
  wire [         `SPK_DEST_W*SEG_N-1:0] rtr_dest;
  wire [              SEG_N*FUNC_W-1:0] rtr_func;
  wire [               SEG_N*ROW_W-1:0] rtr_cpl_row;
  wire [                     SEG_N-1:0] rtr_report;
  wire                                  rtr_cfg_credit;
  wire                                  rtr_cfg_credit_data;
  wire                                  wf_valid;
  wire [                    FUNC_W-1:0] wf_func;
  wire [                           9:0] wf_reg;
  wire [                           3:0] wf_be;
  wire [                          31:0] wf_data;
  wire [                           7:0] wf_bus;
  wire                                  err_evt_valid;
  wire [                    FUNC_W-1:0] err_evt_func;
  wire                                  err_evt_vfs;
  wire                                  err_evt_all;
  wire                                  err_evt_flr;
  wire                                  cfg_req_valid;
  wire                                  cfg_req_write;
  wire [                    FUNC_W-1:0] cfg_req_func;
  wire [                           9:0] cfg_req_reg;
  wire [                           3:0] cfg_req_be;
  wire [                          31:0] cfg_req_data;
  wire [                          15:0] cfg_req_reqid;
  wire [                           7:0] cfg_req_tag;
  wire [                           2:0] cfg_req_attr;
  wire [                           2:0] cfg_req_tc;
  wire [                 `SPK_WF_W-1:0] cfg_req_wf;
  wire [                           7:0] cfg_req_bus;
  wire                                  cl_valid;
  wire [                     TAG_W-1:0] cl_tag;
  wire [                    FUNC_W-1:0] cl_func;
  wire                                  cl_stream_valid;
  wire [                  STREAM_W-1:0] cl_stream;
  wire [                           6:0] cl_laddr;
  wire [                          11:0] cl_bcnt;
  wire [                          10:0] cl_len_dw;
  wire [                           2:0] cl_status;
  wire                                  cl_poisoned;
  wire                                  rtr_cpl_tx_valid;
  wire [                    FUNC_W-1:0] rtr_cpl_tx_func;
  wire [                         127:0] rtr_cpl_tx_hdr;
  wire                                  rtr_cpl_tx_h4;
  wire [                          10:0] rtr_cpl_tx_len_dw;
  wire [                    FUNC_N-1:0] rtr_rx_busy;
  wire [                    FUNC_N-1:0] rtr_rx_busy_next;
  wire                                  rtr_ready;
  wire                                  rx_sfail_valid;
  wire [                  STREAM_W-1:0] rx_sfail_stream;
  wire [              `SPK_SFAIL_W-1:0] rx_sfail_cause;
  wire [                          31:0] rx_discard_count;
  wire [                    FUNC_N-1:0] rxs_rx_busy;
  wire                                  rxg_msg_valid;
  wire [                     KEY_W-1:0] rxg_msg_key;
  wire [                          95:0] rxg_msg_iv;
  wire [                           5:0] rxg_msg_aad_bytes;
  wire [                          12:0] rxg_msg_text_bytes;
  wire                                  rxg_msg_decrypt;
  wire                                  rxg_msg_late_discard;
  wire                                  rxg_msg_discard;
  wire                                  rxg_beat_valid;
  wire [                    DATA_W-1:0] rxg_beat_data;
  wire [                  DATA_W/8-1:0] rxg_beat_aad_mask;
  wire [                  DATA_W/8-1:0] rxg_beat_text_mask;
  wire                                  rxg_beat_sop;
  wire [          $clog2(DATA_W/8)-1:0] rxg_beat_sop_byte;
  wire                                  rxg_disc_valid;
  wire                                  rxg_disc;
  wire                                  mq_p_valid;
  wire [                    FUNC_W-1:0] mq_p_func;
  wire [                          31:0] mq_p_addr;
  wire [                          10:0] mq_p_len_dw;
  wire [                           3:0] mq_p_fbe;
  wire [                           3:0] mq_p_lbe;
  wire [                          15:0] mq_p_reqid;
  wire [                           7:0] mq_p_tag;
  wire [                           2:0] mq_p_attr;
  wire [                           2:0] mq_p_tc;
  wire [                         127:0] mq_p_hdr;
  wire [                    DATA_W-1:0] mq_p_data;
  wire                                  mq_p_data_valid;
  wire                                  mq_p_data_last;
  wire                                  mq_np_valid;
  wire [                    FUNC_W-1:0] mq_np_func;
  wire [                          31:0] mq_np_addr;
  wire [                          10:0] mq_np_len_dw;
  wire [                           3:0] mq_np_fbe;
  wire [                           3:0] mq_np_lbe;
  wire [                          15:0] mq_np_reqid;
  wire [                           7:0] mq_np_tag;
  wire [                           2:0] mq_np_attr;
  wire [                           2:0] mq_np_tc;
  wire [                         127:0] mq_np_hdr;
  wire [                          15:0] mq_np_seq;
  wire                                  cb_wr_valid;
  wire [                     ROW_W-1:0] cb_wr_row;
  wire [                    DATA_W-1:0] cb_wr_data;
  wire                                  cb_wr2_valid;
  wire [                     ROW_W-1:0] cb_wr2_row;
  wire [                    DATA_W-1:0] cb_wr2_data;
  wire                                  cv_valid;
  wire [                     TAG_W-1:0] cv_tag;
  wire                                  cv_ok;
  wire                                  cv_fail;
  wire [                          15:0] cv_pseq;
  wire                                  cv_relaxed;
  wire                                  ce_valid;
  wire [                     TAG_W-1:0] ce_tag;
  wire [                    FUNC_W-1:0] ce_func;
  wire [                  STREAM_W-1:0] ce_stream;
  wire                                  ce_ok;
  wire                                  mq_p_ready;
  wire                                  mq_p_data_ready;
  wire                                  mq_np_ready;
  wire                                  mmio_cpl_tx_valid;
  wire [                    FUNC_W-1:0] mmio_cpl_tx_func;
  wire [                         127:0] mmio_cpl_tx_hdr;
  wire                                  mmio_cpl_tx_h4;
  wire [                          10:0] mmio_cpl_tx_len_dw;
  wire [                    DATA_W-1:0] mmio_cpl_tx_data;
  wire                                  mmio_cpl_tx_data_valid;
  wire                                  mmio_cpl_tx_data_last;
  wire [                          15:0] mmio_p_done_seq;
  wire [                    FUNC_N-1:0] mmio_busy;
  wire                                  dma_p_tx_valid;
  wire [                    FUNC_W-1:0] dma_p_tx_func;
  wire [                         127:0] dma_p_tx_hdr;
  wire                                  dma_p_tx_h4;
  wire [                          10:0] dma_p_tx_len_dw;
  wire                                  dma_p_tx_tag_report;
  wire [                    DATA_W-1:0] dma_p_tx_data;
  wire                                  dma_p_tx_data_valid;
  wire                                  dma_p_tx_data_last;
  wire                                  dma_np_tx_valid;
  wire [                    FUNC_W-1:0] dma_np_tx_func;
  wire [                         127:0] dma_np_tx_hdr;
  wire                                  dma_np_tx_h4;
  wire [                          10:0] dma_np_tx_len_dw;
  wire                                  dma_np_tx_tag_report;
  wire [                    DATA_W-1:0] dma_np_tx_data;
  wire                                  dma_np_tx_data_valid;
  wire                                  dma_np_tx_data_last;
  wire                                  cl_hit;
  wire [TAG_W+$clog2(512*8/DATA_W)-1:0] cl_row;
  wire [        $clog2(512*8/DATA_W):0] cl_rows;
  wire [                    FUNC_N-1:0] dma_busy;
  wire [                    FUNC_N-1:0] dma_axi_busy;
  wire                                  cl_match;
  wire                                  cl_quiet;
  wire                                  dma_p_tx_ready;
  wire                                  dma_p_tx_data_ready;
  wire                                  dma_np_tx_ready;
  wire                                  cfg_cpl_tx_ready;
  wire                                  cfg_cpl_tx_data_ready;
  wire                                  rtr_cpl_tx_ready;
  wire                                  mmio_cpl_tx_ready;
  wire                                  mmio_cpl_tx_data_ready;
  wire                                  txg_msg_valid;
  wire [                     KEY_W-1:0] txg_msg_key;
  wire [                          95:0] txg_msg_iv;
  wire [                           5:0] txg_msg_aad_bytes;
  wire [                          12:0] txg_msg_text_bytes;
  wire                                  txg_msg_decrypt;
  wire                                  txg_msg_late_discard;
  wire                                  txg_msg_discard;
  wire                                  txg_beat_valid;
  wire [                    DATA_W-1:0] txg_beat_data;
  wire [                  DATA_W/8-1:0] txg_beat_aad_mask;
  wire [                  DATA_W/8-1:0] txg_beat_text_mask;
  wire                                  txg_beat_sop;
  wire [          $clog2(DATA_W/8)-1:0] txg_beat_sop_byte;
  wire                                  tx_sfail_valid;
  wire [                  STREAM_W-1:0] tx_sfail_stream;
  wire [              `SPK_SFAIL_W-1:0] tx_sfail_cause;
  wire                                  txr_tag_drop_valid;
  wire [                     TAG_W-1:0] txr_tag_drop_tag;
  wire [                    FUNC_N-1:0] txq_busy;
  wire                                  rxg_msg_ready;
  wire                                  rxg_beat_ready;
  wire                                  rxg_out_beat_valid;
  wire [                    DATA_W-1:0] rxg_out_beat_data;
  wire [                  DATA_W/8-1:0] rxg_out_beat_aad_mask;
  wire [                  DATA_W/8-1:0] rxg_out_beat_text_mask;
  wire                                  rxg_out_beat_sop;
  wire [          $clog2(DATA_W/8)-1:0] rxg_out_beat_sop_byte;
  wire                                  rxg_tag_valid;
  wire [                         127:0] rxg_tag;
  wire [                         127:0] rxg_tag_h;
  wire [                          14:0] rx_ks_rk_rd_en;
  wire [                  15*KEY_W-1:0] rx_ks_rk_rd_key;
  wire                                  rx_ks_h_rd_en;
  wire [                     KEY_W-1:0] rx_ks_h_rd_key;
  wire                                  rx_ks_gap_grant;
  wire                                  txg_msg_ready;
  wire                                  txg_beat_ready;
  wire                                  txg_out_beat_valid;
  wire [                    DATA_W-1:0] txg_out_beat_data;
  wire [                  DATA_W/8-1:0] txg_out_beat_aad_mask;
  wire [                  DATA_W/8-1:0] txg_out_beat_text_mask;
  wire                                  txg_out_beat_sop;
  wire [          $clog2(DATA_W/8)-1:0] txg_out_beat_sop_byte;
  wire                                  txg_tag_valid;
  wire [                         127:0] txg_tag;
  wire [                         127:0] txg_tag_h;
  wire [                          14:0] tx_ks_rk_rd_en;
  wire [                  15*KEY_W-1:0] tx_ks_rk_rd_key;
  wire                                  tx_ks_h_rd_en;
  wire [                     KEY_W-1:0] tx_ks_h_rd_key;
  wire                                  tx_ks_gap_grant;
  wire                                  kw_ready;
  wire                                  kw_busy;
  wire                                  kw_refused;
  wire                                  kz_busy;
  wire [                    15*128-1:0] rx_ks_rk_rd_data;
  wire [                     8*128-1:0] rx_ks_h_rd_data;
  wire                                  rx_ks_gap_req;
  wire [                (1<<KEY_W)-1:0] rx_key_valid;
  wire                                  rx_ctr_set_valid;
  wire [                     KEY_W-1:0] rx_ctr_set_key;
  wire [                     CTR_W-1:0] rx_ctr_set_value;
  wire [                    15*128-1:0] tx_ks_rk_rd_data;
  wire [                     8*128-1:0] tx_ks_h_rd_data;
  wire                                  tx_ks_gap_req;
  wire [                (1<<KEY_W)-1:0] tx_key_valid;
  wire                                  tx_key_hold_valid;
  wire [                     KEY_W-1:0] tx_key_hold_key;
  wire                                  tx_ctr_set_valid;
  wire [                     KEY_W-1:0] tx_ctr_set_key;
  wire [                     CTR_W-1:0] tx_ctr_set_value;
  wire [                 `SPK_WF_W-1:0] wf_decision;
  wire                                  wf_vfs;
  wire                                  wf_all;
  wire                                  wf_flr;
  wire                                  cfg_req_ready;
  wire                                  cfg_cpl_tx_valid;
  wire [                    FUNC_W-1:0] cfg_cpl_tx_func;
  wire [                         127:0] cfg_cpl_tx_hdr;
  wire                                  cfg_cpl_tx_h4;
  wire [                          10:0] cfg_cpl_tx_len_dw;
  wire [                    DATA_W-1:0] cfg_cpl_tx_data;
  wire                                  cfg_cpl_tx_data_valid;
  wire                                  cfg_cpl_tx_data_last;
  wire                                  flr_start_valid;
  wire [                    FUNC_W-1:0] flr_start_func;
  wire                                  flr_evt_valid;
  wire [                    FUNC_W-1:0] flr_evt_func;
  wire                                  vfe_clear_evt;
  wire                                  flr_reset_ready;
  wire                                  snap_req_ready;
  wire [                    FUNC_N-1:0] cfg_rx_busy;
  wire                                  cfg_reset_pend;
  wire                                  snap_rd_done;
  wire [                          31:0] snap_rd_data;
  wire [                           7:0] cfg_bus;
  wire [                    FUNC_N-1:0] cfg_mem_en;
  wire [                    FUNC_N-1:0] cfg_bm_en;
  wire [                  3*FUNC_N-1:0] cfg_mps;
  wire [                  3*FUNC_N-1:0] cfg_mrrs;
  wire [                    FUNC_N-1:0] cfg_relaxed_en;
  wire [                          63:0] cfg_pf_bar0;
  wire [                          63:0] cfg_vf_bar0;
  wire                                  cfg_vf_en;
  wire                                  cfg_vf_mse;
  wire [                          15:0] cfg_num_vfs;
  wire [                    FUNC_N-1:0] cfg_msix_en;
  wire [                    FUNC_N-1:0] cfg_msix_mask;
  wire                                  cmd_busy;
  wire                                  cmd_done;
  wire [                 `SPK_ST_W-1:0] cmd_status;
  wire                                  kz_valid;
  wire                                  kz_all;
  wire [                  STREAM_W-1:0] kz_stream;
  wire                                  snap_req_valid;
  wire [                    FUNC_W-1:0] snap_req_func;
  wire                                  flr_reset_valid;
  wire [                    FUNC_W-1:0] flr_reset_func;
  wire [          FUNC_N*`SPK_IF_W-1:0] if_state;
  wire [                    FUNC_N-1:0] if_bound;
  wire [           FUNC_N*STREAM_W-1:0] if_stream;
  wire [                    FUNC_N-1:0] if_fence;
  wire [                    FUNC_N-1:0] if_dma_block;
  wire [                    FUNC_N-1:0] if_rx_block;
  wire [                    FUNC_N-1:0] if_rx_hold;
  wire [       FUNC_N*`SPK_CAUSE_W-1:0] if_cause;
  wire [                    FUNC_N-1:0] if_wait;
  wire [                    FUNC_N-1:0] if_quiescent;
  wire [                  STREAM_N-1:0] stream_active;
  wire [                  STREAM_N-1:0] stream_failed;
  wire [                  STREAM_N-1:0] stream_tx_set;
  wire [     STREAM_N*`SPK_SFAIL_W-1:0] stream_cause;
  wire                                  evt_if_error;
  wire                                  evt_stream_fail;
  wire                                  evt_scrub_done;
  wire                                  cmd_valid;
  wire [                 `SPK_OP_W-1:0] cmd_op;
  wire [                           7:0] cmd_func;
  wire [                           7:0] cmd_stream;
  wire                                  cmd_arg;
  wire                                  kw_valid;
  wire                                  kw_dir;
  wire [                     KEY_W-1:0] kw_key;
  wire [                         255:0] kw_data;
  wire [                          63:0] kw_ctr;
  wire                                  snap_rd_valid;
  wire [                    FUNC_W-1:0] snap_rd_func;
  wire [                           2:0] snap_rd_word;
  wire                                  mx_p_tx_valid;
  wire                                  mx_p_tx_ready;
  wire [                    FUNC_W-1:0] mx_p_tx_func;
  wire [                         127:0] mx_p_tx_hdr;
  wire                                  mx_p_tx_h4;
  wire [                          10:0] mx_p_tx_len_dw;
  wire [                    DATA_W-1:0] mx_p_tx_data;
  wire                                  mx_p_tx_data_valid;
  wire                                  mx_p_tx_data_ready;
  wire                                  mx_p_tx_data_last;
  wire                                  mx_cpl_tx_valid;
  wire                                  mx_cpl_tx_ready;
  wire [                    FUNC_W-1:0] mx_cpl_tx_func;
  wire [                         127:0] mx_cpl_tx_hdr;
  wire                                  mx_cpl_tx_h4;
  wire [                          10:0] mx_cpl_tx_len_dw;
  wire [                    DATA_W-1:0] mx_cpl_tx_data;
  wire                                  mx_cpl_tx_data_valid;
  wire                                  mx_cpl_tx_data_ready;
  wire                                  mx_cpl_tx_data_last;
  wire                                  mx_req_valid;
  wire                                  mx_req_ready;
  wire                                  mx_req_write;
  wire [                    FUNC_W-1:0] mx_req_func;
  wire [                          19:2] mx_req_addr;
  wire [                          10:0] mx_req_len_dw;
  wire [                           3:0] mx_req_fbe;
  wire [                           3:0] mx_req_lbe;
  wire [                          63:0] mx_req_data;
  wire [                          15:0] mx_req_reqid;
  wire [                           7:0] mx_req_tag;
  wire [                           2:0] mx_req_attr;
  wire [                           2:0] mx_req_tc;
  wire [                         127:0] mx_req_hdr;
  wire [                     EVT_N-1:0] evt_valid;
  wire [              EVT_N*FUNC_W-1:0] evt_func;
  wire [     EVT_N*`SPK_EVT_CODE_W-1:0] evt_code;
  wire [                 EVT_N*128-1:0] evt_hdr;
  wire [                     SEG_N-1:0] rtr_evt_valid;
  wire [              SEG_N*FUNC_W-1:0] rtr_evt_func;
  wire [     SEG_N*`SPK_EVT_CODE_W-1:0] rtr_evt_code;
  wire [                 SEG_N*128-1:0] rtr_evt_hdr;
  wire                                  rxs_evt_valid;
  wire [                    FUNC_W-1:0] rxs_evt_func;
  wire [           `SPK_EVT_CODE_W-1:0] rxs_evt_code;
  wire [                         127:0] rxs_evt_hdr;
  wire                                  dma_evt_valid;
  wire [                    FUNC_W-1:0] dma_evt_func;
  wire [           `SPK_EVT_CODE_W-1:0] dma_evt_code;
  wire [                         127:0] dma_evt_hdr;
  wire                                  mmio_evt_valid;
  wire [                    FUNC_W-1:0] mmio_evt_func;
  wire [           `SPK_EVT_CODE_W-1:0] mmio_evt_code;
  wire [                         127:0] mmio_evt_hdr;
  wire                                  aer_cfg_valid;
  wire                                  aer_cfg_write;
  wire [                    FUNC_W-1:0] aer_cfg_func;
  wire [                           3:0] aer_cfg_reg;
  wire [                           3:0] aer_cfg_be;
  wire [                          31:0] aer_cfg_data;
  wire                                  aer_cfg_done;
  wire [                          31:0] aer_cfg_rdata;
  wire                                  sta_clr_valid;
  wire [                    FUNC_W-1:0] sta_clr_func;
  wire [                           4:0] sta_clr_pci;
  wire [                           2:0] sta_clr_devsta;
  wire [                  FUNC_N*5-1:0] err_pci_status;
  wire [                  FUNC_N*3-1:0] err_devsta;
  wire [                  FUNC_N*4-1:0] cfg_err_en;
  wire                                  cfg_serr_en;
  wire                                  func_reset_valid;
  wire [                    FUNC_W-1:0] func_reset_func;
  wire                                  aer_evt;
  wire [                    FUNC_N-1:0] msix_busy;
  wire                                  doe_cfg_valid;
  wire                                  doe_cfg_write;
  wire [                           2:0] doe_cfg_reg;
  wire [                           3:0] doe_cfg_be;
  wire [                          31:0] doe_cfg_data;
  wire                                  doe_cfg_done;
  wire [                          31:0] doe_cfg_rdata;
  wire                                  doe_fw_valid;
  wire                                  doe_fw_write;
  wire [                           9:0] doe_fw_addr;
  wire [                          31:0] doe_fw_wdata;
  wire                                  doe_fw_done;
  wire [                          31:0] doe_fw_rdata;
  wire                                  doe_fw_evt;
  wire                                  doe_irq_valid;

  // --------------------------------------------------------------------------
  // Resets and shared vectors
  // --------------------------------------------------------------------------
  // Units without a link reset input of their own are reset by either reset,
  // because a link reset discards every TLP and read in flight.
  wire                                  unit_rst;
  wire [                    FUNC_N-1:0] rx_busy;
  wire [                    FUNC_N-1:0] tx_busy;
  wire                                  pf_reset;

  assign unit_rst = rst | link_reset;
  assign rx_busy  = rtr_rx_busy | rxs_rx_busy;

  // Requests that make a function busy from the next cycle
  wire [FUNC_N-1:0] msix_take;
  genvar take_index;
  generate
    for (take_index = 0; take_index < FUNC_N; take_index = take_index + 1) begin : g_msix_take
      assign msix_take[take_index] = s_msix_valid && s_msix_ready &&
          s_msix_func == take_index[7:0];
    end
  endgenerate
  assign tx_busy  = txq_busy | msix_busy | cfg_rx_busy;
  assign pf_reset = func_reset_valid && (func_reset_func == {FUNC_W{1'b0}});

  // --------------------------------------------------------------------------
  // Outputs with no consumer
  // --------------------------------------------------------------------------
  // The receive side never discards late, so it needs no H. The spare DMA
  // queue outputs and the command busy flag are left unread. Requests carry
  // Attr zero, so the Relaxed Ordering enable of Device Control has no reader.
  wire dma_np_tx_data_ready;
  wire unused_outputs;

  assign dma_np_tx_data_ready = 1'b0;

  /* verilator lint_off UNUSEDSIGNAL */
  assign unused_outputs = &{1'b0, cmd_busy, cfg_relaxed_en, dma_p_tx_tag_report,
                            dma_np_tx_data, dma_np_tx_data_valid, dma_np_tx_data_last,
                            txg_out_beat_aad_mask, txg_out_beat_text_mask, txg_out_beat_sop,
                            txg_out_beat_sop_byte, rxg_tag_h};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Error event lanes
  // --------------------------------------------------------------------------
  // The parser reports only malformed TLPs and knows no function, so its lane
  // carries the PF. The small build has one router segment, and lane 2 stays
  // idle there.
  wire [                  1:0] rtr_lane_valid;
  wire [         2*FUNC_W-1:0] rtr_lane_func;
  wire [2*`SPK_EVT_CODE_W-1:0] rtr_lane_code;
  wire [            2*128-1:0] rtr_lane_hdr;

  generate
    if (SEG_N > 1) begin : g_rtr_two
      assign rtr_lane_valid = rtr_evt_valid[1:0];
      assign rtr_lane_func  = rtr_evt_func[2*FUNC_W-1:0];
      assign rtr_lane_code  = rtr_evt_code[2*`SPK_EVT_CODE_W-1:0];
      assign rtr_lane_hdr   = rtr_evt_hdr[2*128-1:0];
    end else begin : g_rtr_one
      assign rtr_lane_valid = {1'b0, rtr_evt_valid};
      assign rtr_lane_func  = {{FUNC_W{1'b0}}, rtr_evt_func};
      assign rtr_lane_code  = {{`SPK_EVT_CODE_W{1'b0}}, rtr_evt_code};
      assign rtr_lane_hdr   = {128'd0, rtr_evt_hdr};
    end
  endgenerate

  assign evt_valid = {mmio_evt_valid, dma_evt_valid, rxs_evt_valid, rtr_lane_valid, rxp_err_valid};
  assign evt_func  = {mmio_evt_func, dma_evt_func, rxs_evt_func, rtr_lane_func, {FUNC_W{1'b0}}};
  assign evt_code  = {mmio_evt_code, dma_evt_code, rxs_evt_code, rtr_lane_code, `SPK_EVT_MALF};
  assign evt_hdr   = {mmio_evt_hdr, dma_evt_hdr, rxs_evt_hdr, rtr_lane_hdr, rxp_err_hdr};

  // --------------------------------------------------------------------------
  // Receive parser
  // --------------------------------------------------------------------------
  spk_rx_parser #(
      .DATA_W(DATA_W),
      .SEG_N (SEG_N)
  ) u_rx_parser (
      .clk          (clk),
      .rst          (rst),
      .link_reset   (link_reset),
      .s_rx_data    (s_rx_data),
      .s_rx_valid   (s_rx_valid),
      .s_rx_ready   (s_rx_ready),
      .s_rx_sop     (s_rx_sop),
      .s_rx_eop     (s_rx_eop),
      .s_rx_eop_ptr (s_rx_eop_ptr),
      .rxp_valid    (rxp_valid),
      .rxp_ready    (rxp_ready),
      .rxp_data     (rxp_data),
      .rxp_sop      (rxp_sop),
      .rxp_eop      (rxp_eop),
      .rxp_eop_ptr  (rxp_eop_ptr),
      .rxp_hdr      (rxp_hdr),
      .rxp_bad      (rxp_bad),
      .rxp_err_valid(rxp_err_valid),
      .rxp_err_hdr  (rxp_err_hdr)
  );

  // --------------------------------------------------------------------------
  // Receive router
  // --------------------------------------------------------------------------
  spk_rx_router #(
      .DATA_W(DATA_W),
      .SEG_N(SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .TAG_N(TAG_N),
      .TAG_W(TAG_W)
  ) u_rx_router (
      .clk                (clk),
      .rst                (rst),
      .link_reset         (link_reset),
      .rxp_valid          (rxp_valid),
      .rxp_ready          (rxp_ready),
      .rxp_data           (rxp_data),
      .rxp_sop            (rxp_sop),
      .rxp_eop            (rxp_eop),
      .rxp_eop_ptr        (rxp_eop_ptr),
      .rxp_hdr            (rxp_hdr),
      .rxp_bad            (rxp_bad),
      .rtr_valid          (rtr_valid),
      .rtr_ready          (rtr_ready),
      .rtr_data           (rtr_data),
      .rtr_sop            (rtr_sop),
      .rtr_eop            (rtr_eop),
      .rtr_eop_ptr        (rtr_eop_ptr),
      .rtr_hdr            (rtr_hdr),
      .rtr_bad            (rtr_bad),
      .rtr_disp           (rtr_disp),
      .rtr_dest           (rtr_dest),
      .rtr_func           (rtr_func),
      .rtr_cpl_row        (rtr_cpl_row),
      .rtr_report         (rtr_report),
      .rtr_cfg_credit     (rtr_cfg_credit),
      .rtr_cfg_credit_data(rtr_cfg_credit_data),
      .wf_valid           (wf_valid),
      .wf_func            (wf_func),
      .wf_reg             (wf_reg),
      .wf_be              (wf_be),
      .wf_data            (wf_data),
      .wf_bus             (wf_bus),
      .wf_decision        (wf_decision),
      .wf_vfs             (wf_vfs),
      .wf_all             (wf_all),
      .wf_flr             (wf_flr),
      .err_evt_valid      (err_evt_valid),
      .err_evt_func       (err_evt_func),
      .err_evt_vfs        (err_evt_vfs),
      .err_evt_all        (err_evt_all),
      .err_evt_flr        (err_evt_flr),
      .cfg_req_valid      (cfg_req_valid),
      .cfg_req_ready      (cfg_req_ready),
      .cfg_req_write      (cfg_req_write),
      .cfg_req_func       (cfg_req_func),
      .cfg_req_reg        (cfg_req_reg),
      .cfg_req_be         (cfg_req_be),
      .cfg_req_data       (cfg_req_data),
      .cfg_req_reqid      (cfg_req_reqid),
      .cfg_req_tag        (cfg_req_tag),
      .cfg_req_attr       (cfg_req_attr),
      .cfg_req_tc         (cfg_req_tc),
      .cfg_req_wf         (cfg_req_wf),
      .cfg_req_bus        (cfg_req_bus),
      .cl_valid           (cl_valid),
      .cl_tag             (cl_tag),
      .cl_func            (cl_func),
      .cl_stream_valid    (cl_stream_valid),
      .cl_stream          (cl_stream),
      .cl_laddr           (cl_laddr),
      .cl_bcnt            (cl_bcnt),
      .cl_len_dw          (cl_len_dw),
      .cl_status          (cl_status),
      .cl_poisoned        (cl_poisoned),
      .cl_hit             (cl_hit),
      .cl_match           (cl_match),
      .cl_quiet           (cl_quiet),
      .cl_row             (cl_row),
      .cl_rows            (cl_rows),
      .rtr_cpl_tx_valid   (rtr_cpl_tx_valid),
      .rtr_cpl_tx_ready   (rtr_cpl_tx_ready),
      .rtr_cpl_tx_func    (rtr_cpl_tx_func),
      .rtr_cpl_tx_hdr     (rtr_cpl_tx_hdr),
      .rtr_cpl_tx_h4      (rtr_cpl_tx_h4),
      .rtr_cpl_tx_len_dw  (rtr_cpl_tx_len_dw),
      .rtr_evt_valid      (rtr_evt_valid),
      .rtr_evt_func       (rtr_evt_func),
      .rtr_evt_code       (rtr_evt_code),
      .rtr_evt_hdr        (rtr_evt_hdr),
      .if_state           (if_state),
      .if_bound           (if_bound),
      .if_stream          (if_stream),
      .if_fence           (if_fence),
      .if_rx_block        (if_rx_block),
      .if_rx_hold         (if_rx_hold),
      .cfg_bus            (cfg_bus),
      .cfg_mem_en         (cfg_mem_en),
      .cfg_mps            (cfg_mps),
      .cfg_pf_bar0        (cfg_pf_bar0),
      .cfg_vf_bar0        (cfg_vf_bar0),
      .cfg_vf_en          (cfg_vf_en),
      .cfg_vf_mse         (cfg_vf_mse),
      .cfg_num_vfs        (cfg_num_vfs),
      .rtr_rx_busy        (rtr_rx_busy),
      .rtr_rx_busy_next   (rtr_rx_busy_next)
  );

  // the receive stream engine sees each parser beat as the router takes it
  wire rxs_rxp_take = rxp_valid && rxp_ready;

  // --------------------------------------------------------------------------
  // Receive stream engine
  // --------------------------------------------------------------------------
  spk_rx_stream #(
      .DATA_W(DATA_W),
      .SEG_N(SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W),
      .TAG_W(TAG_W),
      .CTR_W(CTR_W)
  ) u_rx_stream (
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
      .rxp_take              (rxs_rxp_take),
      .rxp_data              (rxp_data),
      .rxp_sop               (rxp_sop),
      .rxp_eop               (rxp_eop),
      .rxp_hdr               (rxp_hdr),
      .rx_fc_ph_ret          (rx_fc_ph_ret),
      .rx_fc_pd_ret          (rx_fc_pd_ret),
      .rx_fc_nph_ret         (rx_fc_nph_ret),
      .rx_fc_npd_ret         (rx_fc_npd_ret),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .rx_key_valid          (rx_key_valid),
      .rx_ctr_set_valid      (rx_ctr_set_valid),
      .rx_ctr_set_key        (rx_ctr_set_key),
      .rx_ctr_set_value      (rx_ctr_set_value),
      .rx_sfail_valid        (rx_sfail_valid),
      .rx_sfail_stream       (rx_sfail_stream),
      .rx_sfail_cause        (rx_sfail_cause),
      .rx_discard_count      (rx_discard_count),
      .rxs_rx_busy           (rxs_rx_busy),
      .rxs_evt_valid         (rxs_evt_valid),
      .rxs_evt_func          (rxs_evt_func),
      .rxs_evt_code          (rxs_evt_code),
      .rxs_evt_hdr           (rxs_evt_hdr),
      .gcm_msg_valid         (rxg_msg_valid),
      .gcm_msg_ready         (rxg_msg_ready),
      .gcm_msg_key           (rxg_msg_key),
      .gcm_msg_iv            (rxg_msg_iv),
      .gcm_msg_aad_bytes     (rxg_msg_aad_bytes),
      .gcm_msg_text_bytes    (rxg_msg_text_bytes),
      .gcm_msg_decrypt       (rxg_msg_decrypt),
      .gcm_msg_late_discard  (rxg_msg_late_discard),
      .gcm_msg_discard       (rxg_msg_discard),
      .gcm_beat_valid        (rxg_beat_valid),
      .gcm_beat_ready        (rxg_beat_ready),
      .gcm_beat_data         (rxg_beat_data),
      .gcm_beat_aad_mask     (rxg_beat_aad_mask),
      .gcm_beat_text_mask    (rxg_beat_text_mask),
      .gcm_beat_sop          (rxg_beat_sop),
      .gcm_beat_sop_byte     (rxg_beat_sop_byte),
      .gcm_disc_valid        (rxg_disc_valid),
      .gcm_disc              (rxg_disc),
      .gcm_out_beat_valid    (rxg_out_beat_valid),
      .gcm_out_beat_data     (rxg_out_beat_data),
      .gcm_out_beat_aad_mask (rxg_out_beat_aad_mask),
      .gcm_out_beat_text_mask(rxg_out_beat_text_mask),
      .gcm_out_beat_sop      (rxg_out_beat_sop),
      .gcm_out_beat_sop_byte (rxg_out_beat_sop_byte),
      .gcm_tag_valid         (rxg_tag_valid),
      .gcm_tag               (rxg_tag),
      .mq_p_valid            (mq_p_valid),
      .mq_p_ready            (mq_p_ready),
      .mq_p_func             (mq_p_func),
      .mq_p_addr             (mq_p_addr),
      .mq_p_len_dw           (mq_p_len_dw),
      .mq_p_fbe              (mq_p_fbe),
      .mq_p_lbe              (mq_p_lbe),
      .mq_p_reqid            (mq_p_reqid),
      .mq_p_tag              (mq_p_tag),
      .mq_p_attr             (mq_p_attr),
      .mq_p_tc               (mq_p_tc),
      .mq_p_hdr              (mq_p_hdr),
      .mq_p_data             (mq_p_data),
      .mq_p_data_valid       (mq_p_data_valid),
      .mq_p_data_ready       (mq_p_data_ready),
      .mq_p_data_last        (mq_p_data_last),
      .mq_np_valid           (mq_np_valid),
      .mq_np_ready           (mq_np_ready),
      .mq_np_func            (mq_np_func),
      .mq_np_addr            (mq_np_addr),
      .mq_np_len_dw          (mq_np_len_dw),
      .mq_np_fbe             (mq_np_fbe),
      .mq_np_lbe             (mq_np_lbe),
      .mq_np_reqid           (mq_np_reqid),
      .mq_np_tag             (mq_np_tag),
      .mq_np_attr            (mq_np_attr),
      .mq_np_tc              (mq_np_tc),
      .mq_np_hdr             (mq_np_hdr),
      .mq_np_seq             (mq_np_seq),
      .cb_wr_valid           (cb_wr_valid),
      .cb_wr_row             (cb_wr_row),
      .cb_wr_data            (cb_wr_data),
      .cb_wr2_valid          (cb_wr2_valid),
      .cb_wr2_row            (cb_wr2_row),
      .cb_wr2_data           (cb_wr2_data),
      .cv_valid              (cv_valid),
      .cv_tag                (cv_tag),
      .cv_ok                 (cv_ok),
      .cv_fail               (cv_fail),
      .cv_pseq               (cv_pseq),
      .cv_relaxed            (cv_relaxed),
      .ce_valid              (ce_valid),
      .ce_tag                (ce_tag),
      .ce_func               (ce_func),
      .ce_stream             (ce_stream),
      .ce_ok                 (ce_ok)
  );

  // --------------------------------------------------------------------------
  // MMIO master
  // --------------------------------------------------------------------------
  spk_mmio #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W)
  ) u_mmio (
      .clk                   (clk),
      .rst                   (rst),
      .link_reset            (link_reset),
      .mq_p_valid            (mq_p_valid),
      .mq_p_ready            (mq_p_ready),
      .mq_p_func             (mq_p_func),
      .mq_p_addr             (mq_p_addr),
      .mq_p_len_dw           (mq_p_len_dw),
      .mq_p_fbe              (mq_p_fbe),
      .mq_p_lbe              (mq_p_lbe),
      .mq_p_reqid            (mq_p_reqid),
      .mq_p_tag              (mq_p_tag),
      .mq_p_attr             (mq_p_attr),
      .mq_p_tc               (mq_p_tc),
      .mq_p_hdr              (mq_p_hdr),
      .mq_p_data             (mq_p_data),
      .mq_p_data_valid       (mq_p_data_valid),
      .mq_p_data_ready       (mq_p_data_ready),
      .mq_p_data_last        (mq_p_data_last),
      .mq_np_valid           (mq_np_valid),
      .mq_np_ready           (mq_np_ready),
      .mq_np_func            (mq_np_func),
      .mq_np_addr            (mq_np_addr),
      .mq_np_len_dw          (mq_np_len_dw),
      .mq_np_fbe             (mq_np_fbe),
      .mq_np_lbe             (mq_np_lbe),
      .mq_np_reqid           (mq_np_reqid),
      .mq_np_tag             (mq_np_tag),
      .mq_np_attr            (mq_np_attr),
      .mq_np_tc              (mq_np_tc),
      .mq_np_hdr             (mq_np_hdr),
      .mq_np_seq             (mq_np_seq),
      .if_fence              (if_fence),
      .cfg_bus               (cfg_bus),
      .m_mmio_awid           (m_mmio_awid),
      .m_mmio_awaddr         (m_mmio_awaddr),
      .m_mmio_awlen          (m_mmio_awlen),
      .m_mmio_awsize         (m_mmio_awsize),
      .m_mmio_awburst        (m_mmio_awburst),
      .m_mmio_awuser         (m_mmio_awuser),
      .m_mmio_awvalid        (m_mmio_awvalid),
      .m_mmio_awready        (m_mmio_awready),
      .m_mmio_wdata          (m_mmio_wdata),
      .m_mmio_wstrb          (m_mmio_wstrb),
      .m_mmio_wlast          (m_mmio_wlast),
      .m_mmio_wvalid         (m_mmio_wvalid),
      .m_mmio_wready         (m_mmio_wready),
      .m_mmio_bid            (m_mmio_bid),
      .m_mmio_bresp          (m_mmio_bresp),
      .m_mmio_bvalid         (m_mmio_bvalid),
      .m_mmio_bready         (m_mmio_bready),
      .m_mmio_arid           (m_mmio_arid),
      .m_mmio_araddr         (m_mmio_araddr),
      .m_mmio_arlen          (m_mmio_arlen),
      .m_mmio_arsize         (m_mmio_arsize),
      .m_mmio_arburst        (m_mmio_arburst),
      .m_mmio_aruser         (m_mmio_aruser),
      .m_mmio_arvalid        (m_mmio_arvalid),
      .m_mmio_arready        (m_mmio_arready),
      .m_mmio_rid            (m_mmio_rid),
      .m_mmio_rdata          (m_mmio_rdata),
      .m_mmio_rresp          (m_mmio_rresp),
      .m_mmio_rlast          (m_mmio_rlast),
      .m_mmio_rvalid         (m_mmio_rvalid),
      .m_mmio_rready         (m_mmio_rready),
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
      .mx_req_valid          (mx_req_valid),
      .mx_req_ready          (mx_req_ready),
      .mx_req_write          (mx_req_write),
      .mx_req_func           (mx_req_func),
      .mx_req_addr           (mx_req_addr),
      .mx_req_len_dw         (mx_req_len_dw),
      .mx_req_fbe            (mx_req_fbe),
      .mx_req_lbe            (mx_req_lbe),
      .mx_req_data           (mx_req_data),
      .mx_req_reqid          (mx_req_reqid),
      .mx_req_tag            (mx_req_tag),
      .mx_req_attr           (mx_req_attr),
      .mx_req_tc             (mx_req_tc),
      .mx_req_hdr            (mx_req_hdr),
      .mmio_evt_valid        (mmio_evt_valid),
      .mmio_evt_func         (mmio_evt_func),
      .mmio_evt_code         (mmio_evt_code),
      .mmio_evt_hdr          (mmio_evt_hdr),
      .mmio_p_done_seq       (mmio_p_done_seq),
      .mmio_busy             (mmio_busy)
  );

  // --------------------------------------------------------------------------
  // DMA unit
  // --------------------------------------------------------------------------
  spk_dma #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .TAG_N(TAG_N),
      .TAG_W(TAG_W),
      .LANES(LANES),
      .CPL_TIMEOUT(CPL_TIMEOUT)
  ) u_dma (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .s_dma_awid          (s_dma_awid),
      .s_dma_awaddr        (s_dma_awaddr),
      .s_dma_awlen         (s_dma_awlen),
      .s_dma_awsize        (s_dma_awsize),
      .s_dma_awburst       (s_dma_awburst),
      .s_dma_awuser        (s_dma_awuser),
      .s_dma_awvalid       (s_dma_awvalid),
      .s_dma_awready       (s_dma_awready),
      .s_dma_wdata         (s_dma_wdata),
      .s_dma_wstrb         (s_dma_wstrb),
      .s_dma_wlast         (s_dma_wlast),
      .s_dma_wvalid        (s_dma_wvalid),
      .s_dma_wready        (s_dma_wready),
      .s_dma_bid           (s_dma_bid),
      .s_dma_bresp         (s_dma_bresp),
      .s_dma_bvalid        (s_dma_bvalid),
      .s_dma_bready        (s_dma_bready),
      .s_dma_arid          (s_dma_arid),
      .s_dma_araddr        (s_dma_araddr),
      .s_dma_arlen         (s_dma_arlen),
      .s_dma_arsize        (s_dma_arsize),
      .s_dma_arburst       (s_dma_arburst),
      .s_dma_aruser        (s_dma_aruser),
      .s_dma_arvalid       (s_dma_arvalid),
      .s_dma_arready       (s_dma_arready),
      .s_dma_rid           (s_dma_rid),
      .s_dma_rdata         (s_dma_rdata),
      .s_dma_rresp         (s_dma_rresp),
      .s_dma_rlast         (s_dma_rlast),
      .s_dma_rvalid        (s_dma_rvalid),
      .s_dma_rready        (s_dma_rready),
      .cfg_bus             (cfg_bus),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_mps             (cfg_mps),
      .cfg_mrrs            (cfg_mrrs),
      .if_state            (if_state),
      .if_bound            (if_bound),
      .if_stream           (if_stream),
      .if_fence            (if_fence),
      .if_dma_block        (if_dma_block),
      .dma_p_tx_valid      (dma_p_tx_valid),
      .dma_p_tx_ready      (dma_p_tx_ready),
      .dma_p_tx_func       (dma_p_tx_func),
      .dma_p_tx_hdr        (dma_p_tx_hdr),
      .dma_p_tx_h4         (dma_p_tx_h4),
      .dma_p_tx_len_dw     (dma_p_tx_len_dw),
      .dma_p_tx_tag_report (dma_p_tx_tag_report),
      .dma_p_tx_data       (dma_p_tx_data),
      .dma_p_tx_data_valid (dma_p_tx_data_valid),
      .dma_p_tx_data_ready (dma_p_tx_data_ready),
      .dma_p_tx_data_last  (dma_p_tx_data_last),
      .dma_np_tx_valid     (dma_np_tx_valid),
      .dma_np_tx_ready     (dma_np_tx_ready),
      .dma_np_tx_func      (dma_np_tx_func),
      .dma_np_tx_hdr       (dma_np_tx_hdr),
      .dma_np_tx_h4        (dma_np_tx_h4),
      .dma_np_tx_len_dw    (dma_np_tx_len_dw),
      .dma_np_tx_tag_report(dma_np_tx_tag_report),
      .dma_np_tx_data      (dma_np_tx_data),
      .dma_np_tx_data_valid(dma_np_tx_data_valid),
      .dma_np_tx_data_ready(dma_np_tx_data_ready),
      .dma_np_tx_data_last (dma_np_tx_data_last),
      .txr_tag_drop_valid  (txr_tag_drop_valid),
      .txr_tag_drop_tag    (txr_tag_drop_tag),
      .cl_valid            (cl_valid),
      .cl_tag              (cl_tag),
      .cl_func             (cl_func),
      .cl_stream_valid     (cl_stream_valid),
      .cl_stream           (cl_stream),
      .cl_laddr            (cl_laddr),
      .cl_bcnt             (cl_bcnt),
      .cl_len_dw           (cl_len_dw),
      .cl_status           (cl_status),
      .cl_poisoned         (cl_poisoned),
      .cl_hit              (cl_hit),
      .cl_match            (cl_match),
      .cl_quiet            (cl_quiet),
      .cl_row              (cl_row),
      .cl_rows             (cl_rows),
      .cb_wr_valid         (cb_wr_valid),
      .cb_wr_row           (cb_wr_row),
      .cb_wr_data          (cb_wr_data),
      .cb_wr2_valid        (cb_wr2_valid),
      .cb_wr2_row          (cb_wr2_row),
      .cb_wr2_data         (cb_wr2_data),
      .cv_valid            (cv_valid),
      .cv_tag              (cv_tag),
      .cv_ok               (cv_ok),
      .cv_fail             (cv_fail),
      .cv_pseq             (cv_pseq),
      .cv_relaxed          (cv_relaxed),
      .ce_valid            (ce_valid),
      .ce_tag              (ce_tag),
      .ce_func             (ce_func),
      .ce_stream           (ce_stream),
      .ce_ok               (ce_ok),
      .mmio_p_done_seq     (mmio_p_done_seq),
      .dma_evt_valid       (dma_evt_valid),
      .dma_evt_func        (dma_evt_func),
      .dma_evt_code        (dma_evt_code),
      .dma_evt_hdr         (dma_evt_hdr),
      .dma_busy            (dma_busy),
      .dma_axi_busy        (dma_axi_busy)
  );

  // --------------------------------------------------------------------------
  // Transmit stream engine
  // --------------------------------------------------------------------------
  // The transmitter discards the requests of a function fenced by ERROR or a
  // function-level reset. A STOP or UNLOCK fence leaves the function in
  // CONFIG_LOCKED or RUN, and its queued requests drain.
  reg [FUNC_N-1:0] tx_discard;
  integer          discard_func;
  always @(*) begin
    for (discard_func = 0; discard_func < FUNC_N; discard_func = discard_func + 1) begin
      tx_discard[discard_func] = if_fence[discard_func] &&
          if_state[discard_func*`SPK_IF_W+:`SPK_IF_W] != `SPK_IF_LOCKED &&
          if_state[discard_func*`SPK_IF_W+:`SPK_IF_W] != `SPK_IF_RUN;
    end
  end

  spk_tx_stream #(
      .DATA_W(DATA_W),
      .SEG_N(SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W),
      .TAG_W(TAG_W),
      .CTR_W(CTR_W)
  ) u_tx_stream (
      .clk                   (clk),
      .rst                   (unit_rst),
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
      .dma_np_tx_len_dw      (dma_np_tx_len_dw),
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
      .rtr_cpl_tx_len_dw     (rtr_cpl_tx_len_dw),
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
      .if_fence              (tx_discard),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .stream_tx_set         (stream_tx_set),
      .tx_key_valid          (tx_key_valid),
      .tx_key_hold_valid     (tx_key_hold_valid),
      .tx_key_hold_key       (tx_key_hold_key),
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
      .gcm_msg_valid         (txg_msg_valid),
      .gcm_msg_ready         (txg_msg_ready),
      .gcm_msg_key           (txg_msg_key),
      .gcm_msg_iv            (txg_msg_iv),
      .gcm_msg_aad_bytes     (txg_msg_aad_bytes),
      .gcm_msg_text_bytes    (txg_msg_text_bytes),
      .gcm_msg_decrypt       (txg_msg_decrypt),
      .gcm_msg_late_discard  (txg_msg_late_discard),
      .gcm_msg_discard       (txg_msg_discard),
      .gcm_beat_valid        (txg_beat_valid),
      .gcm_beat_ready        (txg_beat_ready),
      .gcm_beat_data         (txg_beat_data),
      .gcm_beat_aad_mask     (txg_beat_aad_mask),
      .gcm_beat_text_mask    (txg_beat_text_mask),
      .gcm_beat_sop          (txg_beat_sop),
      .gcm_beat_sop_byte     (txg_beat_sop_byte),
      .gcm_out_beat_valid    (txg_out_beat_valid),
      .gcm_out_beat_data     (txg_out_beat_data),
      .gcm_tag_valid         (txg_tag_valid),
      .gcm_tag               (txg_tag),
      .gcm_tag_h             (txg_tag_h),
      .tx_sfail_valid        (tx_sfail_valid),
      .tx_sfail_stream       (tx_sfail_stream),
      .tx_sfail_cause        (tx_sfail_cause),
      .txr_tag_drop_valid    (txr_tag_drop_valid),
      .txr_tag_drop_tag      (txr_tag_drop_tag),
      .txq_busy              (txq_busy)
  );

  // --------------------------------------------------------------------------
  // GCM datapaths
  // --------------------------------------------------------------------------
  spk_gcm #(
      .DATA_W(DATA_W),
      .LANES(LANES),
      .KEY_W(KEY_W),
      .HASH_INPUT(1)
  ) u_gcm_rx (
      .clk               (clk),
      .rst               (unit_rst),
      .s_msg_valid       (rxg_msg_valid),
      .s_msg_ready       (rxg_msg_ready),
      .s_msg_key         (rxg_msg_key),
      .s_msg_iv          (rxg_msg_iv),
      .s_msg_aad_bytes   (rxg_msg_aad_bytes),
      .s_msg_text_bytes  (rxg_msg_text_bytes),
      .s_msg_decrypt     (rxg_msg_decrypt),
      .s_msg_late_discard(rxg_msg_late_discard),
      .s_msg_discard     (rxg_msg_discard),
      .s_beat_valid      (rxg_beat_valid),
      .s_beat_ready      (rxg_beat_ready),
      .s_beat_data       (rxg_beat_data),
      .s_beat_aad_mask   (rxg_beat_aad_mask),
      .s_beat_text_mask  (rxg_beat_text_mask),
      .s_beat_sop        (rxg_beat_sop),
      .s_beat_sop_byte   (rxg_beat_sop_byte),
      .s_disc_valid      (rxg_disc_valid),
      .s_disc            (rxg_disc),
      .m_beat_valid      (rxg_out_beat_valid),
      .m_beat_data       (rxg_out_beat_data),
      .m_beat_aad_mask   (rxg_out_beat_aad_mask),
      .m_beat_text_mask  (rxg_out_beat_text_mask),
      .m_beat_sop        (rxg_out_beat_sop),
      .m_beat_sop_byte   (rxg_out_beat_sop_byte),
      .m_tag_valid       (rxg_tag_valid),
      .m_tag             (rxg_tag),
      .m_tag_h           (rxg_tag_h),
      .ks_rk_rd_en       (rx_ks_rk_rd_en),
      .ks_rk_rd_key      (rx_ks_rk_rd_key),
      .ks_rk_rd_data     (rx_ks_rk_rd_data),
      .ks_h_rd_en        (rx_ks_h_rd_en),
      .ks_h_rd_key       (rx_ks_h_rd_key),
      .ks_h_rd_data      (rx_ks_h_rd_data),
      .ks_rst            (rst),
      .ks_gap_req        (rx_ks_gap_req),
      .ks_gap_grant      (rx_ks_gap_grant)
  );

  spk_gcm #(
      .DATA_W(DATA_W),
      .LANES(LANES),
      .KEY_W(KEY_W),
      .HASH_INPUT(0)
  ) u_gcm_tx (
      .clk               (clk),
      .rst               (unit_rst),
      .s_msg_valid       (txg_msg_valid),
      .s_msg_ready       (txg_msg_ready),
      .s_msg_key         (txg_msg_key),
      .s_msg_iv          (txg_msg_iv),
      .s_msg_aad_bytes   (txg_msg_aad_bytes),
      .s_msg_text_bytes  (txg_msg_text_bytes),
      .s_msg_decrypt     (txg_msg_decrypt),
      .s_msg_late_discard(txg_msg_late_discard),
      .s_msg_discard     (txg_msg_discard),
      .s_beat_valid      (txg_beat_valid),
      .s_beat_ready      (txg_beat_ready),
      .s_beat_data       (txg_beat_data),
      .s_beat_aad_mask   (txg_beat_aad_mask),
      .s_beat_text_mask  (txg_beat_text_mask),
      .s_beat_sop        (txg_beat_sop),
      .s_beat_sop_byte   (txg_beat_sop_byte),
      .s_disc_valid      (1'b0),
      .s_disc            (1'b0),
      .m_beat_valid      (txg_out_beat_valid),
      .m_beat_data       (txg_out_beat_data),
      .m_beat_aad_mask   (txg_out_beat_aad_mask),
      .m_beat_text_mask  (txg_out_beat_text_mask),
      .m_beat_sop        (txg_out_beat_sop),
      .m_beat_sop_byte   (txg_out_beat_sop_byte),
      .m_tag_valid       (txg_tag_valid),
      .m_tag             (txg_tag),
      .m_tag_h           (txg_tag_h),
      .ks_rk_rd_en       (tx_ks_rk_rd_en),
      .ks_rk_rd_key      (tx_ks_rk_rd_key),
      .ks_rk_rd_data     (tx_ks_rk_rd_data),
      .ks_h_rd_en        (tx_ks_h_rd_en),
      .ks_h_rd_key       (tx_ks_h_rd_key),
      .ks_h_rd_data      (tx_ks_h_rd_data),
      .ks_rst            (rst),
      .ks_gap_req        (tx_ks_gap_req),
      .ks_gap_grant      (tx_ks_gap_grant)
  );

  // --------------------------------------------------------------------------
  // Key store
  // --------------------------------------------------------------------------
  spk_key_store #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W),
      .CTR_W(CTR_W)
  ) u_key_store (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .kw_valid        (kw_valid),
      .kw_ready        (kw_ready),
      .kw_dir          (kw_dir),
      .kw_key          (kw_key),
      .kw_data         (kw_data),
      .kw_ctr          (kw_ctr),
      .kw_busy         (kw_busy),
      .kw_refused      (kw_refused),
      .kz_valid        (kz_valid),
      .kz_all          (kz_all),
      .kz_stream       (kz_stream),
      .kz_busy         (kz_busy),
      .rx_ks_rk_rd_en  (rx_ks_rk_rd_en),
      .rx_ks_rk_rd_key (rx_ks_rk_rd_key),
      .rx_ks_rk_rd_data(rx_ks_rk_rd_data),
      .rx_ks_h_rd_en   (rx_ks_h_rd_en),
      .rx_ks_h_rd_key  (rx_ks_h_rd_key),
      .rx_ks_h_rd_data (rx_ks_h_rd_data),
      .rx_ks_gap_req   (rx_ks_gap_req),
      .rx_ks_gap_grant (rx_ks_gap_grant),
      .rx_key_valid    (rx_key_valid),
      .rx_ctr_set_valid(rx_ctr_set_valid),
      .rx_ctr_set_key  (rx_ctr_set_key),
      .rx_ctr_set_value(rx_ctr_set_value),
      .tx_ks_rk_rd_en  (tx_ks_rk_rd_en),
      .tx_ks_rk_rd_key (tx_ks_rk_rd_key),
      .tx_ks_rk_rd_data(tx_ks_rk_rd_data),
      .tx_ks_h_rd_en   (tx_ks_h_rd_en),
      .tx_ks_h_rd_key  (tx_ks_h_rd_key),
      .tx_ks_h_rd_data (tx_ks_h_rd_data),
      .tx_ks_gap_req   (tx_ks_gap_req),
      .tx_ks_gap_grant (tx_ks_gap_grant),
      .tx_key_valid    (tx_key_valid),
      .tx_hold_valid   (tx_key_hold_valid),
      .tx_hold_key     (tx_key_hold_key),
      .tx_ctr_set_valid(tx_ctr_set_valid),
      .tx_ctr_set_key  (tx_ctr_set_key),
      .tx_ctr_set_value(tx_ctr_set_value)
  );

  // --------------------------------------------------------------------------
  // Configuration space
  // --------------------------------------------------------------------------
  spk_cfg #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_W(STREAM_W),
      .DATA_W(DATA_W),
      .VENDOR_ID(VENDOR_ID)
  ) u_cfg (
      .clk                  (clk),
      .rst                  (rst),
      .link_reset           (link_reset),
      .wf_valid             (wf_valid),
      .wf_func              (wf_func),
      .wf_reg               (wf_reg),
      .wf_be                (wf_be),
      .wf_data              (wf_data),
      .wf_bus               (wf_bus),
      .wf_decision          (wf_decision),
      .wf_vfs               (wf_vfs),
      .wf_all               (wf_all),
      .wf_flr               (wf_flr),
      .flr_start_valid      (flr_start_valid),
      .flr_start_func       (flr_start_func),
      .cfg_req_valid        (cfg_req_valid),
      .cfg_req_ready        (cfg_req_ready),
      .cfg_req_write        (cfg_req_write),
      .cfg_req_func         (cfg_req_func),
      .cfg_req_reg          (cfg_req_reg),
      .cfg_req_be           (cfg_req_be),
      .cfg_req_data         (cfg_req_data),
      .cfg_req_reqid        (cfg_req_reqid),
      .cfg_req_tag          (cfg_req_tag),
      .cfg_req_attr         (cfg_req_attr),
      .cfg_req_tc           (cfg_req_tc),
      .cfg_req_wf           (cfg_req_wf),
      .cfg_req_bus          (cfg_req_bus),
      .cfg_cpl_tx_valid     (cfg_cpl_tx_valid),
      .cfg_cpl_tx_ready     (cfg_cpl_tx_ready),
      .cfg_cpl_tx_func      (cfg_cpl_tx_func),
      .cfg_cpl_tx_hdr       (cfg_cpl_tx_hdr),
      .cfg_cpl_tx_h4        (cfg_cpl_tx_h4),
      .cfg_cpl_tx_len_dw    (cfg_cpl_tx_len_dw),
      .cfg_cpl_tx_data      (cfg_cpl_tx_data),
      .cfg_cpl_tx_data_valid(cfg_cpl_tx_data_valid),
      .cfg_cpl_tx_data_ready(cfg_cpl_tx_data_ready),
      .cfg_cpl_tx_data_last (cfg_cpl_tx_data_last),
      .if_state             (if_state),
      .if_bound             (if_bound),
      .if_stream            (if_stream),
      .dma_busy             (dma_busy),
      .flr_evt_valid        (flr_evt_valid),
      .flr_evt_func         (flr_evt_func),
      .vfe_clear_evt        (vfe_clear_evt),
      .flr_reset_valid      (flr_reset_valid),
      .flr_reset_func       (flr_reset_func),
      .flr_reset_ready      (flr_reset_ready),
      .snap_req_valid       (snap_req_valid),
      .snap_req_func        (snap_req_func),
      .snap_req_ready       (snap_req_ready),
      .cfg_rx_busy          (cfg_rx_busy),
      .cfg_reset_pend       (cfg_reset_pend),
      .snap_rd_valid        (snap_rd_valid),
      .snap_rd_func         (snap_rd_func),
      .snap_rd_word         (snap_rd_word),
      .snap_rd_done         (snap_rd_done),
      .snap_rd_data         (snap_rd_data),
      .cfg_bus              (cfg_bus),
      .cfg_mem_en           (cfg_mem_en),
      .cfg_bm_en            (cfg_bm_en),
      .cfg_mps              (cfg_mps),
      .cfg_mrrs             (cfg_mrrs),
      .cfg_relaxed_en       (cfg_relaxed_en),
      .cfg_pf_bar0          (cfg_pf_bar0),
      .cfg_vf_bar0          (cfg_vf_bar0),
      .cfg_vf_en            (cfg_vf_en),
      .cfg_vf_mse           (cfg_vf_mse),
      .cfg_num_vfs          (cfg_num_vfs),
      .func_reset_valid     (func_reset_valid),
      .func_reset_func      (func_reset_func),
      .cfg_msix_en          (cfg_msix_en),
      .cfg_msix_mask        (cfg_msix_mask),
      .cfg_err_en           (cfg_err_en),
      .cfg_serr_en          (cfg_serr_en),
      .aer_cfg_valid        (aer_cfg_valid),
      .aer_cfg_write        (aer_cfg_write),
      .aer_cfg_func         (aer_cfg_func),
      .aer_cfg_reg          (aer_cfg_reg),
      .aer_cfg_be           (aer_cfg_be),
      .aer_cfg_data         (aer_cfg_data),
      .aer_cfg_done         (aer_cfg_done),
      .aer_cfg_rdata        (aer_cfg_rdata),
      .doe_cfg_valid        (doe_cfg_valid),
      .doe_cfg_write        (doe_cfg_write),
      .doe_cfg_reg          (doe_cfg_reg),
      .doe_cfg_be           (doe_cfg_be),
      .doe_cfg_data         (doe_cfg_data),
      .doe_cfg_done         (doe_cfg_done),
      .doe_cfg_rdata        (doe_cfg_rdata),
      .sta_clr_valid        (sta_clr_valid),
      .sta_clr_func         (sta_clr_func),
      .sta_clr_pci          (sta_clr_pci),
      .sta_clr_devsta       (sta_clr_devsta),
      .err_pci_status       (err_pci_status),
      .err_devsta           (err_devsta)
  );

  // --------------------------------------------------------------------------
  // Interface state machines
  // --------------------------------------------------------------------------
  spk_tdi #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W)
  ) u_tdi (
      .clk            (clk),
      .rst            (rst),
      .link_reset     (link_reset),
      .cmd_valid      (cmd_valid),
      .cmd_op         (cmd_op),
      .cmd_func       (cmd_func),
      .cmd_stream     (cmd_stream),
      .cmd_arg        (cmd_arg),
      .cmd_busy       (cmd_busy),
      .cmd_done       (cmd_done),
      .cmd_status     (cmd_status),
      .err_evt_valid  (err_evt_valid),
      .err_evt_func   (err_evt_func),
      .err_evt_vfs    (err_evt_vfs),
      .err_evt_all    (err_evt_all),
      .err_evt_flr    (err_evt_flr),
      .flr_start_valid(flr_start_valid),
      .flr_start_func (flr_start_func),
      .flr_evt_valid  (flr_evt_valid),
      .flr_evt_func   (flr_evt_func),
      .vfe_clear_evt  (vfe_clear_evt),
      .rx_sfail_valid (rx_sfail_valid),
      .rx_sfail_stream(rx_sfail_stream),
      .rx_sfail_cause (rx_sfail_cause),
      .tx_sfail_valid (tx_sfail_valid),
      .tx_sfail_stream(tx_sfail_stream),
      .tx_sfail_cause (tx_sfail_cause),
      .txq_busy       (tx_busy),
      .dma_busy       (dma_busy),
      .dma_axi_busy   (dma_axi_busy),
      .rx_busy        (rx_busy),
      .mmio_busy      (mmio_busy),
      .rx_busy_next   (rtr_rx_busy_next),
      .msix_take      (msix_take),
      .cfg_reset_pend (cfg_reset_pend),
      .rx_key_valid   (rx_key_valid),
      .tx_key_valid   (tx_key_valid),
      .kz_valid       (kz_valid),
      .kz_all         (kz_all),
      .kz_stream      (kz_stream),
      .kz_busy        (kz_busy),
      .snap_req_valid (snap_req_valid),
      .snap_req_func  (snap_req_func),
      .snap_req_ready (snap_req_ready),
      .flr_reset_valid(flr_reset_valid),
      .flr_reset_func (flr_reset_func),
      .flr_reset_ready(flr_reset_ready),
      .scrub_req      (scrub_req),
      .scrub_ack      (scrub_ack),
      .if_state       (if_state),
      .if_bound       (if_bound),
      .if_stream      (if_stream),
      .if_fence       (if_fence),
      .if_dma_block   (if_dma_block),
      .if_rx_block    (if_rx_block),
      .if_rx_hold     (if_rx_hold),
      .if_cause       (if_cause),
      .if_wait        (if_wait),
      .if_quiescent   (if_quiescent),
      .stream_active  (stream_active),
      .stream_failed  (stream_failed),
      .stream_tx_set  (stream_tx_set),
      .stream_cause   (stream_cause),
      .evt_if_error   (evt_if_error),
      .evt_stream_fail(evt_stream_fail),
      .evt_scrub_done (evt_scrub_done)
  );

  // --------------------------------------------------------------------------
  // APB slave
  // --------------------------------------------------------------------------
  spk_apb #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W(KEY_W),
      .LANES(LANES),
      .TAG_W(TAG_W)
  ) u_apb (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_func        (cmd_func),
      .cmd_stream      (cmd_stream),
      .cmd_arg         (cmd_arg),
      .cmd_done        (cmd_done),
      .cmd_status      (cmd_status),
      .kw_valid        (kw_valid),
      .kw_ready        (kw_ready),
      .kw_dir          (kw_dir),
      .kw_key          (kw_key),
      .kw_data         (kw_data),
      .kw_ctr          (kw_ctr),
      .kw_busy         (kw_busy),
      .kw_refused      (kw_refused),
      .kz_busy         (kz_busy),
      .rx_key_valid    (rx_key_valid),
      .tx_key_valid    (tx_key_valid),
      .if_state        (if_state),
      .if_bound        (if_bound),
      .if_stream       (if_stream),
      .if_fence        (if_fence),
      .if_cause        (if_cause),
      .if_wait         (if_wait),
      .if_quiescent    (if_quiescent),
      .scrub_req       (scrub_req),
      .stream_active   (stream_active),
      .stream_failed   (stream_failed),
      .stream_tx_set   (stream_tx_set),
      .stream_cause    (stream_cause),
      .evt_if_error    (evt_if_error),
      .evt_stream_fail (evt_stream_fail),
      .evt_scrub_done  (evt_scrub_done),
      .snap_rd_valid   (snap_rd_valid),
      .snap_rd_func    (snap_rd_func),
      .snap_rd_word    (snap_rd_word),
      .snap_rd_done    (snap_rd_done),
      .snap_rd_data    (snap_rd_data),
      .rx_discard_count(rx_discard_count),
      .doe_fw_valid    (doe_fw_valid),
      .doe_fw_write    (doe_fw_write),
      .doe_fw_addr     (doe_fw_addr),
      .doe_fw_wdata    (doe_fw_wdata),
      .doe_fw_done     (doe_fw_done),
      .doe_fw_rdata    (doe_fw_rdata),
      .doe_fw_evt      (doe_fw_evt),
      .aer_evt         (aer_evt)
  );

  // --------------------------------------------------------------------------
  // MSI-X and error unit
  // --------------------------------------------------------------------------
  spk_msix_err #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .EVT_N (EVT_N)
  ) u_msix_err (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .s_msix_valid        (s_msix_valid),
      .s_msix_ready        (s_msix_ready),
      .s_msix_func         (s_msix_func),
      .s_msix_vector       (s_msix_vector),
      .doe_irq_valid       (doe_irq_valid),
      .mx_req_valid        (mx_req_valid),
      .mx_req_ready        (mx_req_ready),
      .mx_req_write        (mx_req_write),
      .mx_req_func         (mx_req_func),
      .mx_req_addr         (mx_req_addr),
      .mx_req_len_dw       (mx_req_len_dw),
      .mx_req_fbe          (mx_req_fbe),
      .mx_req_lbe          (mx_req_lbe),
      .mx_req_data         (mx_req_data),
      .mx_req_reqid        (mx_req_reqid),
      .mx_req_tag          (mx_req_tag),
      .mx_req_attr         (mx_req_attr),
      .mx_req_tc           (mx_req_tc),
      .mx_req_hdr          (mx_req_hdr),
      .mx_cpl_tx_valid     (mx_cpl_tx_valid),
      .mx_cpl_tx_ready     (mx_cpl_tx_ready),
      .mx_cpl_tx_func      (mx_cpl_tx_func),
      .mx_cpl_tx_hdr       (mx_cpl_tx_hdr),
      .mx_cpl_tx_h4        (mx_cpl_tx_h4),
      .mx_cpl_tx_len_dw    (mx_cpl_tx_len_dw),
      .mx_cpl_tx_data      (mx_cpl_tx_data),
      .mx_cpl_tx_data_valid(mx_cpl_tx_data_valid),
      .mx_cpl_tx_data_ready(mx_cpl_tx_data_ready),
      .mx_cpl_tx_data_last (mx_cpl_tx_data_last),
      .mx_p_tx_valid       (mx_p_tx_valid),
      .mx_p_tx_ready       (mx_p_tx_ready),
      .mx_p_tx_func        (mx_p_tx_func),
      .mx_p_tx_hdr         (mx_p_tx_hdr),
      .mx_p_tx_h4          (mx_p_tx_h4),
      .mx_p_tx_len_dw      (mx_p_tx_len_dw),
      .mx_p_tx_data        (mx_p_tx_data),
      .mx_p_tx_data_valid  (mx_p_tx_data_valid),
      .mx_p_tx_data_ready  (mx_p_tx_data_ready),
      .mx_p_tx_data_last   (mx_p_tx_data_last),
      .evt_valid           (evt_valid),
      .evt_func            (evt_func),
      .evt_code            (evt_code),
      .evt_hdr             (evt_hdr),
      .aer_cfg_valid       (aer_cfg_valid),
      .aer_cfg_write       (aer_cfg_write),
      .aer_cfg_func        (aer_cfg_func),
      .aer_cfg_reg         (aer_cfg_reg),
      .aer_cfg_be          (aer_cfg_be),
      .aer_cfg_data        (aer_cfg_data),
      .aer_cfg_done        (aer_cfg_done),
      .aer_cfg_rdata       (aer_cfg_rdata),
      .sta_clr_valid       (sta_clr_valid),
      .sta_clr_func        (sta_clr_func),
      .sta_clr_pci         (sta_clr_pci),
      .sta_clr_devsta      (sta_clr_devsta),
      .err_pci_status      (err_pci_status),
      .err_devsta          (err_devsta),
      .cfg_bus             (cfg_bus),
      .cfg_msix_en         (cfg_msix_en),
      .cfg_msix_mask       (cfg_msix_mask),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_vf_en           (cfg_vf_en),
      .cfg_num_vfs         (cfg_num_vfs),
      .cfg_err_en          (cfg_err_en),
      .cfg_serr_en         (cfg_serr_en),
      .if_fence            (if_fence),
      .func_reset_valid    (func_reset_valid),
      .func_reset_func     (func_reset_func),
      .aer_evt             (aer_evt),
      .msix_busy           (msix_busy)
  );

  // --------------------------------------------------------------------------
  // DOE unit
  // --------------------------------------------------------------------------
  spk_doe u_doe (
      .clk          (clk),
      .rst          (rst),
      .link_reset   (link_reset),
      .pf_reset     (pf_reset),
      .doe_cfg_valid(doe_cfg_valid),
      .doe_cfg_write(doe_cfg_write),
      .doe_cfg_reg  (doe_cfg_reg),
      .doe_cfg_be   (doe_cfg_be),
      .doe_cfg_data (doe_cfg_data),
      .doe_cfg_done (doe_cfg_done),
      .doe_cfg_rdata(doe_cfg_rdata),
      .doe_fw_valid (doe_fw_valid),
      .doe_fw_write (doe_fw_write),
      .doe_fw_addr  (doe_fw_addr),
      .doe_fw_wdata (doe_fw_wdata),
      .doe_fw_done  (doe_fw_done),
      .doe_fw_rdata (doe_fw_rdata),
      .doe_fw_evt   (doe_fw_evt),
      .doe_irq_valid(doe_irq_valid)
  );

endmodule
