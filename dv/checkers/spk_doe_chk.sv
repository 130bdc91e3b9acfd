// ============================================================================
// spk_doe_chk.sv : DOE mailbox assertions
// ============================================================================
module spk_doe_chk (
    input wire        clk,
    input wire        rst,
    input wire        link_reset,
    input wire        pf_reset,
    input wire        doe_cfg_valid,
    input wire        doe_cfg_done,
    input wire        doe_fw_valid,
    input wire        doe_fw_done,
    input wire        abort,
    input wire        busy_reg,
    input wire        ready_reg,
    input wire        error_reg,
    input wire        int_status_reg,
    input wire        req_ready_reg,
    input wire [10:0] wr_count_reg,
    input wire [10:0] req_ptr_reg,
    input wire [10:0] req_len_reg,
    input wire [10:0] rsp_ptr_reg,
    input wire [10:0] rd_ptr_reg,
    input wire [10:0] rd_len_reg,
    input wire        mb_store,
    input wire        req_read,
    input wire        rsp_store,
    input wire        mb_read
);

  wire any_reset = rst || link_reset || pf_reset;

  // Busy and Data Object Ready hand over and never overlap
  a_busy_ready :
  assert property (@(posedge clk) disable iff (rst) !(busy_reg && ready_reg));
  a_req_busy :
  assert property (@(posedge clk) disable iff (rst) req_ready_reg |-> busy_reg);

  // Busy clears only with Interrupt Status set, except by a reset
  a_busy_clear_int :
  assert property (@(posedge clk) disable iff (any_reset)
                   busy_reg && !any_reset ##1 !busy_reg |-> int_status_reg);

  // Pointers stay inside the mailboxes and the objects
  a_wr_count :
  assert property (@(posedge clk) disable iff (rst) wr_count_reg <= 11'd1024);
  a_req_ptr :
  assert property (@(posedge clk) disable iff (rst) req_ready_reg |-> req_ptr_reg <= req_len_reg);
  a_rsp_ptr :
  assert property (@(posedge clk) disable iff (rst) rsp_ptr_reg <= 11'd1024);
  a_rd_ptr :
  assert property (@(posedge clk) disable iff (rst)
                   ready_reg |-> rd_ptr_reg < rd_len_reg && rd_len_reg <= 11'd1024);

  // Each mailbox RAM sees at most one access per cycle
  a_write_mailbox_port :
  assert property (@(posedge clk) disable iff (rst) !(mb_store && req_read));
  a_read_mailbox_port :
  assert property (@(posedge clk) disable iff (rst) !(rsp_store && mb_read));

  // Abort empties everything in one cycle
  a_abort :
  assert property (@(posedge clk) disable iff (any_reset)
                   abort |=> !busy_reg && !ready_reg && !error_reg && !req_ready_reg &&
                   wr_count_reg == 11'd0);

  // Accesses answer two cycles later
  a_cfg_done :
  assert property (@(posedge clk) disable iff (rst) doe_cfg_valid |-> ##2 doe_cfg_done);
  a_fw_done :
  assert property (@(posedge clk) disable iff (rst) doe_fw_valid |-> ##2 doe_fw_done);

endmodule

bind spk_doe spk_doe_chk u_spk_doe_chk (
    .clk           (clk),
    .rst           (rst),
    .link_reset    (link_reset),
    .pf_reset      (pf_reset),
    .doe_cfg_valid (doe_cfg_valid),
    .doe_cfg_done  (doe_cfg_done),
    .doe_fw_valid  (doe_fw_valid),
    .doe_fw_done   (doe_fw_done),
    .abort         (abort),
    .busy_reg      (busy_reg),
    .ready_reg     (ready_reg),
    .error_reg     (error_reg),
    .int_status_reg(int_status_reg),
    .req_ready_reg (req_ready_reg),
    .wr_count_reg  (wr_count_reg),
    .req_ptr_reg   (req_ptr_reg),
    .req_len_reg   (req_len_reg),
    .rsp_ptr_reg   (rsp_ptr_reg),
    .rd_ptr_reg    (rd_ptr_reg),
    .rd_len_reg    (rd_len_reg),
    .mb_store      (mb_store),
    .req_read      (req_read),
    .rsp_store     (rsp_store),
    .mb_read       (mb_read)
);
