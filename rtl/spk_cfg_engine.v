// ============================================================================
// spk_cfg_engine.v : configuration request, reset and snapshot engine
// ============================================================================
`include "spk_defs.vh"

module spk_cfg_engine #(
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter DATA_W = `SPK_DATA_W
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // configuration requests from the router
    input  wire                 cfg_req_valid,
    output wire                 cfg_req_ready,
    input  wire                 cfg_req_write,
    input  wire [   FUNC_W-1:0] cfg_req_func,
    input  wire [          9:0] cfg_req_reg,
    input  wire [          3:0] cfg_req_be,
    input  wire [         31:0] cfg_req_data,
    input  wire [         15:0] cfg_req_reqid,
    input  wire [          7:0] cfg_req_tag,
    input  wire [          2:0] cfg_req_attr,
    input  wire [          2:0] cfg_req_tc,
    input  wire [`SPK_WF_W-1:0] cfg_req_wf,
    input  wire [          7:0] cfg_req_bus,

    // completions to the transmit completion queue
    output wire              cfg_cpl_tx_valid,
    input  wire              cfg_cpl_tx_ready,
    output wire [FUNC_W-1:0] cfg_cpl_tx_func,
    output wire [     127:0] cfg_cpl_tx_hdr,
    output wire              cfg_cpl_tx_h4,
    output wire [      10:0] cfg_cpl_tx_len_dw,
    output wire [DATA_W-1:0] cfg_cpl_tx_data,
    output wire              cfg_cpl_tx_data_valid,
    input  wire              cfg_cpl_tx_data_ready,
    output wire              cfg_cpl_tx_data_last,

    // resets, snapshots and events
    output wire              flr_evt_valid,
    output wire [FUNC_W-1:0] flr_evt_func,
    output wire              vfe_clear_evt,
    input  wire              flr_reset_valid,
    input  wire [FUNC_W-1:0] flr_reset_func,
    output wire              flr_reset_ready,
    input  wire              snap_req_valid,
    input  wire [FUNC_W-1:0] snap_req_func,
    output wire              snap_req_ready,
    output wire [FUNC_N-1:0] req_busy,
    output wire              reset_pend,
    output wire              func_reset_valid,
    output wire [FUNC_W-1:0] func_reset_func,
    input  wire              snap_rd_valid,
    input  wire [FUNC_W-1:0] snap_rd_func,
    input  wire [       2:0] snap_rd_word,
    output wire              snap_rd_done,
    output wire [      31:0] snap_rd_data,

    // AER and DOE capabilities
    output wire              aer_cfg_valid,
    output wire              aer_cfg_write,
    output wire [FUNC_W-1:0] aer_cfg_func,
    output wire [       3:0] aer_cfg_reg,
    output wire [       3:0] aer_cfg_be,
    output wire [      31:0] aer_cfg_data,
    input  wire              aer_cfg_done,
    input  wire [      31:0] aer_cfg_rdata,
    output wire              doe_cfg_valid,
    output wire              doe_cfg_write,
    output wire [       2:0] doe_cfg_reg,
    output wire [       3:0] doe_cfg_be,
    output wire [      31:0] doe_cfg_data,
    input  wire              doe_cfg_done,
    input  wire [      31:0] doe_cfg_rdata,

    // error status clears
    output wire              sta_clr_valid,
    output wire [FUNC_W-1:0] sta_clr_func,
    output wire [       4:0] sta_clr_pci,
    output wire [       2:0] sta_clr_devsta,

    // operated request, to the register file and the read image
    output wire                 write_cycle,
    output wire [   FUNC_W-1:0] op_func,
    output wire                 op_write,
    output wire [          9:0] op_reg,
    output wire [          3:0] op_be,
    output wire [         31:0] op_data,
    output wire [`SPK_WF_W-1:0] op_wf,
    output wire [          7:0] op_bus,
    output wire                 reset_valid,
    output wire [   FUNC_W-1:0] reset_func,
    output wire [         15:0] row_gen,

    // register file and read image, BARs in 64 KiB units
    input wire                 apply,
    input wire                 capture,
    input wire                 vfe_clear,
    input wire                 flr_write,
    input wire                 flr_in_error,
    input wire [         31:0] read_image,
    input wire [         11:0] devctl_locked,
    input wire                 sel_pf,
    input wire                 sel_bm,
    input wire [          4:0] sel_dc2,
    input wire [         47:0] sel_vf_base,
    input wire [          7:0] bus,
    input wire                 pf_mem_en,
    input wire [         47:0] pf_base,
    input wire                 vf_en,
    input wire                 vf_mse,
    input wire                 ari,
    input wire [         15:0] num_vfs,
    input wire [         10:0] page_size,
    input wire [         47:0] vf_base
);

  localparam ROW_W = 16;
  localparam SNAP_W = 256;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam [9:0] R_COMMAND = 10'h001;
  localparam [9:0] R_DEVCTL = 10'h012;

  // Forwarded ranges: AER 0x100 to 0x13F, DOE 0x180 to 0x197
  localparam [5:0] AER_BLOCK = 6'h04;
  localparam [6:0] DOE_BLOCK = 7'h0C;
  localparam [2:0] DOE_LAST = 3'd5;

  // Engine states
  localparam [3:0] E_IDLE = 4'd0;
  localparam [3:0] E_SWEEP_RD = 4'd1;
  localparam [3:0] E_SWEEP_WR = 4'd2;
  localparam [3:0] E_REQ_RD = 4'd3;
  localparam [3:0] E_REQ_EX = 4'd4;
  localparam [3:0] E_CPL = 4'd5;
  localparam [3:0] E_SNAP_RD = 4'd6;
  localparam [3:0] E_SNAP_WR = 4'd7;
  localparam [3:0] E_SRD_RD = 4'd8;
  localparam [3:0] E_SRD_OUT = 4'd9;
  localparam [3:0] E_EXT = 4'd10;

  // --------------------------------------------------------------------------
  // Engine registers
  // --------------------------------------------------------------------------
  reg [          3:0] eng_reg;
  reg [   FUNC_W-1:0] op_func_reg;
  reg                 op_write_reg;
  reg [          9:0] op_reg_reg;
  reg [          3:0] op_be_reg;
  reg [         31:0] op_data_reg;
  reg [         15:0] op_reqid_reg;
  reg [          7:0] op_tag_reg;
  reg [          2:0] op_attr_reg;
  reg [          2:0] op_tc_reg;
  reg [`SPK_WF_W-1:0] op_wf_reg;
  reg [          7:0] op_bus_reg;
  reg [          2:0] op_word_reg;

  reg                 sweep_pend_reg;
  reg                 sweep_keep_reg;
  reg [   FUNC_W-1:0] sweep_idx_reg;
  reg [   FUNC_W-1:0] sweep_hi_reg;

  reg                 cpl_hdr_pend_reg;
  reg                 cpl_data_pend_reg;
  reg [        127:0] cpl_hdr_reg;
  reg [         31:0] cpl_data_reg;

  reg                 flr_evt_reg;
  reg                 error_reset_pend_reg;
  reg [   FUNC_W-1:0] error_reset_func_reg;
  reg                 srd_done_reg;
  reg [         31:0] srd_data_reg;
  reg [   FUNC_N-1:0] snap_valid_reg;
  reg                 srd_valid_reg;
  reg                 func_reset_reg;
  reg [   FUNC_W-1:0] func_reset_func_reg;
  reg                 aer_valid_reg;
  reg                 doe_valid_reg;
  reg                 ext_doe_reg;
  reg                 sta_clr_reg;
  reg [          4:0] sta_clr_pci_reg;
  reg [          2:0] sta_clr_devsta_reg;

  // --------------------------------------------------------------------------
  // Request priority
  // --------------------------------------------------------------------------
  wire idle = eng_reg == E_IDLE;
  wire engine_open = idle && !sweep_pend_reg && !link_reset;
  wire flr_open = engine_open && !error_reset_pend_reg;
  wire snap_open = flr_open && !flr_reset_valid;
  wire srd_open = snap_open && !snap_req_valid && !srd_done_reg;
  wire req_open = srd_open && !snap_rd_valid;
  wire reset_take = engine_open && (error_reset_pend_reg || flr_reset_valid);
  wire [FUNC_W-1:0] reset_func_now = error_reset_pend_reg ? error_reset_func_reg : flr_reset_func;
  wire snap_take = snap_open && snap_req_valid;

  // A write keeps its function busy until its completion is queued. A read
  // never makes its function busy.
  wire req_active = eng_reg == E_REQ_RD || eng_reg == E_REQ_EX || eng_reg == E_EXT ||
      eng_reg == E_CPL;
  wire srd_take = srd_open && snap_rd_valid;
  wire req_take = req_open && cfg_req_valid;

  // --------------------------------------------------------------------------
  // Row and snapshot RAMs
  // --------------------------------------------------------------------------
  // The row RAM holds the lock generation of each function
  reg               row_en;
  reg               row_we;
  reg  [FUNC_W-1:0] row_addr;
  reg  [ ROW_W-1:0] row_wdata;
  wire [ ROW_W-1:0] row_rdata;

  spk_ram_sp #(
      .WIDTH(ROW_W),
      .DEPTH(FUNC_N)
  ) u_rows (
      .clk  (clk),
      .en   (row_en),
      .we   (row_we),
      .addr (row_addr),
      .wdata(row_wdata),
      .rdata(row_rdata)
  );

  // Eight snapshot words per function
  reg               snap_en;
  reg               snap_we;
  reg  [FUNC_W-1:0] snap_addr;
  reg  [SNAP_W-1:0] snap_wdata;
  wire [SNAP_W-1:0] snap_rdata;

  spk_ram_sp #(
      .WIDTH(SNAP_W),
      .DEPTH(FUNC_N)
  ) u_snap (
      .clk  (clk),
      .en   (snap_en),
      .we   (snap_we),
      .addr (snap_addr),
      .wdata(snap_wdata),
      .rdata(snap_rdata)
  );

  // The snapshot RAM has no reset, so a function reads zero until its first
  // LOCK after rst. link_reset keeps the flags together with the words.
  always @(posedge clk) begin
    if (rst) begin
      snap_valid_reg <= {FUNC_N{1'b0}};
    end else if (snap_we) begin
      snap_valid_reg[snap_addr] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // AER and DOE accesses
  // --------------------------------------------------------------------------
  wire        aer_hit = op_reg_reg[9:4] == AER_BLOCK;
  wire        doe_hit = sel_pf && op_reg_reg[9:3] == DOE_BLOCK && op_reg_reg[2:0] <= DOE_LAST;
  wire        ext_issue = (aer_hit || doe_hit) && (!op_write_reg || apply);
  wire        ext_done = ext_doe_reg ? doe_cfg_done : aer_cfg_done;
  wire [31:0] ext_rdata = ext_doe_reg ? doe_cfg_rdata : aer_cfg_rdata;

  // Error status W1C, forwarded to the error unit
  wire [4:0] clr_pci = (op_reg_reg == R_COMMAND && op_be_reg[3]) ? op_data_reg[31:27] : 5'd0;
  wire [2:0] clr_devsta = (op_reg_reg == R_DEVCTL && op_be_reg[2]) ? op_data_reg[19:17] : 3'd0;

  // Raised in the cycle the VFs are reset by a VF Enable clear or a PF reset,
  // so tdi moves locked VFs to ERROR and ends their assignments on the same edge
  wire vfe_clear_now = eng_reg == E_REQ_EX && !rst && !link_reset && vfe_clear;
  wire pf_reset_now = reset_take && reset_func_now == {FUNC_W{1'b0}} && !rst;

  // --------------------------------------------------------------------------
  // Completion header, wire byte order
  // --------------------------------------------------------------------------
  wire [7:0] cpl_fmt_type = op_write_reg ? 8'h0A : 8'h4A;
  wire [127:0] cpl_header = {
    32'd0,
    8'h00,
    op_tag_reg,
    op_reqid_reg[7:0],
    op_reqid_reg[15:8],
    8'h04,
    8'h00,
    {{(8 - FUNC_W) {1'b0}}, op_func_reg},
    (capture ? op_bus_reg : bus),
    {7'd0, !op_write_reg},
    {2'b00, op_attr_reg[1:0], 4'h0},
    {1'b0, op_tc_reg, 1'b0, op_attr_reg[2], 2'b00},
    cpl_fmt_type
  };

  // --------------------------------------------------------------------------
  // Snapshot image
  // --------------------------------------------------------------------------
  wire [15:0] gen_next = row_gen + 16'd1;
  wire [15:0] sriov_ctrl_image = {11'd0, ari, vf_mse, 2'b00, vf_en};
  wire [47:0] own_base = sel_pf ? pf_base : sel_vf_base;
  wire [SNAP_W-1:0] snap_image = {
    vf_base[47:16],
    vf_base[15:0],
    16'h0004,
    21'd0,
    page_size,
    num_vfs,
    sriov_ctrl_image,
    own_base[47:16],
    own_base[15:0],
    16'h0004,
    11'd0,
    sel_dc2,
    devctl_locked,
    4'h0,
    gen_next,
    6'd0,
    sel_bm,
    (sel_pf ? pf_mem_en : vf_mse),
    bus
  };

  // --------------------------------------------------------------------------
  // RAM ports
  // --------------------------------------------------------------------------
  wire sweep_last = sweep_idx_reg == sweep_hi_reg;
  wire cpl_done = (!cpl_hdr_pend_reg || cfg_cpl_tx_ready) &&
      (!cpl_data_pend_reg || cfg_cpl_tx_data_ready);

  always @(*) begin
    row_en     = 1'b0;
    row_we     = 1'b0;
    row_addr   = op_func_reg;
    row_wdata  = row_gen;
    snap_en    = 1'b0;
    snap_we    = 1'b0;
    snap_addr  = op_func_reg;
    snap_wdata = snap_image;
    case (eng_reg)
      E_SWEEP_RD: begin
        row_en   = 1'b1;
        row_addr = sweep_idx_reg;
      end
      E_SWEEP_WR: begin
        row_en    = 1'b1;
        row_we    = 1'b1;
        row_addr  = sweep_idx_reg;
        row_wdata = sweep_keep_reg ? row_gen : 16'd0;
      end
      E_REQ_RD, E_SNAP_RD: begin
        row_en = 1'b1;
      end
      E_SNAP_WR: begin
        row_en    = 1'b1;
        row_we    = 1'b1;
        row_wdata = gen_next;
        snap_en   = 1'b1;
        snap_we   = 1'b1;
      end
      E_SRD_RD: begin
        snap_en = 1'b1;
      end
      default: begin
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Engine sequence
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || link_reset) begin
      eng_reg              <= E_IDLE;
      sweep_pend_reg       <= 1'b1;
      sweep_keep_reg       <= !rst && (sweep_keep_reg || !sweep_pend_reg);
      sweep_idx_reg        <= {FUNC_W{1'b0}};
      sweep_hi_reg         <= {FUNC_W{1'b1}};
      cpl_hdr_pend_reg     <= 1'b0;
      cpl_data_pend_reg    <= 1'b0;
      flr_evt_reg          <= 1'b0;
      error_reset_pend_reg <= 1'b0;
      srd_done_reg         <= 1'b0;
      func_reset_reg       <= 1'b0;
      aer_valid_reg        <= 1'b0;
      doe_valid_reg        <= 1'b0;
      sta_clr_reg          <= 1'b0;
    end else begin
      flr_evt_reg    <= 1'b0;
      srd_done_reg   <= 1'b0;
      func_reset_reg <= 1'b0;
      aer_valid_reg  <= 1'b0;
      doe_valid_reg  <= 1'b0;
      sta_clr_reg    <= 1'b0;

      case (eng_reg)
        E_IDLE: begin
          if (sweep_pend_reg) begin
            eng_reg <= sweep_keep_reg ? E_SWEEP_RD : E_SWEEP_WR;
          end else if (reset_take) begin
            // The register file resets the function in this cycle
            error_reset_pend_reg <= 1'b0;
            func_reset_reg       <= 1'b1;
            func_reset_func_reg  <= reset_func_now;
            if (reset_func_now == {FUNC_W{1'b0}}) begin
              sweep_idx_reg <= {FUNC_W{1'b0}};
              sweep_hi_reg  <= {FUNC_W{1'b1}};
            end else begin
              sweep_idx_reg <= reset_func_now;
              sweep_hi_reg  <= reset_func_now;
            end
            sweep_keep_reg <= 1'b1;
            eng_reg        <= E_SWEEP_RD;
          end else if (snap_take) begin
            op_func_reg <= snap_req_func;
            eng_reg     <= E_SNAP_RD;
          end else if (srd_take) begin
            op_func_reg <= snap_rd_func;
            op_word_reg <= snap_rd_word;
            eng_reg     <= E_SRD_RD;
          end else if (req_take) begin
            op_func_reg  <= cfg_req_func;
            op_write_reg <= cfg_req_write;
            op_reg_reg   <= cfg_req_reg;
            op_be_reg    <= cfg_req_be;
            op_data_reg  <= cfg_req_data;
            op_reqid_reg <= cfg_req_reqid;
            op_tag_reg   <= cfg_req_tag;
            op_attr_reg  <= cfg_req_attr;
            op_tc_reg    <= cfg_req_tc;
            op_wf_reg    <= cfg_req_wf;
            op_bus_reg   <= cfg_req_bus;
            eng_reg      <= E_REQ_RD;
          end
        end

        E_SWEEP_RD: begin
          eng_reg <= E_SWEEP_WR;
        end

        E_SWEEP_WR: begin
          if (sweep_last) begin
            sweep_pend_reg <= 1'b0;
            eng_reg        <= E_IDLE;
          end else begin
            sweep_idx_reg <= sweep_idx_reg + 1'b1;
            eng_reg       <= sweep_keep_reg ? E_SWEEP_RD : E_SWEEP_WR;
          end
        end

        E_REQ_RD: begin
          eng_reg <= E_REQ_EX;
        end

        E_REQ_EX: begin
          cpl_hdr_reg       <= cpl_header;
          cpl_data_reg      <= read_image;
          cpl_hdr_pend_reg  <= 1'b1;
          cpl_data_pend_reg <= !op_write_reg;
          aer_valid_reg     <= ext_issue && aer_hit;
          doe_valid_reg     <= ext_issue && doe_hit;
          ext_doe_reg       <= doe_hit;
          flr_evt_reg       <= flr_write;
          eng_reg           <= ext_issue ? E_EXT : E_CPL;

          if (apply && (|clr_pci || |clr_devsta)) begin
            sta_clr_reg        <= 1'b1;
            sta_clr_pci_reg    <= clr_pci;
            sta_clr_devsta_reg <= clr_devsta;
          end

          // Initiate FLR in ERROR resets the registers once the completion is out,
          // and tdi keeps ERROR, the fence and the binding
          if (flr_in_error) begin
            error_reset_pend_reg <= 1'b1;
            error_reset_func_reg <= op_func_reg;
          end

          // Clearing VF Enable sweeps the lock generations of every VF
          if (vfe_clear) begin
            sweep_pend_reg <= 1'b1;
            sweep_keep_reg <= 1'b1;
            sweep_idx_reg  <= {{(FUNC_W - 1) {1'b0}}, 1'b1};
            sweep_hi_reg   <= {FUNC_W{1'b1}};
          end
        end

        // AER or DOE answer
        E_EXT: begin
          if (ext_done) begin
            if (!op_write_reg) begin
              cpl_data_reg <= ext_rdata;
            end
            eng_reg <= E_CPL;
          end
        end

        E_CPL: begin
          if (cfg_cpl_tx_ready) begin
            cpl_hdr_pend_reg <= 1'b0;
          end
          if (cfg_cpl_tx_data_ready) begin
            cpl_data_pend_reg <= 1'b0;
          end
          if (cpl_done) begin
            eng_reg <= E_IDLE;
          end
        end

        E_SNAP_RD: begin
          eng_reg <= E_SNAP_WR;
        end

        E_SNAP_WR: begin
          eng_reg <= E_IDLE;
        end

        E_SRD_RD: begin
          srd_valid_reg <= snap_valid_reg[op_func_reg];
          eng_reg       <= E_SRD_OUT;
        end

        E_SRD_OUT: begin
          srd_done_reg <= 1'b1;
          srd_data_reg <= srd_valid_reg ? snap_rdata[op_word_reg*32+:32] : 32'd0;
          eng_reg      <= E_IDLE;
        end

        default: begin
          eng_reg <= E_IDLE;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cfg_req_ready         = req_open;
  assign flr_reset_ready       = flr_open;
  assign snap_req_ready        = snap_open;
  assign reset_pend            = error_reset_pend_reg;
  assign req_busy              = (req_active && op_write_reg) ?
      {{(FUNC_N - 1) {1'b0}}, 1'b1} << op_func_reg : {FUNC_N{1'b0}};
  assign cfg_cpl_tx_valid      = eng_reg == E_CPL && cpl_hdr_pend_reg;
  assign cfg_cpl_tx_func       = op_func_reg;
  assign cfg_cpl_tx_hdr        = cpl_hdr_reg;
  assign cfg_cpl_tx_h4         = 1'b0;
  assign cfg_cpl_tx_len_dw     = {10'd0, !op_write_reg};
  assign cfg_cpl_tx_data       = {{(DATA_W - 32) {1'b0}}, cpl_data_reg};
  assign cfg_cpl_tx_data_valid = eng_reg == E_CPL && cpl_data_pend_reg;
  assign cfg_cpl_tx_data_last  = 1'b1;
  assign flr_evt_valid         = flr_evt_reg;
  assign flr_evt_func          = op_func_reg;
  assign vfe_clear_evt         = vfe_clear_now || pf_reset_now;
  assign snap_rd_done          = srd_done_reg;
  assign snap_rd_data          = srd_data_reg;
  assign func_reset_valid      = func_reset_reg;
  assign func_reset_func       = func_reset_func_reg;
  assign aer_cfg_valid         = aer_valid_reg;
  assign aer_cfg_write         = op_write_reg;
  assign aer_cfg_func          = op_func_reg;
  assign aer_cfg_reg           = op_reg_reg[3:0];
  assign aer_cfg_be            = op_be_reg;
  assign aer_cfg_data          = op_data_reg;
  assign doe_cfg_valid         = doe_valid_reg;
  assign doe_cfg_write         = op_write_reg;
  assign doe_cfg_reg           = op_reg_reg[2:0];
  assign doe_cfg_be            = op_be_reg;
  assign doe_cfg_data          = op_data_reg;
  assign sta_clr_valid         = sta_clr_reg;
  assign sta_clr_func          = op_func_reg;
  assign sta_clr_pci           = sta_clr_pci_reg;
  assign sta_clr_devsta        = sta_clr_devsta_reg;
  assign write_cycle           = eng_reg == E_REQ_EX;
  assign op_func               = op_func_reg;
  assign op_write              = op_write_reg;
  assign op_reg                = op_reg_reg;
  assign op_be                 = op_be_reg;
  assign op_data               = op_data_reg;
  assign op_wf                 = op_wf_reg;
  assign op_bus                = op_bus_reg;
  assign reset_valid           = reset_take;
  assign reset_func            = reset_func_now;
  assign row_gen               = row_rdata;

endmodule
