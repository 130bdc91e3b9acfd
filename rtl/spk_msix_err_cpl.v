// ============================================================================
// spk_msix_err_cpl.v : MSI-X table read completions and abort events
// ============================================================================
`include "spk_defs.vh"

module spk_msix_err_cpl #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_W = `SPK_FUNC_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // host request in the cycle of its take
    input wire [19:2] mx_req_addr,
    input wire [10:0] mx_req_len_dw,
    input wire [ 3:0] mx_req_fbe,
    input wire [ 3:0] mx_req_lbe,
    input wire [15:0] mx_req_reqid,
    input wire [ 7:0] mx_req_tag,
    input wire [ 2:0] mx_req_attr,
    input wire [ 2:0] mx_req_tc,
    input wire [127:0] mx_req_hdr,
    input wire        mx_req_write,
    input wire        host_mask,
    input wire        host_pba,
    input wire [31:0] host_pba_value,
    input wire        host_size_ok,
    input wire        host_two,
    input wire [ 1:0] host_dw,

    // table stage 1
    input wire              s1_valid,
    input wire              s1_host,
    input wire [FUNC_W-1:0] s1_func,
    input wire [      31:2] ram_lo,
    input wire [      31:0] ram_hi,
    input wire [      31:0] ram_data,
    input wire [       7:0] cfg_bus,

    // host completions
    output wire              mx_cpl_tx_valid,
    input  wire              mx_cpl_tx_ready,
    output wire [FUNC_W-1:0] mx_cpl_tx_func,
    output wire [     127:0] mx_cpl_tx_hdr,
    output wire              mx_cpl_tx_h4,
    output wire [      10:0] mx_cpl_tx_len_dw,
    output wire [DATA_W-1:0] mx_cpl_tx_data,
    output wire              mx_cpl_tx_data_valid,
    input  wire              mx_cpl_tx_data_ready,
    output wire              mx_cpl_tx_data_last,

    // oversized table access, logged as a completer abort
    output reg              abort_evt_valid,
    output reg [FUNC_W-1:0] abort_evt_func,
    output reg              abort_evt_write,
    output reg [     127:0] abort_evt_hdr,

    // completion held
    output wire              cpl_busy,
    output wire [FUNC_W-1:0] cpl_func
);

  // --------------------------------------------------------------------------
  // Stage 1: request fields
  // --------------------------------------------------------------------------
  reg        s1_mask_reg;
  reg [31:0] s1_pba_reg;
  reg        s1_pba_sel_reg;
  reg        s1_abort_reg;
  reg [ 1:0] s1_dw_reg;
  reg        s1_two_reg;
  // the completion needs only the lower address and the top enabled byte
  /* verilator lint_off UNUSEDSIGNAL */
  reg [19:2] s1_addr_reg;
  reg [10:0] s1_len_reg;
  reg [ 3:0] s1_fbe_reg;
  reg [ 3:0] s1_lbe_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] s1_reqid_reg;
  reg [ 7:0] s1_tag_reg;
  reg [ 2:0] s1_attr_reg;
  reg [ 2:0] s1_tc_reg;
  reg        s1_write_reg;
  reg [127:0] s1_hdr_reg;

  always @(posedge clk) begin
    s1_mask_reg    <= host_mask;
    s1_pba_reg     <= host_pba_value;
    s1_pba_sel_reg <= host_pba;
    s1_abort_reg   <= !host_size_ok;
    s1_dw_reg      <= host_dw;
    s1_two_reg     <= host_two;
    s1_addr_reg    <= mx_req_addr;
    s1_len_reg     <= mx_req_len_dw;
    s1_fbe_reg     <= mx_req_fbe;
    s1_lbe_reg     <= mx_req_lbe;
    s1_reqid_reg   <= mx_req_reqid;
    s1_tag_reg     <= mx_req_tag;
    s1_attr_reg    <= mx_req_attr;
    s1_tc_reg      <= mx_req_tc;
    s1_write_reg   <= mx_req_write;
    s1_hdr_reg     <= mx_req_hdr;
  end

  // --------------------------------------------------------------------------
  // Stage 2: host completion
  // --------------------------------------------------------------------------
  reg  [31:0] entry_dw[0:3];
  wire [31:0] cpl_dw0;
  wire [31:0] cpl_dw1;

  always @* begin
    entry_dw[0] = {ram_lo, 2'b00};
    entry_dw[1] = ram_hi;
    entry_dw[2] = ram_data;
    entry_dw[3] = {31'd0, s1_mask_reg};
  end

  assign cpl_dw0 = s1_pba_sel_reg ? (s1_dw_reg[0] ? 32'd0 : s1_pba_reg) : entry_dw[s1_dw_reg];
  assign cpl_dw1 = s1_pba_sel_reg ? 32'd0 : entry_dw[{s1_dw_reg[1], 1'b1}];

  // Byte count and lower address from the enables
  wire [1:0] first_skip = s1_fbe_reg[0] ? 2'd0 : s1_fbe_reg[1] ? 2'd1 :
      s1_fbe_reg[2] ? 2'd2 : s1_fbe_reg[3] ? 2'd3 : 2'd0;
  wire [1:0] first_top = s1_fbe_reg[3] ? 2'd3 : s1_fbe_reg[2] ? 2'd2 : s1_fbe_reg[1] ? 2'd1 : 2'd0;
  wire [1:0] last_top = s1_lbe_reg[3] ? 2'd3 : s1_lbe_reg[2] ? 2'd2 : s1_lbe_reg[1] ? 2'd1 : 2'd0;
  wire [12:0] one_dw_bytes = (s1_fbe_reg == 4'd0) ? 13'd1 :
      ({11'd0, first_top} - {11'd0, first_skip} + 13'd1);
  wire [12:0] many_dw_bytes = {s1_len_reg[10:0], 2'b00} - {11'd0, first_skip} -
      (13'd3 - {11'd0, last_top});
  // A 4 KiB byte count is encoded as zero, so bit 12 is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] byte_count = (s1_len_reg == 11'd1) ? one_dw_bytes : many_dw_bytes;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] lower_addr = {s1_addr_reg[6:2], first_skip};
  wire [2:0] cpl_status = s1_abort_reg ? `SPK_CPL_CA : `SPK_CPL_SC;
  wire [1:0] cpl_len = s1_abort_reg ? 2'd0 : s1_two_reg ? 2'd2 : 2'd1;
  wire [15:0] completer_id = {cfg_bus, {(8 - FUNC_W) {1'b0}}, s1_func};
  wire [127:0] cpl_hdr;

  assign cpl_hdr[7:0]    = s1_abort_reg ? {3'b000, `SPK_TYPE_CPL} : {3'b010, `SPK_TYPE_CPL};
  assign cpl_hdr[15:8]   = {1'b0, s1_tc_reg, 1'b0, s1_attr_reg[2], 2'b00};
  assign cpl_hdr[23:16]  = {2'b00, s1_attr_reg[1:0], 4'b0000};
  assign cpl_hdr[31:24]  = {6'd0, cpl_len};
  assign cpl_hdr[39:32]  = completer_id[15:8];
  assign cpl_hdr[47:40]  = completer_id[7:0];
  assign cpl_hdr[55:48]  = {cpl_status, 1'b0, byte_count[11:8]};
  assign cpl_hdr[63:56]  = byte_count[7:0];
  assign cpl_hdr[71:64]  = s1_reqid_reg[15:8];
  assign cpl_hdr[79:72]  = s1_reqid_reg[7:0];
  assign cpl_hdr[87:80]  = s1_tag_reg;
  assign cpl_hdr[95:88]  = {1'b0, lower_addr};
  assign cpl_hdr[127:96] = 32'd0;

  reg               cpl_hdr_pend_reg;
  reg               cpl_data_pend_reg;
  reg  [FUNC_W-1:0] cpl_func_reg;
  reg  [     127:0] cpl_hdr_reg;
  reg  [      10:0] cpl_len_reg;
  reg  [      63:0] cpl_data_reg;
  wire              s1_read = s1_valid && s1_host && !s1_write_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      cpl_hdr_pend_reg  <= 1'b0;
      cpl_data_pend_reg <= 1'b0;
    end else begin
      if (s1_read) begin
        cpl_hdr_pend_reg  <= 1'b1;
        cpl_data_pend_reg <= !s1_abort_reg;
      end else begin
        if (mx_cpl_tx_ready) cpl_hdr_pend_reg <= 1'b0;
        if (mx_cpl_tx_data_ready) cpl_data_pend_reg <= 1'b0;
      end
    end
    if (s1_read) begin
      cpl_func_reg <= s1_func;
      cpl_hdr_reg  <= cpl_hdr;
      cpl_len_reg  <= {9'd0, cpl_len};
      cpl_data_reg <= {s1_two_reg ? cpl_dw1 : 32'd0, cpl_dw0};
    end
  end

  assign cpl_busy             = cpl_hdr_pend_reg || cpl_data_pend_reg;
  assign cpl_func             = cpl_func_reg;

  assign mx_cpl_tx_valid      = cpl_hdr_pend_reg;
  assign mx_cpl_tx_func       = cpl_func_reg;
  assign mx_cpl_tx_hdr        = cpl_hdr_reg;
  assign mx_cpl_tx_h4         = 1'b0;
  assign mx_cpl_tx_len_dw     = cpl_len_reg;
  assign mx_cpl_tx_data       = {{(DATA_W - 64) {1'b0}}, cpl_data_reg};
  assign mx_cpl_tx_data_valid = cpl_data_pend_reg;
  assign mx_cpl_tx_data_last  = cpl_data_pend_reg;

  // --------------------------------------------------------------------------
  // Oversized access event
  // --------------------------------------------------------------------------
  // Header of the request in header log order

  always @(posedge clk) begin
    if (rst || link_reset) begin
      abort_evt_valid <= 1'b0;
    end else begin
      abort_evt_valid <= s1_valid && s1_host && s1_abort_reg;
    end
    abort_evt_func <= s1_func;
    abort_evt_write <= s1_write_reg;
    abort_evt_hdr <= s1_hdr_reg;
  end

endmodule
