// ============================================================================
// spk_tdi_func.v : per-function interface state table
// ============================================================================
`include "spk_defs.vh"

module spk_tdi_func #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // command fields and effects
    input wire [  FUNC_W-1:0] func_reg,
    input wire [  FUNC_N-1:0] func_sel_reg,
    input wire [STREAM_W-1:0] sid_reg,
    input wire                stop_op,
    input wire                cmd_bind,
    input wire                cmd_lock,
    input wire                cmd_start,
    input wire                cmd_release,
    input wire                cmd_fail,
    input wire                cmd_stream_off,
    input wire                cmd_hold,
    input wire                cmd_snap,

    // state of the command function
    output reg  [`SPK_IF_W-1:0] cmd_if_state,
    output reg                  cmd_if_bound,
    output reg                  cmd_if_fence,
    output reg                  cmd_if_flr,
    output reg                  cmd_if_quiet,
    output reg                  cmd_if_settled,
    output reg                  cmd_if_scrubbed,
    output reg                  cmd_bound_usable,
    output wire                 cmd_flr_start,
    output wire                 cmd_pf_reset,
    output wire                 lock_abort,
    output reg                  stream_in_use,

    // hardware events
    input wire              err_evt_valid,
    input wire [FUNC_W-1:0] err_evt_func,
    input wire              err_evt_vfs,
    input wire              err_evt_all,
    input wire              err_evt_flr,
    input wire              flr_start_valid,
    input wire [FUNC_W-1:0] flr_start_func,
    input wire              flr_evt_valid,
    input wire [FUNC_W-1:0] flr_evt_func,
    input wire              vfe_clear_evt,

    // stream state
    input wire [STREAM_N-1:0] stream_usable,
    input wire [STREAM_N-1:0] fail_now,

    // quiescence, the part of it that the scrub waits for, and requests
    // that make a function busy from the next cycle
    input wire [FUNC_N-1:0] quiescent,
    input wire [FUNC_N-1:0] scrub_clear,
    input wire [FUNC_N-1:0] rx_busy_next,
    input wire [FUNC_N-1:0] msix_take,
    input wire              cfg_reset_pend,

    // function-level reset of the registers
    output wire              flr_reset_valid,
    output wire [FUNC_W-1:0] flr_reset_func,
    input  wire              flr_reset_ready,

    // accelerator scrub
    output wire [FUNC_N-1:0] scrub_req,
    input  wire [FUNC_N-1:0] scrub_ack,

    // interface state
    output wire [   FUNC_N*`SPK_IF_W-1:0] if_state,
    output wire [             FUNC_N-1:0] if_bound,
    output wire [    FUNC_N*STREAM_W-1:0] if_stream,
    output wire [             FUNC_N-1:0] if_fence,
    output wire [             FUNC_N-1:0] if_dma_block,
    output wire [             FUNC_N-1:0] if_rx_block,
    output wire [             FUNC_N-1:0] if_rx_hold,
    output wire [FUNC_N*`SPK_CAUSE_W-1:0] if_cause,
    output wire [             FUNC_N-1:0] if_wait,

    // interrupt events
    output wire evt_if_error,
    output wire evt_scrub_done
);

  localparam IFW = `SPK_IF_W;
  localparam CW = `SPK_CAUSE_W;

  // Quiescence must hold this many cycles with the blocks up, so a request
  // accepted just before the block became visible has raised its busy bit.
  localparam [1:0] SETTLE_LAST = 2'd3;

  localparam [1:0] SC_IDLE = 2'd0;
  localparam [1:0] SC_REQ = 2'd1;
  localparam [1:0] SC_ACK = 2'd2;
  localparam [1:0] SC_DONE = 2'd3;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  reg [FUNC_N*IFW-1:0] state_reg;
  reg [FUNC_N*IFW-1:0] state_next;
  reg [FUNC_N-1:0] bound_reg;
  reg [FUNC_N-1:0] bound_next;
  reg [FUNC_N*STREAM_W-1:0] stream_reg;
  reg [FUNC_N*STREAM_W-1:0] stream_next;
  reg [FUNC_N*CW-1:0] cause_reg;
  reg [FUNC_N*CW-1:0] cause_next;
  reg [FUNC_N-1:0] flr_pend_reg;
  reg [FUNC_N-1:0] flr_pend_next;
  reg [FUNC_N-1:0] flr_written_reg;
  reg [FUNC_N-1:0] flr_written_next;
  reg [FUNC_N-1:0] fence_reg;
  reg [FUNC_N-1:0] fence_next;
  reg [FUNC_N-1:0] rx_block_reg;
  reg [FUNC_N-1:0] rx_block_next;
  reg [FUNC_N-1:0] dma_block_reg;
  reg [FUNC_N-1:0] dma_block_next;
  reg [FUNC_N-1:0] wait_reg;
  reg [FUNC_N-1:0] wait_next;
  reg [FUNC_N-1:0] hold_reg;
  reg [FUNC_N-1:0] hold_next;
  reg [2*FUNC_N-1:0] settle_reg;
  reg [2*FUNC_N-1:0] settle_next;
  reg [2*FUNC_N-1:0] scrub_count_reg;
  reg [2*FUNC_N-1:0] scrub_count_next;
  reg [2*FUNC_N-1:0] scrub_reg;
  reg [2*FUNC_N-1:0] scrub_next;

  reg flr_valid_reg;
  reg [FUNC_W-1:0] flr_func_reg;
  reg error_evt_reg;
  reg scrub_evt_reg;
  reg scrub_evt_next;

  // --------------------------------------------------------------------------
  // Selected function of the command
  // --------------------------------------------------------------------------
  // Quiescent for the decision: settled, no request taken on s_msix now,
  // and no register reset still to come from the configuration space, which
  // would reset the registers of a function just locked
  wire reset_pend = cfg_reset_pend || flr_valid_reg;
  reg [FUNC_N-1:0] decide_ok;
  integer d;
  always @(*) begin
    for (d = 0; d < FUNC_N; d = d + 1) begin
      decide_ok[d] = settle_reg[d*2+:2] == SETTLE_LAST && quiescent[d] && !msix_take[d] &&
          !reset_pend;
    end
  end

  // Selected through the one-hot copy of the command function, which keeps
  // the command decision a few gates deep
  reg [FUNC_N-1:0] func_usable;
  integer c;
  always @(*) begin
    cmd_if_state     = {IFW{1'b0}};
    cmd_if_bound     = 1'b0;
    cmd_if_fence     = 1'b0;
    cmd_if_flr       = 1'b0;
    cmd_if_quiet     = 1'b0;
    cmd_if_settled   = 1'b0;
    cmd_if_scrubbed  = 1'b0;
    cmd_bound_usable = 1'b0;
    for (c = 0; c < FUNC_N; c = c + 1) begin
      func_usable[c]   = stream_usable[stream_reg[c*STREAM_W+:STREAM_W]];
      cmd_if_state     = cmd_if_state | (state_reg[c*IFW+:IFW] & {IFW{func_sel_reg[c]}});
      cmd_if_bound     = cmd_if_bound | (bound_reg[c] && func_sel_reg[c]);
      cmd_if_fence     = cmd_if_fence | (fence_reg[c] && func_sel_reg[c]);
      cmd_if_flr       = cmd_if_flr | (flr_pend_reg[c] && func_sel_reg[c]);
      cmd_if_quiet     = cmd_if_quiet | (quiescent[c] && func_sel_reg[c]);
      cmd_if_settled   = cmd_if_settled | (decide_ok[c] && hold_reg[c] && func_sel_reg[c]);
      cmd_if_scrubbed  = cmd_if_scrubbed | (scrub_reg[c*2+:2] == SC_DONE && func_sel_reg[c]);
      cmd_bound_usable = cmd_bound_usable | (func_usable[c] && func_sel_reg[c]);
    end
  end

  // Initiate FLR from the filter, or from the write as it is applied
  wire flr_filter_pf = flr_start_valid && flr_start_func == {FUNC_W{1'b0}};
  wire flr_write_pf = flr_evt_valid && flr_evt_func == {FUNC_W{1'b0}};
  assign cmd_flr_start = (flr_start_valid && flr_start_func == func_reg) ||
      (flr_evt_valid && flr_evt_func == func_reg);

  // A PF reset clears VF Enable and resets every VF, so no VF locks while
  // one is pending or starts in this cycle
  wire pf_flr_start = (flr_filter_pf || flr_write_pf) && state_reg[0+:IFW] == `SPK_IF_UNLOCKED;
  assign cmd_pf_reset = func_reg != {FUNC_W{1'b0}} && (flr_pend_reg[0] || pf_flr_start);

  // A reset request already issued runs even if the PF has entered ERROR
  // since, so locked VFs go to ERROR whenever a PF reset takes effect
  wire pf_flr_done = flr_valid_reg && flr_reset_ready && flr_func_reg == {FUNC_W{1'b0}};

  // Functions bound to the command stream that forbid its teardown
  integer u;
  always @(*) begin
    stream_in_use = 1'b0;
    for (u = 0; u < FUNC_N; u = u + 1) begin
      if (bound_reg[u] && stream_reg[u*STREAM_W+:STREAM_W] == sid_reg) begin
        if (state_reg[u*IFW+:IFW] == `SPK_IF_LOCKED || state_reg[u*IFW+:IFW] == `SPK_IF_RUN) begin
          stream_in_use = 1'b1;
        end
        if (state_reg[u*IFW+:IFW] == `SPK_IF_UNLOCKED && !quiescent[u]) begin
          stream_in_use = 1'b1;
        end
      end
    end
  end

  // Functions that cannot lock from their own state, selected by the one-hot
  // copy of the command function to keep the snapshot request short
  reg [FUNC_N-1:0] lock_blocked;
  integer b;
  always @(*) begin
    for (b = 0; b < FUNC_N; b = b + 1) begin
      lock_blocked[b] = state_reg[b*IFW+:IFW] != `SPK_IF_UNLOCKED || !bound_reg[b] ||
          fence_reg[b] || flr_pend_reg[b] || !func_usable[b];
    end
  end
  assign lock_abort = |(lock_blocked & func_sel_reg) || cmd_flr_start || cmd_pf_reset || link_reset;

  // --------------------------------------------------------------------------
  // Receive hold
  // --------------------------------------------------------------------------
  // The hold rises only when the decision in its first cycle is certain, so
  // it also needs no request of the function entering the router's first
  // stage or taken on s_msix in the cycle before. It is kept for the cycle
  // after a decision, and the snapshot cycle never extends it.
  reg [FUNC_N-1:0] hold_want;
  reg [FUNC_N-1:0] hold_rise;
  reg [FUNC_N-1:0] hold_keep;
  integer h;
  always @(*) begin
    for (h = 0; h < FUNC_N; h = h + 1) begin
      hold_want[h] = cmd_hold && func_sel_reg[h] && !link_reset && !cmd_snap &&
          (!stop_op || scrub_reg[h*2+:2] == SC_DONE);
      hold_rise[h] = !hold_reg[h] && rx_block_reg[h] && dma_block_reg[h] && quiescent[h] &&
          settle_reg[h*2+:2] >= SETTLE_LAST - 2'd1 && !rx_busy_next[h] && !msix_take[h] &&
          !reset_pend;
      hold_keep[h] = hold_reg[h] && decide_ok[h];
      hold_next[h] = hold_want[h] && (hold_rise[h] || hold_keep[h]);
    end
  end

  // --------------------------------------------------------------------------
  // Per-function next state
  // --------------------------------------------------------------------------
  reg     [FUNC_N-1:0] to_error;
  reg     [    CW-1:0] error_cause;
  reg                  locked;
  reg                  is_cmd;
  reg                  flr_done;
  reg                  flr_write;
  reg                  flr_now;
  reg     [FUNC_N-1:0] flr_ready;
  integer              f;

  always @(*) begin
    state_next       = state_reg;
    bound_next       = bound_reg;
    stream_next      = stream_reg;
    cause_next       = cause_reg;
    flr_pend_next    = flr_pend_reg;
    flr_written_next = flr_written_reg;
    settle_next      = settle_reg;
    scrub_count_next = scrub_count_reg;
    scrub_next       = scrub_reg;
    to_error         = {FUNC_N{1'b0}};
    flr_ready        = {FUNC_N{1'b0}};
    scrub_evt_next   = 1'b0;

    for (f = 0; f < FUNC_N; f = f + 1) begin
      locked = state_reg[f*IFW+:IFW] == `SPK_IF_LOCKED || state_reg[f*IFW+:IFW] == `SPK_IF_RUN;
      is_cmd = func_sel_reg[f];
      flr_done = flr_valid_reg && flr_reset_ready && flr_func_reg == f[FUNC_W-1:0] && flr_pend_reg[f];
      flr_write = flr_evt_valid && flr_evt_func == f[FUNC_W-1:0];
      flr_now = flr_write || (flr_start_valid && flr_start_func == f[FUNC_W-1:0]);

      // command effects
      if (is_cmd && cmd_bind) begin
        bound_next[f] = 1'b1;
        stream_next[f*STREAM_W+:STREAM_W] = sid_reg;
      end
      if (is_cmd && cmd_lock) begin
        state_next[f*IFW+:IFW] = `SPK_IF_LOCKED;
      end
      if (is_cmd && cmd_start) begin
        state_next[f*IFW+:IFW] = `SPK_IF_RUN;
      end
      if (is_cmd && cmd_release) begin
        state_next[f*IFW+:IFW] = `SPK_IF_UNLOCKED;
        bound_next[f] = 1'b0;
        cause_next[f*CW+:CW] = `SPK_CAUSE_NONE;
      end
      if (cmd_stream_off && bound_reg[f] && stream_reg[f*STREAM_W+:STREAM_W] == sid_reg) begin
        bound_next[f] = 1'b0;
      end

      // Function-level reset. It finishes only after its write has been
      // applied, so the reset of the registers comes after the write and a
      // write held at the filter cannot start a second reset.
      if (flr_now && state_reg[f*IFW+:IFW] == `SPK_IF_UNLOCKED) begin
        flr_pend_next[f] = 1'b1;
      end
      if (flr_write || link_reset) begin
        flr_written_next[f] = 1'b1;
      end
      flr_ready[f] = flr_pend_reg[f] && flr_written_reg[f] &&
          settle_reg[f*2+:2] == SETTLE_LAST && scrub_reg[f*2+:2] == SC_DONE;
      if (flr_done) begin
        flr_pend_next[f] = 1'b0;
        bound_next[f] = 1'b0;
      end

      // entry to ERROR, first cause wins
      error_cause = `SPK_CAUSE_NONE;
      if (link_reset && locked) begin
        error_cause = `SPK_CAUSE_LINK;
      end else if (locked && (flr_now ||
                              (err_evt_valid && err_evt_flr && err_evt_func == f[FUNC_W-1:0]))) begin
        error_cause = `SPK_CAUSE_FLR;
      end else if (err_evt_valid && locked && (err_evt_func == f[FUNC_W-1:0] || err_evt_all)) begin
        error_cause = `SPK_CAUSE_LOCKED_WR;
      end else if (f != 0 && locked && ((err_evt_valid && err_evt_vfs) || vfe_clear_evt ||
                                        flr_filter_pf || flr_write_pf || pf_flr_done)) begin
        error_cause = `SPK_CAUSE_PF;
      end else if (bound_reg[f] && locked && fail_now[stream_reg[f*STREAM_W+:STREAM_W]]) begin
        error_cause = `SPK_CAUSE_STREAM;
      end else if (is_cmd && cmd_fail && state_reg[f*IFW+:IFW] != `SPK_IF_ERROR) begin
        error_cause = `SPK_CAUSE_FW;
      end
      if (error_cause != `SPK_CAUSE_NONE) begin
        to_error[f] = 1'b1;
        state_next[f*IFW+:IFW] = `SPK_IF_ERROR;
        cause_next[f*CW+:CW] = error_cause;
        flr_pend_next[f] = 1'b0;
      end
      flr_written_next[f] = flr_written_next[f] && flr_pend_next[f];

      // Link reset tears down every stream, so every binding ends. Resetting
      // the VFs ends their assignments, and those sent to ERROR keep the fence.
      if (link_reset || (f != 0 && (vfe_clear_evt || pf_flr_done))) begin
        bound_next[f] = 1'b0;
      end

      // quiescence with the blocks up
      if (rx_block_reg[f] && dma_block_reg[f] && quiescent[f]) begin
        if (settle_reg[f*2+:2] != SETTLE_LAST) begin
          settle_next[f*2+:2] = settle_reg[f*2+:2] + 2'd1;
        end
      end else begin
        settle_next[f*2+:2] = 2'd0;
      end

      // The scrub waits only for the purge and both AXI ports, not for the
      // transmit queues or orphaned read tags, which can take a timeout.
      if (fence_reg[f] && rx_block_reg[f] && dma_block_reg[f] && scrub_clear[f]) begin
        if (scrub_count_reg[f*2+:2] != SETTLE_LAST) begin
          scrub_count_next[f*2+:2] = scrub_count_reg[f*2+:2] + 2'd1;
        end
      end else begin
        scrub_count_next[f*2+:2] = 2'd0;
      end

      // four-phase scrub handshake
      case (scrub_reg[f*2+:2])
        SC_IDLE: begin
          if (fence_reg[f] && scrub_count_reg[f*2+:2] == SETTLE_LAST && !scrub_ack[f]) begin
            scrub_next[f*2+:2] = SC_REQ;
          end
        end
        SC_REQ: begin
          if (scrub_ack[f]) begin
            scrub_next[f*2+:2] = SC_ACK;
          end
        end
        SC_ACK: begin
          if (!scrub_ack[f]) begin
            scrub_next[f*2+:2] = fence_reg[f] ? SC_DONE : SC_IDLE;
            scrub_evt_next = 1'b1;
          end
        end
        default: begin
          if (!fence_reg[f]) begin
            scrub_next[f*2+:2] = SC_IDLE;
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Fences and blocks
  // --------------------------------------------------------------------------
  // A STOP fence lets queued TLPs drain, an ERROR or FLR fence discards them.
  // Units tell them apart by the state: LOCKED or RUN with the fence is STOP.
  integer g;
  always @(*) begin
    for (g = 0; g < FUNC_N; g = g + 1) begin
      wait_next[g] = cmd_hold && func_sel_reg[g];
      fence_next[g] = state_next[g*IFW+:IFW] == `SPK_IF_ERROR || flr_pend_next[g] ||
          (wait_next[g] && stop_op);
      rx_block_next[g] = fence_next[g] || wait_next[g];
      dma_block_next[g] = rx_block_next[g] || state_next[g*IFW+:IFW] == `SPK_IF_LOCKED ||
          state_next[g*IFW+:IFW] == `SPK_IF_ERROR;
      wait_next[g] = wait_next[g] || flr_pend_next[g];
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      state_reg       <= {FUNC_N * IFW{1'b0}};
      bound_reg       <= {FUNC_N{1'b0}};
      stream_reg      <= {FUNC_N * STREAM_W{1'b0}};
      cause_reg       <= {FUNC_N * CW{1'b0}};
      flr_pend_reg    <= {FUNC_N{1'b0}};
      flr_written_reg <= {FUNC_N{1'b0}};
      fence_reg       <= {FUNC_N{1'b0}};
      rx_block_reg    <= {FUNC_N{1'b0}};
      dma_block_reg   <= {FUNC_N{1'b0}};
      wait_reg        <= {FUNC_N{1'b0}};
      hold_reg        <= {FUNC_N{1'b0}};
      settle_reg      <= {2 * FUNC_N{1'b0}};
      scrub_count_reg <= {2 * FUNC_N{1'b0}};
      scrub_reg       <= {2 * FUNC_N{1'b0}};
      flr_valid_reg   <= 1'b0;
      flr_func_reg    <= {FUNC_W{1'b0}};
      error_evt_reg   <= 1'b0;
      scrub_evt_reg   <= 1'b0;
    end else begin
      state_reg       <= state_next;
      bound_reg       <= bound_next;
      stream_reg      <= stream_next;
      cause_reg       <= cause_next;
      flr_pend_reg    <= flr_pend_next;
      flr_written_reg <= flr_written_next;
      fence_reg       <= fence_next;
      rx_block_reg    <= rx_block_next;
      dma_block_reg   <= dma_block_next;
      wait_reg        <= wait_next;
      hold_reg        <= hold_next;
      settle_reg      <= settle_next;
      scrub_count_reg <= scrub_count_next;
      scrub_reg       <= scrub_next;
      error_evt_reg   <= |to_error;
      scrub_evt_reg   <= scrub_evt_next;

      // one FLR reset request at a time, lowest function first
      if (flr_valid_reg) begin
        if (flr_reset_ready) begin
          flr_valid_reg <= 1'b0;
        end
      end else if (|flr_ready) begin
        flr_valid_reg <= 1'b1;
        flr_func_reg  <= lowest_function(flr_ready);
      end
    end
  end

  function [FUNC_W-1:0] lowest_function;
    input [FUNC_N-1:0] vector;
    integer i;
    begin
      lowest_function = {FUNC_W{1'b0}};
      for (i = FUNC_N - 1; i >= 0; i = i - 1) begin
        if (vector[i]) begin
          lowest_function = i[FUNC_W-1:0];
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  genvar q;
  generate
    for (q = 0; q < FUNC_N; q = q + 1) begin : g_scrub
      // Gated by rst, because the register falls only at the first edge of it
      assign scrub_req[q] = scrub_reg[q*2+:2] == SC_REQ && !rst;
    end
  endgenerate

  assign flr_reset_valid = flr_valid_reg;
  assign flr_reset_func  = flr_func_reg;
  assign if_state        = state_reg;
  assign if_stream       = stream_reg;
  assign if_fence        = fence_reg;
  assign if_dma_block    = dma_block_reg;
  assign if_rx_block     = rx_block_reg;
  assign if_rx_hold      = hold_reg;
  assign if_cause        = cause_reg;
  assign if_wait         = wait_reg;
  assign evt_if_error    = error_evt_reg;
  assign evt_scrub_done  = scrub_evt_reg;

  // A stream assignment takes effect when LOCK completes and ends with the
  // return to CONFIG_UNLOCKED, so an unlocked function is never bound.
  genvar out_index;
  generate
    for (out_index = 0; out_index < FUNC_N; out_index = out_index + 1) begin : g_bound
      assign if_bound[out_index] = bound_reg[out_index] &&
          state_reg[out_index*IFW+:IFW] != `SPK_IF_UNLOCKED;
    end
  endgenerate

endmodule
