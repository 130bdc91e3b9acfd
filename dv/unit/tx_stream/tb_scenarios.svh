// ============================================================================
// tb_scenarios.svh : test scenarios of the transmit testbench
// ============================================================================

task automatic log_binding(input int f);
  $fdisplay(log_fd, "BIND %0d %0d %0d %0d", cyc, f, if_bound[f], if_stream[f*STREAM_W+:STREAM_W]);
endtask

task automatic bind_func(input int f, input bit bound, input int st);
  if_bound[f] <= bound;
  if_stream[f*STREAM_W+:STREAM_W] <= STREAM_W'(st);
  $fdisplay(log_fd, "BIND %0d %0d %0d %0d", cyc + 1, f, bound, st);
endtask

task automatic set_fence(input int f);
  if_fence[f] <= 1'b1;
  $fdisplay(log_fd, "FENCE %0d %0d", cyc + 1, f);
endtask

task automatic set_keyset(input int st, input bit k);
  stream_tx_set[st] <= k;
  $fdisplay(log_fd, "KEYSET %0d %0d %0d", cyc + 1, st, k);
endtask

task automatic load_counter(input int key, input bit [CTR_W-1:0] value);
  key_load[key]++;
  tx_ctr_set_valid <= 1'b1;
  tx_ctr_set_key   <= KEY_W'(key);
  tx_ctr_set_value <= value;
  $fdisplay(log_fd, "CTRSET %0d %0d %0d %0d", cyc + 1, key, key_load[key], value);
  @(posedge clk);
endtask

task automatic end_loads();
  tx_ctr_set_valid <= 1'b0;
  @(posedge clk);
endtask

task automatic wait_cycles(input int n);
  repeat (n) @(posedge clk);
endtask

