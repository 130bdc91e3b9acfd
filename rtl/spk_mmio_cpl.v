// ============================================================================
// spk_mmio_cpl.v : MMIO read data into completions
// ============================================================================
`include "spk_defs.vh"

module spk_mmio_cpl #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter CQ_N   = 4
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // function state
    input wire [FUNC_N-1:0] if_fence,
    input wire [       7:0] cfg_bus,

    // AXI4 read data
    input  wire [63:0] m_mmio_rdata,
    input  wire [ 1:0] m_mmio_rresp,
    input  wire        m_mmio_rvalid,
    output wire        m_mmio_rready,
    input  wire        m_mmio_arvalid,

    // head of the read queue
    input  wire              rq_empty,
    input  wire [FUNC_W-1:0] r_func,
    input  wire [      31:0] r_addr,
    input  wire [      10:0] r_len,
    input  wire [       1:0] r_fb,
    input  wire [      12:0] r_bytes,
    input  wire [      15:0] r_reqid,
    input  wire [       7:0] r_tag,
    input  wire [       2:0] r_attr,
    input  wire [       2:0] r_tc,
    input  wire [      12:0] r_bytes_from_dw,
    input  wire [       9:0] r_beats,
    input  wire              r_cut,
    input  wire              r_stale,
    output wire              rq_pop,

    // completion slots
    input  wire slot_ok,
    output wire cq_pop,
    output wire slot_unused,
    output wire skip_slot,
    output wire r_skip,

    // read errors
    output wire       rd_evt,
    output wire [2:0] rd_status,

    // read completions
    output wire              mmio_cpl_tx_valid,
    input  wire              mmio_cpl_tx_ready,
    output wire [FUNC_W-1:0] mmio_cpl_tx_func,
    output wire [     127:0] mmio_cpl_tx_hdr,
    output wire              mmio_cpl_tx_h4,
    output wire [      10:0] mmio_cpl_tx_len_dw,
    output wire [DATA_W-1:0] mmio_cpl_tx_data,
    output wire              mmio_cpl_tx_data_valid,
    input  wire              mmio_cpl_tx_data_ready,
    output wire              mmio_cpl_tx_data_last,

    output wire [FUNC_N-1:0] cpl_busy
);

  localparam DW_N = DATA_W / 32;
  localparam LDW_CALC = $clog2(DW_N);
  localparam CQ_W = FUNC_W + 11 + 128 + 512;

  wire flush = rst || link_reset;

  // --------------------------------------------------------------------------
  // R beats into completions
  // --------------------------------------------------------------------------
  reg [9:0] r_idx_reg;
  reg r_err_reg;
  reg r_used_reg;
  reg [511:0] asm_reg;
  reg [4:0] asm_n_reg;
  reg asm_full_reg;
  reg [10:0] asm_len_reg;
  reg [10:0] asm_start_reg;
  reg [FUNC_W-1:0] asm_func_reg;
  reg [127:0] asm_hdr_reg;

  // R is always accepted. A beat of a burst left on AXI by a link reset, or
  // with no read outstanding, is dropped.
  wire r_hs = m_mmio_rvalid && m_mmio_rready;
  wire r_fire = r_hs && !link_reset && !r_stale && !rq_empty;
  assign m_mmio_rready = !rst;

  // A cut request whose issued beats have all arrived closes without a beat,
  // in a completion slot of its own unless its error completion already left.
  assign r_skip = !rq_empty && !link_reset && r_cut && (r_idx_reg == r_beats);
  wire skip_go = r_skip && (r_err_reg || (slot_ok && !m_mmio_arvalid));
  assign skip_slot = skip_go && !r_err_reg;
  wire r_step = r_fire || skip_go;
  wire r_last_beat = skip_go || (r_idx_reg == r_beats - 10'd1);
  assign rq_pop = r_step && r_last_beat;

  wire [10:0] r_a = {10'd0, r_addr[2]};
  wire [11:0] r_s0 = {1'b0, r_idx_reg, 1'b0};
  wire [10:0] r_j0 = r_s0[10:0] - r_a;
  // The DW lane tests compare the beat index against the length plus the
  // start offset, so no subtraction sits in front of the assembly enables.
  wire [11:0] r_len_end = {1'b0, r_len} + {1'b0, r_a};
  wire r_dw0 = (r_idx_reg != 10'd0 || !r_addr[2]) && (r_s0 < r_len_end);
  wire r_dw1 = {1'b0, r_idx_reg, 1'b1} < r_len_end;
  wire [2:0] r_next_off = r_addr[5:3] + r_idx_reg[2:0] + 3'd1;
  wire r_chunk_end = (r_next_off == 3'd0) || r_last_beat;
  wire r_bad = (skip_go || m_mmio_rresp[1] || if_fence[r_func]) && !r_err_reg;

  // completion fields for the chunk closing now
  wire [10:0] c_start = asm_n_reg == 5'd0 ? (r_dw0 ? r_j0 : r_j0 + 11'd1) :
      asm_start_reg;
  wire [4:0] c_n = asm_n_reg + {4'd0, r_dw0} + {4'd0, r_dw1};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] c_addr = r_addr + {19'd0, c_start, 2'b00};
  wire [12:0] c_bc = (c_start == 11'd0) ? r_bytes : r_bytes_from_dw - {c_start, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] c_laddr = (c_start == 11'd0) ? {r_addr[6:2], r_fb} : c_addr[6:0];
  wire [2:0] c_status = (m_mmio_rresp[1] && !skip_go) ?
      (m_mmio_rresp[0] ? `SPK_CPL_UR : `SPK_CPL_CA) : `SPK_CPL_CA;
  wire [10:0] c_len = r_bad ? 11'd0 : {6'd0, c_n};

  wire [127:0] c_hdr = {
    32'd0,
    1'b0,
    c_laddr,
    r_tag,
    r_reqid[7:0],
    r_reqid[15:8],
    c_bc[7:0],
    (r_bad ? c_status : `SPK_CPL_SC),
    1'b0,
    c_bc[11:8],
    {{(8 - FUNC_W) {1'b0}}, r_func},
    cfg_bus,
    c_len[7:0],
    2'b00,
    r_attr[1:0],
    2'b00,
    c_len[9:8],
    1'b0,
    r_tc,
    1'b0,
    r_attr[2],
    2'b00,
    (r_bad ? 8'h0A : 8'h4A)
  };

  // The bursts of a request after its error make no completion and free
  // their slots at their last beat.
  wire r_close = r_step && !r_err_reg && (r_bad || r_chunk_end);
  assign slot_unused = r_fire && r_chunk_end && r_err_reg && !r_used_reg;
  assign rd_evt = r_close && r_bad;
  assign rd_status = c_status;

  always @(posedge clk) begin
    if (flush) begin
      r_idx_reg <= 10'd0;
      r_err_reg <= 1'b0;
      r_used_reg <= 1'b0;
      asm_n_reg <= 5'd0;
      asm_full_reg <= 1'b0;
    end else begin
      asm_full_reg <= r_close;
      if (r_step) begin
        r_idx_reg <= r_last_beat ? 10'd0 : r_idx_reg + 1'b1;
        if (r_last_beat) r_err_reg <= 1'b0;
        else if (r_bad) r_err_reg <= 1'b1;
        r_used_reg <= !r_chunk_end && (r_used_reg || r_close);
        if (r_close) begin
          asm_n_reg <= 5'd0;
        end else if (!r_err_reg) begin
          asm_n_reg <= c_n;
        end
      end
    end
  end

  integer d;
  always @(posedge clk) begin
    if (r_step && !r_err_reg) begin
      if (asm_n_reg == 5'd0) asm_start_reg <= c_start;
      for (d = 0; d < 16; d = d + 1) begin
        if (r_dw0 && d[4:0] == asm_n_reg) asm_reg[32*d+:32] <= m_mmio_rdata[31:0];
        if (r_dw1 && d[4:0] == asm_n_reg + {4'd0, r_dw0}) asm_reg[32*d+:32] <= m_mmio_rdata[63:32];
      end
      asm_hdr_reg  <= c_hdr;
      asm_len_reg  <= c_len;
      asm_func_reg <= r_func;
    end
  end

  // --------------------------------------------------------------------------
  // Completion queue and output
  // --------------------------------------------------------------------------
  wire out_free;
  wire cq_valid;
  wire [CQ_W-1:0] cq_head;
  wire [CQ_N-1:0] cq_entry_valid;
  wire [CQ_N*CQ_W-1:0] cq_entry_data;
  // the reserved slots keep the queue from filling
  /* verilator lint_off UNUSEDSIGNAL */
  wire cq_room;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_router_queue #(
      .WIDTH(CQ_W),
      .DEPTH(CQ_N),
      .WR_N (1)
  ) u_cpl_queue (
      .clk        (clk),
      .rst        (flush),
      .push_valid (asm_full_reg),
      .push_data  ({asm_func_reg, asm_len_reg, asm_hdr_reg, asm_reg}),
      .room       (cq_room),
      .m_valid    (cq_valid),
      .m_ready    (out_free),
      .m_data     (cq_head),
      .entry_valid(cq_entry_valid),
      .entry_data (cq_entry_data)
  );

  assign cq_pop = cq_valid && out_free;
  wire [FUNC_W-1:0] cq_func = cq_head[CQ_W-1-:FUNC_W];
  wire [10:0] cq_len = cq_head[640+:11];

  reg out_hdr_reg;
  reg [2:0] out_left_reg;
  reg [1:0] out_idx_reg;
  reg [127:0] out_hdr_data_reg;
  reg [10:0] out_len_reg;
  reg [FUNC_W-1:0] out_func_reg;
  reg [511:0] out_data_reg;

  wire out_hdr_fire = mmio_cpl_tx_valid && mmio_cpl_tx_ready;
  wire out_data_fire = mmio_cpl_tx_data_valid && mmio_cpl_tx_data_ready;
  assign out_free = (!out_hdr_reg || out_hdr_fire) &&
      (out_left_reg == 3'd0 || (out_left_reg == 3'd1 && out_data_fire));
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] cq_beats = cq_len + DW_N[10:0] - 11'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (flush) begin
      out_hdr_reg  <= 1'b0;
      out_left_reg <= 3'd0;
      out_idx_reg  <= 2'd0;
    end else if (cq_pop) begin
      out_hdr_reg  <= 1'b1;
      out_left_reg <= cq_beats[LDW_CALC+2:LDW_CALC];
      out_idx_reg  <= 2'd0;
    end else begin
      if (out_hdr_fire) out_hdr_reg <= 1'b0;
      if (out_data_fire) begin
        out_left_reg <= out_left_reg - 1'b1;
        out_idx_reg  <= out_idx_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (cq_pop) begin
      out_hdr_data_reg <= cq_head[512+:128];
      out_len_reg <= cq_len;
      out_func_reg <= cq_func;
      out_data_reg <= cq_head[511:0];
    end
  end

  assign mmio_cpl_tx_valid = out_hdr_reg;
  assign mmio_cpl_tx_func = out_func_reg;
  assign mmio_cpl_tx_hdr = out_hdr_data_reg;
  assign mmio_cpl_tx_h4 = 1'b0;
  assign mmio_cpl_tx_len_dw = out_len_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [511:0] out_data_shifted = out_data_reg >> (DATA_W * out_idx_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  assign mmio_cpl_tx_data = out_data_shifted[DATA_W-1:0];
  assign mmio_cpl_tx_data_valid = out_left_reg != 3'd0;
  assign mmio_cpl_tx_data_last = out_left_reg == 3'd1;

  // --------------------------------------------------------------------------
  // Functions with completions in flight
  // --------------------------------------------------------------------------
  reg [FUNC_N-1:0] cq_busy;
  integer e;

  always @* begin
    cq_busy = {FUNC_N{1'b0}};
    for (e = 0; e < CQ_N; e = e + 1) begin
      if (cq_entry_valid[e]) cq_busy[cq_entry_data[e*CQ_W+CQ_W-1-:FUNC_W]] = 1'b1;
    end
  end

  genvar b;
  generate
    for (b = 0; b < FUNC_N; b = b + 1) begin : g_busy
      assign cpl_busy[b] = cq_busy[b] ||
          (asm_full_reg && asm_func_reg == b[FUNC_W-1:0]) ||
          ((out_hdr_reg || out_left_reg != 3'd0) && out_func_reg == b[FUNC_W-1:0]);
    end
  endgenerate

endmodule
