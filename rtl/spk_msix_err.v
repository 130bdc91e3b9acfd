// ============================================================================
// spk_msix_err.v : MSI-X and error unit
// ============================================================================
`include "spk_defs.vh"

module spk_msix_err #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter EVT_N  = 6
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // interrupt requests from the accelerator
    input  wire                     s_msix_valid,
    output wire                     s_msix_ready,
    input  wire [              7:0] s_msix_func,
    input  wire [`SPK_VECTOR_W-1:0] s_msix_vector,

    // PF vector 0 request from the DOE capability
    input wire doe_irq_valid,

    // host table and PBA requests, in receive order
    input  wire              mx_req_valid,
    output wire              mx_req_ready,
    input  wire              mx_req_write,
    input  wire [FUNC_W-1:0] mx_req_func,
    input  wire [      19:2] mx_req_addr,
    input  wire [      10:0] mx_req_len_dw,
    input  wire [       3:0] mx_req_fbe,
    input  wire [       3:0] mx_req_lbe,
    input  wire [      63:0] mx_req_data,
    input  wire [      15:0] mx_req_reqid,
    input  wire [       7:0] mx_req_tag,
    input  wire [       2:0] mx_req_attr,
    input  wire [       2:0] mx_req_tc,
    input  wire [     127:0] mx_req_hdr,

    // host completions toward the completion queue
    output wire              mx_cpl_tx_valid,
    input  wire              mx_cpl_tx_ready,
    output wire [FUNC_W-1:0] mx_cpl_tx_func,
    output wire [     127:0] mx_cpl_tx_hdr,
    output wire              mx_cpl_tx_h4,
    output wire [      10:0] mx_cpl_tx_len_dw,
    output wire [DATA_W-1:0] mx_cpl_tx_data,
    output wire              mx_cpl_tx_data_valid,
    input  wire              mx_cpl_tx_data_ready,
    output wire              mx_cpl_tx_data_last,

    // interrupt writes and messages toward the posted queue
    output wire              mx_p_tx_valid,
    input  wire              mx_p_tx_ready,
    output wire [FUNC_W-1:0] mx_p_tx_func,
    output wire [     127:0] mx_p_tx_hdr,
    output wire              mx_p_tx_h4,
    output wire [      10:0] mx_p_tx_len_dw,
    output wire [DATA_W-1:0] mx_p_tx_data,
    output wire              mx_p_tx_data_valid,
    input  wire              mx_p_tx_data_ready,
    output wire              mx_p_tx_data_last,

    // error events, one per lane and cycle
    input wire [       EVT_N-1:0] evt_valid,
    input wire [EVT_N*FUNC_W-1:0] evt_func,
    input wire [     EVT_N*4-1:0] evt_code,
    input wire [   EVT_N*128-1:0] evt_hdr,

    // AER capability access
    input  wire              aer_cfg_valid,
    input  wire              aer_cfg_write,
    input  wire [FUNC_W-1:0] aer_cfg_func,
    input  wire [       3:0] aer_cfg_reg,
    input  wire [       3:0] aer_cfg_be,
    input  wire [      31:0] aer_cfg_data,
    output wire              aer_cfg_done,
    output wire [      31:0] aer_cfg_rdata,

    // PCI_STATUS [15:11] and PCI_EXP_DEVSTA [3:1] of every function
    input  wire                sta_clr_valid,
    input  wire [  FUNC_W-1:0] sta_clr_func,
    input  wire [         4:0] sta_clr_pci,
    input  wire [         2:0] sta_clr_devsta,
    output wire [FUNC_N*5-1:0] err_pci_status,
    output wire [FUNC_N*3-1:0] err_devsta,

    // function state
    input wire [         7:0] cfg_bus,
    input wire [  FUNC_N-1:0] cfg_msix_en,
    input wire [  FUNC_N-1:0] cfg_msix_mask,
    input wire [  FUNC_N-1:0] cfg_bm_en,
    input wire                cfg_vf_en,
    input wire [        15:0] cfg_num_vfs,
    input wire [FUNC_N*4-1:0] cfg_err_en,
    input wire                cfg_serr_en,
    input wire [  FUNC_N-1:0] if_fence,
    input wire                func_reset_valid,
    input wire [  FUNC_W-1:0] func_reset_func,

    // firmware summary and quiescence
    output wire              aer_evt,
    output wire [FUNC_N-1:0] msix_busy
);

  localparam POST_N = 4;
  localparam POST_W = 3;

  // --------------------------------------------------------------------------
  // VF Enable clear
  // --------------------------------------------------------------------------
  reg vf_en_reg;

  always @(posedge clk) begin
    if (rst || link_reset) vf_en_reg <= 1'b0;
    else vf_en_reg <= cfg_vf_en;
  end

  wire              vf_reset_all = vf_en_reg && !cfg_vf_en;

  // --------------------------------------------------------------------------
  // Table and interrupts
  // --------------------------------------------------------------------------
  wire              irq_push_valid;
  wire [FUNC_W-1:0] irq_push_func;
  wire [      63:2] irq_push_addr;
  wire [      31:0] irq_push_data;
  wire [POST_W-1:0] post_count;
  wire              msg_valid;
  wire              msg_ready;
  wire              msg_fatal;
  wire              irq_issue;
  wire              post_room;
  wire              abort_evt_valid;
  wire [FUNC_W-1:0] abort_evt_func;
  wire              abort_evt_write;
  wire [     127:0] abort_evt_hdr;
  wire [FUNC_N-1:0] table_busy;
  wire [FUNC_N-1:0] post_busy;

  spk_msix_err_table #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .POST_N(POST_N),
      .POST_W(POST_W)
  ) u_table (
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
      .irq_push_valid      (irq_push_valid),
      .irq_push_func       (irq_push_func),
      .irq_push_addr       (irq_push_addr),
      .irq_push_data       (irq_push_data),
      .post_count          (post_count),
      .msg_wait            (msg_valid),
      .irq_issue           (irq_issue),
      .post_room           (post_room),
      .abort_evt_valid     (abort_evt_valid),
      .abort_evt_func      (abort_evt_func),
      .abort_evt_write     (abort_evt_write),
      .abort_evt_hdr       (abort_evt_hdr),
      .cfg_bus             (cfg_bus),
      .cfg_msix_en         (cfg_msix_en),
      .cfg_msix_mask       (cfg_msix_mask),
      .cfg_bm_en           (cfg_bm_en),
      .cfg_vf_en           (cfg_vf_en),
      .cfg_num_vfs         (cfg_num_vfs),
      .if_fence            (if_fence),
      .func_reset_valid    (func_reset_valid),
      .func_reset_func     (func_reset_func),
      .vf_reset_all        (vf_reset_all),
      .table_busy          (table_busy)
  );

  // --------------------------------------------------------------------------
  // AER, with the table's own aborts on an extra lane
  // --------------------------------------------------------------------------
  wire [EVT_N:0] all_valid = {abort_evt_valid, evt_valid};
  wire [(EVT_N+1)*FUNC_W-1:0] all_func = {abort_evt_func, evt_func};
  wire [(EVT_N+1)*4-1:0] all_code = {abort_evt_write ? `SPK_EVT_MMIO_WR : `SPK_EVT_CA_SENT, evt_code};
  wire [(EVT_N+1)*128-1:0] all_hdr = {abort_evt_hdr, evt_hdr};

  spk_msix_err_aer #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .EVT_N (EVT_N + 1)
  ) u_aer (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .evt_valid       (all_valid),
      .evt_func        (all_func),
      .evt_code        (all_code),
      .evt_hdr         (all_hdr),
      .aer_cfg_valid   (aer_cfg_valid),
      .aer_cfg_write   (aer_cfg_write),
      .aer_cfg_func    (aer_cfg_func),
      .aer_cfg_reg     (aer_cfg_reg),
      .aer_cfg_be      (aer_cfg_be),
      .aer_cfg_data    (aer_cfg_data),
      .aer_cfg_done    (aer_cfg_done),
      .aer_cfg_rdata   (aer_cfg_rdata),
      .sta_clr_valid   (sta_clr_valid),
      .sta_clr_func    (sta_clr_func),
      .sta_clr_pci     (sta_clr_pci),
      .sta_clr_devsta  (sta_clr_devsta),
      .err_pci_status  (err_pci_status),
      .err_devsta      (err_devsta),
      .cfg_vf_en       (cfg_vf_en),
      .cfg_num_vfs     (cfg_num_vfs),
      .cfg_err_en      (cfg_err_en),
      .cfg_serr_en     (cfg_serr_en),
      .if_fence        (if_fence),
      .func_reset_valid(func_reset_valid),
      .func_reset_func (func_reset_func),
      .vf_reset_all    (vf_reset_all),
      .msg_valid       (msg_valid),
      .msg_ready       (msg_ready),
      .msg_fatal       (msg_fatal),
      .aer_evt         (aer_evt)
  );

  // --------------------------------------------------------------------------
  // Posted output
  // --------------------------------------------------------------------------
  spk_msix_err_post #(
      .DATA_W(DATA_W),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .POST_N(POST_N),
      .POST_W(POST_W)
  ) u_post (
      .clk               (clk),
      .rst               (rst),
      .link_reset        (link_reset),
      .irq_push_valid    (irq_push_valid),
      .irq_push_func     (irq_push_func),
      .irq_push_addr     (irq_push_addr),
      .irq_push_data     (irq_push_data),
      .irq_issue         (irq_issue),
      .post_room         (post_room),
      .msg_valid         (msg_valid),
      .msg_ready         (msg_ready),
      .msg_fatal         (msg_fatal),
      .post_count        (post_count),
      .mx_p_tx_valid     (mx_p_tx_valid),
      .mx_p_tx_ready     (mx_p_tx_ready),
      .mx_p_tx_func      (mx_p_tx_func),
      .mx_p_tx_hdr       (mx_p_tx_hdr),
      .mx_p_tx_h4        (mx_p_tx_h4),
      .mx_p_tx_len_dw    (mx_p_tx_len_dw),
      .mx_p_tx_data      (mx_p_tx_data),
      .mx_p_tx_data_valid(mx_p_tx_data_valid),
      .mx_p_tx_data_ready(mx_p_tx_data_ready),
      .mx_p_tx_data_last (mx_p_tx_data_last),
      .cfg_bus           (cfg_bus),
      .post_busy         (post_busy)
  );

  assign msix_busy = table_busy | post_busy;

endmodule
