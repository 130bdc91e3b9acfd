// ============================================================================
// spk_rx_router_disp.v : disposition of one segment's TLP
// ============================================================================
`include "spk_defs.vh"

module spk_rx_router_disp #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter CFGQ_W   = 1 + FUNC_W + 10 + 4 + 32 + 16 + 8 + 3 + 3 + `SPK_WF_W + 8
) (
    // The record carries fields for later units, only some are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [`SPK_HDR_W-1:0] hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                  sop,
    input wire                  cfg_go,
    input wire                  lookup,
    input wire                  lookup_hit,
    input wire                  lookup_match,
    input wire                  lookup_quiet,
    input wire                  cpl_quiet,
    input wire                  pf_hit,
    input wire                  vf_near,
    input wire [           7:0] vf_index,
    input wire                  vf_fits,
    input wire [    FUNC_W-1:0] cand_func,
    input wire [    FUNC_N-1:0] cand_onehot,
    input wire [          31:0] data_dw,
    input wire [ `SPK_WF_W-1:0] wf_decision,

    // ERROR of an earlier segment of the same beat
    input wire              forward_valid,
    input wire [FUNC_W-1:0] forward_func,
    input wire              forward_vfs,
    input wire              forward_all,

    // state and configuration
    input wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_rx_block,
    input wire [                 7:0] cfg_bus,
    input wire [          FUNC_N-1:0] cfg_mem_en,
    input wire [        3*FUNC_N-1:0] cfg_mps,
    input wire                        cfg_vf_en,
    input wire                        cfg_vf_mse,
    input wire [                15:0] cfg_num_vfs,

    // results
    output wire [`SPK_DISP_W-1:0] disp_out,
    output wire [`SPK_DEST_W-1:0] dest_out,
    output wire [     FUNC_W-1:0] func_out,
    output wire                   ur,
    output wire                   evt,
    output wire [            3:0] evt_code,
    output wire                   report_out,
    output wire [          127:0] cpl_hdr,
    output wire [     CFGQ_W-1:0] cfg_entry
);

  localparam KIND_W = `SPK_KIND_W;
  localparam IF_W = `SPK_IF_W;
  localparam DISP_W = `SPK_DISP_W;
  localparam DEST_W = `SPK_DEST_W;

  function automatic [10:0] mps_dw(input [2:0] code);
    mps_dw = (code == 3'd0) ? 11'd32 : 11'd64;
  endfunction

  // --------------------------------------------------------------------------
  // Record fields
  // --------------------------------------------------------------------------
  wire [KIND_W-1:0] kind = hdr[`SPK_HDR_KIND];
  wire bad = hdr[`SPK_HDR_BAD];
  wire pfx = hdr[`SPK_HDR_PFX];
  wire poisoned = hdr[`SPK_HDR_EP];
  wire [2:0] cpl_status = hdr[`SPK_HDR_CPLST];
  wire [7:0] msg_code = hdr[`SPK_HDR_MSGCODE];
  wire [7:0] stream = hdr[`SPK_HDR_STREAM];
  wire [9:0] length = hdr[`SPK_HDR_LEN];
  wire [10:0] length_dw = (length == 10'd0) ? 11'd1024 : {1'b0, length};
  wire [15:0] target_id = hdr[`SPK_HDR_CPLID];
  wire [15:0] requester_id = hdr[`SPK_HDR_REQID];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] raw = hdr[`SPK_HDR_RAW];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] raw_type = raw[4:0];

  // --------------------------------------------------------------------------
  // Memory requests by PF BAR0, then VF BAR0
  // --------------------------------------------------------------------------
  // The state lookups use the candidate function from stage 1 before the
  // range check, to keep the check off the select path. A miss is refused
  // anyway.
  wire              vf_hit = vf_near && ({8'd0, vf_index} < cfg_num_vfs) && vf_fits &&
      cfg_vf_en && cfg_vf_mse;
  wire bar_hit = pf_hit || vf_hit;
  wire [FUNC_W-1:0] mem_func = bar_hit ? cand_func : {FUNC_W{1'b0}};
  // Selects by the one-hot copy of the candidate
  reg [    IF_W-1:0] state;
  reg                sel_mem_en;
  reg                sel_bound;
  reg [STREAM_W-1:0] sel_stream;
  reg                sel_fence;
  reg                sel_rx_block;
  reg [         2:0] sel_mps;
  integer            f;

  always @* begin
    state        = {IF_W{1'b0}};
    sel_mem_en   = 1'b0;
    sel_bound    = 1'b0;
    sel_stream   = {STREAM_W{1'b0}};
    sel_fence    = 1'b0;
    sel_rx_block = 1'b0;
    sel_mps      = 3'd0;
    for (f = 0; f < FUNC_N; f = f + 1) begin
      state        = state | (if_state[f*IF_W+:IF_W] & {IF_W{cand_onehot[f]}});
      sel_mem_en   = sel_mem_en | (cfg_mem_en[f] && cand_onehot[f]);
      sel_bound    = sel_bound | (if_bound[f] && cand_onehot[f]);
      sel_stream   = sel_stream | (if_stream[f*STREAM_W+:STREAM_W] & {STREAM_W{cand_onehot[f]}});
      sel_fence    = sel_fence | (if_fence[f] && cand_onehot[f]);
      sel_rx_block = sel_rx_block | (if_rx_block[f] && cand_onehot[f]);
      sel_mps      = sel_mps | (cfg_mps[f*3+:3] & {3{cand_onehot[f]}});
    end
  end

  wire mem_hit = bar_hit && sel_mem_en;

  // State and protection, with the ERROR of an earlier segment of this
  // beat forwarded because the state flops show it one cycle later
  wire locked = state == `SPK_IF_LOCKED || state == `SPK_IF_RUN;
  wire              forward = forward_valid && locked &&
      (forward_func == cand_func || (forward_vfs && cand_func != 0) || forward_all);
  wire              on_stream = pfx && sel_bound &&
      (stream == {{(8 - STREAM_W) {1'b0}}, sel_stream});
  wire              allowed = !sel_fence && !sel_rx_block && !forward &&
      ((state == `SPK_IF_UNLOCKED && !pfx) || (state == `SPK_IF_RUN && on_stream));
  wire over_mps = length_dw > mps_dw(sel_mps);
  wire mem_deliver = mem_hit && allowed;

  // Reserved status values count as UR. CRS only answers configuration
  // requests, which this block never sends, so it is an unexpected completion.
  wire              status_ur = cpl_status != `SPK_CPL_SC && cpl_status != `SPK_CPL_CRS &&
      cpl_status != `SPK_CPL_CA;
  wire [       3:0] status_code = (cpl_status == `SPK_CPL_CRS) ? `SPK_EVT_UNX_CPL :
                                  status_ur ? `SPK_EVT_RX_UR : `SPK_EVT_RX_CA;

  // MRdLk and the atomic ops are answered by the function whose BAR they hit
  wire bar_routed = (raw_type == `SPK_TYPE_MEM_LOCK) || (raw_type == `SPK_TYPE_FETCH_ADD) ||
      (raw_type == `SPK_TYPE_SWAP) || (raw_type == `SPK_TYPE_CAS);
  wire [FUNC_W-1:0] unsup_func = bar_routed ? mem_func : {FUNC_W{1'b0}};
  wire [      15:0] unsup_completer = (raw_type == `SPK_TYPE_CFG1) ? target_id :
                                      {cfg_bus, {(8 - FUNC_W) {1'b0}}, unsup_func};

  // Disposition by kind
  // A poisoned TLP on a stream is logged only once its tag verifies, by the
  // receive stream engine, so the router logs nothing for it.
  reg [DISP_W-1:0] disp;
  reg [DEST_W-1:0] dest;
  reg [FUNC_W-1:0] func;
  reg [15:0] completer_id;
  reg log;
  reg [3:0] code;
  reg report;

  always @* begin
    disp         = `SPK_DISP_DROP;
    dest         = `SPK_DEST_POSTED;
    func         = {FUNC_W{1'b0}};
    completer_id = {cfg_bus, 8'd0};
    log          = 1'b0;
    code         = `SPK_EVT_UR;
    report       = 1'b1;
    case (kind)
      `SPK_KIND_MRD: begin
        dest         = `SPK_DEST_NONPOSTED;
        func         = mem_func;
        completer_id = {cfg_bus, {(8 - FUNC_W) {1'b0}}, mem_func};
        disp         = (mem_deliver && !poisoned) ? `SPK_DISP_DELIVER : `SPK_DISP_UR;
        log          = poisoned ? !pfx : !mem_deliver;
        code         = poisoned ? `SPK_EVT_POISON : `SPK_EVT_UR;
      end
      `SPK_KIND_MWR: begin
        func = mem_func;
        disp = (mem_deliver && !over_mps && !poisoned) ? `SPK_DISP_DELIVER : `SPK_DISP_DROP;
        log  = poisoned ? !pfx : (!mem_deliver || over_mps);
        code = poisoned ? `SPK_EVT_POISON : !mem_deliver ? `SPK_EVT_UR : `SPK_EVT_MALF;
      end
      `SPK_KIND_CFGRD, `SPK_KIND_CFGWR: begin
        dest = `SPK_DEST_NONPOSTED;
        func = ({8'd0, target_id[7:0]} < FUNC_N) ? target_id[FUNC_W-1:0] : {FUNC_W{1'b0}};
        completer_id = target_id;
        if (cfg_go) begin
          dest = `SPK_DEST_CFG;
          disp = `SPK_DISP_DELIVER;
        end else begin
          disp = `SPK_DISP_UR;
          log  = 1'b1;
          code = (poisoned && !pfx) ? `SPK_EVT_POISON : `SPK_EVT_UR;
        end
      end
      `SPK_KIND_CPL, `SPK_KIND_CPLD: begin
        dest = `SPK_DEST_CPL;
        func = ({8'd0, requester_id[7:0]} < FUNC_N) ? requester_id[FUNC_W-1:0] : {FUNC_W{1'b0}};
        // A matched completion that is not claimed fails its read when its
        // status is not SC or it is poisoned, and is logged by that reason.
        // Hits are never found for a quiet function, so none is dropped
        // after its rows are claimed.
        disp = (lookup && lookup_hit) ? `SPK_DISP_DELIVER : `SPK_DISP_DROP;
        report = 1'b0;
        if (cpl_quiet || (lookup && lookup_quiet)) begin
          log = 1'b0;
        end else if (lookup && lookup_match && !lookup_hit &&
                     (poisoned || cpl_status != `SPK_CPL_SC)) begin
          // The stream engine logs a stream completion once its tag verifies
          log    = !pfx;
          report = 1'b1;
          code   = poisoned ? `SPK_EVT_POISON : status_code;
        end else begin
          log  = !(lookup && lookup_hit);
          code = `SPK_EVT_UNX_CPL;
        end
      end
      `SPK_KIND_UNSUP_NP: begin
        dest         = `SPK_DEST_NONPOSTED;
        func         = unsup_func;
        completer_id = unsup_completer;
        disp         = `SPK_DISP_UR;
        log          = !(poisoned && pfx);
        code         = poisoned ? `SPK_EVT_POISON : `SPK_EVT_UR;
      end
      `SPK_KIND_CPL_LOCK: begin
        dest   = `SPK_DEST_CPL;
        func   = ({8'd0, requester_id[7:0]} < FUNC_N) ? requester_id[FUNC_W-1:0] : {FUNC_W{1'b0}};
        log    = !cpl_quiet;
        code   = `SPK_EVT_UNX_CPL;
        report = 1'b0;
      end
      `SPK_KIND_UNSUP_P: begin
        log = 1'b1;
      end
      `SPK_KIND_MSG, `SPK_KIND_MSGD: begin
        // vendor-defined type 1 is dropped silently
        log = (msg_code != 8'h7F);
      end
      default: begin
        disp = `SPK_DISP_DROP;
      end
    endcase
    if (bad) begin
      disp = `SPK_DISP_DROP;
      log  = 1'b0;
    end
  end

  spk_rx_router_cpl u_cpl (
      .hdr         (hdr),
      .completer_id(completer_id),
      .status      (`SPK_CPL_UR),
      .cpl_hdr     (cpl_hdr)
  );

  assign cfg_entry = {
    kind == `SPK_KIND_CFGWR,
    target_id[FUNC_W-1:0],
    hdr[`SPK_HDR_CFGREG],
    hdr[`SPK_HDR_FBE],
    data_dw & {32{kind == `SPK_KIND_CFGWR}},
    requester_id,
    hdr[`SPK_HDR_TAG],
    hdr[`SPK_HDR_ATTR],
    hdr[`SPK_HDR_TC],
    wf_decision,
    target_id[15:8]
  };
  assign disp_out = disp;
  assign dest_out = dest;
  assign func_out = func;
  assign ur = sop && disp == `SPK_DISP_UR;
  assign evt = sop && log;
  assign evt_code = code;
  assign report_out = report;

endmodule
