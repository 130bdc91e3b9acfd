// ============================================================================
// spk_apb.v : firmware register map on APB
// ============================================================================
`include "spk_defs.vh"

module spk_apb #(
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter LANES    = `SPK_LANES,
    parameter TAG_W    = `SPK_TAG_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // APB slave
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [15:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    output wire        irq,

    // commands to the interface state machines
    output wire                 cmd_valid,
    output wire [`SPK_OP_W-1:0] cmd_op,
    output wire [          7:0] cmd_func,
    output wire [          7:0] cmd_stream,
    output wire                 cmd_arg,
    input  wire                 cmd_done,
    input  wire [`SPK_ST_W-1:0] cmd_status,

    // key store
    output wire                  kw_valid,
    input  wire                  kw_ready,
    output wire                  kw_dir,
    output wire [     KEY_W-1:0] kw_key,
    output wire [         255:0] kw_data,
    output wire [          63:0] kw_ctr,
    input  wire                  kw_busy,
    input  wire                  kw_refused,
    input  wire                  kz_busy,
    input  wire [(1<<KEY_W)-1:0] rx_key_valid,
    input  wire [(1<<KEY_W)-1:0] tx_key_valid,

    // interface and stream state
    input wire [     FUNC_N*`SPK_IF_W-1:0] if_state,
    input wire [               FUNC_N-1:0] if_bound,
    input wire [      FUNC_N*STREAM_W-1:0] if_stream,
    input wire [               FUNC_N-1:0] if_fence,
    input wire [  FUNC_N*`SPK_CAUSE_W-1:0] if_cause,
    input wire [               FUNC_N-1:0] if_wait,
    input wire [               FUNC_N-1:0] if_quiescent,
    input wire [               FUNC_N-1:0] scrub_req,
    input wire [             STREAM_N-1:0] stream_active,
    input wire [             STREAM_N-1:0] stream_failed,
    input wire [             STREAM_N-1:0] stream_tx_set,
    input wire [STREAM_N*`SPK_SFAIL_W-1:0] stream_cause,
    input wire                             evt_if_error,
    input wire                             evt_stream_fail,
    input wire                             evt_scrub_done,

    // snapshot readback
    output wire              snap_rd_valid,
    output wire [FUNC_W-1:0] snap_rd_func,
    output wire [       2:0] snap_rd_word,
    input  wire              snap_rd_done,
    input  wire [      31:0] snap_rd_data,

    // counters
    input wire [31:0] rx_discard_count,

    // DOE firmware registers
    output wire        doe_fw_valid,
    output wire        doe_fw_write,
    output wire [ 9:0] doe_fw_addr,
    output wire [31:0] doe_fw_wdata,
    input  wire        doe_fw_done,
    input  wire [31:0] doe_fw_rdata,

    // DOE and AER events
    input wire doe_fw_evt,
    input wire aer_evt
);

  localparam IFW = `SPK_IF_W;
  localparam CW = `SPK_CAUSE_W;
  localparam SFW = `SPK_SFAIL_W;
  localparam IRQ_W = 10;

  // --------------------------------------------------------------------------
  // Register offsets
  // --------------------------------------------------------------------------
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_BUILD = 16'h0004;
  localparam [15:0] A_STATUS = 16'h0008;
  localparam [15:0] A_IRQ_STATUS = 16'h0010;
  localparam [15:0] A_IRQ_ENABLE = 16'h0014;
  localparam [15:0] A_CMD = 16'h0020;
  localparam [15:0] A_CMD_STATUS = 16'h0024;
  localparam [15:0] A_KEY_CTR_LO = 16'h0120;
  localparam [15:0] A_KEY_CTR_HI = 16'h0124;
  localparam [15:0] A_KEY_CTL = 16'h0128;
  localparam [15:0] A_KEY_STATUS = 16'h012C;
  localparam [15:0] A_SNAP_SEL = 16'h0200;
  localparam [15:0] A_SNAP_DATA = 16'h0204;
  localparam [15:0] A_DISCARD = 16'h2000;

  localparam [31:0] ID_VALUE = 32'h5350_4B01;
  localparam [7:0] BUILD_FUNCS = FUNC_N;
  localparam [7:0] BUILD_STREAMS = STREAM_N;
  localparam [7:0] BUILD_LANES = LANES;
  localparam [7:0] BUILD_TAGS = TAG_W;

  // interrupt bits
  localparam I_CMD = 0;
  localparam I_KEY_DONE = 1;
  localparam I_KEY_REFUSED = 2;
  localparam I_IF_ERROR = 3;
  localparam I_STREAM_FAIL = 4;
  localparam I_SCRUB = 5;
  localparam I_ZERO = 6;
  localparam I_LINK = 7;
  localparam I_DOE = 8;
  localparam I_AER = 9;

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  // Read data is taken in the setup phase and returned in the access phase,
  // so every access is wait-free except a snapshot read and the DOE window.
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire [15:0] addr = s_apb_paddr;

  reg [31:0] prdata_reg;
  reg pslverr_reg;
  reg snap_wait_reg;
  reg doe_wait_reg;
  wire write_now = access && s_apb_pwrite && !snap_wait_reg && !doe_wait_reg;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg cmd_pend_reg;
  reg cmd_valid_reg;
  reg [3:0] cmd_op_reg;
  reg [7:0] cmd_func_reg;
  reg [7:0] cmd_stream_reg;
  reg cmd_arg_reg;
  reg [3:0] last_status_reg;
  reg [3:0] last_op_reg;
  reg [255:0] key_data_reg;
  reg [63:0] key_ctr_reg;
  reg kw_valid_reg;
  reg kw_wait_reg;
  reg kw_dir_reg;
  reg [KEY_W-1:0] kw_key_reg;
  reg key_refused_reg;
  reg [7:0] snap_func_reg;
  reg [7:0] snap_word_reg;
  reg kw_busy_reg;
  reg kz_busy_reg;
  reg link_reset_reg;

  // The key store gives its refusal one cycle after it takes a request, so
  // the load counts as in progress until the refusal can be read.
  wire key_loading = kw_valid_reg || kw_wait_reg || kw_busy;

  // --------------------------------------------------------------------------
  // Address decode and read data
  // --------------------------------------------------------------------------
  wire [8:0] if_index = addr[10:2];
  wire [7:0] stream_index = addr[9:2];
  wire in_if = addr[15:11] == 5'b00001 && addr[1:0] == 2'b00 && {23'd0, if_index} < FUNC_N;
  wire in_stream = addr[15:10] == 6'b000001 && addr[1:0] == 2'b00 && {24'd0, stream_index} < STREAM_N;
  wire in_key_data = addr[15:5] == 11'h008 && addr[1:0] == 2'b00;
  wire in_doe = addr[15:12] == 4'h1 && addr[1:0] == 2'b00;
  wire snap_range_ok = {24'd0, snap_func_reg} < FUNC_N && snap_word_reg < 8'd8;

  wire [FUNC_W-1:0] if_sel = if_index[FUNC_W-1:0];
  wire [STREAM_W-1:0] stream_sel = stream_index[STREAM_W-1:0];
  // Padding to eight bits keeps the replication count positive in every build
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] stream_of_if = {{(8 - STREAM_W) {1'b0}}, if_stream[if_sel*STREAM_W+:STREAM_W]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] if_status = {
    13'd0,
    if_cause[if_sel*CW+:CW],
    1'b0,
    if_quiescent[if_sel],
    if_wait[if_sel],
    scrub_req[if_sel],
    stream_of_if[3:0],
    4'd0,
    if_fence[if_sel],
    if_bound[if_sel],
    if_state[if_sel*IFW+:IFW]
  };
  wire [5:0] rx_keys = rx_key_valid[{stream_sel, 3'd0}+:6];
  wire [5:0] tx_keys = tx_key_valid[{stream_sel, 3'd0}+:6];
  wire [31:0] stream_status = {
    10'd0,
    tx_keys,
    2'd0,
    rx_keys,
    2'd0,
    stream_tx_set[stream_sel],
    stream_cause[stream_sel*SFW+:SFW],
    stream_failed[stream_sel],
    stream_active[stream_sel]
  };

  reg [31:0] read_value;
  reg mapped;
  always @(*) begin
    read_value = 32'd0;
    mapped     = 1'b1;
    if (in_if) begin
      read_value = if_status;
    end else if (in_stream) begin
      read_value = stream_status;
    end else if (in_key_data || in_doe) begin
      read_value = 32'd0;
    end else begin
      case (addr)
        A_ID: read_value = ID_VALUE;
        A_BUILD: read_value = {BUILD_TAGS, BUILD_LANES, BUILD_STREAMS, BUILD_FUNCS};
        A_STATUS: read_value = {28'd0, link_reset, cmd_pend_reg, key_loading, kz_busy};
        A_IRQ_STATUS: read_value = {{(32 - IRQ_W) {1'b0}}, irq_status_reg};
        A_IRQ_ENABLE: read_value = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
        A_CMD: read_value = 32'd0;
        A_CMD_STATUS: read_value = {20'd0, last_op_reg, last_status_reg, 3'd0, cmd_pend_reg};
        A_KEY_CTR_LO, A_KEY_CTR_HI, A_KEY_CTL: read_value = 32'd0;
        A_KEY_STATUS: begin
          read_value = {29'd0, kz_busy, key_refused_reg, key_loading};
        end
        A_SNAP_SEL: read_value = {8'd0, snap_word_reg, 8'd0, snap_func_reg};
        A_SNAP_DATA: read_value = 32'd0;
        A_DISCARD: read_value = rx_discard_count;
        default: mapped = 1'b0;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      prdata_reg    <= 32'd0;
      pslverr_reg   <= 1'b0;
      snap_wait_reg <= 1'b0;
      doe_wait_reg  <= 1'b0;
    end else if (setup) begin
      prdata_reg    <= read_value;
      pslverr_reg   <= !mapped;
      // A snapshot word out of range reads zero without asking cfg
      snap_wait_reg <= !s_apb_pwrite && addr == A_SNAP_DATA && snap_range_ok;
      doe_wait_reg  <= in_doe;
    end else if (snap_wait_reg && snap_rd_done) begin
      prdata_reg    <= snap_rd_data;
      snap_wait_reg <= 1'b0;
    end else if (doe_wait_reg && doe_fw_done) begin
      prdata_reg   <= doe_fw_rdata;
      doe_wait_reg <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // DOE window
  // --------------------------------------------------------------------------
  // A DOE_REQ_DATA read advances the request pointer, so each transfer sends
  // exactly one request, in the cycle after its setup phase.
  reg        doe_valid_reg;
  reg        doe_write_reg;
  reg [ 9:0] doe_addr_reg;
  reg [31:0] doe_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      doe_valid_reg <= 1'b0;
    end else begin
      doe_valid_reg <= setup && in_doe;
    end
  end

  always @(posedge clk) begin
    if (setup && in_doe) begin
      doe_write_reg <= s_apb_pwrite;
      doe_addr_reg  <= addr[11:2];
      doe_wdata_reg <= s_apb_pwdata;
    end
  end

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  wire cmd_write = write_now && addr == A_CMD;
  always @(posedge clk) begin
    if (rst) begin
      cmd_pend_reg    <= 1'b0;
      cmd_valid_reg   <= 1'b0;
      last_status_reg <= `SPK_ST_OK;
      last_op_reg     <= `SPK_OP_NOP;
    end else begin
      cmd_valid_reg <= 1'b0;
      if (cmd_done) begin
        cmd_pend_reg    <= 1'b0;
        last_status_reg <= cmd_status;
      end
      if (cmd_write) begin
        if (cmd_pend_reg) begin
          last_status_reg <= `SPK_ST_BUSY;
        end else begin
          cmd_pend_reg  <= 1'b1;
          cmd_valid_reg <= 1'b1;
          last_op_reg   <= s_apb_pwdata[3:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (cmd_write && !cmd_pend_reg) begin
      cmd_op_reg     <= s_apb_pwdata[3:0];
      cmd_func_reg   <= s_apb_pwdata[15:8];
      cmd_stream_reg <= s_apb_pwdata[23:16];
      cmd_arg_reg    <= s_apb_pwdata[24];
    end
  end

  // --------------------------------------------------------------------------
  // Key load
  // --------------------------------------------------------------------------
  // Key bytes are cleared once the key store takes them
  wire          key_ctl_write = write_now && addr == A_KEY_CTL;
  wire    [7:0] key_stream = s_apb_pwdata[15:8];
  wire          key_target_bad = {24'd0, key_stream} >= STREAM_N || s_apb_pwdata[2:1] == 2'd3;
  wire          key_local_refuse = key_ctl_write && (key_loading || key_target_bad);
  wire          key_take = kw_valid_reg && kw_ready;
  integer       w;

  always @(posedge clk) begin
    if (rst) begin
      key_data_reg    <= 256'd0;
      key_ctr_reg     <= 64'd0;
      kw_valid_reg    <= 1'b0;
      kw_wait_reg     <= 1'b0;
      key_refused_reg <= 1'b0;
    end else begin
      kw_wait_reg <= key_take;
      for (w = 0; w < 8; w = w + 1) begin
        if (write_now && in_key_data && addr[4:2] == w[2:0]) begin
          key_data_reg[w*32+:32] <= s_apb_pwdata;
        end
      end
      if (write_now && addr == A_KEY_CTR_LO) begin
        key_ctr_reg[31:0] <= s_apb_pwdata;
      end
      if (write_now && addr == A_KEY_CTR_HI) begin
        key_ctr_reg[63:32] <= s_apb_pwdata;
      end
      if (key_take) begin
        kw_valid_reg <= 1'b0;
        key_data_reg <= 256'd0;
      end
      if (key_ctl_write) begin
        key_refused_reg <= key_local_refuse;
        if (!key_local_refuse) begin
          kw_valid_reg <= 1'b1;
        end
      end
      if (kw_refused) begin
        key_refused_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (key_ctl_write && !key_local_refuse) begin
      kw_dir_reg <= s_apb_pwdata[0];
      kw_key_reg <= {key_stream[STREAM_W-1:0], s_apb_pwdata[2:1], s_apb_pwdata[3]};
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot selection
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      snap_func_reg <= 8'd0;
      snap_word_reg <= 8'd0;
    end else if (write_now && addr == A_SNAP_SEL) begin
      snap_func_reg <= s_apb_pwdata[7:0];
      snap_word_reg <= s_apb_pwdata[23:16];
    end
  end

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  reg [IRQ_W-1:0] irq_set;
  always @(*) begin
    irq_set                = {IRQ_W{1'b0}};
    irq_set[I_CMD]         = cmd_done;
    irq_set[I_KEY_DONE]    = kw_busy_reg && !kw_busy;
    irq_set[I_KEY_REFUSED] = kw_refused || key_local_refuse;
    irq_set[I_IF_ERROR]    = evt_if_error;
    irq_set[I_STREAM_FAIL] = evt_stream_fail;
    irq_set[I_SCRUB]       = evt_scrub_done;
    irq_set[I_ZERO]        = kz_busy_reg && !kz_busy;
    irq_set[I_LINK]        = link_reset && !link_reset_reg;
    irq_set[I_DOE]         = doe_fw_evt;
    irq_set[I_AER]         = aer_evt;
  end

  always @(posedge clk) begin
    if (rst) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_enable_reg <= {IRQ_W{1'b0}};
      kw_busy_reg    <= 1'b0;
      kz_busy_reg    <= 1'b0;
      link_reset_reg <= 1'b0;
    end else begin
      kw_busy_reg    <= kw_busy;
      kz_busy_reg    <= kz_busy;
      link_reset_reg <= link_reset;
      if (write_now && addr == A_IRQ_STATUS) begin
        irq_status_reg <= (irq_status_reg & ~s_apb_pwdata[IRQ_W-1:0]) | irq_set;
      end else begin
        irq_status_reg <= irq_status_reg | irq_set;
      end
      if (write_now && addr == A_IRQ_ENABLE) begin
        irq_enable_reg <= s_apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign s_apb_prdata  = prdata_reg;
  assign s_apb_pready  = !rst && !snap_wait_reg && !doe_wait_reg;
  assign s_apb_pslverr = access && pslverr_reg;
  assign irq           = !rst && |(irq_status_reg & irq_enable_reg);
  assign cmd_valid     = cmd_valid_reg;
  assign cmd_op        = cmd_op_reg;
  assign cmd_func      = cmd_func_reg;
  assign cmd_stream    = cmd_stream_reg;
  assign cmd_arg       = cmd_arg_reg;
  assign kw_valid      = kw_valid_reg;
  assign kw_dir        = kw_dir_reg;
  assign kw_key        = kw_key_reg;
  assign kw_data       = key_data_reg;
  assign kw_ctr        = key_ctr_reg;
  assign snap_rd_valid = snap_wait_reg;
  assign snap_rd_func  = snap_func_reg[FUNC_W-1:0];
  assign snap_rd_word  = snap_word_reg[2:0];
  assign doe_fw_valid  = doe_valid_reg;
  assign doe_fw_write  = doe_write_reg;
  assign doe_fw_addr   = doe_addr_reg;
  assign doe_fw_wdata  = doe_wdata_reg;

endmodule
