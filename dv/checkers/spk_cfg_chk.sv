// ============================================================================
// spk_cfg_chk.sv : assertions bound to the configuration space
// ============================================================================
`include "spk_defs.vh"

module spk_cfg_chk #(
    parameter FUNC_N = `SPK_FUNC_N
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        link_reset,
    input wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire                        cfg_cpl_tx_valid,
    input wire                        cfg_cpl_tx_ready,
    input wire [               127:0] cfg_cpl_tx_hdr,
    input wire                        cfg_cpl_tx_data_valid,
    input wire                        cfg_cpl_tx_data_ready,
    input wire [                31:0] cpl_data_reg,
    input wire                        cfg_req_valid,
    input wire                        cfg_req_ready,
    input wire [          FUNC_N-1:0] cfg_rx_busy,
    input wire                        op_write,
    input wire                        wf_valid,
    input wire [       `SPK_WF_W-1:0] wf_decision,
    input wire [          FUNC_N-1:0] bm_reg,
    input wire [        FUNC_N*9-1:0] dc_reg,
    input wire [        FUNC_N*5-1:0] dc2_reg,
    input wire                        pf_mem_en_reg,
    input wire [                63:0] pf_bar_reg,
    input wire                        vf_en_reg,
    input wire                        vf_mse_reg,
    input wire                        ari_reg,
    input wire [                15:0] num_vfs_reg,
    input wire [                10:0] page_reg,
    input wire [                63:0] vf_bar_reg,
    input wire [                 7:0] bus_reg,
    input wire                        aer_cfg_valid,
    input wire                        aer_cfg_done,
    input wire                        doe_cfg_valid,
    input wire                        doe_cfg_done,
    input wire                        sta_clr_valid,
    input wire [                 4:0] sta_clr_pci,
    input wire [                 2:0] sta_clr_devsta,
    input wire                        func_reset_valid
);

  // --------------------------------------------------------------------------
  // Completion handshake
  // --------------------------------------------------------------------------
  // Previous-cycle copies stand in for $past and $stable, which read one
  // cycle early inside a |=> consequent in this simulator. A reset drops the
  // waiting completion, so the copies clear with it, or a one-cycle
  // link_reset would leave a wait that the next cycle no longer holds.
  logic         cpl_wait_q;
  logic         data_wait_q;
  logic [127:0] cpl_hdr_q;
  logic [ 31:0] cpl_data_q;
  always @(posedge clk) begin
    cpl_wait_q  <= cfg_cpl_tx_valid && !cfg_cpl_tx_ready && !rst && !link_reset;
    data_wait_q <= cfg_cpl_tx_data_valid && !cfg_cpl_tx_data_ready && !rst && !link_reset;
    cpl_hdr_q   <= cfg_cpl_tx_hdr;
    cpl_data_q  <= cpl_data_reg;
  end

  a_cpl_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    cpl_wait_q |-> cfg_cpl_tx_valid && cfg_cpl_tx_hdr == cpl_hdr_q);

  a_cpl_data_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    data_wait_q |-> cfg_cpl_tx_data_valid && cpl_data_reg == cpl_data_q);

  a_one_request :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    cfg_req_valid && cfg_req_ready |-> !cfg_cpl_tx_valid && !cfg_cpl_tx_data_valid);

  // Only a write in service makes a function busy, and only its own
  a_busy_write_only :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    cfg_rx_busy != '0 |-> op_write && $onehot(cfg_rx_busy));

  // --------------------------------------------------------------------------
  // AER and DOE accesses
  // --------------------------------------------------------------------------
  // An access is open from its valid to its done, and the completion of the
  // request waits for it.
  logic ext_open_q;
  logic ext_valid_q;
  logic func_reset_q;
  always @(posedge clk) begin
    if (rst || link_reset) begin
      ext_open_q <= 1'b0;
    end else if (aer_cfg_valid || doe_cfg_valid) begin
      ext_open_q <= 1'b1;
    end else if (aer_cfg_done || doe_cfg_done) begin
      ext_open_q <= 1'b0;
    end
    ext_valid_q  <= (aer_cfg_valid || doe_cfg_valid) && !rst && !link_reset;
    func_reset_q <= func_reset_valid;
  end

  a_ext_one_target :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    !(aer_cfg_valid && doe_cfg_valid));

  a_ext_pulse :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    ext_valid_q |-> !aer_cfg_valid && !doe_cfg_valid);

  a_ext_one_open :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    ext_open_q |-> !aer_cfg_valid && !doe_cfg_valid);

  a_ext_cpl_waits :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    (ext_open_q || aer_cfg_valid || doe_cfg_valid) |-> !cfg_cpl_tx_valid && !cfg_cpl_tx_data_valid);

  a_sta_clr_bits :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    sta_clr_valid |-> (|sta_clr_pci) || (|sta_clr_devsta));

  a_func_reset_pulse :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    func_reset_q |-> !func_reset_valid);

  a_decision_code :
  assert property (@(posedge clk) disable iff (rst) wf_valid |-> wf_decision != 2'd3);

  // --------------------------------------------------------------------------
  // Locked fields never change while LOCKED or RUN
  // --------------------------------------------------------------------------
  function automatic logic is_locked(input logic [`SPK_IF_W-1:0] state);
    return state == `SPK_IF_LOCKED || state == `SPK_IF_RUN;
  endfunction

  logic [FUNC_N-1:0] locked;
  always_comb begin
    for (int f = 0; f < FUNC_N; f++) begin
      locked[f] = is_locked(if_state[f*`SPK_IF_W+:`SPK_IF_W]);
    end
  end

  // Previous-cycle copies are kept in flops because sampled-value functions
  // on sliced nets are not reliable in the simulator.
  logic [FUNC_N-1:0] locked_q;
  logic [FUNC_N-1:0] bm_q;
  logic [FUNC_N*9-1:0] dc_q;
  logic [FUNC_N*5-1:0] dc2_q;
  logic pf_mem_en_q;
  logic [63:0] pf_bar_q;
  logic [107:0] sriov_q;
  logic [7:0] bus_q;
  wire [107:0] sriov = {vf_en_reg, vf_mse_reg, ari_reg, num_vfs_reg, page_reg, vf_bar_reg, 14'd0};

  always @(posedge clk) begin
    locked_q    <= locked;
    bm_q        <= bm_reg;
    dc_q        <= dc_reg;
    dc2_q       <= dc2_reg;
    pf_mem_en_q <= pf_mem_en_reg;
    pf_bar_q    <= pf_bar_reg;
    sriov_q     <= sriov;
    bus_q       <= bus_reg;
  end

  genvar g;
  generate
    for (g = 0; g < FUNC_N; g++) begin : g_func
      a_locked_fields :
      assert property (@(posedge clk) disable iff (rst)
        locked[g] && locked_q[g] |->
          bm_reg[g] == bm_q[g] && dc_reg[g*9+:9] == dc_q[g*9+:9] && dc2_reg[g*5+:5] == dc2_q[g*5+:5]);
    end
  endgenerate

  a_pf_fields :
  assert property (@(posedge clk) disable iff (rst)
    locked[0] && locked_q[0] |-> pf_mem_en_reg == pf_mem_en_q && pf_bar_reg == pf_bar_q);

  a_sriov_fields :
  assert property (@(posedge clk) disable iff (rst) (|locked) && (|locked_q) |-> sriov == sriov_q);

  a_bus_locked :
  assert property (@(posedge clk) disable iff (rst) (|locked) && (|locked_q) |-> bus_reg == bus_q);

endmodule

bind spk_cfg spk_cfg_chk #(
    .FUNC_N(FUNC_N)
) u_spk_cfg_chk (
    .clk                  (clk),
    .rst                  (rst),
    .link_reset           (link_reset),
    .if_state             (if_state),
    .cfg_cpl_tx_valid     (cfg_cpl_tx_valid),
    .cfg_cpl_tx_ready     (cfg_cpl_tx_ready),
    .cfg_cpl_tx_hdr       (cfg_cpl_tx_hdr),
    .cfg_cpl_tx_data_valid(cfg_cpl_tx_data_valid),
    .cfg_cpl_tx_data_ready(cfg_cpl_tx_data_ready),
    .cpl_data_reg         (cfg_cpl_tx_data[31:0]),
    .cfg_req_valid        (cfg_req_valid),
    .cfg_req_ready        (cfg_req_ready),
    .cfg_rx_busy          (cfg_rx_busy),
    .op_write             (op_write),
    .wf_valid             (wf_valid),
    .wf_decision          (wf_decision),
    .bm_reg               (bm_en),
    .dc_reg               (devctl),
    .dc2_reg              (devctl2),
    .pf_mem_en_reg        (pf_mem_en),
    .pf_bar_reg           (pf_bar),
    .vf_en_reg            (vf_en),
    .vf_mse_reg           (vf_mse),
    .ari_reg              (ari),
    .num_vfs_reg          (num_vfs),
    .page_reg             (page_size),
    .vf_bar_reg           (vf_bar),
    .bus_reg              (bus),
    .aer_cfg_valid        (aer_cfg_valid),
    .aer_cfg_done         (aer_cfg_done),
    .doe_cfg_valid        (doe_cfg_valid),
    .doe_cfg_done         (doe_cfg_done),
    .sta_clr_valid        (sta_clr_valid),
    .sta_clr_pci          (sta_clr_pci),
    .sta_clr_devsta       (sta_clr_devsta),
    .func_reset_valid     (func_reset_valid)
);
