// ============================================================================
// spk_tx_queues.v : transmit queues and their arbitration
// ============================================================================
module spk_tx_queues #(
    parameter DATA_W    = 512,
    parameter FUNC_N    = 64,
    parameter FUNC_W    = 6,
    parameter STREAM_W  = 4,
    parameter HDR_DEPTH = 16,
    parameter P_ROWS    = 64,
    parameter CPL_ROWS  = 32,
    parameter SEQ_W     = 16
) (
    input  wire                       clk,
    input  wire                       rst,
    // posted requests from the DMA unit
    input  wire                       dma_p_tx_valid,
    output wire                       dma_p_tx_ready,
    input  wire [         FUNC_W-1:0] dma_p_tx_func,
    input  wire [              127:0] dma_p_tx_hdr,
    input  wire                       dma_p_tx_h4,
    input  wire [               10:0] dma_p_tx_len_dw,
    input  wire [         DATA_W-1:0] dma_p_tx_data,
    input  wire                       dma_p_tx_data_valid,
    output wire                       dma_p_tx_data_ready,
    input  wire                       dma_p_tx_data_last,
    // interrupt writes and error messages
    input  wire                       mx_p_tx_valid,
    output wire                       mx_p_tx_ready,
    input  wire [         FUNC_W-1:0] mx_p_tx_func,
    input  wire [              127:0] mx_p_tx_hdr,
    input  wire                       mx_p_tx_h4,
    input  wire [               10:0] mx_p_tx_len_dw,
    input  wire [         DATA_W-1:0] mx_p_tx_data,
    input  wire                       mx_p_tx_data_valid,
    output wire                       mx_p_tx_data_ready,
    input  wire                       mx_p_tx_data_last,
    // read requests from the DMA unit
    input  wire                       dma_np_tx_valid,
    output wire                       dma_np_tx_ready,
    input  wire [         FUNC_W-1:0] dma_np_tx_func,
    input  wire [              127:0] dma_np_tx_hdr,
    input  wire                       dma_np_tx_h4,
    input  wire                       dma_np_tx_tag_report,
    // configuration completions
    input  wire                       cfg_cpl_tx_valid,
    output wire                       cfg_cpl_tx_ready,
    input  wire [         FUNC_W-1:0] cfg_cpl_tx_func,
    input  wire [              127:0] cfg_cpl_tx_hdr,
    input  wire                       cfg_cpl_tx_h4,
    input  wire [               10:0] cfg_cpl_tx_len_dw,
    input  wire [         DATA_W-1:0] cfg_cpl_tx_data,
    input  wire                       cfg_cpl_tx_data_valid,
    output wire                       cfg_cpl_tx_data_ready,
    input  wire                       cfg_cpl_tx_data_last,
    // router completions, no payload
    input  wire                       rtr_cpl_tx_valid,
    output wire                       rtr_cpl_tx_ready,
    input  wire [         FUNC_W-1:0] rtr_cpl_tx_func,
    input  wire [              127:0] rtr_cpl_tx_hdr,
    input  wire                       rtr_cpl_tx_h4,
    // MMIO read completions
    input  wire                       mmio_cpl_tx_valid,
    output wire                       mmio_cpl_tx_ready,
    input  wire [         FUNC_W-1:0] mmio_cpl_tx_func,
    input  wire [              127:0] mmio_cpl_tx_hdr,
    input  wire                       mmio_cpl_tx_h4,
    input  wire [               10:0] mmio_cpl_tx_len_dw,
    input  wire [         DATA_W-1:0] mmio_cpl_tx_data,
    input  wire                       mmio_cpl_tx_data_valid,
    output wire                       mmio_cpl_tx_data_ready,
    input  wire                       mmio_cpl_tx_data_last,
    // MSI-X table and PBA read completions
    input  wire                       mx_cpl_tx_valid,
    output wire                       mx_cpl_tx_ready,
    input  wire [         FUNC_W-1:0] mx_cpl_tx_func,
    input  wire [              127:0] mx_cpl_tx_hdr,
    input  wire                       mx_cpl_tx_h4,
    input  wire [               10:0] mx_cpl_tx_len_dw,
    input  wire [         DATA_W-1:0] mx_cpl_tx_data,
    input  wire                       mx_cpl_tx_data_valid,
    output wire                       mx_cpl_tx_data_ready,
    input  wire                       mx_cpl_tx_data_last,
    // binding recorded at enqueue
    input  wire [         FUNC_N-1:0] if_bound,
    input  wire [FUNC_N*STREAM_W-1:0] if_stream,
    // transmit credit limits
    input  wire [                7:0] tx_fc_ph_limit,
    input  wire [                7:0] tx_fc_nph_limit,
    input  wire [                7:0] tx_fc_cplh_limit,
    input  wire [               11:0] tx_fc_pd_limit,
    input  wire [               11:0] tx_fc_npd_limit,
    input  wire [               11:0] tx_fc_cpld_limit,
    input  wire [                5:0] tx_fc_inf,
    // enqueue events
    output wire                       p_acc_valid,
    output wire [         FUNC_W-1:0] p_acc_func,
    output wire                       np_acc_valid,
    output wire [         FUNC_W-1:0] np_acc_func,
    output wire                       cpl_acc_valid,
    output wire [         FUNC_W-1:0] cpl_acc_func,
    output wire                       cpl_acc_cfg,
    // entry handed to the stream stage
    output wire                       take_valid,
    input  wire                       take_ready,
    output wire [                1:0] take_class,
    output reg  [         FUNC_W-1:0] take_func,
    output reg  [              127:0] take_hdr,
    output reg                        take_h4,
    output reg  [                6:0] take_len,
    output reg                        take_tag_report,
    output reg                        take_bound,
    output reg  [       STREAM_W-1:0] take_stream,
    output reg                        take_cfg,
    // credit return for TLPs dropped before transmission
    input  wire                       ret_valid,
    input  wire                       ret_hdr,
    input  wire [                1:0] ret_class,
    input  wire [                6:0] ret_len,
    // credit return for clear requests dropped at the transmit port
    input  wire [                1:0] drop_ph,
    input  wire [                5:0] drop_pd,
    input  wire [                1:0] drop_nph,
    // payload row commands and rows
    input  wire                       p_cmd_valid,
    output wire                       p_cmd_ready,
    input  wire                       cpl_cmd_valid,
    output wire                       cpl_cmd_ready,
    input  wire                       cmd_skip,
    input  wire [                3:0] cmd_rows,
    output wire                       p_row_valid,
    input  wire                       p_row_ready,
    output wire [         DATA_W-1:0] p_row_data,
    output wire                       cpl_row_valid,
    input  wire                       cpl_row_ready,
    output wire [         DATA_W-1:0] cpl_row_data
);

  localparam CLASS_P = 2'd0;
  localparam CLASS_NP = 2'd1;
  localparam CLASS_CPL = 2'd2;

  // --------------------------------------------------------------------------
  // Queues
  // --------------------------------------------------------------------------
  // Spare outputs of the shared queue module, and a push that only the bound
  // checker observes
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   SEQ_W-1:0] p_seq;
  wire                cpl_push;
  wire                rtr_data_ready;
  wire                p_acc_cfg;
  wire                p_cfg;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [   SEQ_W-1:0] p_pushed_reg;
  wire                p_push;
  wire                p_valid;
  wire                p_ready;
  wire [  FUNC_W-1:0] p_func;
  wire [       127:0] p_hdr;
  wire                p_h4;
  wire [         6:0] p_len;
  wire                p_bound;
  wire [STREAM_W-1:0] p_stream;

  wire                np_valid;
  wire                np_ready;
  wire [  FUNC_W-1:0] np_func;
  wire [       127:0] np_hdr;
  wire                np_h4;
  wire                np_tag_report;
  wire                np_bound;
  wire [STREAM_W-1:0] np_stream;
  wire [   SEQ_W-1:0] np_seq;

  wire                cpl_valid;
  wire                cpl_ready;
  wire [  FUNC_W-1:0] cpl_func;
  wire [       127:0] cpl_hdr;
  wire                cpl_h4;
  wire [         6:0] cpl_len;
  wire                cpl_bound;
  wire [STREAM_W-1:0] cpl_stream;
  wire                cpl_cfg;
  wire [   SEQ_W-1:0] cpl_seq;

  spk_tx_queue #(
      .DATA_W   (DATA_W),
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .STREAM_W (STREAM_W),
      .SRC_N    (2),
      .HDR_DEPTH(HDR_DEPTH),
      .ROWS     (P_ROWS),
      .SEQ_W    (SEQ_W)
  ) u_p_queue (
      .clk         (clk),
      .rst         (rst),
      .if_bound    (if_bound),
      .if_stream   (if_stream),
      .seq         (p_pushed_reg),
      .s_valid     ({mx_p_tx_valid, dma_p_tx_valid}),
      .s_ready     ({mx_p_tx_ready, dma_p_tx_ready}),
      .s_func      ({mx_p_tx_func, dma_p_tx_func}),
      .s_hdr       ({mx_p_tx_hdr, dma_p_tx_hdr}),
      .s_h4        ({mx_p_tx_h4, dma_p_tx_h4}),
      .s_cfg       (2'b00),
      .s_len_dw    ({mx_p_tx_len_dw, dma_p_tx_len_dw}),
      .s_data      ({mx_p_tx_data, dma_p_tx_data}),
      .s_data_valid({mx_p_tx_data_valid, dma_p_tx_data_valid}),
      .s_data_ready({mx_p_tx_data_ready, dma_p_tx_data_ready}),
      .s_data_last ({mx_p_tx_data_last, dma_p_tx_data_last}),
      .acc_valid   (p_acc_valid),
      .acc_func    (p_acc_func),
      .acc_cfg     (p_acc_cfg),
      .push_valid  (p_push),
      .m_valid     (p_valid),
      .m_ready     (p_ready),
      .m_func      (p_func),
      .m_hdr       (p_hdr),
      .m_h4        (p_h4),
      .m_len       (p_len),
      .m_bound     (p_bound),
      .m_stream    (p_stream),
      .m_cfg       (p_cfg),
      .m_seq       (p_seq),
      .cmd_valid   (p_cmd_valid),
      .cmd_ready   (p_cmd_ready),
      .cmd_skip    (cmd_skip),
      .cmd_rows    (cmd_rows),
      .row_valid   (p_row_valid),
      .row_ready   (p_row_ready),
      .row_data    (p_row_data)
  );

  spk_tx_np_queue #(
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .STREAM_W (STREAM_W),
      .HDR_DEPTH(HDR_DEPTH),
      .SEQ_W    (SEQ_W)
  ) u_np_queue (
      .clk         (clk),
      .rst         (rst),
      .if_bound    (if_bound),
      .if_stream   (if_stream),
      .seq         (p_pushed_reg),
      .s_valid     (dma_np_tx_valid),
      .s_ready     (dma_np_tx_ready),
      .s_func      (dma_np_tx_func),
      .s_hdr       (dma_np_tx_hdr),
      .s_h4        (dma_np_tx_h4),
      .s_tag_report(dma_np_tx_tag_report),
      .acc_valid   (np_acc_valid),
      .acc_func    (np_acc_func),
      .m_valid     (np_valid),
      .m_ready     (np_ready),
      .m_func      (np_func),
      .m_hdr       (np_hdr),
      .m_h4        (np_h4),
      .m_tag_report(np_tag_report),
      .m_bound     (np_bound),
      .m_stream    (np_stream),
      .m_seq       (np_seq)
  );


  spk_tx_queue #(
      .DATA_W   (DATA_W),
      .FUNC_N   (FUNC_N),
      .FUNC_W   (FUNC_W),
      .STREAM_W (STREAM_W),
      .SRC_N    (4),
      .HDR_DEPTH(HDR_DEPTH),
      .ROWS     (CPL_ROWS),
      .SEQ_W    (SEQ_W)
  ) u_cpl_queue (
      .clk         (clk),
      .rst         (rst),
      .if_bound    (if_bound),
      .if_stream   (if_stream),
      .seq         (p_pushed_reg),
      .s_valid     ({mx_cpl_tx_valid, mmio_cpl_tx_valid, rtr_cpl_tx_valid, cfg_cpl_tx_valid}),
      .s_ready     ({mx_cpl_tx_ready, mmio_cpl_tx_ready, rtr_cpl_tx_ready, cfg_cpl_tx_ready}),
      .s_func      ({mx_cpl_tx_func, mmio_cpl_tx_func, rtr_cpl_tx_func, cfg_cpl_tx_func}),
      .s_hdr       ({mx_cpl_tx_hdr, mmio_cpl_tx_hdr, rtr_cpl_tx_hdr, cfg_cpl_tx_hdr}),
      .s_h4        ({mx_cpl_tx_h4, mmio_cpl_tx_h4, rtr_cpl_tx_h4, cfg_cpl_tx_h4}),
      .s_cfg       (4'b0001),
      .s_len_dw    ({mx_cpl_tx_len_dw, mmio_cpl_tx_len_dw, 11'd0, cfg_cpl_tx_len_dw}),
      .s_data      ({mx_cpl_tx_data, mmio_cpl_tx_data, {DATA_W{1'b0}}, cfg_cpl_tx_data}),
      .s_data_valid({mx_cpl_tx_data_valid, mmio_cpl_tx_data_valid, 1'b0, cfg_cpl_tx_data_valid}),
      .s_data_ready({mx_cpl_tx_data_ready, mmio_cpl_tx_data_ready, rtr_data_ready,
                     cfg_cpl_tx_data_ready}),
      .s_data_last ({mx_cpl_tx_data_last, mmio_cpl_tx_data_last, 1'b0, cfg_cpl_tx_data_last}),
      .acc_valid   (cpl_acc_valid),
      .acc_func    (cpl_acc_func),
      .acc_cfg     (cpl_acc_cfg),
      .push_valid  (cpl_push),
      .m_valid     (cpl_valid),
      .m_ready     (cpl_ready),
      .m_func      (cpl_func),
      .m_hdr       (cpl_hdr),
      .m_h4        (cpl_h4),
      .m_len       (cpl_len),
      .m_bound     (cpl_bound),
      .m_stream    (cpl_stream),
      .m_cfg       (cpl_cfg),
      .m_seq       (cpl_seq),
      .cmd_valid   (cpl_cmd_valid),
      .cmd_ready   (cpl_cmd_ready),
      .cmd_skip    (cmd_skip),
      .cmd_rows    (cmd_rows),
      .row_valid   (cpl_row_valid),
      .row_ready   (cpl_row_ready),
      .row_data    (cpl_row_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      p_pushed_reg <= {SEQ_W{1'b0}};
    end else if (p_push) begin
      p_pushed_reg <= p_pushed_reg + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------
  spk_tx_arbiter #(
      .SEQ_W(SEQ_W)
  ) u_arbiter (
      .clk             (clk),
      .rst             (rst),
      .p_valid         (p_valid),
      .p_len           (p_len),
      .np_valid        (np_valid),
      .np_len          (7'd0),
      .np_seq          (np_seq),
      .cpl_valid       (cpl_valid),
      .cpl_len         (cpl_len),
      .cpl_seq         (cpl_seq),
      .take_ready      (take_ready),
      .take_valid      (take_valid),
      .take_class      (take_class),
      .ret_valid       (ret_valid),
      .ret_hdr         (ret_hdr),
      .ret_class       (ret_class),
      .ret_len         (ret_len),
      .drop_ph         (drop_ph),
      .drop_pd         (drop_pd),
      .drop_nph        (drop_nph),
      .tx_fc_ph_limit  (tx_fc_ph_limit),
      .tx_fc_nph_limit (tx_fc_nph_limit),
      .tx_fc_cplh_limit(tx_fc_cplh_limit),
      .tx_fc_pd_limit  (tx_fc_pd_limit),
      .tx_fc_npd_limit (tx_fc_npd_limit),
      .tx_fc_cpld_limit(tx_fc_cpld_limit),
      .tx_fc_inf       (tx_fc_inf)
  );

  wire take = take_valid && take_ready;
  assign p_ready   = take && (take_class == CLASS_P);
  assign np_ready  = take && (take_class == CLASS_NP);
  assign cpl_ready = take && (take_class == CLASS_CPL);

  // --------------------------------------------------------------------------
  // Hand-over
  // --------------------------------------------------------------------------
  always @* begin
    case (take_class)
      CLASS_P: begin
        take_func       = p_func;
        take_hdr        = p_hdr;
        take_h4         = p_h4;
        take_len        = p_len;
        take_tag_report = 1'b0;
        take_bound      = p_bound;
        take_stream     = p_stream;
        take_cfg        = 1'b0;
      end
      CLASS_NP: begin
        take_func       = np_func;
        take_hdr        = np_hdr;
        take_h4         = np_h4;
        take_len        = 7'd0;
        take_tag_report = np_tag_report;
        take_bound      = np_bound;
        take_stream     = np_stream;
        take_cfg        = 1'b0;
      end
      default: begin
        take_func       = cpl_func;
        take_hdr        = cpl_hdr;
        take_h4         = cpl_h4;
        take_len        = cpl_len;
        take_tag_report = 1'b0;
        take_bound      = cpl_bound;
        take_stream     = cpl_stream;
        take_cfg        = cpl_cfg;
      end
    endcase
  end

endmodule
