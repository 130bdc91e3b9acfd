// ============================================================================
// spk_top_cover.sv : cover points of the top-level test plan
// ============================================================================
`include "spk_defs.vh"

module spk_top_cover #(
    parameter int DATA_W = `SPK_DATA_W,
    parameter int SEG_N  = `SPK_SEG_N,
    parameter int FUNC_N = `SPK_FUNC_N
) (
    input logic                clk,
    input logic                rst,
    input logic                link_reset,
    input logic [  DATA_W-1:0] s_rx_data,
    input logic                s_rx_valid,
    input logic                s_rx_ready,
    input logic [   SEG_N-1:0] s_rx_sop,
    input logic [   SEG_N-1:0] s_rx_eop,
    input logic [  DATA_W-1:0] m_tx_data,
    input logic                m_tx_valid,
    input logic                m_tx_ready,
    input logic [   SEG_N-1:0] m_tx_sop,
    input logic [   SEG_N-1:0] m_tx_eop,
    input logic [         7:0] tx_fc_ph_limit,
    input logic [         7:0] tx_fc_nph_limit,
    input logic [        11:0] tx_fc_pd_limit,
    input logic [         5:0] tx_fc_inf,
    input logic [         7:0] m_mmio_awlen,
    input logic                m_mmio_awvalid,
    input logic                m_mmio_awready,
    input logic                m_mmio_wlast,
    input logic                m_mmio_wvalid,
    input logic                m_mmio_wready,
    input logic [         1:0] m_mmio_bresp,
    input logic                m_mmio_bvalid,
    input logic                m_mmio_bready,
    input logic [         7:0] m_mmio_arlen,
    input logic                m_mmio_arvalid,
    input logic                m_mmio_arready,
    input logic [         1:0] m_mmio_rresp,
    input logic                m_mmio_rlast,
    input logic                m_mmio_rvalid,
    input logic                m_mmio_rready,
    input logic [         7:0] s_dma_awlen,
    input logic                s_dma_awvalid,
    input logic                s_dma_awready,
    input logic                s_dma_wlast,
    input logic                s_dma_wvalid,
    input logic                s_dma_wready,
    input logic [         1:0] s_dma_bresp,
    input logic                s_dma_bvalid,
    input logic                s_dma_bready,
    input logic [         7:0] s_dma_arlen,
    input logic                s_dma_arvalid,
    input logic                s_dma_arready,
    input logic [         1:0] s_dma_rresp,
    input logic                s_dma_rlast,
    input logic                s_dma_rvalid,
    input logic                s_dma_rready,
    input logic [  FUNC_N-1:0] scrub_req,
    input logic [  FUNC_N-1:0] scrub_ack,
    input logic [  FUNC_N-1:0] dma_busy,
    input logic [  FUNC_N-1:0] dma_axi_busy,
    input logic                rtr_req_waiting,
    input logic [  FUNC_N-1:0] if_rx_hold,
    input logic [         2:0] cmd_state,
    input logic                s_msix_valid,
    input logic                s_msix_ready,
    input logic                s_apb_psel,
    input logic                s_apb_penable,
    input logic                s_apb_pwrite,
    input logic [        15:0] s_apb_paddr,
    input logic [        31:0] s_apb_prdata,
    input logic                s_apb_pready,
    input logic                s_apb_pslverr,
    input logic                irq,
    input longint              rx_held_ph,
    input longint              rx_held_pd,
    input longint              rx_held_nph,
    input longint              rx_held_npd,
    input longint              tx_used_ph,
    input longint              tx_used_pd,
    input longint              tx_used_nph
);

`ifdef SPK_SMALL
  localparam int PD_CREDITS = 256;
  localparam int NPD_CREDITS = 8;
`else
  localparam int PD_CREDITS = 512;
  localparam int NPD_CREDITS = 16;
