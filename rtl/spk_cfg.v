// ============================================================================
// spk_cfg.v : configuration space of the PF and every VF
// ============================================================================
`include "spk_defs.vh"

module spk_cfg #(
    parameter        FUNC_N    = `SPK_FUNC_N,
    parameter        FUNC_W    = `SPK_FUNC_W,
    parameter        STREAM_W  = `SPK_STREAM_W,
    parameter        DATA_W    = `SPK_DATA_W,
    parameter [15:0] VENDOR_ID = 16'h1234
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // write filter, combinational for the router's first stage
    input  wire                 wf_valid,
    input  wire [   FUNC_W-1:0] wf_func,
    input  wire [          9:0] wf_reg,
    input  wire [          3:0] wf_be,
    input  wire [         31:0] wf_data,
    input  wire [          7:0] wf_bus,
    output wire [`SPK_WF_W-1:0] wf_decision,
    output wire                 wf_vfs,
    output wire                 wf_all,
    output wire                 wf_flr,

    // Initiate FLR of an unlocked function, taken from the write filter
    output wire              flr_start_valid,
    output wire [FUNC_W-1:0] flr_start_func,

    // configuration requests from the router
    input  wire                 cfg_req_valid,
    output wire                 cfg_req_ready,
    input  wire                 cfg_req_write,
    input  wire [   FUNC_W-1:0] cfg_req_func,
    input  wire [          9:0] cfg_req_reg,
    input  wire [          3:0] cfg_req_be,
    input  wire [         31:0] cfg_req_data,
    input  wire [         15:0] cfg_req_reqid,
    input  wire [          7:0] cfg_req_tag,
    input  wire [          2:0] cfg_req_attr,
    input  wire [          2:0] cfg_req_tc,
    input  wire [`SPK_WF_W-1:0] cfg_req_wf,
    input  wire [          7:0] cfg_req_bus,

    // completions to the transmit completion queue
    output wire              cfg_cpl_tx_valid,
    input  wire              cfg_cpl_tx_ready,
    output wire [FUNC_W-1:0] cfg_cpl_tx_func,
    output wire [     127:0] cfg_cpl_tx_hdr,
    output wire              cfg_cpl_tx_h4,
    output wire [      10:0] cfg_cpl_tx_len_dw,
    output wire [DATA_W-1:0] cfg_cpl_tx_data,
    output wire              cfg_cpl_tx_data_valid,
    input  wire              cfg_cpl_tx_data_ready,
    output wire              cfg_cpl_tx_data_last,

    // interface state and events
    input  wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input  wire [          FUNC_N-1:0] if_bound,
    input  wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input  wire [          FUNC_N-1:0] dma_busy,
    output wire                        flr_evt_valid,
    output wire [          FUNC_W-1:0] flr_evt_func,
    output wire                        vfe_clear_evt,
    input  wire                        flr_reset_valid,
    input  wire [          FUNC_W-1:0] flr_reset_func,
    output wire                        flr_reset_ready,
    input  wire                        snap_req_valid,
    input  wire [          FUNC_W-1:0] snap_req_func,
    output wire                        snap_req_ready,
    output wire [          FUNC_N-1:0] cfg_rx_busy,
    output wire                        cfg_reset_pend,
    output wire                        func_reset_valid,
    output wire [          FUNC_W-1:0] func_reset_func,

    // snapshot readback for firmware
    input  wire              snap_rd_valid,
    input  wire [FUNC_W-1:0] snap_rd_func,
    input  wire [       2:0] snap_rd_word,
    output wire              snap_rd_done,
    output wire [      31:0] snap_rd_data,

    // fields for the datapath
    output wire [         7:0] cfg_bus,
    output wire [  FUNC_N-1:0] cfg_mem_en,
    output wire [  FUNC_N-1:0] cfg_bm_en,
    output wire [3*FUNC_N-1:0] cfg_mps,
    output wire [3*FUNC_N-1:0] cfg_mrrs,
    output wire [  FUNC_N-1:0] cfg_relaxed_en,
    output wire [        63:0] cfg_pf_bar0,
    output wire [        63:0] cfg_vf_bar0,
    output wire                cfg_vf_en,
    output wire                cfg_vf_mse,
    output wire [        15:0] cfg_num_vfs,
    output wire [  FUNC_N-1:0] cfg_msix_en,
    output wire [  FUNC_N-1:0] cfg_msix_mask,
    output wire [FUNC_N*4-1:0] cfg_err_en,
    output wire                cfg_serr_en,

    // AER capability of every function
    output wire              aer_cfg_valid,
    output wire              aer_cfg_write,
    output wire [FUNC_W-1:0] aer_cfg_func,
    output wire [       3:0] aer_cfg_reg,
    output wire [       3:0] aer_cfg_be,
    output wire [      31:0] aer_cfg_data,
    input  wire              aer_cfg_done,
    input  wire [      31:0] aer_cfg_rdata,

    // DOE capability of the PF
    output wire        doe_cfg_valid,
    output wire        doe_cfg_write,
    output wire [ 2:0] doe_cfg_reg,
    output wire [ 3:0] doe_cfg_be,
    output wire [31:0] doe_cfg_data,
    input  wire        doe_cfg_done,
    input  wire [31:0] doe_cfg_rdata,

    // error bits of PCI_STATUS and PCI_EXP_DEVSTA
    output wire                sta_clr_valid,
    output wire [  FUNC_W-1:0] sta_clr_func,
    output wire [         4:0] sta_clr_pci,
    output wire [         2:0] sta_clr_devsta,
    input  wire [FUNC_N*5-1:0] err_pci_status,
    input  wire [FUNC_N*3-1:0] err_devsta
);

  localparam IFW = `SPK_IF_W;
  localparam DCW = 9;

  // --------------------------------------------------------------------------
  // Nets between the parts
  // --------------------------------------------------------------------------
  // operated request
  wire                 write_cycle;
  wire [   FUNC_W-1:0] op_func;
  wire                 op_write;
  wire [          9:0] op_reg;
  wire [          3:0] op_be;
  wire [         31:0] op_data;
  wire [`SPK_WF_W-1:0] op_wf;
  wire [          7:0] op_bus;
  wire                 reset_valid;
  wire [   FUNC_W-1:0] reset_func;
  wire [         15:0] row_gen;

  // second decision
  wire                 apply;
  wire                 capture;
  wire                 vfe_clear;
  wire                 flr_write;
  wire                 flr_in_error;
  wire                 flr_unlocked;

  // register file
  wire [           7:0] bus;
  wire                  pf_mem_en;
  wire [           2:0] pf_cmd_misc;
  wire [           7:0] pf_cache;
  wire [           7:0] pf_intline;
  wire [          63:0] pf_bar;
  wire [          15:0] pf_lnkctl;
  wire                  vf_en;
  wire                  vf_mse;
  wire                  ari;
  wire [          15:0] num_vfs;
  wire [          10:0] page_size;
  wire [          63:0] vf_bar;
  wire [    FUNC_N-1:0] bm_en;
  wire [FUNC_N*DCW-1:0] devctl;
  wire [  FUNC_N*5-1:0] devctl2;
  wire [    FUNC_N-1:0] msix_en;
  wire [    FUNC_N-1:0] msix_mask;
  wire [  FUNC_N*4-1:0] err_en;
  wire                  any_locked;
  wire                  any_vf_locked;

  // operated function
  wire                sel_pf;
  wire [     IFW-1:0] sel_state;
  wire                sel_bound;
  wire [STREAM_W-1:0] sel_stream;
  wire                sel_busy;
  wire                sel_bm;
  wire [     DCW-1:0] sel_dc;
  wire [         4:0] sel_dc2;
  wire                sel_msix_en;
  wire                sel_msix_mask;
  wire [         3:0] sel_err_en;
  wire [         4:0] sel_err_pci;
  wire [         2:0] sel_err_devsta;
  wire [        47:0] sel_vf_base;

  // read image
  wire [11:0] devctl_locked;
  wire [31:0] read_image;

  // --------------------------------------------------------------------------
  // Write filter
  // --------------------------------------------------------------------------
  spk_cfg_filter #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W)
  ) u_filter (
      .wf_valid       (wf_valid),
      .wf_func        (wf_func),
      .wf_reg         (wf_reg),
      .wf_be          (wf_be),
      .wf_data        (wf_data),
      .wf_bus         (wf_bus),
      .if_state       (if_state),
      .any_locked     (any_locked),
      .any_vf_locked  (any_vf_locked),
      .bus            (bus),
      .pf_mem_en      (pf_mem_en),
      .pf_bar         (pf_bar),
      .bm_en          (bm_en),
      .devctl         (devctl),
      .devctl2        (devctl2),
      .vf_en          (vf_en),
      .vf_mse         (vf_mse),
      .ari            (ari),
      .num_vfs        (num_vfs),
      .page_size      (page_size),
      .vf_bar         (vf_bar),
      .wf_decision    (wf_decision),
      .wf_vfs         (wf_vfs),
      .wf_all         (wf_all),
      .wf_flr         (wf_flr),
      .wf_flr_unlocked(flr_unlocked)
  );

  // The reset of an unlocked function is fenced from the filter, as fast as a
  // locked-field write. The filter port holds a stalled write for several
  // cycles, so the event can repeat, and the reset itself waits for the write
  // to be applied (flr_evt) before it finishes.
  reg              flr_start_reg;
  reg [FUNC_W-1:0] flr_start_func_reg;

  always @(posedge clk) begin
    if (rst) begin
      flr_start_reg <= 1'b0;
    end else begin
      flr_start_reg <= flr_unlocked && !link_reset;
    end
  end

  always @(posedge clk) begin
    if (flr_unlocked) begin
      flr_start_func_reg <= wf_func;
    end
  end

  assign flr_start_valid = flr_start_reg;
  assign flr_start_func  = flr_start_func_reg;

  // --------------------------------------------------------------------------
  // Request engine
  // --------------------------------------------------------------------------
  spk_cfg_engine #(
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .DATA_W(DATA_W)
  ) u_engine (
      .clk                  (clk),
      .rst                  (rst),
      .link_reset           (link_reset),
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
      .flr_evt_valid        (flr_evt_valid),
      .flr_evt_func         (flr_evt_func),
      .vfe_clear_evt        (vfe_clear_evt),
      .flr_reset_valid      (flr_reset_valid),
      .flr_reset_func       (flr_reset_func),
      .flr_reset_ready      (flr_reset_ready),
      .snap_req_valid       (snap_req_valid),
      .snap_req_func        (snap_req_func),
      .snap_req_ready       (snap_req_ready),
      .req_busy             (cfg_rx_busy),
      .reset_pend           (cfg_reset_pend),
      .func_reset_valid     (func_reset_valid),
      .func_reset_func      (func_reset_func),
      .snap_rd_valid        (snap_rd_valid),
      .snap_rd_func         (snap_rd_func),
      .snap_rd_word         (snap_rd_word),
      .snap_rd_done         (snap_rd_done),
      .snap_rd_data         (snap_rd_data),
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
      .write_cycle          (write_cycle),
      .op_func              (op_func),
      .op_write             (op_write),
      .op_reg               (op_reg),
      .op_be                (op_be),
      .op_data              (op_data),
      .op_wf                (op_wf),
      .op_bus               (op_bus),
      .reset_valid          (reset_valid),
      .reset_func           (reset_func),
      .row_gen              (row_gen),
      .apply                (apply),
      .capture              (capture),
      .vfe_clear            (vfe_clear),
      .flr_write            (flr_write),
      .flr_in_error         (flr_in_error),
      .read_image           (read_image),
      .devctl_locked        (devctl_locked),
      .sel_pf               (sel_pf),
      .sel_bm               (sel_bm),
      .sel_dc2              (sel_dc2),
      .sel_vf_base          (sel_vf_base),
      .bus                  (bus),
      .pf_mem_en            (pf_mem_en),
      .pf_base              (pf_bar[63:16]),
      .vf_en                (vf_en),
      .vf_mse               (vf_mse),
      .ari                  (ari),
      .num_vfs              (num_vfs),
      .page_size            (page_size),
      .vf_base              (vf_bar[63:16])
  );

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------
  spk_cfg_regs #(
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_W(STREAM_W)
  ) u_regs (
      .clk           (clk),
      .rst           (rst),
      .link_reset    (link_reset),
      .write_cycle   (write_cycle),
      .op_func       (op_func),
      .op_write      (op_write),
      .op_reg        (op_reg),
      .op_be         (op_be),
      .op_data       (op_data),
      .op_wf         (op_wf),
      .op_bus        (op_bus),
      .read_image    (read_image),
      .apply         (apply),
      .capture       (capture),
      .vfe_clear     (vfe_clear),
      .flr_write     (flr_write),
      .flr_in_error  (flr_in_error),
      .reset_valid   (reset_valid),
      .reset_func    (reset_func),
      .if_state      (if_state),
      .if_bound      (if_bound),
      .if_stream     (if_stream),
      .dma_busy      (dma_busy),
      .err_pci_status(err_pci_status),
      .err_devsta    (err_devsta),
      .bus           (bus),
      .pf_mem_en     (pf_mem_en),
      .pf_cmd_misc   (pf_cmd_misc),
      .pf_cache      (pf_cache),
      .pf_intline    (pf_intline),
      .pf_bar        (pf_bar),
      .pf_lnkctl     (pf_lnkctl),
      .vf_en         (vf_en),
      .vf_mse        (vf_mse),
      .ari           (ari),
      .num_vfs       (num_vfs),
      .page_size     (page_size),
      .vf_bar        (vf_bar),
      .bm_en         (bm_en),
      .devctl        (devctl),
      .devctl2       (devctl2),
      .msix_en       (msix_en),
      .msix_mask     (msix_mask),
      .err_en        (err_en),
      .any_locked    (any_locked),
      .any_vf_locked (any_vf_locked),
      .sel_pf        (sel_pf),
      .sel_state     (sel_state),
      .sel_bound     (sel_bound),
      .sel_stream    (sel_stream),
      .sel_busy      (sel_busy),
      .sel_bm        (sel_bm),
      .sel_dc        (sel_dc),
      .sel_dc2       (sel_dc2),
      .sel_msix_en   (sel_msix_en),
      .sel_msix_mask (sel_msix_mask),
      .sel_err_en    (sel_err_en),
      .sel_err_pci   (sel_err_pci),
      .sel_err_devsta(sel_err_devsta),
      .sel_vf_base   (sel_vf_base)
  );

  // --------------------------------------------------------------------------
  // Read image of the operated function
  // --------------------------------------------------------------------------
  spk_cfg_image #(
      .FUNC_N   (FUNC_N),
      .STREAM_W (STREAM_W),
      .DATA_W   (DATA_W),
      .VENDOR_ID(VENDOR_ID)
  ) u_image (
      .reg_index    (op_reg),
      .sel_pf       (sel_pf),
      .sel_state    (sel_state),
      .sel_bound    (sel_bound),
      .sel_stream   (sel_stream),
      .sel_busy     (sel_busy),
      .sel_bm       (sel_bm),
      .sel_dc       (sel_dc),
      .sel_dc2      (sel_dc2),
      .sel_msix_en  (sel_msix_en),
      .sel_msix_mask(sel_msix_mask),
      .sel_err_en   (sel_err_en),
      .sel_err_pci  (sel_err_pci),
      .sel_err_dev  (sel_err_devsta),
      .row_gen      (row_gen),
      .pf_mem_en    (pf_mem_en),
      .pf_cmd_misc  (pf_cmd_misc),
      .pf_cache     (pf_cache),
      .pf_intline   (pf_intline),
      .pf_base      (pf_bar[63:20]),
      .pf_lnkctl    (pf_lnkctl),
      .vf_en        (vf_en),
      .vf_mse       (vf_mse),
      .ari          (ari),
      .num_vfs      (num_vfs),
      .page_size    (page_size),
      .vf_base      (vf_bar[63:16]),
      .devctl_locked(devctl_locked),
      .read_image   (read_image)
  );

  // --------------------------------------------------------------------------
  // Fields for the datapath
  // --------------------------------------------------------------------------
  genvar q;
  generate
    for (q = 0; q < FUNC_N; q = q + 1) begin : g_fields
      assign cfg_mps[3*q+:3]   = {2'b00, devctl[q*DCW+1]};
      assign cfg_mrrs[3*q+:3]  = devctl[q*DCW+6+:3];
      assign cfg_relaxed_en[q] = devctl[q*DCW];
      if (q == 0) begin : g_pf
        assign cfg_mem_en[q] = pf_mem_en;
      end else begin : g_vf
        assign cfg_mem_en[q] = vf_mse;
      end
    end
  endgenerate

  assign cfg_bus       = bus;
  assign cfg_bm_en     = bm_en;
  assign cfg_pf_bar0   = {pf_bar[63:20], 20'd0};
  assign cfg_vf_bar0   = {vf_bar[63:16], 16'd0};
  assign cfg_vf_en     = vf_en;
  assign cfg_vf_mse    = vf_mse;
  assign cfg_num_vfs   = num_vfs;
  assign cfg_msix_en   = msix_en;
  assign cfg_msix_mask = msix_mask;
  assign cfg_err_en    = err_en;
  assign cfg_serr_en   = pf_cmd_misc[1];

endmodule
