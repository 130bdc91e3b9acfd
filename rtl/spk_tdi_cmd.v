// ============================================================================
// spk_tdi_cmd.v : firmware command sequencer
// ============================================================================
`include "spk_defs.vh"

module spk_tdi_cmd #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W
) (
    input wire clk,
    input wire rst,

    // firmware command
    input  wire                 cmd_valid,
    input  wire [`SPK_OP_W-1:0] cmd_op,
    input  wire [          7:0] cmd_func,
    input  wire [          7:0] cmd_stream,
    input  wire                 cmd_arg,
    output wire                 cmd_busy,
    output wire                 cmd_done,
    output wire [`SPK_ST_W-1:0] cmd_status,

    // command fields
    output reg  [  FUNC_W-1:0] func_reg,
    output reg  [  FUNC_N-1:0] func_sel_reg,
    output reg  [STREAM_W-1:0] sid_reg,
    output reg                 arg_reg,
    output wire                stop_op,

    // state of the command function
    input wire [`SPK_IF_W-1:0] cmd_if_state,
    input wire                 cmd_if_bound,
    input wire                 cmd_if_fence,
    input wire                 cmd_if_flr,
    input wire                 cmd_if_quiet,
    input wire                 cmd_if_settled,
    input wire                 cmd_if_scrubbed,
    input wire                 cmd_bound_usable,
    input wire                 cmd_flr_start,
    input wire                 cmd_pf_reset,
    input wire                 lock_abort,

    // state of the command stream
    input wire cmd_sid_usable,
    input wire cmd_sid_active,
    input wire set0_valid,
    input wire tx_set_valid,
    input wire stream_in_use,

    // effects on the function and stream
    output reg  cmd_bind,
    output reg  cmd_lock,
    output reg  cmd_start,
    output reg  cmd_release,
    output reg  cmd_fail,
    output reg  cmd_stream_on,
    output reg  cmd_stream_off,
    output reg  cmd_keyset,
    output wire cmd_hold,
    output wire cmd_snap,
    output wire cmd_snap_wait,

    // snapshot and key zeroization
    input  wire snap_req_ready,
    output wire kz_valid,
    output wire kz_all,
    input  wire kz_busy
);

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_EXEC = 3'd1;
  localparam [2:0] C_WAIT = 3'd2;
  localparam [2:0] C_SNAP = 3'd3;
  localparam [2:0] C_ZERO = 3'd4;
  localparam [2:0] C_DONE = 3'd5;
  localparam [2:0] C_SNAP_WAIT = 3'd6;

  reg  [`SPK_OP_W-1:0] op_reg;
  reg  [          2:0] cmd_state_reg;
  reg  [          2:0] cmd_state_next;
  reg                  func_ok_reg;
  reg                  sid_ok_reg;
  reg                  done_reg;
  reg                  done_next;
  reg  [`SPK_ST_W-1:0] status_reg;
  reg  [`SPK_ST_W-1:0] status_next;
  reg                  finish_release_reg;
  reg                  finish_release_next;
  reg  [`SPK_ST_W-1:0] finish_status_reg;
  reg  [`SPK_ST_W-1:0] finish_status_next;
  reg                  exec_wait;
  reg                  kz_valid_reg;
  reg                  kz_valid_next;
  reg                  kz_all_reg;
  reg                  kz_all_next;
  reg                  from_error_reg;
  reg                  from_error_next;

  // STOP, and UNLOCK from CONFIG_LOCKED, end when the function enters ERROR
  wire                 lock_op = op_reg == `SPK_OP_LOCK;
  wire                 stop_abort = stop_op && !from_error_reg && cmd_if_state == `SPK_IF_ERROR;

  assign stop_op = op_reg == `SPK_OP_STOP || op_reg == `SPK_OP_UNLOCK;

  // --------------------------------------------------------------------------
  // Command fields
  // --------------------------------------------------------------------------
  // Command fields are datapath registers taken with the command
  always @(posedge clk) begin
    if (cmd_state_reg == C_IDLE && cmd_valid) begin
      op_reg       <= cmd_op;
      func_reg     <= cmd_func[FUNC_W-1:0];
      func_sel_reg <= {{(FUNC_N - 1) {1'b0}}, 1'b1} << cmd_func[FUNC_W-1:0];
      sid_reg      <= cmd_stream[STREAM_W-1:0];
      arg_reg      <= cmd_arg;
      func_ok_reg  <= {24'd0, cmd_func} < FUNC_N;
      sid_ok_reg   <= {24'd0, cmd_stream} < STREAM_N;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  // The command's own effect on one function or stream; events override it
  always @(*) begin
    cmd_state_next      = cmd_state_reg;
    done_next           = 1'b0;
    status_next         = status_reg;
    finish_release_next = 1'b0;
    finish_status_next  = finish_status_reg;
    exec_wait           = 1'b0;
    kz_valid_next       = 1'b0;
    kz_all_next         = kz_all_reg;
    from_error_next     = from_error_reg;
    cmd_bind            = 1'b0;
    cmd_lock            = 1'b0;
    cmd_start           = 1'b0;
    cmd_release         = 1'b0;
    cmd_fail            = 1'b0;
    cmd_stream_on       = 1'b0;
    cmd_stream_off      = 1'b0;
    cmd_keyset          = 1'b0;

    case (cmd_state_reg)
      C_IDLE: begin
        if (cmd_valid) begin
          cmd_state_next = C_EXEC;
        end
      end

      C_EXEC: begin
        cmd_state_next = C_IDLE;
        done_next      = 1'b1;
        status_next    = `SPK_ST_OK;
        case (op_reg)
          `SPK_OP_BIND: begin
            if (!func_ok_reg || !sid_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (cmd_if_state != `SPK_IF_UNLOCKED || cmd_if_bound || cmd_if_fence ||
                         cmd_if_flr || !cmd_if_quiet) begin
              status_next = `SPK_ST_BAD_STATE;
            end else if (!cmd_sid_usable) begin
              status_next = `SPK_ST_BAD_STREAM;
            end else begin
              cmd_bind = 1'b1;
            end
          end
          `SPK_OP_LOCK: begin
            if (!func_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (cmd_if_state != `SPK_IF_UNLOCKED || !cmd_if_bound || cmd_if_fence ||
                         cmd_if_flr || cmd_flr_start || cmd_pf_reset) begin
              status_next = `SPK_ST_BAD_STATE;
            end else if (!cmd_bound_usable) begin
              status_next = `SPK_ST_BAD_STREAM;
            end else begin
              cmd_state_next = C_WAIT;
              done_next      = 1'b0;
              exec_wait      = 1'b1;
            end
          end
          `SPK_OP_START: begin
            if (!func_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (cmd_if_state != `SPK_IF_LOCKED) begin
              status_next = `SPK_ST_BAD_STATE;
            end else begin
              cmd_start = 1'b1;
            end
          end
          `SPK_OP_STOP, `SPK_OP_UNLOCK: begin
            if (!func_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (!(cmd_if_state == `SPK_IF_LOCKED ||
                           (op_reg == `SPK_OP_STOP && cmd_if_state == `SPK_IF_RUN) ||
                           (op_reg == `SPK_OP_UNLOCK && cmd_if_state == `SPK_IF_ERROR))) begin
              status_next = `SPK_ST_BAD_STATE;
            end else begin
              cmd_state_next  = C_WAIT;
              done_next       = 1'b0;
              exec_wait       = 1'b1;
              from_error_next = cmd_if_state == `SPK_IF_ERROR;
            end
          end
          `SPK_OP_FAIL: begin
            if (!func_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (cmd_if_state == `SPK_IF_UNLOCKED && !cmd_if_bound) begin
              status_next = `SPK_ST_BAD_STATE;
            end else begin
              cmd_fail = 1'b1;
            end
          end
          `SPK_OP_STREAM_ON: begin
            if (!sid_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (cmd_sid_active) begin
              status_next = `SPK_ST_BAD_STATE;
            end else if (!set0_valid) begin
              status_next = `SPK_ST_KEY_INVALID;
            end else begin
              cmd_stream_on = 1'b1;
            end
          end
          `SPK_OP_STREAM_OFF: begin
            if (!sid_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (stream_in_use) begin
              status_next = `SPK_ST_BAD_STATE;
            end else begin
              cmd_stream_off = 1'b1;
              kz_all_next    = 1'b0;
              cmd_state_next = C_ZERO;
              done_next      = 1'b0;
            end
          end
          `SPK_OP_KEYSET: begin
            if (!sid_ok_reg) begin
              status_next = `SPK_ST_BAD_ARG;
            end else if (!cmd_sid_usable) begin
              status_next = `SPK_ST_BAD_STREAM;
            end else if (!tx_set_valid) begin
              status_next = `SPK_ST_KEY_INVALID;
            end else begin
              cmd_keyset = 1'b1;
            end
          end
          `SPK_OP_ZEROIZE: begin
            kz_all_next    = 1'b1;
            cmd_state_next = C_ZERO;
            done_next      = 1'b0;
          end
          `SPK_OP_NOP: ;
          default: begin
            status_next = `SPK_ST_BAD_ARG;
          end
        endcase
      end

      // LOCK, STOP and UNLOCK wait for quiescence with the blocks up
      C_WAIT: begin
        if (lock_op) begin
          if (lock_abort) begin
            cmd_state_next     = C_DONE;
            finish_status_next = `SPK_ST_BAD_STATE;
          end else if (cmd_if_settled) begin
            cmd_state_next = C_SNAP;
          end
        end else if (stop_abort) begin
          cmd_state_next     = C_DONE;
          finish_status_next = `SPK_ST_BAD_STATE;
        end else if (cmd_if_settled && cmd_if_scrubbed) begin
          cmd_state_next      = C_DONE;
          finish_release_next = 1'b1;
          finish_status_next  = `SPK_ST_OK;
        end
      end

      // The state changes here whether or not the configuration space is
      // free, so the hold never waits for it. The snapshot request stays up
      // until taken, ahead of any configuration request.
      C_SNAP: begin
        if (lock_abort) begin
          cmd_state_next     = C_DONE;
          finish_status_next = `SPK_ST_BAD_STATE;
        end else begin
          cmd_lock           = 1'b1;
          cmd_state_next     = snap_req_ready ? C_DONE : C_SNAP_WAIT;
          finish_status_next = `SPK_ST_OK;
        end
      end

      C_SNAP_WAIT: begin
        if (snap_req_ready) begin
          cmd_state_next = C_DONE;
        end
      end

      // Every wait leaves the hold one cycle after its decision, so the
      // blocks follow the command state alone and drop with the release.
      C_DONE: begin
        cmd_release    = finish_release_reg;
        cmd_state_next = C_IDLE;
        done_next      = 1'b1;
        status_next    = finish_status_reg;
      end

      C_ZERO: begin
        if (!kz_busy) begin
          kz_valid_next  = 1'b1;
          cmd_state_next = C_IDLE;
          done_next      = 1'b1;
          status_next    = `SPK_ST_OK;
        end
      end

      default: begin
        cmd_state_next = C_IDLE;
      end
    endcase
  end


  always @(posedge clk) begin
    if (rst) begin
      cmd_state_reg      <= C_IDLE;
      done_reg           <= 1'b0;
      status_reg         <= `SPK_ST_OK;
      finish_release_reg <= 1'b0;
      finish_status_reg  <= `SPK_ST_OK;
      kz_valid_reg       <= 1'b0;
      kz_all_reg         <= 1'b0;
      from_error_reg     <= 1'b0;
    end else begin
      cmd_state_reg      <= cmd_state_next;
      done_reg           <= done_next;
      status_reg         <= status_next;
      finish_release_reg <= finish_release_next;
      finish_status_reg  <= finish_status_next;
      kz_valid_reg       <= kz_valid_next;
      kz_all_reg         <= kz_all_next;
      from_error_reg     <= from_error_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cmd_busy      = cmd_state_reg != C_IDLE;
  assign cmd_done      = done_reg;
  assign cmd_status    = status_reg;
  assign cmd_hold      = exec_wait || cmd_state_reg == C_WAIT || cmd_state_reg == C_SNAP;
  assign cmd_snap      = cmd_state_reg == C_SNAP;
  assign cmd_snap_wait = cmd_state_reg == C_SNAP_WAIT;
  assign kz_valid      = kz_valid_reg;
  assign kz_all        = kz_all_reg;

endmodule
