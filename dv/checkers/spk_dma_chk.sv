// ============================================================================
// spk_dma_chk.sv : bound assertions of the DMA unit
// ============================================================================
module spk_dma_chk #(
    parameter DATA_W = 512,
    parameter FUNC_N = 64,
    parameter FUNC_W = 6,
    parameter TAG_N  = 128,
    parameter TAG_W  = 7,
    parameter SLOT_W = 3,
    parameter ROW_W  = TAG_W + SLOT_W,
    parameter CPL_TIMEOUT = 65536
) (
    input logic clk,
    input logic rst,
    input logic link_reset,

    // AXI channels
    input logic              s_dma_awvalid,
    input logic              s_dma_awready,
    input logic [      63:0] s_dma_awaddr,
    input logic [       7:0] s_dma_awlen,
    input logic [       3:0] s_dma_awid,
    input logic              s_dma_wvalid,
    input logic              s_dma_wready,
    input logic              s_dma_wlast,
    input logic              s_dma_bvalid,
    input logic              s_dma_bready,
    input logic [       3:0] s_dma_bid,
    input logic [       1:0] s_dma_bresp,
    input logic              s_dma_arvalid,
    input logic              s_dma_arready,
    input logic [      63:0] s_dma_araddr,
    input logic [       7:0] s_dma_arlen,
    input logic [       3:0] s_dma_arid,
    input logic              s_dma_rvalid,
    input logic              s_dma_rready,
    input logic [       3:0] s_dma_rid,
    input logic [DATA_W-1:0] s_dma_rdata,
    input logic [       1:0] s_dma_rresp,
    input logic              s_dma_rlast,

    // transmit queues
    input logic              dma_p_tx_valid,
    input logic              dma_p_tx_ready,
    input logic [     127:0] dma_p_tx_hdr,
    input logic [      10:0] dma_p_tx_len_dw,
    input logic              dma_p_tx_data_valid,
    input logic              dma_p_tx_data_ready,
    input logic [DATA_W-1:0] dma_p_tx_data,
    input logic              dma_p_tx_data_last,
    input logic              dma_np_tx_valid,
    input logic              dma_np_tx_ready,
    input logic [     127:0] dma_np_tx_hdr,

    // completion side
    input logic             cl_hit,
    input logic [ROW_W-1:0] cl_row,
    input logic [ SLOT_W:0] cl_rows,
    input logic             cb_wr_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Only the tag part of a written row is checked.
    input logic [ROW_W-1:0] cb_wr_row,
    // verilator lint_on UNUSEDSIGNAL
    input logic [TAG_W-1:0] txr_tag_drop_tag,
    input logic             txr_tag_drop_valid,
    input logic             cv_valid,
    input logic             cv_ok,
    input logic             cv_fail,
    input logic [TAG_W-1:0] cv_tag,

    // internal events
    input logic              alloc_valid,
    input logic [ TAG_W-1:0] alloc_tag,
    input logic [       3:0] alloc_id,
    input logic [FUNC_W-1:0] alloc_func,
    input logic              retire_valid,
    input logic [ TAG_W-1:0] retire_tag,
    input logic [FUNC_W-1:0] retire_func,
    input logic              rel_done_valid,
    input logic [ TAG_W-1:0] rel_done_tag,
    input logic [ TAG_N-1:0] tag_ready,
    input logic [FUNC_N-1:0] dma_busy,
    input logic [       2:0] wr_q_count,
    input logic [       2:0] wr_o_count,
    input logic [       2:0] wr_b_count,
    input logic [       2:0] rd_q_count,
    input logic [       2:0] rd_np_count,
    input logic [       3:0] rel_r_count,
    input logic [       6:0] claim_count,
    input logic              claim_fits,
    input logic              claim_room,
    input logic [       4:0] epoch_count
);

  // --------------------------------------------------------------------------
  // AXI handshakes
  // --------------------------------------------------------------------------
  // Master-side rules are checked too, so a broken testbench shows up here.
  a_aw_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_awvalid && !s_dma_awready |=> s_dma_awvalid &&
      $stable(
      s_dma_awaddr
  ) && $stable(
      s_dma_awlen
  ) && $stable(
      s_dma_awid
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_wvalid && !s_dma_wready |=> s_dma_wvalid && $stable(
      s_dma_wlast
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_arvalid && !s_dma_arready |=> s_dma_arvalid &&
      $stable(
      s_dma_araddr
  ) && $stable(
      s_dma_arlen
  ) && $stable(
      s_dma_arid
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_bvalid && !s_dma_bready |=> s_dma_bvalid && $stable(
      s_dma_bid
  ) && $stable(
      s_dma_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_rvalid && !s_dma_rready |=> s_dma_rvalid && $stable(
      s_dma_rid
  ) && $stable(
      s_dma_rdata
  ) && $stable(
      s_dma_rresp
  ) && $stable(
      s_dma_rlast
  ));
  a_r_error_zero :
  assert property (@(posedge clk) disable iff (rst)
    s_dma_rvalid && (s_dma_rresp != 2'b00) |-> (s_dma_rdata == '0));
  // from the first cycle of rst
  a_reset_quiet :
  assert property (@(posedge clk)
    rst |-> !s_dma_awready && !s_dma_wready && !s_dma_bvalid && !s_dma_arready && !s_dma_rvalid);

  // --------------------------------------------------------------------------
  // Transmit queue handshakes
  // --------------------------------------------------------------------------
  // A link reset empties the transmit queues, so it ends any offer on them.
  a_p_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    dma_p_tx_valid && !dma_p_tx_ready |=> dma_p_tx_valid && $stable(
      dma_p_tx_hdr
  ) && $stable(
      dma_p_tx_len_dw
  ));
  a_p_data_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    dma_p_tx_data_valid && !dma_p_tx_data_ready |=> dma_p_tx_data_valid &&
      $stable(
      dma_p_tx_data
  ) && $stable(
      dma_p_tx_data_last
  ));
  a_np_hold :
  assert property (@(posedge clk) disable iff (rst || link_reset)
    dma_np_tx_valid && !dma_np_tx_ready |=> dma_np_tx_valid && $stable(
      dma_np_tx_hdr
  ));
  a_link_reset_quiet :
  assert property (@(posedge clk) disable iff (rst)
    link_reset && $past(link_reset) |-> !dma_p_tx_valid && !dma_p_tx_data_valid && !dma_np_tx_valid);
  a_p_len :
  assert property (@(posedge clk) disable iff (rst)
    dma_p_tx_valid |-> (dma_p_tx_len_dw != 0) && (dma_p_tx_len_dw <= 64));

  // --------------------------------------------------------------------------
  // FIFO bounds
  // --------------------------------------------------------------------------
  a_wr_q :
  assert property (@(posedge clk) disable iff (rst) wr_q_count <= 2);
  a_wr_o :
  assert property (@(posedge clk) disable iff (rst) wr_o_count <= 2);
  a_wr_b :
  assert property (@(posedge clk) disable iff (rst) wr_b_count <= 4);
  a_rd_q :
  assert property (@(posedge clk) disable iff (rst) rd_q_count <= 2);
  a_rd_np :
  assert property (@(posedge clk) disable iff (rst) rd_np_count <= 2);
  a_rel_r :
  assert property (@(posedge clk) disable iff (rst) rel_r_count <= 4);
  // The claim count is sized to the receive path, so a completion that fits
  // its tag never finds it full and is never lost at the lookup.
  a_claim_room :
  assert property (@(posedge clk) disable iff (rst) claim_fits |-> claim_room);
  a_epoch :
  assert property (@(posedge clk) disable iff (rst) epoch_count <= 8);
  a_claim_verdict :
  assert property (@(posedge clk) disable iff (rst) cv_valid |-> (claim_count != 0));
  a_verdict_one :
  assert property (@(posedge clk) disable iff (rst) cv_valid |-> (cv_ok != cv_fail));

  // --------------------------------------------------------------------------
  // Read tags
  // --------------------------------------------------------------------------
  // Shadow of the tags taken: every allocation finds its tag free and every
  // retirement finds it taken, so each tag retires exactly once per use.
  logic [TAG_N-1:0] taken_reg;
  logic [TAG_N-1:0] released_reg;
  logic [TAG_W-1:0] claim_tag_q  [    $];
  logic [TAG_W-1:0] id_tag_q     [   16] [$];
  logic [      3:0] tag_id       [TAG_N];

  always_ff @(posedge clk) begin
    if (rst) begin
      taken_reg    <= '0;
      released_reg <= '0;
      claim_tag_q.delete();
      for (int i = 0; i < 16; i++) id_tag_q[i].delete();
    end else begin
      if (retire_valid) begin
        taken_reg[retire_tag]    <= 1'b0;
        released_reg[retire_tag] <= 1'b0;
      end
      if (alloc_valid) begin
        taken_reg[alloc_tag] <= 1'b1;
        tag_id[alloc_tag] <= alloc_id;
        id_tag_q[alloc_id].push_back(alloc_tag);
      end
      if (rel_done_valid && id_tag_q[tag_id[rel_done_tag]].size() > 0)
        void'(id_tag_q[tag_id[rel_done_tag]].pop_front());
      if (rel_done_valid) released_reg[rel_done_tag] <= 1'b1;
      // a link reset drops the completions whose verdicts are still due
      if (link_reset) claim_tag_q.delete();
      else begin
        if (cv_valid && claim_tag_q.size() > 0) void'(claim_tag_q.pop_front());
        if (cl_hit) claim_tag_q.push_back(cl_row[ROW_W-1:SLOT_W]);
      end
    end
  end

  // verdicts come in claim order
  logic [TAG_W-1:0] claim_head;
  always_comb claim_head = (claim_tag_q.size() > 0) ? claim_tag_q[0] : '0;

  a_verdict_order :
  assert property (@(posedge clk) disable iff (rst) cv_valid |-> (cv_tag == claim_head));
  a_hit_in_slot :
  assert property (@(posedge clk) disable iff (rst)
    cl_hit |-> ({1'b0, cl_row[SLOT_W-1:0]} + cl_rows <= (1 << SLOT_W)) && (cl_rows != 0));
  a_write_taken :
  assert property (@(posedge clk) disable iff (rst)
    cb_wr_valid |-> taken_reg[cb_wr_row[ROW_W-1:SLOT_W]]);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |-> !taken_reg[alloc_tag]);
  a_retire_taken :
  assert property (@(posedge clk) disable iff (rst) retire_valid |-> taken_reg[retire_tag]);
  a_retire_released :
  assert property (@(posedge clk) disable iff (rst)
    retire_valid |-> released_reg[retire_tag] || (rel_done_valid && rel_done_tag == retire_tag));
  // reads of one AXI ID are released in the order they were issued
  logic [TAG_W-1:0] id_oldest;
  always_comb
    id_oldest = (id_tag_q[tag_id[rel_done_tag]].size() > 0) ? id_tag_q[tag_id[rel_done_tag]][0] : '0;

  a_release_order :
  assert property (@(posedge clk) disable iff (rst) rel_done_valid |-> (rel_done_tag == id_oldest));
  // a read is released by the R handshake of its final beat
  a_release_on_r :
  assert property (@(posedge clk) disable iff (rst)
    rel_done_valid |-> s_dma_rvalid && s_dma_rready);
  a_release_once :
  assert property (@(posedge clk) disable iff (rst)
    rel_done_valid |-> taken_reg[rel_done_tag] && !released_reg[rel_done_tag]);
  a_alloc_retire_distinct :
  assert property (@(posedge clk) disable iff (rst)
    alloc_valid && retire_valid |-> (alloc_tag != retire_tag));
  a_ready_taken :
  assert property (@(posedge clk) disable iff (rst) (tag_ready & ~taken_reg) == '0);
  a_drop_taken :
  assert property (@(posedge clk) disable iff (rst)
    txr_tag_drop_valid |-> taken_reg[txr_tag_drop_tag]);
  a_verdict_taken :
  assert property (@(posedge clk) disable iff (rst) cv_valid |-> taken_reg[cv_tag]);

  // --------------------------------------------------------------------------
  // MRd departure
  // --------------------------------------------------------------------------
  // An MRd leaves on dma_np_tx only with a live tag and once per allocation,
  // and a lookup hits only a tag whose MRd left in an earlier cycle. The hit
  // is registered, so it is compared with the departures before its lookup.
  logic [TAG_N-1:0] mrd_sent_reg;
  logic [TAG_N-1:0] mrd_sent_prev_reg;
  logic [TAG_W-1:0] np_tag;
  logic             np_fire;

  always_comb np_tag = dma_np_tx_hdr[48+:TAG_W];
  always_comb np_fire = dma_np_tx_valid && dma_np_tx_ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      mrd_sent_reg      <= '0;
      mrd_sent_prev_reg <= '0;
    end else begin
      if (alloc_valid) mrd_sent_reg[alloc_tag] <= 1'b0;
      if (np_fire) mrd_sent_reg[np_tag] <= 1'b1;
      mrd_sent_prev_reg <= mrd_sent_reg;
    end
  end

  a_mrd_live :
  assert property (@(posedge clk) disable iff (rst)
    np_fire |-> taken_reg[np_tag] && !mrd_sent_reg[np_tag]);
  a_hit_sent :
  assert property (@(posedge clk) disable iff (rst)
    cl_hit |-> mrd_sent_prev_reg[cl_row[ROW_W-1:SLOT_W]]);

  // --------------------------------------------------------------------------
  // Tag retirement bound
  // --------------------------------------------------------------------------
  // Once its MRd is queued, a tag retires within the completion timeout (at
  // most 1.25 periods), the orphan hold (one period) and a slack for the
  // timeout log sweep and the release of the reads queued ahead of it on the
  // same AXI ID. A test that ends with tags outstanding passes.
  localparam RETIRE_SLACK = 32 * TAG_N;
  localparam RETIRE_BOUND = CPL_TIMEOUT + CPL_TIMEOUT / 4 + CPL_TIMEOUT + RETIRE_SLACK;
  localparam WAIT_W = $clog2(RETIRE_BOUND + 2);

  logic [TAG_N-1:0] queued_reg;
  logic [TAG_N-1:0] overdue;
  logic [WAIT_W-1:0] wait_reg[TAG_N];

  always_ff @(posedge clk) begin
    if (rst) begin
      queued_reg <= '0;
    end else begin
      for (int i = 0; i < TAG_N; i++) begin
        if (retire_valid && (retire_tag == TAG_W'(i))) begin
          queued_reg[i] <= 1'b0;
        end else if (np_fire && (np_tag == TAG_W'(i))) begin
          queued_reg[i] <= 1'b1;
          wait_reg[i]   <= '0;
        end else if (queued_reg[i] && !overdue[i]) begin
          wait_reg[i] <= wait_reg[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TAG_N; i++) overdue[i] = queued_reg[i] && (wait_reg[i] > RETIRE_BOUND);
  end

  a_tag_retires :
  assert property (@(posedge clk) disable iff (rst) overdue == '0);

  // --------------------------------------------------------------------------
  // Busy per function
  // --------------------------------------------------------------------------
  a_busy_alloc :
  assert property (@(posedge clk) disable iff (rst) alloc_valid |=> dma_busy[$past(alloc_func)]);
  a_busy_retire :
  assert property (@(posedge clk) disable iff (rst) retire_valid |-> dma_busy[retire_func]);
  a_busy_aw :
  assert property (@(posedge clk) disable iff (rst) s_dma_bvalid |-> (dma_busy != '0));
  a_busy_r :
  assert property (@(posedge clk) disable iff (rst) s_dma_rvalid |-> (dma_busy != '0));

endmodule

bind spk_dma spk_dma_chk #(
    .DATA_W(DATA_W),
    .FUNC_N(FUNC_N),
    .FUNC_W(FUNC_W),
    .TAG_N (TAG_N),
    .TAG_W (TAG_W),
    .SLOT_W(SLOT_W),
    .CPL_TIMEOUT(CPL_TIMEOUT)
) u_chk (
    .clk                (clk),
    .rst                (rst),
    .link_reset         (link_reset),
    .s_dma_awvalid      (s_dma_awvalid),
    .s_dma_awready      (s_dma_awready),
    .s_dma_awaddr       (s_dma_awaddr),
    .s_dma_awlen        (s_dma_awlen),
    .s_dma_awid         (s_dma_awid),
    .s_dma_wvalid       (s_dma_wvalid),
    .s_dma_wready       (s_dma_wready),
    .s_dma_wlast        (s_dma_wlast),
    .s_dma_bvalid       (s_dma_bvalid),
    .s_dma_bready       (s_dma_bready),
    .s_dma_bid          (s_dma_bid),
    .s_dma_bresp        (s_dma_bresp),
    .s_dma_arvalid      (s_dma_arvalid),
    .s_dma_arready      (s_dma_arready),
    .s_dma_araddr       (s_dma_araddr),
    .s_dma_arlen        (s_dma_arlen),
    .s_dma_arid         (s_dma_arid),
    .s_dma_rvalid       (s_dma_rvalid),
    .s_dma_rready       (s_dma_rready),
    .s_dma_rid          (s_dma_rid),
    .s_dma_rdata        (s_dma_rdata),
    .s_dma_rresp        (s_dma_rresp),
    .s_dma_rlast        (s_dma_rlast),
    .dma_p_tx_valid     (dma_p_tx_valid),
    .dma_p_tx_ready     (dma_p_tx_ready),
    .dma_p_tx_hdr       (dma_p_tx_hdr),
    .dma_p_tx_len_dw    (dma_p_tx_len_dw),
    .dma_p_tx_data_valid(dma_p_tx_data_valid),
    .dma_p_tx_data_ready(dma_p_tx_data_ready),
    .dma_p_tx_data      (dma_p_tx_data),
    .dma_p_tx_data_last (dma_p_tx_data_last),
    .dma_np_tx_valid    (dma_np_tx_valid),
    .dma_np_tx_ready    (dma_np_tx_ready),
    .dma_np_tx_hdr      (dma_np_tx_hdr),
    .cl_hit             (cl_hit),
    .cl_row             (cl_row),
    .cl_rows            (cl_rows),
    .cb_wr_valid        (cb_wr_valid),
    .cb_wr_row          (cb_wr_row),
    .txr_tag_drop_tag   (txr_tag_drop_tag),
    .txr_tag_drop_valid (txr_tag_drop_valid),
    .cv_valid           (cv_valid),
    .cv_ok              (cv_ok),
    .cv_fail            (cv_fail),
    .cv_tag             (cv_tag),
    .alloc_valid        (alloc_valid),
    .alloc_tag          (alloc_tag),
    .alloc_id           (alloc_id),
    .alloc_func         (alloc_func),
    .retire_valid       (retire_valid),
    .retire_tag         (retire_tag),
    .retire_func        (retire_func),
    .rel_done_valid     (rel_done_valid),
    .rel_done_tag       (rel_done_tag),
    .tag_ready          (tag_ready),
    .dma_busy           (dma_busy),
    .wr_q_count         ({1'b0, u_wr.q_count_reg}),
    .wr_o_count         ({1'b0, u_wr.o_count_reg}),
    .wr_b_count         (3'(u_wr.b_count_reg)),
    .rd_q_count         ({1'b0, u_rd_req.q_count_reg}),
    .rd_np_count        ({1'b0, u_rd_req.np_count_reg}),
    .rel_r_count        (4'(u_rel.r_count_reg)),
    .claim_count        (7'(u_tags.claim_count_reg)),
    .claim_fits         (u_tags.lk_fits && !u_tags.lk_orphan),
    .claim_room         (u_tags.claim_room),
    .epoch_count        (5'(u_tags.u_order.epoch_count_reg))
);
