// ============================================================================
// spk_tb_tests_random_block.svh : random test of every event at once
// ============================================================================

// ----------------------------------------------------------------------------
// Event kinds
// ----------------------------------------------------------------------------
// Every kind but the two resets, which come on epochs drawn at the start
string random_block_kinds[$] = '{
    "tag_failure", "counter_mismatch", "forged_request", "forged_cpl_stream",
    "forged_cpl_tag", "unbound", "poisoned_cpl", "ur_completion", "ca_completion",
    "mmio_slverr", "mmio_r_slverr", "mmio_decerr", "locked_write", "flr_locked",
    "flr_unlocked", "key_load"};

// A stream whose key set changed in this epoch may still have TLPs in flight
// under its old set, so that set gets no new key until the link is idle
bit random_switched[STREAM_N];

// Epochs of rst and link_reset
string random_reset_at[int];

// ----------------------------------------------------------------------------
// Events of the whole block
// ----------------------------------------------------------------------------
// Spare keys of one stream loaded under traffic
task automatic random_key_load(inout string kind);
  int s;
  bit found;
  found = 0;
  for (int tries = 0; tries < 8 && !found; tries++) begin
    s = $urandom_range(STREAM_N - 1);
    found = !random_broken[s] && !random_switched[s] && !(random_tx_spare[s] && random_rx_spare[s]);
  end
  if (!found) begin
    kind = "";
    return;
  end
  if (!random_tx_spare[s]) begin
    for (int sub = 0; sub < 3; sub++) fw_key(1, s, sub, 1 - random_tx_set[s]);
    random_tx_spare[s] = 1;
  end else begin
    for (int sub = 0; sub < 3; sub++) fw_key(0, s, sub, 1 - random_rx_set[s]);
    random_rx_spare[s] = 1;
  end
endtask

// The next completion of a running function's read, then a copy of it with
// other data on another active stream, which names a tag that is no longer
// expected at that byte count
task automatic random_forged_cpl(inout string kind);
  int f, other;
  string answer;
  answer = "none";
  for (int tries = 0; tries < 8 && answer == "none"; tries++) begin
    f = random_running();
    other = f < 0 ? -1 : random_other_stream(f);
    if (other >= 0) answer = py($sformatf("cpl_take func=%0d", f));
  end
  if (answer == "none" || answer == "error") begin
    kind = "";
    return;
  end
  u_link.push(answer);
  host($sformatf("cpl_take again garbage stream=%0d", other));
endtask

// A completion of a running function's read with a tag that fails, so its
// stream fails
task automatic random_bad_cpl(inout string kind);
  int f;
  string answer;
  answer = "none";
  for (int tries = 0; tries < 8 && answer == "none"; tries++) begin
    f = random_running();
    if (f >= 0) answer = py($sformatf("cpl_take func=%0d bad_tag", f));
  end
  if (answer == "none" || answer == "error") begin
    kind = "";
    return;
  end
  u_link.push(answer);
  random_break(random_stream[f]);
endtask

task automatic random_mmio_read_error(input logic [1:0] resp, inout string kind);
  if (u_mmio.r_error_count != 0) begin
    kind = "";
    return;
  end
  u_mmio.r_error_resp = resp;
  u_mmio.r_error_skip = $urandom_range(3);
  u_mmio.r_error_count = 1;
endtask

