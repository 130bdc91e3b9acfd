// ============================================================================
// spk_rx_router_in.v : router stage 1, lookups and the write filter
// ============================================================================
`include "spk_defs.vh"

module spk_rx_router_in #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter TAG_N    = `SPK_TAG_N,
    parameter TAG_W    = `SPK_TAG_W,
    parameter ROW_W    = TAG_W + $clog2(`SPK_SLOT_BYTES * 8 / DATA_W)
) (
    input wire clk,
    input wire flush,

    // from the parser
    input  wire                        rxp_valid,
    output wire                        rxp_ready,
    input  wire [          DATA_W-1:0] rxp_data,
    input  wire [           SEG_N-1:0] rxp_sop,
    input  wire [           SEG_N-1:0] rxp_eop,
    input  wire [`SPK_PTR_W*SEG_N-1:0] rxp_eop_ptr,
    input  wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,
    input  wire [           SEG_N-1:0] rxp_bad,

    // write filter
    output wire                 wf_valid,
    output wire [   FUNC_W-1:0] wf_func,
    output wire [          9:0] wf_reg,
    output wire [          3:0] wf_be,
    output wire [         31:0] wf_data,
    output wire [          7:0] wf_bus,
    input  wire [`SPK_WF_W-1:0] wf_decision,
    input  wire                 wf_vfs,
    input  wire                 wf_all,
    input  wire                 wf_flr,

    // locked-field write event
    output wire              err_evt_valid,
    output wire [FUNC_W-1:0] err_evt_func,
    output wire              err_evt_vfs,
    output wire              err_evt_all,
    output wire              err_evt_flr,

    // completion lookup
    output wire                cl_valid,
    output wire [   TAG_W-1:0] cl_tag,
    output wire [  FUNC_W-1:0] cl_func,
    output wire                cl_stream_valid,
    output wire [STREAM_W-1:0] cl_stream,
    output wire [         6:0] cl_laddr,
    output wire [        11:0] cl_bcnt,
    output wire [        10:0] cl_len_dw,
    output wire [         2:0] cl_status,
    output wire                cl_poisoned,
    input  wire                cl_hit,
    input  wire                cl_match,
    input  wire                cl_quiet,
    input  wire [   ROW_W-1:0] cl_row,

    // interface state and configuration fields
    input wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_rx_hold,
    input wire [                 7:0] cfg_bus,
    // BAR bases are aligned to their apertures, the low bits read zero
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [                63:0] cfg_pf_bar0,
    input wire [                63:0] cfg_vf_bar0,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                        cfg_vf_en,
    input wire [                15:0] cfg_num_vfs,

    // stage 1 register, taken by stage 2 when r1_adv_idle, or when
    // r1_adv_ready and rtr_ready
    input  wire                         r1_adv_idle,
    input  wire                         r1_adv_ready,
    input  wire                         rtr_ready,
    output wire                         r1_valid,
    output wire [           DATA_W-1:0] r1_data,
    output wire [            SEG_N-1:0] r1_sop,
    output wire [            SEG_N-1:0] r1_eop,
    output wire [ `SPK_PTR_W*SEG_N-1:0] r1_ptr,
    output wire [ SEG_N*`SPK_HDR_W-1:0] r1_hdr,
    output wire [            SEG_N-1:0] r1_bad,
    output wire [            SEG_N-1:0] r1_cfg_go,
    output wire [            SEG_N-1:0] r1_lookup,
    output wire [            SEG_N-1:0] r1_quiet,
    output wire [            SEG_N-1:0] r1_pf_hit,
    output wire [            SEG_N-1:0] r1_vf_near,
    output wire [          SEG_N*8-1:0] r1_vf_index,
    output wire [            SEG_N-1:0] r1_vf_fits,
    output wire [     SEG_N*FUNC_W-1:0] r1_cand_func,
    output wire [     SEG_N*FUNC_N-1:0] r1_cand_onehot,
    output wire [           FUNC_N-1:0] s1_busy_next,
    output wire [            SEG_N-1:0] r1_busy_valid,
    output wire [     SEG_N*FUNC_W-1:0] r1_busy_func,
    output wire [        `SPK_WF_W-1:0] r1_wf,
    output wire                         r1_fwd_valid,
    output wire [            SEG_N-1:0] r1_fwd_after,
    output wire                         cl_hit_now,
    output wire                         cl_match_now,
    output wire                         cl_quiet_now,
    output wire [            ROW_W-1:0] cl_row_now,
    output wire                         split_second
);

  localparam SEG_W = `SPK_SEG_DW * 32;
  localparam PTR_W = `SPK_PTR_W;
  localparam HDR_W = `SPK_HDR_W;
  localparam KIND_W = `SPK_KIND_W;
  localparam IF_W = `SPK_IF_W;
  localparam WF_W = `SPK_WF_W;

  // --------------------------------------------------------------------------
  // Function checks
  // --------------------------------------------------------------------------
  // A function number from a routing ID exists when it is the PF or an
  // enabled VF within NumVFs.
  function automatic func_exists(input [7:0] number, input vf_en, input [15:0] num_vfs);
    func_exists = ({24'd0, number} < FUNC_N) &&
        ((number == 8'd0) || (vf_en && ({8'd0, number} <= num_vfs)));
  endfunction

  // value == base + 1 (modulo 2^40), tested without a carry chain: the sum
  // value + ~base is zero exactly when every bit of value ^ ~base equals the
  // carry that (value | ~base) sends into it
  function automatic is_next(input [39:0] value, input [39:0] base);
    is_next = ((value ^ ~base) == {(value[38:0] | ~base[38:0]), 1'b0});
  endfunction

  // --------------------------------------------------------------------------
  // Segment split
  // --------------------------------------------------------------------------
  reg              r1_valid_reg;
  reg              split_reg;

  wire [SEG_N-1:0] beat_cfg;
  wire [SEG_N-1:0] beat_cpl;
  wire [SEG_N-1:0] seg_en;
  wire             split_need;
  wire             cpl_hold;
  wire             req_hold;
  // The output ready enters last, so that it meets the stage 1 enables
  // through one gate and its own buffer tree.
  wire             s1_free = !r1_valid_reg || r1_adv_idle || (r1_adv_ready && rtr_ready);
  wire             s1_take = rxp_valid && s1_free && !flush && !cpl_hold && !req_hold;

  generate
    if (SEG_N > 1) begin : g_split
      // Two configuration requests, or two completions, or a configuration
      // request ahead of a completion, share one beat only rarely. They are
      // taken one segment per cycle because the filter and the lookup have
      // one port and the lookup must see the filter's ERROR.
      assign split_need = (beat_cfg[0] && (beat_cfg[1] || beat_cpl[1])) ||
          (beat_cpl[0] && beat_cpl[1]);
      assign seg_en = !split_need ? {SEG_N{1'b1}} : split_reg ? 2'b10 : 2'b01;
    end else begin : g_single
      assign split_need = 1'b0;
      assign seg_en = 1'b1;
    end
  endgenerate

  assign rxp_ready = s1_free && !flush && !cpl_hold && !req_hold && (!split_need || split_reg);

  always @(posedge clk) begin
    if (flush) begin
      split_reg <= 1'b0;
    end else if (s1_take && split_need) begin
      split_reg <= !split_reg;
    end
  end

  // --------------------------------------------------------------------------
  // Per-segment decode
  // --------------------------------------------------------------------------
  reg                     evt_valid_reg;
  reg  [      FUNC_W-1:0] evt_func_reg;
  reg                     evt_vfs_reg;
  reg                     evt_all_reg;
  reg                     evt_flr_reg;

  wire [       SEG_N-1:0] s1_sop = rxp_sop & seg_en;
  wire [       SEG_N-1:0] s1_eop = rxp_eop & seg_en;
  wire [       SEG_N-1:0] cfg_go;
  wire [       SEG_N-1:0] write_go;
  wire [       SEG_N-1:0] lookup_go;
  wire [       SEG_N-1:0] wf_pick;
  wire [       SEG_N-1:0] cl_pick;
  wire [       SEG_N-1:0] pf_hit;
  wire [       SEG_N-1:0] vf_near;
  wire [     SEG_N*8-1:0] vf_index;
  wire [       SEG_N-1:0] busy_valid;
  wire [       SEG_N-1:0] held;
  wire [SEG_N*FUNC_W-1:0] busy_func;
  wire [SEG_N*FUNC_W-1:0] cand_func;
  // Decoded before the stage register, so that the state lookups of stage 2
  // start at a flop
  wire [SEG_N*FUNC_N-1:0] cand_onehot;
  wire [       SEG_N-1:0] vf_fits;
  wire [       SEG_N-1:0] cpl_quiet;
  wire [    SEG_N*32-1:0] cfg_data;

  localparam WF_PACK_W = FUNC_W + 10 + 4 + 32 + 8;
  localparam CL_PACK_W = TAG_W + FUNC_W + 1 + STREAM_W + 7 + 12 + 11 + 3 + 1;
  wire [SEG_N*WF_PACK_W-1:0] wf_pack;
  wire [SEG_N*CL_PACK_W-1:0] cl_pack;

  genvar g;
  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_s1
      // The record carries fields for later units, only some are read here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ HDR_W-1:0] hdr = rxp_hdr[g*HDR_W+:HDR_W];
      wire [KIND_W-1:0] kind = hdr[`SPK_HDR_KIND];
      wire              bad = hdr[`SPK_HDR_BAD];
      wire              pfx = hdr[`SPK_HDR_PFX];
      wire [      63:0] addr = hdr[`SPK_HDR_ADDR];
      wire [      15:0] target_id = hdr[`SPK_HDR_CPLID];
      wire [      15:0] requester_id = hdr[`SPK_HDR_REQID];
      wire [       7:0] tag = hdr[`SPK_HDR_TAG];
      wire [       7:0] stream = hdr[`SPK_HDR_STREAM];
      wire [       9:0] length = hdr[`SPK_HDR_LEN];
      wire [     127:0] raw = hdr[`SPK_HDR_RAW];
      /* verilator lint_on UNUSEDSIGNAL */

      assign beat_cfg[g] = rxp_sop[g] && (kind == `SPK_KIND_CFGRD || kind == `SPK_KIND_CFGWR);
      assign beat_cpl[g] = rxp_sop[g] && (kind == `SPK_KIND_CPL || kind == `SPK_KIND_CPLD);
      wire is_cfg = beat_cfg[g] && seg_en[g];
      wire is_cpl = beat_cpl[g] && seg_en[g];
      assign cfg_data[g*32+:32] = rxp_data[g*SEG_W+96+:32];

      // Configuration requests by routing ID, type 0 on any bus
      assign cfg_go[g] = is_cfg && !bad && !pfx && !hdr[`SPK_HDR_EP] &&
          func_exists(target_id[7:0], cfg_vf_en, cfg_num_vfs);
      assign write_go[g] = cfg_go[g] && kind == `SPK_KIND_CFGWR;
      assign wf_pick[g] = is_cfg && kind == `SPK_KIND_CFGWR;
      assign cl_pick[g] = is_cpl;

      // Completions by requester ID and state. Those of a fenced function
      // are looked up as well, so that their bytes retire orphaned tags.
      wire [7:0] cpl_func = requester_id[7:0];
      wire [FUNC_W-1:0] cpl_index = cpl_func[FUNC_W-1:0];
      wire [10:0] cpl_len = (length == 10'd0) ? 11'd1024 : {1'b0, length};
      wire cpl_exists = ({24'd0, cpl_func} < FUNC_N);
      assign lookup_go[g] = is_cpl && !bad && requester_id[15:8] == cfg_bus && cpl_exists &&
          ({24'd0, tag} < TAG_N);

      // completions of a function in ERROR or fenced are dropped unlogged
      assign cpl_quiet[g] = cpl_exists &&
          (if_fence[cpl_index] || if_state[cpl_index*IF_W+:IF_W] == `SPK_IF_ERROR);

      // Port fields of this segment
      wire [10:0] cpl_len_field = hdr[`SPK_HDR_DATA] ? cpl_len : 11'd0;
      assign wf_pack[g*WF_PACK_W+:WF_PACK_W] = {
        target_id[FUNC_W-1:0],
        hdr[`SPK_HDR_CFGREG],
        hdr[`SPK_HDR_FBE],
        cfg_data[g*32+:32],
        target_id[15:8]
      };
      assign cl_pack[g*CL_PACK_W+:CL_PACK_W] = {
        tag[TAG_W-1:0],
        cpl_index,
        pfx,
        stream[STREAM_W-1:0],
        hdr[`SPK_HDR_LADDR],
        hdr[`SPK_HDR_BCNT],
        cpl_len_field,
        hdr[`SPK_HDR_CPLST],
        hdr[`SPK_HDR_EP]
      };

      // BAR offsets, finished in stage 2. The VF offset in 64 KiB units is
      // near when its upper 40 bits are zero, which is decided by compares
      // instead of a 48-bit subtraction.
      wire [7:0] vf_low = addr[23:16] - cfg_vf_bar0[23:16];
      wire vf_borrow = addr[23:16] < cfg_vf_bar0[23:16];
      wire vf_same = (addr[63:24] == cfg_vf_bar0[63:24]);
      wire vf_next = is_next(addr[63:24], cfg_vf_bar0[63:24]);
      assign pf_hit[g] = (addr[63:20] == cfg_pf_bar0[63:20]);
      assign vf_near[g] = vf_borrow ? vf_next : vf_same;
      assign vf_index[g*8+:8] = vf_low;

      // Requests counted as busy while in stage 2. A read that the
      // configuration space serves is neither counted nor held, because
      // what it returns does not depend on the interface state.
      wire              is_mem = kind == `SPK_KIND_MRD || kind == `SPK_KIND_MWR;
      wire [       8:0] vf_func = {1'b0, vf_low} + 9'd1;
      wire [FUNC_W-1:0] mem_func = pf_hit[g] ? {FUNC_W{1'b0}} : vf_func[FUNC_W-1:0];
      assign vf_fits[g] = ({23'd0, vf_func} < FUNC_N);
      assign cand_func[g*FUNC_W+:FUNC_W] = mem_func;
      assign cand_onehot[g*FUNC_N+:FUNC_N] = {{(FUNC_N - 1) {1'b0}}, 1'b1} << mem_func;
      wire              mem_known = pf_hit[g] || (vf_near[g] && vf_fits[g]);
      assign busy_valid[g] = s1_sop[g] && ((is_mem && mem_known) || write_go[g] ||
                                           kind == `SPK_KIND_UNSUP_NP);
      wire              bar_routed = (raw[4:0] == `SPK_TYPE_MEM_LOCK) ||
          (raw[4:0] == `SPK_TYPE_FETCH_ADD) || (raw[4:0] == `SPK_TYPE_SWAP) ||
          (raw[4:0] == `SPK_TYPE_CAS);
      assign busy_func[g*FUNC_W+:FUNC_W] = (is_mem || (bar_routed && mem_known)) ? mem_func :
          cfg_go[g] ? target_id[FUNC_W-1:0] : {FUNC_W{1'b0}};

      // Requests of a function held by a waiting command stay here, so
      // that they are decided under the state the command leaves
      wire hold_mem = |(if_rx_hold & cand_onehot[g*FUNC_N+:FUNC_N]);
      wire hold_cfg = if_rx_hold[target_id[FUNC_W-1:0]];
      assign held[g] = busy_valid[g] && ((is_mem || (bar_routed && mem_known)) ? hold_mem :
                                         cfg_go[g] ? hold_cfg : if_rx_hold[0]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Write filter port, one write per cycle
  // --------------------------------------------------------------------------
  reg     [WF_PACK_W-1:0] wf_sel;
  reg     [CL_PACK_W-1:0] cl_sel;
  reg     [    SEG_N-1:0] evt_after;
  integer                 s;

  // At most one segment uses each port, because of the split above. The
  // fields are picked by the request kind alone, which keeps the checks off
  // the port paths, and are read only with their valid.
  always @* begin
    wf_sel    = {WF_PACK_W{1'b0}};
    cl_sel    = {CL_PACK_W{1'b0}};
    evt_after = {SEG_N{1'b0}};
    for (s = 0; s < SEG_N; s = s + 1) begin
      wf_sel = wf_sel | (wf_pack[s*WF_PACK_W+:WF_PACK_W] & {WF_PACK_W{wf_pick[s]}});
      cl_sel = cl_sel | (cl_pack[s*CL_PACK_W+:CL_PACK_W] & {CL_PACK_W{cl_pick[s]}});
    end
    for (s = 1; s < SEG_N; s = s + 1) begin
      evt_after[s] = evt_after[s-1] || write_go[s-1];
    end
  end

  assign wf_valid = rxp_valid && (|write_go);
  assign {wf_func, wf_reg, wf_be, wf_data, wf_bus} = wf_sel;

  assign cl_valid = s1_take && (|lookup_go);
  assign {cl_tag, cl_func, cl_stream_valid, cl_stream, cl_laddr, cl_bcnt, cl_len_dw,
          cl_status, cl_poisoned} = cl_sel;

  // --------------------------------------------------------------------------
  // Locked-field write event
  // --------------------------------------------------------------------------
  wire evt_now = s1_take && wf_valid && (wf_decision == `SPK_WF_ERROR || wf_vfs || wf_all);

  always @(posedge clk) begin
    if (flush) begin
      evt_valid_reg <= 1'b0;
    end else begin
      evt_valid_reg <= evt_now;
    end
  end

  always @(posedge clk) begin
    if (evt_now) begin
      evt_func_reg <= wf_func;
      evt_vfs_reg  <= wf_vfs;
      evt_all_reg  <= wf_all;
      evt_flr_reg  <= wf_flr;
    end
  end

  // A completion is held for the cycle after a locked-field write event, so
  // that it sees the new state and fence and its bytes count toward an
  // orphaned tag.
  assign cpl_hold = evt_valid_reg && (|(beat_cpl & seg_en));
  assign req_hold = |held;

  // Functions with a request in stage 1, which may be taken in this cycle
  reg [FUNC_N-1:0] busy_next;
  integer n;
  always @* begin
    busy_next = {FUNC_N{1'b0}};
    for (n = 0; n < SEG_N; n = n + 1) begin
      if (rxp_valid && busy_valid[n]) begin
        busy_next[busy_func[n*FUNC_W+:FUNC_W]] = 1'b1;
      end
    end
  end

  assign s1_busy_next = busy_next;

  assign err_evt_valid = evt_valid_reg;
  assign err_evt_func  = evt_func_reg;
  assign err_evt_vfs   = evt_vfs_reg;
  assign err_evt_all   = evt_all_reg;
  assign err_evt_flr   = evt_flr_reg;

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------
  reg [      DATA_W-1:0] r1_data_reg;
  reg [       SEG_N-1:0] r1_sop_reg;
  reg [       SEG_N-1:0] r1_eop_reg;
  reg [ PTR_W*SEG_N-1:0] r1_ptr_reg;
  reg [ SEG_N*HDR_W-1:0] r1_hdr_reg;
  reg [       SEG_N-1:0] r1_bad_reg;
  reg [       SEG_N-1:0] r1_cfg_go_reg;
  reg [       SEG_N-1:0] r1_lookup_reg;
  reg [       SEG_N-1:0] r1_quiet_reg;
  reg [       SEG_N-1:0] r1_pf_hit_reg;
  reg [       SEG_N-1:0] r1_vf_near_reg;
  reg [     SEG_N*8-1:0] r1_vf_index_reg;
  reg [       SEG_N-1:0] r1_vf_fits_reg;
  reg [SEG_N*FUNC_W-1:0] r1_cand_func_reg;
  reg [SEG_N*FUNC_N-1:0] r1_cand_onehot_reg;
  reg [       SEG_N-1:0] r1_busy_valid_reg;
  reg [SEG_N*FUNC_W-1:0] r1_busy_func_reg;
  reg [        WF_W-1:0] r1_wf_reg;
  reg                    r1_fwd_valid_reg;
  reg [       SEG_N-1:0] r1_fwd_after_reg;
  reg                    r1_cl_wait_reg;
  reg                    r1_cl_hit_reg;
  reg                    r1_cl_match_reg;
  reg                    r1_cl_quiet_reg;
  reg [       ROW_W-1:0] r1_cl_row_reg;

  always @(posedge clk) begin
    if (flush) begin
      r1_valid_reg      <= 1'b0;
      r1_busy_valid_reg <= {SEG_N{1'b0}};
      r1_cl_wait_reg    <= 1'b0;
    end else begin
      if (s1_free) begin
        r1_valid_reg      <= s1_take;
        r1_busy_valid_reg <= s1_take ? busy_valid : {SEG_N{1'b0}};
      end
      r1_cl_wait_reg <= cl_valid;
    end
  end

  always @(posedge clk) begin
    if (s1_take) begin
      r1_data_reg      <= rxp_data;
      r1_sop_reg       <= s1_sop;
      r1_eop_reg       <= s1_eop;
      r1_ptr_reg       <= rxp_eop_ptr;
      r1_hdr_reg       <= rxp_hdr;
      r1_bad_reg       <= rxp_bad & seg_en;
      r1_cfg_go_reg    <= cfg_go;
      r1_lookup_reg    <= lookup_go;
      r1_quiet_reg     <= cpl_quiet;
      r1_pf_hit_reg    <= pf_hit;
      r1_vf_near_reg   <= vf_near;
      r1_vf_index_reg  <= vf_index;
      r1_vf_fits_reg   <= vf_fits;
      r1_cand_func_reg <= cand_func;
      r1_cand_onehot_reg <= cand_onehot;
      r1_busy_func_reg <= busy_func;
      r1_wf_reg        <= wf_valid ? wf_decision : `SPK_WF_ALLOW;
      r1_fwd_valid_reg <= evt_now;
      r1_fwd_after_reg <= evt_after;
    end
    if (r1_cl_wait_reg) begin
      r1_cl_hit_reg   <= cl_hit;
      r1_cl_match_reg <= cl_match;
      r1_cl_quiet_reg <= cl_quiet;
      r1_cl_row_reg   <= cl_row;
    end
  end

  // The lookup result is valid for one cycle only, in the first cycle of the
  // completion in stage 2. It is kept for a stalled stage.
  assign cl_hit_now   = r1_cl_wait_reg ? cl_hit : r1_cl_hit_reg;
  assign cl_match_now = r1_cl_wait_reg ? cl_match : r1_cl_match_reg;
  assign cl_quiet_now = r1_cl_wait_reg ? cl_quiet : r1_cl_quiet_reg;
  assign cl_row_now   = r1_cl_wait_reg ? cl_row : r1_cl_row_reg;

  assign r1_valid      = r1_valid_reg;
  assign r1_data       = r1_data_reg;
  assign r1_sop        = r1_sop_reg;
  assign r1_eop        = r1_eop_reg;
  assign r1_ptr        = r1_ptr_reg;
  assign r1_hdr        = r1_hdr_reg;
  assign r1_bad        = r1_bad_reg;
  assign r1_cfg_go     = r1_cfg_go_reg;
  assign r1_lookup     = r1_lookup_reg;
  assign r1_quiet      = r1_quiet_reg;
  assign r1_pf_hit     = r1_pf_hit_reg;
  assign r1_vf_near    = r1_vf_near_reg;
  assign r1_vf_index   = r1_vf_index_reg;
  assign r1_vf_fits    = r1_vf_fits_reg;
  assign r1_cand_func  = r1_cand_func_reg;
  assign r1_cand_onehot = r1_cand_onehot_reg;
  assign r1_busy_valid = r1_busy_valid_reg;
  assign r1_busy_func  = r1_busy_func_reg;
  assign r1_wf         = r1_wf_reg;
  assign r1_fwd_valid  = r1_fwd_valid_reg;
  assign r1_fwd_after  = r1_fwd_after_reg;
  assign split_second  = split_reg;


endmodule
