// ============================================================================
// spk_apb_chk.sv : assertions bound to the APB slave
// ============================================================================
module spk_apb_chk (
    input wire clk,
    input wire rst,
    input wire s_apb_psel,
    input wire s_apb_penable,
    input wire s_apb_pready,
    input wire s_apb_pslverr,
    input wire irq,
    input wire snap_rd_valid,
    input wire snap_rd_done,
    input wire doe_wait,
    input wire doe_fw_valid,
    input wire doe_fw_done,
    input wire kw_valid,
    input wire kw_ready,
    input wire cmd_valid
);

  // Reset is also sampled, because the event simulator takes the value of
  // disable iff after the edge at which reset falls.
  a_ready_only_wait :
  assert property (@(posedge clk) disable iff (rst)
    !rst && !s_apb_pready |-> snap_rd_valid || doe_wait);

  // Low from the first cycle of rst, before any edge has sampled it
  a_reset_outputs :
  assert property (@(posedge clk) rst |-> !s_apb_pready && !irq);

  a_slverr_access :
  assert property (@(posedge clk) disable iff (rst) s_apb_pslverr |-> s_apb_psel && s_apb_penable);

  a_snap_hold :
  assert property (@(posedge clk) disable iff (rst)
    snap_rd_valid && !snap_rd_done |=> snap_rd_valid);

  a_kw_hold :
  assert property (@(posedge clk) disable iff (rst) kw_valid && !kw_ready |=> kw_valid);

  // One DOE request per transfer, answered before the transfer ends
  a_doe_pulse :
  assert property (@(posedge clk) disable iff (rst) doe_fw_valid |=> !doe_fw_valid);
  a_doe_in_wait :
  assert property (@(posedge clk) disable iff (rst) doe_fw_valid |-> doe_wait && !s_apb_pready);
  a_doe_done_in_wait :
  assert property (@(posedge clk) disable iff (rst) doe_fw_done |-> doe_wait);

  a_cmd_pulse :
  assert property (@(posedge clk) disable iff (rst) cmd_valid |=> !cmd_valid);

endmodule

bind spk_apb spk_apb_chk u_spk_apb_chk (
    .clk          (clk),
    .rst          (rst),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq),
    .snap_rd_valid(snap_rd_valid),
    .snap_rd_done (snap_rd_done),
    .doe_wait     (doe_wait_reg),
    .doe_fw_valid (doe_fw_valid),
    .doe_fw_done  (doe_fw_done),
    .kw_valid     (kw_valid),
    .kw_ready     (kw_ready),
    .cmd_valid    (cmd_valid)
);
