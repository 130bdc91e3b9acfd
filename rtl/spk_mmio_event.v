// ============================================================================
// spk_mmio_event.v : MMIO read and write error events
// ============================================================================
`include "spk_defs.vh"

module spk_mmio_event #(
    parameter FUNC_W = `SPK_FUNC_W,
    parameter WQ_N   = 16
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // write errors
    input wire              b_err,
    input wire [FUNC_W-1:0] b_err_func,
    input wire [     127:0] b_err_hdr,

    // read errors and their request
    input wire              rd_evt,
    input wire [       2:0] rd_status,
    input wire [FUNC_W-1:0] r_func,
    input wire [     127:0] r_hdr,

    // error events
    output wire              mmio_evt_valid,
    output wire [FUNC_W-1:0] mmio_evt_func,
    output wire [       3:0] mmio_evt_code,
    output wire [     127:0] mmio_evt_hdr
);

  wire flush = rst || link_reset;

  // Write errors wait behind read errors, which arrive with R beats that are
  // never refused
  /* verilator lint_off UNUSEDSIGNAL */
  wire be_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire be_empty;
  wire [FUNC_W-1:0] be_func;
  wire [127:0] be_hdr;
  wire be_pop = !be_empty && !rd_evt;

  spk_rx_stream_fifo #(
      .WIDTH(FUNC_W + 128),
      .DEPTH(WQ_N)
  ) u_write_error_queue (
      .clk      (clk),
      .rst      (flush),
      .push     (b_err),
      .push_data({b_err_func, b_err_hdr}),
      .pop      (be_pop),
      .head     ({be_func, be_hdr}),
      .empty    (be_empty),
      .full     (be_full)
  );

  reg evt_valid_reg;
  reg evt_read_reg;
  reg [FUNC_W-1:0] evt_read_func_reg;
  reg [FUNC_W-1:0] evt_write_func_reg;
  reg [3:0] evt_read_code_reg;
  reg [127:0] evt_read_hdr_reg;
  reg [127:0] evt_write_hdr_reg;

  always @(posedge clk) begin
    if (flush) begin
      evt_valid_reg <= 1'b0;
      evt_read_reg  <= 1'b0;
    end else begin
      evt_valid_reg <= rd_evt || be_pop;
      evt_read_reg  <= rd_evt;
    end
  end

  // The read event fields load every cycle and the write event is picked at
  // the outputs, so rd_evt drives a few flops and not the whole header.
  always @(posedge clk) begin
    evt_read_func_reg  <= r_func;
    evt_write_func_reg <= be_func;
    evt_read_code_reg  <= (rd_status == `SPK_CPL_UR) ? `SPK_EVT_UR : `SPK_EVT_CA_SENT;
    evt_read_hdr_reg   <= r_hdr;
    evt_write_hdr_reg  <= be_hdr;
  end

  assign mmio_evt_valid = evt_valid_reg;
  assign mmio_evt_func  = evt_read_reg ? evt_read_func_reg : evt_write_func_reg;
  assign mmio_evt_code  = evt_read_reg ? evt_read_code_reg : `SPK_EVT_MMIO_WR;
  assign mmio_evt_hdr   = evt_read_reg ? evt_read_hdr_reg : evt_write_hdr_reg;

endmodule
