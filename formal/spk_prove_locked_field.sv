// ============================================================================
// spk_prove_locked_field.sv : locked fields hold while CONFIG_LOCKED or RUN
// ============================================================================
`include "spk_defs.vh"

module spk_prove_locked_field #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter DATA_W   = `SPK_DATA_W
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    link_reset,
    // host configuration write at the router's first stage
    input wire                    host_valid,
    input wire [      FUNC_W-1:0] host_func,
    input wire [             9:0] host_reg,
    input wire [             3:0] host_be,
    input wire [            31:0] host_data,
    input wire [             7:0] host_bus,
    input wire                    host_write,
    input wire                    host_go,
    // firmware commands and hardware events
    input wire                    cmd_valid,
    input wire [   `SPK_OP_W-1:0] cmd_op,
    input wire [             7:0] cmd_func,
    input wire [             7:0] cmd_stream,
    input wire                    cmd_arg,
    input wire                    rx_sfail_valid,
    input wire [    STREAM_W-1:0] rx_sfail_stream,
    input wire [`SPK_SFAIL_W-1:0] rx_sfail_cause,

    // answers of the AER and DOE registers and the error status bits
    input wire                    aer_cfg_done,
    input wire [            31:0] aer_cfg_rdata,
    input wire                    doe_cfg_done,
    input wire [            31:0] doe_cfg_rdata,
    input wire [    FUNC_N*5-1:0] err_pci_status,
    input wire [    FUNC_N*3-1:0] err_devsta,
    input wire                    tx_sfail_valid,
    input wire [    STREAM_W-1:0] tx_sfail_stream,
    input wire [`SPK_SFAIL_W-1:0] tx_sfail_cause,
    input wire [      FUNC_N-1:0] txq_busy,
    input wire [      FUNC_N-1:0] dma_busy,
    input wire [      FUNC_N-1:0] dma_axi_busy,
    input wire [      FUNC_N-1:0] other_rx_busy,
    input wire [      FUNC_N-1:0] mmio_busy,
    input wire [  (1<<KEY_W)-1:0] rx_key_valid,
    input wire [  (1<<KEY_W)-1:0] tx_key_valid,
    input wire                    kz_busy,
    input wire [      FUNC_N-1:0] scrub_ack,
    input wire                    cpl_ready,
    input wire                    snap_rd_valid,
    input wire [      FUNC_W-1:0] snap_rd_func,
    input wire [             2:0] snap_rd_word
);

  // --------------------------------------------------------------------------
  // Reset at the first cycle
  // --------------------------------------------------------------------------
  reg init_reg = 1'b1;
  always @(posedge clk) init_reg <= 1'b0;
  always @* if (init_reg) assume (rst);

  // --------------------------------------------------------------------------
  // Router model
  // --------------------------------------------------------------------------
  // One configuration request at a time is held between the filter decision
  // and its application. The router counts it as busy receive traffic of its
  // function, so LOCK cannot take its snapshot while it is pending. A request
  // of a held function waits at the filter port.
  wire [`SPK_WF_W-1:0] wf_decision;
  wire wf_vfs;
  wire wf_all;
  wire wf_flr;
  wire cfg_req_ready;
  wire [FUNC_N-1:0] if_rx_hold;

  reg pend_reg;
  reg pend_write_reg;
  reg [FUNC_W-1:0] pend_func_reg;
  reg [9:0] pend_reg_reg;
  reg [3:0] pend_be_reg;
  reg [31:0] pend_data_reg;
  reg [7:0] pend_bus_reg;
  reg [`SPK_WF_W-1:0] pend_wf_reg;
  reg evt_valid_reg;
  reg [FUNC_W-1:0] evt_func_reg;
  reg evt_vfs_reg;
  reg evt_all_reg;
  reg evt_flr_reg;

  wire wf_valid = host_valid && host_write && !pend_reg;
  wire take = host_valid && !pend_reg && !rst && !link_reset && !if_rx_hold[host_func];
  wire cfg_req_valid = pend_reg && host_go;
  wire evt_now = take && host_write && ((wf_decision == `SPK_WF_ERROR) || wf_vfs || wf_all);

  always @(posedge clk) begin
    if (rst || link_reset) begin
      pend_reg      <= 1'b0;
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= evt_now;
      if (take) begin
        pend_reg <= 1'b1;
      end else if (cfg_req_valid && cfg_req_ready) begin
        pend_reg <= 1'b0;
      end
    end
    if (take) begin
      pend_write_reg <= host_write;
      pend_func_reg  <= host_func;
      pend_reg_reg   <= host_reg;
      pend_be_reg    <= host_be;
      pend_data_reg  <= host_data;
      pend_bus_reg   <= host_bus;
      pend_wf_reg    <= host_write ? wf_decision : `SPK_WF_ALLOW;
    end
    evt_func_reg <= host_func;
    evt_vfs_reg  <= wf_vfs;
    evt_all_reg  <= wf_all;
    evt_flr_reg  <= wf_flr;
  end

  reg [FUNC_N-1:0] pend_busy;
  reg [FUNC_N-1:0] port_busy;
  wire [FUNC_N-1:0] cfg_rx_busy;
  wire              cfg_reset_pend;
  integer b;
  always @* begin
    for (b = 0; b < FUNC_N; b = b + 1) begin
      pend_busy[b] = (pend_reg && (pend_func_reg == b)) || (evt_valid_reg && (evt_func_reg == b));
      port_busy[b] = host_valid && !pend_reg && (host_func == b);
    end
  end
  wire [FUNC_N-1:0] rx_busy = other_rx_busy | pend_busy;

  // --------------------------------------------------------------------------
  // Accelerator scrub handshake
  // --------------------------------------------------------------------------
  wire [FUNC_N-1:0] scrub_req;
  reg  [FUNC_N-1:0] scrub_req_reg;
  reg  [FUNC_N-1:0] scrub_ack_reg;

  always @(posedge clk) begin
    scrub_req_reg <= scrub_req;
    scrub_ack_reg <= scrub_ack;
  end

  always @* begin
    if (init_reg) begin
      assume (scrub_ack == {FUNC_N{1'b0}});
    end else begin
      assume (((scrub_ack & ~scrub_ack_reg) & ~scrub_req_reg) == {FUNC_N{1'b0}});
      assume (((~scrub_ack & scrub_ack_reg) & scrub_req_reg) == {FUNC_N{1'b0}});
    end
  end

  // --------------------------------------------------------------------------
  // Configuration space and interface state
  // --------------------------------------------------------------------------
  wire [FUNC_N*`SPK_IF_W-1:0] if_state;
  wire [          FUNC_N-1:0] if_bound;
  wire [ FUNC_N*STREAM_W-1:0] if_stream;
  wire                        flr_start_valid;
  wire [          FUNC_W-1:0] flr_start_func;
  wire                        flr_evt_valid;
  wire [          FUNC_W-1:0] flr_evt_func;
  wire                        vfe_clear_evt;
  wire                        flr_reset_valid;
  wire [          FUNC_W-1:0] flr_reset_func;
  wire                        flr_reset_ready;
  wire                        snap_req_valid;
  wire [          FUNC_W-1:0] snap_req_func;
  wire                        snap_req_ready;
  wire [                 7:0] cfg_bus;
  wire [          FUNC_N-1:0] cfg_mem_en;
  wire [          FUNC_N-1:0] cfg_bm_en;
  wire [        3*FUNC_N-1:0] cfg_mps;
  wire [        3*FUNC_N-1:0] cfg_mrrs;
  wire [          FUNC_N-1:0] cfg_relaxed_en;
  wire [                63:0] cfg_pf_bar0;
  wire [                63:0] cfg_vf_bar0;
  wire                        cfg_vf_en;
  wire                        cfg_vf_mse;
  wire [                15:0] cfg_num_vfs;

  /* verilator lint_off PINCONNECTEMPTY */
  spk_cfg #(
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_W(STREAM_W),
      .DATA_W  (DATA_W)
  ) u_cfg (
      .clk                  (clk),
      .rst                  (rst),
      .link_reset           (link_reset),
      .wf_valid             (wf_valid),
      .wf_func              (host_func),
      .wf_reg               (host_reg),
      .wf_be                (host_be),
      .wf_data              (host_data),
      .wf_bus               (host_bus),
      .wf_decision          (wf_decision),
      .wf_vfs               (wf_vfs),
      .wf_all               (wf_all),
      .wf_flr               (wf_flr),
      .flr_start_valid      (flr_start_valid),
      .flr_start_func       (flr_start_func),
      .cfg_req_valid        (cfg_req_valid),
      .cfg_req_ready        (cfg_req_ready),
      .cfg_req_write        (pend_write_reg),
      .cfg_req_func         (pend_func_reg),
      .cfg_req_reg          (pend_reg_reg),
      .cfg_req_be           (pend_be_reg),
      .cfg_req_data         (pend_data_reg),
      .cfg_req_reqid        (16'd0),
      .cfg_req_tag          (8'd0),
      .cfg_req_attr         (3'd0),
      .cfg_req_tc           (3'd0),
      .cfg_req_wf           (pend_wf_reg),
      .cfg_req_bus          (pend_bus_reg),
      .cfg_cpl_tx_valid     (),
      .cfg_cpl_tx_ready     (cpl_ready),
      .cfg_cpl_tx_func      (),
      .cfg_cpl_tx_hdr       (),
      .cfg_cpl_tx_h4        (),
      .cfg_cpl_tx_len_dw    (),
      .cfg_cpl_tx_data      (),
      .cfg_cpl_tx_data_valid(),
      .cfg_cpl_tx_data_ready(cpl_ready),
      .cfg_cpl_tx_data_last (),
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
      .snap_rd_done         (),
      .snap_rd_data         (),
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
      .cfg_msix_en          (),
      .cfg_msix_mask        (),
      .cfg_err_en           (),
      .cfg_serr_en          (),
      .func_reset_valid     (),
      .func_reset_func      (),
      .aer_cfg_valid        (),
      .aer_cfg_write        (),
      .aer_cfg_func         (),
      .aer_cfg_reg          (),
      .aer_cfg_be           (),
      .aer_cfg_data         (),
      .aer_cfg_done         (aer_cfg_done),
      .aer_cfg_rdata        (aer_cfg_rdata),
      .doe_cfg_valid        (),
      .doe_cfg_write        (),
      .doe_cfg_reg          (),
      .doe_cfg_be           (),
      .doe_cfg_data         (),
      .doe_cfg_done         (doe_cfg_done),
      .doe_cfg_rdata        (doe_cfg_rdata),
      .sta_clr_valid        (),
      .sta_clr_func         (),
      .sta_clr_pci          (),
      .sta_clr_devsta       (),
      .err_pci_status       (err_pci_status),
      .err_devsta           (err_devsta)
  );

  spk_tdi #(
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W)
  ) u_tdi (
      .clk            (clk),
      .rst            (rst),
      .link_reset     (link_reset),
      .cmd_valid      (cmd_valid),
      .cmd_op         (cmd_op),
      .cmd_func       (cmd_func),
      .cmd_stream     (cmd_stream),
      .cmd_arg        (cmd_arg),
      .cmd_busy       (),
      .cmd_done       (),
      .cmd_status     (),
      .err_evt_valid  (evt_valid_reg),
      .err_evt_func   (evt_func_reg),
      .err_evt_vfs    (evt_vfs_reg),
      .err_evt_all    (evt_all_reg),
      .err_evt_flr    (evt_flr_reg),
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
      .txq_busy       (txq_busy | cfg_rx_busy),
      .dma_busy       (dma_busy),
      .dma_axi_busy   (dma_axi_busy),
      .rx_busy        (rx_busy),
      .mmio_busy      (mmio_busy),
      .rx_busy_next   (port_busy),
      .msix_take      ({FUNC_N{1'b0}}),
      .cfg_reset_pend (cfg_reset_pend),
      .rx_key_valid   (rx_key_valid),
      .tx_key_valid   (tx_key_valid),
      .kz_valid       (),
      .kz_all         (),
      .kz_stream      (),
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
      .if_fence       (),
      .if_dma_block   (),
      .if_rx_block    (),
      .if_rx_hold     (if_rx_hold),
      .if_cause       (),
      .if_wait        (),
      .if_quiescent   (),
      .stream_active  (),
      .stream_failed  (),
      .stream_tx_set  (),
      .stream_cause   (),
      .evt_if_error   (),
      .evt_stream_fail(),
      .evt_scrub_done ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Locked fields of each function
  // --------------------------------------------------------------------------
  // The PF owns its BAR0. A VF sees the PF's SR-IOV fields through its MSE,
  // its BAR base and its existence. Every function depends on the bus number.
  localparam FIELD_W = 8 + 1 + 1 + 3 + 3 + 1 + 64 + 1 + 1 + 16;

  reg     [FIELD_W-1:0] field           [0:FUNC_N-1];
  reg     [FIELD_W-1:0] field_reg       [0:FUNC_N-1];
  reg     [ FUNC_N-1:0] locked;
  reg     [ FUNC_N-1:0] locked_reg;
  reg                   past_reg = 1'b0;

  integer               f;
  always @* begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      locked[f] = (if_state[f*`SPK_IF_W+:`SPK_IF_W] == `SPK_IF_LOCKED) ||
          (if_state[f*`SPK_IF_W+:`SPK_IF_W] == `SPK_IF_RUN);
      if (f == 0) begin
        field[f] = {
          cfg_bus,
          cfg_mem_en[f],
          cfg_bm_en[f],
          cfg_mps[3*f+:3],
          cfg_mrrs[3*f+:3],
          cfg_relaxed_en[f],
          cfg_pf_bar0,
          1'b0,
          1'b0,
          16'd0
        };
      end else begin
        field[f] = {
          cfg_bus,
          cfg_mem_en[f],
          cfg_bm_en[f],
          cfg_mps[3*f+:3],
          cfg_mrrs[3*f+:3],
          cfg_relaxed_en[f],
          cfg_vf_bar0,
          cfg_vf_en,
          cfg_vf_mse,
          cfg_num_vfs
        };
      end
    end
  end

  always @(posedge clk) begin
    past_reg   <= !rst;
    locked_reg <= locked;
    for (f = 0; f < FUNC_N; f = f + 1) begin
      field_reg[f] <= field[f];
    end
  end

  // --------------------------------------------------------------------------
  // Property
  // --------------------------------------------------------------------------
  always @* begin
    if (past_reg && !rst) begin
      for (f = 0; f < FUNC_N; f = f + 1) begin
        if (locked_reg[f] && locked[f]) begin
          assert (field[f] == field_reg[f]);
        end
        cover (locked_reg[f] && locked[f] && (if_state[f*`SPK_IF_W+:`SPK_IF_W] == `SPK_IF_RUN));
      end
    end
  end

endmodule
