// ============================================================================
// tb_monitor.svh : transmit stream monitor, controller credits and events
// ============================================================================

bit [31:0] out_dw[$];
bit out_open = 0;
longint out_start = 0;
longint out_offered = 0;
longint offer_cycle = -1;
int out_count = 0;
int ready_pct = 100;
bit credit_hold = 0;
int credit_delay = 12;
longint first_beat = -1;
longint last_beat = -1;
longint busy_beats = 0;
int quiet_cycles = 0;
bit log_idle = 0;

typedef struct {
  longint when;
  int kind;
  int data;
} credit_t;
credit_t credit_q[$];

function automatic void finish_tlp();
  string s = "";
  int hdr_start;
  int kind;
  int length;
  bit with_data;
  for (int i = 0; i < out_dw.size(); i++) begin
    for (int k = 0; k < 4; k++) s = {s, $sformatf("%02x", out_dw[i][8*k+:8])};
  end
  $fdisplay(log_fd, "OUT %0d %s %0d", out_start, s, out_offered);
  out_count++;
  // controller returns the credits later
  hdr_start = (out_dw[0][7:0] == 8'h9E) ? 3 : 0;
  with_data = out_dw[hdr_start][6];
  length = with_data ? {out_dw[hdr_start][17:16], out_dw[hdr_start][31:24]} : 0;
  if (with_data && length == 0) length = 1024;
  casez (out_dw[hdr_start][4:0])
    5'b01010: kind = 2;
    5'b10???: kind = 0;
    default:
    kind = with_data ? 0 : ((out_dw[hdr_start][7:5] == 3'b000 || out_dw[hdr_start][7:5] == 3'b001) ? 1 : 0);
  endcase
  credit_q.push_back('{cyc + credit_delay, kind, (length + 3) / 4});
endfunction

always @(posedge clk) begin
  if (rst) begin
    out_open <= 0;
    credit_q.delete();
    if (src_ready != '0 || src_dready != '0 || m_tx_valid)
      fail("monitor: ready or valid asserted during reset");
  end else begin
    if (m_tx_valid && m_tx_ready) begin
      if (first_beat < 0) first_beat = cyc;
      last_beat = cyc;
      busy_beats++;
      for (int s = 0; s < SEG_N; s++) begin
        int hi;
        if (m_tx_sop[s]) begin
          int hoff;
          int id;
          hoff = (m_tx_data[256*s+:8] == 8'h9E) ? 3 : 0;
          id   = {m_tx_data[256*s+32*(hoff+1)+:8], m_tx_data[256*s+32*(hoff+1)+8+:8]};
          if (func_of_id.exists(id) && src_of_id[id] != SRC_CFG && !txq_busy[func_of_id[id]])
            fail($sformatf(
                 "monitor: function %0d not busy while its TLP %0d leaves", func_of_id[id], id));
          if (out_open) fail("monitor: start inside a TLP");
          out_open = 1;
          out_dw.delete();
          out_start   = cyc;
          out_offered = (offer_cycle >= 0) ? offer_cycle : cyc;
        end
        if (out_open) begin
          hi = m_tx_eop[s] ? int'(m_tx_eop_ptr[3*s+:3]) : 7;
          for (int d = 0; d <= hi; d++) out_dw.push_back(m_tx_data[256*s+32*d+:32]);
          if (m_tx_eop[s]) begin
            finish_tlp();
            out_open = 0;
          end
        end else if (m_tx_eop[s]) fail("monitor: end outside a TLP");
      end
    end
    // first cycle the current beat is offered
    if (m_tx_valid && !m_tx_ready) begin
      if (offer_cycle < 0) offer_cycle = cyc;
    end else begin
      offer_cycle = -1;
    end
    if (log_idle && first_beat >= 0 && !m_tx_valid) $fdisplay(log_fd, "IDLE %0d", cyc);
    if (m_tx_valid && m_tx_ready) quiet_cycles = 0;
    else quiet_cycles++;
    if (quiet_cycles == 20000) begin
      fail("watchdog: no transmit progress for 20000 cycles");
      $display(
          "stage b_valid %b class %0d action %0d desc %0d p_valid %b np_valid %b cpl_valid %b take_valid %b",
          dut.u_stage.b_valid_reg, dut.u_stage.b_class_reg, dut.u_stage.action,
          dut.u_desc_queue.u_desc_fifo.count, dut.u_queues.p_valid, dut.u_queues.np_valid,
          dut.u_queues.cpl_valid, dut.take_valid);
      $display("packer cur %b beat %0d credit %0d desc_valid %b p_row %b cpl_row %b gcm_ready %b",
               dut.u_packer.cur_valid_reg, dut.u_packer.cur_beat_reg, dut.u_packer.credit_reg,
               dut.desc_valid, dut.p_row_valid, dut.cpl_row_valid, gcm_beat_ready);
      $display(
          "arb p_credit %b np_credit %b cpl_credit %b np_wait %b cpl_wait %b ph %0d/%0d pd %0d/%0d nph %0d/%0d cplh %0d/%0d cpld %0d/%0d",
          dut.u_queues.u_arbiter.p_credit, dut.u_queues.u_arbiter.np_credit,
          dut.u_queues.u_arbiter.cpl_credit, dut.u_queues.u_arbiter.np_wait,
          dut.u_queues.u_arbiter.cpl_wait, dut.u_queues.u_arbiter.ph_used_reg, ph_limit,
          dut.u_queues.u_arbiter.pd_used_reg, pd_limit, dut.u_queues.u_arbiter.nph_used_reg,
          nph_limit, dut.u_queues.u_arbiter.cplh_used_reg, cplh_limit,
          dut.u_queues.u_arbiter.cpld_used_reg, cpld_limit);
      $fdisplay(log_fd, "END %0d %0d", cyc, errors);
      $fclose(log_fd);
      $fatal(1, "watchdog");
    end
    m_tx_ready <= (($urandom % 100) < ready_pct);
    // credit return
    while (!credit_hold && credit_q.size() > 0 && credit_q[0].when <= cyc) begin
      case (credit_q[0].kind)
        0: begin
          ph_limit <= ph_limit + 1;
          pd_limit <= pd_limit + 12'(credit_q[0].data);
        end
        1: nph_limit <= nph_limit + 1;
        default: begin
          cplh_limit <= cplh_limit + 1;
          cpld_limit <= cpld_limit + 12'(credit_q[0].data);
        end
      endcase
      void'(credit_q.pop_front());
      break;
    end
    if (txr_tag_drop_valid) $fdisplay(log_fd, "TAGDROP %0d %0d", cyc, txr_tag_drop_tag);
    if (tx_sfail_valid) begin
      $fdisplay(log_fd, "SFAIL %0d %0d %0d", cyc, tx_sfail_stream, tx_sfail_cause);
    end
  end
end

// stream failure reaches the stream state two cycles later, as through the
// interface state machines
reg [1:0] sfail_pipe;
reg [STREAM_W-1:0] sfail_stream_pipe[2];
always @(posedge clk) begin
  if (rst) begin
    sfail_pipe <= 2'b00;
  end else begin
    sfail_pipe <= {sfail_pipe[0], tx_sfail_valid};
    sfail_stream_pipe[0] <= tx_sfail_stream;
    sfail_stream_pipe[1] <= sfail_stream_pipe[0];
    if (sfail_pipe[1]) begin
      stream_failed[sfail_stream_pipe[1]] <= 1'b1;
      $fdisplay(log_fd, "FAILED %0d %0d", cyc + 1, sfail_stream_pipe[1]);
    end
  end
end

// event counts printed at the end of each run
int cover_b_start = 0;
int cover_clash_p = 0;
int cover_ctr_bypass = 0;
int cover_exhaust_bypass = 0;
int cover_discard = 0;
int cover_ca = 0;
int cover_drop = 0;
int cover_hold = 0;
int cover_split_tag = 0;
always @(posedge clk) begin
  if (!rst) begin
    if (dut.u_packer.b_go) cover_b_start++;
    if (dut.u_queues.u_p_queue.bank_clash && dut.u_queues.u_p_queue.wr_busy_reg &&
        dma_p_tx_data_valid_seen)
      cover_clash_p++;
    if (dut.u_stage.commit && dut.u_stage.c_valid_reg && dut.u_stage.c_key_reg == dut.u_stage.key)
      cover_ctr_bypass++;
    if (dut.u_stage.dropped && dut.u_stage.fail_exhausted && dut.u_stage.c_valid_reg &&
        dut.u_stage.c_key_reg == dut.u_stage.key)
      cover_exhaust_bypass++;
    for (int s = 0; s < SEG_N; s++) begin
      if (m_tx_valid && m_tx_ready && m_tx_sop[s] && m_tx_data[256*s+:8] == 8'h9E &&
          m_tx_data[256*s+20])
        cover_discard++;
    end
    if (dut.u_stage.b_done && dut.u_stage.action == 2'd2) cover_ca++;
    if (dut.u_stage.dropped) cover_drop++;
    if (m_tx_valid && !m_tx_ready) cover_hold++;
    if (dut.u_output.last_valid && dut.u_output.tag_need && !dut.u_output.tag_pop)
      cover_split_tag++;
  end
end
wire dma_p_tx_data_valid_seen = src_dvalid[SRC_P];

// ----------------------------------------------------------------------------
// Round-robin bound of the shared queues
// ----------------------------------------------------------------------------
// A source held valid is taken before every other source of its queue has
// been taken once.
function automatic int queue_of(input int src);
  case (src)
    SRC_P, SRC_MXP: return 0;
    SRC_NP: return 1;
    default: return 2;
  endcase
endfunction

int queue_sources[3] = '{2, 1, 4};
int passed_over[SRC_N];
int cover_contend_p = 0;
int cover_contend_cpl = 0;
int cover_mx_stream = 0;
int cover_msg_stream = 0;
int src_of_id[int];

always @(posedge clk) begin
  if (rst) begin
    for (int s = 0; s < SRC_N; s++) passed_over[s] = 0;
  end else begin
    for (int s = 0; s < SRC_N; s++) begin
      if (src_valid[s] && src_ready[s]) begin
        passed_over[s] = 0;
      end else if (src_valid[s]) begin
        for (int t = 0; t < SRC_N; t++) begin
          if (t != s && queue_of(t) == queue_of(s) && src_valid[t] && src_ready[t]) begin
            passed_over[s]++;
            if (queue_of(s) == 0) cover_contend_p++;
            else cover_contend_cpl++;
          end
        end
        if (passed_over[s] >= queue_sources[queue_of(s)])
          fail($sformatf("arbitration: source %0d passed over %0d times", s, passed_over[s]));
      end
    end
    for (int s = 0; s < SEG_N; s++) begin
      int id;
      if (m_tx_valid && m_tx_ready && m_tx_sop[s] && m_tx_data[256*s+:8] == 8'h9E) begin
        id = {m_tx_data[256*s+128+:8], m_tx_data[256*s+136+:8]};
        if (src_of_id.exists(id) && src_of_id[id] == SRC_MXP) begin
          cover_mx_stream++;
          if (m_tx_data[256*s+96+:8] == 8'h30) cover_msg_stream++;
        end
      end
    end
  end
end

// ----------------------------------------------------------------------------
// Busy reference
// ----------------------------------------------------------------------------
// A function counts as busy from the cycle after one of its TLPs is accepted
// to the cycle after that TLP's last beat leaves, except the completions from
// the configuration port, which never count. A function with no counted TLP
// must never show busy. With +busy_exact, in cases where no TLP is dropped, a
// function with a counted TLP must show busy too.
int busy_ref[FUNC_N];
int cfg_ref[FUNC_N];
int cfg_in_flight = 0;
int busy_open_id = 0;
bit busy_exact = 1'b0;
int cover_cfg_quiet = 0;
initial busy_exact = $test$plusargs("busy_exact");

always @(posedge clk) begin
  if (rst) begin
    for (int f = 0; f < FUNC_N; f++) begin
      busy_ref[f] = 0;
      cfg_ref[f]  = 0;
    end
    cfg_in_flight = 0;
  end else begin
    // compare with the state after the last edge
    for (int f = 0; f < FUNC_N; f++) begin
      if (busy_ref[f] == 0 && txq_busy[f])
        fail($sformatf("busy: function %0d busy with no counted TLP queued", f));
      if (busy_exact && busy_ref[f] != 0 && !txq_busy[f])
        fail($sformatf("busy: function %0d not busy with %0d TLPs queued", f, busy_ref[f]));
    end
    for (int f = 0; f < FUNC_N; f++) begin
      if (cfg_ref[f] > 0 && busy_ref[f] == 0) begin
        cover_cfg_quiet++;
        break;
      end
    end

    // acceptance
    for (int s = 0; s < SRC_N; s++) begin
      if (src_valid[s] && src_ready[s]) begin
        if (s == SRC_CFG) begin
          cfg_in_flight++;
          cfg_ref[src_func[s]]++;
        end else busy_ref[src_func[s]]++;
      end
    end

    // last beats leaving
    if (m_tx_valid && m_tx_ready) begin
      for (int s = 0; s < SEG_N; s++) begin
        if (m_tx_sop[s]) begin
          int hoff;
          hoff = (m_tx_data[256*s+:8] == 8'h9E) ? 3 : 0;
          busy_open_id = {m_tx_data[256*s+32*(hoff+1)+:8], m_tx_data[256*s+32*(hoff+1)+8+:8]};
        end
        if (m_tx_eop[s] && src_of_id.exists(busy_open_id)) begin
          if (src_of_id[busy_open_id] == SRC_CFG) begin
            cfg_in_flight--;
            cfg_ref[func_of_id[busy_open_id]]--;
          end else busy_ref[func_of_id[busy_open_id]]--;
        end
      end
    end

    // The stage drops a configuration completion only on a failed stream,
    // an invalid key or an exhausted counter, and is watched here so that
    // the drain sees the end of traffic.
    if (dut.drop_valid && dut.drop_cfg) begin
      cfg_in_flight--;
      cfg_ref[dut.drop_func]--;
    end
  end
end
