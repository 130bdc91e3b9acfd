// ============================================================================
// spk_msix_err_chk.sv : MSI-X and error unit assertions
// ============================================================================
module spk_msix_err_chk #(
    parameter FUNC_N = 64,
    parameter FUNC_W = 6,
    parameter POST_N = 4,
    parameter POST_W = 3
) (
    input wire              clk,
    input wire              rst,
    input wire              link_reset,
    input wire              s_msix_valid,
    input wire              s_msix_ready,
    input wire [       7:0] s_msix_func,
    input wire [       7:0] s_msix_vector,
    input wire              mx_req_valid,
    input wire              mx_req_ready,
    input wire              mx_cpl_tx_valid,
    input wire              mx_cpl_tx_ready,
    input wire [     127:0] mx_cpl_tx_hdr,
    input wire              mx_cpl_tx_data_valid,
    input wire              mx_cpl_tx_data_ready,
    input wire              mx_p_tx_valid,
    input wire              mx_p_tx_ready,
    input wire [FUNC_W-1:0] mx_p_tx_func,
    input wire [     127:0] mx_p_tx_hdr,
    input wire              mx_p_tx_data_valid,
    input wire              mx_p_tx_data_ready,
    input wire              aer_cfg_valid,
    input wire              aer_cfg_done,
    input wire [POST_W-1:0] post_count,
    input wire              post_room,
    input wire              irq_issue,
    input wire              irq_push_valid,
    input wire              msg_valid,
    input wire              msg_ready,
    input wire              msg_fatal,
    input wire              pend_take,
    input wire [FUNC_N-1:0] pend_func_has,
    input wire [FUNC_N-1:0] pend_sel_onehot
);

  // No request is taken while the unit is in reset
  a_ready_reset :
  assert property (@(posedge clk) (rst || link_reset) |-> !s_msix_ready && !mx_req_ready);

  // Outputs hold until taken
  a_post_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mx_p_tx_valid && !mx_p_tx_ready |=>
                   mx_p_tx_valid && $stable(
      mx_p_tx_hdr
  ) && $stable(
      mx_p_tx_func
  ));
  a_post_data_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mx_p_tx_data_valid && !mx_p_tx_data_ready |=> mx_p_tx_data_valid);
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mx_cpl_tx_valid && !mx_cpl_tx_ready |=>
                   mx_cpl_tx_valid && $stable(
      mx_cpl_tx_hdr
  ));
  a_cpl_data_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mx_cpl_tx_data_valid && !mx_cpl_tx_data_ready |=> mx_cpl_tx_data_valid);

  // The posted FIFO never overflows and takes one entry per cycle
  a_post_bound :
  assert property (@(posedge clk) disable iff (rst) post_count <= POST_W'(POST_N));
  a_one_push :
  assert property (@(posedge clk) disable iff (rst || link_reset) !(msg_ready && irq_push_valid));
  a_issue_room :
  assert property (@(posedge clk) disable iff (rst || link_reset) irq_issue |-> post_room);
  a_msg_ready_free :
  assert property (@(posedge clk) disable iff (rst || link_reset) msg_ready |-> !irq_issue);

  // A waiting message keeps its class
  a_msg_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   msg_valid && !msg_ready |=> msg_valid && $stable(
      msg_fatal
  ));

  // Capability reads answer two cycles later
  a_aer_done :
  assert property (@(posedge clk) disable iff (rst) aer_cfg_valid |-> ##2 aer_cfg_done);

  // The request port follows the valid and ready rules
  a_req_hold :
  assume property (@(posedge clk) disable iff (rst || link_reset)
                   s_msix_valid && !s_msix_ready |=>
                   s_msix_valid && $stable(
      s_msix_func
  ) && $stable(
      s_msix_vector
  ));

  // Pending pick fairness: once a function has had a sendable pending vector
  // for a cycle, at most FUNC_N - 1 pending MWrs of other functions are taken
  // before one of its own.
  reg [FUNC_N-1:0] has_past;
  reg [       7:0] wait_count[FUNC_N];

  always @(posedge clk) begin
    if (rst || link_reset) begin
      has_past <= '0;
      for (int f = 0; f < FUNC_N; f++) wait_count[f] <= 8'd0;
    end else begin
      has_past <= pend_func_has;
      for (int f = 0; f < FUNC_N; f++) begin
        if (!pend_func_has[f] || (pend_take && pend_sel_onehot[f])) wait_count[f] <= 8'd0;
        else if (pend_take && has_past[f]) wait_count[f] <= wait_count[f] + 8'd1;
      end
    end
  end

  for (genvar g = 0; g < FUNC_N; g++) begin : g_fair
    a_pend_fair :
    assert property (@(posedge clk) disable iff (rst || link_reset)
                     wait_count[g] <= 8'(FUNC_N - 1));
  end

endmodule

bind spk_msix_err spk_msix_err_chk #(
    .FUNC_N(FUNC_N),
    .FUNC_W(FUNC_W),
    .POST_N(POST_N),
    .POST_W(POST_W)
) u_spk_msix_err_chk (
    .clk                 (clk),
    .rst                 (rst),
    .link_reset          (link_reset),
    .s_msix_valid        (s_msix_valid),
    .s_msix_ready        (s_msix_ready),
    .s_msix_func         (s_msix_func),
    .s_msix_vector       (s_msix_vector),
    .mx_req_valid        (mx_req_valid),
    .mx_req_ready        (mx_req_ready),
    .mx_cpl_tx_valid     (mx_cpl_tx_valid),
    .mx_cpl_tx_ready     (mx_cpl_tx_ready),
    .mx_cpl_tx_hdr       (mx_cpl_tx_hdr),
    .mx_cpl_tx_data_valid(mx_cpl_tx_data_valid),
    .mx_cpl_tx_data_ready(mx_cpl_tx_data_ready),
    .mx_p_tx_valid       (mx_p_tx_valid),
    .mx_p_tx_ready       (mx_p_tx_ready),
    .mx_p_tx_func        (mx_p_tx_func),
    .mx_p_tx_hdr         (mx_p_tx_hdr),
    .mx_p_tx_data_valid  (mx_p_tx_data_valid),
    .mx_p_tx_data_ready  (mx_p_tx_data_ready),
    .aer_cfg_valid       (aer_cfg_valid),
    .aer_cfg_done        (aer_cfg_done),
    .post_count          (post_count),
    .post_room           (post_room),
    .irq_issue           (irq_issue),
    .irq_push_valid      (irq_push_valid),
    .msg_valid           (msg_valid),
    .msg_ready           (msg_ready),
    .msg_fatal           (msg_fatal),
    .pend_take           (u_table.pend_take),
    .pend_func_has       (u_table.func_has),
    .pend_sel_onehot     (u_table.sel_onehot_reg)
);
