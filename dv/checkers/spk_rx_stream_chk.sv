// ============================================================================
// spk_rx_stream_chk.sv : receive stream engine assertions
// ============================================================================
`include "spk_defs.vh"

// ----------------------------------------------------------------------------
// Engine ports, buffers and release
// ----------------------------------------------------------------------------
module spk_rx_stream_chk #(
    parameter DATA_W = 512,
    parameter FUNC_W = 6,
    parameter KEY_W  = 7,
    parameter PH_N   = 32,
    parameter PD_N   = 512,
    parameter NPH_N  = 16,
    parameter P_ROWS = 160,
    parameter PA_W   = 8
) (
    input wire              clk,
    input wire              rst,
    input wire              rtr_valid,
    input wire              rtr_ready,
    input wire              gcm_msg_valid,
    input wire              gcm_msg_ready,
    input wire [ KEY_W-1:0] gcm_msg_key,
    input wire [      95:0] gcm_msg_iv,
    input wire              gcm_beat_valid,
    input wire              gcm_beat_ready,
    input wire [DATA_W-1:0] gcm_beat_data,
    input wire              gcm_out_beat_valid,
    input wire              se_empty,
    input wire              mq_p_valid,
    input wire              mq_p_ready,
    input wire [FUNC_W-1:0] mq_p_func,
    input wire [      31:0] mq_p_addr,
    input wire [      10:0] mq_p_len_dw,
    input wire              mq_p_data_valid,
    input wire              mq_p_data_ready,
    input wire              mq_p_data_last,
    input wire              mq_np_valid,
    input wire              mq_np_ready,
    input wire [      31:0] mq_np_addr,
    input wire [      15:0] mq_np_seq,
    input wire              ph_empty,
    input wire              ph_skip,
    input wire              ph_pop,
    input wire [       7:0] ph_rows,
    input wire              pw_valid,
    input wire              pw2_valid,
    input wire              cv_valid,
    input wire              cv_ok,
    input wire              cv_fail,
    input wire              rx_sfail_valid,
    input wire [       6:0] ph_pend_reg,
    input wire [      11:0] pd_pend_reg,
    input wire [       5:0] nph_pend_reg
);

  // rows held in the posted payload buffer
  reg [15:0] rows_used_reg;
  always @(posedge clk) begin
    if (rst) rows_used_reg <= 16'd0;
    else
      rows_used_reg <= rows_used_reg + {15'd0, pw_valid} + {15'd0, pw2_valid} -
          (ph_pop ? {8'd0, ph_rows} : 16'd0);
  end

  // handshakes hold until taken
  a_rtr_ready_reset :
  assert property (@(posedge clk) rst |-> !rtr_ready);
  a_msg_hold :
  assert property (@(posedge clk) disable iff (rst) gcm_msg_valid && !gcm_msg_ready |=>
                   gcm_msg_valid && $stable(
      gcm_msg_key
  ) && $stable(
      gcm_msg_iv
  ));
  a_beat_hold :
  assert property (@(posedge clk) disable iff (rst) gcm_beat_valid && !gcm_beat_ready |=>
                   gcm_beat_valid && $stable(
      gcm_beat_data
  ));
  a_p_hold :
  assert property (@(posedge clk) disable iff (rst) mq_p_valid && !mq_p_ready |=>
                   mq_p_valid && $stable(
      mq_p_func
  ) && $stable(
      mq_p_addr
  ) && $stable(
      mq_p_len_dw
  ));
  a_p_data_hold :
  assert property (@(posedge clk) disable iff (rst) mq_p_data_valid && !mq_p_data_ready |=>
                   mq_p_data_valid && $stable(
      mq_p_data_last
  ));
  a_np_hold :
  assert property (@(posedge clk) disable iff (rst) mq_np_valid && !mq_np_ready |=>
                   mq_np_valid && $stable(
      mq_np_addr
  ) && $stable(
      mq_np_seq
  ));

  // every GCM output beat has its side record
  a_side_record :
  assert property (@(posedge clk) disable iff (rst) gcm_out_beat_valid |-> !se_empty);

  // a failed posted TLP holds rows but never reaches the MMIO ports
  a_skip_hidden :
  assert property (@(posedge clk) disable iff (rst)
                   (mq_p_valid || mq_p_data_valid) |-> !ph_empty && !ph_skip);

  // verdicts
  a_verdict_one :
  assert property (@(posedge clk) disable iff (rst) !(cv_ok && cv_fail));
  a_verdict_valid :
  assert property (@(posedge clk) disable iff (rst) (cv_ok || cv_fail) |-> cv_valid);

  // buffers hold what the advertised credits allow
  a_rows_fit :
  assert property (@(posedge clk) disable iff (rst) rows_used_reg <= P_ROWS);
  a_ph_pending :
  assert property (@(posedge clk) disable iff (rst) ph_pend_reg <= PH_N);
  a_pd_pending :
  assert property (@(posedge clk) disable iff (rst) pd_pend_reg <= PD_N);
  a_nph_pending :
  assert property (@(posedge clk) disable iff (rst) nph_pend_reg <= NPH_N);

endmodule

// ----------------------------------------------------------------------------
// Tag verdict: nothing of a failed TLP is released
// ----------------------------------------------------------------------------
module spk_rx_stream_out_chk #(
    parameter ROW_W = 10
) (
    input wire clk,
    input wire rst,
    input wire vd_go,
    input wire vd_msg,
    input wire v_lk_ok,
    input wire v_tag_ok,
    input wire ph_push,
    input wire ph_skip,
    input wire np_push,
    input wire cv_ok,
    input wire cb_wr_valid,
    input wire cb_wr2_valid,
    input wire [ROW_W-1:0] cb_wr_row,
    input wire [ROW_W-1:0] cb_wr2_row,
    input wire pw_valid,
    input wire pw2_valid,
    input wire [7:0] pw_row,
    input wire [7:0] pw2_row,
    input wire carry_valid_reg,
    input wire new2,
    input wire se_pop,
    input wire ev,
    input wire ev_second
);

  a_fail_no_posted :
  assert property (@(posedge clk) disable iff (rst)
                   vd_go && vd_msg && !(v_lk_ok && v_tag_ok) |-> !(ph_push && !ph_skip));
  a_fail_no_read :
  assert property (@(posedge clk) disable iff (rst)
                   vd_go && vd_msg && !(v_lk_ok && v_tag_ok) |-> !np_push);
  a_fail_no_completion :
  assert property (@(posedge clk) disable iff (rst)
                   vd_go && vd_msg && !(v_lk_ok && v_tag_ok) |=> !cv_ok);

  // two rows written in one cycle go to different banks
  a_cpl_banks :
  assert property (@(posedge clk) disable iff (rst) cb_wr_valid && cb_wr2_valid |->
                   cb_wr_row[1:0] != cb_wr2_row[1:0]);
  a_posted_banks :
  assert property (@(posedge clk) disable iff (rst) pw_valid && pw2_valid |->
                   pw_row[0] != pw2_row[0]);

  // one posted row waits at most, and a beat never adds a fourth
  a_posted_carry :
  assert property (@(posedge clk) disable iff (rst) carry_valid_reg |-> !new2);

  // a second end record always sits beside a first one
  a_second_record :
  assert property (@(posedge clk) disable iff (rst) se_pop && ev_second |-> ev);

endmodule

// ----------------------------------------------------------------------------
// Completion verdicts: exactly one per completion, in lookup order
// ----------------------------------------------------------------------------
module spk_rx_stream_cv_chk #(
    parameter SEG_N    = 2,
    parameter STREAM_N = 64,
    parameter TAG_W    = 7
) (
    input wire                        clk,
    input wire                        flush,
    input wire                        rtr_valid,
    input wire                        rtr_ready,
    input wire [           SEG_N-1:0] rtr_sop,
    input wire [SEG_N*`SPK_HDR_W-1:0] rtr_hdr,
    input wire [         SEG_N*2-1:0] rtr_disp,
    input wire [         SEG_N*2-1:0] rtr_dest,
    input wire                        cv_valid,
    input wire [           TAG_W-1:0] cv_tag
);

  // A completion the router looked up and delivered, decoded from the header
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bit looked_up(input bit [`SPK_HDR_W-1:0] hdr, input bit [1:0] disp,
                                   input bit [1:0] dest);
    /* verilator lint_on UNUSEDSIGNAL */
    bit [3:0] kind;
    bit [7:0] stream;
    bit prefix_ok;
    kind = hdr[`SPK_HDR_KIND];
    stream = hdr[`SPK_HDR_STREAM];
    prefix_ok = !hdr[`SPK_HDR_PFX] || ({24'd0, stream} < STREAM_N);
    looked_up = (disp == `SPK_DISP_DELIVER) && (dest == `SPK_DEST_CPL) && !hdr[`SPK_HDR_BAD] &&
        prefix_ok && (kind == `SPK_KIND_CPL || kind == `SPK_KIND_CPLD);
  endfunction

  // completions entering, per segment
  wire [      SEG_N-1:0] enter;
  wire [SEG_N*TAG_W-1:0] enter_tag;

  genvar g;
  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_seg
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`SPK_HDR_W-1:0] hdr = rtr_hdr[g*`SPK_HDR_W+:`SPK_HDR_W];
      wire [           7:0] tag = hdr[`SPK_HDR_TAG];
      /* verilator lint_on UNUSEDSIGNAL */
      assign enter[g] = rtr_valid && rtr_ready && rtr_sop[g] && looked_up(
          hdr, rtr_disp[2*g+:2], rtr_dest[2*g+:2]
      );
      assign enter_tag[g*TAG_W+:TAG_W] = tag[TAG_W-1:0];
    end
  endgenerate

  // Each entry holds the tag of a completion still waiting for its verdict.
  // A verdict closes the oldest entry. A second verdict for one completion,
  // such as a cv_ok after its cv_fail, finds no entry or the tag of a later
  // completion.
  bit [TAG_W-1:0] pending_tag[$];

  always @(posedge clk) begin
    if (flush) begin
      pending_tag.delete();
    end else begin
      if (cv_valid) begin
        a_verdict_has_completion :
        assert (pending_tag.size() != 0)
        else $error("second verdict or verdict without completion, tag %0d", cv_tag);
        if (pending_tag.size() != 0) begin
          a_verdict_in_order :
          assert (cv_tag == pending_tag[0])
          else $error("verdict for tag %0d while tag %0d waits", cv_tag, pending_tag[0]);
          void'(pending_tag.pop_front());
        end
      end
      for (int s = 0; s < SEG_N; s = s + 1) begin
        if (enter[s]) pending_tag.push_back(enter_tag[s*TAG_W+:TAG_W]);
      end
    end
  end

  final begin
    a_every_completion_closed :
    assert (pending_tag.size() == 0)
    else $error("%0d completions ended without a verdict", pending_tag.size());
  end

endmodule

// ----------------------------------------------------------------------------
// Expected counter table write port
// ----------------------------------------------------------------------------
module spk_rx_stream_lookup_chk (
    input wire clk,
    input wire rst,
    input wire park_valid_reg,
    input wire pend_wr,
    input wire pend_valid_reg,
    input wire in_fire,
    input wire open_bad,
    input wire lk_fire,
    input wire msg_fire,
    input wire [3:0] taken_push_reg,
    input wire [3:0] taken_pop_reg
);

  // a parked write holds the next lookup, so at most one write waits
  a_park_holds_lookup :
  assert property (@(posedge clk) disable iff (rst) park_valid_reg |-> !lk_fire);
  a_park_single :
  assert property (@(posedge clk) disable iff (rst) park_valid_reg |-> !pend_wr);

  // a pending advance is written only at a lookup, and a malformed frame end
  // leaves none behind
  a_pend_at_lookup :
  assert property (@(posedge clk) disable iff (rst) pend_wr |-> lk_fire);
  a_pend_dropped :
  assert property (@(posedge clk) disable iff (rst) in_fire && open_bad |=> !pend_valid_reg);

  // every lookup finds the valid bit sampled with its descriptor, and the
  // queue of sampled bits never wraps
  a_taken_queued :
  assert property (@(posedge clk) disable iff (rst) lk_fire |-> taken_push_reg != taken_pop_reg);
  a_taken_room :
  assert property (@(posedge clk) disable iff (rst) msg_fire && !lk_fire |->
                   taken_push_reg + 4'd1 != taken_pop_reg);

endmodule

// ----------------------------------------------------------------------------
// Descriptor order
// ----------------------------------------------------------------------------
module spk_rx_stream_in_chk (
    input wire clk,
    input wire rst,
    input wire gcm_beat_valid,
    input wire gcm_beat_sop,
    input wire [3:0] msg_ahead_reg
);

  // a message's first beat follows its descriptor by a cycle at least
  a_descriptor_first :
  assert property (@(posedge clk) disable iff (rst) gcm_beat_valid && gcm_beat_sop |->
                   msg_ahead_reg != 4'd0);

endmodule

// ----------------------------------------------------------------------------
// Input skid register
// ----------------------------------------------------------------------------
module spk_rx_stream_skid_chk (
    input wire clk,
    input wire rst,
    input wire rtr_valid,
    input wire rtr_ready,
    input wire skid_valid_reg,
    input wire s1_free
);

  // a full skid register refuses the router until stage 1 takes its beat
  a_skid_refuses :
  assert property (@(posedge clk) disable iff (rst) skid_valid_reg && !s1_free |-> !rtr_ready);
  a_skid_holds :
  assert property (@(posedge clk) disable iff (rst) skid_valid_reg && !s1_free |=>
                   skid_valid_reg);
  a_skid_fills :
  assert property (@(posedge clk) disable iff (rst) rtr_valid && rtr_ready && !s1_free |=>
                   skid_valid_reg);

endmodule

// ----------------------------------------------------------------------------
// Register FIFO
// ----------------------------------------------------------------------------
module spk_rx_stream_fifo_chk (
    input wire clk,
    input wire rst,
    input wire push,
    input wire pop,
    input wire empty,
    input wire full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) push |-> !full);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) pop |-> !empty);

endmodule

// ----------------------------------------------------------------------------
// Register FIFO with two pushes
// ----------------------------------------------------------------------------
module spk_rx_stream_fifo2_chk #(
    parameter DEPTH = 4
) (
    input wire                       clk,
    input wire                       rst,
    input wire                       push,
    input wire                       push2,
    input wire                       pop,
    input wire                       empty,
    input wire [$clog2(DEPTH+1)-1:0] count_reg
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst)
                   32'(count_reg) + 32'(push) + 32'(push2) <= DEPTH + 32'(pop && !empty));
  a_no_underflow :
  assert property (@(posedge clk) disable iff (rst) pop |-> !empty);

endmodule

bind spk_rx_stream spk_rx_stream_chk #(
    .DATA_W(DATA_W),
    .FUNC_W(FUNC_W),
    .KEY_W (KEY_W),
    .PH_N  (PH_N),
    .PD_N  (PD_N),
    .NPH_N (NPH_N),
    .P_ROWS(P_ROWS),
    .PA_W  (PA_W)
) u_spk_rx_stream_chk (
    .clk               (clk),
    .rst               (flush),
    .rtr_valid         (rtr_valid),
    .rtr_ready         (rtr_ready),
    .gcm_msg_valid     (gcm_msg_valid),
    .gcm_msg_ready     (gcm_msg_ready),
    .gcm_msg_key       (gcm_msg_key),
    .gcm_msg_iv        (gcm_msg_iv),
    .gcm_beat_valid    (gcm_beat_valid),
    .gcm_beat_ready    (gcm_beat_ready),
    .gcm_beat_data     (gcm_beat_data),
    .gcm_out_beat_valid(gcm_out_beat_valid),
    .se_empty          (se_empty),
    .mq_p_valid        (mq_p_valid),
    .mq_p_ready        (mq_p_ready),
    .mq_p_func         (mq_p_func),
    .mq_p_addr         (mq_p_addr),
    .mq_p_len_dw       (mq_p_len_dw),
    .mq_p_data_valid   (mq_p_data_valid),
    .mq_p_data_ready   (mq_p_data_ready),
    .mq_p_data_last    (mq_p_data_last),
    .mq_np_valid       (mq_np_valid),
    .mq_np_ready       (mq_np_ready),
    .mq_np_addr        (mq_np_addr),
    .mq_np_seq         (mq_np_seq),
    .ph_empty          (ph_empty),
    .ph_skip           (ph_skip),
    .ph_pop            (ph_pop),
    .ph_rows           (ph_rows),
    .pw_valid          (pw_valid),
    .pw2_valid         (pw2_valid),
    .cv_valid          (cv_valid),
    .cv_ok             (cv_ok),
    .cv_fail           (cv_fail),
    .rx_sfail_valid    (rx_sfail_valid),
    .ph_pend_reg       (ph_pend_reg),
    .pd_pend_reg       (pd_pend_reg),
    .nph_pend_reg      (nph_pend_reg)
);

bind spk_rx_stream spk_rx_stream_cv_chk #(
    .SEG_N   (SEG_N),
    .STREAM_N(STREAM_N),
    .TAG_W   (TAG_W)
) u_spk_rx_stream_cv_chk (
    .clk      (clk),
    .flush    (flush),
    .rtr_valid(rtr_valid),
    .rtr_ready(rtr_ready),
    .rtr_sop  (rtr_sop),
    .rtr_hdr  (rtr_hdr),
    .rtr_disp (rtr_disp),
    .rtr_dest (rtr_dest),
    .cv_valid (cv_valid),
    .cv_tag   (cv_tag)
);

bind spk_rx_stream_out spk_rx_stream_out_chk #(
    .ROW_W(ROW_W)
) u_spk_rx_stream_out_chk (
    .clk               (clk),
    .rst               (rst),
    .vd_go             (vd_go),
    .vd_msg            (vd_msg),
    .v_lk_ok           (v_lk_ok),
    .v_tag_ok          (v_tag_ok),
    .ph_push           (ph_push),
    .ph_skip           (ph_data[0]),
    .np_push           (np_push),
    .cv_ok             (cv_ok),
    .cb_wr_valid       (cb_wr_valid),
    .cb_wr2_valid      (cb_wr2_valid),
    .cb_wr_row         (cb_wr_row),
    .cb_wr2_row        (cb_wr2_row),
    .pw_valid          (pw_valid),
    .pw2_valid         (pw2_valid),
    .pw_row            (pw_row[7:0]),
    .pw2_row           (pw2_row[7:0]),
    .carry_valid_reg   (carry_valid_reg),
    .new2              (new2),
    .se_pop            (se_pop),
    .ev                (ev),
    .ev_second         (ev_second)
);

bind spk_rx_stream_lookup spk_rx_stream_lookup_chk u_spk_rx_stream_lookup_chk (
    .clk           (clk),
    .rst           (rst),
    .park_valid_reg(park_valid_reg),
    .pend_wr       (pend_wr),
    .pend_valid_reg(pend_valid_reg),
    .in_fire       (in_fire),
    .open_bad      (open_bad),
    .lk_fire       (lk_fire),
    .msg_fire      (msg_fire),
    .taken_push_reg(taken_push_reg),
    .taken_pop_reg (taken_pop_reg)
);

bind spk_rx_stream_in spk_rx_stream_in_chk u_spk_rx_stream_in_chk (
    .clk           (clk),
    .rst           (rst),
    .gcm_beat_valid(gcm_beat_valid),
    .gcm_beat_sop  (gcm_beat_sop),
    .msg_ahead_reg (msg_ahead_reg)
);

bind spk_rx_stream_skid spk_rx_stream_skid_chk u_spk_rx_stream_skid_chk (
    .clk           (clk),
    .rst           (rst),
    .rtr_valid     (rtr_valid),
    .rtr_ready     (rtr_ready),
    .skid_valid_reg(skid_valid_reg),
    .s1_free       (s1_free)
);

bind spk_rx_stream_fifo2 spk_rx_stream_fifo2_chk #(
    .DEPTH(DEPTH)
) u_spk_rx_stream_fifo2_chk (
    .clk      (clk),
    .rst      (rst),
    .push     (push),
    .push2    (push2),
    .pop      (pop),
    .empty    (empty),
    .count_reg(count_reg)
);

bind spk_rx_stream_fifo spk_rx_stream_fifo_chk u_spk_rx_stream_fifo_chk (
    .clk  (clk),
    .rst  (rst),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
