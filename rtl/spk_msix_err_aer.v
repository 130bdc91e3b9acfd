// ============================================================================
// spk_msix_err_aer.v : AER registers, error logging and message pending
// ============================================================================
`include "spk_defs.vh"

module spk_msix_err_aer #(
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter EVT_N  = 6
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // error events
    input wire [       EVT_N-1:0] evt_valid,
    input wire [EVT_N*FUNC_W-1:0] evt_func,
    input wire [     EVT_N*4-1:0] evt_code,
    input wire [   EVT_N*128-1:0] evt_hdr,

    // configuration access to the capability
    input  wire              aer_cfg_valid,
    input  wire              aer_cfg_write,
    input  wire [FUNC_W-1:0] aer_cfg_func,
    input  wire [       3:0] aer_cfg_reg,
    input  wire [       3:0] aer_cfg_be,
    input  wire [      31:0] aer_cfg_data,
    output reg               aer_cfg_done,
    output reg  [      31:0] aer_cfg_rdata,

    // status bits of PCI_STATUS and PCI_EXP_DEVSTA
    input  wire                sta_clr_valid,
    input  wire [  FUNC_W-1:0] sta_clr_func,
    input  wire [         4:0] sta_clr_pci,
    input  wire [         2:0] sta_clr_devsta,
    output wire [FUNC_N*5-1:0] err_pci_status,
    output wire [FUNC_N*3-1:0] err_devsta,

    // function state
    input wire                cfg_vf_en,
    input wire [        15:0] cfg_num_vfs,
    input wire [FUNC_N*4-1:0] cfg_err_en,
    input wire                cfg_serr_en,
    input wire [  FUNC_N-1:0] if_fence,
    input wire                func_reset_valid,
    input wire [  FUNC_W-1:0] func_reset_func,
    input wire                vf_reset_all,

    // error messages
    output reg  msg_valid,
    input  wire msg_ready,
    output reg  msg_fatal,

    // firmware summary
    output reg aer_evt
);

  // --------------------------------------------------------------------------
  // Implemented bits
  // --------------------------------------------------------------------------

  // Bit k of a packed register is uncorrectable status bit UNC_POS[k]
  localparam BIT_N = 7;
  localparam [2:0] K_POISON = 3'd0;
  localparam [2:0] K_TIMEOUT = 3'd1;
  localparam [2:0] K_ABORT = 3'd2;
  localparam [2:0] K_UNX = 3'd3;
  localparam [2:0] K_MALF = 3'd4;
  localparam [2:0] K_UNSUP = 3'd5;
  localparam [2:0] K_IDE = 3'd6;
  localparam [BIT_N-1:0] SEV_RESET = 7'b0010000;

  // PCI_STATUS bits [15:11] and PCI_EXP_DEVSTA bits [3:1]
  localparam P_SIG_TA = 0;
  localparam P_REC_TA = 1;
  localparam P_REC_MA = 2;
  localparam P_SIG_SE = 3;
  localparam P_PARITY = 4;
  localparam D_NFED = 0;
  localparam D_FED = 1;
  localparam D_URD = 2;

  // Error reporting enables of PCI_EXP_DEVCTL
  localparam E_NFERE = 1;
  localparam E_FERE = 2;
  localparam E_URRE = 3;

  integer f;
  integer l;
  integer j;

  function [4:0] unc_pos(input [2:0] k);
    case (k)
      K_POISON: unc_pos = 5'd12;
      K_TIMEOUT: unc_pos = 5'd14;
      K_ABORT: unc_pos = 5'd15;
      K_UNX: unc_pos = 5'd16;
      K_MALF: unc_pos = 5'd18;
      K_UNSUP: unc_pos = 5'd20;
      default: unc_pos = 5'd28;
    endcase
  endfunction

  function [31:0] expand(input [BIT_N-1:0] bits);
    integer k;
    begin
      expand = 32'd0;
      for (k = 0; k < BIT_N; k = k + 1) begin
        expand[unc_pos(k[2:0])] = bits[k];
      end
    end
  endfunction

  function [BIT_N-1:0] pack(input [31:0] value);
    integer k;
    begin
      for (k = 0; k < BIT_N; k = k + 1) begin
        pack[k] = value[unc_pos(k[2:0])];
      end
    end
  endfunction

  // Bit k of a packed register, zero past the implemented bits
  function bit_at(input [BIT_N-1:0] bits, input [2:0] k);
    integer n;
    begin
      bit_at = 1'b0;
      for (n = 0; n < BIT_N; n = n + 1) begin
        if (k == n[2:0]) bit_at = bits[n];
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Event register
  // --------------------------------------------------------------------------
  // Each lane is decoded before its register, into its kind as one bit, its
  // PCI status bits and its function as one bit, to keep the decode off the
  // logging paths of every function. An AER event that names a function
  // that does not exist is logged in the PF.
  reg [      FUNC_N-1:0] func_exists;
  reg [       EVT_N-1:0] lane_aer;
  reg [     EVT_N*3-1:0] lane_k;
  reg [ EVT_N*BIT_N-1:0] lane_kind;
  reg [     EVT_N*5-1:0] lane_pci;
  reg [EVT_N*FUNC_N-1:0] lane_func;
  reg [       EVT_N-1:0] lane_known;

  always @* begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      func_exists[f] = (f == 0) || (cfg_vf_en && (f <= cfg_num_vfs));
    end
    for (l = 0; l < EVT_N; l = l + 1) begin
      lane_aer[l]    = evt_valid[l];
      lane_k[l*3+:3] = K_UNSUP;
      case (evt_code[l*4+:4])
        `SPK_EVT_UR: lane_k[l*3+:3] = K_UNSUP;
        `SPK_EVT_CA_SENT, `SPK_EVT_MMIO_WR: lane_k[l*3+:3] = K_ABORT;
        `SPK_EVT_UNX_CPL: lane_k[l*3+:3] = K_UNX;
        `SPK_EVT_MALF: lane_k[l*3+:3] = K_MALF;
        `SPK_EVT_POISON: lane_k[l*3+:3] = K_POISON;
        `SPK_EVT_TIMEOUT: lane_k[l*3+:3] = K_TIMEOUT;
        `SPK_EVT_IDE: lane_k[l*3+:3] = K_IDE;
        default: lane_aer[l] = 1'b0;
      endcase
      for (j = 0; j < BIT_N; j = j + 1) begin
        lane_kind[l*BIT_N+j] = lane_k[l*3+:3] == j[2:0];
      end
      lane_pci[l*5+:5] = 5'd0;
      case (evt_code[l*4+:4])
        `SPK_EVT_CA_SENT: lane_pci[l*5+P_SIG_TA] = 1'b1;
        `SPK_EVT_POISON: lane_pci[l*5+P_PARITY] = 1'b1;
        `SPK_EVT_RX_UR: lane_pci[l*5+P_REC_MA] = 1'b1;
        `SPK_EVT_RX_CA: lane_pci[l*5+P_REC_TA] = 1'b1;
        default: ;
      endcase
      lane_known[l] = 1'b0;
      for (f = 0; f < FUNC_N; f = f + 1) begin
        lane_func[l*FUNC_N+f] = evt_valid[l] && evt_func[l*FUNC_W+:FUNC_W] == f[FUNC_W-1:0];
        if (func_exists[f] && lane_func[l*FUNC_N+f]) lane_known[l] = 1'b1;
        else if (lane_aer[l]) lane_func[l*FUNC_N+f] = 1'b0;
      end
      if (lane_aer[l] && !lane_known[l]) lane_func[l*FUNC_N] = 1'b1;
    end
  end

  reg [       EVT_N-1:0] ev_aer_reg;
  reg [     EVT_N*3-1:0] ev_k_reg;
  reg [ EVT_N*BIT_N-1:0] ev_kind_reg;
  reg [     EVT_N*5-1:0] ev_pci_reg;
  reg [EVT_N*FUNC_N-1:0] ev_func_reg;
  reg [   EVT_N*128-1:0] ev_hdr_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      ev_aer_reg  <= {EVT_N{1'b0}};
      ev_func_reg <= {EVT_N * FUNC_N{1'b0}};
    end else begin
      ev_aer_reg  <= lane_aer;
      ev_func_reg <= lane_func;
    end
    ev_k_reg    <= lane_k;
    ev_kind_reg <= lane_kind;
    ev_pci_reg  <= lane_pci;
    ev_hdr_reg  <= evt_hdr;
  end

  // --------------------------------------------------------------------------
  // Registers of every function
  // --------------------------------------------------------------------------
  reg [BIT_N-1:0] status_reg[0:FUNC_N-1];
  reg [BIT_N-1:0] mask_reg[0:FUNC_N-1];
  reg [BIT_N-1:0] sev_reg[0:FUNC_N-1];
  reg [2:0] fep_reg[0:FUNC_N-1];
  reg [FUNC_N-1:0] fep_set_reg;
  reg [127:0] log_reg[0:FUNC_N-1];
  reg [FUNC_N-1:0] pend_nf_reg;
  reg [FUNC_N-1:0] pend_fat_reg;
  reg [FUNC_N*5-1:0] pci_reg;
  reg [FUNC_N*3-1:0] devsta_reg;

  // Configuration write decode
  wire [31:0] cfg_mask_be = {
    {8{aer_cfg_be[3]}}, {8{aer_cfg_be[2]}}, {8{aer_cfg_be[1]}}, {8{aer_cfg_be[0]}}
  };
  wire [BIT_N-1:0] cfg_bits = pack(aer_cfg_data & cfg_mask_be);
  wire [BIT_N-1:0] cfg_keep = pack(~cfg_mask_be);
  wire cfg_wr = aer_cfg_valid && aer_cfg_write;
  wire wr_status = cfg_wr && aer_cfg_reg == 4'd1;
  wire wr_mask = cfg_wr && aer_cfg_reg == 4'd2;
  wire wr_sev = cfg_wr && aer_cfg_reg == 4'd3;

  // --------------------------------------------------------------------------
  // Logging
  // --------------------------------------------------------------------------
  reg [BIT_N-1:0] status_next[0:FUNC_N-1];
  reg [BIT_N-1:0] status_cleared;
  reg [BIT_N-1:0] hit_bits;
  reg first_found;
  reg [2:0] first_k;
  reg [127:0] first_hdr;
  reg want_nf;
  reg want_fat;
  reg set_se;
  reg [4:0] pci_set;
  reg [2:0] devsta_set;
  reg fatal;
  reg class_en;
  reg [2:0] k;
  reg [FUNC_N-1:0] log_take;
  reg [2:0] log_k[0:FUNC_N-1];
  reg [127:0] log_hdr[0:FUNC_N-1];
  reg [FUNC_N-1:0] nf_set;
  reg [FUNC_N-1:0] fat_set;
  reg [FUNC_N*5-1:0] pci_next;
  reg [FUNC_N*3-1:0] devsta_next;
  reg is_reset;

  always @* begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      status_cleared = status_reg[f];
      if (wr_status && aer_cfg_func == f[FUNC_W-1:0]) begin
        status_cleared = status_reg[f] & ~cfg_bits;
      end
      hit_bits    = {BIT_N{1'b0}};
      first_found = 1'b0;
      first_k     = 3'd0;
      first_hdr   = 128'd0;
      want_nf     = 1'b0;
      want_fat    = 1'b0;
      set_se      = 1'b0;
      pci_set     = 5'd0;
      devsta_set  = 3'd0;
      for (l = EVT_N - 1; l >= 0; l = l - 1) begin
        k = ev_k_reg[l*3+:3];
        fatal = |(sev_reg[f] & ev_kind_reg[l*BIT_N+:BIT_N]);
        class_en = (fatal ? cfg_err_en[f*4+E_FERE] : cfg_err_en[f*4+E_NFERE]) || cfg_serr_en;
        if (k == K_UNSUP) class_en = class_en && cfg_err_en[f*4+E_URRE];
        if (ev_func_reg[l*FUNC_N+f]) begin
          if (ev_aer_reg[l]) begin
            hit_bits = hit_bits | ev_kind_reg[l*BIT_N+:BIT_N];
            devsta_set[fatal?D_FED : D_NFED] = 1'b1;
            if (k == K_UNSUP) devsta_set[D_URD] = 1'b1;
            if (!(|(mask_reg[f] & ev_kind_reg[l*BIT_N+:BIT_N]))) begin
              first_found = 1'b1;
              first_k     = k;
              first_hdr   = ev_hdr_reg[l*128+:128];
              if (class_en && !if_fence[f]) begin
                if (fatal) want_fat = 1'b1;
                else want_nf = 1'b1;
                if (cfg_serr_en) set_se = 1'b1;
              end
            end
          end
          pci_set = pci_set | ev_pci_reg[l*5+:5];
        end
      end
      if (set_se) pci_set[P_SIG_SE] = 1'b1;

      status_next[f] = status_cleared | hit_bits;
      log_take[f] = first_found && !(fep_set_reg[f] && bit_at(status_cleared, fep_reg[f]));
      log_k[f] = first_k;
      log_hdr[f] = first_hdr;
      nf_set[f] = want_nf;
      fat_set[f] = want_fat;

      // Status bits, with a set winning over a clear in the same cycle
      is_reset = (func_reset_valid && func_reset_func == f[FUNC_W-1:0]) || (vf_reset_all && f != 0);
      pci_next[f*5+:5] = pci_reg[f*5+:5];
      devsta_next[f*3+:3] = devsta_reg[f*3+:3];
      if (sta_clr_valid && sta_clr_func == f[FUNC_W-1:0]) begin
        pci_next[f*5+:5]    = pci_next[f*5+:5] & ~sta_clr_pci;
        devsta_next[f*3+:3] = devsta_next[f*3+:3] & ~sta_clr_devsta;
      end
      if (is_reset) begin
        pci_next[f*5+:5]    = 5'd0;
        devsta_next[f*3+:3] = 3'd0;
      end
      pci_next[f*5+:5]    = pci_next[f*5+:5] | pci_set;
      devsta_next[f*3+:3] = devsta_next[f*3+:3] | devsta_set;
    end
  end

  // --------------------------------------------------------------------------
  // Sticky registers
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      if (rst) begin
        status_reg[f] <= {BIT_N{1'b0}};
        mask_reg[f]   <= {BIT_N{1'b0}};
        sev_reg[f]    <= SEV_RESET;
        fep_reg[f]    <= 3'd0;
        fep_set_reg[f] <= 1'b0;
        log_reg[f]    <= 128'd0;
      end else begin
        status_reg[f] <= status_next[f];
        if (wr_mask && aer_cfg_func == f[FUNC_W-1:0]) begin
          mask_reg[f] <= (mask_reg[f] & cfg_keep) | cfg_bits;
        end
        if (wr_sev && aer_cfg_func == f[FUNC_W-1:0]) begin
          sev_reg[f] <= (sev_reg[f] & cfg_keep) | cfg_bits;
        end
        if (log_take[f]) begin
          fep_reg[f]     <= log_k[f];
          fep_set_reg[f] <= 1'b1;
          log_reg[f]     <= log_hdr[f];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status bits and message pending
  // --------------------------------------------------------------------------
  wire [FUNC_N-1:0] msg_clear_nf;
  wire [FUNC_N-1:0] msg_clear_fat;
  reg  [FUNC_N-1:0] func_reset_vec;

  always @* begin
    for (f = 0; f < FUNC_N; f = f + 1) begin
      func_reset_vec[f] = (func_reset_valid && func_reset_func == f[FUNC_W-1:0]) ||
          (vf_reset_all && f != 0);
    end
  end

  always @(posedge clk) begin
    if (rst || link_reset) begin
      pci_reg      <= {(FUNC_N * 5) {1'b0}};
      devsta_reg   <= {(FUNC_N * 3) {1'b0}};
      pend_nf_reg  <= {FUNC_N{1'b0}};
      pend_fat_reg <= {FUNC_N{1'b0}};
      aer_evt      <= 1'b0;
    end else begin
      pci_reg      <= pci_next;
      devsta_reg   <= devsta_next;
      pend_nf_reg  <= ((pend_nf_reg & ~msg_clear_nf) | nf_set) & ~if_fence & ~func_reset_vec;
      pend_fat_reg <= ((pend_fat_reg & ~msg_clear_fat) | fat_set) & ~if_fence & ~func_reset_vec;
      aer_evt      <= |ev_aer_reg;
    end
  end

  assign err_pci_status = pci_reg;
  assign err_devsta     = devsta_reg;

  // --------------------------------------------------------------------------
  // Message select
  // --------------------------------------------------------------------------
  // The lowest function with a pending message is loaded, fatal first. The
  // pick runs with its last pick fixed at the top function, so it searches
  // from function 0 as a tree.
  wire              next_found;
  wire [FUNC_W-1:0] next_func;
  wire              next_fatal = pend_fat_reg[next_func];
  wire              load = next_found && (!msg_valid || msg_ready);

  spk_msix_err_rr #(
      .N(FUNC_N),
      .W(FUNC_W)
  ) u_msg_pick (
      .req  (pend_nf_reg | pend_fat_reg),
      .last ({FUNC_W{1'b1}}),
      .found(next_found),
      .index(next_func)
  );

  assign msg_clear_nf  = (load && !next_fatal) ? ({{(FUNC_N - 1) {1'b0}}, 1'b1} << next_func) :
      {FUNC_N{1'b0}};
  assign msg_clear_fat = (load && next_fatal) ? ({{(FUNC_N - 1) {1'b0}}, 1'b1} << next_func) :
      {FUNC_N{1'b0}};

  always @(posedge clk) begin
    if (rst || link_reset) begin
      msg_valid <= 1'b0;
      msg_fatal <= 1'b0;
    end else if (load) begin
      msg_valid <= 1'b1;
      msg_fatal <= next_fatal;
    end else if (msg_ready) begin
      msg_valid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Configuration read
  // --------------------------------------------------------------------------
  reg              rd_valid_reg;
  reg [FUNC_W-1:0] rd_func_reg;
  reg [       3:0] rd_reg_reg;
  reg [      31:0] rd_value;
  reg [     127:0] rd_log;

  always @(posedge clk) begin
    if (rst) begin
      rd_valid_reg <= 1'b0;
      aer_cfg_done <= 1'b0;
    end else begin
      rd_valid_reg <= aer_cfg_valid;
      aer_cfg_done <= rd_valid_reg;
    end
    rd_func_reg   <= aer_cfg_func;
    rd_reg_reg    <= aer_cfg_reg;
    aer_cfg_rdata <= rd_value;
  end

  always @* begin
    rd_log = log_reg[rd_func_reg];
    case (rd_reg_reg)
      4'd0:    rd_value = (rd_func_reg == {FUNC_W{1'b0}}) ? 32'h14020001 : 32'h00020001;
      4'd1:    rd_value = expand(status_reg[rd_func_reg]);
      4'd2:    rd_value = expand(mask_reg[rd_func_reg]);
      4'd3:    rd_value = expand(sev_reg[rd_func_reg]);
      4'd6:    rd_value = fep_set_reg[rd_func_reg] ? {27'd0, unc_pos(fep_reg[rd_func_reg])} : 32'd0;
      4'd7:    rd_value = rd_log[31:0];
      4'd8:    rd_value = rd_log[63:32];
      4'd9:    rd_value = rd_log[95:64];
      4'd10:   rd_value = rd_log[127:96];
      default: rd_value = 32'd0;
    endcase
  end

endmodule
