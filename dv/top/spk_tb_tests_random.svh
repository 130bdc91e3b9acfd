// ============================================================================
// spk_tb_tests_random.svh : random test of the whole block
// ============================================================================

// ----------------------------------------------------------------------------
// Run state
// ----------------------------------------------------------------------------
// A function is bound to random_stream[f], or clear at -1. A held function gets
// no new request until the epoch ends, because an event has changed its state
// at a time that only the design knows.
int random_stream[FUNC_N];
bit random_hold[FUNC_N];
int random_tx_set[STREAM_N];
int random_rx_set[STREAM_N];
bit random_tx_spare[STREAM_N];
bit random_rx_spare[STREAM_N];
bit random_broken[STREAM_N];
int random_ops = 0;
int random_events[string];

// The test of the whole block binds every stream and draws several events an epoch
bit random_block = 0;
int random_bound = 0;

// Repair at the end of the epoch: none, UNLOCK and bring-up, or the end of a
// function-level reset
localparam int REPAIR_NONE = 0;
localparam int REPAIR_UNLOCK = 1;
localparam int REPAIR_FLR = 2;
int random_repair[FUNC_N];

// Event kinds whose outcome the model predicts, or those that +random_kinds=a,b
// names
string random_kinds[$];

// A failed stream drops the later completions of its reads, so their tags may
// retire only after the completion timeout and the orphan hold. The hold has no
// upper bound of its own and is taken as long as the longest timeout.
localparam longint RANDOM_TIMEOUT_MAX = 5 * 2 ** 14;
localparam longint RANDOM_ORPHAN_WAIT = 2 * RANDOM_TIMEOUT_MAX + 1024;

// IRQ_STATUS bits of ERROR entry, stream failure and link_reset
localparam logic [31:0] RANDOM_IRQ_MASK = 32'h98;

// ----------------------------------------------------------------------------
// Bring-up
// ----------------------------------------------------------------------------
task automatic random_bind(input int func);
  if (random_stream[func] >= 0) bring_up(func, random_stream[func]);
endtask

// Every function of the build, three in four of them bound, every stream on key set 0
task automatic random_setup();
  enumerate(FUNC_N - 1);
  random_bound = 0;
  for (int f = 0; f < FUNC_N; f++) begin
    random_stream[f] = (f % 4 == 0) ? -1 : f % STREAM_N;
    if (random_block && f % 4 != 0) begin
      random_stream[f] = random_bound % STREAM_N;
      random_bound++;
    end
    random_hold[f] = 0;
    random_repair[f] = REPAIR_NONE;
    if ($urandom_range(1)) set_mps(f, 1);
  end
  wait_idle();
  for (int s = 0; s < STREAM_N; s++) begin
    stream_up(s);
    random_tx_set[s] = 0;
    random_rx_set[s] = 0;
    random_tx_spare[s] = 0;
    random_rx_spare[s] = 0;
    random_broken[s] = 0;
  end
  for (int f = 0; f < FUNC_N; f++) random_bind(f);
endtask

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------
function automatic int random_func();
  int f;
  for (int tries = 0; tries < 64; tries++) begin
    f = $urandom_range(FUNC_N - 1);
    if (!random_hold[f]) return f;
  end
  return 0;
endfunction

// An active stream other than the function's own, or -1
function automatic int random_other_stream(input int func);
  int s;
  s = $urandom_range(STREAM_N - 1);
  if (s == random_stream[func] || random_broken[s]) return -1;
  return s;
endfunction

task automatic random_op();
  int f, other, pick;
  string prot;
  f = random_func();
  if (random_hold[f]) return;
  prot = random_stream[f] >= 0 ? "o" : "c";
  pick = $urandom_range(99);
  random_ops++;
  if (pick < 22) mmio_write(f, 4 * $urandom_range(1, 32), prot);
  else if (pick < 40) mmio_read(f, 4 * $urandom_range(1, 32), prot);
  else if (pick < 64) dma_write(f, $urandom_range(1, 8));
  else if (pick < 90) dma_read(f, $urandom_range(1, 8));
  else if (pick < 94) begin
    // a request on a stream that the function does not own
    other = random_other_stream(f);
    if (other >= 0) begin
      if ($urandom_range(1)) mmio_write(f, 4 * $urandom_range(1, 16), $sformatf("%0d", other));
      else mmio_read(f, 4 * $urandom_range(1, 16), $sformatf("%0d", other));
    end
  end else if (pick < 97) begin
    // a clear request to a bound function
    if (random_stream[f] >= 0) mmio_read(f, 4 * $urandom_range(1, 16), "c");
  end else begin
    host($sformatf("cfg_rd %0d 0", f));
  end
