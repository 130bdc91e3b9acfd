// ============================================================================
// spk_msix_err_table.v : MSI-X tables, pending bits and interrupt issue
// ============================================================================
`include "spk_defs.vh"

module spk_msix_err_table #(
    parameter DATA_W = `SPK_DATA_W,
    parameter FUNC_N = `SPK_FUNC_N,
    parameter FUNC_W = `SPK_FUNC_W,
    parameter POST_N = 4,
    parameter POST_W = 3
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    // interrupt requests from the accelerator
    input  wire                     s_msix_valid,
    output wire                     s_msix_ready,
    input  wire [              7:0] s_msix_func,
    input  wire [`SPK_VECTOR_W-1:0] s_msix_vector,

    // PF vector 0 request from the DOE capability
    input wire doe_irq_valid,

    // host table and PBA requests, in receive order
    input  wire              mx_req_valid,
    output wire              mx_req_ready,
    input  wire              mx_req_write,
    input  wire [FUNC_W-1:0] mx_req_func,
    input  wire [      19:2] mx_req_addr,
    input  wire [      10:0] mx_req_len_dw,
    input  wire [       3:0] mx_req_fbe,
    input  wire [       3:0] mx_req_lbe,
    input  wire [      63:0] mx_req_data,
    input  wire [      15:0] mx_req_reqid,
    input  wire [       7:0] mx_req_tag,
    input  wire [       2:0] mx_req_attr,
    input  wire [       2:0] mx_req_tc,
    input  wire [     127:0] mx_req_hdr,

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

    // interrupt writes toward the posted FIFO
    output reg               irq_push_valid,
    output reg  [FUNC_W-1:0] irq_push_func,
    output reg  [      63:2] irq_push_addr,
    output reg  [      31:0] irq_push_data,
    input  wire [POST_W-1:0] post_count,
    input  wire              msg_wait,
    output wire              irq_issue,
    output wire              post_room,

    // oversized table access, logged as a completer abort
    output wire              abort_evt_valid,
    output wire [FUNC_W-1:0] abort_evt_func,
    output wire              abort_evt_write,
    output wire [     127:0] abort_evt_hdr,

    // function state
    input wire [       7:0] cfg_bus,
    input wire [FUNC_N-1:0] cfg_msix_en,
    input wire [FUNC_N-1:0] cfg_msix_mask,
    input wire [FUNC_N-1:0] cfg_bm_en,
    input wire              cfg_vf_en,
    input wire [      15:0] cfg_num_vfs,
    input wire [FUNC_N-1:0] if_fence,
    input wire              func_reset_valid,
    input wire [FUNC_W-1:0] func_reset_func,
    input wire              vf_reset_all,

    // quiescence
    output wire [FUNC_N-1:0] table_busy
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam PF_VEC = 32;
  localparam VF_VEC = 8;
  localparam ENTRY_N = PF_VEC + (FUNC_N - 1) * VF_VEC;
  localparam ENTRY_W = $clog2(ENTRY_N);
  localparam ENTRY_P = 1 << ENTRY_W;
  localparam [ENTRY_W-1:0] VF_BASE = PF_VEC - VF_VEC;
  localparam integer VF_OFFSET = PF_VEC - VF_VEC;
  localparam [POST_W:0] POST_LIMIT = POST_N;
  localparam [15:0] FUNC_LIMIT = FUNC_N;
  localparam [7:0] PF_VEC_LIMIT = PF_VEC;
  localparam [7:0] VF_VEC_LIMIT = VF_VEC;
  localparam [ENTRY_W-1:0] VF_FIRST_ENTRY = PF_VEC;

  integer i;

  // --------------------------------------------------------------------------
  // Entry index of a function and vector
  // --------------------------------------------------------------------------
  function [ENTRY_W-1:0] entry_of(input [FUNC_W-1:0] func, input [4:0] vector);
    begin
      if (func == {FUNC_W{1'b0}}) entry_of = {{(ENTRY_W - 5) {1'b0}}, vector};
      else entry_of = VF_BASE + {{(ENTRY_W - FUNC_W - 3) {1'b0}}, func, vector[2:0]};
    end
  endfunction

  function [FUNC_W-1:0] func_of(input integer entry);
    /* verilator lint_off UNUSEDSIGNAL */
    integer func;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      func = (entry - (PF_VEC - VF_VEC)) / VF_VEC;
      if (entry < PF_VEC) func_of = {FUNC_W{1'b0}};
      else func_of = func[FUNC_W-1:0];
    end
  endfunction

  function [2:0] slot_of(input integer entry);
    /* verilator lint_off UNUSEDSIGNAL */
    integer slot;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      slot    = (entry - PF_VEC) % VF_VEC;
      slot_of = slot[2:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Function state
  // --------------------------------------------------------------------------
  reg  [FUNC_N-1:0] func_exists;
  wire [FUNC_N-1:0] func_send_ok;

  always @* begin
    for (i = 0; i < FUNC_N; i = i + 1) begin
      func_exists[i] = (i == 0) || (cfg_vf_en && (i <= cfg_num_vfs));
    end
  end

  assign func_send_ok = func_exists & cfg_msix_en & ~cfg_msix_mask & cfg_bm_en & ~if_fence;

  // The pick reads the function state a cycle late to keep the NumVFs
  // compare off its path. The take checks the current state, so a function
  // that has just lost the right to send sends nothing.
  reg [FUNC_N-1:0] func_ready_reg;

  always @(posedge clk) begin
    if (rst || link_reset) begin
      func_ready_reg <= {FUNC_N{1'b0}};
    end else begin
      func_ready_reg <= func_send_ok;
    end
  end

  // --------------------------------------------------------------------------
  // Mask and pending flops
  // --------------------------------------------------------------------------
  reg [ENTRY_N-1:0] mask_reg;
  reg [ENTRY_N-1:0] pend_reg;
  reg [ENTRY_N-1:0] entry_send_ok;
  reg [ENTRY_N-1:0] entry_reset;

  // A new request sets its pending bit one cycle after it is taken. Until
  // then the bit is merged into every read of the pending flops, except the
  // pick, so the held request still blocks a second message and shows in
  // the PBA.
  reg               pend_set_reg;
  reg [ENTRY_W-1:0] pend_set_entry_reg;
  reg [ENTRY_N-1:0] pend_view;

  always @* begin
    for (i = 0; i < ENTRY_N; i = i + 1) begin
      pend_view[i] = pend_reg[i] || (pend_set_reg && pend_set_entry_reg == i[ENTRY_W-1:0]);
    end
  end

  // Padded to a power of two for reads at a computed index
  reg [ENTRY_P-1:0] pend_pad;
  reg [ENTRY_P-1:0] mask_pad;

  always @* begin
    pend_pad              = {ENTRY_P{1'b0}};
    mask_pad              = {ENTRY_P{1'b0}};
    pend_pad[ENTRY_N-1:0] = pend_view;
    mask_pad[ENTRY_N-1:0] = mask_reg;
  end

  always @* begin
    for (i = 0; i < ENTRY_N; i = i + 1) begin
      entry_send_ok[i] = func_ready_reg[func_of(i)];
      entry_reset[i] = (func_reset_valid && func_reset_func == func_of(i)) ||
          (vf_reset_all && i >= PF_VEC);
    end
  end

  // --------------------------------------------------------------------------
  // Pending pick, level 2: vector
  // --------------------------------------------------------------------------
  // Every function picks its next vector in parallel, after the vector it sent
  // last, and the registered function of level 1 selects one of the picks.
  reg  [ ENTRY_N-1:0] sendable;
  wire [  FUNC_N-1:0] func_has;
  reg  [  FUNC_N-1:0] func_multi;
  reg  [         4:0] pf_last_reg;
  reg  [3*FUNC_N-1:3] vf_last_reg;
  wire [         4:0] pf_pick;
  wire [3*FUNC_N-1:0] vf_pick;

  always @* begin
    for (i = 0; i < ENTRY_N; i = i + 1) begin
      sendable[i] = pend_reg[i] && !mask_reg[i] && entry_send_ok[i];
    end
    func_multi[0] = |(sendable[PF_VEC-1:0] & (sendable[PF_VEC-1:0] - 32'd1));
    for (i = 1; i < FUNC_N; i = i + 1) begin
      func_multi[i] = |(sendable[VF_OFFSET+i*VF_VEC+:VF_VEC] &
                        (sendable[VF_OFFSET+i*VF_VEC+:VF_VEC] - 8'd1));
    end
  end

  spk_msix_err_rr #(
      .N(PF_VEC),
      .W(5)
  ) u_pf_rr (
      .req  (sendable[PF_VEC-1:0]),
      .last (pf_last_reg),
      .found(func_has[0]),
      .index(pf_pick)
  );

  assign vf_pick[2:0] = 3'd0;

  genvar f;
  generate
    for (f = 1; f < FUNC_N; f = f + 1) begin : g_vf_rr
      spk_msix_err_rr #(
          .N(VF_VEC),
          .W(3)
      ) u_vf_rr (
          .req  (sendable[VF_OFFSET+f*VF_VEC+:VF_VEC]),
          .last (vf_last_reg[3*f+:3]),
          .found(func_has[f]),
          .index(vf_pick[3*f+:3])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Pending pick, level 1: function
  // --------------------------------------------------------------------------
  // Round robin over the functions with a sendable pending bit, starting after
  // the registered function. The registered function is left out when its
  // last sendable vector is the one taken in this cycle, because its pending
  // bit only clears at the edge.
  reg  [FUNC_N-1:0] sel_onehot_reg;
  reg  [FUNC_W-1:0] sel_func_reg;
  reg               sel_valid_reg;
  reg [ENTRY_W-1:0] sel_base_reg;
  wire [FUNC_N-1:0] func_elig = func_has & ~(sel_onehot_reg & ~func_multi);
  wire [FUNC_W-1:0] pick_func;
  wire              pick_found;
  reg  [FUNC_N-1:0] pick_func_onehot;
  wire              pend_take;

  spk_msix_err_rr #(
      .N(FUNC_N),
      .W(FUNC_W)
  ) u_func_rr (
      .req  (func_elig),
      .last (sel_func_reg),
      .found(pick_found),
      .index(pick_func)
  );

  always @* begin
    pick_func_onehot = {FUNC_N{1'b0}};
    pick_func_onehot[pick_func] = pick_found;
  end

  // --------------------------------------------------------------------------
  // Pending take
  // --------------------------------------------------------------------------
  reg [ENTRY_N-1:0] take_onehot;

  wire cand_pick = sel_valid_reg && |(sel_onehot_reg & func_has);
  wire cand_ok = cand_pick && |(sel_onehot_reg & func_send_ok);
  wire [4:0] cand_vec = sel_onehot_reg[0] ? pf_pick : {2'b00, vf_pick[3*sel_func_reg+:3]};
  wire [ENTRY_W-1:0] cand_entry = sel_base_reg | {{(ENTRY_W - 5) {1'b0}}, cand_vec};

  // The function stays registered until one of its vectors is taken
  wire sel_load = !sel_valid_reg || pend_take || !cand_pick;

  always @* begin
    for (i = 0; i < ENTRY_N; i = i + 1) begin
      if (i < PF_VEC) take_onehot[i] = sel_onehot_reg[0] && pf_pick == i[4:0];
      else take_onehot[i] = sel_onehot_reg[func_of(i)] &&
          vf_pick[3*func_of(i)+:3] == slot_of(i);
    end
  end

  always @(posedge clk) begin
    if (rst || link_reset) begin
      sel_valid_reg  <= 1'b0;
      sel_func_reg   <= {FUNC_W{1'b0}};
      sel_onehot_reg <= {FUNC_N{1'b0}};
      sel_base_reg   <= {ENTRY_W{1'b0}};
      pf_last_reg    <= 5'd0;
      vf_last_reg    <= {3 * (FUNC_N - 1) {1'b0}};
    end else begin
      if (sel_load) begin
        sel_valid_reg  <= pick_found;
        sel_onehot_reg <= pick_func_onehot;
        if (pick_found) begin
          sel_func_reg <= pick_func;
          sel_base_reg <= entry_of(pick_func, 5'd0);
        end
      end
      if (pend_take && sel_onehot_reg[0]) pf_last_reg <= pf_pick;
      for (i = 1; i < FUNC_N; i = i + 1) begin
        if (pend_take && sel_onehot_reg[i]) vf_last_reg[3*i+:3] <= vf_pick[3*i+:3];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot select
  // --------------------------------------------------------------------------
  // One request uses the table per cycle: a host access first, then the DOE
  // vector, a pending message, and a new request. The posted FIFO room counts
  // the two interrupt writes still in the pipeline.
  reg s1_valid_reg;
  reg s1_host_reg;
  reg s1_send_reg;
  reg doe_pend_reg;
  wire cpl_busy;
  wire live = !rst && !link_reset;
  wire [POST_W:0] reserved = {1'b0, post_count} + {{POST_W{1'b0}}, s1_send_reg} +
      {{POST_W{1'b0}}, irq_push_valid};
  assign post_room = reserved < POST_LIMIT;

  wire                host_take = live && mx_req_valid &&
      (mx_req_write || (!cpl_busy && !(s1_valid_reg && s1_host_reg)));
  wire irq_slot = live && !host_take && post_room;
  wire doe_take = irq_slot && doe_pend_reg;
  assign pend_take = irq_slot && !doe_pend_reg && cand_ok;
  wire new_take = irq_slot && !doe_pend_reg && !cand_pick && !msg_wait && s_msix_valid;

  assign s_msix_ready = irq_slot && !doe_pend_reg && !cand_pick && !msg_wait;
  assign mx_req_ready = host_take;
  assign irq_issue    = doe_take || pend_take || new_take;

  // --------------------------------------------------------------------------
  // New request decision
  // --------------------------------------------------------------------------
  wire [FUNC_W-1:0] req_func = s_msix_func[FUNC_W-1:0];
  wire req_func_ok = ({8'd0, s_msix_func} < FUNC_LIMIT) && func_exists[req_func];
  wire              req_vec_ok = (req_func == {FUNC_W{1'b0}}) ? (s_msix_vector < PF_VEC_LIMIT) :
      (s_msix_vector < VF_VEC_LIMIT);
  wire [ENTRY_W-1:0] req_entry = entry_of(req_func, s_msix_vector[4:0]);
  wire req_drop = !req_func_ok || !req_vec_ok || if_fence[req_func] || !cfg_msix_en[req_func];
  wire              req_hold = pend_pad[req_entry] || mask_pad[req_entry] ||
      cfg_msix_mask[req_func] || !cfg_bm_en[req_func];
  wire new_send = new_take && !req_drop && !req_hold;

  // The DOE vector follows the rules of a new request on PF vector 0
  wire doe_drop = if_fence[0] || !cfg_msix_en[0];
  wire doe_hold = pend_view[0] || mask_reg[0] || cfg_msix_mask[0] || !cfg_bm_en[0];
  wire doe_send = doe_take && !doe_drop && !doe_hold;
  wire doe_set_pend = doe_take && !doe_drop && doe_hold;
  wire new_pend = new_take && !req_drop && req_hold;

  // --------------------------------------------------------------------------
  // Host request decode
  // --------------------------------------------------------------------------
  wire host_pf = mx_req_func == {FUNC_W{1'b0}};
  wire host_pba = host_pf ? mx_req_addr[15] : mx_req_addr[12];
  wire [4:0] host_vector = host_pf ? mx_req_addr[8:4] : {2'b00, mx_req_addr[6:4]};
  wire [ENTRY_W-1:0] host_entry = entry_of(mx_req_func, host_vector);
  wire host_size_ok = (mx_req_len_dw == 11'd1) || (mx_req_len_dw == 11'd2 && !mx_req_addr[2]);
  wire host_two = mx_req_len_dw == 11'd2;
  wire host_wr = host_take && mx_req_write && host_size_ok && !host_pba;
  wire [1:0] dw0_sel = mx_req_addr[3:2];

  // --------------------------------------------------------------------------
  // Table RAMs
  // --------------------------------------------------------------------------
  wire irq_read = doe_take || pend_take || new_send;
  wire [ENTRY_W-1:0] irq_entry = doe_take ? {ENTRY_W{1'b0}} :
      cand_pick ? cand_entry : req_entry;
  wire host_rd = host_take && !mx_req_write && host_size_ok && !host_pba;
  wire ram_read = host_rd || irq_read;
  wire [ENTRY_W-1:0] ram_addr = host_take ? host_entry : irq_entry;
  wire [31:2] ram_lo;
  wire [31:0] ram_hi;
  wire [31:0] ram_data;
  wire mask_we;
  wire mask_wdata;

  spk_msix_err_entry #(
      .ENTRY_W(ENTRY_W),
      .ENTRY_P(ENTRY_P)
  ) u_entry (
      .clk        (clk),
      .host_wr    (host_wr),
      .host_two   (host_two),
      .host_dw    (dw0_sel),
      .mx_req_fbe (mx_req_fbe),
      .mx_req_lbe (mx_req_lbe),
      .mx_req_data(mx_req_data),
      .ram_read   (ram_read),
      .ram_addr   (ram_addr),
      .ram_lo     (ram_lo),
      .ram_hi     (ram_hi),
      .ram_data   (ram_data),
      .mask_we    (mask_we),
      .mask_wdata (mask_wdata)
  );

  // --------------------------------------------------------------------------
  // Mask, pending and DOE request updates
  // --------------------------------------------------------------------------
  // A function reset in the cycle of the take cancels the held set, as it
  // would have cleared the bit.
  wire new_pend_reset = (func_reset_valid && func_reset_func == req_func) ||
      (vf_reset_all && req_entry >= VF_FIRST_ENTRY);

  always @(posedge clk) begin
    if (rst || link_reset) begin
      pend_set_reg <= 1'b0;
    end else begin
      pend_set_reg <= new_pend && !new_pend_reset;
    end
    pend_set_entry_reg <= req_entry;
  end

  always @(posedge clk) begin
    if (rst || link_reset) begin
      mask_reg       <= {ENTRY_N{1'b1}};
      pend_reg       <= {ENTRY_N{1'b0}};
      doe_pend_reg   <= 1'b0;
    end else begin
      if (mask_we) begin
        mask_reg[host_entry] <= mask_wdata;
      end
      if (pend_set_reg) begin
        pend_reg[pend_set_entry_reg] <= 1'b1;
      end
      if (doe_set_pend) begin
        pend_reg[0] <= 1'b1;
      end
      if (doe_take) begin
        doe_pend_reg <= 1'b0;
      end else if (doe_irq_valid) begin
        doe_pend_reg <= 1'b1;
      end
      for (i = 0; i < ENTRY_N; i = i + 1) begin
        if (pend_take && take_onehot[i]) begin
          pend_reg[i] <= 1'b0;
        end
        if (entry_reset[i]) begin
          mask_reg[i] <= 1'b1;
          pend_reg[i] <= 1'b0;
        end
      end
    end
  end


  // --------------------------------------------------------------------------
  // Stage 1: RAM read
  // --------------------------------------------------------------------------
  reg [FUNC_W-1:0] s1_func_reg;
  reg [      31:0] pba_value;

  always @* begin
    pba_value = 32'd0;
    if (host_pf) begin
      pba_value = pend_view[31:0];
    end else begin
      for (i = 0; i < VF_VEC; i = i + 1) begin
        pba_value[i] = pend_pad[entry_of(mx_req_func, i[4:0])];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || link_reset) begin
      s1_valid_reg <= 1'b0;
      s1_host_reg  <= 1'b0;
      s1_send_reg  <= 1'b0;
    end else begin
      s1_valid_reg <= host_take || doe_send || pend_take || new_send;
      s1_host_reg  <= host_take;
      s1_send_reg  <= !host_take && (doe_send || pend_take || new_send);
    end
    s1_func_reg    <= host_take ? mx_req_func : doe_take ? {FUNC_W{1'b0}} :
        pend_take ? sel_func_reg : req_func;
  end

  // --------------------------------------------------------------------------
  // Stage 2: interrupt write
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst || link_reset) begin
      irq_push_valid <= 1'b0;
    end else begin
      irq_push_valid <= s1_send_reg;
    end
    irq_push_func <= s1_func_reg;
    irq_push_addr <= {ram_hi, ram_lo};
    irq_push_data <= ram_data;
  end

  // --------------------------------------------------------------------------
  // Stage 2: host completion and abort event
  // --------------------------------------------------------------------------
  wire [FUNC_W-1:0] cpl_func;

  spk_msix_err_cpl #(
      .DATA_W(DATA_W),
      .FUNC_W(FUNC_W)
  ) u_cpl (
      .clk                 (clk),
      .rst                 (rst),
      .link_reset          (link_reset),
      .mx_req_addr         (mx_req_addr),
      .mx_req_len_dw       (mx_req_len_dw),
      .mx_req_fbe          (mx_req_fbe),
      .mx_req_lbe          (mx_req_lbe),
      .mx_req_reqid        (mx_req_reqid),
      .mx_req_tag          (mx_req_tag),
      .mx_req_attr         (mx_req_attr),
      .mx_req_tc           (mx_req_tc),
      .mx_req_hdr          (mx_req_hdr),
      .mx_req_write        (mx_req_write),
      .host_mask           (mask_pad[host_entry]),
      .host_pba            (host_pba),
      .host_pba_value      (pba_value),
      .host_size_ok        (host_size_ok),
      .host_two            (host_two),
      .host_dw             (dw0_sel),
      .s1_valid            (s1_valid_reg),
      .s1_host             (s1_host_reg),
      .s1_func             (s1_func_reg),
      .ram_lo              (ram_lo),
      .ram_hi              (ram_hi),
      .ram_data            (ram_data),
      .cfg_bus             (cfg_bus),
      .mx_cpl_tx_valid     (mx_cpl_tx_valid),
      .mx_cpl_tx_ready     (mx_cpl_tx_ready),
      .mx_cpl_tx_func      (mx_cpl_tx_func),
      .mx_cpl_tx_hdr       (mx_cpl_tx_hdr),
      .mx_cpl_tx_h4        (mx_cpl_tx_h4),
      .mx_cpl_tx_len_dw    (mx_cpl_tx_len_dw),
      .mx_cpl_tx_data      (mx_cpl_tx_data),
      .mx_cpl_tx_data_valid(mx_cpl_tx_data_valid),
      .mx_cpl_tx_data_ready(mx_cpl_tx_data_ready),
      .mx_cpl_tx_data_last (mx_cpl_tx_data_last),
      .abort_evt_valid     (abort_evt_valid),
      .abort_evt_func      (abort_evt_func),
      .abort_evt_write     (abort_evt_write),
      .abort_evt_hdr       (abort_evt_hdr),
      .cpl_busy            (cpl_busy),
      .cpl_func            (cpl_func)
  );

  // --------------------------------------------------------------------------
  // Quiescence
  // --------------------------------------------------------------------------
  reg [FUNC_N-1:0] busy;

  always @* begin
    busy = {FUNC_N{1'b0}};
    if (s1_valid_reg) busy[s1_func_reg] = 1'b1;
    if (irq_push_valid) busy[irq_push_func] = 1'b1;
    if (cpl_busy) busy[cpl_func] = 1'b1;
    busy = busy | func_has;
  end

  assign table_busy = busy;

endmodule
