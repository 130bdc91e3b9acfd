// ============================================================================
// spk_tb_link.sv : controller model, receive driver and transmit monitor
// ============================================================================
module spk_tb_link
  import spk_tb_pkg::*;
#(
    parameter int DATA_W = 512,
    parameter int SEG_N  = 2,
    parameter int PH     = 32,
    parameter int PD     = 512,
    parameter int NPH    = 16,
    parameter int NPD    = 16
) (
    input  logic                clk,
    input  logic                rst,
    input  logic                link_reset,
    // receive stream
    output logic [  DATA_W-1:0] s_rx_data,
    output logic                s_rx_valid,
    input  logic                s_rx_ready,
    output logic [   SEG_N-1:0] s_rx_sop,
    output logic [   SEG_N-1:0] s_rx_eop,
    output logic [ 3*SEG_N-1:0] s_rx_eop_ptr,
    input  logic                rx_fc_ph_ret,
    input  logic [         4:0] rx_fc_pd_ret,
    input  logic                rx_fc_nph_ret,
    input  logic [         4:0] rx_fc_npd_ret,
    // transmit stream
    input  logic [  DATA_W-1:0] m_tx_data,
    input  logic                m_tx_valid,
    output logic                m_tx_ready,
    input  logic [   SEG_N-1:0] m_tx_sop,
    input  logic [   SEG_N-1:0] m_tx_eop,
    input  logic [ 3*SEG_N-1:0] m_tx_eop_ptr,
    output logic [         7:0] tx_fc_ph_limit,
    output logic [         7:0] tx_fc_nph_limit,
    output logic [         7:0] tx_fc_cplh_limit,
    output logic [        11:0] tx_fc_pd_limit,
    output logic [        11:0] tx_fc_npd_limit,
    output logic [        11:0] tx_fc_cpld_limit,
    output logic [         5:0] tx_fc_inf
);

  localparam int SEG_DW = 8;
  localparam int BEAT_DW = SEG_N * SEG_DW;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int rx_gap_pct = 0;
  int rx_pack_pct = 100;
  int tx_ready_pct = 100;
  int tx_window_ph = 16;
  int tx_window_pd = 256;
  int tx_window_nph = 16;
  int tx_window_npd = 16;
  int tx_free_delay = 4;
  bit tx_hold = 0;
  bit rx_credit_gate = 1;

  // Set at a falling edge before the edge that lowers the reset, so that the
  // next TLP is offered in the first cycle after it
  bit rx_offer_at_reset_end = 0;

  // --------------------------------------------------------------------------
  // Receive driver
  // --------------------------------------------------------------------------
  rx_item queue[$];
  rx_item current;
  int current_pos;
  int beat_ends[$];
  int pending_ends[$];
  longint rx_used_ph, rx_used_pd, rx_used_nph, rx_used_npd;
  longint rx_ret_ph, rx_ret_pd, rx_ret_nph, rx_ret_npd;
  int rx_sent = 0;
  bit rx_in_reset = 0;
  int credit_stall = 0;

  // Beat number of the start and end of each TLP, for tests that need two
  // TLPs to meet in one beat
  int rx_beat_no = 0;
  int rx_start_beat[int];
  int rx_end_beat[int];

  // Functions fenced by a TLP whose last beat was accepted, and that cycle
  int fence_func[$];
  longint unsigned fence_cycle[$];

  function automatic void push(input string line);
    rx_item item;
    item = new(line);
    queue.push_back(item);
  endfunction

  function automatic bit credits_fit(input rx_item item);
    if (!rx_credit_gate) return 1;
    return (rx_used_ph + item.ph - rx_ret_ph <= PH) && (rx_used_pd + item.pd - rx_ret_pd <= PD)
        && (rx_used_nph + item.nph - rx_ret_nph <= NPH)
        && (rx_used_npd + item.npd - rx_ret_npd <= NPD);
  endfunction

  function automatic bit busy();
    return queue.size() != 0 || current != null || s_rx_valid;
  endfunction

  function automatic void flush();
    queue.delete();
    current = null;
    beat_ends.delete();
    pending_ends.delete();
    rx_used_ph = 0;
    rx_used_pd = 0;
    rx_used_nph = 0;
    rx_used_npd = 0;
    rx_ret_ph = 0;
    rx_ret_pd = 0;
    rx_ret_nph = 0;
    rx_ret_npd = 0;
  endfunction

  // Fills the next beat, or leaves valid low for a gap
  task automatic build_beat();
    logic [DATA_W-1:0] data;
    logic [SEG_N-1:0] sop, eop;
    logic [3*SEG_N-1:0] ptr;
    bit any;
    data = '0;
    sop = '0;
    eop = '0;
    ptr = '0;
    any = 0;
    pending_ends.delete();
    if ($urandom_range(99) < rx_gap_pct) begin
      s_rx_valid <= 1'b0;
      return;
    end
    for (int seg = 0; seg < SEG_N; seg++) begin
      int take;
      if (current == null) begin
        if (queue.size() == 0) break;
        if (seg > 0 && $urandom_range(99) >= rx_pack_pct) break;
        if (!credits_fit(queue[0])) break;
        current = queue.pop_front();
        current_pos = 0;
        rx_used_ph += current.ph;
        rx_used_pd += current.pd;
        rx_used_nph += current.nph;
        rx_used_npd += current.npd;
        sop[seg] = 1'b1;
        rx_start_beat[current.ident] = rx_beat_no;
      end
      take = current.dws.size() - current_pos;
      if (take > SEG_DW) take = SEG_DW;
      for (int k = 0; k < take; k++) begin
        data[32*(SEG_DW*seg+k)+:32] = current.dws[current_pos+k];
      end
      current_pos += take;
      any = 1;
      if (current_pos == current.dws.size()) begin
        eop[seg] = 1'b1;
        ptr[3*seg+:3] = 3'(take - 1);
        pending_ends.push_back(current.ident);
        rx_end_beat[current.ident] = rx_beat_no;
        current = null;
      end
    end
    if (any) rx_beat_no++;
    s_rx_valid   <= any;
    s_rx_data    <= any ? data : {DATA_W{1'bx}};
    s_rx_sop     <= sop;
    s_rx_eop     <= eop;
    s_rx_eop_ptr <= ptr;
    beat_ends = pending_ends;
  endtask

  initial begin
    s_rx_valid = 1'b0;
    s_rx_sop = '0;
    s_rx_eop = '0;
    s_rx_eop_ptr = '0;
    s_rx_data = '0;
    flush();
    forever begin
      @(posedge clk);
      // Flush at the first reset cycle only, so that a TLP pushed at the last
      // reset edge is still offered in the first cycle after the reset.
      if ((rst || link_reset) && !rx_offer_at_reset_end) begin
        s_rx_valid <= 1'b0;
        if (!rx_in_reset) flush();
        rx_in_reset = 1;
        continue;
      end
      rx_in_reset = 0;
      rx_offer_at_reset_end = 0;

      // returned credits
      rx_ret_ph  += rx_fc_ph_ret;
      rx_ret_pd  += rx_fc_pd_ret;
      rx_ret_nph += rx_fc_nph_ret;
      rx_ret_npd += rx_fc_npd_ret;
      if (rx_ret_ph > rx_used_ph || rx_ret_pd > rx_used_pd || rx_ret_nph > rx_used_nph
          || rx_ret_npd > rx_used_npd) begin
        check(0, $sformatf("receive credits returned beyond use: PH %0d/%0d PD %0d/%0d NPH %0d/%0d NPD %0d/%0d",
                           rx_ret_ph, rx_used_ph, rx_ret_pd, rx_used_pd, rx_ret_nph, rx_used_nph,
                           rx_ret_npd, rx_used_npd));
        rx_ret_ph  = rx_used_ph;
        rx_ret_pd  = rx_used_pd;
        rx_ret_nph = rx_used_nph;
        rx_ret_npd = rx_used_npd;
      end

      // a head TLP that waits for credits with nothing else in flight
      if (current == null && queue.size() != 0 && !credits_fit(queue[0]) && !s_rx_valid)
        credit_stall++;
      else credit_stall = 0;

      if (s_rx_valid && s_rx_ready) begin
        foreach (beat_ends[i]) begin
          string fenced;
          string field[$];
          fenced = py($sformatf("rx_done %0d %0d", beat_ends[i], cycle));
          words(fenced, field);
          for (int k = 1; k < field.size(); k++) begin
            fence_func.push_back(field[k].atoi());
            fence_cycle.push_back(cycle);
          end
          rx_sent++;
        end
        beat_ends.delete();
        build_beat();
      end else if (!s_rx_valid) begin
        build_beat();
      end
    end
  end

  // --------------------------------------------------------------------------
  // Transmit monitor and credit limits
  // --------------------------------------------------------------------------
  bit [31:0] tx_dws[$];
  bit tx_open = 0;
  longint unsigned tx_first;
  longint unsigned tx_offered;
  bit tx_offering = 0;
  longint tx_freed_ph, tx_freed_pd, tx_freed_nph, tx_freed_npd;
  longint tx_used_ph, tx_used_pd, tx_used_nph, tx_used_npd;
  longint unsigned free_at[$];
  int free_kind[$];
  int free_amount[$];
  int tx_received = 0;

  // Key-set changes of each stream, and those in a beat that carries the tail
  // of the previous TLP of the stream
  int tx_set_last[int];
  int tx_set_changes = 0;
  int tx_set_changes_shared = 0;
  int tx_seg_stream[2];
  int tx_seg_set[2];

  function automatic void tx_flush();
    tx_dws.delete();
    tx_open = 0;
    tx_offering = 0;
    tx_freed_ph = 0;
    tx_freed_pd = 0;
    tx_freed_nph = 0;
    tx_freed_npd = 0;
    tx_used_ph = 0;
    tx_used_pd = 0;
    tx_used_nph = 0;
    tx_used_npd = 0;
    free_at.delete();
    free_kind.delete();
    free_amount.delete();
  endfunction

  // Credit class of a TLP from its first DWs: 0 posted, 1 non-posted, 2 completion
  function automatic void tlp_class(input logic [255:0] segment, output int kind,
                                    output int data_credits);
    int base;
    logic [7:0] fmt_type;
    int length;
    base = (segment[7:0] == 8'h9E) ? 3 : 0;
    fmt_type = segment[32*base+:8];
    length = {segment[32*base+16+:2], segment[32*base+24+:8]};
    if (length == 0) length = 1024;
    if (!fmt_type[6]) length = 0;
    data_credits = (length + 3) / 4;
    if (fmt_type[4:0] == 5'b01010 || fmt_type[4:0] == 5'b01011) kind = 2;
    else if (fmt_type[4:3] == 2'b10 || (fmt_type[4:0] == 5'b00000 && fmt_type[6])) kind = 0;
    else kind = 1;
  endfunction

  function automatic bit gate_ok(input longint limit, input longint used, input int need,
                                 input int bits);
    longint modulus;
    modulus = longint'(1) << bits;
    return ((limit - (used + need)) % modulus + modulus) % modulus <= (modulus >> 1);
  endfunction

  // Stream and key set of the TLP open at each segment, -1 when clear
  int tx_open_stream = -1;
  int tx_open_set = -1;

  function automatic void key_set_watch();
    int ended_stream;
    for (int seg = 0; seg < SEG_N; seg++) begin
      logic [255:0] segment;
      segment = m_tx_data[256*seg+:256];
      ended_stream = -1;
      if (m_tx_sop[seg]) begin
        if (segment[7:0] == 8'h9E) begin
          int stream, set;
          stream = int'(segment[15:8]);
          set = int'(segment[21]);
          if (tx_set_last.exists(stream) && tx_set_last[stream] != set) begin
            tx_set_changes++;
            // the previous TLP of the stream ended in an earlier segment of this beat
            if (seg > 0 && tx_seg_stream[seg-1] == stream && tx_seg_set[seg-1] != set)
              tx_set_changes_shared++;
          end
          tx_set_last[stream] = set;
          tx_open_stream = stream;
          tx_open_set = set;
        end else begin
          tx_open_stream = -1;
          tx_open_set = -1;
        end
      end
      tx_seg_stream[seg] = m_tx_eop[seg] ? tx_open_stream : -1;
      tx_seg_set[seg] = tx_open_set;
    end
  endfunction

  always_comb begin
    tx_fc_ph_limit   = 8'(tx_freed_ph + tx_window_ph);
    tx_fc_pd_limit   = 12'(tx_freed_pd + tx_window_pd);
    tx_fc_nph_limit  = 8'(tx_freed_nph + tx_window_nph);
    tx_fc_npd_limit  = 12'(tx_freed_npd + tx_window_npd);
    tx_fc_cplh_limit = 8'd0;
    tx_fc_cpld_limit = 12'd0;
    tx_fc_inf        = 6'b110000;
  end

  initial begin
    m_tx_ready = 1'b0;
    tx_flush();
    forever begin
      @(posedge clk);
      if (rst || link_reset) begin
        m_tx_ready <= 1'b0;
        tx_flush();
        continue;
      end

      // host buffers free after a delay
      // the host keeps its buffers while tx_hold is set, so the limits stay
      while (!tx_hold && free_at.size() != 0 && free_at[0] <= cycle) begin
        case (free_kind[0])
          0: begin
            tx_freed_ph += 1;
            tx_freed_pd += free_amount[0];
          end
          1: begin
            tx_freed_nph += 1;
            tx_freed_npd += free_amount[0];
          end
          default: ;
        endcase
        void'(free_at.pop_front());
        void'(free_kind.pop_front());
        void'(free_amount.pop_front());
      end

      // A held beat keeps the cycle it was first offered in, which is when the
      // transmitter takes its fence decision.
      if (m_tx_valid && !tx_offering) begin
        tx_offering = 1;
        tx_offered  = cycle;
      end

      if (m_tx_valid && m_tx_ready) begin
        tx_offering = 0;
        key_set_watch();
        for (int seg = 0; seg < SEG_N; seg++) begin
          logic [255:0] segment;
          int last;
          segment = m_tx_data[256*seg+:256];
          if (m_tx_sop[seg]) begin
            int kind, need;
            check(!tx_open, "m_tx sop inside a TLP");
            tx_open = 1;
            tx_dws.delete();
            tx_first = tx_offered;
            tlp_class(segment, kind, need);
            if (kind == 0) begin
              bit fits;
              fits = gate_ok(tx_fc_ph_limit, tx_used_ph, 1, 8)
                  && gate_ok(tx_fc_pd_limit, tx_used_pd, need, 12);
              check(fits, fits ? "" :
                    $sformatf("posted TLP sent without credits (PH used %0d limit %0d, PD used %0d need %0d limit %0d)",
                              tx_used_ph, tx_fc_ph_limit, tx_used_pd, need, tx_fc_pd_limit));
              tx_used_ph += 1;
              tx_used_pd += need;
            end else if (kind == 1) begin
              check(gate_ok(tx_fc_nph_limit, tx_used_nph, 1, 8) &&
                    gate_ok(tx_fc_npd_limit, tx_used_npd, need, 12),
                    "non-posted TLP sent without credits");
              tx_used_nph += 1;
              tx_used_npd += need;
            end
            free_at.push_back(cycle + tx_free_delay);
            free_kind.push_back(kind);
            free_amount.push_back(need);
          end
          if (!tx_open) begin
            check(!m_tx_eop[seg], "m_tx eop outside a TLP");
            continue;
          end
          last = m_tx_eop[seg] ? m_tx_eop_ptr[3*seg+:3] : SEG_DW - 1;
          for (int k = 0; k <= last; k++) tx_dws.push_back(segment[32*k+:32]);
          if (m_tx_eop[seg]) begin
            void'(py($sformatf("tx %s %0d", dws_to_hex(tx_dws), tx_first)));
            tx_received++;
            tx_open = 0;
          end
        end
      end
      m_tx_ready <= ($urandom_range(99) < tx_ready_pct);
    end
  end

endmodule