endtask

// ----------------------------------------------------------------------------
// Key sets
// ----------------------------------------------------------------------------
// Keys are loaded only at the end of an epoch, with no TLP in flight, and only
// for the set that neither side uses. The switch then comes under traffic.
task automatic random_load_spares();
  for (int n = 0; n < 2; n++) begin
    int s;
    s = $urandom_range(STREAM_N - 1);
    if (random_broken[s]) continue;
    if (!random_tx_spare[s]) begin
      for (int sub = 0; sub < 3; sub++) fw_key(1, s, sub, 1 - random_tx_set[s]);
      random_tx_spare[s] = 1;
      random_events["tx_key_load"]++;
    end
    if (!random_rx_spare[s]) begin
      for (int sub = 0; sub < 3; sub++) fw_key(0, s, sub, 1 - random_rx_set[s]);
      random_rx_spare[s] = 1;
      random_events["rx_key_load"]++;
    end
  end
endtask

task automatic random_switch();
  for (int s = 0; s < STREAM_N; s++) begin
    if (random_broken[s]) continue;
    if (random_tx_spare[s] && $urandom_range(1)) begin
      random_tx_set[s] = 1 - random_tx_set[s];
      fw_cmd(OP_KEYSET, 0, s, random_tx_set[s]);
      random_tx_spare[s] = 0;
      random_events["keyset"]++;
    end
    if (random_rx_spare[s] && $urandom_range(1)) begin
      random_rx_set[s] = 1 - random_rx_set[s];
      void'(py($sformatf("set host_set %0d", 256 * s + random_rx_set[s])));
      random_rx_spare[s] = 0;
      random_events["rx_key_set_switch"]++;
    end
  end
endtask

// ----------------------------------------------------------------------------
// Errors, function-level resets and resets
// ----------------------------------------------------------------------------
// A running function of a stream that has not failed, or -1
function automatic int random_running();
  for (int tries = 0; tries < 64; tries++) begin
    int f;
    f = $urandom_range(FUNC_N - 1);
    if (random_stream[f] >= 0 && !random_hold[f] && !random_broken[random_stream[f]]) return f;
  end
  return -1;
endfunction

// An unbound VF, or -1
function automatic int random_clear_vf();
  for (int tries = 0; tries < 64; tries++) begin
    int f;
    f = $urandom_range(1, FUNC_N - 1);
    if (random_stream[f] < 0 && !random_hold[f]) return f;
  end
  return -1;
endfunction

// Every function of the stream goes to ERROR, at the time the failing TLP
// reaches the design
task automatic random_break(input int stream);
  random_broken[stream] = 1;
  for (int f = 0; f < FUNC_N; f++)
    if (random_stream[f] == stream) random_hold[f] = 1;
endtask

function automatic int devctl_of(input int func);
  return py($sformatf("cfg_expect %0d 0x48", func)).atohex() & 'h7FFF;
endfunction

task automatic random_completion(input int status);
  string answer;
  answer = py($sformatf("cpl_take status=%0d", status));
  if (answer != "none" && answer != "error") u_link.push(answer);
endtask

task automatic random_event(output string kind);
  kind = "";
  if (random_kinds.size() == 0) return;
  kind = random_kinds[$urandom_range(random_kinds.size() - 1)];
  random_do_event(kind);
endtask

