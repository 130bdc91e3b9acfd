// ============================================================================
// spk_doe.v : DOE capability and mailboxes
// ============================================================================
`include "spk_defs.vh"

module spk_doe (
    input wire clk,
    input wire rst,
    input wire link_reset,
    input wire pf_reset,

    // host access to the PF's DOE capability, DW index from 0x180
    input  wire        doe_cfg_valid,
    input  wire        doe_cfg_write,
    input  wire [ 2:0] doe_cfg_reg,
    input  wire [ 3:0] doe_cfg_be,
    input  wire [31:0] doe_cfg_data,
    output reg         doe_cfg_done,
    output reg  [31:0] doe_cfg_rdata,

    // firmware access, DW index from APB offset 0x1000
    input  wire        doe_fw_valid,
    input  wire        doe_fw_write,
    input  wire [ 9:0] doe_fw_addr,
    input  wire [31:0] doe_fw_wdata,
    output reg         doe_fw_done,
    output reg  [31:0] doe_fw_rdata,

    // firmware event and PF vector 0 request
    output reg doe_fw_evt,
    output reg doe_irq_valid
);

  // --------------------------------------------------------------------------
  // Sizes and registers
  // --------------------------------------------------------------------------
  localparam MB_DW = 1024;
  localparam MB_W = 10;
  localparam CNT_W = 11;
  localparam [CNT_W-1:0] MB_FULL = MB_DW;

  localparam [2:0] R_HEADER = 3'd0;
  localparam [2:0] R_CAP = 3'd1;
  localparam [2:0] R_CTRL = 3'd2;
  localparam [2:0] R_STATUS = 3'd3;
  localparam [2:0] R_WRITE = 3'd4;
  localparam [2:0] R_READ = 3'd5;

  localparam [9:0] F_STATUS = 10'h000;
  localparam [9:0] F_CTL = 10'h001;
  localparam [9:0] F_RSP_LEN = 10'h002;
  localparam [9:0] F_PTR = 10'h003;
  localparam [9:0] F_REQ_DATA = 10'h004;
  localparam [9:0] F_RSP_DATA = 10'h005;

  localparam [31:0] DOE_HEADER = 32'h0001002E;
  localparam [31:0] DOE_CAP = 32'h00000001;

  reg [CNT_W-1:0] wr_count_reg;
  reg [17:0] obj_len_reg;
  reg busy_reg;
  reg error_reg;
  reg ready_reg;
  reg int_status_reg;
  reg int_en_reg;
  reg req_ready_reg;
  reg [CNT_W-1:0] req_len_reg;
  reg [CNT_W-1:0] req_ptr_reg;
  reg [CNT_W-1:0] rsp_ptr_reg;
  reg [CNT_W-1:0] rsp_len_reg;
  reg [CNT_W-1:0] rd_len_reg;
  reg [CNT_W-1:0] rd_ptr_reg;
  reg aborted_reg;

  // --------------------------------------------------------------------------
  // Host access decode
  // --------------------------------------------------------------------------
  wire host_wr = doe_cfg_valid && doe_cfg_write;
  wire abort = host_wr && doe_cfg_reg == R_CTRL && doe_cfg_be[0] && doe_cfg_data[0];
  wire go = host_wr && doe_cfg_reg == R_CTRL && doe_cfg_be[3] && doe_cfg_data[31] && !abort;
  wire int_en_wr = host_wr && doe_cfg_reg == R_CTRL && doe_cfg_be[0];
  wire int_clear = host_wr && doe_cfg_reg == R_STATUS && doe_cfg_be[0] && doe_cfg_data[1];
  wire mb_write = host_wr && doe_cfg_reg == R_WRITE && doe_cfg_be != 4'd0;
  wire mb_advance = host_wr && doe_cfg_reg == R_READ && doe_cfg_be != 4'd0;
  wire mb_read = doe_cfg_valid && !doe_cfg_write && doe_cfg_reg == R_READ && ready_reg;

  // Mailbox write outcome
  wire mb_write_bad = mb_write && !error_reg && (busy_reg || ready_reg);
  wire mb_write_full = mb_write && !error_reg && !busy_reg && !ready_reg && wr_count_reg == MB_FULL;
  wire mb_store = mb_write && !error_reg && !busy_reg && !ready_reg && wr_count_reg != MB_FULL;

  // Go outcome, where a length field of zero means 2^18 DW and never matches
  wire go_state_bad = go && !error_reg && (busy_reg || ready_reg);
  wire go_len_ok = wr_count_reg >= 11'd2 && {7'd0, wr_count_reg} == obj_len_reg;
  wire go_len_bad = go && !error_reg && !busy_reg && !ready_reg && !go_len_ok;
  wire go_take = go && !error_reg && !busy_reg && !ready_reg && go_len_ok;

  // Read mailbox advance
  wire adv_bad = mb_advance && !ready_reg;
  wire adv_take = mb_advance && ready_reg;
  wire adv_last = adv_take && (rd_ptr_reg + 11'd1 >= rd_len_reg);

  // --------------------------------------------------------------------------
  // Firmware access decode
  // --------------------------------------------------------------------------
  wire fw_wr = doe_fw_valid && doe_fw_write;
  wire send = fw_wr && doe_fw_addr == F_CTL && doe_fw_wdata[0] && req_ready_reg;
  wire clear_aborted = fw_wr && doe_fw_addr == F_CTL && doe_fw_wdata[2];
  wire rsp_len_wr = fw_wr && doe_fw_addr == F_RSP_LEN;
  wire req_read = doe_fw_valid && !doe_fw_write && doe_fw_addr == F_REQ_DATA &&
      req_ready_reg && req_ptr_reg < req_len_reg;
  wire rsp_store = fw_wr && doe_fw_addr == F_RSP_DATA && req_ready_reg && rsp_ptr_reg != MB_FULL;
  wire [CNT_W-1:0] send_len = (rsp_len_reg > MB_FULL) ? MB_FULL : rsp_len_reg;
  wire send_data = send && send_len != {CNT_W{1'b0}};

  // --------------------------------------------------------------------------
  // Mailbox RAMs
  // --------------------------------------------------------------------------
  // The host fills the write mailbox only while Busy is clear, and firmware
  // reads it only while it holds a request, which keeps Busy set. The read
  // mailbox is split the same way by Data Object Ready, so neither RAM ever
  // sees two accesses in one cycle.
  wire [31:0] wmb_rdata;
  wire [31:0] rmb_rdata;

  spk_ram_sp #(
      .WIDTH(32),
      .DEPTH(MB_DW)
  ) u_write_mailbox (
      .clk  (clk),
      .en   (mb_store || req_read),
      .we   (mb_store),
      .addr (mb_store ? wr_count_reg[MB_W-1:0] : req_ptr_reg[MB_W-1:0]),
      .wdata(doe_cfg_data),
      .rdata(wmb_rdata)
  );

  spk_ram_sp #(
      .WIDTH(32),
      .DEPTH(MB_DW)
  ) u_read_mailbox (
      .clk  (clk),
      .en   (rsp_store || mb_read),
      .we   (rsp_store),
      .addr (rsp_store ? rsp_ptr_reg[MB_W-1:0] : rd_ptr_reg[MB_W-1:0]),
      .wdata(doe_fw_wdata),
      .rdata(rmb_rdata)
  );

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------
  // Send and Abort both clear Busy, so each sets Interrupt Status, also a
  // Send of length 0 that leaves Data Object Ready clear
  wire reset_any = rst || link_reset || pf_reset;
  wire int_set = (send || abort) && !reset_any;
  wire int_en_next = int_en_wr ? doe_cfg_data[1] : int_en_reg;

  always @(posedge clk) begin
    if (reset_any) begin
      wr_count_reg   <= {CNT_W{1'b0}};
      obj_len_reg    <= 18'd0;
      busy_reg       <= 1'b0;
      error_reg      <= 1'b0;
      ready_reg      <= 1'b0;
      int_status_reg <= 1'b0;
      int_en_reg     <= 1'b0;
      req_ready_reg  <= 1'b0;
      req_len_reg    <= {CNT_W{1'b0}};
      req_ptr_reg    <= {CNT_W{1'b0}};
      rsp_ptr_reg    <= {CNT_W{1'b0}};
      rd_len_reg     <= {CNT_W{1'b0}};
      rd_ptr_reg     <= {CNT_W{1'b0}};
    end else if (abort) begin
      wr_count_reg   <= {CNT_W{1'b0}};
      busy_reg       <= 1'b0;
      error_reg      <= 1'b0;
      ready_reg      <= 1'b0;
      int_status_reg <= 1'b1;
      int_en_reg     <= int_en_next;
      req_ready_reg  <= 1'b0;
      req_ptr_reg    <= {CNT_W{1'b0}};
      rsp_ptr_reg    <= {CNT_W{1'b0}};
      rd_ptr_reg     <= {CNT_W{1'b0}};
    end else begin
      int_en_reg <= int_en_next;

      // write mailbox
      if (mb_store) begin
        wr_count_reg <= wr_count_reg + 11'd1;
        if (wr_count_reg == 11'd1) obj_len_reg <= doe_cfg_data[17:0];
      end
      if (mb_write_full || go_len_bad || send) begin
        wr_count_reg <= {CNT_W{1'b0}};
      end
      if (mb_write_bad || mb_write_full || go_state_bad || go_len_bad || adv_bad) begin
        error_reg <= 1'b1;
      end

      // request handed to firmware
      if (go_take) begin
        busy_reg      <= 1'b1;
        req_ready_reg <= 1'b1;
        req_len_reg   <= wr_count_reg;
        req_ptr_reg   <= {CNT_W{1'b0}};
        rsp_ptr_reg   <= {CNT_W{1'b0}};
      end
      if (req_read) req_ptr_reg <= req_ptr_reg + 11'd1;
      if (rsp_store) rsp_ptr_reg <= rsp_ptr_reg + 11'd1;

      // response
      if (send) begin
        busy_reg      <= 1'b0;
        req_ready_reg <= 1'b0;
        ready_reg     <= send_data;
        rd_len_reg    <= send_len;
        rd_ptr_reg    <= {CNT_W{1'b0}};
      end
      if (adv_take) begin
        rd_ptr_reg <= rd_ptr_reg + 11'd1;
        if (adv_last) ready_reg <= 1'b0;
      end

      // interrupt status, a set winning over a clear
      if (int_set) int_status_reg <= 1'b1;
      else if (int_clear) int_status_reg <= 1'b0;
    end
  end

  // Aborted and the firmware length register are firmware state
  always @(posedge clk) begin
    if (rst) begin
      aborted_reg <= 1'b0;
      rsp_len_reg <= {CNT_W{1'b0}};
    end else begin
      if (abort || link_reset || pf_reset) aborted_reg <= 1'b1;
      else if (clear_aborted) aborted_reg <= 1'b0;
      if (rsp_len_wr) rsp_len_reg <= doe_fw_wdata[CNT_W-1:0];
    end
  end

  // Events
  always @(posedge clk) begin
    if (rst) begin
      doe_fw_evt    <= 1'b0;
      doe_irq_valid <= 1'b0;
    end else begin
      doe_fw_evt    <= go_take || abort || link_reset || pf_reset;
      doe_irq_valid <= int_set && !int_status_reg && int_en_next;
    end
  end

  // --------------------------------------------------------------------------
  // Read responses, two cycles after the request
  // --------------------------------------------------------------------------
  reg        host_rd_reg;
  reg        host_ram_reg;
  reg [31:0] host_value_reg;
  reg        fw_rd_reg;
  reg        fw_ram_reg;
  reg [31:0] fw_value_reg;
  reg [31:0] host_value;
  reg [31:0] fw_value;

  always @* begin
    case (doe_cfg_reg)
      R_HEADER: host_value = DOE_HEADER;
      R_CAP:    host_value = DOE_CAP;
      R_CTRL:   host_value = {30'd0, int_en_reg, 1'b0};
      R_STATUS: host_value = {ready_reg, 28'd0, error_reg, int_status_reg, busy_reg};
      default:  host_value = 32'd0;
    endcase
    case (doe_fw_addr)
      F_STATUS:
      fw_value = {
        5'd0,
        req_ready_reg ? req_len_reg : {CNT_W{1'b0}},
        11'd0,
        aborted_reg,
        error_reg,
        ready_reg,
        busy_reg,
        req_ready_reg
      };
      F_RSP_LEN: fw_value = {21'd0, rsp_len_reg};
      F_PTR: fw_value = {5'd0, rsp_ptr_reg, 5'd0, req_ptr_reg};
      default: fw_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      host_rd_reg  <= 1'b0;
      doe_cfg_done <= 1'b0;
      fw_rd_reg    <= 1'b0;
      doe_fw_done  <= 1'b0;
    end else begin
      host_rd_reg  <= doe_cfg_valid;
      doe_cfg_done <= host_rd_reg;
      fw_rd_reg    <= doe_fw_valid;
      doe_fw_done  <= fw_rd_reg;
    end
    host_ram_reg   <= mb_read;
    host_value_reg <= doe_cfg_write ? 32'd0 : host_value;
    fw_ram_reg     <= req_read;
    fw_value_reg   <= doe_fw_write ? 32'd0 : fw_value;
    doe_cfg_rdata  <= host_ram_reg ? rmb_rdata : host_value_reg;
    doe_fw_rdata   <= fw_ram_reg ? wmb_rdata : fw_value_reg;
  end

endmodule