`endif
  localparam int PH_CREDITS = 32;
  localparam int NPH_CREDITS = 16;
  localparam int SEG_BITS = 256;

  // --------------------------------------------------------------------------
  // Testbench address map
  // --------------------------------------------------------------------------
  // The host places the PF's BAR0 at 0x8000_0000 and the VF BAR at
  // 0x9000_0000 in every top-level test.
  localparam logic [11:0] PF_BAR_TOP = 12'h800;
  localparam logic [7:0] VF_BAR_TOP = 8'h90;

  localparam logic [15:0] REG_CMD_STATUS = 16'h0024;
  localparam logic [15:0] REG_KEY_STATUS = 16'h012C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_STREAM_STATUS = 16'h0400;
  localparam logic [15:0] REG_IF_STATUS = 16'h0800;
  localparam logic [15:0] REG_DOE_STATUS = 16'h1000;

  // --------------------------------------------------------------------------
  // TLP decode
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    KIND_MRD,
    KIND_MWR,
    KIND_CFGRD,
    KIND_CFGWR,
    KIND_CPL,
    KIND_CPLD,
    KIND_MSG,
    KIND_OTHER
  } kind_t;

  typedef struct packed {
    logic       start;
    logic       stream;
    logic       key_set;
    logic       discard;
    logic [7:0] stream_id;
    logic       counter_max;
    kind_t      kind;
    logic [1:0] credit_class;
    logic [9:0] length;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic       poisoned;
    logic [2:0] cpl_status;
    logic [7:0] cpl_tag;
    logic [7:0] req_tag;
    logic [7:0] msg_code;
    logic [31:0] address;
    logic [7:0] cfg_func;
    logic [11:0] cfg_offset;
    logic [31:0] payload;
  } tlp_t;

  localparam logic [1:0] CLASS_P = 2'd0;
  localparam logic [1:0] CLASS_NP = 2'd1;
  localparam logic [1:0] CLASS_CPL = 2'd2;

  function automatic logic [7:0] wire_byte(input logic [SEG_BITS-1:0] segment, input int index);
    return segment[8*index+:8];
  endfunction

  function automatic tlp_t decode(input logic [SEG_BITS-1:0] segment, input logic start);
    tlp_t tlp;
    int base, body;
    logic [7:0] fmt_type;
    tlp = '0;
    tlp.start = start;
    tlp.stream = wire_byte(segment, 0) == `SPK_PREFIX_TYPE;
    base = tlp.stream ? 12 : 0;
    if (tlp.stream) begin
      tlp.stream_id = wire_byte(segment, 1);
      tlp.key_set = segment[21];
      tlp.discard = segment[20];
      tlp.counter_max = &segment[95:32];
    end
    fmt_type = wire_byte(segment, base);
    tlp.length = {wire_byte(segment, base + 2) [1:0], wire_byte(segment, base + 3)};
    tlp.poisoned = wire_byte(segment, base + 2) [6];
    tlp.first_be = wire_byte(segment, base + 7) [3:0];
    tlp.last_be = wire_byte(segment, base + 7) [7:4];
    tlp.req_tag = wire_byte(segment, base + 6);
    tlp.cpl_status = wire_byte(segment, base + 6) [7:5];
    tlp.cpl_tag = wire_byte(segment, base + 10);
    tlp.msg_code = wire_byte(segment, base + 7);
    body = base + (fmt_type[5] ? 16 : 12);
    tlp.address = {wire_byte(segment, body - 4), wire_byte(segment, body - 3),
                   wire_byte(segment, body - 2), wire_byte(segment, body - 1)};
    tlp.cfg_func = wire_byte(segment, base + 9);
    tlp.cfg_offset = {wire_byte(segment, base + 10) [3:0], wire_byte(segment, base + 11) [7:2],
                      2'b00};
    // Payload DWs of a request are little-endian, wire byte 0 in bits [7:0]
    tlp.payload = {wire_byte(segment, body + 3), wire_byte(segment, body + 2),
                   wire_byte(segment, body + 1), wire_byte(segment, body)};
    case (fmt_type[4:0])
      `SPK_TYPE_MEM: tlp.kind = fmt_type[7] ? KIND_OTHER : fmt_type[6] ? KIND_MWR : KIND_MRD;
      `SPK_TYPE_CFG0: tlp.kind = fmt_type[5] ? KIND_OTHER : fmt_type[6] ? KIND_CFGWR : KIND_CFGRD;
      `SPK_TYPE_CPL: tlp.kind = fmt_type[5] ? KIND_OTHER : fmt_type[6] ? KIND_CPLD : KIND_CPL;
      default:
      tlp.kind = (fmt_type[4:3] == 2'b10 && fmt_type[5] && !fmt_type[7]) ? KIND_MSG : KIND_OTHER;
    endcase
    if (tlp.kind == KIND_CPL || tlp.kind == KIND_CPLD) tlp.credit_class = CLASS_CPL;
    else if (tlp.kind == KIND_MWR || tlp.kind == KIND_MSG) tlp.credit_class = CLASS_P;
    else tlp.credit_class = CLASS_NP;
    return tlp;
  endfunction

  // Function that the testbench's BAR map gives a memory address, FUNC_N if none
  function automatic int bar_function(input logic [31:0] address);
    if (address[31:20] == PF_BAR_TOP) return 0;
    if (address[31:24] == VF_BAR_TOP) return int'(address[23:16]) + 1;
    return FUNC_N;
  endfunction

  tlp_t rx_tlp[SEG_N];
  tlp_t tx_tlp[SEG_N];
  logic rx_beat;
  logic tx_beat;

  always_comb begin
    for (int seg = 0; seg < SEG_N; seg++) begin
      rx_tlp[seg] = decode(s_rx_data[SEG_BITS*seg+:SEG_BITS], s_rx_sop[seg]);
      tx_tlp[seg] = decode(m_tx_data[SEG_BITS*seg+:SEG_BITS], m_tx_sop[seg]);
    end
  end
  assign rx_beat = s_rx_valid && s_rx_ready;
  assign tx_beat = m_tx_valid && m_tx_ready;

  // Any segment of the beat starting a TLP of a kind, clear or on a stream
  function automatic logic rx_start(input kind_t kind, input logic stream);
    logic hit;
    hit = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++)
      hit |= rx_tlp[seg].start && rx_tlp[seg].kind == kind && rx_tlp[seg].stream == stream;
    return rx_beat && hit;
  endfunction

  function automatic logic tx_start(input kind_t kind, input logic stream);
    logic hit;
    hit = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++)
      hit |= tx_tlp[seg].start && tx_tlp[seg].kind == kind && tx_tlp[seg].stream == stream;
    return tx_beat && hit;
  endfunction

  // Single TLP events in any segment of a beat
  logic rx_counter_max;
  logic rx_poisoned_cpl;
  logic rx_flr_pf;
  logic rx_flr_vf;
  logic rx_doe_go;
  logic rx_doe_abort;
  logic tx_discard;
  logic tx_counter_max;
  logic tx_err_nonfatal;
  logic tx_err_fatal;

  always_comb begin
    rx_counter_max = 1'b0;
    rx_poisoned_cpl = 1'b0;
    rx_flr_pf = 1'b0;
    rx_flr_vf = 1'b0;
    rx_doe_go = 1'b0;
    rx_doe_abort = 1'b0;
    tx_discard = 1'b0;
    tx_counter_max = 1'b0;
    tx_err_nonfatal = 1'b0;
    tx_err_fatal = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++) begin
      tlp_t tlp;
      logic cfg_write;
      tlp = rx_tlp[seg];
      cfg_write = rx_beat && tlp.start && tlp.kind == KIND_CFGWR;
      rx_counter_max |= rx_beat && tlp.start && tlp.counter_max;
      rx_poisoned_cpl |= rx_beat && tlp.start && tlp.kind == KIND_CPLD && tlp.poisoned;
      if (cfg_write && tlp.cfg_offset == 12'h048 && tlp.first_be[1] && tlp.payload[15]) begin
        rx_flr_pf |= tlp.cfg_func == 0;
        rx_flr_vf |= tlp.cfg_func != 0;
      end
      if (cfg_write && tlp.cfg_func == 0 && tlp.cfg_offset == 12'h188) begin
        rx_doe_go |= tlp.first_be[3] && tlp.payload[31];
        rx_doe_abort |= tlp.first_be[0] && tlp.payload[0];
      end
      tlp = tx_tlp[seg];
      tx_discard |= tx_beat && tlp.start && tlp.discard;
      tx_counter_max |= tx_beat && tlp.start && tlp.counter_max;
      tx_err_nonfatal |= tx_beat && tlp.start && tlp.kind == KIND_MSG && tlp.msg_code == 8'h31;
      tx_err_fatal |= tx_beat && tlp.start && tlp.kind == KIND_MSG && tlp.msg_code == 8'h33;
    end
  end

  function automatic logic rx_cpl_status(input logic [2:0] status);
    logic hit;
    hit = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++)
      hit |= rx_tlp[seg].start && rx_tlp[seg].credit_class == CLASS_CPL
             && rx_tlp[seg].cpl_status == status;
    return rx_beat && hit;
  endfunction

  function automatic logic tx_cpl_status(input logic [2:0] status);
    logic hit;
    hit = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++)
      hit |= tx_tlp[seg].start && tx_tlp[seg].kind == KIND_CPL && tx_tlp[seg].cpl_status == status;
    return tx_beat && hit;
  endfunction

  // --------------------------------------------------------------------------
  // Stream state across TLPs
  // --------------------------------------------------------------------------
  // Key set of the stream TLP open at each segment boundary, so that a switch
  // in the beat that ends the previous TLP of the same stream can be seen.
  logic       rx_open_stream;
  logic [7:0] rx_open_id;
  logic       rx_open_set;
  logic       tx_open_stream;
  logic [7:0] tx_open_id;
  logic       tx_open_set;
  logic       rx_keyset_switch;
  logic       tx_keyset_switch;
  logic       rx_in_tlp;

  always_comb begin
    rx_keyset_switch = 1'b0;
    tx_keyset_switch = 1'b0;
    if (SEG_N > 1) begin
      rx_keyset_switch = rx_beat && s_rx_eop[0] && rx_open_stream && rx_tlp[SEG_N-1].start
                         && rx_tlp[SEG_N-1].stream && rx_tlp[SEG_N-1].stream_id == rx_open_id
                         && rx_tlp[SEG_N-1].key_set != rx_open_set && !s_rx_sop[0];
      tx_keyset_switch = tx_beat && m_tx_eop[0] && tx_open_stream && tx_tlp[SEG_N-1].start
                         && tx_tlp[SEG_N-1].stream && tx_tlp[SEG_N-1].stream_id == tx_open_id
                         && tx_tlp[SEG_N-1].key_set != tx_open_set && !m_tx_sop[0];
    end
  end

  always @(posedge clk) begin
    if (rst || link_reset) begin
      rx_open_stream <= 1'b0;
      tx_open_stream <= 1'b0;
      rx_in_tlp <= 1'b0;
    end else begin
      if (rx_beat) begin
        logic open;
        open = rx_in_tlp;
        for (int seg = 0; seg < SEG_N; seg++) begin
          if (s_rx_sop[seg]) open = 1'b1;
          if (s_rx_eop[seg]) open = 1'b0;
          if (rx_tlp[seg].start) begin
            rx_open_stream <= rx_tlp[seg].stream;
            rx_open_id <= rx_tlp[seg].stream_id;
            rx_open_set <= rx_tlp[seg].key_set;
          end
        end
        rx_in_tlp <= open;
      end
      if (tx_beat)
        for (int seg = 0; seg < SEG_N; seg++)
          if (tx_tlp[seg].start) begin
            tx_open_stream <= tx_tlp[seg].stream;
            tx_open_id <= tx_tlp[seg].stream_id;
            tx_open_set <= tx_tlp[seg].key_set;
          end
    end
  end

  // --------------------------------------------------------------------------
  // APB reads and firmware view
  // --------------------------------------------------------------------------
  logic        apb_read;
  logic [31:0] read_data;
  logic        if_read;
  logic        stream_read;
  logic        cmd_read;
  logic        doe_read;
  logic [ 1:0] if_state;
  logic [ 2:0] if_cause;
  logic [ 3:0] cmd_status;
  logic [ 3:0] cmd_opcode;
  logic [ 2:0] stream_cause;

  assign apb_read = s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite;
  assign read_data = s_apb_prdata;
  assign if_read = apb_read && s_apb_paddr >= REG_IF_STATUS
                   && s_apb_paddr < REG_IF_STATUS + 16'(4 * FUNC_N);
  assign stream_read = apb_read && s_apb_paddr[15:8] == REG_STREAM_STATUS[15:8];
  assign cmd_read = apb_read && s_apb_paddr == REG_CMD_STATUS && !read_data[0];
  assign doe_read = apb_read && s_apb_paddr == REG_DOE_STATUS;
  assign if_state = read_data[1:0];
  assign if_cause = read_data[18:16];
  assign cmd_status = read_data[7:4];
  assign cmd_opcode = read_data[11:8];
  assign stream_cause = read_data[4:2];

  function automatic logic cmd_ok(input logic [3:0] opcode);
    return cmd_read && cmd_status == `SPK_ST_OK && cmd_opcode == opcode;
  endfunction

  // Lock state of each function as firmware last read it
  logic [FUNC_N-1:0] seen_locked;
  int                if_func;
  assign if_func = int'(s_apb_paddr - REG_IF_STATUS) / 4;

  always @(posedge clk) begin
    if (rst || link_reset) seen_locked <= '0;
    else if (if_read)
      seen_locked[if_func] <= if_state == `SPK_IF_LOCKED || if_state == `SPK_IF_RUN;
  end

  function automatic logic locked_cfgwr(input int klass);
    logic hit;
    hit = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++) begin
      tlp_t tlp;
      logic [11:0] offset;
      logic is_class;
      tlp = rx_tlp[seg];
      offset = tlp.cfg_offset;
      case (klass)
        0: is_class = offset[11:8] == 4'h1 && offset[7:6] == 2'b00 || offset == 12'h048
                      && tlp.first_be[0] && !tlp.first_be[1];
        1: is_class = offset == 12'h000 || offset == 12'h008 || offset == 12'h090;
        default: is_class = offset == 12'h010 || offset == 12'h048 && tlp.first_be[1];
      endcase
      hit |= tlp.start && tlp.kind == KIND_CFGWR && tlp.cfg_func < FUNC_N
             && seen_locked[tlp.cfg_func[$clog2(FUNC_N)-1:0]] && is_class;
    end
    return rx_beat && hit;
  endfunction

  // --------------------------------------------------------------------------
  // MSI-X pending reads
  // --------------------------------------------------------------------------
  // Tags of clear host reads of a PBA, so that the completion that answers
  // one can be matched.
  logic [255:0] pba_tag;
  logic         rx_pba_read;
  logic         tx_pba_pending;
  logic         rx_mask_write;
  logic         tx_msix_message;

  always_comb begin
    rx_pba_read = 1'b0;
    tx_pba_pending = 1'b0;
    rx_mask_write = 1'b0;
    tx_msix_message = 1'b0;
    for (int seg = 0; seg < SEG_N; seg++) begin
      tlp_t tlp;
      int func;
      tlp = rx_tlp[seg];
      func = bar_function(tlp.address);
      if (rx_beat && tlp.start && !tlp.stream && func < FUNC_N) begin
        if (tlp.kind == KIND_MRD && (func == 0 ? tlp.address[19:3] == 17'h1F000
                                               : tlp.address[15:3] == 13'h1E00))
          rx_pba_read = 1'b1;
        if (tlp.kind == KIND_MWR && tlp.address[3:0] == 4'hC && tlp.first_be == 4'hF
            && tlp.payload[0] && (func == 0 ? tlp.address[19:9] == 11'h780
                                            : tlp.address[15:7] == 9'h1C0))
          rx_mask_write = 1'b1;
      end
      tlp = tx_tlp[seg];
      if (tx_beat && tlp.start && !tlp.stream && tlp.kind == KIND_CPLD && pba_tag[tlp.cpl_tag]
          && tlp.payload != 0)
        tx_pba_pending = 1'b1;
      if (tx_beat && tlp.start && tlp.kind == KIND_MWR && tlp.length == 10'd1
          && tlp.first_be == 4'hF && tlp.last_be == 4'h0)
        tx_msix_message = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst || link_reset) pba_tag <= '0;
    else if (rx_beat)
      for (int seg = 0; seg < SEG_N; seg++) begin
        tlp_t tlp;
        int func;
        tlp = rx_tlp[seg];
        func = bar_function(tlp.address);
        if (tlp.start && !tlp.stream && tlp.kind == KIND_MRD && func < FUNC_N)
          pba_tag[tlp.req_tag] <= func == 0 ? tlp.address[19:3] == 17'h1F000
                                            : tlp.address[15:3] == 13'h1E00;
      end
  end

  // --------------------------------------------------------------------------
  // Bursts open on the AXI ports
  // --------------------------------------------------------------------------
  logic mmio_w_open;
  logic mmio_r_open;
  logic dma_w_open;
  logic dma_r_open;
  logic mmio_burst;
  logic dma_burst;

  always @(posedge clk) begin
    if (rst) begin
      mmio_w_open <= 1'b0;
      mmio_r_open <= 1'b0;
      dma_w_open <= 1'b0;
      dma_r_open <= 1'b0;
    end else begin
      if (m_mmio_wvalid && m_mmio_wready) mmio_w_open <= !m_mmio_wlast;
      if (m_mmio_rvalid && m_mmio_rready) mmio_r_open <= !m_mmio_rlast;
      if (s_dma_wvalid && s_dma_wready) dma_w_open <= !s_dma_wlast;
      if (s_dma_rvalid && s_dma_rready) dma_r_open <= !s_dma_rlast;
    end
  end
  assign mmio_burst = mmio_w_open || mmio_r_open;
  assign dma_burst = dma_w_open || dma_r_open;

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  logic [ 7:0] tx_ph_left;
  logic [ 7:0] tx_nph_left;
  logic [11:0] tx_pd_left;

  assign tx_ph_left = tx_fc_ph_limit - 8'(tx_used_ph);
  assign tx_nph_left = tx_fc_nph_limit - 8'(tx_used_nph);
  assign tx_pd_left = tx_fc_pd_limit - 12'(tx_used_pd);

  logic [FUNC_N-1:0] scrub_ack_last;
  always @(posedge clk) scrub_ack_last <= scrub_ack;

  // ==========================================================================
  // Receive stream
  // ==========================================================================
  generate
    if (SEG_N > 1) begin : g_pairs
      function automatic logic pair(input logic [1:0] first, input logic [1:0] second);
        return rx_beat && rx_tlp[0].start && rx_tlp[1].start && rx_tlp[0].credit_class == first
               && rx_tlp[1].credit_class == second;
      endfunction

      // A CfgWr and a stream MWr that the BAR map sends to the same function
      function automatic logic same_function(input tlp_t cfg, input tlp_t write);
        return cfg.start && write.start && cfg.kind == KIND_CFGWR && write.kind == KIND_MWR
               && write.stream && int'(cfg.cfg_func) == bar_function(write.address);
      endfunction

      c_rx_two_starts_p_p :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_P, CLASS_P));
      c_rx_two_starts_p_np :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_P, CLASS_NP));
      c_rx_two_starts_p_cpl :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_P, CLASS_CPL));
      c_rx_two_starts_np_p :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_NP, CLASS_P));
      c_rx_two_starts_np_np :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_NP, CLASS_NP));
      c_rx_two_starts_np_cpl :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_NP, CLASS_CPL));
      c_rx_two_starts_cpl_p :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_CPL, CLASS_P));
      c_rx_two_starts_cpl_np :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_CPL, CLASS_NP));
      c_rx_two_starts_cpl_cpl :
      cover property (@(posedge clk) disable iff (rst) pair(CLASS_CPL, CLASS_CPL));
      c_rx_end_and_start :
      cover property (@(posedge clk) disable iff (rst)
                      rx_beat && s_rx_eop[0] && s_rx_sop[1] && !s_rx_sop[0]);
      c_rx_cfgwr_beside_stream_mwr :
      cover property (@(posedge clk) disable iff (rst)
                      rx_beat && (same_function(rx_tlp[0], rx_tlp[1])
                                  || same_function(rx_tlp[1], rx_tlp[0])));
      c_rx_keyset_switch_beat : cover property (@(posedge clk) disable iff (rst) rx_keyset_switch);
      c_tx_two_starts : cover property (@(posedge clk) disable iff (rst) tx_beat && &m_tx_sop);

      // Count of beats with two starts, printed at the end with +tx_two_starts_count
      int tx_two_starts_seen = 0;
      always @(posedge clk) begin
        if (!rst && tx_beat && &m_tx_sop) tx_two_starts_seen <= tx_two_starts_seen + 1;
      end
      final begin
        if ($test$plusargs("tx_two_starts_count"))
          $display("c_tx_two_starts: %0d beats", tx_two_starts_seen);
      end
      c_tx_end_and_start :
      cover property (@(posedge clk) disable iff (rst)
                      tx_beat && m_tx_eop[0] && m_tx_sop[1] && !m_tx_sop[0]);
      c_tx_keyset_switch_beat : cover property (@(posedge clk) disable iff (rst) tx_keyset_switch);
    end
  endgenerate

  c_rx_mwr_clear : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MWR, 1'b0));
  c_rx_mwr_stream : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MWR, 1'b1));
  c_rx_mrd_clear : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MRD, 1'b0));
  c_rx_mrd_stream : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MRD, 1'b1));
  c_rx_cfgrd : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CFGRD, 1'b0));
  c_rx_cfgwr : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CFGWR, 1'b0));
  c_rx_cpl_clear : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CPL, 1'b0));
  c_rx_cpl_stream : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CPL, 1'b1));
  c_rx_cpld_clear : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CPLD, 1'b0));
  c_rx_cpld_stream : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_CPLD, 1'b1));
  c_rx_msg_clear : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MSG, 1'b0));
  c_rx_msg_stream : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_MSG, 1'b1));
  c_rx_unsupported : cover property (@(posedge clk) disable iff (rst) rx_start(KIND_OTHER, 1'b0));

  c_rx_cpl_sc : cover property (@(posedge clk) disable iff (rst) rx_cpl_status(`SPK_CPL_SC));
  c_rx_cpl_ur : cover property (@(posedge clk) disable iff (rst) rx_cpl_status(`SPK_CPL_UR));
  c_rx_cpl_crs : cover property (@(posedge clk) disable iff (rst) rx_cpl_status(`SPK_CPL_CRS));
  c_rx_cpl_ca : cover property (@(posedge clk) disable iff (rst) rx_cpl_status(`SPK_CPL_CA));
  c_rx_cpl_poisoned : cover property (@(posedge clk) disable iff (rst) rx_poisoned_cpl);

  c_rx_counter_max : cover property (@(posedge clk) disable iff (rst) rx_counter_max);
  c_rx_ready_low :
  cover property (@(posedge clk) disable iff (rst || link_reset) s_rx_valid && !s_rx_ready);
  c_rx_credit_ph_full : cover property (@(posedge clk) disable iff (rst) rx_held_ph == PH_CREDITS);
  c_rx_credit_pd_full :
  cover property (@(posedge clk) disable iff (rst) rx_held_pd > PD_CREDITS - 16);
  c_rx_credit_nph_full :
  cover property (@(posedge clk) disable iff (rst) rx_held_nph == NPH_CREDITS);
  c_rx_credit_npd_full :
  cover property (@(posedge clk) disable iff (rst) rx_held_npd == NPD_CREDITS);

  c_rx_flr_pf : cover property (@(posedge clk) disable iff (rst) rx_flr_pf);
  c_rx_flr_vf : cover property (@(posedge clk) disable iff (rst) rx_flr_vf);

  // ==========================================================================
  // Transmit stream
  // ==========================================================================
  c_tx_mwr_clear : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_MWR, 1'b0));
  c_tx_mwr_stream : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_MWR, 1'b1));
  c_tx_mrd_clear : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_MRD, 1'b0));
  c_tx_mrd_stream : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_MRD, 1'b1));
  c_tx_cpld_clear : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_CPLD, 1'b0));
  c_tx_cpld_stream : cover property (@(posedge clk) disable iff (rst) tx_start(KIND_CPLD, 1'b1));
  c_tx_cpl_ur : cover property (@(posedge clk) disable iff (rst) tx_cpl_status(`SPK_CPL_UR));
  c_tx_cpl_ca : cover property (@(posedge clk) disable iff (rst) tx_cpl_status(`SPK_CPL_CA));
  c_tx_discard : cover property (@(posedge clk) disable iff (rst) tx_discard);
  c_tx_counter_max : cover property (@(posedge clk) disable iff (rst) tx_counter_max);
  c_tx_ready_low_held :
  cover property (@(posedge clk) disable iff (rst || link_reset)
                  m_tx_valid && !m_tx_ready ##1 m_tx_valid);
  c_tx_credit_ph_out :
  cover property (@(posedge clk) disable iff (rst || link_reset) !tx_fc_inf[0] && tx_ph_left == 0);
  c_tx_credit_pd_out :
  cover property (@(posedge clk) disable iff (rst || link_reset) !tx_fc_inf[1] && tx_pd_left < 16);
  c_tx_credit_nph_out :
  cover property (@(posedge clk) disable iff (rst || link_reset) !tx_fc_inf[2] && tx_nph_left == 0);

  // ==========================================================================
  // MMIO master and DMA slave
  // ==========================================================================
  c_mmio_aw_stall :
  cover property (@(posedge clk) disable iff (rst) m_mmio_awvalid && !m_mmio_awready);
  c_mmio_w_stall :
  cover property (@(posedge clk) disable iff (rst) m_mmio_wvalid && !m_mmio_wready);
  c_mmio_ar_stall :
  cover property (@(posedge clk) disable iff (rst) m_mmio_arvalid && !m_mmio_arready);
  c_mmio_aw_one_beat :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_awvalid && m_mmio_awready && m_mmio_awlen == 0);
  c_mmio_aw_longest :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_awvalid && m_mmio_awready && m_mmio_awlen >= 31);
  c_mmio_ar_one_beat :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_arvalid && m_mmio_arready && m_mmio_arlen == 0);
  c_mmio_ar_longest :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_arvalid && m_mmio_arready && m_mmio_arlen == 7);
  c_mmio_b_slverr :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_bvalid && m_mmio_bready && m_mmio_bresp == 2);
  c_mmio_r_slverr :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_rvalid && m_mmio_rready && m_mmio_rresp == 2);
  c_mmio_r_decerr :
  cover property (@(posedge clk) disable iff (rst)
                  m_mmio_rvalid && m_mmio_rready && m_mmio_rresp == 3);

  c_dma_aw_stall :
  cover property (@(posedge clk) disable iff (rst) s_dma_awvalid && !s_dma_awready);
  c_dma_w_stall : cover property (@(posedge clk) disable iff (rst) s_dma_wvalid && !s_dma_wready);
  c_dma_ar_stall :
  cover property (@(posedge clk) disable iff (rst) s_dma_arvalid && !s_dma_arready);
  c_dma_b_stall : cover property (@(posedge clk) disable iff (rst) s_dma_bvalid && !s_dma_bready);
  c_dma_r_stall : cover property (@(posedge clk) disable iff (rst) s_dma_rvalid && !s_dma_rready);
  c_dma_aw_one_beat :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_awvalid && s_dma_awready && s_dma_awlen == 0);
  c_dma_aw_longest :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_awvalid && s_dma_awready && s_dma_awlen == 255);
  c_dma_ar_one_beat :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_arvalid && s_dma_arready && s_dma_arlen == 0);
  c_dma_ar_longest :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_arvalid && s_dma_arready && s_dma_arlen == 255);
  c_dma_b_slverr :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_bvalid && s_dma_bready && s_dma_bresp == 2);
  c_dma_r_slverr :
  cover property (@(posedge clk) disable iff (rst)
                  s_dma_rvalid && s_dma_rready && s_dma_rresp == 2);

  // ==========================================================================
  // Resets
  // ==========================================================================
  c_rst_mmio_burst : cover property (@(posedge clk) $rose(rst) && $past(mmio_burst));
  c_rst_dma_burst : cover property (@(posedge clk) $rose(rst) && $past(dma_burst));
  c_rst_rx_tlp : cover property (@(posedge clk) $rose(rst) && $past(rx_in_tlp));
  c_link_reset_mmio_burst :
  cover property (@(posedge clk) disable iff (rst) $rose(link_reset) && mmio_burst);
  c_link_reset_dma_burst :
  cover property (@(posedge clk) disable iff (rst) $rose(link_reset) && dma_burst);
  c_link_reset_rx_tlp :
  cover property (@(posedge clk) disable iff (rst) $rose(link_reset) && $past(rx_in_tlp));

  c_first_rx_after_rst : cover property (@(posedge clk) $fell(rst) && s_rx_valid);
  c_first_apb_after_rst : cover property (@(posedge clk) $fell(rst) && s_apb_psel);
  c_first_dma_after_rst :
  cover property (@(posedge clk) $fell(rst) && (s_dma_awvalid || s_dma_arvalid));
  c_first_msix_after_rst : cover property (@(posedge clk) $fell(rst) && s_msix_valid);
  c_first_rx_after_link_reset :
  cover property (@(posedge clk) disable iff (rst) $fell(link_reset) && s_rx_valid);
  c_first_apb_after_link_reset :
  cover property (@(posedge clk) disable iff (rst) $fell(link_reset) && s_apb_psel);
  c_first_dma_after_link_reset :
  cover property (@(posedge clk) disable iff (rst)
                  $fell(link_reset) && (s_dma_awvalid || s_dma_arvalid));
  c_first_msix_after_link_reset :
  cover property (@(posedge clk) disable iff (rst) $fell(link_reset) && s_msix_valid);

  // ==========================================================================
  // Scrub handshake
  // ==========================================================================
  c_scrub_req_pf : cover property (@(posedge clk) disable iff (rst) $rose(scrub_req[0]));
  c_scrub_done_pf :
  cover property (@(posedge clk) disable iff (rst) scrub_ack_last[0] && !scrub_ack[0]);
  c_scrub_req_vf :
  cover property (@(posedge clk) disable iff (rst)
                  |(scrub_req[FUNC_N-1:1] & ~$past(scrub_req[FUNC_N-1:1])));
  c_scrub_done_vf :
  cover property (@(posedge clk) disable iff (rst)
                  |(scrub_ack_last[FUNC_N-1:1] & ~scrub_ack[FUNC_N-1:1]));

  // Scrub requested while read tags of the function are still orphaned
  c_scrub_tags_open :
  cover property (@(posedge clk) disable iff (rst)
                  |(scrub_req & ~$past(scrub_req) & dma_busy & ~dma_axi_busy));

  // ==========================================================================
  // Request hold of LOCK, STOP and UNLOCK
  // ==========================================================================
  localparam logic [2:0] CMD_WAIT = 3'd2;
  localparam logic [2:0] CMD_SNAP = 3'd3;
  localparam logic [2:0] CMD_SNAP_WAIT = 3'd6;
  logic [FUNC_N-1:0] if_rx_hold_last;
  logic [       2:0] cmd_state_last;
  always @(posedge clk) begin
    if_rx_hold_last <= if_rx_hold;
    cmd_state_last  <= cmd_state;
  end

  // a request waits at the router's first stage under the hold
  c_hold_request :
  cover property (@(posedge clk) disable iff (rst) rtr_req_waiting);

  // the hold ends while the command still waits
  c_hold_retry :
  cover property (@(posedge clk) disable iff (rst)
                  |(if_rx_hold_last & ~if_rx_hold) && cmd_state == CMD_WAIT);

  // LOCK changed the state, and the snapshot waits for the configuration space
  c_snap_wait :
  cover property (@(posedge clk) disable iff (rst)
                  cmd_state_last == CMD_SNAP && cmd_state == CMD_SNAP_WAIT);

  // ==========================================================================
  // Interface states, commands and streams
  // ==========================================================================
  c_if_unlocked :
  cover property (@(posedge clk) disable iff (rst) if_read && if_state == `SPK_IF_UNLOCKED);
  c_if_locked :
  cover property (@(posedge clk) disable iff (rst) if_read && if_state == `SPK_IF_LOCKED);
  c_if_run : cover property (@(posedge clk) disable iff (rst) if_read && if_state == `SPK_IF_RUN);
  c_if_error :
  cover property (@(posedge clk) disable iff (rst) if_read && if_state == `SPK_IF_ERROR);
  c_if_waiting : cover property (@(posedge clk) disable iff (rst) if_read && read_data[13]);
  c_if_fenced : cover property (@(posedge clk) disable iff (rst) if_read && read_data[3]);

  c_error_locked_write :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_LOCKED_WR);
  c_error_flr :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_FLR);
  c_error_stream :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_STREAM);
  c_error_link_reset :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_LINK);
  c_error_pf_event :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_PF);
  c_error_fail_cmd :
  cover property (@(posedge clk) disable iff (rst) if_read && if_cause == `SPK_CAUSE_FW);

  c_cmd_bind : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_BIND));
  c_cmd_lock : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_LOCK));
  c_cmd_start : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_START));
  c_cmd_stop : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_STOP));
  c_cmd_unlock : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_UNLOCK));
  c_cmd_fail : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_FAIL));
  c_cmd_stream_on : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_STREAM_ON));
  c_cmd_stream_off : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_STREAM_OFF));
  c_cmd_keyset : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_KEYSET));
  c_cmd_zeroize : cover property (@(posedge clk) disable iff (rst) cmd_ok(`SPK_OP_ZEROIZE));
  c_cmd_bad_state :
  cover property (@(posedge clk) disable iff (rst) cmd_read && cmd_status == `SPK_ST_BAD_STATE);
  c_cmd_bad_arg :
  cover property (@(posedge clk) disable iff (rst) cmd_read && cmd_status == `SPK_ST_BAD_ARG);
  c_cmd_bad_stream :
  cover property (@(posedge clk) disable iff (rst) cmd_read && cmd_status == `SPK_ST_BAD_STREAM);
  c_cmd_key_invalid :
  cover property (@(posedge clk) disable iff (rst) cmd_read && cmd_status == `SPK_ST_KEY_INVALID);
  c_cmd_busy :
  cover property (@(posedge clk) disable iff (rst)
                  apb_read && s_apb_paddr == REG_CMD_STATUS && cmd_status == `SPK_ST_BUSY);

  c_stream_fail_tag :
  cover property (@(posedge clk) disable iff (rst)
                  stream_read && read_data[1] && stream_cause == `SPK_SFAIL_TAG);
  c_stream_fail_counter :
  cover property (@(posedge clk) disable iff (rst)
                  stream_read && read_data[1] && stream_cause == `SPK_SFAIL_COUNTER);
  c_stream_fail_exhausted :
  cover property (@(posedge clk) disable iff (rst)
                  stream_read && read_data[1] && stream_cause == `SPK_SFAIL_EXHAUST);
  c_stream_fail_key :
  cover property (@(posedge clk) disable iff (rst)
                  stream_read && read_data[1] && stream_cause == `SPK_SFAIL_KEY);
  c_key_load_refused :
  cover property (@(posedge clk) disable iff (rst)
                  apb_read && s_apb_paddr == REG_KEY_STATUS && read_data[1]);

  // ==========================================================================
  // Write filter
  // ==========================================================================
  c_wf_allow_field : cover property (@(posedge clk) disable iff (rst) locked_cfgwr(0));
  c_wf_ignore_field : cover property (@(posedge clk) disable iff (rst) locked_cfgwr(1));
  c_wf_error_field : cover property (@(posedge clk) disable iff (rst) locked_cfgwr(2));

  // ==========================================================================
  // MSI-X, AER and DOE
  // ==========================================================================
  c_msix_taken : cover property (@(posedge clk) disable iff (rst) s_msix_valid && s_msix_ready);
  c_msix_stall :
  cover property (@(posedge clk) disable iff (rst || link_reset) s_msix_valid && !s_msix_ready);
  c_msix_message : cover property (@(posedge clk) disable iff (rst) tx_msix_message);
  c_msix_mask_write : cover property (@(posedge clk) disable iff (rst) rx_mask_write);
  c_msix_pending_read : cover property (@(posedge clk) disable iff (rst) tx_pba_pending);

  c_aer_nonfatal : cover property (@(posedge clk) disable iff (rst) tx_err_nonfatal);
  c_aer_fatal : cover property (@(posedge clk) disable iff (rst) tx_err_fatal);
  c_aer_logged :
  cover property (@(posedge clk) disable iff (rst)
                  apb_read && s_apb_paddr == REG_IRQ_STATUS && read_data[9]);

  c_doe_go : cover property (@(posedge clk) disable iff (rst) rx_doe_go);
  c_doe_abort : cover property (@(posedge clk) disable iff (rst) rx_doe_abort);
  c_doe_request_ready : cover property (@(posedge clk) disable iff (rst) doe_read && read_data[0]);
  c_doe_object_ready : cover property (@(posedge clk) disable iff (rst) doe_read && read_data[2]);
  c_doe_error : cover property (@(posedge clk) disable iff (rst) doe_read && read_data[3]);
  c_doe_aborted : cover property (@(posedge clk) disable iff (rst) doe_read && read_data[4]);

  // ==========================================================================
  // APB and interrupt
  // ==========================================================================
  c_apb_wait :
  cover property (@(posedge clk) disable iff (rst) s_apb_psel && s_apb_penable && !s_apb_pready);
  c_apb_slverr :
  cover property (@(posedge clk) disable iff (rst)
                  s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pslverr);
  c_irq : cover property (@(posedge clk) disable iff (rst) $rose(irq));

endmodule

bind tb spk_top_cover u_top_cover (
    .clk             (clk),
    .rst             (rst),
    .link_reset      (link_reset),
    .s_rx_data       (s_rx_data),
    .s_rx_valid      (s_rx_valid),
    .s_rx_ready      (s_rx_ready),
    .s_rx_sop        (s_rx_sop),
    .s_rx_eop        (s_rx_eop),
    .m_tx_data       (m_tx_data),
    .m_tx_valid      (m_tx_valid),
    .m_tx_ready      (m_tx_ready),
    .m_tx_sop        (m_tx_sop),
    .m_tx_eop        (m_tx_eop),
    .tx_fc_ph_limit  (tx_fc_ph_limit),
    .tx_fc_nph_limit (tx_fc_nph_limit),
    .tx_fc_pd_limit  (tx_fc_pd_limit),
    .tx_fc_inf       (tx_fc_inf),
    .m_mmio_awlen    (m_mmio_awlen),
    .m_mmio_awvalid  (m_mmio_awvalid),
    .m_mmio_awready  (m_mmio_awready),
    .m_mmio_wlast    (m_mmio_wlast),
    .m_mmio_wvalid   (m_mmio_wvalid),
    .m_mmio_wready   (m_mmio_wready),
    .m_mmio_bresp    (m_mmio_bresp),
    .m_mmio_bvalid   (m_mmio_bvalid),
    .m_mmio_bready   (m_mmio_bready),
    .m_mmio_arlen    (m_mmio_arlen),
    .m_mmio_arvalid  (m_mmio_arvalid),
    .m_mmio_arready  (m_mmio_arready),
    .m_mmio_rresp    (m_mmio_rresp),
    .m_mmio_rlast    (m_mmio_rlast),
    .m_mmio_rvalid   (m_mmio_rvalid),
    .m_mmio_rready   (m_mmio_rready),
    .s_dma_awlen     (s_dma_awlen),
    .s_dma_awvalid   (s_dma_awvalid),
    .s_dma_awready   (s_dma_awready),
    .s_dma_wlast     (s_dma_wlast),
    .s_dma_wvalid    (s_dma_wvalid),
    .s_dma_wready    (s_dma_wready),
    .s_dma_bresp     (s_dma_bresp),
    .s_dma_bvalid    (s_dma_bvalid),
    .s_dma_bready    (s_dma_bready),
    .s_dma_arlen     (s_dma_arlen),
    .s_dma_arvalid   (s_dma_arvalid),
    .s_dma_arready   (s_dma_arready),
    .s_dma_rresp     (s_dma_rresp),
    .s_dma_rlast     (s_dma_rlast),
    .s_dma_rvalid    (s_dma_rvalid),
    .s_dma_rready    (s_dma_rready),
    .scrub_req       (scrub_req),
    .scrub_ack       (scrub_ack),
    .dma_busy        (u_dut.dma_busy),
    .dma_axi_busy    (u_dut.dma_axi_busy),
    .rtr_req_waiting (u_dut.u_rx_router.u_in.rxp_valid && u_dut.u_rx_router.u_in.req_hold),
    .if_rx_hold      (u_dut.if_rx_hold),
    .cmd_state       (u_dut.u_tdi.u_cmd.cmd_state_reg),
    .s_msix_valid    (s_msix_valid),
    .s_msix_ready    (s_msix_ready),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_prdata    (s_apb_prdata),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .rx_held_ph      (u_link.rx_used_ph - u_link.rx_ret_ph),
    .rx_held_pd      (u_link.rx_used_pd - u_link.rx_ret_pd),
    .rx_held_nph     (u_link.rx_used_nph - u_link.rx_ret_nph),
    .rx_held_npd     (u_link.rx_used_npd - u_link.rx_ret_npd),
    .tx_used_ph      (u_link.tx_used_ph),
    .tx_used_pd      (u_link.tx_used_pd),
    .tx_used_nph     (u_link.tx_used_nph)
);
