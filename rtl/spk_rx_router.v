// ============================================================================
// spk_rx_router.v : receive routing, state checks and disposition
// ============================================================================
`include "spk_defs.vh"

module spk_rx_router #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    // Streams are compared by number only, STREAM_N keeps the list uniform
    /* verilator lint_off UNUSEDPARAM */
    parameter STREAM_N = `SPK_STREAM_N,
    /* verilator lint_on UNUSEDPARAM */
    parameter STREAM_W = `SPK_STREAM_W,
    parameter TAG_N    = `SPK_TAG_N,
    parameter TAG_W    = `SPK_TAG_W,
    parameter ROW_W    = TAG_W + $clog2(`SPK_SLOT_BYTES * 8 / DATA_W)
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // from the parser
    input  wire                        rxp_valid,
    output wire                        rxp_ready,
    input  wire [          DATA_W-1:0] rxp_data,
    input  wire [           SEG_N-1:0] rxp_sop,
    input  wire [           SEG_N-1:0] rxp_eop,
    input  wire [`SPK_PTR_W*SEG_N-1:0] rxp_eop_ptr,
    input  wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,
    input  wire [           SEG_N-1:0] rxp_bad,

    // to the receive stream engine
    output wire                         rtr_valid,
    input  wire                         rtr_ready,
    output wire [           DATA_W-1:0] rtr_data,
    output wire [            SEG_N-1:0] rtr_sop,
    output wire [            SEG_N-1:0] rtr_eop,
    output wire [ `SPK_PTR_W*SEG_N-1:0] rtr_eop_ptr,
    output wire [ SEG_N*`SPK_HDR_W-1:0] rtr_hdr,
    output wire [            SEG_N-1:0] rtr_bad,
    output wire [`SPK_DISP_W*SEG_N-1:0] rtr_disp,
    output wire [`SPK_DEST_W*SEG_N-1:0] rtr_dest,
    output wire [     SEG_N*FUNC_W-1:0] rtr_func,
    output wire [      SEG_N*ROW_W-1:0] rtr_cpl_row,
    output wire [            SEG_N-1:0] rtr_report,
    output wire                         rtr_cfg_credit,
    output wire                         rtr_cfg_credit_data,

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

    // configuration requests
    output wire                 cfg_req_valid,
    input  wire                 cfg_req_ready,
    output wire                 cfg_req_write,
    output wire [   FUNC_W-1:0] cfg_req_func,
    output wire [          9:0] cfg_req_reg,
    output wire [          3:0] cfg_req_be,
    output wire [         31:0] cfg_req_data,
    output wire [         15:0] cfg_req_reqid,
    output wire [          7:0] cfg_req_tag,
    output wire [          2:0] cfg_req_attr,
    output wire [          2:0] cfg_req_tc,
    output wire [`SPK_WF_W-1:0] cfg_req_wf,
    output wire [          7:0] cfg_req_bus,

    // completion lookup
    output wire                 cl_valid,
    output wire [    TAG_W-1:0] cl_tag,
    output wire [   FUNC_W-1:0] cl_func,
    output wire                 cl_stream_valid,
    output wire [ STREAM_W-1:0] cl_stream,
    output wire [          6:0] cl_laddr,
    output wire [         11:0] cl_bcnt,
    output wire [         10:0] cl_len_dw,
    output wire [          2:0] cl_status,
    output wire                 cl_poisoned,
    input  wire                 cl_hit,
    input  wire                 cl_match,
    input  wire                 cl_quiet,
    input  wire [    ROW_W-1:0] cl_row,
    // The row count is implied by the completion length
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ROW_W-TAG_W:0] cl_rows,
    /* verilator lint_on UNUSEDSIGNAL */

    // error completions
    output wire              rtr_cpl_tx_valid,
    input  wire              rtr_cpl_tx_ready,
    output wire [FUNC_W-1:0] rtr_cpl_tx_func,
    output wire [     127:0] rtr_cpl_tx_hdr,
    output wire              rtr_cpl_tx_h4,
    output wire [      10:0] rtr_cpl_tx_len_dw,

    // error events, one lane per segment
    output wire [       SEG_N-1:0] rtr_evt_valid,
    output wire [SEG_N*FUNC_W-1:0] rtr_evt_func,
    output wire [     SEG_N*4-1:0] rtr_evt_code,
    output wire [   SEG_N*128-1:0] rtr_evt_hdr,

    // interface state
    input wire [FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire [          FUNC_N-1:0] if_bound,
    input wire [ FUNC_N*STREAM_W-1:0] if_stream,
    input wire [          FUNC_N-1:0] if_fence,
    input wire [          FUNC_N-1:0] if_rx_block,
    input wire [          FUNC_N-1:0] if_rx_hold,

    // configuration fields
    input wire [         7:0] cfg_bus,
    input wire [  FUNC_N-1:0] cfg_mem_en,
    input wire [3*FUNC_N-1:0] cfg_mps,
    input wire [        63:0] cfg_pf_bar0,
    input wire [        63:0] cfg_vf_bar0,
    input wire                cfg_vf_en,
    input wire                cfg_vf_mse,
    input wire [        15:0] cfg_num_vfs,

    // quiescence
    output wire [FUNC_N-1:0] rtr_rx_busy,
    output wire [FUNC_N-1:0] rtr_rx_busy_next
);

  localparam SEG_W = `SPK_SEG_DW * 32;
  localparam PTR_W = `SPK_PTR_W;
  localparam HDR_W = `SPK_HDR_W;
  localparam DISP_W = `SPK_DISP_W;
  localparam DEST_W = `SPK_DEST_W;
  localparam WF_W = `SPK_WF_W;
  localparam CFGQ_W = 1 + FUNC_W + 10 + 4 + 32 + 16 + 8 + 3 + 3 + WF_W + 8;

  wire flush = rst || link_reset;

  // ==========================================================================
  // Stage 1: write filter, routing ID, completion lookup, address offsets
  // ==========================================================================
  wire                    r1_adv;
  wire                    r1_adv_idle;
  wire                    r1_adv_ready;
  wire                    r1_valid;
  wire [      DATA_W-1:0] r1_data;
  wire [       SEG_N-1:0] r1_sop;
  wire [       SEG_N-1:0] r1_eop;
  wire [ PTR_W*SEG_N-1:0] r1_ptr;
  wire [ SEG_N*HDR_W-1:0] r1_hdr;
  wire [       SEG_N-1:0] r1_bad;
  wire [       SEG_N-1:0] r1_cfg_go;
  wire [       SEG_N-1:0] r1_lookup;
  wire [       SEG_N-1:0] r1_quiet;
  wire [       SEG_N-1:0] r1_pf_hit;
  wire [       SEG_N-1:0] r1_vf_near;
  wire [     SEG_N*8-1:0] r1_vf_index;
  wire [       SEG_N-1:0] r1_vf_fits;
  wire [SEG_N*FUNC_W-1:0] r1_cand_func;
  wire [SEG_N*FUNC_N-1:0] r1_cand_onehot;
  wire [       SEG_N-1:0] r1_busy_valid;
  wire [SEG_N*FUNC_W-1:0] r1_busy_func;
  wire [        WF_W-1:0] r1_wf;
  wire                    r1_fwd_valid;
  wire [       SEG_N-1:0] r1_fwd_after;
  wire                    cl_hit_now;
  wire                    cl_match_now;
  wire                    cl_quiet_now;
  wire [       ROW_W-1:0] cl_row_now;
  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    split_second;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_router_in #(
      .DATA_W  (DATA_W),
      .SEG_N   (SEG_N),
      .FUNC_N  (FUNC_N),
      .FUNC_W  (FUNC_W),
      .STREAM_W(STREAM_W),
      .TAG_N   (TAG_N),
      .TAG_W   (TAG_W),
      .ROW_W   (ROW_W)
  ) u_in (
      .clk            (clk),
      .flush          (flush),
      .rxp_valid      (rxp_valid),
      .rxp_ready      (rxp_ready),
      .rxp_data       (rxp_data),
      .rxp_sop        (rxp_sop),
      .rxp_eop        (rxp_eop),
      .rxp_eop_ptr    (rxp_eop_ptr),
      .rxp_hdr        (rxp_hdr),
      .rxp_bad        (rxp_bad),
      .wf_valid       (wf_valid),
      .wf_func        (wf_func),
      .wf_reg         (wf_reg),
      .wf_be          (wf_be),
      .wf_data        (wf_data),
      .wf_bus         (wf_bus),
      .wf_decision    (wf_decision),
      .wf_vfs         (wf_vfs),
      .wf_all         (wf_all),
      .wf_flr         (wf_flr),
      .err_evt_valid  (err_evt_valid),
      .err_evt_func   (err_evt_func),
      .err_evt_vfs    (err_evt_vfs),
      .err_evt_all    (err_evt_all),
      .err_evt_flr    (err_evt_flr),
      .cl_valid       (cl_valid),
      .cl_tag         (cl_tag),
      .cl_func        (cl_func),
      .cl_stream_valid(cl_stream_valid),
      .cl_stream      (cl_stream),
      .cl_laddr       (cl_laddr),
      .cl_bcnt        (cl_bcnt),
      .cl_len_dw      (cl_len_dw),
      .cl_status      (cl_status),
      .cl_poisoned    (cl_poisoned),
      .cl_hit         (cl_hit),
      .cl_match       (cl_match),
      .cl_quiet       (cl_quiet),
      .cl_row         (cl_row),
      .if_state       (if_state),
      .if_fence       (if_fence),
      .if_rx_hold     (if_rx_hold),
      .cfg_bus        (cfg_bus),
      .cfg_pf_bar0    (cfg_pf_bar0),
      .cfg_vf_bar0    (cfg_vf_bar0),
      .cfg_vf_en      (cfg_vf_en),
      .cfg_num_vfs    (cfg_num_vfs),
      .r1_adv_idle    (r1_adv_idle),
      .r1_adv_ready   (r1_adv_ready),
      .rtr_ready      (rtr_ready),
      .r1_valid       (r1_valid),
      .r1_data        (r1_data),
      .r1_sop         (r1_sop),
      .r1_eop         (r1_eop),
      .r1_ptr         (r1_ptr),
      .r1_hdr         (r1_hdr),
      .r1_bad         (r1_bad),
      .r1_cfg_go      (r1_cfg_go),
      .r1_lookup      (r1_lookup),
      .r1_quiet       (r1_quiet),
      .r1_pf_hit      (r1_pf_hit),
      .r1_vf_near     (r1_vf_near),
      .r1_vf_index    (r1_vf_index),
      .r1_vf_fits     (r1_vf_fits),
      .r1_cand_func   (r1_cand_func),
      .r1_cand_onehot (r1_cand_onehot),
      .s1_busy_next   (rtr_rx_busy_next),
      .r1_busy_valid  (r1_busy_valid),
      .r1_busy_func   (r1_busy_func),
      .r1_wf          (r1_wf),
      .r1_fwd_valid   (r1_fwd_valid),
      .r1_fwd_after   (r1_fwd_after),
      .cl_hit_now     (cl_hit_now),
      .cl_match_now   (cl_match_now),
      .cl_quiet_now   (cl_quiet_now),
      .cl_row_now     (cl_row_now),
      .split_second   (split_second)
  );

  integer s;
  genvar  g;

  // ==========================================================================
  // Stage 2: BAR decode, state and protection, disposition
  // ==========================================================================
  wire [SEG_N*DISP_W-1:0] s2_disp;
  wire [SEG_N*DEST_W-1:0] s2_dest;
  wire [SEG_N*FUNC_W-1:0] s2_func;
  wire [       SEG_N-1:0] s2_ur;
  wire [   SEG_N*128-1:0] s2_cpl_hdr;
  wire [       SEG_N-1:0] s2_evt;
  wire [     SEG_N*4-1:0] s2_evt_code;
  wire [       SEG_N-1:0] s2_report;
  wire [SEG_N*CFGQ_W-1:0] s2_cfg_entry;

  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_s2
      spk_rx_router_disp #(
          .FUNC_N  (FUNC_N),
          .FUNC_W  (FUNC_W),
          .STREAM_W(STREAM_W),
          .CFGQ_W  (CFGQ_W)
      ) u_disp (
          .hdr          (r1_hdr[g*HDR_W+:HDR_W]),
          .sop          (r1_sop[g]),
          .cfg_go       (r1_cfg_go[g]),
          .lookup       (r1_lookup[g]),
          .lookup_hit   (cl_hit_now),
          .lookup_match (cl_match_now),
          .lookup_quiet (cl_quiet_now),
          .cpl_quiet    (r1_quiet[g]),
          .pf_hit       (r1_pf_hit[g]),
          .vf_near      (r1_vf_near[g]),
          .vf_index     (r1_vf_index[g*8+:8]),
          .vf_fits      (r1_vf_fits[g]),
          .cand_func    (r1_cand_func[g*FUNC_W+:FUNC_W]),
          .cand_onehot  (r1_cand_onehot[g*FUNC_N+:FUNC_N]),
          .data_dw      (r1_data[g*SEG_W+96+:32]),
          .wf_decision  (r1_wf),
          .forward_valid(r1_fwd_valid && r1_fwd_after[g]),
          .forward_func (err_evt_func),
          .forward_vfs  (err_evt_vfs),
          .forward_all  (err_evt_all),
          .if_state     (if_state),
          .if_bound     (if_bound),
          .if_stream    (if_stream),
          .if_fence     (if_fence),
          .if_rx_block  (if_rx_block),
          .cfg_bus      (cfg_bus),
          .cfg_mem_en   (cfg_mem_en),
          .cfg_mps      (cfg_mps),
          .cfg_vf_en    (cfg_vf_en),
          .cfg_vf_mse   (cfg_vf_mse),
          .cfg_num_vfs  (cfg_num_vfs),
          .disp_out     (s2_disp[g*DISP_W+:DISP_W]),
          .dest_out     (s2_dest[g*DEST_W+:DEST_W]),
          .func_out     (s2_func[g*FUNC_W+:FUNC_W]),
          .ur           (s2_ur[g]),
          .evt          (s2_evt[g]),
          .evt_code     (s2_evt_code[g*4+:4]),
          .report_out   (s2_report[g]),
          .cpl_hdr      (s2_cpl_hdr[g*128+:128]),
          .cfg_entry    (s2_cfg_entry[g*CFGQ_W+:CFGQ_W])
      );
    end
  endgenerate


  // ==========================================================================
  // Error completions, error events and configuration requests
  // ==========================================================================
  wire              cplq_room;
  wire              cfgq_room;
  wire [FUNC_N-1:0] out_busy;

  spk_rx_router_out #(
      .SEG_N (SEG_N),
      .FUNC_N(FUNC_N),
      .FUNC_W(FUNC_W),
      .CFGQ_W(CFGQ_W)
  ) u_out (
      .clk                (clk),
      .flush              (flush),
      .r1_adv             (r1_adv),
      .r1_sop             (r1_sop),
      .r1_eop             (r1_eop),
      .r1_bad             (r1_bad),
      .r1_hdr             (r1_hdr),
      .r1_cfg_go          (r1_cfg_go),
      .s2_ur              (s2_ur),
      .s2_func            (s2_func),
      .s2_cpl_hdr         (s2_cpl_hdr),
      .s2_evt             (s2_evt),
      .s2_evt_code        (s2_evt_code),
      .s2_cfg_entry       (s2_cfg_entry),
      .cplq_room          (cplq_room),
      .cfgq_room          (cfgq_room),
      .rtr_cpl_tx_valid   (rtr_cpl_tx_valid),
      .rtr_cpl_tx_ready   (rtr_cpl_tx_ready),
      .rtr_cpl_tx_func    (rtr_cpl_tx_func),
      .rtr_cpl_tx_hdr     (rtr_cpl_tx_hdr),
      .rtr_cpl_tx_h4      (rtr_cpl_tx_h4),
      .rtr_cpl_tx_len_dw  (rtr_cpl_tx_len_dw),
      .rtr_evt_valid      (rtr_evt_valid),
      .rtr_evt_func       (rtr_evt_func),
      .rtr_evt_code       (rtr_evt_code),
      .rtr_evt_hdr        (rtr_evt_hdr),
      .cfg_req_valid      (cfg_req_valid),
      .cfg_req_ready      (cfg_req_ready),
      .cfg_req_write      (cfg_req_write),
      .cfg_req_func       (cfg_req_func),
      .cfg_req_reg        (cfg_req_reg),
      .cfg_req_be         (cfg_req_be),
      .cfg_req_data       (cfg_req_data),
      .cfg_req_reqid      (cfg_req_reqid),
      .cfg_req_tag        (cfg_req_tag),
      .cfg_req_attr       (cfg_req_attr),
      .cfg_req_tc         (cfg_req_tc),
      .cfg_req_wf         (cfg_req_wf),
      .cfg_req_bus        (cfg_req_bus),
      .rtr_cfg_credit     (rtr_cfg_credit),
      .rtr_cfg_credit_data(rtr_cfg_credit_data),
      .busy               (out_busy)
  );

  // --------------------------------------------------------------------------
  // Stage 2 register
  // --------------------------------------------------------------------------
  // Requests taken by cfg leave the beat stream, so a beat that carried only
  // such requests is not passed on.
  reg                     out_valid_reg;
  reg  [      DATA_W-1:0] out_data_reg;
  reg  [       SEG_N-1:0] out_sop_reg;
  reg  [       SEG_N-1:0] out_eop_reg;
  reg  [ PTR_W*SEG_N-1:0] out_ptr_reg;
  reg  [ SEG_N*HDR_W-1:0] out_hdr_reg;
  reg  [       SEG_N-1:0] out_bad_reg;
  reg  [SEG_N*DISP_W-1:0] out_disp_reg;
  reg  [SEG_N*DEST_W-1:0] out_dest_reg;
  reg  [SEG_N*FUNC_W-1:0] out_func_reg;
  reg  [ SEG_N*ROW_W-1:0] out_row_reg;
  reg  [       SEG_N-1:0] out_report_reg;
  reg                     open_reg;

  wire                    out_free = !out_valid_reg || rtr_ready;
  wire [       SEG_N-1:0] keep_sop = r1_sop & ~r1_cfg_go;
  wire [       SEG_N-1:0] keep_eop = r1_eop & ~r1_cfg_go;
  wire                    content = open_reg || (|keep_sop);
  reg                     open_next;

  assign r1_adv_ready = r1_valid && cplq_room && cfgq_room;
  assign r1_adv_idle  = r1_adv_ready && !out_valid_reg;
  assign r1_adv       = r1_adv_idle || (r1_adv_ready && rtr_ready);

  always @* begin
    open_next = open_reg;
    for (s = 0; s < SEG_N; s = s + 1) begin
      if (keep_sop[s]) begin
        open_next = 1'b1;
      end
      if (keep_eop[s]) begin
        open_next = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      out_valid_reg <= 1'b0;
      open_reg      <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_reg <= r1_adv && content;
      end
      if (r1_adv) begin
        open_reg <= open_next;
      end
    end
  end

  always @(posedge clk) begin
    if (r1_adv) begin
      out_data_reg   <= r1_data;
      out_sop_reg    <= keep_sop;
      out_eop_reg    <= keep_eop;
      out_ptr_reg    <= r1_ptr;
      out_hdr_reg    <= r1_hdr;
      out_bad_reg    <= r1_bad & ~r1_cfg_go;
      out_disp_reg   <= s2_disp;
      out_dest_reg   <= s2_dest;
      out_func_reg   <= s2_func;
      out_row_reg    <= {SEG_N{cl_row_now}};
      out_report_reg <= s2_report;
    end
  end

  assign rtr_valid   = out_valid_reg;
  assign rtr_data    = out_data_reg;
  assign rtr_sop     = out_sop_reg;
  assign rtr_eop     = out_eop_reg;
  assign rtr_eop_ptr = out_ptr_reg;
  assign rtr_hdr     = out_hdr_reg;
  assign rtr_bad     = out_bad_reg;
  assign rtr_disp    = out_disp_reg;
  assign rtr_dest    = out_dest_reg;
  assign rtr_func    = out_func_reg;
  assign rtr_cpl_row = out_row_reg;
  assign rtr_report  = out_report_reg;

  // --------------------------------------------------------------------------
  // Busy vector
  // --------------------------------------------------------------------------
  reg [FUNC_N-1:0] busy;

  always @* begin
    busy = out_busy;
    for (s = 0; s < SEG_N; s = s + 1) begin
      if (r1_valid && r1_busy_valid[s]) begin
        busy[r1_busy_func[s*FUNC_W+:FUNC_W]] = 1'b1;
      end
      if (out_valid_reg && out_sop_reg[s] && out_dest_reg[s*DEST_W+:DEST_W] != `SPK_DEST_CPL) begin
        busy[out_func_reg[s*FUNC_W+:FUNC_W]] = 1'b1;
      end
    end
  end

  assign rtr_rx_busy = busy;

endmodule
