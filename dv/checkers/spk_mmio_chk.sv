// ============================================================================
// spk_mmio_chk.sv : MMIO master assertions
// ============================================================================
`include "spk_defs.vh"

module spk_mmio_chk #(
    parameter FUNC_N = 64,
    parameter FUNC_W = 6,
    parameter WQ_N   = 16
) (
    input wire              clk,
    input wire              rst,
    input wire              link_reset,
    input wire              mq_p_valid,
    input wire              mq_p_ready,
    input wire              mq_p_data_ready,
    input wire              mq_np_valid,
    input wire              mq_np_ready,
    input wire              np_take,
    input wire              np_order_ok,
    input wire              r_skip,
    input wire              r_stale,
    input wire              ar_held,
    input wire [FUNC_W-1:0] ar_user,
    input wire              b_err,
    input wire              be_full,
    input wire              mx_req_valid,
    input wire              mx_req_ready,
    input wire              mx_req_write,
    input wire [FUNC_W-1:0] mx_req_func,
    input wire [FUNC_N-1:0] if_fence,
    input wire [FUNC_W-1:0] w_func,
    input wire [      31:0] m_mmio_awaddr,
    input wire [       7:0] m_mmio_awlen,
    input wire [       7:0] m_mmio_awuser,
    input wire              m_mmio_awvalid,
    input wire              m_mmio_awready,
    input wire [      63:0] m_mmio_wdata,
    input wire [       7:0] m_mmio_wstrb,
    input wire              m_mmio_wlast,
    input wire              m_mmio_wvalid,
    input wire              m_mmio_wready,
    input wire              m_mmio_bvalid,
    input wire              m_mmio_bready,
    input wire [      31:0] m_mmio_araddr,
    input wire [       7:0] m_mmio_arlen,
    input wire [       7:0] m_mmio_aruser,
    input wire              m_mmio_arvalid,
    input wire              m_mmio_arready,
    input wire              m_mmio_rvalid,
    input wire              m_mmio_rready,
    input wire              mmio_cpl_tx_valid,
    input wire              mmio_cpl_tx_ready,
    input wire [     127:0] mmio_cpl_tx_hdr,
    input wire [      10:0] mmio_cpl_tx_len_dw,
    input wire              mmio_cpl_tx_data_valid,
    input wire              mmio_cpl_tx_data_ready,
    input wire              mmio_cpl_tx_data_last,
    input wire              mmio_evt_valid,
    input wire [       3:0] mmio_evt_code,
    input wire [     127:0] mmio_evt_hdr,
    input wire [       4:0] b_count
);

  wire [6:0] cpl_laddr = mmio_cpl_tx_hdr[94:88];

  // AXI handshakes hold until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst) m_mmio_awvalid && !m_mmio_awready |=>
                   m_mmio_awvalid && $stable(
      m_mmio_awaddr
  ) && $stable(
      m_mmio_awlen
  ) && $stable(
      m_mmio_awuser
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst) m_mmio_wvalid && !m_mmio_wready |=>
                   m_mmio_wvalid && $stable(
      m_mmio_wdata
  ) && $stable(
      m_mmio_wstrb
  ) && $stable(
      m_mmio_wlast
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst) m_mmio_arvalid && !m_mmio_arready |=>
                   m_mmio_arvalid && $stable(
      m_mmio_araddr
  ) && $stable(
      m_mmio_arlen
  ) && $stable(
      m_mmio_aruser
  ));
  a_cpl_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset) mmio_cpl_tx_valid && !mmio_cpl_tx_ready |=>
                   mmio_cpl_tx_valid && $stable(
      mmio_cpl_tx_hdr
  ) && $stable(
      mmio_cpl_tx_len_dw
  ));
  a_cpl_data_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mmio_cpl_tx_data_valid && !mmio_cpl_tx_data_ready |=>
                   mmio_cpl_tx_data_valid && $stable(
      mmio_cpl_tx_data_last
  ));
  // Reset is also sampled, because the event simulator takes the value of
  // disable iff after the edge at which reset falls.
  a_b_ready :
  assert property (@(posedge clk) disable iff (rst) !rst |-> m_mmio_bready);
  a_r_ready :
  assert property (@(posedge clk) disable iff (rst) !rst |-> m_mmio_rready);
  a_ready_reset :
  assert property (@(posedge clk) rst || link_reset |-> !mq_p_ready && !mq_np_ready);
  a_rst_quiet :
  assert property (@(posedge clk) rst |-> !m_mmio_awvalid && !m_mmio_wvalid && !m_mmio_bready &&
                   !m_mmio_arvalid && !m_mmio_rready && !mq_p_data_ready);

  // no AXI transaction starts during a link reset
  a_link_reset_aw :
  assert property (@(posedge clk) disable iff (rst)
                   link_reset && !m_mmio_awvalid |=> !m_mmio_awvalid);
  a_link_reset_ar :
  assert property (@(posedge clk) disable iff (rst)
                   link_reset && !m_mmio_arvalid |=> !m_mmio_arvalid);
  reg aw_waiting_reg;
  reg ar_waiting_reg;

  always @(posedge clk) begin
    if (rst) begin
      aw_waiting_reg <= 1'b0;
      ar_waiting_reg <= 1'b0;
    end else begin
      aw_waiting_reg <= m_mmio_awvalid && !m_mmio_awready;
      ar_waiting_reg <= m_mmio_arvalid && !m_mmio_arready;
    end
  end

  a_link_reset_aw_start :
  assert property (@(posedge clk) disable iff (rst)
                   link_reset && m_mmio_awvalid |-> aw_waiting_reg);
  a_link_reset_ar_start :
  assert property (@(posedge clk) disable iff (rst)
                   link_reset && m_mmio_arvalid |-> ar_waiting_reg);
  a_link_reset_cpl :
  assert property (@(posedge clk) disable iff (rst)
                   link_reset |=> !mmio_cpl_tx_valid && !mmio_cpl_tx_data_valid);

  // writes stay inside 4 KiB, reads inside one 64-byte block
  a_aw_4k :
  assert property (@(posedge clk) disable iff (rst)
                   m_mmio_awvalid |-> {1'b0, m_mmio_awaddr[11:3]} + {2'b00, m_mmio_awlen} < 10'd512);
  a_ar_block :
  assert property (@(posedge clk) disable iff (rst)
                   m_mmio_arvalid |-> {1'b0, m_mmio_araddr[5:3]} + {1'b0, m_mmio_arlen} < 9'd8);

  // burst addresses are DW addresses
  a_addr_dw :
  assert property (@(posedge clk) disable iff (rst)
                   (m_mmio_awvalid |-> m_mmio_awaddr[1:0] == 2'b00) and
                   (m_mmio_arvalid |-> m_mmio_araddr[1:0] == 2'b00));

  // reads only behind the B responses of every earlier write
  a_read_order :
  assert property (@(posedge clk) disable iff (rst) np_take |-> np_order_ok);

  // a read closing without a beat never meets an R beat
  a_skip_no_beat :
  assert property (@(posedge clk) disable iff (rst)
                   r_skip |-> !(m_mmio_rvalid && m_mmio_rready && !r_stale));
  // a fenced function starts no read burst
  a_fence_ar :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   m_mmio_arvalid && !ar_held |-> !if_fence[ar_user]);
  // write errors wait behind read errors without loss
  a_write_error_queue :
  assert property (@(posedge clk) disable iff (rst) b_err |-> !be_full);

  // Only MWr reaches the write path and only MRd the read path, so an event
  // with Fmt and Type of any other TLP carries a lost or zero header
  wire [7:0] evt_fmt_type = mmio_evt_hdr[31:24];
  a_event_header :
  assert property (@(posedge clk) disable iff (rst) mmio_evt_valid |->
                   ((mmio_evt_code == `SPK_EVT_MMIO_WR) ?
                    (evt_fmt_type == 8'h40 || evt_fmt_type == 8'h60) :
                    (evt_fmt_type == 8'h00 || evt_fmt_type == 8'h20)));
  // an MSI-X request holds until taken
  a_mx_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
                   mx_req_valid && !mx_req_ready |=> mx_req_valid && $stable(
      mx_req_write
  ) && $stable(
      mx_req_func
  ));
  // A fenced function writes no byte, except the beat it had already offered
  // when the fence came, which AXI keeps unchanged until taken.
  reg w_waiting_reg;

  always @(posedge clk) begin
    if (rst) w_waiting_reg <= 1'b0;
    else w_waiting_reg <= m_mmio_wvalid && !m_mmio_wready;
  end

  a_fence_strobe :
  assert property (@(posedge clk) disable iff (rst)
                   m_mmio_wvalid && if_fence[w_func] && !w_waiting_reg |-> m_mmio_wstrb == 8'h00);

  // completions hold at most 64 bytes and never cross a 64-byte boundary
  a_cpl_size :
  assert property (@(posedge clk) disable iff (rst)
                   mmio_cpl_tx_valid |-> ({7'd0, cpl_laddr[5:2]} + mmio_cpl_tx_len_dw <= 11'd16));

  // B responses never outrun the writes issued
  a_b_count :
  assert property (@(posedge clk) disable iff (rst) b_count <= WQ_N);

endmodule

bind spk_mmio spk_mmio_chk #(
    .FUNC_N(FUNC_N),
    .FUNC_W(FUNC_W),
    .WQ_N  (WQ_N)
) u_spk_mmio_chk (
    .clk                   (clk),
    .rst                   (rst),
    .link_reset            (link_reset),
    .mq_p_valid            (mq_p_valid),
    .mq_p_ready            (mq_p_ready),
    .mq_p_data_ready       (mq_p_data_ready),
    .mq_np_valid           (mq_np_valid),
    .mq_np_ready           (mq_np_ready),
    .np_take               (np_take),
    .np_order_ok           (np_order_ok),
    .r_skip                (r_skip),
    .r_stale               (r_stale),
    .ar_held               (ar_held),
    .ar_user               (ar_user),
    .b_err                 (b_err),
    .be_full               (u_event.be_full),
    .mx_req_valid          (mx_req_valid),
    .mx_req_ready          (mx_req_ready),
    .mx_req_write          (mx_req_write),
    .mx_req_func           (mx_req_func),
    .if_fence              (if_fence),
    .w_func                (w_func),
    .m_mmio_awaddr         (m_mmio_awaddr),
    .m_mmio_awlen          (m_mmio_awlen),
    .m_mmio_awuser         (m_mmio_awuser),
    .m_mmio_awvalid        (m_mmio_awvalid),
    .m_mmio_awready        (m_mmio_awready),
    .m_mmio_wdata          (m_mmio_wdata),
    .m_mmio_wstrb          (m_mmio_wstrb),
    .m_mmio_wlast          (m_mmio_wlast),
    .m_mmio_wvalid         (m_mmio_wvalid),
    .m_mmio_wready         (m_mmio_wready),
    .m_mmio_bvalid         (m_mmio_bvalid),
    .m_mmio_bready         (m_mmio_bready),
    .m_mmio_araddr         (m_mmio_araddr),
    .m_mmio_arlen          (m_mmio_arlen),
    .m_mmio_aruser         (m_mmio_aruser),
    .m_mmio_arvalid        (m_mmio_arvalid),
    .m_mmio_arready        (m_mmio_arready),
    .m_mmio_rvalid         (m_mmio_rvalid),
    .m_mmio_rready         (m_mmio_rready),
    .mmio_cpl_tx_valid     (mmio_cpl_tx_valid),
    .mmio_cpl_tx_ready     (mmio_cpl_tx_ready),
    .mmio_cpl_tx_hdr       (mmio_cpl_tx_hdr),
    .mmio_cpl_tx_len_dw    (mmio_cpl_tx_len_dw),
    .mmio_cpl_tx_data_valid(mmio_cpl_tx_data_valid),
    .mmio_cpl_tx_data_ready(mmio_cpl_tx_data_ready),
    .mmio_cpl_tx_data_last (mmio_cpl_tx_data_last),
    .mmio_evt_valid        (mmio_evt_valid),
    .mmio_evt_code         (mmio_evt_code),
    .mmio_evt_hdr          (mmio_evt_hdr),
    .b_count               (b_count)
);
