// ============================================================================
// spk_rx_stream_out.v : plaintext rows, tag check and release verdict
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_out #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter TAG_W    = `SPK_TAG_W,
    parameter ROW_W    = TAG_W + 3,
    parameter REC_W    = 8,
    parameter SE_W     = 8,
    parameter P_ROWS   = 160,
    parameter PH_W     = 8,
    parameter NQ_W     = 8,
    parameter VQ_W     = 2 * REC_W + 149 + 2 * $clog2(P_ROWS),
    parameter HQ_N     = 48,
    parameter SEG_N    = `SPK_SEG_N
) (
    input wire clk,
    input wire rst,

    // GCM output
    input wire              gcm_out_beat_valid,
    input wire [DATA_W-1:0] gcm_out_beat_data,
    input wire              gcm_tag_valid,
    input wire [     127:0] gcm_tag,

    // side record
    output wire            se_pop,
    input  wire [SE_W-1:0] se_head,

    // posted payload rows, two consecutive rows in a cycle
    output wire                      pw_valid,
    output wire [$clog2(P_ROWS)-1:0] pw_row,
    output wire [        DATA_W-1:0] pw_data,
    output wire                      pw2_valid,
    output wire [$clog2(P_ROWS)-1:0] pw2_row,
    output wire [        DATA_W-1:0] pw2_data,

    // completion buffer rows, two in a cycle
    output wire              cb_wr_valid,
    output wire [ ROW_W-1:0] cb_wr_row,
    output wire [DATA_W-1:0] cb_wr_data,
    output wire              cb_wr2_valid,
    output wire [ ROW_W-1:0] cb_wr2_row,
    output wire [DATA_W-1:0] cb_wr2_data,

    // verdicts, the second record of an entry in the second ports
    output wire             ph_push,
    output wire [ PH_W-1:0] ph_data,
    output wire             ph2_push,
    output wire [ PH_W-1:0] ph2_data,
    output wire             np_push,
    output wire [ NQ_W-1:0] np_data,
    output wire             np2_push,
    output wire [ NQ_W-1:0] np2_data,
    output wire             cv_valid,
    output wire [TAG_W-1:0] cv_tag,
    output wire             cv_ok,
    output wire             cv_fail,
    output wire [     15:0] cv_pseq,
    output wire             cv_relaxed,
    output wire             cv2_valid,
    output wire [TAG_W-1:0] cv2_tag,
    output wire             cv2_ok,
    output wire [     15:0] cv2_pseq,
    output wire             cv2_relaxed,
    output wire                ce_valid,
    output wire [   TAG_W-1:0] ce_tag,
    output wire [  FUNC_W-1:0] ce_func,
    output wire [STREAM_W-1:0] ce_stream,
    output wire                ce_ok,

    // credits and requests retired at the verdict
    output wire [       1:0] vd_cr_ph,
    output wire [       9:0] vd_cr_pd,
    output wire [       1:0] vd_cr_nph,
    output wire [       9:0] vd_cr_npd,
    output wire              vd_dec_valid,
    output wire [FUNC_W-1:0] vd_dec_func,
    output wire              vd_dec2_valid,
    output wire [FUNC_W-1:0] vd_dec2_func,

    // tag failure
    input  wire [    STREAM_N-1:0] stream_active,
    output wire                    vd_evt_valid,
    output wire [    STREAM_W-1:0] vd_evt_stream,
    output wire [`SPK_SFAIL_W-1:0] vd_evt_cause,
    input  wire                    count_rst,
    output wire [            31:0] rx_discard_count,

    // raw headers in end record order, and the error event of each verdict
    input  wire                       hq_push,
    input  wire [              128:0] hq_hdr,
    // read only with two segments
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              127:0] hq2_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       vd_log_valid,
    output wire [         FUNC_W-1:0] vd_log_func,
    output wire [`SPK_EVT_CODE_W-1:0] vd_log_code,
    output wire [              127:0] vd_log_hdr,

    // headers of the two records in log order, for the buffers
    output wire [              127:0] vd_hdr,
    output wire [              127:0] vd2_hdr
);

  // --------------------------------------------------------------------------
  // Layouts (see spk_rx_stream_rec and spk_rx_stream_side)
  // --------------------------------------------------------------------------
  localparam DW_N = DATA_W / 32;
  localparam LDW = $clog2(DW_N);
  localparam PA_W = $clog2(P_ROWS);

  localparam R_MSG = 0;
  localparam R_CLS = 6;

  localparam S_EN = 0;
  localparam S_FIRST = 1;
  localparam S_END = 2;
  localparam S_CPL = 3;
  localparam S_SH = 4;
  localparam S_P = S_SH + LDW;
  localparam S_N = S_P + LDW;
  localparam S_ROW = S_N + LDW + 1;
  localparam S_EV = S_ROW + ROW_W;
  localparam S_B_EN = S_EV + 1 + 1 + 3 + 128 + REC_W;
  localparam S_B_CPL = S_B_EN + 1;
  localparam S_B_SH = S_B_CPL + 1;
  localparam S_B_P = S_B_SH + LDW;
  localparam S_B_N = S_B_P + LDW;
  localparam S_B_ROW = S_B_N + LDW + 1;
  localparam S_B_END = S_B_ROW + ROW_W;
  localparam S_SWAP = S_B_END + 1;
  localparam S_C_EV = S_SWAP + 1;
  localparam S_C_REC = S_C_EV + 1;

  // verdict record: {rows, first row, lookup ok, cause, received tag, record},
  // then the second record {valid, record, first row, rows}
  localparam V_LKOK = 0;
  localparam V_LKC = 1;
  localparam V_RXTAG = 4;
  localparam V_REC = 132;
  localparam V_PSTART = V_REC + REC_W;
  localparam V_PROWS = V_PSTART + PA_W;
  localparam V_B_EV = V_PROWS + 8;
  localparam V_B_REC = V_B_EV + 1;
  localparam V_B_PSTART = V_B_REC + REC_W;
  localparam V_B_PROWS = V_B_PSTART + PA_W;

  // --------------------------------------------------------------------------
  // Row assembly
  // --------------------------------------------------------------------------
  wire beat = gcm_out_beat_valid;
  wire st_en = beat && se_head[S_EN];
  wire st_first = se_head[S_FIRST];
  wire st_end = se_head[S_END];
  wire [LDW-1:0] st_sh = se_head[S_SH+:LDW];
  wire [LDW-1:0] st_p = se_head[S_P+:LDW];
  wire [LDW:0] st_n = se_head[S_N+:LDW+1];

  reg [DATA_W-1:0] acc_reg;
  reg [ROW_W-1:0] crow_reg;
  reg [PA_W-1:0] pw_ptr_reg;
  reg [PA_W-1:0] pstart_reg;
  reg cpl_reg;

  reg [DATA_W-1:0] rot;
  reg [DATA_W-1:0] rot_b;
  reg [DATA_W-1:0] head_b;
  reg [DATA_W-1:0] row_b;
  reg [DATA_W-1:0] left_b;
  reg [DATA_W-1:0] acc_in;
  reg [DATA_W-1:0] row_full;
  reg [DATA_W-1:0] leftover;
  reg [LDW+1:0] tot;
  reg full;
  reg [LDW-1:0] q;
  integer l;

  // head of a second TLP in the beat, or a short posted write that ends in it
  wire st_b_en = beat && se_head[S_B_EN];
  wire st_b_end = se_head[S_B_END];
  wire [LDW-1:0] st_b_sh = se_head[S_B_SH+:LDW];
  wire [LDW-1:0] st_b_p = se_head[S_B_P+:LDW];
  wire [LDW:0] st_b_n = se_head[S_B_N+:LDW+1];
  wire [LDW+1:0] st_b_tot = {2'b00, st_b_p} + {1'b0, st_b_n};
  wire [LDW-1:0] st_b_q = st_b_tot[LDW-1:0];
  wire st_b_full = {{(30 - LDW) {1'b0}}, st_b_tot} >= DW_N;

  always @* begin
    for (l = 0; l < DW_N; l = l + 1) begin
      rot[32*l+:32] = gcm_out_beat_data[32*((l+DW_N-{{(32-LDW) {1'b0}}, st_sh})%DW_N)+:32];
      rot_b[32*l+:32] = gcm_out_beat_data[32*((l+DW_N-{{(32-LDW) {1'b0}}, st_b_sh})%DW_N)+:32];
      head_b[32*l+:32] = (l >= st_b_p && l < st_b_tot) ? rot_b[32*l+:32] : 32'd0;
      row_b[32*l+:32] = (l >= st_b_p) ? rot_b[32*l+:32] : 32'd0;
      left_b[32*l+:32] = (l < st_b_q) ? rot_b[32*l+:32] : 32'd0;
    end
    acc_in = st_first ? {DATA_W{1'b0}} : acc_reg;
    tot = {2'b00, st_p} + {1'b0, st_n};
    full = {{(30 - LDW) {1'b0}}, tot} >= DW_N;
    q = tot[LDW-1:0];
    for (l = 0; l < DW_N; l = l + 1) begin
      row_full[32*l+:32] = (l < st_p) ? acc_in[32*l+:32] : rot[32*l+:32];
      if (full) begin
        leftover[32*l+:32] = (l < q) ? rot[32*l+:32] : 32'd0;
      end else begin
        leftover[32*l+:32] = (l < st_p) ? acc_in[32*l+:32] : ((l < tot) ? rot[32*l+:32] : 32'd0);
      end
    end
  end

  wire emit1 = st_en && (full || (st_end && tot != 0));
  wire [DATA_W-1:0] emit1_data = full ? row_full : leftover;
  wire emit2 = st_en && full && st_end && (q != {LDW{1'b0}});
  wire st_cpl = st_first ? se_head[S_CPL] : cpl_reg;
  wire [ROW_W-1:0] row_now = st_first ? se_head[S_ROW+:ROW_W] : crow_reg;
  wire [PA_W-1:0] pstart_now = st_first ? pw_ptr_reg : pstart_reg;

  // A completion head that fills its first row beside the tail of another
  // TLP holds that row for one beat, because the tail may already take both
  // write ports. It goes out with the next beat of the same TLP, whose rows
  // follow it, so the two writes of a cycle always fall in different banks.
  reg hold_valid_reg;
  reg [ROW_W-1:0] hold_row_reg;
  reg [DATA_W-1:0] hold_data_reg;
  wire hold_load = st_b_en && st_b_full && se_head[S_B_CPL];
  wire hold_use = st_en && hold_valid_reg;

  function [PA_W-1:0] p_next;
    input [PA_W-1:0] ptr;
    begin
      p_next = (ptr == P_ROWS[PA_W-1:0] - 1'b1) ? {PA_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  // Posted rows are numbered as they are emitted, in TLP order. A short
  // posted write that ends in segment 1 writes its only row after the rows
  // of the first TLP.
  wire emit1_posted = emit1 && !st_cpl;
  wire emit2_posted = emit2 && !st_cpl;
  wire emit_b = st_b_en && st_b_end && !se_head[S_B_CPL] && (st_b_n != {(LDW + 1) {1'b0}});
  wire [PA_W-1:0] ptr_after_one = p_next(pw_ptr_reg);
  wire [PA_W-1:0] ptr_after_two = p_next(ptr_after_one);
  wire [PA_W-1:0] ptr_after_emits = emit1_posted ?
      (emit2_posted ? ptr_after_two : ptr_after_one) : pw_ptr_reg;
  wire [PA_W-1:0] b_pstart = ptr_after_emits;
  wire [PA_W-1:0] ptr_next = emit_b ? p_next(ptr_after_emits) : ptr_after_emits;

  // end records for the verdict
  wire ev = beat && se_head[S_EV];
  wire ev_second = se_head[S_C_EV];
  wire swap = se_head[S_SWAP];
  wire ev_stored = st_en && st_end && !swap;
  // rows written for the posted TLP, counted so that a frame cut short frees
  // exactly what it used
  reg [7:0] rows_reg;
  wire [7:0] rows_before = st_first ? 8'd0 : rows_reg;
  wire [7:0] rows_stored = rows_before + {7'd0, emit1_posted} + {7'd0, emit2_posted};
  wire [7:0] ev_rows = (ev_stored && !se_head[S_CPL]) ? rows_stored : 8'd0;
  wire [7:0] second_rows = swap ? rows_stored : {7'd0, emit_b};
  wire [PA_W-1:0] second_pstart = swap ? pstart_now : b_pstart;
  wire [VQ_W-1:0] ev_vq = {
    second_rows,
    second_pstart,
    se_head[S_C_REC+:REC_W],
    ev_second,
    ev_rows,
    pstart_now,
    se_head[S_EV+1+:V_REC+REC_W]
  };

  // The second completion row of a cycle is the held head row or the second
  // row of a last beat. Only a frame cut short can have both, and its rows
  // are never released, so its second row is dropped then.
  wire second_load = hold_use || (emit2 && st_cpl);

  // Posted rows leave in order, two a cycle, so the two rows of a cycle are
  // consecutive and fall in different banks. A beat can emit three rows (the
  // last two of one TLP and a short write beside it), and the third waits a
  // cycle in the carry register. The beat after it starts with a new TLP,
  // because the short write in segment 1 ended, and emits two rows at most,
  // so one waiting row is enough.
  reg carry_valid_reg;
  reg [PA_W-1:0] carry_prow_reg;
  reg [DATA_W-1:0] carry_data_reg;
  wire [DATA_W-1:0] new0_data = emit1_posted ? emit1_data : head_b;
  wire [DATA_W-1:0] new1_data = emit2_posted ? leftover : head_b;
  wire new0 = emit1_posted || emit_b;
  wire new1 = emit1_posted && (emit2_posted || emit_b);
  wire new2 = emit2_posted && emit_b;
  wire slot0_valid = carry_valid_reg || new0;
  wire slot1_valid = carry_valid_reg ? new0 : new1;
  wire carry_next = carry_valid_reg ? new1 : new2;
  wire [PA_W-1:0] slot0_prow = carry_valid_reg ? carry_prow_reg : pw_ptr_reg;
  wire [PA_W-1:0] slot1_prow = carry_valid_reg ? pw_ptr_reg : ptr_after_one;
  wire [PA_W-1:0] carry_prow = carry_valid_reg ? ptr_after_one : ptr_after_two;

  // write slots: a beat's first completion row and its second, and two
  // posted rows
  reg w_valid_reg;
  reg [ROW_W-1:0] w_row_reg;
  reg [DATA_W-1:0] w_data_reg;
  reg second_valid_reg;
  reg [ROW_W-1:0] second_row_reg;
  reg [DATA_W-1:0] second_data_reg;
  reg p_valid_reg;
  reg [PA_W-1:0] p_prow_reg;
  reg [DATA_W-1:0] p_data_reg;
  reg p2_valid_reg;
  reg [PA_W-1:0] p2_prow_reg;
  reg [DATA_W-1:0] p2_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      w_valid_reg <= 1'b0;
      second_valid_reg <= 1'b0;
      p_valid_reg <= 1'b0;
      p2_valid_reg <= 1'b0;
      carry_valid_reg <= 1'b0;
      hold_valid_reg <= 1'b0;
      pw_ptr_reg <= {PA_W{1'b0}};
      cpl_reg <= 1'b0;
    end else begin
      w_valid_reg <= emit1 && st_cpl;
      second_valid_reg <= second_load;
      p_valid_reg <= slot0_valid;
      p2_valid_reg <= slot1_valid;
      carry_valid_reg <= carry_next;
      pw_ptr_reg <= ptr_next;
      if (hold_load) hold_valid_reg <= 1'b1;
      else if (st_en) hold_valid_reg <= 1'b0;
      if (st_b_en) cpl_reg <= se_head[S_B_CPL];
      else if (st_en) cpl_reg <= st_cpl;
    end
  end

  always @(posedge clk) begin
    if (st_b_en) begin
      rows_reg <= 8'd0;
      acc_reg <= st_b_full ? left_b : head_b;
      pstart_reg <= b_pstart;
      crow_reg <= st_b_full ? se_head[S_B_ROW+:ROW_W] + 1'b1 : se_head[S_B_ROW+:ROW_W];
    end else if (st_en) begin
      rows_reg <= rows_before + {7'd0, emit1};
      acc_reg <= leftover;
      pstart_reg <= pstart_now;
      crow_reg <= emit1 ? row_now + 1'b1 : row_now;
    end
    if (hold_load) begin
      hold_row_reg  <= se_head[S_B_ROW+:ROW_W];
      hold_data_reg <= row_b;
    end
    if (emit1 && st_cpl) begin
      w_row_reg  <= row_now;
      w_data_reg <= emit1_data;
    end
    if (second_load) begin
      second_row_reg  <= hold_use ? hold_row_reg : row_now + 1'b1;
      second_data_reg <= hold_use ? hold_data_reg : leftover;
    end
    if (slot0_valid) begin
      p_prow_reg <= slot0_prow;
      p_data_reg <= carry_valid_reg ? carry_data_reg : new0_data;
    end
    if (slot1_valid) begin
      p2_prow_reg <= slot1_prow;
      p2_data_reg <= carry_valid_reg ? new0_data : new1_data;
    end
    if (carry_next) begin
      carry_prow_reg <= carry_prow;
      carry_data_reg <= carry_valid_reg ? new1_data : head_b;
    end
  end

  assign se_pop = beat;
  assign pw_valid = p_valid_reg;
  assign pw_row = p_prow_reg;
  assign pw_data = p_data_reg;
  assign pw2_valid = p2_valid_reg;
  assign pw2_row = p2_prow_reg;
  assign pw2_data = p2_data_reg;
  assign cb_wr_valid = w_valid_reg;
  assign cb_wr_row = w_row_reg;
  assign cb_wr_data = w_data_reg;
  assign cb_wr2_valid = second_valid_reg;
  assign cb_wr2_row = second_row_reg;
  assign cb_wr2_data = second_data_reg;

  // --------------------------------------------------------------------------
  // Verdict queue
  // --------------------------------------------------------------------------
  // Every row of a completion is written in the cycle after its last beat,
  // so its record goes to the queue at once. Records of clear TLPs queue
  // behind a stream TLP waiting for its tag, one per beat for at most the
  // tag gap.
  wire vq_pop;
  wire [VQ_W-1:0] vq_head;
  wire vq_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire vq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_stream_fifo #(
      .WIDTH(VQ_W),
      .DEPTH(16)
  ) u_verdict_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (ev),
      .push_data(ev_vq),
      .pop      (vq_pop),
      .head     (vq_head),
      .empty    (vq_empty),
      .full     (vq_full)
  );

  // --------------------------------------------------------------------------
  // Raw headers for the error log
  // --------------------------------------------------------------------------
  // One entry per end record, from the GCM input to the verdict, so the
  // queue covers the side records and the verdict queue together.
  wire hq_pop;
  wire [128:0] hq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire hq_empty;
  wire hq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_stream_fifo #(
      .WIDTH(129),
      .DEPTH(HQ_N)
  ) u_header_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (hq_push),
      .push_data(hq_hdr),
      .pop      (hq_pop),
      .head     (hq_head),
      .empty    (hq_empty),
      .full     (hq_full)
  );

  // Headers of second end records, which only two segments can have. They
  // are pushed a cycle late from registers, to keep the beat fire off a
  // 128-bit write, and the verdict comes later than that.
  wire [127:0] hq2_head;

  generate
    if (SEG_N > 1) begin : g_second_header
      reg         hq2_push_reg;
      reg [127:0] hq2_hdr_reg;
      /* verilator lint_off UNUSEDSIGNAL */
      wire        hq2_empty;
      wire        hq2_full;
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        if (rst) begin
          hq2_push_reg <= 1'b0;
        end else begin
          hq2_push_reg <= hq_push;
        end
        hq2_hdr_reg <= hq2_hdr;
      end

      spk_rx_stream_fifo #(
          .WIDTH(128),
          .DEPTH(HQ_N)
      ) u_second_header_queue (
          .clk      (clk),
          .rst      (rst),
          .push     (hq2_push_reg),
          .push_data(hq2_hdr_reg),
          .pop      (hq_pop),
          .head     (hq2_head),
          .empty    (hq2_empty),
          .full     (hq2_full)
      );
    end else begin : g_one_header
      assign hq2_head = 128'd0;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Tag queue
  // --------------------------------------------------------------------------
  wire tq_empty;
  wire [127:0] tq_head;
  // Tags arrive at most one per message, so the queue is sized by the tag gap
  // and the bound FIFO checker watches for overflow.
  /* verilator lint_off UNUSEDSIGNAL */
  wire tq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire vd_msg = vq_head[V_REC+R_MSG];
  wire vd_go;
  wire tag_direct = tq_empty && gcm_tag_valid;
  wire tq_push = gcm_tag_valid && !(tag_direct && vd_go && vd_msg);
  wire tq_pop = vd_go && vd_msg && !tq_empty;

  spk_rx_stream_fifo #(
      .WIDTH(128),
      .DEPTH(8)
  ) u_tag_queue (
      .clk      (clk),
      .rst      (rst),
      .push     (tq_push),
      .push_data(gcm_tag),
      .pop      (tq_pop),
      .head     (tq_head),
      .empty    (tq_empty),
      .full     (tq_full)
  );

  // --------------------------------------------------------------------------
  // Tag check
  // --------------------------------------------------------------------------
  wire [REC_W-1:0] v_rec = vq_head[V_REC+:REC_W];
  wire [1:0] v_cls = v_rec[R_CLS+:2];
  wire v_lk_ok = vq_head[V_LKOK];
  wire [2:0] v_lk_cause = vq_head[V_LKC+:3];
  wire [7:0] v_rows = vq_head[V_PROWS+:8];
  wire [PA_W-1:0] v_pstart = vq_head[V_PSTART+:PA_W];
  wire b_valid = vq_head[V_B_EV];
  wire [REC_W-1:0] b_rec = vq_head[V_B_REC+:REC_W];
  wire [7:0] b_rows = vq_head[V_B_PROWS+:8];
  wire [PA_W-1:0] b_head_pstart = vq_head[V_B_PSTART+:PA_W];
  // Both tags are compared and the queue state picks a result, to keep the
  // empty flag off the 128-bit tag mux.
  wire tag_ok_direct = (gcm_tag == vq_head[V_RXTAG+:128]);
  wire tag_ok_queued = (tq_head == vq_head[V_RXTAG+:128]);
  wire v_tag_ok = tq_empty ? tag_ok_direct : tag_ok_queued;

  assign vd_go  = !vq_empty && (!vd_msg || !tq_empty || gcm_tag_valid);
  assign vq_pop = vd_go;

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  spk_rx_stream_verdict #(
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .TAG_W   (TAG_W),
      .REC_W   (REC_W),
      .P_ROWS  (P_ROWS),
      .PH_W    (PH_W),
      .NQ_W    (NQ_W)
  ) u_verdict (
      .clk             (clk),
      .rst             (rst),
      .vd_go           (vd_go),
      .vd_msg          (vd_msg),
      .v_rec           (v_rec),
      .v_cls           (v_cls),
      .v_lk_ok         (v_lk_ok),
      .v_lk_cause      (v_lk_cause),
      .v_tag_ok        (v_tag_ok),
      .v_rows          (v_rows),
      .v_pstart        (v_pstart),
      .b_valid         (b_valid),
      .b_rec           (b_rec),
      .b_rows          (b_rows),
      .b_pstart        (b_head_pstart),
      .ph_push         (ph_push),
      .ph_data         (ph_data),
      .ph2_push        (ph2_push),
      .ph2_data        (ph2_data),
      .np_push         (np_push),
      .np_data         (np_data),
      .np2_push        (np2_push),
      .np2_data        (np2_data),
      .cv_valid        (cv_valid),
      .cv_tag          (cv_tag),
      .cv_ok           (cv_ok),
      .cv_fail         (cv_fail),
      .cv_pseq         (cv_pseq),
      .cv_relaxed      (cv_relaxed),
      .cv2_valid       (cv2_valid),
      .cv2_tag         (cv2_tag),
      .cv2_ok          (cv2_ok),
      .cv2_pseq        (cv2_pseq),
      .cv2_relaxed     (cv2_relaxed),
      .ce_valid        (ce_valid),
      .ce_tag          (ce_tag),
      .ce_func         (ce_func),
      .ce_stream       (ce_stream),
      .ce_ok           (ce_ok),
      .vd_cr_ph        (vd_cr_ph),
      .vd_cr_pd        (vd_cr_pd),
      .vd_cr_nph       (vd_cr_nph),
      .vd_cr_npd       (vd_cr_npd),
      .vd_dec_valid    (vd_dec_valid),
      .vd_dec_func     (vd_dec_func),
      .vd_dec2_valid   (vd_dec2_valid),
      .vd_dec2_func    (vd_dec2_func),
      .stream_active   (stream_active),
      .vd_evt_valid    (vd_evt_valid),
      .vd_evt_stream   (vd_evt_stream),
      .vd_evt_cause    (vd_evt_cause),
      .count_rst       (count_rst),
      .rx_discard_count(rx_discard_count),
      .hq_pop          (hq_pop),
      .hq_head         (hq_head),
      .hq2_head        (hq2_head),
      .vd_log_valid    (vd_log_valid),
      .vd_log_func     (vd_log_func),
      .vd_log_code     (vd_log_code),
      .vd_log_hdr      (vd_log_hdr),
      .vd_hdr          (vd_hdr),
      .vd2_hdr         (vd2_hdr)
  );

endmodule
