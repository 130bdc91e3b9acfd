// ============================================================================
// spk_tx_stream_chk.sv : assertions bound to the transmit stream engine
// ============================================================================
module spk_tx_stream_chk #(
    parameter DATA_W   = 512,
    parameter SEG_N    = 2,
    parameter FUNC_N   = 64,
    parameter FUNC_W   = 6,
    parameter STREAM_N = 16,
    parameter STREAM_W = 4,
    parameter KEY_W  = 7,
    parameter CTR_W  = 64
) (
    input wire                        clk,
    input wire                        rst,
    // transmit stream
    input wire [          DATA_W-1:0] m_tx_data,
    input wire                        m_tx_valid,
    input wire                        m_tx_ready,
    input wire [           SEG_N-1:0] m_tx_sop,
    input wire [           SEG_N-1:0] m_tx_eop,
    input wire [         3*SEG_N-1:0] m_tx_eop_ptr,
    input wire [SEG_N*(4+FUNC_W)-1:0] out_check,
    // enqueue ports
    input wire                        dma_p_tx_valid,
    input wire                        dma_p_tx_ready,
    input wire [                10:0] dma_p_tx_len_dw,
    input wire                        dma_p_tx_data_valid,
    input wire                        dma_p_tx_data_ready,
    input wire                        dma_np_tx_valid,
    input wire                        dma_np_tx_ready,
    input wire                        cfg_cpl_tx_valid,
    input wire                        cfg_cpl_tx_ready,
    input wire                        rtr_cpl_tx_valid,
    input wire                        rtr_cpl_tx_ready,
    input wire                        mmio_cpl_tx_valid,
    input wire                        mmio_cpl_tx_ready,
    input wire                        mmio_cpl_tx_data_valid,
    input wire                        mmio_cpl_tx_data_ready,
    input wire                        mx_p_tx_valid,
    input wire                        mx_p_tx_ready,
    input wire [                10:0] mx_p_tx_len_dw,
    input wire                        mx_p_tx_data_valid,
    input wire                        mx_p_tx_data_ready,
    input wire                        mx_cpl_tx_valid,
    input wire                        mx_cpl_tx_ready,
    input wire                        mx_cpl_tx_data_valid,
    input wire                        mx_cpl_tx_data_ready,
    // GCM
    input wire                        gcm_msg_valid,
    input wire                        gcm_msg_ready,
    input wire [           KEY_W-1:0] gcm_msg_key,
    input wire [                95:0] gcm_msg_iv,
    input wire [      (1<<KEY_W)-1:0] tx_key_valid,
    input wire [        STREAM_N-1:0] stream_tx_set,
    input wire                        tx_key_hold_valid,
    input wire [           KEY_W-1:0] tx_key_hold_key,
    input wire                        gcm_beat_valid,
    input wire                        gcm_beat_ready,
    input wire [          DATA_W-1:0] gcm_beat_data,
    input wire [        DATA_W/8-1:0] gcm_beat_aad_mask,
    input wire [        DATA_W/8-1:0] gcm_beat_text_mask,
    input wire                        gcm_beat_sop,
    input wire                        gcm_msg_late_discard,
    input wire                        stage_request,
    input wire [          FUNC_W-1:0] stage_func,
    input wire [        STREAM_W-1:0] stage_stream,
    input wire                        stage_done,
    input wire                        stage_cfg,
    input wire [                 1:0] stage_action,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire                        tx_ctr_set_valid,
    input wire [           KEY_W-1:0] tx_ctr_set_key,
    input wire                        ctr_start_wait,
    // internal queues
    input wire                        p_push,
    input wire                        np_push,
    input wire                        cpl_push,
    input wire                        p_hdr_ready,
    input wire                        np_hdr_ready,
    input wire                        cpl_hdr_ready,
    input wire                        side_push,
    input wire                        side_ready,
    input wire                        out_push,
    input wire                        out_ready,
    input wire                        tag_push,
    input wire                        tag_ready,
    input wire                        desc_push,
    input wire                        desc_ready,
    input wire                        tag_missing
);

  localparam KEY_N = 1 << KEY_W;
  localparam CHK_SEG_W = 4 + FUNC_W;
  localparam ACT_CA = 2'd2;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------
  a_tx_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_tx_valid && !m_tx_ready |=> m_tx_valid && $stable(
      m_tx_data
  ) && $stable(
      m_tx_sop
  ) && $stable(
      m_tx_eop
  ) && $stable(
      m_tx_eop_ptr
  ));

  a_beat_hold :
  assert property (@(posedge clk) disable iff (rst)
    gcm_beat_valid && !gcm_beat_ready |=> gcm_beat_valid && $stable(
      gcm_beat_data
  ) && $stable(
      gcm_beat_aad_mask
  ) && $stable(
      gcm_beat_text_mask
  ) && $stable(
      gcm_beat_sop
  ));

  a_p_hold :
  assert property (@(posedge clk) disable iff (rst)
    dma_p_tx_valid && !dma_p_tx_ready |=> dma_p_tx_valid && $stable(
      dma_p_tx_len_dw
  ));
  a_p_data_hold :
  assert property (@(posedge clk) disable iff (rst)
    dma_p_tx_data_valid && !dma_p_tx_data_ready |=> dma_p_tx_data_valid);
  a_np_hold :
  assert property (@(posedge clk) disable iff (rst)
    dma_np_tx_valid && !dma_np_tx_ready |=> dma_np_tx_valid);
  a_cfg_hold :
  assert property (@(posedge clk) disable iff (rst)
    cfg_cpl_tx_valid && !cfg_cpl_tx_ready |=> cfg_cpl_tx_valid);
  a_rtr_hold :
  assert property (@(posedge clk) disable iff (rst)
    rtr_cpl_tx_valid && !rtr_cpl_tx_ready |=> rtr_cpl_tx_valid);
  a_mmio_hold :
  assert property (@(posedge clk) disable iff (rst)
    mmio_cpl_tx_valid && !mmio_cpl_tx_ready |=> mmio_cpl_tx_valid);
  a_mmio_data_hold :
  assert property (@(posedge clk) disable iff (rst)
    mmio_cpl_tx_data_valid && !mmio_cpl_tx_data_ready |=> mmio_cpl_tx_data_valid);
  a_mx_p_hold :
  assert property (@(posedge clk) disable iff (rst)
    mx_p_tx_valid && !mx_p_tx_ready |=> mx_p_tx_valid && $stable(
      mx_p_tx_len_dw
  ));
  a_mx_p_data_hold :
  assert property (@(posedge clk) disable iff (rst)
    mx_p_tx_data_valid && !mx_p_tx_data_ready |=> mx_p_tx_data_valid);
  a_mx_cpl_hold :
  assert property (@(posedge clk) disable iff (rst)
    mx_cpl_tx_valid && !mx_cpl_tx_ready |=> mx_cpl_tx_valid);
  a_mx_cpl_data_hold :
  assert property (@(posedge clk) disable iff (rst)
    mx_cpl_tx_data_valid && !mx_cpl_tx_data_ready |=> mx_cpl_tx_data_valid);

  a_no_late_discard :
  assert property (@(posedge clk) disable iff (rst) gcm_msg_valid |-> !gcm_msg_late_discard);

  // --------------------------------------------------------------------------
  // Queues that cannot wait never overflow
  // --------------------------------------------------------------------------
  a_p_hdr_room :
  assert property (@(posedge clk) disable iff (rst) p_push |-> p_hdr_ready);
  a_np_hdr_room :
  assert property (@(posedge clk) disable iff (rst) np_push |-> np_hdr_ready);
  a_cpl_hdr_room :
  assert property (@(posedge clk) disable iff (rst) cpl_push |-> cpl_hdr_ready);
  a_side_room :
  assert property (@(posedge clk) disable iff (rst) side_push |-> side_ready);
  a_out_room :
  assert property (@(posedge clk) disable iff (rst) out_push |-> out_ready);
  a_tag_room :
  assert property (@(posedge clk) disable iff (rst) tag_push |-> tag_ready);
  a_msg_with_desc :
  assert property (@(posedge clk) disable iff (rst)
    gcm_msg_valid && gcm_msg_ready |-> desc_push && desc_ready);
  a_tag_present :
  assert property (@(posedge clk) disable iff (rst) !tag_missing);

  // --------------------------------------------------------------------------
  // Keys
  // --------------------------------------------------------------------------
  // The counter is assigned when the message is first offered to the GCM,
  // and the offer then stands until it is taken.
  reg msg_waiting_reg;

  always @(posedge clk) begin
    if (rst) msg_waiting_reg <= 1'b0;
    else msg_waiting_reg <= gcm_msg_valid && !gcm_msg_ready;
  end

  wire msg_first = gcm_msg_valid && !msg_waiting_reg;

  a_key_valid :
  assert property (@(posedge clk) disable iff (rst) msg_first |-> tx_key_valid[gcm_msg_key]);

  // The key set is the stream's current one in the cycle of the first offer,
  // and the key set and counter then stay with the offer.
  a_key_set_live :
  assert property (@(posedge clk) disable iff (rst)
    msg_first |-> gcm_msg_key[0] == stream_tx_set[stage_stream]);

  a_offer_hold :
  assert property (@(posedge clk) disable iff (rst)
    gcm_msg_valid && !gcm_msg_ready |=> gcm_msg_valid && $stable(gcm_msg_key) && $stable(gcm_msg_iv));

  // The key store is told the key of every offer still waiting.
  a_key_hold :
  assert property (@(posedge clk) disable iff (rst)
    tx_key_hold_valid == msg_waiting_reg && (!tx_key_hold_valid || tx_key_hold_key == gcm_msg_key));

  // A counter is assigned only to a TLP of a function still bound to the
  // stream it was queued for, and never to a request of a fenced function.
  a_counter_bound :
  assert property (@(posedge clk) disable iff (rst)
    msg_first |-> if_bound[stage_func] &&
        (if_stream[stage_func*STREAM_W+:STREAM_W] == stage_stream));

  a_counter_not_fenced :
  assert property (@(posedge clk) disable iff (rst)
    msg_first && stage_request |-> !if_fence[stage_func]);

  a_payload_size :
  assert property (@(posedge clk) disable iff (rst) dma_p_tx_valid |-> dma_p_tx_len_dw <= 11'd64);
  a_mx_payload_size :
  assert property (@(posedge clk) disable iff (rst) mx_p_tx_valid |-> mx_p_tx_len_dw <= 11'd64);

  // --------------------------------------------------------------------------
  // Leaving TLPs
  // --------------------------------------------------------------------------
  // Each stream TLP leaving carries the counter after the last one of its key,
  // and a clear TLP of a function whose entry was recorded bound is only a
  // completer abort without data. A completion of a configuration request
  // released in the clear after a binding change is marked unbound by the
  // stage and is not checked here. A counter start begins a new sequence only
  // after the TLPs that took a counter before it have left, because a load may
  // end while they are still on their way to the port.
  reg     [    CTR_W-1:0] last_ctr_reg[0:KEY_N-1];
  reg     [    KEY_N-1:0] seen_reg;
  reg     [          7:0] pending_reg [0:KEY_N-1];
  reg     [          7:0] older_reg   [0:KEY_N-1];
  reg                     exit_stream;
  reg                     reuse;
  reg                     skip;
  reg                     clear_bound;
  reg     [          7:0] first_byte;
  reg     [    KEY_W-1:0] key;
  reg     [         63:0] counter;
  reg     [CHK_SEG_W-1:0] check;

  integer                 s;
  always @* begin
    exit_stream = 1'b0;
    reuse       = 1'b0;
    skip        = 1'b0;
    clear_bound = 1'b0;
    key         = {KEY_W{1'b0}};
    counter     = 64'd0;
    for (s = 0; s < SEG_N; s = s + 1) begin
      first_byte = m_tx_data[256*s+:8];
      check      = out_check[s*CHK_SEG_W+:CHK_SEG_W];
      if (m_tx_valid && m_tx_ready && m_tx_sop[s]) begin
        if (first_byte == 8'h9E) begin
          exit_stream = 1'b1;
          key = {m_tx_data[256*s+8+:KEY_W-3], m_tx_data[256*s+22+:2], m_tx_data[256*s+21]};
          counter = {
            m_tx_data[256*s+32+:8],
            m_tx_data[256*s+40+:8],
            m_tx_data[256*s+48+:8],
            m_tx_data[256*s+56+:8],
            m_tx_data[256*s+64+:8],
            m_tx_data[256*s+72+:8],
            m_tx_data[256*s+80+:8],
            m_tx_data[256*s+88+:8]
          };
          if (seen_reg[key] && (counter[CTR_W-1:0] <= last_ctr_reg[key])) begin
            reuse = 1'b1;
          end
          if (seen_reg[key] && (counter[CTR_W-1:0] != last_ctr_reg[key] + 1'b1)) begin
            skip = 1'b1;
          end
        end else if (check[2] &&
                     !((first_byte == 8'h0A) && (m_tx_data[256*s+53+:3] == 3'b100))) begin
          clear_bound = 1'b1;
        end
      end
    end
  end

  wire msg_commit = gcm_msg_valid && gcm_msg_ready;

  always @(posedge clk) begin
    if (rst) begin
      seen_reg <= {KEY_N{1'b0}};
      for (int k = 0; k < KEY_N; k++) begin
        pending_reg[k] <= 8'd0;
        older_reg[k]   <= 8'd0;
      end
    end else begin
      if (exit_stream) begin
        seen_reg[key]     <= 1'b1;
        last_ctr_reg[key] <= counter[CTR_W-1:0];
      end
      for (int k = 0; k < KEY_N; k++) begin
        logic       leaves;
        logic       start;
        logic [7:0] older_next;
        leaves     = exit_stream && (key == KEY_W'(k));
        start      = tx_ctr_set_valid && (tx_ctr_set_key == KEY_W'(k));
        older_next = older_reg[k] - {7'd0, leaves && (older_reg[k] != 8'd0)};
        if (start) older_next = pending_reg[k] - {7'd0, leaves};
        pending_reg[k] <= pending_reg[k] + {7'd0, msg_commit && (gcm_msg_key == KEY_W'(k))} -
            {7'd0, leaves};
        older_reg[k] <= older_next;
        if ((start || (leaves && older_reg[k] != 8'd0)) && older_next == 8'd0) begin
          seen_reg[k] <= 1'b0;
        end
      end
    end
  end

  a_counter_once :
  assert property (@(posedge clk) disable iff (rst) !reuse);

  a_counter_next :
  assert property (@(posedge clk) disable iff (rst) !skip);

  // The counter table holds one waiting counter start.
  a_counter_start_single :
  assert property (@(posedge clk) disable iff (rst) tx_ctr_set_valid |-> !ctr_start_wait);

  a_bound_encrypted :
  assert property (@(posedge clk) disable iff (rst) !clear_bound);

  // A completion of a configuration request keeps its data when its binding
  // changes, so it is never turned into a completer abort.
  a_cfg_cpl_kept :
  assert property (@(posedge clk) disable iff (rst) stage_done && stage_cfg |-> stage_action != ACT_CA);

  // A stream request first offered while its function is fenced carries the
  // discard bit. Completions use sub-stream 2 and are never discarded.
  reg offered_reg;
  reg fence_missed;
  reg [FUNC_W-1:0] start_func;

  always @(posedge clk) begin
    if (rst) offered_reg <= 1'b0;
    else offered_reg <= m_tx_valid && !m_tx_ready;
  end

  always @* begin
    fence_missed = 1'b0;
    for (s = 0; s < SEG_N; s = s + 1) begin
      start_func = out_check[s*CHK_SEG_W+4+:FUNC_W];
      if (m_tx_valid && !offered_reg && m_tx_sop[s] && (m_tx_data[256*s+:8] == 8'h9E) &&
          (m_tx_data[256*s+22+:2] != 2'd2) && if_fence[start_func] && !m_tx_data[256*s+20]) begin
        fence_missed = 1'b1;
      end
    end
  end

  a_fence_discard :
  assert property (@(posedge clk) disable iff (rst) !fence_missed);

  // --------------------------------------------------------------------------
  // Framing
  // --------------------------------------------------------------------------
  a_eop_ptr_zero :
  assert property (@(posedge clk) disable iff (rst)
    m_tx_valid |-> ((m_tx_eop_ptr & {SEG_N{3'b111}}) == m_tx_eop_ptr));

endmodule

bind spk_tx_stream spk_tx_stream_chk #(
    .DATA_W  (DATA_W),
    .SEG_N   (SEG_N),
    .FUNC_N  (FUNC_N),
    .FUNC_W  (FUNC_W),
    .STREAM_N(STREAM_N),
    .STREAM_W(STREAM_W),
    .KEY_W (KEY_W),
    .CTR_W (CTR_W)
) u_spk_tx_stream_chk (
    .clk                   (clk),
    .rst                   (rst),
    .m_tx_data             (m_tx_data),
    .m_tx_valid            (m_tx_valid),
    .m_tx_ready            (m_tx_ready),
    .m_tx_sop              (m_tx_sop),
    .m_tx_eop              (m_tx_eop),
    .m_tx_eop_ptr          (m_tx_eop_ptr),
    .out_check             (out_check),
    .dma_p_tx_valid        (dma_p_tx_valid),
    .dma_p_tx_ready        (dma_p_tx_ready),
    .dma_p_tx_len_dw       (dma_p_tx_len_dw),
    .dma_p_tx_data_valid   (dma_p_tx_data_valid),
    .dma_p_tx_data_ready   (dma_p_tx_data_ready),
    .dma_np_tx_valid       (dma_np_tx_valid),
    .dma_np_tx_ready       (dma_np_tx_ready),
    .cfg_cpl_tx_valid      (cfg_cpl_tx_valid),
    .cfg_cpl_tx_ready      (cfg_cpl_tx_ready),
    .rtr_cpl_tx_valid      (rtr_cpl_tx_valid),
    .rtr_cpl_tx_ready      (rtr_cpl_tx_ready),
    .mmio_cpl_tx_valid     (mmio_cpl_tx_valid),
    .mmio_cpl_tx_ready     (mmio_cpl_tx_ready),
    .mmio_cpl_tx_data_valid(mmio_cpl_tx_data_valid),
    .mmio_cpl_tx_data_ready(mmio_cpl_tx_data_ready),
    .mx_p_tx_valid         (mx_p_tx_valid),
    .mx_p_tx_ready         (mx_p_tx_ready),
    .mx_p_tx_len_dw        (mx_p_tx_len_dw),
    .mx_p_tx_data_valid    (mx_p_tx_data_valid),
    .mx_p_tx_data_ready    (mx_p_tx_data_ready),
    .mx_cpl_tx_valid       (mx_cpl_tx_valid),
    .mx_cpl_tx_ready       (mx_cpl_tx_ready),
    .mx_cpl_tx_data_valid  (mx_cpl_tx_data_valid),
    .mx_cpl_tx_data_ready  (mx_cpl_tx_data_ready),
    .gcm_msg_valid         (gcm_msg_valid),
    .gcm_msg_ready         (gcm_msg_ready),
    .gcm_msg_key           (gcm_msg_key),
    .gcm_msg_iv            (gcm_msg_iv),
    .tx_key_valid          (tx_key_valid),
    .stream_tx_set         (stream_tx_set),
    .tx_key_hold_valid     (tx_key_hold_valid),
    .tx_key_hold_key       (tx_key_hold_key),
    .gcm_beat_valid        (gcm_beat_valid),
    .gcm_beat_ready        (gcm_beat_ready),
    .gcm_beat_data         (gcm_beat_data),
    .gcm_beat_aad_mask     (gcm_beat_aad_mask),
    .gcm_beat_text_mask    (gcm_beat_text_mask),
    .gcm_beat_sop          (gcm_beat_sop),
    .gcm_msg_late_discard  (gcm_msg_late_discard),
    .stage_request         (stage_request),
    .stage_func            (u_stage.b_func_reg),
    .stage_stream          (u_stage.b_stream_reg),
    .stage_done            (u_stage.b_done),
    .stage_cfg             (u_stage.b_cfg_reg),
    .stage_action          (u_stage.action),
    .if_bound              (if_bound),
    .if_stream             (if_stream),
    .if_fence              (if_fence),
    .tx_ctr_set_valid      (tx_ctr_set_valid),
    .tx_ctr_set_key        (tx_ctr_set_key),
    .ctr_start_wait        (u_stage.start_wait_reg),
    .p_push                (u_queues.p_push),
    .np_push               (np_acc_valid),
    .cpl_push              (u_queues.cpl_push),
    .p_hdr_ready           (u_queues.u_p_queue.hdr_s_ready),
    .np_hdr_ready          (u_queues.u_np_queue.hdr_s_ready),
    .cpl_hdr_ready         (u_queues.u_cpl_queue.hdr_s_ready),
    .side_push             (side_valid),
    .side_ready            (u_output.side_s_ready),
    .out_push              (u_output.last_valid),
    .out_ready             (u_output.out_s_ready),
    .tag_push              (u_output.u_tag_fifo.s_valid),
    .tag_ready             (u_output.tagq_s_ready),
    .desc_push             (desc_in_valid),
    .desc_ready            (desc_in_ready),
    .tag_missing           (tag_missing)
);

// ----------------------------------------------------------------------------
// Queues of the transmit stream engine
// ----------------------------------------------------------------------------
module spk_tx_fifo_chk #(
    parameter DEPTH = 16
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   s_valid,
    input wire                   s_ready,
    input wire                   m_valid,
    input wire                   m_ready,
    input wire [$clog2(DEPTH):0] count
);

  a_count_range :
  assert property (@(posedge clk) disable iff (rst) count <= DEPTH);

  a_valid_count :
  assert property (@(posedge clk) disable iff (rst) m_valid == (count != 0));

  reg [$clog2(DEPTH):0] expect_reg;
  always @(posedge clk) begin
    expect_reg <= count + {{$clog2(DEPTH) {1'b0}}, s_valid && s_ready} -
        {{$clog2(DEPTH) {1'b0}}, m_valid && m_ready};
  end

  a_count_step :
  assert property (@(posedge clk) disable iff (rst) 1'b1 |=> count == expect_reg);

endmodule

bind spk_tx_fifo spk_tx_fifo_chk #(
    .DEPTH(DEPTH)
) u_spk_tx_fifo_chk (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .count  (count)
);

// ----------------------------------------------------------------------------
// Head copy of the fence decision
// ----------------------------------------------------------------------------
module spk_tx_output_chk #(
    parameter SEG_N  = 2,
    parameter FUNC_N = 64,
    parameter FUNC_W = 6,
    parameter TAG_W  = 7,
    parameter SIDE_W = 128
) (
    input wire                    clk,
    input wire                    rst,
    input wire                    out_valid,
    input wire [      SIDE_W-1:0] head_side,
    input wire [       SEG_N-1:0] head_sop_reg,
    input wire [       SEG_N-1:0] head_req_reg,
    input wire [       SEG_N-1:0] head_stream_reg,
    input wire [SEG_N*FUNC_N-1:0] head_func_hot_reg
);

  localparam SEG_SIDE_W = 19 + 2 * FUNC_W + TAG_W;
  localparam S_SOP = 0;
  localparam S_STREAM = 6;
  localparam S_REQ = 7;
  localparam S_FUNC = 8;

  // queue head as the decision should see it
  logic [       SEG_N-1:0] queue_sop;
  logic [       SEG_N-1:0] queue_req;
  logic [       SEG_N-1:0] queue_stream;
  logic [SEG_N*FUNC_N-1:0] queue_func_hot;

  always_comb begin
    queue_func_hot = '0;
    for (int s = 0; s < SEG_N; s++) begin
      queue_sop[s]    = head_side[s*SEG_SIDE_W+S_SOP];
      queue_req[s]    = head_side[s*SEG_SIDE_W+S_REQ];
      queue_stream[s] = head_side[s*SEG_SIDE_W+S_STREAM];
      queue_func_hot[s*FUNC_N+head_side[s*SEG_SIDE_W+S_FUNC+:FUNC_W]] = 1'b1;
    end
  end

  a_head_copy :
  assert property (@(posedge clk) disable iff (rst)
    out_valid |-> head_sop_reg == queue_sop && head_req_reg == queue_req &&
        head_stream_reg == queue_stream && head_func_hot_reg == queue_func_hot);

endmodule

bind spk_tx_output spk_tx_output_chk #(
    .SEG_N (SEG_N),
    .FUNC_N(FUNC_N),
    .FUNC_W(FUNC_W),
    .TAG_W (TAG_W),
    .SIDE_W(SIDE_W)
) u_spk_tx_output_chk (
    .clk              (clk),
    .rst              (rst),
    .out_valid        (out_valid),
    .head_side        (head_side),
    .head_sop_reg     (head_sop_reg),
    .head_req_reg     (head_req_reg),
    .head_stream_reg  (head_stream_reg),
    .head_func_hot_reg(head_func_hot_reg)
);
