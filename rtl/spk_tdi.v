// ============================================================================
// spk_tdi.v : interface state machines, streams and firmware commands
// ============================================================================
`include "spk_defs.vh"

module spk_tdi #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W)
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // firmware command
    input  wire                 cmd_valid,
    input  wire [`SPK_OP_W-1:0] cmd_op,
    input  wire [          7:0] cmd_func,
    input  wire [          7:0] cmd_stream,
    input  wire                 cmd_arg,
    output wire                 cmd_busy,
    output wire                 cmd_done,
    output wire [`SPK_ST_W-1:0] cmd_status,

    // hardware events
    input wire                    err_evt_valid,
    input wire [      FUNC_W-1:0] err_evt_func,
    input wire                    err_evt_vfs,
    input wire                    err_evt_all,
    input wire                    err_evt_flr,
    input wire                    flr_start_valid,
    input wire [      FUNC_W-1:0] flr_start_func,
    input wire                    flr_evt_valid,
    input wire [      FUNC_W-1:0] flr_evt_func,
    input wire                    vfe_clear_evt,
    input wire                    rx_sfail_valid,
    input wire [    STREAM_W-1:0] rx_sfail_stream,
    input wire [`SPK_SFAIL_W-1:0] rx_sfail_cause,
    input wire                    tx_sfail_valid,
    input wire [    STREAM_W-1:0] tx_sfail_stream,
    input wire [`SPK_SFAIL_W-1:0] tx_sfail_cause,

    // quiescence
    input wire [FUNC_N-1:0] txq_busy,
    input wire [FUNC_N-1:0] dma_busy,
    input wire [FUNC_N-1:0] dma_axi_busy,
    input wire [FUNC_N-1:0] rx_busy,
    input wire [FUNC_N-1:0] mmio_busy,
    input wire [FUNC_N-1:0] rx_busy_next,
    input wire [FUNC_N-1:0] msix_take,
    input wire              cfg_reset_pend,

    // key store
    input  wire [(1<<KEY_W)-1:0] rx_key_valid,
    input  wire [(1<<KEY_W)-1:0] tx_key_valid,
    output wire                  kz_valid,
    output wire                  kz_all,
    output wire [  STREAM_W-1:0] kz_stream,
    input  wire                  kz_busy,

    // configuration space
    output wire              snap_req_valid,
    output wire [FUNC_W-1:0] snap_req_func,
    input  wire              snap_req_ready,
    output wire              flr_reset_valid,
    output wire [FUNC_W-1:0] flr_reset_func,
    input  wire              flr_reset_ready,

    // accelerator scrub
    output wire [FUNC_N-1:0] scrub_req,
    input  wire [FUNC_N-1:0] scrub_ack,

    // interface and stream state
    output wire [     FUNC_N*`SPK_IF_W-1:0] if_state,
    output wire [               FUNC_N-1:0] if_bound,
    output wire [      FUNC_N*STREAM_W-1:0] if_stream,
    output wire [               FUNC_N-1:0] if_fence,
    output wire [               FUNC_N-1:0] if_dma_block,
    output wire [               FUNC_N-1:0] if_rx_block,
    output wire [               FUNC_N-1:0] if_rx_hold,
    output wire [  FUNC_N*`SPK_CAUSE_W-1:0] if_cause,
    output wire [               FUNC_N-1:0] if_wait,
    output wire [               FUNC_N-1:0] if_quiescent,
    output wire [             STREAM_N-1:0] stream_active,
    output wire [             STREAM_N-1:0] stream_failed,
    output wire [             STREAM_N-1:0] stream_tx_set,
    output wire [STREAM_N*`SPK_SFAIL_W-1:0] stream_cause,

    // interrupt events
    output wire evt_if_error,
    output wire evt_stream_fail,
    output wire evt_scrub_done
);

  localparam SFW = `SPK_SFAIL_W;

  // --------------------------------------------------------------------------
  // Stream state
  // --------------------------------------------------------------------------
  reg [STREAM_N-1:0] active_reg;
  reg [STREAM_N-1:0] active_next;
  reg [STREAM_N-1:0] failed_reg;
  reg [STREAM_N-1:0] failed_next;
  reg [STREAM_N-1:0] tx_set_reg;
  reg [STREAM_N-1:0] tx_set_next;
  reg [STREAM_N*SFW-1:0] scause_reg;
  reg [STREAM_N*SFW-1:0] scause_next;
  reg sfail_evt_reg;

  wire [FUNC_W-1:0] func_reg;
  wire [FUNC_N-1:0] func_sel_reg;
  wire [STREAM_W-1:0] sid_reg;
  wire arg_reg;
  wire stop_op;
  wire cmd_bind;
  wire cmd_lock;
  wire cmd_start;
  wire cmd_release;
  wire cmd_fail;
  wire cmd_stream_on;
  wire cmd_stream_off;
  wire cmd_keyset;
  wire cmd_hold;
  wire cmd_snap;
  wire cmd_snap_wait;

  wire [`SPK_IF_W-1:0] cmd_if_state;
  wire cmd_if_bound;
  wire cmd_if_fence;
  wire cmd_if_flr;
  wire cmd_if_quiet;
  wire cmd_if_settled;
  wire cmd_if_scrubbed;
  wire cmd_bound_usable;
  wire cmd_flr_start;
  wire cmd_pf_reset;
  wire lock_abort;
  wire stream_in_use;

  wire [FUNC_N-1:0] quiescent = ~(txq_busy | dma_busy | rx_busy | mmio_busy);
  wire [FUNC_N-1:0] scrub_clear = ~(rx_busy | dma_axi_busy | mmio_busy);

  // --------------------------------------------------------------------------
  // Selected stream of the command
  // --------------------------------------------------------------------------
  wire [STREAM_N-1:0] stream_usable = active_reg & ~failed_reg;

  wire cmd_sid_usable = active_reg[sid_reg] && !failed_reg[sid_reg];

  // Key index is {stream, sub-stream, key set}
  function key_set_ready;
    input [(1<<KEY_W)-1:0] valid;
    input [STREAM_W-1:0] stream;
    input set;
    begin
      key_set_ready = valid[{stream, `SPK_SUB_P, set}] && valid[{stream, `SPK_SUB_NP, set}] &&
          valid[{stream, `SPK_SUB_CPL, set}];
    end
  endfunction

  wire set0_valid = key_set_ready(
      rx_key_valid, sid_reg, 1'b0
  ) && key_set_ready(
      tx_key_valid, sid_reg, 1'b0
  );
  wire tx_set_valid = key_set_ready(tx_key_valid, sid_reg, arg_reg);

  // --------------------------------------------------------------------------
  // Stream failures
  // --------------------------------------------------------------------------
  reg [STREAM_N-1:0] fail_now;
  integer s;
  always @(*) begin
    fail_now    = {STREAM_N{1'b0}};
    failed_next = failed_reg;
    scause_next = scause_reg;
    for (s = 0; s < STREAM_N; s = s + 1) begin
      if (active_reg[s] && !failed_reg[s]) begin
        if (rx_sfail_valid && rx_sfail_stream == s[STREAM_W-1:0]) begin
          fail_now[s] = 1'b1;
          scause_next[s*SFW+:SFW] = rx_sfail_cause;
        end else if (tx_sfail_valid && tx_sfail_stream == s[STREAM_W-1:0]) begin
          fail_now[s] = 1'b1;
          scause_next[s*SFW+:SFW] = tx_sfail_cause;
        end
      end
    end
    failed_next = failed_reg | fail_now;
  end

  // --------------------------------------------------------------------------
  // Command sequencer
  // --------------------------------------------------------------------------
  spk_tdi_cmd #(
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W)
  ) u_cmd (
      .clk             (clk),
      .rst             (rst),
      .cmd_valid       (cmd_valid),
      .cmd_op          (cmd_op),
      .cmd_func        (cmd_func),
      .cmd_stream      (cmd_stream),
      .cmd_arg         (cmd_arg),
      .cmd_busy        (cmd_busy),
      .cmd_done        (cmd_done),
      .cmd_status      (cmd_status),
      .func_reg        (func_reg),
      .func_sel_reg    (func_sel_reg),
      .sid_reg         (sid_reg),
      .arg_reg         (arg_reg),
      .stop_op         (stop_op),
      .cmd_if_state    (cmd_if_state),
      .cmd_if_bound    (cmd_if_bound),
      .cmd_if_fence    (cmd_if_fence),
      .cmd_if_flr      (cmd_if_flr),
      .cmd_if_quiet    (cmd_if_quiet),
      .cmd_if_settled  (cmd_if_settled),
      .cmd_if_scrubbed (cmd_if_scrubbed),
      .cmd_bound_usable(cmd_bound_usable),
      .cmd_flr_start   (cmd_flr_start),
      .cmd_pf_reset    (cmd_pf_reset),
      .lock_abort      (lock_abort),
      .cmd_sid_usable  (cmd_sid_usable),
      .cmd_sid_active  (active_reg[sid_reg]),
      .set0_valid      (set0_valid),
      .tx_set_valid    (tx_set_valid),
      .stream_in_use   (stream_in_use),
      .cmd_bind        (cmd_bind),
      .cmd_lock        (cmd_lock),
      .cmd_start       (cmd_start),
      .cmd_release     (cmd_release),
      .cmd_fail        (cmd_fail),
      .cmd_stream_on   (cmd_stream_on),
      .cmd_stream_off  (cmd_stream_off),
      .cmd_keyset      (cmd_keyset),
      .cmd_hold        (cmd_hold),
      .cmd_snap        (cmd_snap),
      .cmd_snap_wait   (cmd_snap_wait),
      .snap_req_ready  (snap_req_ready),
      .kz_valid        (kz_valid),
      .kz_all          (kz_all),
      .kz_busy         (kz_busy)
  );

  // --------------------------------------------------------------------------
  // Interface state per function
  // --------------------------------------------------------------------------
  spk_tdi_func #(
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W)
  ) u_func (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .func_reg        (func_reg),
      .func_sel_reg    (func_sel_reg),
      .sid_reg         (sid_reg),
      .stop_op         (stop_op),
      .cmd_bind        (cmd_bind),
      .cmd_lock        (cmd_lock),
      .cmd_start       (cmd_start),
      .cmd_release     (cmd_release),
      .cmd_fail        (cmd_fail),
      .cmd_stream_off  (cmd_stream_off),
      .cmd_hold        (cmd_hold),
      .cmd_snap        (cmd_snap),
      .cmd_if_state    (cmd_if_state),
      .cmd_if_bound    (cmd_if_bound),
      .cmd_if_fence    (cmd_if_fence),
      .cmd_if_flr      (cmd_if_flr),
      .cmd_if_quiet    (cmd_if_quiet),
      .cmd_if_settled  (cmd_if_settled),
      .cmd_if_scrubbed (cmd_if_scrubbed),
      .cmd_bound_usable(cmd_bound_usable),
      .cmd_flr_start   (cmd_flr_start),
      .cmd_pf_reset    (cmd_pf_reset),
      .lock_abort      (lock_abort),
      .stream_in_use   (stream_in_use),
      .err_evt_valid   (err_evt_valid),
      .err_evt_func    (err_evt_func),
      .err_evt_vfs     (err_evt_vfs),
      .err_evt_all     (err_evt_all),
      .err_evt_flr     (err_evt_flr),
      .flr_start_valid (flr_start_valid),
      .flr_start_func  (flr_start_func),
      .flr_evt_valid   (flr_evt_valid),
      .flr_evt_func    (flr_evt_func),
      .vfe_clear_evt   (vfe_clear_evt),
      .stream_usable   (stream_usable),
      .fail_now        (fail_now),
      .quiescent       (quiescent),
      .scrub_clear     (scrub_clear),
      .rx_busy_next    (rx_busy_next),
      .msix_take       (msix_take),
      .cfg_reset_pend  (cfg_reset_pend),
      .flr_reset_valid (flr_reset_valid),
      .flr_reset_func  (flr_reset_func),
      .flr_reset_ready (flr_reset_ready),
      .scrub_req       (scrub_req),
      .scrub_ack       (scrub_ack),
      .if_state        (if_state),
      .if_bound        (if_bound),
      .if_stream       (if_stream),
      .if_fence        (if_fence),
      .if_dma_block    (if_dma_block),
      .if_rx_block     (if_rx_block),
      .if_rx_hold      (if_rx_hold),
      .if_cause        (if_cause),
      .if_wait         (if_wait),
      .evt_if_error    (evt_if_error),
      .evt_scrub_done  (evt_scrub_done)
  );

  // --------------------------------------------------------------------------
  // Streams
  // --------------------------------------------------------------------------
  always @(*) begin
    active_next = active_reg;
    tx_set_next = tx_set_reg;
    if (cmd_stream_on) begin
      active_next[sid_reg] = 1'b1;
      tx_set_next[sid_reg] = 1'b0;
    end
    if (cmd_keyset) begin
      tx_set_next[sid_reg] = arg_reg;
    end
    if (cmd_stream_off) begin
      active_next[sid_reg] = 1'b0;
      tx_set_next[sid_reg] = 1'b0;
    end
    if (link_reset) begin
      active_next = {STREAM_N{1'b0}};
      tx_set_next = {STREAM_N{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      active_reg    <= {STREAM_N{1'b0}};
      failed_reg    <= {STREAM_N{1'b0}};
      tx_set_reg    <= {STREAM_N{1'b0}};
      scause_reg    <= {STREAM_N * SFW{1'b0}};
      sfail_evt_reg <= 1'b0;
    end else begin
      active_reg <= active_next;
      failed_reg <= failed_next;
      tx_set_reg <= tx_set_next;
      scause_reg <= scause_next;
      if (cmd_stream_on || cmd_stream_off) begin
        failed_reg[sid_reg]          <= 1'b0;
        scause_reg[sid_reg*SFW+:SFW] <= `SPK_SFAIL_NONE;
      end

      // Teardown by link_reset clears the failure as STREAM_OFF does
      if (link_reset) begin
        failed_reg <= {STREAM_N{1'b0}};
        scause_reg <= {STREAM_N * SFW{1'b0}};
      end

      sfail_evt_reg <= |fail_now;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign kz_stream       = sid_reg;
  assign snap_req_valid  = (cmd_snap && !lock_abort) || cmd_snap_wait;
  assign snap_req_func   = func_reg;
  assign if_quiescent    = quiescent;
  assign stream_active   = active_reg;
  assign stream_failed   = failed_reg;
  assign stream_tx_set   = tx_set_reg;
  assign stream_cause    = scause_reg;
  assign evt_stream_fail = sfail_evt_reg;

endmodule
