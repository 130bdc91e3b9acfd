// ============================================================================
// spk_rx_router_out.v : error completions, error events and cfg requests
// ============================================================================
`include "spk_defs.vh"

module spk_rx_router_out #(
    parameter SEG_N  = `SPK_SEG_N,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter CFGQ_W = 1 + FUNC_W + 10 + 4 + 32 + 16 + 8 + 3 + 3 + `SPK_WF_W + 8
) (
    input wire clk,
    input wire flush,

    // stage 2 decisions, taken on r1_adv
    input wire                        r1_adv,
    input wire [           SEG_N-1:0] r1_sop,
    input wire [           SEG_N-1:0] r1_eop,
    input wire [           SEG_N-1:0] r1_bad,
    // Only the raw header of the record is logged
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [SEG_N*`SPK_HDR_W-1:0] r1_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           SEG_N-1:0] r1_cfg_go,
    input wire [           SEG_N-1:0] s2_ur,
    input wire [    SEG_N*FUNC_W-1:0] s2_func,
    input wire [       SEG_N*128-1:0] s2_cpl_hdr,
    input wire [           SEG_N-1:0] s2_evt,
    input wire [         SEG_N*4-1:0] s2_evt_code,
    input wire [    SEG_N*CFGQ_W-1:0] s2_cfg_entry,
    output wire                       cplq_room,
    output wire                       cfgq_room,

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
    output wire                 rtr_cfg_credit,
    output wire                 rtr_cfg_credit_data,

    // functions with a request held here
    output wire [FUNC_N-1:0] busy
);

  localparam HDR_W = `SPK_HDR_W;
  localparam CPLQ_DEPTH = 8;
  localparam CPLQ_W = FUNC_W + 128;
  // The parser's three beat registers and stage 1 hold four requests ahead of
  // this queue in the small build, so four entries let the receive path hold
  // a configuration write for each of its 8 non-posted data credits when
  // writes arrive faster than the configuration space takes them
  // (specification section 12.4). The depth is a power of two, because the
  // queue's pointers wrap.
  localparam CFGQ_DEPTH = 4;

  integer s;
  genvar  g;

  // --------------------------------------------------------------------------
  // Error completions at the request's last beat
  // --------------------------------------------------------------------------
  // The completion is queued only when the request ends well framed, so a
  // request found malformed at its end gets none.
  reg                        pend_valid_reg;
  reg     [      CPLQ_W-1:0] pend_entry_reg;
  reg                        pend_valid;
  reg     [      CPLQ_W-1:0] pend_entry;
  reg     [       SEG_N-1:0] cplq_push;
  reg     [SEG_N*CPLQ_W-1:0] cplq_push_data;
  integer                    pushes;

  always @* begin
    pend_valid     = pend_valid_reg;
    pend_entry     = pend_entry_reg;
    cplq_push      = {SEG_N{1'b0}};
    cplq_push_data = {SEG_N * CPLQ_W{1'b0}};
    pushes         = 0;
    for (s = 0; s < SEG_N; s = s + 1) begin
      if (r1_sop[s]) begin
        pend_valid = s2_ur[s];
        pend_entry = {s2_func[s*FUNC_W+:FUNC_W], s2_cpl_hdr[s*128+:128]};
      end
      if (r1_eop[s]) begin
        if (pend_valid && !r1_bad[s]) begin
          cplq_push[pushes] = 1'b1;
          cplq_push_data[pushes*CPLQ_W+:CPLQ_W] = pend_entry;
          pushes = pushes + 1;
        end
        pend_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      pend_valid_reg <= 1'b0;
    end else if (r1_adv) begin
      pend_valid_reg <= pend_valid;
    end
  end

  always @(posedge clk) begin
    if (r1_adv) begin
      pend_entry_reg <= pend_entry;
    end
  end

  // The queue is written a cycle after the decision, which takes its write
  // enables off the disposition path. Its room counts these writes.
  reg [       SEG_N-1:0] cplq_hold_reg;
  reg [SEG_N*CPLQ_W-1:0] cplq_hold_data_reg;

  always @(posedge clk) begin
    if (flush) begin
      cplq_hold_reg <= {SEG_N{1'b0}};
    end else begin
      cplq_hold_reg <= cplq_push & {SEG_N{r1_adv}};
    end
  end

  always @(posedge clk) begin
    cplq_hold_data_reg <= cplq_push_data;
  end

  wire [           CPLQ_W-1:0] cplq_head;
  wire [       CPLQ_DEPTH-1:0] cplq_entry_valid;
  wire [CPLQ_DEPTH*CPLQ_W-1:0] cplq_entry_data;

  spk_rx_router_queue #(
      .WIDTH (CPLQ_W),
      .DEPTH (CPLQ_DEPTH),
      .WR_N  (SEG_N),
      .HOLD_N(SEG_N)
  ) u_cplq (
      .clk        (clk),
      .rst        (flush),
      .push_valid (cplq_hold_reg),
      .push_data  (cplq_hold_data_reg),
      .room       (cplq_room),
      .m_valid    (rtr_cpl_tx_valid),
      .m_ready    (rtr_cpl_tx_ready),
      .m_data     (cplq_head),
      .entry_valid(cplq_entry_valid),
      .entry_data (cplq_entry_data)
  );

  assign rtr_cpl_tx_func   = cplq_head[CPLQ_W-1-:FUNC_W];
  assign rtr_cpl_tx_hdr    = cplq_head[127:0];
  assign rtr_cpl_tx_h4     = 1'b0;
  assign rtr_cpl_tx_len_dw = 11'd0;

  // --------------------------------------------------------------------------
  // Error events at the TLP's last beat
  // --------------------------------------------------------------------------
  // Like the error completion, an event waits for the end of its TLP and is
  // dropped when the TLP ends malformed, which the parser logs instead. It
  // leaves on the lane of the segment where the TLP ends.
  localparam EVQ_W = 4 + FUNC_W + 128;

  // Header log order puts byte 0 in bits [31:24] of DW 0. DW 3 of a 3 DW
  // header (Fmt bit 0 clear) is not part of the header and logs as zero.
  function automatic [127:0] log_order(input [127:0] raw);
    integer d;
    integer k;
    begin
      for (d = 0; d < 4; d = d + 1) begin
        for (k = 0; k < 4; k = k + 1) begin
          log_order[d*32+(3-k)*8+:8] = raw[(4*d+k)*8+:8];
        end
      end
      if (!raw[5]) log_order[127:96] = 32'd0;
    end
  endfunction

  reg                    evp_valid_reg;
  reg  [      EVQ_W-1:0] evp_entry_reg;
  reg                    evp_valid;
  reg  [      EVQ_W-1:0] evp_entry;
  reg  [      SEG_N-1:0] lane_valid;
  reg  [SEG_N*EVQ_W-1:0] lane_entry;
  reg  [      SEG_N-1:0] lane_valid_reg;
  reg  [SEG_N*EVQ_W-1:0] lane_entry_reg;
  wire [SEG_N*EVQ_W-1:0] evt_entry;

  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_evt
      wire [127:0] seg_raw = r1_hdr[g*HDR_W+254+:128];
      assign evt_entry[g*EVQ_W+:EVQ_W] = {
        s2_evt_code[g*4+:4], s2_func[g*FUNC_W+:FUNC_W], log_order(seg_raw)
      };
    end
  endgenerate

  always @* begin
    evp_valid  = evp_valid_reg;
    evp_entry  = evp_entry_reg;
    lane_valid = {SEG_N{1'b0}};
    lane_entry = {SEG_N * EVQ_W{1'b0}};
    for (s = 0; s < SEG_N; s = s + 1) begin
      if (r1_sop[s]) begin
        evp_valid = s2_evt[s];
        evp_entry = evt_entry[s*EVQ_W+:EVQ_W];
      end
      if (r1_eop[s]) begin
        lane_valid[s] = evp_valid && !r1_bad[s];
        lane_entry[s*EVQ_W+:EVQ_W] = evp_entry;
        evp_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      evp_valid_reg  <= 1'b0;
      lane_valid_reg <= {SEG_N{1'b0}};
    end else begin
      if (r1_adv) begin
        evp_valid_reg <= evp_valid;
      end
      lane_valid_reg <= lane_valid & {SEG_N{r1_adv}};
    end
  end

  always @(posedge clk) begin
    if (r1_adv) begin
      evp_entry_reg  <= evp_entry;
      lane_entry_reg <= lane_entry;
    end
  end

  generate
    for (g = 0; g < SEG_N; g = g + 1) begin : g_lane
      assign {rtr_evt_code[g*4+:4], rtr_evt_func[g*FUNC_W+:FUNC_W], rtr_evt_hdr[g*128+:128]} =
          lane_entry_reg[g*EVQ_W+:EVQ_W];
    end
  endgenerate

  assign rtr_evt_valid = lane_valid_reg;

  // --------------------------------------------------------------------------
  // Configuration requests
  // --------------------------------------------------------------------------
  reg  [CFGQ_W-1:0] cfgq_entry;
  wire              cfgq_push = |r1_cfg_go;

  always @* begin
    cfgq_entry = {CFGQ_W{1'b0}};
    for (s = 0; s < SEG_N; s = s + 1) begin
      cfgq_entry = cfgq_entry | (s2_cfg_entry[s*CFGQ_W+:CFGQ_W] & {CFGQ_W{r1_cfg_go[s]}});
    end
  end

  wire [           CFGQ_W-1:0] cfgq_head;
  wire [       CFGQ_DEPTH-1:0] cfgq_entry_valid;
  wire [CFGQ_DEPTH*CFGQ_W-1:0] cfgq_entry_data;

  spk_rx_router_queue #(
      .WIDTH(CFGQ_W),
      .DEPTH(CFGQ_DEPTH),
      .WR_N (1)
  ) u_cfgq (
      .clk        (clk),
      .rst        (flush),
      .push_valid (cfgq_push && r1_adv),
      .push_data  (cfgq_entry),
      .room       (cfgq_room),
      .m_valid    (cfg_req_valid),
      .m_ready    (cfg_req_ready),
      .m_data     (cfgq_head),
      .entry_valid(cfgq_entry_valid),
      .entry_data (cfgq_entry_data)
  );

  assign {cfg_req_write, cfg_req_func, cfg_req_reg, cfg_req_be, cfg_req_data, cfg_req_reqid,
          cfg_req_tag, cfg_req_attr, cfg_req_tc, cfg_req_wf, cfg_req_bus} = cfgq_head;

  // One NP header credit, and one NP data credit for a write, are returned
  // as cfg takes the request, because it never reaches the stream engine.
  reg credit_reg;
  reg credit_data_reg;

  always @(posedge clk) begin
    if (flush) begin
      credit_reg      <= 1'b0;
      credit_data_reg <= 1'b0;
    end else begin
      credit_reg      <= cfg_req_valid && cfg_req_ready;
      credit_data_reg <= cfg_req_valid && cfg_req_ready && cfg_req_write;
    end
  end

  assign rtr_cfg_credit      = credit_reg;
  assign rtr_cfg_credit_data = credit_data_reg;


  // --------------------------------------------------------------------------
  // Busy vector
  // --------------------------------------------------------------------------
  reg     [FUNC_N-1:0] busy_now;
  integer              e;

  always @* begin
    busy_now = {FUNC_N{1'b0}};
    if (pend_valid_reg) begin
      busy_now[pend_entry_reg[CPLQ_W-1-:FUNC_W]] = 1'b1;
    end
    for (s = 0; s < SEG_N; s = s + 1) begin
      if (cplq_hold_reg[s]) begin
        busy_now[cplq_hold_data_reg[s*CPLQ_W+CPLQ_W-1-:FUNC_W]] = 1'b1;
      end
    end
    for (e = 0; e < CPLQ_DEPTH; e = e + 1) begin
      if (cplq_entry_valid[e]) begin
        busy_now[cplq_entry_data[e*CPLQ_W+128+:FUNC_W]] = 1'b1;
      end
    end
    // The top bit of a request entry marks a write
    for (e = 0; e < CFGQ_DEPTH; e = e + 1) begin
      if (cfgq_entry_valid[e] && cfgq_entry_data[e*CFGQ_W+CFGQ_W-1]) begin
        busy_now[cfgq_entry_data[e*CFGQ_W+CFGQ_W-1-1-:FUNC_W]] = 1'b1;
      end
    end
  end

  assign busy = busy_now;

endmodule
