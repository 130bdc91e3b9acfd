// ============================================================================
// spk_dma_tags.v : DMA read tag table and completion lookup
// ============================================================================
`include "spk_defs.vh"

module spk_dma_tags #(
    parameter DATA_W      = `SPK_DATA_W,
    parameter FUNC_N      = `SPK_FUNC_N,
    parameter FUNC_W      = `SPK_FUNC_W,
    parameter STREAM_W    = `SPK_STREAM_W,
    parameter TAG_N       = `SPK_TAG_N,
    parameter TAG_W       = `SPK_TAG_W,
    parameter LANES       = `SPK_LANES,
    parameter CPL_TIMEOUT = 65536,
    parameter EPOCH_N     = 8
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // free tag and allocation
    output wire                free_valid,
    output wire [   TAG_W-1:0] free_tag,
    input  wire                alloc_valid,
    input  wire [   TAG_W-1:0] alloc_tag,
    input  wire [  FUNC_W-1:0] alloc_func,
    input  wire                alloc_prot_valid,
    input  wire [STREAM_W-1:0] alloc_prot_stream,
    input  wire [         6:0] alloc_addr,
    input  wire [         8:0] alloc_beats,
    input  wire                alloc_last,
    input  wire                alloc_fail,

    // completion lookup
    input  wire                                  cl_valid,
    input  wire [                     TAG_W-1:0] cl_tag,
    input  wire [                    FUNC_W-1:0] cl_func,
    input  wire                                  cl_stream_valid,
    input  wire [                  STREAM_W-1:0] cl_stream,
    input  wire [                           6:0] cl_laddr,
    input  wire [                          11:0] cl_bcnt,
    input  wire [                          10:0] cl_len_dw,
    input  wire [                           2:0] cl_status,
    input  wire                                  cl_poisoned,
    output reg                                   cl_hit,
    output reg                                   cl_match,
    output reg                                   cl_quiet,
    output reg  [TAG_W+$clog2(512*8/DATA_W)-1:0] cl_row,
    output reg  [        $clog2(512*8/DATA_W):0] cl_rows,

    // verdicts
    input wire             cv_valid,
    input wire [TAG_W-1:0] cv_tag,
    input wire             cv_ok,
    input wire             cv_fail,
    input wire [     15:0] cv_pseq,
    input wire             cv_relaxed,
    input wire [     15:0] mmio_p_done_seq,

    // error status of stream completions
    input wire                ce_valid,
    input wire [   TAG_W-1:0] ce_tag,
    input wire [  FUNC_W-1:0] ce_func,
    input wire [STREAM_W-1:0] ce_stream,
    input wire                ce_ok,

    // MRd accepted by the transmit queue
    input wire             sent_valid,
    input wire [TAG_W-1:0] sent_tag,

    // transmit drop report and fences
    input wire              txr_tag_drop_valid,
    input wire [ TAG_W-1:0] txr_tag_drop_tag,
    input wire [FUNC_N-1:0] if_fence,

    // release side
    output wire [       TAG_N-1:0] tag_ready,
    output wire [       TAG_N-1:0] tag_failed,
    output wire [     TAG_N*9-1:0] tag_beats,
    output wire [TAG_N*FUNC_W-1:0] tag_func,
    output wire [       TAG_N-1:0] tag_last,
    output wire                    verdict_ready_valid,
    output wire [       TAG_W-1:0] verdict_ready_tag,
    input  wire                    rel_done_valid,
    input  wire [       TAG_W-1:0] rel_done_tag,

    // retirement
    output wire              retire_valid,
    output wire [ TAG_W-1:0] retire_tag,
    output wire [FUNC_W-1:0] retire_func,

    // completion timeouts for the error log
    output reg              timeout_evt_valid,
    output reg [FUNC_W-1:0] timeout_evt_func
);

  // --------------------------------------------------------------------------
  // Sizes and states
  // --------------------------------------------------------------------------
  localparam BYTES = DATA_W / 8;
  localparam ROW_SHIFT = $clog2(BYTES);
  localparam SLOT_ROWS = 512 / BYTES;
  localparam SLOT_W = $clog2(SLOT_ROWS);
  localparam CNT_W = SLOT_W + 1;
  localparam LEFT_W = 8;
  localparam DW_SHIFT = ROW_SHIFT - 2;

  // A claimed completion carries at least one row, so at most one claim ends
  // in a beat. Its last beat is still ahead of the GCM in one of CLAIM_AHEAD
  // places (before the lookup, the router stage and output registers, the
  // engine skid and stage 1), or was taken by the GCM at most VERDICT_LAT
  // cycles before its verdict, which the verdict queue does not delay.
  localparam GCM_LAT = 15;
  localparam TAG_GAP = (LANES >= 4) ? 2 : 4;
  localparam VERDICT_LAT = GCM_LAT + TAG_GAP + 1;
  localparam CLAIM_AHEAD = 5;
  localparam CLAIM_N = CLAIM_AHEAD + VERDICT_LAT;
  localparam CLAIM_W = $clog2(CLAIM_N);
  localparam EPOCH_W = $clog2(EPOCH_N);

  // The timer ticks four times per timeout period and a tag times out on its
  // fifth tick, so the timeout falls between 1 and 1.25 periods after issue.
  localparam TICK = (CPL_TIMEOUT < 8) ? 2 : CPL_TIMEOUT / 4;
  localparam TICK_W = $clog2(TICK + 1);
  localparam [2:0] AGE_TIMEOUT = 3'd4;
  localparam [2:0] AGE_ORPHAN = 3'd4;

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_LIVE = 2'd1;
  localparam [1:0] ST_ORPH = 2'd2;

  integer                t;

  // --------------------------------------------------------------------------
  // Tag table
  // --------------------------------------------------------------------------
  reg     [         1:0] state_reg                                          [0:TAG_N-1];
  reg     [  FUNC_W-1:0] func_reg                                           [0:TAG_N-1];
  reg                    prot_valid_reg                                     [0:TAG_N-1];
  reg     [STREAM_W-1:0] prot_stream_reg                                    [0:TAG_N-1];
  reg     [         6:0] laddr_reg                                          [0:TAG_N-1];
  reg     [         8:0] beats_reg                                          [0:TAG_N-1];
  reg     [  LEFT_W-1:0] left_reg                                           [0:TAG_N-1];
  reg                    last_reg                                           [0:TAG_N-1];
  reg     [  SLOT_W-1:0] claimed_reg                                        [0:TAG_N-1];
  reg     [   CNT_W-1:0] pending_reg                                        [0:TAG_N-1];
  reg                    failed_reg                                         [0:TAG_N-1];
  reg                    closed_reg                                         [0:TAG_N-1];
  reg                    none_owed_reg                                      [0:TAG_N-1];
  reg                    released_reg                                       [0:TAG_N-1];
  reg                    sent_reg                                           [0:TAG_N-1];
  reg     [         2:0] age_reg                                            [0:TAG_N-1];
  reg                    order_wait_reg                                     [0:TAG_N-1];
  reg                    status_wait_reg                                    [0:TAG_N-1];
  reg     [ EPOCH_W-1:0] order_epoch_reg                                    [0:TAG_N-1];

  // --------------------------------------------------------------------------
  // Timeout timer
  // --------------------------------------------------------------------------
  reg     [  TICK_W-1:0] tick_count_reg;
  wire                   tick = (tick_count_reg == TICK[TICK_W-1:0] - 1'b1);

  always @(posedge clk) begin
    if (rst || tick) begin
      tick_count_reg <= {TICK_W{1'b0}};
    end else begin
      tick_count_reg <= tick_count_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Completion lookup
  // --------------------------------------------------------------------------
  // A tag accepts completions in address order. The claimed row count is the
  // claim, because a completion hits only where the previous one ended. A
  // completion for a tag whose MRd still waits in the transmit queue is
  // unexpected, because the tag could otherwise fail and retire early. The
  // DWs left and the next lower address are kept per tag, so no adder
  // follows the table read.
  wire [1:0] lk_state = state_reg[cl_tag];
  wire lk_open = (lk_state == ST_LIVE) && sent_reg[cl_tag] && !closed_reg[cl_tag];
  wire lk_func_ok = (func_reg[cl_tag] == cl_func);
  wire          lk_prot_ok = (prot_valid_reg[cl_tag] == cl_stream_valid) &&
      (!cl_stream_valid || (prot_stream_reg[cl_tag] == cl_stream));
  wire [SLOT_W-1:0] lk_claimed = claimed_reg[cl_tag];
  wire [12:0] lk_bytes_left = {{(11 - LEFT_W) {1'b0}}, left_reg[cl_tag], 2'b00};
  wire [12:0] lk_cpl_bytes = {cl_len_dw, 2'b00};
  wire [6:0] lk_laddr = laddr_reg[cl_tag];
  wire lk_bcnt_ok = ({1'b0, cl_bcnt} == lk_bytes_left);
  wire lk_match = cl_valid && lk_open && lk_func_ok && lk_prot_ok;
  wire lk_sc = (cl_status == `SPK_CPL_SC);
  reg [CLAIM_W:0] claim_count_reg;
  // The count takes a claim from the registered hit, one cycle late, and the
  // room check counts that hit as well.
  wire claim_room = (claim_count_reg != CLAIM_N) &&
      !(cl_hit && (claim_count_reg == CLAIM_N - 1));

  // bytes where the tag expects them
  wire lk_next = lk_match && lk_sc && lk_bcnt_ok && (cl_laddr == lk_laddr) &&
      (cl_len_dw != 11'd0) && (lk_cpl_bytes <= lk_bytes_left);

  // A completion that leaves bytes to follow must end on a 64-byte boundary,
  // the read completion boundary of the root port. One that breaks the rule
  // fails its read at once and claims nothing, and its bytes still count.
  wire [5:0] lk_end = cl_laddr[5:0] + {cl_len_dw[3:0], 2'b00};
  wire lk_split_bad = lk_next && (lk_cpl_bytes < lk_bytes_left) && (lk_end != 6'd0);

  // A completion for a failed read, or one of a fenced function, takes no
  // rows. Its bytes are counted off at once, whatever its length, so the tag
  // retires when the rest of its read has arrived.
  wire lk_orphan = failed_reg[cl_tag] || if_fence[cl_func];
  wire lk_whole_rows = (cl_len_dw[DW_SHIFT-1:0] == 0);
  wire lk_fits = lk_next && !cl_poisoned && lk_whole_rows && !lk_split_bad;
  wire lk_count = lk_next && (lk_orphan || cl_poisoned || lk_split_bad);
  wire lk_claim = lk_fits && !lk_orphan && claim_room;
  wire lk_error = lk_match && (!lk_sc || cl_poisoned || lk_split_bad);
  // No completion follows an error status. A stream completion fails its
  // read here but ends it only when its tag verifies, because a TLP that
  // fails its tag may carry any header, and the tag waits for that verdict.
  wire lk_end_read = lk_match && !lk_sc && !cl_stream_valid;
  wire lk_status_wait = lk_match && !lk_sc && cl_stream_valid;
  wire ce_match = ce_valid && status_wait_reg[ce_tag] && (func_reg[ce_tag] == ce_func) &&
      prot_valid_reg[ce_tag] && (prot_stream_reg[ce_tag] == ce_stream);

  // A read ended by an error status no longer matches, but completions that
  // still name it are dropped quietly until its tag retires. The reads owed
  // no completion are flagged rather than the ended ones, because that flag
  // is set away from the lookup and adds no load to the end of a read.
  wire lk_after_end = cl_valid && (lk_state == ST_LIVE) && closed_reg[cl_tag] &&
      !none_owed_reg[cl_tag] && lk_func_ok && lk_prot_ok;
  wire [CNT_W-1:0] lk_rows = cl_len_dw[DW_SHIFT+CNT_W-1:DW_SHIFT];
  wire [LEFT_W-1:0] lk_dws = cl_len_dw[LEFT_W-1:0];
  wire [6:0] lk_step = {cl_len_dw[4:0], 2'b00};

  always @(posedge clk) begin
    if (rst) begin
      cl_hit   <= 1'b0;
      cl_match <= 1'b0;
      cl_quiet <= 1'b0;
      cl_row   <= {(TAG_W + SLOT_W) {1'b0}};
      cl_rows  <= {CNT_W{1'b0}};
    end else begin
      cl_hit   <= lk_claim;
      cl_match <= lk_match;
      cl_quiet <= (lk_match && lk_orphan) || lk_after_end;
      cl_row  <= {cl_tag, lk_claimed};
      cl_rows <= lk_rows;
    end
  end

  // --------------------------------------------------------------------------
  // Claims awaiting their verdicts
  // --------------------------------------------------------------------------
  wire [TAG_W-1:0] vd_tag = cv_tag;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      claim_count_reg <= {(CLAIM_W + 1) {1'b0}};
    end else begin
      claim_count_reg <= claim_count_reg + {{CLAIM_W{1'b0}}, cl_hit} -
          {{CLAIM_W{1'b0}}, cv_valid};
    end
  end

  // --------------------------------------------------------------------------
  // Posted-write ordering epochs
  // --------------------------------------------------------------------------
  wire               vd_wait;
  wire [EPOCH_W-1:0] vd_epoch;
  wire               epoch_pop;
  wire [EPOCH_W-1:0] epoch_head;

  spk_dma_order #(
      .EPOCH_N(EPOCH_N)
  ) u_order (
      .clk            (clk),
      .rst            (rst),
      .link_reset     (link_reset),
      .cv_valid       (cv_valid),
      .cv_ok          (cv_ok),
      .cv_pseq        (cv_pseq),
      .cv_relaxed     (cv_relaxed),
      .mmio_p_done_seq(mmio_p_done_seq),
      .vd_wait        (vd_wait),
      .vd_epoch       (vd_epoch),
      .epoch_pop      (epoch_pop),
      .epoch_head     (epoch_head)
  );

  // --------------------------------------------------------------------------
  // Fence sweep
  // --------------------------------------------------------------------------
  // One tag per cycle is compared with the fences, so a fenced function's
  // reads fail within TAG_N cycles without a comparator per tag.
  reg [TAG_W-1:0] sweep_reg;
  wire             sweep_fail = (state_reg[sweep_reg] != ST_FREE) &&
      !failed_reg[sweep_reg] && if_fence[func_reg[sweep_reg]];

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg <= {TAG_W{1'b0}};
    end else begin
      sweep_reg <= sweep_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Timeout log
  // --------------------------------------------------------------------------
  // Every waiting tag ages on the same tick, so several can time out in one
  // cycle. Each is marked and logged when the sweep reaches it, and an
  // orphaned tag does not retire before its timeout is logged. A read that
  // had already failed logged its error then and logs no timeout.
  reg  [TAG_N-1:0] timeout_log_reg;
  wire             timeout_log_hit = timeout_log_reg[sweep_reg];

  always @(posedge clk) begin
    if (rst) begin
      timeout_evt_valid <= 1'b0;
    end else begin
      timeout_evt_valid <= timeout_log_hit;
    end
    timeout_evt_func <= func_reg[sweep_reg];
  end

  // --------------------------------------------------------------------------
  // Retirement and free tag
  // --------------------------------------------------------------------------
  reg  [TAG_N-1:0] ev_counted;
  reg  [TAG_N-1:0] retire_ready;
  reg  [TAG_N-1:0] free_vec;

  always @(*) begin
    for (t = 0; t < TAG_N; t = t + 1) begin
      free_vec[t] = (state_reg[t] == ST_FREE);
      retire_ready[t] = released_reg[t] && sent_reg[t] && (pending_reg[t] == {CNT_W{1'b0}}) &&
          !ev_counted[t] && !status_wait_reg[t] &&
          (((state_reg[t] == ST_LIVE) && (closed_reg[t] || (left_reg[t] == {LEFT_W{1'b0}}))) ||
           ((state_reg[t] == ST_ORPH) && (age_reg[t] >= AGE_ORPHAN) && !timeout_log_reg[t]));
    end
  end

  spk_dma_tag_pick #(
      .TAG_N(TAG_N),
      .TAG_W(TAG_W)
  ) u_pick (
      .clk         (clk),
      .rst         (rst),
      .retire_ready(retire_ready),
      .free_vec    (free_vec),
      .alloc_valid (alloc_valid),
      .retire_valid(retire_valid),
      .retire_tag  (retire_tag),
      .free_valid  (free_valid),
      .free_tag    (free_tag)
  );

  assign retire_func = func_reg[retire_tag];

  // --------------------------------------------------------------------------
  // Per-tag update
  // --------------------------------------------------------------------------
  reg [TAG_N-1:0] ev_alloc;
  reg [TAG_N-1:0] ev_claim;
  reg [TAG_N-1:0] ev_count;
  reg [TAG_N-1:0] ev_error;
  reg [TAG_N-1:0] ev_verdict;
  reg [TAG_N-1:0] ev_fail;
  reg [TAG_N-1:0] ev_close;
  reg [TAG_N-1:0] ev_release;
  reg [TAG_N-1:0] ev_sent;
  reg [TAG_N-1:0] ev_drop;
  reg [TAG_N-1:0] ev_retire;
  reg [TAG_N-1:0] ev_ordered;
  reg [TAG_N-1:0] ev_timeout;
  reg [TAG_N-1:0] ev_age;
  reg [TAG_N-1:0] waiting;
  reg [TAG_N-1:0] ev_link;
  reg [TAG_N-1:0] ev_status_wait;
  reg [TAG_N-1:0] ev_status;

  // The hit is decoded on its own, because the release reads it through the
  // ready view and feeds the release event back.
  always @(*) begin
    for (t = 0; t < TAG_N; t = t + 1) begin
      ev_counted[t] = cl_hit && (cl_row[TAG_W+SLOT_W-1:SLOT_W] == t[TAG_W-1:0]);
    end
  end

  // events decoded per tag
  always @(*) begin
    for (t = 0; t < TAG_N; t = t + 1) begin
      ev_alloc[t] = alloc_valid && (alloc_tag == t[TAG_W-1:0]);
      ev_claim[t] = lk_claim && (cl_tag == t[TAG_W-1:0]);
      ev_count[t] = lk_count && (cl_tag == t[TAG_W-1:0]);
      ev_error[t] = lk_error && (cl_tag == t[TAG_W-1:0]);
      ev_verdict[t] = cv_valid && (vd_tag == t[TAG_W-1:0]);
      ev_release[t] = rel_done_valid && (rel_done_tag == t[TAG_W-1:0]);
      ev_sent[t] = sent_valid && (sent_tag == t[TAG_W-1:0]);
      ev_retire[t] = retire_valid && (retire_tag == t[TAG_W-1:0]);
      ev_ordered[t] = epoch_pop && order_wait_reg[t] && (order_epoch_reg[t] == epoch_head);
      waiting[t] = (state_reg[t] == ST_LIVE) && sent_reg[t] && !closed_reg[t] &&
          (left_reg[t] != {LEFT_W{1'b0}});
      ev_timeout[t] = tick && waiting[t] && (age_reg[t] == AGE_TIMEOUT) && !link_reset;
      ev_age[t] = tick && (waiting[t] || ((state_reg[t] == ST_ORPH) && (age_reg[t] < AGE_ORPHAN)));
      // A drop report for a tag whose MRd is still queued here belongs to an
      // earlier use of the tag that timed out, so it is ignored.
      ev_drop[t] = txr_tag_drop_valid && (txr_tag_drop_tag == t[TAG_W-1:0]) && sent_reg[t];
      ev_status_wait[t] = lk_status_wait && (cl_tag == t[TAG_W-1:0]);
      ev_status[t] = ce_match && (ce_tag == t[TAG_W-1:0]);
      ev_close[t] = (lk_end_read && (cl_tag == t[TAG_W-1:0])) || (ev_status[t] && ce_ok) ||
          ev_drop[t];
      // A link reset ends every outstanding read with SLVERR. No completion
      // can follow it, so the tag retires once its read is released.
      ev_link[t] = link_reset && (state_reg[t] != ST_FREE) && !ev_alloc[t];
      ev_fail[t] = ev_error[t] || ev_close[t] || (sweep_fail && (sweep_reg == t[TAG_W-1:0])) ||
          (ev_verdict[t] && cv_fail) || ev_timeout[t];
    end
  end

  always @(posedge clk) begin
    for (t = 0; t < TAG_N; t = t + 1) begin
      if (rst) begin
        state_reg[t] <= ST_FREE;
      end else if (ev_alloc[t]) begin
        state_reg[t] <= ST_LIVE;
      end else if (ev_retire[t]) begin
        state_reg[t] <= ST_FREE;
      end else if (ev_timeout[t]) begin
        state_reg[t] <= ST_ORPH;
      end

      if (rst) begin
        func_reg[t]        <= {FUNC_W{1'b0}};
        prot_valid_reg[t]  <= 1'b0;
        prot_stream_reg[t] <= {STREAM_W{1'b0}};
        beats_reg[t]       <= 9'd0;
        last_reg[t]        <= 1'b0;
      end else if (ev_alloc[t]) begin
        func_reg[t]        <= alloc_func;
        prot_valid_reg[t]  <= alloc_prot_valid;
        prot_stream_reg[t] <= alloc_prot_stream;
        beats_reg[t]       <= alloc_beats;
        last_reg[t]        <= alloc_last;
      end

      // A failing verdict gives nothing back, because the bytes of its
      // completion have arrived and no completion will bring them again.
      if (rst) begin
        claimed_reg[t] <= {SLOT_W{1'b0}};
        left_reg[t]    <= {LEFT_W{1'b0}};
        laddr_reg[t]   <= 7'd0;
      end else if (ev_alloc[t]) begin
        claimed_reg[t] <= {SLOT_W{1'b0}};
        left_reg[t]    <= {alloc_beats[LEFT_W-DW_SHIFT-1:0], {DW_SHIFT{1'b0}}};
        laddr_reg[t]   <= alloc_addr;
      end else if (ev_claim[t] || ev_count[t]) begin
        left_reg[t]  <= left_reg[t] - lk_dws;
        laddr_reg[t] <= laddr_reg[t] + lk_step;
        if (ev_claim[t]) begin
          claimed_reg[t] <= claimed_reg[t] + lk_rows[SLOT_W-1:0];
        end
      end

      // A claim is counted one cycle after its lookup, from the registered
      // hit, which keeps the lookup out of this update. Its verdict comes
      // later, and the hit register stands for it meanwhile.
      if (rst || ev_alloc[t] || ev_link[t]) begin
        pending_reg[t] <= {CNT_W{1'b0}};
      end else if (ev_counted[t] && !ev_verdict[t]) begin
        pending_reg[t] <= pending_reg[t] + 1'b1;
      end else if (ev_verdict[t] && !ev_counted[t]) begin
        pending_reg[t] <= pending_reg[t] - 1'b1;
      end

      if (rst) begin
        failed_reg[t] <= 1'b0;
        closed_reg[t] <= 1'b0;
      end else if (ev_alloc[t]) begin
        failed_reg[t] <= alloc_fail;
        closed_reg[t] <= alloc_fail;
      end else begin
        if (ev_close[t] || ev_link[t]) begin
          closed_reg[t] <= 1'b1;
        end
        if (ev_fail[t] || ev_link[t]) begin
          failed_reg[t] <= 1'b1;
        end
      end

      // no completion owed: MRd not sent, dropped or cut off by a link reset
      if (rst) begin
        none_owed_reg[t] <= 1'b0;
      end else if (ev_alloc[t]) begin
        none_owed_reg[t] <= alloc_fail;
      end else if (ev_drop[t] || ev_link[t]) begin
        none_owed_reg[t] <= 1'b1;
      end

      if (rst || ev_alloc[t] || link_reset) begin
        status_wait_reg[t] <= 1'b0;
      end else if (ev_status_wait[t]) begin
        status_wait_reg[t] <= 1'b1;
      end else if (ev_status[t]) begin
        status_wait_reg[t] <= 1'b0;
      end

      if (rst) begin
        timeout_log_reg[t] <= 1'b0;
      end else if (ev_timeout[t] && !failed_reg[t]) begin
        timeout_log_reg[t] <= 1'b1;
      end else if (timeout_log_hit && (sweep_reg == t[TAG_W-1:0])) begin
        timeout_log_reg[t] <= 1'b0;
      end

      if (rst || ev_alloc[t]) begin
        released_reg[t] <= 1'b0;
      end else if (ev_release[t]) begin
        released_reg[t] <= 1'b1;
      end

      // A failed allocation sends no MRd.
      if (rst) begin
        sent_reg[t] <= 1'b0;
      end else if (ev_alloc[t]) begin
        sent_reg[t] <= alloc_fail;
      end else if (ev_sent[t] || ev_link[t]) begin
        sent_reg[t] <= 1'b1;
      end

      if (rst || ev_alloc[t]) begin
        age_reg[t] <= 3'd0;
      end else if (ev_link[t] && (state_reg[t] == ST_ORPH)) begin
        age_reg[t] <= AGE_ORPHAN;
      end else if (ev_timeout[t]) begin
        age_reg[t] <= 3'd0;
      end else if (ev_age[t]) begin
        age_reg[t] <= age_reg[t] + 1'b1;
      end

      // A verdict that need not wait, one with Relaxed Ordering among them,
      // leaves the wait of an earlier completion of the read in place,
      // because that completion's data must still follow its posted writes.
      if (rst || ev_alloc[t]) begin
        order_wait_reg[t]  <= 1'b0;
        order_epoch_reg[t] <= {EPOCH_W{1'b0}};
      end else if (ev_link[t]) begin
        order_wait_reg[t] <= 1'b0;
      end else if (ev_verdict[t] && vd_wait) begin
        order_wait_reg[t]  <= 1'b1;
        order_epoch_reg[t] <= vd_epoch;
      end else if (ev_ordered[t]) begin
        order_wait_reg[t] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Release side view
  // --------------------------------------------------------------------------
  // the events of the update that can meet a verdict, decoded for its tag only
  wire verdict_counted = cl_hit && (cl_row[TAG_W+SLOT_W-1:SLOT_W] == vd_tag);
  wire verdict_fail = ((lk_error || lk_end_read) && (cl_tag == vd_tag)) ||
      (txr_tag_drop_valid && (txr_tag_drop_tag == vd_tag)) || (sweep_fail && (sweep_reg == vd_tag));

  // The last verdict of a complete read is announced in its own cycle, so the
  // release can send the first beat before the tag shows ready.
  assign verdict_ready_valid = cv_valid && cv_ok && !vd_wait && (state_reg[vd_tag] == ST_LIVE) &&
      !failed_reg[vd_tag] && !released_reg[vd_tag] && !order_wait_reg[vd_tag] &&
      (left_reg[vd_tag] == {LEFT_W{1'b0}}) && (pending_reg[vd_tag] == {{(CNT_W - 1) {1'b0}}, 1'b1}) &&
      !verdict_counted && !verdict_fail;
  assign verdict_ready_tag = vd_tag;


  genvar g;
  generate
    for (g = 0; g < TAG_N; g = g + 1) begin : g_view
      assign tag_ready[g] = (state_reg[g] != ST_FREE) && !released_reg[g] &&
          (failed_reg[g] || ((left_reg[g] == {LEFT_W{1'b0}}) &&
                             (pending_reg[g] == {CNT_W{1'b0}}) && !ev_counted[g] &&
                             !order_wait_reg[g]));
      assign tag_failed[g] = failed_reg[g];
      assign tag_beats[9*g+:9] = beats_reg[g];
      assign tag_func[FUNC_W*g+:FUNC_W] = func_reg[g];
      assign tag_last[g] = last_reg[g];
    end
  endgenerate

endmodule