function automatic bit all_idle();
  for (int s = 0; s < SRC_N; s++) begin
    if (pend_q[s].size() > 0 || data_q[s].size() > 0) return 0;
  end
  return (txq_busy == '0) && (cfg_in_flight == 0) && !m_tx_valid && !out_open;
endfunction

task automatic drain(input int limit);
  int n = 0;
  int quiet = 0;
  while (quiet < 50 && n < limit) begin
    @(posedge clk);
    n++;
    quiet = all_idle() ? quiet + 1 : 0;
  end
  if (n >= limit) fail("drain: traffic did not finish");
endtask

function automatic bit [KEY_N-1:0] all_keys();
  bit [KEY_N-1:0] mask = '0;
  for (int k = 0; k < KEY_N; k++) if (((k >> 1) & 3) != 3) mask[k] = 1'b1;
  return mask;
endfunction

task automatic setup();
  for (int s = 0; s < SRC_N; s++) begin
    src_enable[s]  = 1;
    src_gap_pct[s] = 0;
  end
  if_bound = '0;
  if_stream = '0;
  if_fence = '0;
  stream_active = '1;
  stream_failed = '0;
  stream_tx_set = '0;
  tx_key_valid = '0;
  for (int k = 0; k < KEY_N; k++) if (((k >> 1) & 3) != 3) tx_key_valid[k] = 1'b1;
  tx_ctr_set_valid = 0;
  ph_limit = 8'd32;
  nph_limit = 8'd16;
  cplh_limit = 8'd32;
  pd_limit = 12'd512;
  npd_limit = 12'd0;
  cpld_limit = 12'd512;
  fc_inf = 6'b110000;
  m_tx_ready = 1;
  rst = 1;
  wait_cycles(4);
  rst <= 0;
  wait_cycles(2);
  for (int k = 0; k < KEY_N; k++) begin
    if (((k >> 1) & 3) != 3) load_counter(k, {$urandom, $urandom} >> 2);
  end
  end_loads();
  for (int f = 0; f < FUNC_N; f++) log_binding(f);
  for (int f = 0; f < KEY_N; f++)
    if (!tx_key_valid[f]) $fdisplay(log_fd, "KEYVALID %0d %0d 0", cyc, f);
endtask

function automatic int rand_len(input int src);
  case (src)
    SRC_P: return 1 + ($urandom % 64);
    SRC_CFG: return 1;
    SRC_MMIO: return 1 + ($urandom % 16);
    SRC_MXP: return ($urandom % 3 == 0) ? 0 : 1;
    SRC_MXC: return 1 + ($urandom % 2);
    default: return 0;
  endcase
endfunction

function automatic int pick_src();
  int r = $urandom % 100;
  if (r < 30) return SRC_P;
  if (r < 52) return SRC_NP;
  if (r < 61) return SRC_CFG;
  if (r < 68) return SRC_RTR;
  if (r < 86) return SRC_MMIO;
  if (r < 94) return SRC_MXP;
  return SRC_MXC;
endfunction

// Messages come from the PF only.
task automatic add_random(input int src, input int func);
  int len = rand_len(src);
  if (src == SRC_MXP && len == 0) func = 0;
  queue_tlp(make_tlp(src, func, len, ($urandom & 1) == 1, ($urandom % 10) != 0));
endtask

task automatic wait_queued(input int limit);
  int total;
  do begin
    @(posedge clk);
    total = 0;
    for (int s = 0; s < SRC_N; s++) total += pend_q[s].size();
  end while (total > limit);
endtask

// ----------------------------------------------------------------------------
// Random mix from every source
// ----------------------------------------------------------------------------
task automatic test_random(input int n);
  for (int f = 0; f < FUNC_N; f++) begin
    int coin;
    coin = $urandom % 4;
    if (coin >= 2) bind_func(f, 1, $urandom % STREAM_N);
  end
  @(posedge clk);
  fc_inf = 6'b000000;
  ph_limit = 8'd12;
  pd_limit = 12'd96;
  nph_limit = 8'd6;
  cplh_limit = 8'd10;
  cpld_limit = 12'd48;
  ready_pct = 75;
  gcm_stall = 10;
  for (int s = 0; s < SRC_N; s++) src_gap_pct[s] = $urandom % 50;
  for (int i = 0; i < n; i++) begin
    add_random(pick_src(), $urandom % FUNC_N);
    if (i % 50 == 49) wait_queued(40);
    if (i == n / 3) begin
      fork
        begin
          credit_hold = 1;
          $fdisplay(log_fd, "NOTE %0d credits held", cyc);
          wait_cycles(800);
          credit_hold = 0;
          $fdisplay(log_fd, "NOTE %0d credits released", cyc);
        end
      join_none
    end
    if (i == 2 * n / 3) ready_pct = 30;
    if (i == 2 * n / 3 + 200) ready_pct = 90;
  end
  credit_hold = 0;
  drain(200000);
endtask

// ----------------------------------------------------------------------------
// Key-set switch under full-rate traffic
// ----------------------------------------------------------------------------
task automatic test_keyswitch(input int n);
  log_idle = 1;
  bind_func(1, 1, 0);
  bind_func(2, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  for (int i = 0; i < n; i++) begin
    queue_tlp(make_tlp(SRC_P, 1 + (i % 2), 64, i % 3 == 0, 0));
    if (i % 7 == 3) queue_tlp(make_tlp(SRC_NP, 1 + (i % 2), 0, 0, 1));
  end
  wait (in_count >= n / 3);
  set_keyset(0, 1);
  $fdisplay(log_fd, "WINDOW %0d %0d", cyc, cyc + 60);
  wait (in_count >= 2 * n / 3);
  set_keyset(0, 0);
  $fdisplay(log_fd, "WINDOW %0d %0d", cyc, cyc + 60);
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Exhausted counter
// ----------------------------------------------------------------------------
task automatic test_exhaust();
  bind_func(1, 1, 0);
  bind_func(2, 1, 1);
  @(posedge clk);
  load_counter(2, {CTR_W{1'b1}} - 3);
  load_counter(0, {CTR_W{1'b1}} - 1000);
  end_loads();
  for (int i = 0; i < 12; i++) begin
    queue_tlp(make_tlp(SRC_NP, 1, 0, i % 2, 1));
    queue_tlp(make_tlp(SRC_P, 2, 8, 0, 0));
  end
  drain(20000);
  for (int i = 0; i < 6; i++) queue_tlp(make_tlp(SRC_P, 1, 16, 0, 0));
  drain(20000);
endtask

// ----------------------------------------------------------------------------
// All-ones start with back-to-back completions
// ----------------------------------------------------------------------------
// The completions of function 1 use key 4 (stream 0, sub-stream 2, key set 0).
// The configuration and MMIO completions are queued together, so the second
// reaches the stage in the cycle after the first takes the last counter.
task automatic test_exhaust_b2b();
  bind_func(1, 1, 0);
  @(posedge clk);
  load_counter(4, {CTR_W{1'b1}});
  end_loads();
  for (int i = 0; i < 3; i++) begin
    queue_tlp(make_tlp(SRC_CFG, 1, 1, 0, 0));
    queue_tlp(make_tlp(SRC_MMIO, 1, 1 + i, 0, 0));
  end
  drain(20000);
endtask

// ----------------------------------------------------------------------------
// Fence in mid-traffic
// ----------------------------------------------------------------------------
task automatic test_fence(input int n);
  int src;
  bind_func(1, 1, 0);
  bind_func(2, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  ready_pct = 90;
  for (int i = 0; i < n; i++) begin
    src = pick_src();
    if (src == SRC_CFG || src == SRC_RTR) src = SRC_MMIO;
    add_random(src, (i % 3 == 2) ? 3 : 1 + (i % 2));
  end
  wait (in_count >= n / 2);
  @(posedge clk);
  set_fence(1);
  set_fence(3);
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Binding changed while TLPs are queued
// ----------------------------------------------------------------------------
task automatic test_mismatch(input int n);
  bind_func(1, 1, 0);
  bind_func(3, 1, 1);
  bind_func(5, 1, 2 % STREAM_N);
  @(posedge clk);
  fc_inf = 6'b000000;
  ph_limit = 0;
  pd_limit = 0;
  nph_limit = 0;
  cplh_limit = 0;
  cpld_limit = 0;
  credit_hold = 1;
  for (int i = 0; i < n; i++) begin
    add_random(SRC_P, (i % 4 == 3) ? 5 : 1 + 2 * (i % 3) - ((i % 3) == 2 ? 1 : 0));
    add_random(SRC_NP, 1 + (i % 4));
    add_random(SRC_MMIO, 1 + (i % 5));
    add_random(SRC_CFG, 3 + (i % 2));
  end
  wait_cycles(400);
  bind_func(1, 0, 0);
  bind_func(3, 1, 2 % STREAM_N);
  bind_func(4, 1, 0);
  wait_cycles(2);
  credit_hold = 0;
  ph_limit = 8'd32;
  pd_limit = 12'd512;
  nph_limit = 8'd32;
  cplh_limit = 8'd32;
  cpld_limit = 12'd512;
  $fdisplay(log_fd, "NOTE %0d credits released", cyc);
  $fdisplay(log_fd, "GATE %0d", cyc);
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Completions queued across a binding change
// ----------------------------------------------------------------------------
// Credits are held at zero while completions, reads and writes are queued,
// so the stage sees none of them before the bindings change. At the change
// functions 1 and 5 are bound, functions 2 and 4 unbound, and function 3
// moves to another stream. Functions 6 and 7 keep their bindings. The 15
// completions fit the completion queue, so all are queued before the change.
task automatic test_cfg_bind();
  int total = 0;
  bind_func(2, 1, 1);
  bind_func(3, 1, 1);
  bind_func(4, 1, 0);
  bind_func(6, 1, 0);
  @(posedge clk);
  fc_inf = 6'b000000;
  ph_limit = 0;
  pd_limit = 0;
  nph_limit = 0;
  cplh_limit = 0;
  cpld_limit = 0;
  credit_hold = 1;
  for (int f = 1; f <= 3; f++) begin
    queue_tlp(make_tlp(SRC_CFG, f, 1, 0, 0));
    queue_tlp(make_tlp(SRC_MMIO, f, 1 + ($urandom % 16), 0, 0));
    queue_tlp(make_tlp(SRC_CFG, f, 0, 0, 0));
    queue_tlp(make_tlp(SRC_NP, f, 0, f % 2, 1));
    queue_tlp(make_tlp(SRC_P, f, 1 + ($urandom % 16), f % 2, 0));
    total += 5;
  end
  for (int f = 4; f <= 6; f++) begin
    queue_tlp(make_tlp(SRC_CFG, f, 1, 0, 0));
    queue_tlp(make_tlp(SRC_MMIO, f, 1 + ($urandom % 16), 0, 0));
    total += 2;
  end
  queue_tlp(make_tlp(SRC_CFG, 7, 1, 0, 0));
  total += 1;
  while (in_count < total) @(posedge clk);
  wait_cycles(20);
  bind_func(1, 1, 0);
  bind_func(2, 0, 0);
  bind_func(3, 1, 2 % STREAM_N);
  bind_func(4, 0, 0);
  bind_func(5, 1, 1);
  wait_cycles(2);
  credit_hold = 0;
  ph_limit = 8'd32;
  pd_limit = 12'd512;
  nph_limit = 8'd32;
  cplh_limit = 8'd32;
  cpld_limit = 12'd512;
  $fdisplay(log_fd, "GATE %0d", cyc);
  drain(20000);
endtask

// ----------------------------------------------------------------------------
// Busy with configuration completions in flight
// ----------------------------------------------------------------------------
// Function 1 is bound and function 2 unbound. Configuration completions of
// both are queued alone under a slow link, and neither may show busy. Then
// one TLP of every other source is queued among them, and the function must
// show busy until that TLP has left.
task automatic check_quiet(input int cycles);
  repeat (cycles) begin
    @(posedge clk);
    if (txq_busy[1] || txq_busy[2]) fail("cfg_busy: busy with only configuration completions");
  end
endtask

task automatic test_cfg_busy();
  int others[6] = '{SRC_P, SRC_NP, SRC_RTR, SRC_MMIO, SRC_MXP, SRC_MXC};
  int rises;
  bind_func(1, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  ready_pct = 20;
  gcm_stall = 30;
  for (int i = 0; i < 24; i++) begin
    queue_tlp(make_tlp(SRC_CFG, 1 + (i % 2), (i % 3 == 2) ? 0 : 1, 0, 0));
  end
  while (pend_q[SRC_CFG].size() > 0 || cfg_in_flight > 0) check_quiet(1);
  check_quiet(20);
  for (int f = 1; f <= 2; f++) begin
    foreach (others[k]) begin
      for (int i = 0; i < 4; i++) queue_tlp(make_tlp(SRC_CFG, f, 1, 0, 0));
      queue_tlp(make_tlp(others[k], f, (others[k] == SRC_NP || others[k] == SRC_RTR) ? 0 : 1, 0,
                         1));
      for (int i = 0; i < 4; i++) queue_tlp(make_tlp(SRC_CFG, f, 1, 0, 0));
      rises = 0;
      while (pend_q[others[k]].size() > 0) @(posedge clk);
      @(posedge clk);
      while (busy_ref[f] > 0) begin
        if (txq_busy[f]) rises++;
        @(posedge clk);
      end
      if (rises == 0)
        fail($sformatf("cfg_busy: function %0d never busy for a TLP of source %0d", f, others[k]));
      drain(4000);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Invalid key
// ----------------------------------------------------------------------------
task automatic test_keyinvalid();
  bind_func(1, 1, 1);
  bind_func(2, 1, 0);
  @(posedge clk);
  tx_key_valid[{STREAM_W'(1), 2'd1, 1'b0}] <= 1'b0;
  $fdisplay(log_fd, "KEYVALID %0d %0d 0", cyc + 1, {STREAM_W'(1), 2'd1, 1'b0});
  wait_cycles(2);
  for (int i = 0; i < 8; i++) begin
    queue_tlp(make_tlp(SRC_P, 1, 4, 0, 0));
    queue_tlp(make_tlp(SRC_NP, 1, 0, 0, 1));
    queue_tlp(make_tlp(SRC_P, 2, 4, 0, 0));
  end
  drain(20000);
endtask

// ----------------------------------------------------------------------------
// Full-rate 256-byte posted writes
// ----------------------------------------------------------------------------
task automatic test_perf(input int n);
  log_idle = 1;
  bind_func(1, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  fork
    for (int i = 0; i < n; i++) begin
      queue_tlp(make_tlp(SRC_P, 1, 64, 0, 0));
      if (i % 64 == 63) wait_queued(64);
    end
  join_none
  wait (in_count >= n);
  drain(400000);
endtask

// ----------------------------------------------------------------------------
// Latency of single TLPs
// ----------------------------------------------------------------------------
task automatic test_latency();
  bind_func(1, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  for (int i = 0; i < 6; i++) begin
    queue_tlp(make_tlp(SRC_P, 1, 64, i % 2, 0));
    drain(2000);
    queue_tlp(make_tlp(SRC_P, 1, 1, 0, 0));
    drain(2000);
    queue_tlp(make_tlp(SRC_NP, 1, 0, 1, 1));
    drain(2000);
    queue_tlp(make_tlp(SRC_MMIO, 1, 16, 0, 0));
    drain(2000);
    queue_tlp(make_tlp(SRC_P, 2, 64, 0, 0));
    drain(2000);
  end
endtask

// ----------------------------------------------------------------------------
// Reset in mid-traffic
// ----------------------------------------------------------------------------
task automatic test_reset(input int n);
  for (int f = 1; f < FUNC_N; f++) begin
    int coin;
    coin = $urandom % 4;
    if (coin >= 2) bind_func(f, 1, $urandom % STREAM_N);
  end
  @(posedge clk);
  ready_pct = 90;
  for (int s = 0; s < SRC_N; s++) src_gap_pct[s] = $urandom % 30;
  for (int i = 0; i < n; i++) add_random(pick_src(), $urandom % FUNC_N);
  wait (in_count >= n / 3);
  @(posedge clk);
  rst <= 1'b1;
  $fdisplay(log_fd, "RESET %0d", cyc + 1);
  for (int s = 0; s < SRC_N; s++) begin
    pend_q[s].delete();
    data_q[s].delete();
  end
  tx_key_valid <= '0;
  for (int k = 0; k < KEY_N; k++) $fdisplay(log_fd, "KEYVALID %0d %0d 0", cyc + 1, k);
  ph_limit   = 8'd32;
  nph_limit  = 8'd16;
  cplh_limit = 8'd32;
  pd_limit   = 12'd512;
  cpld_limit = 12'd512;
  wait_cycles(3);
  queue_tlp(make_tlp(SRC_CFG, 0, 1, 0, 0));
  reset_last = 1;
  @(posedge clk);
  rst <= 1'b0;
  $fdisplay(log_fd, "RESETEND %0d", cyc + 1);
  @(posedge clk);
  reset_last = 0;
  for (int k = 0; k < KEY_N; k++) begin
    if (((k >> 1) & 3) != 3) load_counter(k, {$urandom, $urandom} >> 2);
  end
  end_loads();
  tx_key_valid <= all_keys();
  for (int k = 0; k < KEY_N; k++) begin
    if (((k >> 1) & 3) != 3) $fdisplay(log_fd, "KEYVALID %0d %0d 1", cyc + 1, k);
  end
  @(posedge clk);
  for (int i = 0; i < n; i++) add_random(pick_src(), $urandom % FUNC_N);
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Interrupt writes, messages and table completions against full queues
// ----------------------------------------------------------------------------
// Every source of the posted and completion queues is held valid, so each
// take is contended. Function 1 is fenced halfway, so its queued interrupt
// writes are discarded while its completions still leave.
task automatic test_msix(input int n);
  bind_func(0, 1, 1 % STREAM_N);
  bind_func(1, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  ready_pct = 80;
  for (int i = 0; i < n; i++) begin
    queue_tlp(make_tlp(SRC_P, 1 + (i % 3), 1 + ($urandom % 64), i % 2, 0));
    if (i % 4 == 3) queue_tlp(make_tlp(SRC_MXP, 0, 0, 1, 0));
    else queue_tlp(make_tlp(SRC_MXP, i % 3, 1, i % 2, 0));
    queue_tlp(make_tlp(SRC_MXC, (i + 1) % 3, 1 + (i % 2), 0, 0));
    queue_tlp(make_tlp(SRC_MMIO, i % 3, 1 + ($urandom % 16), 0, 0));
    queue_tlp(make_tlp(SRC_CFG, (i + 2) % 3, 1, 0, 0));
    queue_tlp(make_tlp(SRC_RTR, i % 3, 0, 0, 0));
    if (i == n / 2) begin
      wait (in_count >= 2 * n);
      set_fence(1);
    end
  end
  drain(200000);
  if (cover_contend_p == 0 || cover_contend_cpl == 0) fail("msix: no contended take seen");
  if (cover_mx_stream == 0 || cover_msg_stream == 0)
    fail("msix: no interrupt write or message left on a stream");
endtask

// ----------------------------------------------------------------------------
// Key set switch while the stage holds a TLP it has not offered
// ----------------------------------------------------------------------------
// The GCM takes descriptors but no beats, so the descriptor queue fills and
// the stage keeps its TLP. KEYSET then moves stream 0 to set 1 and set 0 is
// reloaded at once. The held TLP must leave under set 1.
task automatic test_keyset_hold(input int n);
  int held = 0;
  int waited = 0;
  bind_func(1, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  for (int i = 0; i < n; i++) begin
    queue_tlp(make_tlp(SRC_P, 1, 1 + ($urandom % 64), i % 2, 0));
    if (i % 5 == 4) queue_tlp(make_tlp(SRC_NP, 1, 0, 0, 1));
  end
  wait (in_count >= 4);
  gcm_beats_off <= 1;
  while (held < 4 && waited < 4000) begin
    @(posedge clk);
    waited++;
    held = (dut.u_stage.b_valid_reg && !gcm_msg_valid) ? held + 1 : 0;
  end
  if (held < 4) fail("keyset_hold: the stage never held a TLP without offering it");
  set_keyset(0, 1);
  @(posedge clk);
  for (int sub = 0; sub < 3; sub++) begin
    tx_key_valid[{STREAM_W'(0), 2'(sub), 1'b0}] <= 1'b0;
    $fdisplay(log_fd, "KEYVALID %0d %0d 0", cyc + 1, {STREAM_W'(0), 2'(sub), 1'b0});
  end
  wait_cycles(20);
  gcm_beats_off <= 0;
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Key load or zeroization under an offered message
// ----------------------------------------------------------------------------
// The testbench stands in for the key store. A key's rows change only when
// no offered message of that key waits, unless +tx_no_hold makes it ignore
// the hold as the store did before.
bit no_hold = 1'b0;
initial no_hold = $test$plusargs("tx_no_hold");

task automatic rewrite_key(input int key, input bit zero);
  tx_key_valid[key] <= 1'b0;
  $fdisplay(log_fd, "KEYVALID %0d %0d 0", cyc + 1, key);
  @(posedge clk);
  while (!no_hold && tx_key_hold_valid && tx_key_hold_key == KEY_W'(key)) @(posedge clk);
  if (zero) begin
    key_load[key]++;
    $fdisplay(log_fd, "KEYROWS %0d %0d %0d", cyc + 1, key, key_load[key]);
  end else begin
    load_counter(key, {$urandom, $urandom} >> 2);
    end_loads();
    tx_key_valid[key] <= 1'b1;
    $fdisplay(log_fd, "KEYVALID %0d %0d 1", cyc + 1, key);
  end
endtask

// A message of stream 0 under set 0 is offered and refused. KEYSET moves
// the stream to set 1, and set 0 is reloaded, or the stream is zeroized,
// while the message waits. The GCM takes it 30 cycles later.
task automatic test_key_rewrite(input int n, input bit zero);
  int waited = 0;
  int key;
  bind_func(1, 1, 0);
  bind_func(2, 1, 0);
  @(posedge clk);
  fc_inf = 6'b111111;
  for (int i = 0; i < n; i++) begin
    queue_tlp(make_tlp(SRC_P, 1 + (i % 2), 1 + ($urandom % 64), i % 3 == 0, 0));
    if (i % 6 == 5) queue_tlp(make_tlp(SRC_NP, 1, 0, 0, 1));
    if (i % 9 == 8) queue_tlp(make_tlp(SRC_MMIO, 2, 1 + ($urandom % 16), 0, 0));
  end
  wait (in_count >= n / 4);
  gcm_refuse <= 1;
  while (!tx_key_hold_valid && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  if (!tx_key_hold_valid) fail("key_rewrite: no message waited for the GCM");
  key = int'(tx_key_hold_key);
  $fdisplay(log_fd, "NOTE %0d message of key %0d waits", cyc, key);
  fork
    begin
      wait_cycles(30);
      gcm_refuse <= 0;
    end
  join_none
  if (zero) begin
    for (int slot = 0; slot < 8; slot++) begin
      if (((slot >> 1) & 3) != 3) rewrite_key(slot, 1'b1);
    end
  end else begin
    set_keyset(0, 1);
    for (int sub = 0; sub < 3; sub++) rewrite_key({STREAM_W'(0), 2'(sub), 1'b0}, 1'b0);
  end
  drain(100000);
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
initial begin
  string log_name;
  int n;
  if (!$value$plusargs("test=%s", test_name)) test_name = "random";
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  if (!$value$plusargs("log=%s", log_name)) log_name = "tx_stream.log";
  if (!$value$plusargs("ntlp=%d", n)) n = 400;
  void'($value$plusargs("ks_lat=%d", ks_lat));
  void'($value$plusargs("beat_lat=%d", beat_lat));
  void'($value$plusargs("gcm_ctx=%d", gcm_ctx));
  void'($urandom(seed));
  log_fd = $fopen(log_name, "w");
  $fdisplay(log_fd, "TEST %s %0d %0d %0d %0d %0d %0d %0d %0d", test_name, seed, DATA_W, SEG_N,
            FUNC_N, STREAM_N, KEY_W, TAG_W, CTR_W);
  setup();
  case (test_name)
    "random": test_random(n);
    "keyswitch": test_keyswitch(n);
    "exhaust": test_exhaust();
    "exhaust_b2b": test_exhaust_b2b();
    "fence": test_fence(n);
    "mismatch": test_mismatch(n);
    "cfg_bind": test_cfg_bind();
    "cfg_busy": test_cfg_busy();
    "keyinvalid": test_keyinvalid();
    "perf": test_perf(n);
    "latency": test_latency();
    "reset": test_reset(n);
    "msix": test_msix(n);
    "keyset_hold": test_keyset_hold(n);
    "key_reload": test_key_rewrite(n, 1'b0);
    "key_zeroize": test_key_rewrite(n, 1'b1);
    default: fail({"unknown test ", test_name});
  endcase
  $fdisplay(log_fd, "STAT %0d %0d %0d %0d", first_beat, last_beat, busy_beats, out_count);
  $fdisplay(
      log_fd,
      "COVER second_start %0d bank_clash %0d counter_bypass %0d exhaust_bypass %0d discard %0d ca %0d drop %0d hold %0d split_tag %0d contend_p %0d contend_cpl %0d mx_stream %0d msg_stream %0d cfg_quiet %0d",
      cover_b_start, cover_clash_p, cover_ctr_bypass, cover_exhaust_bypass, cover_discard,
      cover_ca, cover_drop, cover_hold, cover_split_tag, cover_contend_p, cover_contend_cpl,
      cover_mx_stream, cover_msg_stream, cover_cfg_quiet);
  $fdisplay(log_fd, "END %0d %0d", cyc, errors);
  $fclose(log_fd);
  $display("tb_tx_stream: %s seed %0d, %0d TLPs in, %0d out, %0d testbench errors", test_name,
           seed, in_count, out_count, errors);
  if (errors != 0) $fatal(1, "testbench errors");
  $finish;
end
