// ============================================================================
// spk_rx_stream_buf.v : posted and non-posted buffers to the MMIO master
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_buf #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter PH_N   = 32,
    parameter NPH_N  = 16,
    parameter P_ROWS = 160,
    parameter PH_W   = 8,
    parameter NQ_W   = 8
) (
    input wire clk,
    input wire flush,

    // verdicts, two a cycle, and plaintext rows
    input wire                      ph_push,
    input wire [          PH_W-1:0] ph_data,
    input wire                      ph2_push,
    input wire [          PH_W-1:0] ph2_data,
    input wire                      np_push,
    input wire [          NQ_W-1:0] np_data,
    input wire                      np2_push,
    input wire [          NQ_W-1:0] np2_data,
    input wire                      pw_valid,
    input wire [$clog2(P_ROWS)-1:0] pw_row,
    input wire [        DATA_W-1:0] pw_data,
    input wire                      pw2_valid,
    input wire [$clog2(P_ROWS)-1:0] pw2_row,
    input wire [        DATA_W-1:0] pw2_data,

    // headers of the two records of a verdict, in log order
    input wire [127:0] vd_hdr,
    input wire [127:0] vd2_hdr,

    // posted requests to the MMIO master
    output wire              mq_p_valid,
    input  wire              mq_p_ready,
    output wire [FUNC_W-1:0] mq_p_func,
    output wire [      31:0] mq_p_addr,
    output wire [      10:0] mq_p_len_dw,
    output wire [       3:0] mq_p_fbe,
    output wire [       3:0] mq_p_lbe,
    output wire [      15:0] mq_p_reqid,
    output wire [       7:0] mq_p_tag,
    output wire [       2:0] mq_p_attr,
    output wire [       2:0] mq_p_tc,
    output wire [     127:0] mq_p_hdr,
    output wire [DATA_W-1:0] mq_p_data,
    output wire              mq_p_data_valid,
    input  wire              mq_p_data_ready,
    output wire              mq_p_data_last,

    // non-posted requests to the MMIO master
    output wire              mq_np_valid,
    input  wire              mq_np_ready,
    output wire [FUNC_W-1:0] mq_np_func,
    output wire [      31:0] mq_np_addr,
    output wire [      10:0] mq_np_len_dw,
    output wire [       3:0] mq_np_fbe,
    output wire [       3:0] mq_np_lbe,
    output wire [      15:0] mq_np_reqid,
    output wire [       7:0] mq_np_tag,
    output wire [       2:0] mq_np_attr,
    output wire [       2:0] mq_np_tc,
    output wire [     127:0] mq_np_hdr,
    output wire [      15:0] mq_np_seq,

    // head of the posted buffer and the pops, for credits and quiescence
    output wire              ph_empty,
    output wire              ph_skip,
    output wire              ph_pop,
    output wire [FUNC_W-1:0] ph_func,
    output wire [      10:0] ph_len,
    output wire [       7:0] ph_rows,
    output wire              np_pop
);

  localparam PA_W = $clog2(P_ROWS);

  // --------------------------------------------------------------------------
  // Posted buffer
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  wire            ph_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PH_W-1:0] ph_head;

  spk_rx_stream_fifo2 #(
      .WIDTH(PH_W),
      .DEPTH(PH_N)
  ) u_posted_hdr (
      .clk       (clk),
      .rst       (flush),
      .push      (ph_push),
      .push_data (ph_data),
      .push2     (ph2_push),
      .push2_data(ph2_data),
      .pop       (ph_pop),
      .head      (ph_head),
      .empty     (ph_empty),
      .full      (ph_full)
  );

  wire [      31:0] ph_addr = ph_head[1+FUNC_W+:32];
  wire [       3:0] ph_fbe = ph_head[44+FUNC_W+:4];
  wire [       3:0] ph_lbe = ph_head[48+FUNC_W+:4];
  wire [  PA_W-1:0] ph_pstart = ph_head[52+FUNC_W+:PA_W];
  wire [      15:0] ph_reqid = ph_head[60+FUNC_W+PA_W+:16];
  wire [       7:0] ph_tag = ph_head[76+FUNC_W+PA_W+:8];
  wire [       2:0] ph_attr = ph_head[84+FUNC_W+PA_W+:3];
  wire [       2:0] ph_tc = ph_head[87+FUNC_W+PA_W+:3];

  assign ph_skip = ph_head[0];
  assign ph_func = ph_head[1+:FUNC_W];
  assign ph_len  = ph_head[33+FUNC_W+:11];
  assign ph_rows = ph_head[52+FUNC_W+PA_W+:8];

  reg               p_hdr_done_reg;
  reg               p_data_start_reg;
  reg  [       7:0] p_left_reg;
  reg  [  PA_W-1:0] p_rd_row_reg;
  reg               p_dv_reg;
  reg               p_last_reg;
  reg               p_data_done_reg;

  wire              p_live = !ph_empty && !ph_skip;
  wire              p_hdr_fire = mq_p_valid && mq_p_ready;
  wire              p_beat_fire = mq_p_data_valid && mq_p_data_ready;
  wire              p_hdr_ok = p_hdr_done_reg || p_hdr_fire;
  wire              p_data_ok = p_data_done_reg || (p_beat_fire && p_last_reg);
  assign ph_pop = !ph_empty && (ph_skip || (p_hdr_ok && p_data_ok));

  // next row to read: first row of the entry, or the one after the last read
  wire [PA_W-1:0] p_rd_row = p_data_start_reg ? p_rd_row_reg : ph_pstart;
  wire [7:0] p_left = p_data_start_reg ? p_left_reg : ph_rows;
  wire p_rd_en = p_live && !p_data_done_reg && (p_left != 8'd0) && (!p_dv_reg || p_beat_fire);

  always @(posedge clk) begin
    if (flush) begin
      p_hdr_done_reg <= 1'b0;
      p_data_start_reg <= 1'b0;
      p_left_reg <= 8'd0;
      p_rd_row_reg <= {PA_W{1'b0}};
      p_dv_reg <= 1'b0;
      p_last_reg <= 1'b0;
      p_data_done_reg <= 1'b0;
    end else begin
      if (ph_pop) begin
        p_hdr_done_reg   <= 1'b0;
        p_data_start_reg <= 1'b0;
        p_data_done_reg  <= 1'b0;
      end else begin
        if (p_hdr_fire) p_hdr_done_reg <= 1'b1;
        if (p_beat_fire && p_last_reg) p_data_done_reg <= 1'b1;
      end
      if (p_rd_en) begin
        p_data_start_reg <= 1'b1;
        p_left_reg <= p_left - 1'b1;
        p_rd_row_reg <= (p_rd_row == P_ROWS[PA_W-1:0] - 1'b1) ? {PA_W{1'b0}} : p_rd_row + 1'b1;
        p_dv_reg <= 1'b1;
        p_last_reg <= (p_left == 8'd1);
      end else if (p_beat_fire) begin
        p_dv_reg <= 1'b0;
      end
    end
  end

  // Rows alternate between two banks by row parity, so the two rows written
  // in one cycle, which are consecutive, never share a bank. P_ROWS is even.
  localparam BANK_ROWS = P_ROWS / 2;
  localparam BA_W = $clog2(BANK_ROWS);

  wire [DATA_W-1:0] bank_rd_data[0:1];
  reg               rd_bank_reg;

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_posted_bank
      wire first_here = pw_valid && (pw_row[0] == k[0]);
      wire second_here = pw2_valid && (pw2_row[0] == k[0]);
      wire [PA_W-2:0] wr_row = second_here ? pw2_row[PA_W-1:1] : pw_row[PA_W-1:1];
      wire [PA_W-2:0] rd_row = p_rd_row[PA_W-1:1];

      spk_ram_1r1w #(
          .WIDTH(DATA_W),
          .DEPTH(BANK_ROWS)
      ) u_posted_data (
          .clk    (clk),
          .wr_en  (first_here || second_here),
          .wr_addr(wr_row[BA_W-1:0]),
          .wr_data(second_here ? pw2_data : pw_data),
          .rd_en  (p_rd_en && (p_rd_row[0] == k[0])),
          .rd_addr(rd_row[BA_W-1:0]),
          .rd_data(bank_rd_data[k])
      );
    end
  endgenerate

  // the data stays with the bank of the last read, as the RAMs hold theirs
  always @(posedge clk) begin
    if (p_rd_en) rd_bank_reg <= p_rd_row[0];
  end

  assign mq_p_data = bank_rd_data[rd_bank_reg];

  assign mq_p_valid = p_live && !p_hdr_done_reg;
  assign mq_p_func = ph_func;
  assign mq_p_addr = ph_addr;
  assign mq_p_len_dw = ph_len;
  assign mq_p_fbe = ph_fbe;
  assign mq_p_lbe = ph_lbe;
  assign mq_p_reqid = ph_reqid;
  assign mq_p_tag = ph_tag;
  assign mq_p_attr = ph_attr;
  assign mq_p_tc = ph_tc;
  assign mq_p_data_valid = p_dv_reg;
  assign mq_p_data_last = p_last_reg;

  // --------------------------------------------------------------------------
  // Non-posted buffer
  // --------------------------------------------------------------------------
  wire            np_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire            np_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NQ_W-1:0] np_head;

  assign np_pop = mq_np_valid && mq_np_ready;

  spk_rx_stream_fifo2 #(
      .WIDTH(NQ_W),
      .DEPTH(NPH_N)
  ) u_nonposted (
      .clk       (clk),
      .rst       (flush),
      .push      (np_push),
      .push_data (np_data),
      .push2     (np2_push),
      .push2_data(np2_data),
      .pop       (np_pop),
      .head      (np_head),
      .empty     (np_empty),
      .full      (np_full)
  );

  assign mq_np_valid = !np_empty;
  assign mq_np_func = np_head[0+:FUNC_W];
  assign mq_np_addr = np_head[FUNC_W+:32];
  assign mq_np_len_dw = np_head[FUNC_W+32+:11];
  assign mq_np_fbe = np_head[FUNC_W+43+:4];
  assign mq_np_lbe = np_head[FUNC_W+47+:4];
  assign mq_np_reqid = np_head[FUNC_W+51+:16];
  assign mq_np_tag = np_head[FUNC_W+67+:8];
  assign mq_np_attr = np_head[FUNC_W+75+:3];
  assign mq_np_tc = np_head[FUNC_W+78+:3];
  assign mq_np_seq = np_head[FUNC_W+81+:16];

  // --------------------------------------------------------------------------
  // Received headers
  // --------------------------------------------------------------------------
  // A header is written a cycle after its record, from registers, so that
  // the verdict's late push flags drive no 128-bit write. Each array keeps
  // pointers of its own in step with its buffer, and the head takes the
  // waiting header when it is the entry pushed in the cycle before.
  localparam HP_W = $clog2(PH_N);
  localparam HN_W = $clog2(NPH_N);
  localparam integer PH_LAST = PH_N - 1;
  localparam integer NPH_LAST = NPH_N - 1;

  function [HP_W-1:0] ph_next;
    input [HP_W-1:0] ptr;
    begin
      ph_next = (ptr == PH_LAST[HP_W-1:0]) ? {HP_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  function [HN_W-1:0] np_next;
    input [HN_W-1:0] ptr;
    begin
      np_next = (ptr == NPH_LAST[HN_W-1:0]) ? {HN_W{1'b0}} : ptr + 1'b1;
    end
  endfunction

  reg [127:0] hdr_reg;
  reg [127:0] hdr2_reg;

  always @(posedge clk) begin
    hdr_reg  <= vd_hdr;
    hdr2_reg <= vd2_hdr;
  end

  // posted headers
  reg             ph_wait_reg;
  reg             ph2_wait_reg;
  reg  [HP_W-1:0] ph_hdr_wr_reg;
  reg  [HP_W-1:0] ph_hdr_rd_reg;
  reg  [   127:0] ph_hdr_mem_reg [0:PH_N-1];

  wire            ph_wait = ph_wait_reg || ph2_wait_reg;
  wire            ph_wait_two = ph_wait_reg && ph2_wait_reg;
  wire [   127:0] ph_wait_hdr = ph_wait_reg ? hdr_reg : hdr2_reg;
  wire [HP_W-1:0] ph_hdr_wr_second = ph_next(ph_hdr_wr_reg);

  always @(posedge clk) begin
    if (flush) begin
      ph_wait_reg   <= 1'b0;
      ph2_wait_reg  <= 1'b0;
      ph_hdr_wr_reg <= {HP_W{1'b0}};
      ph_hdr_rd_reg <= {HP_W{1'b0}};
    end else begin
      ph_wait_reg  <= ph_push;
      ph2_wait_reg <= ph2_push;
      if (ph_wait_two) ph_hdr_wr_reg <= ph_next(ph_hdr_wr_second);
      else if (ph_wait) ph_hdr_wr_reg <= ph_hdr_wr_second;
      if (ph_pop) ph_hdr_rd_reg <= ph_next(ph_hdr_rd_reg);
    end
  end

  always @(posedge clk) begin
    if (ph_wait) ph_hdr_mem_reg[ph_hdr_wr_reg] <= ph_wait_hdr;
    if (ph_wait_two) ph_hdr_mem_reg[ph_hdr_wr_second] <= hdr2_reg;
  end

  assign mq_p_hdr = (ph_wait && (ph_hdr_rd_reg == ph_hdr_wr_reg)) ? ph_wait_hdr :
      ph_hdr_mem_reg[ph_hdr_rd_reg];

  // non-posted headers
  reg             np_wait_reg;
  reg             np2_wait_reg;
  reg  [HN_W-1:0] np_hdr_wr_reg;
  reg  [HN_W-1:0] np_hdr_rd_reg;
  reg  [   127:0] np_hdr_mem_reg [0:NPH_N-1];

  wire            np_wait = np_wait_reg || np2_wait_reg;
  wire            np_wait_two = np_wait_reg && np2_wait_reg;
  wire [   127:0] np_wait_hdr = np_wait_reg ? hdr_reg : hdr2_reg;
  wire [HN_W-1:0] np_hdr_wr_second = np_next(np_hdr_wr_reg);

  always @(posedge clk) begin
    if (flush) begin
      np_wait_reg   <= 1'b0;
      np2_wait_reg  <= 1'b0;
      np_hdr_wr_reg <= {HN_W{1'b0}};
      np_hdr_rd_reg <= {HN_W{1'b0}};
    end else begin
      np_wait_reg  <= np_push;
      np2_wait_reg <= np2_push;
      if (np_wait_two) np_hdr_wr_reg <= np_next(np_hdr_wr_second);
      else if (np_wait) np_hdr_wr_reg <= np_hdr_wr_second;
      if (np_pop) np_hdr_rd_reg <= np_next(np_hdr_rd_reg);
    end
  end

  always @(posedge clk) begin
    if (np_wait) np_hdr_mem_reg[np_hdr_wr_reg] <= np_wait_hdr;
    if (np_wait_two) np_hdr_mem_reg[np_hdr_wr_second] <= hdr2_reg;
  end

  assign mq_np_hdr = (np_wait && (np_hdr_rd_reg == np_hdr_wr_reg)) ? np_wait_hdr :
      np_hdr_mem_reg[np_hdr_rd_reg];

endmodule
