// ============================================================================
// spk_msix_err_post.v : interrupt writes and error messages to the posted queue
// ============================================================================
`include "spk_defs.vh"

module spk_msix_err_post #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter POST_N = 4,
    parameter POST_W = 3
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // interrupt writes, room reserved by the table
    input wire              irq_push_valid,
    input wire [FUNC_W-1:0] irq_push_func,
    input wire [      63:2] irq_push_addr,
    input wire [      31:0] irq_push_data,
    input wire              irq_issue,
    input wire              post_room,

    // error messages
    input  wire msg_valid,
    output wire msg_ready,
    input  wire msg_fatal,

    // FIFO fill
    output wire [POST_W-1:0] post_count,

    // posted queue
    output wire              mx_p_tx_valid,
    input  wire              mx_p_tx_ready,
    output wire [FUNC_W-1:0] mx_p_tx_func,
    output wire [     127:0] mx_p_tx_hdr,
    output wire              mx_p_tx_h4,
    output wire [      10:0] mx_p_tx_len_dw,
    output wire [DATA_W-1:0] mx_p_tx_data,
    output wire              mx_p_tx_data_valid,
    input  wire              mx_p_tx_data_ready,
    output wire              mx_p_tx_data_last,

    input wire [7:0] cfg_bus,

    // quiescence
    output wire [FUNC_N-1:0] post_busy
);

  localparam ENT_W = 2 + FUNC_W + 62 + 32;
  localparam PTR_W = $clog2(POST_N);
  localparam DATA_N = 4;
  localparam [2:0] DATA_FULL = DATA_N;
  localparam [7:0] MSG_NONFATAL = 8'h31;
  localparam [7:0] MSG_FATAL = 8'h33;
  localparam [7:0] MSG_TO_ROOT = 8'h30;

  integer i;

  // --------------------------------------------------------------------------
  // Entry FIFO
  // --------------------------------------------------------------------------
  // A message is taken only in a cycle with no interrupt issue and no
  // interrupt push, and issues count against the room until they land here,
  // so the FIFO never overflows.
  reg [ENT_W-1:0] fifo_reg[0:POST_N-1];
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [POST_W-1:0] count_reg;
  wire msg_push = msg_valid && post_room && !irq_issue && !irq_push_valid;
  wire push = irq_push_valid || msg_push;
  wire [ENT_W-1:0] push_entry = irq_push_valid ?
      {1'b0, 1'b0, irq_push_func, irq_push_addr, irq_push_data} :
      {1'b1, msg_fatal, {FUNC_W{1'b0}}, 62'd0, 32'd0};
  wire pop;

  assign msg_ready  = msg_push;
  assign post_count = count_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      wr_ptr_reg <= {PTR_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      count_reg  <= {POST_W{1'b0}};
    end else begin
      if (push) wr_ptr_reg <= wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= rd_ptr_reg + 1'b1;
      count_reg <= count_reg + {{(POST_W - 1) {1'b0}}, push} - {{(POST_W - 1) {1'b0}}, pop};
    end
    if (push) fifo_reg[wr_ptr_reg] <= push_entry;
  end

  // --------------------------------------------------------------------------
  // Header build
  // --------------------------------------------------------------------------
  wire [ENT_W-1:0] head = fifo_reg[rd_ptr_reg];
  wire head_msg = head[ENT_W-1];
  wire head_fatal = head[ENT_W-2];
  wire [FUNC_W-1:0] head_func = head[94+:FUNC_W];
  wire [63:2] head_addr = head[93:32];
  wire [31:0] head_data = head[31:0];
  wire head_h4 = head_addr[63:32] != 32'd0;

  wire [7:0] mwr_type = {head_h4 ? `SPK_FMT_4DW_DATA : `SPK_FMT_3DW_DATA, `SPK_TYPE_MEM};
  wire [31:0] addr_hi = {head_addr[39:32], head_addr[47:40], head_addr[55:48], head_addr[63:56]};
  wire [31:0] addr_lo = {
    head_addr[7:2], 2'b00, head_addr[15:8], head_addr[23:16], head_addr[31:24]
  };
  wire [31:0] mwr_dw0 = {8'd1, 8'd0, 8'd0, mwr_type};
  wire [31:0] mwr_dw1 = {8'h0F, 8'd0, {(8 - FUNC_W) {1'b0}}, head_func, cfg_bus};
  wire [127:0] mwr_hdr = head_h4 ? {addr_lo, addr_hi, mwr_dw1, mwr_dw0} :
      {32'd0, addr_lo, mwr_dw1, mwr_dw0};
  wire [31:0] msg_dw0 = {8'd0, 8'd0, 8'd0, MSG_TO_ROOT};
  wire [31:0] msg_dw1 = {head_fatal ? MSG_FATAL : MSG_NONFATAL, 8'd0, 8'd0, cfg_bus};
  wire [127:0] msg_hdr = {32'd0, 32'd0, msg_dw1, msg_dw0};

  // --------------------------------------------------------------------------
  // Output header and payload
  // --------------------------------------------------------------------------
  reg out_valid_reg;
  reg [FUNC_W-1:0] out_func_reg;
  reg [127:0] out_hdr_reg;
  reg out_h4_reg;
  reg out_msg_reg;
  reg [31:0] data_reg[0:DATA_N-1];
  reg [1:0] data_wr_reg;
  reg [1:0] data_rd_reg;
  reg [2:0] data_count_reg;
  wire out_free = !out_valid_reg || mx_p_tx_ready;
  wire data_room = data_count_reg != DATA_FULL;
  wire data_pop = data_count_reg != 3'd0 && mx_p_tx_data_ready;
  wire data_push;

  assign pop       = count_reg != {POST_W{1'b0}} && out_free && (head_msg || data_room);
  assign data_push = pop && !head_msg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      out_valid_reg  <= 1'b0;
      data_wr_reg    <= 2'd0;
      data_rd_reg    <= 2'd0;
      data_count_reg <= 3'd0;
    end else begin
      if (pop) out_valid_reg <= 1'b1;
      else if (mx_p_tx_ready) out_valid_reg <= 1'b0;
      if (data_push) data_wr_reg <= data_wr_reg + 2'd1;
      if (data_pop) data_rd_reg <= data_rd_reg + 2'd1;
      data_count_reg <= data_count_reg + {2'd0, data_push} - {2'd0, data_pop};
    end
    if (pop) begin
      out_func_reg <= head_msg ? {FUNC_W{1'b0}} : head_func;
      out_hdr_reg  <= head_msg ? msg_hdr : mwr_hdr;
      out_h4_reg   <= head_msg || head_h4;
      out_msg_reg  <= head_msg;
    end
    if (data_push) data_reg[data_wr_reg] <= head_data;
  end

  assign mx_p_tx_valid      = out_valid_reg;
  assign mx_p_tx_func       = out_func_reg;
  assign mx_p_tx_hdr        = out_hdr_reg;
  assign mx_p_tx_h4         = out_h4_reg;
  assign mx_p_tx_len_dw     = {10'd0, !out_msg_reg};
  assign mx_p_tx_data       = {{(DATA_W - 32) {1'b0}}, data_reg[data_rd_reg]};
  assign mx_p_tx_data_valid = data_count_reg != 3'd0;
  assign mx_p_tx_data_last  = data_count_reg != 3'd0;

  // --------------------------------------------------------------------------
  // Quiescence
  // --------------------------------------------------------------------------
  reg [FUNC_N-1:0] busy;
  reg [ PTR_W-1:0] slot;

  always @* begin
    busy = {FUNC_N{1'b0}};
    for (i = 0; i < POST_N; i = i + 1) begin
      slot = rd_ptr_reg + i[PTR_W-1:0];
      if (i < count_reg && !fifo_reg[slot][ENT_W-1]) busy[fifo_reg[slot][94+:FUNC_W]] = 1'b1;
    end
    if (out_valid_reg && !out_msg_reg) busy[out_func_reg] = 1'b1;
  end

  assign post_busy = busy;

endmodule