task automatic random_block_event(inout string kind);
  int f, other;
  string answer;
  case (kind)
    "forged_request": begin
      f = random_running();
      other = f < 0 ? -1 : random_other_stream(f);
      if (other < 0) kind = "";
      else if ($urandom_range(1)) mmio_write(f, 4 * $urandom_range(1, 16), $sformatf("%0d", other));
      else mmio_read(f, 4 * $urandom_range(1, 16), $sformatf("%0d", other));
    end
    "unbound": begin
      f = random_running();
      if (f < 0) kind = "";
      else if ($urandom_range(1)) mmio_write(f, 4 * $urandom_range(1, 16), "c");
      else mmio_read(f, 4 * $urandom_range(1, 16), "c");
    end
    "forged_cpl_stream": random_forged_cpl(kind);
    "forged_cpl_tag": random_bad_cpl(kind);
    "poisoned_cpl": begin
      answer = py("cpl_take poison");
      if (answer == "none" || answer == "error") kind = "";
      else u_link.push(answer);
    end
    "mmio_r_slverr": random_mmio_read_error(2'b10, kind);
    "mmio_decerr": random_mmio_read_error(2'b11, kind);
    "key_load": random_key_load(kind);
    default: kind = "";
  endcase
endtask

// ----------------------------------------------------------------------------
// Epochs
// ----------------------------------------------------------------------------
// Events come at random operations. A reset holds every function, so it ends
// the epoch's traffic and events.
task automatic random_block_epoch(input int ops, input int events, input string reset_kind,
                                  output string reset_done);
  int event_at[$];
  int switch_at;
  int old_tx[STREAM_N];
  int old_rx[STREAM_N];
  string kind;
  reset_done = "";
  switch_at = $urandom_range(ops / 4, 3 * ops / 4);
  for (int e = 0; e < events; e++) event_at.push_back($urandom_range(ops / 8, 7 * ops / 8));
  if (reset_kind != "") event_at.push_back($urandom_range(ops / 8, 7 * ops / 8));
  u_link.rx_gap_pct = $urandom_range(20);
  u_link.tx_ready_pct = $urandom_range(60, 100);
  u_mmio.ready_pct = $urandom_range(40, 100);
  u_mmio.latency_max = $urandom_range(1, 24);
  u_dma.r_ready_pct = $urandom_range(40, 100);
  u_dma.b_ready_pct = $urandom_range(40, 100);
  u_dma.w_gap_pct = $urandom_range(20);
  for (int s = 0; s < STREAM_N; s++) random_switched[s] = 0;
  apb_write(REG_IRQ_STATUS, RANDOM_IRQ_MASK);
  void'(py("irq_events clear"));
  for (int n = 0; n < ops; n++) begin
    random_op();
    if (n == switch_at && reset_done == "") begin
      for (int s = 0; s < STREAM_N; s++) begin
        old_tx[s] = random_tx_set[s];
        old_rx[s] = random_rx_set[s];
      end
      random_switch();
      for (int s = 0; s < STREAM_N; s++)
        if (old_tx[s] != random_tx_set[s] || old_rx[s] != random_rx_set[s]) random_switched[s] = 1;
    end
    for (int e = 0; e < event_at.size(); e++) begin
      if (event_at[e] != n || reset_done != "") continue;
      if (reset_kind != "" && e == event_at.size() - 1) begin
        kind = reset_kind;
        reset_done = reset_kind;
      end else begin
        kind = random_kinds[$urandom_range(random_kinds.size() - 1)];
      end
      random_do_event(kind);
    end
    if (n % 8 == 7) wait_cycles($urandom_range(4, 24));
  end
  wait_idle(400000);
endtask

// The run ends once s_rx has carried the TLP floor and every reset of the
// schedule has come
task automatic test_random_block();
  int epoch, floor, events_max, reset_n, last_reset, fail_epochs;
  string kinds, kind, reset_kind;
  random_block = 1;
  if (!$value$plusargs("random_floor=%d", floor)) floor = 10000;
  if (!$value$plusargs("random_events=%d", events_max)) events_max = 3;
  if (!$value$plusargs("random_resets=%d", reset_n)) reset_n = 2;
  if ($value$plusargs("random_kinds=%s", kinds)) begin
    for (int c = 0; c < kinds.len(); c++)
      if (kinds[c] == ",") kinds[c] = " ";
    words(kinds, random_kinds);
  end else begin
    random_kinds = random_block_kinds;
  end

  // rst and link_reset each reset_n times, on distinct epochs from 2 to 31
  last_reset = 0;
  for (int r = 0; r < 2 * reset_n; r++) begin
    int at;
    do at = $urandom_range(2, 31); while (random_reset_at.exists(at));
    random_reset_at[at] = r % 2 ? "link_reset" : "rst";
    if (at > last_reset) last_reset = at;
  end

  void'(py("set latency_check 0"));
  random_setup();
  epoch = 0;
  fail_epochs = 0;
  while ((u_link.rx_sent < floor || epoch <= last_reset) && epoch < 400) begin
    reset_kind = random_reset_at.exists(epoch) ? random_reset_at[epoch] : "";
    random_block_epoch(160, epoch > 0 ? $urandom_range(events_max) : 0, reset_kind, kind);

    // rst has ended every function-level reset
    if (kind == "rst")
      for (int f = 0; f < FUNC_N; f++) random_repair[f] = REPAIR_NONE;
    random_flr_end();
    random_check_all();
    foreach (random_broken[s])
      if (random_broken[s]) begin
        fail_epochs++;
        break;
      end
    if (kind == "link_reset") random_after_link_reset();
    else if (kind == "rst") random_after_rst();
    else random_repair_all();
    random_load_spares();
    epoch++;
  end
  $display("random: %0d epochs, %0d operations, %0d TLPs received, %0d sent", epoch, random_ops,
           u_link.rx_sent, u_link.tx_received);
  foreach (random_events[name]) $display("random: %0d x %s", random_events[name], name);
  $display("random: %0d epochs with a stream failure", fail_epochs);
  check(u_link.rx_sent >= floor, $sformatf("only %0d TLPs received in %0d epochs", u_link.rx_sent,
                                           epoch));
endtask