task automatic random_do_event(inout string kind);
  int f;
  case (kind)
    "tag_failure", "counter_mismatch": begin
      f = random_running();
      if (f < 0) return;
      if (kind == "tag_failure") mmio_write(f, 4 * $urandom_range(1, 16), "o", "bad_tag");
      else mmio_write(f, 4 * $urandom_range(1, 16), "o",
                      $sformatf("counter=%0d", $urandom_range(32'hFFFF_FFF0, 32'hFFFF_FFFF)));
      random_break(random_stream[f]);
    end
    "locked_write", "flr_locked": begin
      f = random_running();
      if (f < 0) return;
      if (kind == "locked_write") host($sformatf("cfg_wr %0d 4 3 0", f));
      else host($sformatf("cfg_wr %0d 0x48 3 %0d", f, devctl_of(f) | 'h8000));
      random_hold[f] = 1;
      random_repair[f] = REPAIR_UNLOCK;
    end
    "flr_unlocked": begin
      f = random_clear_vf();
      if (f < 0) return;
      host($sformatf("cfg_wr %0d 0x48 3 %0d", f, devctl_of(f) | 'h8000));
      random_hold[f] = 1;
      random_repair[f] = REPAIR_FLR;
    end
    "mmio_slverr": void'(py($sformatf("set mmio_slverr %0d", $urandom_range(1, 3))));
    "ur_completion": random_completion(1);
    "ca_completion": random_completion(4);
    "link_reset": begin
      link_reset <= 1;
      void'(py("link_reset"));
      wait_cycles($urandom_range(1, 8));
      link_reset <= 0;
      for (int g = 0; g < FUNC_N; g++) random_hold[g] = 1;
    end
    "rst": begin
      rst <= 1;
      wait_cycles($urandom_range(1, 8));
      void'(py("reset"));
      rst <= 0;
      for (int g = 0; g < FUNC_N; g++) random_hold[g] = 1;
    end
    default: random_block_event(kind);
  endcase
  if (kind != "") random_events[kind]++;
endtask

// UNLOCK of a function whose orphaned tags may hold it until the deadline,
// and for the usual command time after that
task automatic random_unlock_by(input int func, input longint unsigned deadline);
  logic [31:0] status;
  int polls;
  fw_cmd_issue(OP_UNLOCK, func);
  polls = 0;
  do begin
    apb_read(REG_CMD_STATUS, status);
    if (cycle >= deadline) polls++;
  end while (status[0] && polls < 20000);
  fw_cmd_wait(1);
endtask

// Streams that failed come back on new keys, and functions sent to ERROR or
// reset come back as they were
task automatic random_repair_all();
  for (int s = 0; s < STREAM_N; s++) begin
    string failed_at;
    longint unsigned deadline;
    if (!random_broken[s]) continue;
    failed_at = py($sformatf("fail_cycle %0d", s));
    deadline = (failed_at == "none" ? cycle : longint'(failed_at.atoi())) + RANDOM_ORPHAN_WAIT;
    fw_cmd(OP_STREAM_OFF, 0, s);
    for (int f = 0; f < FUNC_N; f++)
      if (random_stream[f] == s) random_unlock_by(f, deadline);
    wait_zeroize();
    stream_up(s);
    random_tx_set[s] = 0;
    random_rx_set[s] = 0;
    random_tx_spare[s] = 0;
    random_rx_spare[s] = 0;
    random_broken[s] = 0;
    for (int f = 0; f < FUNC_N; f++) begin
      if (random_stream[f] != s) continue;
      random_bind(f);
      random_hold[f] = 0;
      random_repair[f] = REPAIR_NONE;
    end
  end
  for (int f = 0; f < FUNC_N; f++) begin
    if (random_repair[f] == REPAIR_UNLOCK) begin
      fw_cmd(OP_UNLOCK, f);
      random_bind(f);
    end else if (random_repair[f] == REPAIR_FLR) begin
      host($sformatf("cfg_wr %0d 0x04 3 4", f));
      if ($urandom_range(1)) set_mps(f, 1);
      wait_idle();
    end
    random_repair[f] = REPAIR_NONE;
    random_hold[f] = 0;
  end
endtask

// A function-level reset ends by itself once its function is quiescent and
// scrubbed, which the model learns from IF_STATUS
task automatic random_flr_end();
  for (int f = 0; f < FUNC_N; f++) begin
    logic [31:0] value;
    if (random_repair[f] != REPAIR_FLR) continue;
    for (int polls = 0; polls < 2000; polls++) begin
      apb_read(REG_IF_STATUS + 16'(4 * f), value);
      if (!value[3]) break;
    end
    check(!value[3], $sformatf("reset of function %0d never finished", f));
    void'(py($sformatf("flr_done %0d", f)));
  end
endtask

// After link_reset every locked function is in ERROR and every stream is
// down, so the host enumerates again and firmware starts from the beginning
task automatic random_after_link_reset();
  for (int f = 0; f < FUNC_N; f++)
    if (random_stream[f] >= 0) fw_cmd(OP_UNLOCK, f);
  wait_zeroize();
  random_setup();
endtask

task automatic random_after_rst();
  wait_zeroize();
  random_setup();
endtask

// ----------------------------------------------------------------------------
// Epochs
// ----------------------------------------------------------------------------
task automatic random_epoch(input int ops, input bit with_event, output string kind);
  int switch_at, event_at;
  kind = "";
  switch_at = $urandom_range(ops / 4, 3 * ops / 4);
  event_at = with_event ? $urandom_range(ops / 8, 7 * ops / 8) : -1;
  u_link.rx_gap_pct = $urandom_range(20);
  u_link.tx_ready_pct = $urandom_range(60, 100);
  u_mmio.ready_pct = $urandom_range(40, 100);
  u_mmio.latency_max = $urandom_range(1, 24);
  u_dma.r_ready_pct = $urandom_range(40, 100);
  u_dma.b_ready_pct = $urandom_range(40, 100);
  u_dma.w_gap_pct = $urandom_range(20);
  apb_write(REG_IRQ_STATUS, RANDOM_IRQ_MASK);
  void'(py("irq_events clear"));
  for (int n = 0; n < ops; n++) begin
    random_op();
    if (n == switch_at && kind != "link_reset" && kind != "rst") random_switch();
    if (n == event_at) random_event(kind);
    if (n % 8 == 7) wait_cycles($urandom_range(4, 24));
  end
  wait_idle(400000);
endtask

task automatic random_check_all();
  logic [31:0] irq_status;
  for (int f = 0; f < FUNC_N; f++) check_if_status(f);
  for (int s = 0; s < STREAM_N; s++) check_stream_status(s);
  apb_read(REG_IRQ_STATUS, irq_status);
  check((irq_status & RANDOM_IRQ_MASK) == py("irq_events").atoi(),
        $sformatf("IRQ_STATUS is %08x, expected %s in bits 3, 4 and 7", irq_status,
                  py("irq_events")));
  random_check_logs();
endtask

// The run ends once both links together have carried the TLP floor
task automatic test_random();
  int epoch, floor, reset_epoch;
  string kinds, kind;
  floor = 10000;
  if (!$value$plusargs("random_kinds=%s", kinds)) kinds = py("random_kinds");
  for (int c = 0; c < kinds.len(); c++)
    if (kinds[c] == ",") kinds[c] = " ";
  words(kinds, random_kinds);
  void'(py("set latency_check 0"));
  random_setup();
  epoch = 0;
  while (u_link.rx_sent + u_link.tx_received < floor && epoch < 80) begin
    random_epoch(160, epoch > 0, kind);
    random_flr_end();
    random_check_all();
    if (kind == "link_reset") begin
      random_after_link_reset();
      random_kinds = random_kinds.find(k) with (k != "link_reset");
    end else if (kind == "rst") begin
      random_after_rst();
      random_kinds = random_kinds.find(k) with (k != "rst");
    end else begin
      random_repair_all();
    end
    random_load_spares();
    epoch++;
  end
  $display("random: %0d epochs, %0d operations, %0d TLPs received, %0d sent", epoch, random_ops,
           u_link.rx_sent, u_link.tx_received);
  foreach (random_events[name]) $display("random: %0d x %s", random_events[name], name);
  check(u_link.rx_sent + u_link.tx_received >= floor,
        $sformatf("only %0d TLPs in %0d epochs", u_link.rx_sent + u_link.tx_received, epoch));
endtask
