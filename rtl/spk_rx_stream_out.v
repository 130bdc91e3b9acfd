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
    parameter VQ_W     = 2 * REC_W + 149 + 2 * $clog2(P_ROWS)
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

    // verdict queue (records waiting for their tag)
    output wire            vq_push,
    output wire [VQ_W-1:0] vq_data,
    output wire            vq_pop,
    input  wire [VQ_W-1:0] vq_head,
    input  wire            vq_empty,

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

    // raw headers in verdict order, and the error event of each verdict
    output wire                     hq_pop,
    input  wire [            128:0] hq_head,
    output wire                     vd_log_valid,
    output wire [       FUNC_W-1:0] vd_log_func,
    output wire [`SPK_EVT_CODE_W-1:0] vd_log_code,
    output wire [            127:0] vd_log_hdr
);

  // --------------------------------------------------------------------------
  // Layouts (see spk_rx_stream_rec and spk_rx_stream_side)
  // --------------------------------------------------------------------------
  localparam DW_N = DATA_W / 32;
  localparam LDW = $clog2(DW_N);
  localparam PA_W = $clog2(P_ROWS);

  localparam R_MSG = 0;
  localparam R_DISC = 4;
  localparam R_CLS = 6;
  localparam R_CRP = 8;
  localparam R_CRNP = 9;
  localparam R_CRD = 10;
  localparam R_PFX = 1;
  localparam R_REQ = 19;
  localparam R_RO = 20;
  localparam R_LEN = 21;
  localparam R_FBE = 32;
  localparam R_LBE = 36;
  localparam R_ADDR = 40;
  localparam R_REQID = 72;
  localparam R_TAG = 88;
  localparam R_ATTR = 96;
  localparam R_TC = 99;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_BADF = REC_W - 1;

  localparam CLS_DROP = 2'd0;
  localparam CLS_P = 2'd1;
  localparam CLS_NP = 2'd2;
  localparam CLS_CPL = 2'd3;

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

  // Every row of a completion is written in the cycle after its last beat,
  // so its record goes to the queue at once.
  assign vq_push = ev;
  assign vq_data = ev_vq;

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
  // Verdict
  // --------------------------------------------------------------------------
  wire [REC_W-1:0] v_rec = vq_head[V_REC+:REC_W];
  wire [1:0] v_cls = v_rec[R_CLS+:2];
  wire [STREAM_W-1:0] v_stream = v_rec[R_STREAM+:STREAM_W];
  wire v_disc = v_rec[R_DISC];
  wire v_lk_ok = vq_head[V_LKOK];
  wire [7:0] v_rows = vq_head[V_PROWS+:8];
  // Both tags are compared and the queue state picks a result, to keep the
  // empty flag off the 128-bit tag mux.
  wire tag_ok_direct = (gcm_tag == vq_head[V_RXTAG+:128]);
  wire tag_ok_queued = (tq_head == vq_head[V_RXTAG+:128]);
  wire v_tag_ok = tq_empty ? tag_ok_direct : tag_ok_queued;

  reg [STREAM_N-1:0] vd_failed_reg;
  reg [15:0] pseq_reg;
  reg [31:0] disc_count_reg;

  assign vd_go  = !vq_empty && (!vd_msg || !tq_empty || gcm_tag_valid);
  assign vq_pop = vd_go;

  wire v_active = stream_active[v_stream];
  wire v_good = !vd_msg || (v_lk_ok && v_tag_ok && !vd_failed_reg[v_stream]);
  wire v_bad = v_rec[R_BADF];
  wire v_deliver = v_good && !v_disc && !v_bad && (v_cls != CLS_DROP);
  wire v_skip = !v_deliver && (v_cls == CLS_P) && (v_rows != 8'd0);
  wire v_posted = v_deliver && (v_cls == CLS_P);

  // The second record is a clear TLP without a prefix, so it is good and
  // takes its verdict with the first one.
  wire b_valid = vq_head[V_B_EV];
  wire [REC_W-1:0] b_rec = vq_head[V_B_REC+:REC_W];
  wire [1:0] b_cls = b_rec[R_CLS+:2];
  wire [7:0] b_rows = vq_head[V_B_PROWS+:8];
  wire b_deliver = !b_rec[R_BADF] && !b_rec[R_DISC] && (b_cls != CLS_DROP);
  wire b_skip = !b_deliver && (b_cls == CLS_P) && (b_rows != 8'd0);
  wire b_posted = b_valid && b_deliver && (b_cls == CLS_P);
  // The sums are formed ahead, so the tag compare only selects one.
  wire [15:0] pseq_one = pseq_reg + 16'd1;
  wire [15:0] pseq_two = pseq_reg + 16'd2;
  wire [15:0] b_pseq = v_posted ? pseq_one : pseq_reg;
  wire [15:0] pseq_next = v_posted ? (b_posted ? pseq_two : pseq_one) :
      (b_posted ? pseq_one : pseq_reg);

  // credits of both records that are not held by a buffer
  wire a_cr_ph = v_rec[R_CRP] && !(v_deliver || v_skip);
  wire a_cr_nph = v_rec[R_CRNP] && !v_deliver;
  wire b_cr_ph = b_valid && b_rec[R_CRP] && !(b_deliver || b_skip);
  wire b_cr_nph = b_valid && b_rec[R_CRNP] && !b_deliver;

  reg cv_valid_reg;
  reg [TAG_W-1:0] cv_tag_reg;
  reg cv_ok_reg;
  reg [15:0] cv_pseq_reg;
  reg cv_relaxed_reg;
  reg cv2_valid_reg;
  reg [TAG_W-1:0] cv2_tag_reg;
  reg cv2_ok_reg;
  reg [15:0] cv2_pseq_reg;
  reg cv2_relaxed_reg;
  reg [1:0] cr_ph_reg;
  reg [9:0] cr_pd_reg;
  reg [1:0] cr_nph_reg;
  reg [9:0] cr_npd_reg;
  reg dec_valid_reg;
  reg [FUNC_W-1:0] dec_func_reg;
  reg dec2_valid_reg;
  reg [FUNC_W-1:0] dec2_func_reg;
  reg evt_valid_reg;
  reg [STREAM_W-1:0] evt_stream_reg;
  integer f;

  always @(posedge clk) begin
    if (rst) begin
      vd_failed_reg <= {STREAM_N{1'b0}};
      pseq_reg <= 16'd0;
      cv_valid_reg <= 1'b0;
      cv2_valid_reg <= 1'b0;
      cr_ph_reg <= 2'd0;
      cr_nph_reg <= 2'd0;
      dec_valid_reg <= 1'b0;
      dec2_valid_reg <= 1'b0;
      evt_valid_reg <= 1'b0;
    end else begin
      for (f = 0; f < STREAM_N; f = f + 1) begin
        if (!stream_active[f]) vd_failed_reg[f] <= 1'b0;
      end
      cv_valid_reg <= vd_go && (v_cls == CLS_CPL);
      cv2_valid_reg <= vd_go && b_valid && (b_cls == CLS_CPL);
      cr_ph_reg <= vd_go ? {1'b0, a_cr_ph} + {1'b0, b_cr_ph} : 2'd0;
      cr_nph_reg <= vd_go ? {1'b0, a_cr_nph} + {1'b0, b_cr_nph} : 2'd0;
      dec_valid_reg <= vd_go && v_rec[R_REQ] && !v_deliver;
      dec2_valid_reg <= vd_go && b_valid && b_rec[R_REQ] && !b_deliver;
      evt_valid_reg <= vd_go && vd_msg && !v_bad && v_lk_ok && !v_tag_ok && v_active &&
          !vd_failed_reg[v_stream];
      if (vd_go) begin
        if (vd_msg && !v_good && !v_bad && v_active) vd_failed_reg[v_stream] <= 1'b1;
        pseq_reg <= pseq_next;
      end
    end
  end

  always @(posedge clk) begin
    cv_tag_reg <= v_rec[R_TAG+:TAG_W];
    cv_ok_reg <= v_deliver;
    cv_pseq_reg <= pseq_reg;
    cv_relaxed_reg <= v_rec[R_RO];
    cv2_tag_reg <= b_rec[R_TAG+:TAG_W];
    cv2_ok_reg <= b_deliver;
    cv2_pseq_reg <= b_pseq;
    cv2_relaxed_reg <= b_rec[R_RO];
    cr_pd_reg <= (a_cr_ph ? {1'b0, v_rec[R_CRD+:9]} : 10'd0) +
        (b_cr_ph ? {1'b0, b_rec[R_CRD+:9]} : 10'd0);
    cr_npd_reg <= (a_cr_nph ? {1'b0, v_rec[R_CRD+:9]} : 10'd0) +
        (b_cr_nph ? {1'b0, b_rec[R_CRD+:9]} : 10'd0);
    dec_func_reg <= v_rec[R_FUNC+:FUNC_W];
    dec2_func_reg <= b_rec[R_FUNC+:FUNC_W];
    evt_stream_reg <= v_stream;
  end

  // posted and non-posted entries are written in the verdict cycle itself
  assign ph_push = vd_go && (v_cls == CLS_P) && (v_deliver || v_skip);
  assign ph_data = {
    v_rec[R_TC+:3],
    v_rec[R_ATTR+:3],
    v_rec[R_TAG+:8],
    v_rec[R_REQID+:16],
    v_rows,
    vq_head[V_PSTART+:PA_W],
    v_rec[R_LBE+:4],
    v_rec[R_FBE+:4],
    v_rec[R_LEN+:11],
    v_rec[R_ADDR+:32],
    v_rec[R_FUNC+:FUNC_W],
    v_skip
  };
  assign np_push = vd_go && (v_cls == CLS_NP) && v_deliver;
  assign np_data = {
    pseq_reg,
    v_rec[R_TC+:3],
    v_rec[R_ATTR+:3],
    v_rec[R_TAG+:8],
    v_rec[R_REQID+:16],
    v_rec[R_LBE+:4],
    v_rec[R_FBE+:4],
    v_rec[R_LEN+:11],
    v_rec[R_ADDR+:32],
    v_rec[R_FUNC+:FUNC_W]
  };
  assign ph2_push = vd_go && b_valid && (b_cls == CLS_P) && (b_deliver || b_skip);
  assign ph2_data = {
    b_rec[R_TC+:3],
    b_rec[R_ATTR+:3],
    b_rec[R_TAG+:8],
    b_rec[R_REQID+:16],
    b_rows,
    vq_head[V_B_PSTART+:PA_W],
    b_rec[R_LBE+:4],
    b_rec[R_FBE+:4],
    b_rec[R_LEN+:11],
    b_rec[R_ADDR+:32],
    b_rec[R_FUNC+:FUNC_W],
    b_skip
  };
  assign np2_push = vd_go && b_valid && (b_cls == CLS_NP) && b_deliver;
  assign np2_data = {
    b_pseq,
    b_rec[R_TC+:3],
    b_rec[R_ATTR+:3],
    b_rec[R_TAG+:8],
    b_rec[R_REQID+:16],
    b_rec[R_LBE+:4],
    b_rec[R_FBE+:4],
    b_rec[R_LEN+:11],
    b_rec[R_ADDR+:32],
    b_rec[R_FUNC+:FUNC_W]
  };
  assign cv_valid = cv_valid_reg;
  assign cv_tag = cv_tag_reg;
  assign cv_ok = cv_valid_reg && cv_ok_reg;
  assign cv_fail = cv_valid_reg && !cv_ok_reg;
  assign cv_pseq = cv_pseq_reg;
  assign cv_relaxed = cv_relaxed_reg;
  assign cv2_valid = cv2_valid_reg;
  assign cv2_tag = cv2_tag_reg;
  assign cv2_ok = cv2_ok_reg;
  assign cv2_pseq = cv2_pseq_reg;
  assign cv2_relaxed = cv2_relaxed_reg;
  assign vd_cr_ph = cr_ph_reg;
  assign vd_cr_pd = (cr_ph_reg != 2'd0) ? cr_pd_reg : 10'd0;
  assign vd_cr_nph = cr_nph_reg;
  assign vd_cr_npd = (cr_nph_reg != 2'd0) ? cr_npd_reg : 10'd0;
  assign vd_dec_valid = dec_valid_reg;
  assign vd_dec_func = dec_func_reg;
  assign vd_dec2_valid = dec2_valid_reg;
  assign vd_dec2_func = dec2_func_reg;
  assign vd_evt_valid = evt_valid_reg;
  assign vd_evt_stream = evt_stream_reg;
  assign vd_evt_cause = `SPK_SFAIL_TAG;
  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------
  // A lookup failure is logged here rather than at the lookup, so that every
  // event of the engine comes from the one verdict per cycle. The contents of
  // a stream TLP (poison, completion status) are logged only once its tag has
  // verified, and for a completion only when the router found it matching
  // its tag and left the report here. Configuration requests skip the
  // stream checks.
  function automatic [127:0] log_order(input [127:0] header);
    integer d;
    integer k;
    begin
      for (d = 0; d < 4; d = d + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          log_order[d*32+(3-k)*8+:8] = header[(4*d+k)*8+:8];
        end
      end
      if (!header[5]) log_order[127:96] = 32'd0;
    end
  endfunction

  wire [4:0] h_type = hq_head[4:0];
  wire h_cfg = (h_type == `SPK_TYPE_CFG0) || (h_type == `SPK_TYPE_CFG1);
  wire h_poisoned = hq_head[22];
  wire [2:0] h_status = hq_head[55:53];
  wire h_report = hq_head[128];
  wire [2:0] v_lk_cause = vq_head[V_LKC+:3];

  wire ide_lookup = vd_msg && !v_lk_ok && v_lk_cause != `SPK_SFAIL_NONE;
  wire ide_tag = vd_msg && v_lk_ok && !v_tag_ok && v_active && !vd_failed_reg[v_stream];
  wire ide_range = !vd_msg && v_rec[R_PFX];
  wire ide = !v_bad && !h_cfg && (ide_lookup || ide_tag || ide_range);
  wire verified = vd_msg && v_good && !v_bad && !v_disc && !h_cfg;
  wire content = verified && h_report;
  wire log_poison = content && h_poisoned;
  wire h_cpl = (h_type == `SPK_TYPE_CPL);
  wire log_crs = content && h_cpl && h_status == `SPK_CPL_CRS;
  wire log_ca = content && h_cpl && h_status == `SPK_CPL_CA;
  wire log_ur = content && h_cpl && h_status != `SPK_CPL_SC && !log_crs && !log_ca;

  reg log_valid_reg;
  reg [FUNC_W-1:0] log_func_reg;
  reg [`SPK_EVT_CODE_W-1:0] log_code_reg;
  reg [127:0] log_hdr_reg;

  always @(posedge clk) begin
    if (rst) begin
      log_valid_reg <= 1'b0;
    end else begin
      log_valid_reg <= vd_go && (ide || log_poison || log_ur || log_ca || log_crs);
    end
  end

  always @(posedge clk) begin
    log_func_reg <= v_rec[R_FUNC+:FUNC_W];
    log_code_reg <= ide ? `SPK_EVT_IDE : log_poison ? `SPK_EVT_POISON :
        log_crs ? `SPK_EVT_UNX_CPL : log_ur ? `SPK_EVT_RX_UR : `SPK_EVT_RX_CA;
    log_hdr_reg <= log_order(hq_head[127:0]);
  end

  assign hq_pop = vd_go;
  assign vd_log_valid = log_valid_reg;
  assign vd_log_func = log_func_reg;
  assign vd_log_code = log_code_reg;
  assign vd_log_hdr = log_hdr_reg;

  // The count follows its verdict by a cycle, to keep the tag compare out of
  // the 32-bit increment.
  reg disc_inc_reg;

  always @(posedge clk) begin
    if (count_rst) begin
      disc_inc_reg   <= 1'b0;
      disc_count_reg <= 32'd0;
    end else begin
      disc_inc_reg <= vd_go && vd_msg && v_disc && v_good && !v_bad;
      if (disc_inc_reg) disc_count_reg <= disc_count_reg + 1'b1;
    end
  end

  assign rx_discard_count = disc_count_reg;

endmodule
