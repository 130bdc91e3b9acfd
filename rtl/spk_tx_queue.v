// ============================================================================
// spk_tx_queue.v : transmit queue with banked payload rows
// ============================================================================
module spk_tx_queue #(
    parameter DATA_W    = 512,
    parameter FUNC_N    = 64,
    parameter FUNC_W    = 6,
    parameter STREAM_W  = 4,
    parameter SRC_N     = 1,
    parameter HDR_DEPTH = 16,
    parameter ROWS      = 64,
    parameter SEQ_W     = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    // binding recorded at enqueue
    input  wire [         FUNC_N-1:0] if_bound,
    input  wire [FUNC_N*STREAM_W-1:0] if_stream,
    input  wire [          SEQ_W-1:0] seq,
    // sources
    input  wire [          SRC_N-1:0] s_valid,
    output wire [          SRC_N-1:0] s_ready,
    input  wire [   SRC_N*FUNC_W-1:0] s_func,
    input  wire [      SRC_N*128-1:0] s_hdr,
    input  wire [          SRC_N-1:0] s_h4,
    input  wire [          SRC_N-1:0] s_cfg,
    input  wire [       SRC_N*11-1:0] s_len_dw,
    input  wire [   SRC_N*DATA_W-1:0] s_data,
    input  wire [          SRC_N-1:0] s_data_valid,
    output wire [          SRC_N-1:0] s_data_ready,
    // Rows are counted from the length, and the last flag is checked by the
    // bound checker only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          SRC_N-1:0] s_data_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // enqueue events
    output wire                       acc_valid,
    output wire [         FUNC_W-1:0] acc_func,
    output wire                       acc_cfg,
    output wire                       push_valid,
    // head entry
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [         FUNC_W-1:0] m_func,
    output wire [              127:0] m_hdr,
    output wire                       m_h4,
    output wire [                6:0] m_len,
    output wire                       m_bound,
    output wire [       STREAM_W-1:0] m_stream,
    output wire                       m_cfg,
    output wire [          SEQ_W-1:0] m_seq,
    // row commands, in entry order
    input  wire                       cmd_valid,
    output wire                       cmd_ready,
    input  wire                       cmd_skip,
    input  wire [                3:0] cmd_rows,
    // payload rows
    output wire                       row_valid,
    input  wire                       row_ready,
    output wire [         DATA_W-1:0] row_data
);

  localparam NDW = DATA_W / 32;
  localparam LOG_NDW = $clog2(NDW);
  localparam [7:0] NDW_LESS = NDW[7:0] - 8'd1;
  localparam REC_W = FUNC_W + 138 + STREAM_W;
  localparam ENT_W = REC_W + SEQ_W;
  localparam HDR_AW = $clog2(HDR_DEPTH);
  localparam ROW_AW = $clog2(ROWS);
  localparam SRC_W = (SRC_N > 1) ? $clog2(SRC_N) : 1;
  localparam SRC_SLOTS = 1 << SRC_W;
  localparam ROWBUF_DEPTH = 4;
  localparam CMD_DEPTH = 8;

  integer             i;

  // --------------------------------------------------------------------------
  // Source ports padded to a power of two
  // --------------------------------------------------------------------------
  // Every source index then selects a defined entry, so simulation and the
  // netlist agree for any pointer value.
  wire [       SRC_SLOTS-1:0] src_valid;
  wire [SRC_SLOTS*FUNC_W-1:0] src_func;
  wire [   SRC_SLOTS*128-1:0] src_hdr;
  wire [       SRC_SLOTS-1:0] src_h4;
  wire [       SRC_SLOTS-1:0] src_cfg;
  wire [    SRC_SLOTS*11-1:0] src_len_dw;
  wire [SRC_SLOTS*DATA_W-1:0] src_data;
  wire [       SRC_SLOTS-1:0] src_data_valid;

  genvar g;
  generate
    for (g = 0; g < SRC_SLOTS; g = g + 1) begin : g_src_pad
      if (g < SRC_N) begin : g_port
        assign src_valid[g]                = s_valid[g];
        assign src_func[g*FUNC_W+:FUNC_W]  = s_func[g*FUNC_W+:FUNC_W];
        assign src_hdr[g*128+:128]         = s_hdr[g*128+:128];
        assign src_h4[g]                   = s_h4[g];
        assign src_cfg[g]                  = s_cfg[g];
        assign src_len_dw[g*11+:11]        = s_len_dw[g*11+:11];
        assign src_data[g*DATA_W+:DATA_W]  = s_data[g*DATA_W+:DATA_W];
        assign src_data_valid[g]           = s_data_valid[g];
      end else begin : g_none
        assign src_valid[g]                = 1'b0;
        assign src_func[g*FUNC_W+:FUNC_W]  = {FUNC_W{1'b0}};
        assign src_hdr[g*128+:128]         = 128'd0;
        assign src_h4[g]                   = 1'b0;
        assign src_cfg[g]                  = 1'b0;
        assign src_len_dw[g*11+:11]        = 11'd0;
        assign src_data[g*DATA_W+:DATA_W]  = {DATA_W{1'b0}};
        assign src_data_valid[g]           = 1'b0;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Source select
  // --------------------------------------------------------------------------
  reg     [SRC_W-1:0] rr_reg;
  reg     [SRC_W-1:0] pick;
  reg                 pick_found;
  reg     [  SRC_W:0] index;

  always @* begin
    pick       = {SRC_W{1'b0}};
    pick_found = 1'b0;
    for (i = SRC_N - 1; i >= 0; i = i - 1) begin
      index = {1'b0, rr_reg} + i[SRC_W:0];
      if (index >= SRC_N[SRC_W:0]) begin
        index = index - SRC_N[SRC_W:0];
      end
      if (src_valid[index[SRC_W-1:0]]) begin
        pick       = index[SRC_W-1:0];
        pick_found = 1'b1;
      end
    end
  end

  wire [FUNC_W-1:0] pick_func = src_func[pick*FUNC_W+:FUNC_W];
  wire [127:0] pick_hdr = src_hdr[pick*128+:128];
  wire pick_h4 = src_h4[pick];
  wire pick_cfg = src_cfg[pick];
  // A payload is at most 64 DW, so the upper length bits are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [10:0] pick_len_dw = src_len_dw[pick*11+:11];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] pick_len = pick_len_dw[6:0];
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the quotient bits of the rounded length are used.
  wire [7:0] pick_rows_round = {1'b0, pick_len} + NDW_LESS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] pick_rows = pick_rows_round[LOG_NDW+3:LOG_NDW];

  // --------------------------------------------------------------------------
  // Writer
  // --------------------------------------------------------------------------
  reg wr_busy_reg;
  reg [SRC_W-1:0] wr_src_reg;
  reg [REC_W-1:0] wr_rec_reg;
  reg [3:0] wr_rows_left_reg;
  reg [ROW_AW-1:0] wr_row_reg;
  reg [HDR_AW:0] hdr_used_reg;
  reg [ROW_AW:0] rows_used_reg;

  wire rd_issue;
  wire rd_bank;
  wire wr_bank = wr_row_reg[0];
  wire bank_clash = rd_issue && (rd_bank == wr_bank);
  wire data_fire = wr_busy_reg && src_data_valid[wr_src_reg] && !bank_clash && !rst;
  wire data_done = data_fire && (wr_rows_left_reg == 4'd1);

  wire [ROW_AW:0] rows_free = ROWS[ROW_AW:0] - rows_used_reg;
  wire             space_ok = (hdr_used_reg != HDR_DEPTH[HDR_AW:0]) &&
                              (rows_free >= {{(ROW_AW - 3) {1'b0}}, pick_rows});
  wire slot_free = (pick_len == 7'd0) ? !wr_busy_reg : (!wr_busy_reg || data_done);
  wire accept = pick_found && space_ok && slot_free && !rst;
  wire accept_now = accept && (pick_len == 7'd0);

  wire hdr_pop = m_valid && m_ready;
  wire [3:0] rows_freed;

  wire [REC_W-1:0] pick_rec = {
    pick_cfg,
    if_stream[pick_func*STREAM_W+:STREAM_W],
    if_bound[pick_func],
    pick_len,
    pick_h4,
    pick_hdr,
    pick_func
  };

  generate
    for (g = 0; g < SRC_N; g = g + 1) begin : g_src
      assign s_ready[g]      = accept && (pick == g);
      assign s_data_ready[g] = wr_busy_reg && (wr_src_reg == g) && !bank_clash && !rst;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      rr_reg           <= {SRC_W{1'b0}};
      wr_busy_reg      <= 1'b0;
      wr_src_reg       <= {SRC_W{1'b0}};
      wr_rows_left_reg <= 4'd0;
      wr_row_reg       <= {ROW_AW{1'b0}};
      hdr_used_reg     <= {(HDR_AW + 1) {1'b0}};
      rows_used_reg    <= {(ROW_AW + 1) {1'b0}};
    end else begin
      if (accept) begin
        if (pick == SRC_N[SRC_W-1:0] - 1'b1) begin
          rr_reg <= {SRC_W{1'b0}};
        end else begin
          rr_reg <= pick + 1'b1;
        end
      end
      if (data_fire) begin
        wr_row_reg       <= wr_row_reg + 1'b1;
        wr_rows_left_reg <= wr_rows_left_reg - 1'b1;
      end
      if (accept && (pick_len != 7'd0)) begin
        wr_busy_reg      <= 1'b1;
        wr_src_reg       <= pick;
        wr_rows_left_reg <= pick_rows;
      end else if (data_done) begin
        wr_busy_reg <= 1'b0;
      end
      hdr_used_reg <= hdr_used_reg + {{HDR_AW{1'b0}}, accept} - {{HDR_AW{1'b0}}, hdr_pop};
      rows_used_reg <= rows_used_reg + ({{(ROW_AW - 3) {1'b0}}, accept ? pick_rows : 4'd0})
          - {{(ROW_AW - 3) {1'b0}}, rows_freed};
    end
  end

  always @(posedge clk) begin
    if (accept && (pick_len != 7'd0)) begin
      wr_rec_reg <= pick_rec;
    end
  end

  assign acc_valid  = accept;
  assign acc_func   = pick_func;
  assign acc_cfg    = pick_cfg;
  assign push_valid = accept_now || data_done;

  // --------------------------------------------------------------------------
  // Header FIFO
  // --------------------------------------------------------------------------
  // The reservation count keeps the header FIFO from filling, so its ready
  // and count are only observed by the bound checker.
  wire [REC_W-1:0] push_rec = accept_now ? pick_rec : wr_rec_reg;
  wire [ENT_W-1:0] head_ent;
  /* verilator lint_off UNUSEDSIGNAL */
  wire             hdr_s_ready;
  wire [ HDR_AW:0] hdr_count;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_tx_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(HDR_DEPTH)
  ) u_hdr_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(push_valid),
      .s_ready(hdr_s_ready),
      .s_data ({seq, push_rec}),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (head_ent),
      .count  (hdr_count)
  );

  assign m_func   = head_ent[0+:FUNC_W];
  assign m_hdr    = head_ent[FUNC_W+:128];
  assign m_h4     = head_ent[FUNC_W+128];
  assign m_len    = head_ent[FUNC_W+129+:7];
  assign m_bound  = head_ent[FUNC_W+136];
  assign m_stream = head_ent[FUNC_W+137+:STREAM_W];
  assign m_cfg    = head_ent[FUNC_W+137+STREAM_W];
  assign m_seq    = head_ent[REC_W+:SEQ_W];

  // --------------------------------------------------------------------------
  // Payload banks and row reader
  // --------------------------------------------------------------------------
  wire                          cmd_head_valid;
  wire                          cmd_head_skip;
  wire [                   3:0] cmd_head_rows;
  wire                          cmd_pop;
  // Spare FIFO outputs: the command queue is flow controlled by its
  // ready and the row queue by the room check.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   $clog2(CMD_DEPTH):0] cmd_count;
  wire                          rowbuf_s_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [                   3:0] rd_count_reg;
  reg  [            ROW_AW-1:0] rd_row_reg;
  reg                           rd_pending_reg;
  reg                           rd_bank_reg;
  wire [$clog2(ROWBUF_DEPTH):0] rowbuf_count;
  wire [            DATA_W-1:0] bank_rdata0;
  wire [            DATA_W-1:0] bank_rdata1;
  wire [            DATA_W-1:0] wr_data = src_data[wr_src_reg*DATA_W+:DATA_W];

  spk_tx_fifo #(
      .WIDTH(5),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(cmd_valid),
      .s_ready(cmd_ready),
      .s_data ({cmd_skip, cmd_rows}),
      .m_valid(cmd_head_valid),
      .m_ready(cmd_pop),
      .m_data ({cmd_head_skip, cmd_head_rows}),
      .count  (cmd_count)
  );

  wire room = ({1'b0, rowbuf_count} + {{$clog2(
      ROWBUF_DEPTH
  ) {1'b0}}, rd_pending_reg}) < ROWBUF_DEPTH[$clog2(
      ROWBUF_DEPTH
  )+1:0];
  assign rd_issue = cmd_head_valid && !cmd_head_skip && room;
  assign rd_bank = rd_row_reg[0];
  assign cmd_pop    = cmd_head_valid && (cmd_head_skip ||
                                        (rd_issue && (rd_count_reg + 4'd1 == cmd_head_rows)));
  assign rows_freed = (cmd_head_valid && cmd_head_skip) ? cmd_head_rows : {3'd0, rd_issue};

  always @(posedge clk) begin
    if (rst) begin
      rd_count_reg   <= 4'd0;
      rd_row_reg     <= {ROW_AW{1'b0}};
      rd_pending_reg <= 1'b0;
      rd_bank_reg    <= 1'b0;
    end else begin
      rd_pending_reg <= rd_issue;
      rd_bank_reg    <= rd_bank;
      if (cmd_head_valid && cmd_head_skip) begin
        rd_row_reg <= rd_row_reg + {{(ROW_AW - 4) {1'b0}}, cmd_head_rows};
      end else if (rd_issue) begin
        rd_row_reg <= rd_row_reg + 1'b1;
      end
      if (cmd_pop) begin
        rd_count_reg <= 4'd0;
      end else if (rd_issue) begin
        rd_count_reg <= rd_count_reg + 4'd1;
      end
    end
  end

  spk_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS / 2)
  ) u_bank0 (
      .clk  (clk),
      .en   ((data_fire && !wr_bank) || (rd_issue && !rd_bank)),
      .we   (data_fire && !wr_bank),
      .addr (data_fire && !wr_bank ? wr_row_reg[ROW_AW-1:1] : rd_row_reg[ROW_AW-1:1]),
      .wdata(wr_data),
      .rdata(bank_rdata0)
  );

  spk_ram_sp #(
      .WIDTH(DATA_W),
      .DEPTH(ROWS / 2)
  ) u_bank1 (
      .clk  (clk),
      .en   ((data_fire && wr_bank) || (rd_issue && rd_bank)),
      .we   (data_fire && wr_bank),
      .addr (data_fire && wr_bank ? wr_row_reg[ROW_AW-1:1] : rd_row_reg[ROW_AW-1:1]),
      .wdata(wr_data),
      .rdata(bank_rdata1)
  );

  spk_tx_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(ROWBUF_DEPTH)
  ) u_row_fifo (
      .clk    (clk),
      .rst    (rst),
      .s_valid(rd_pending_reg),
      .s_ready(rowbuf_s_ready),
      .s_data (rd_bank_reg ? bank_rdata1 : bank_rdata0),
      .m_valid(row_valid),
      .m_ready(row_ready),
      .m_data (row_data),
      .count  (rowbuf_count)
  );

endmodule
