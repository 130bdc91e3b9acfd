// ============================================================================
// spk_tb_tests_hold_steady.svh : commands under steady host reads of their VF
// ============================================================================

function automatic bit hold_steady_test(input string name);
  return name == "top-hold-steady" || name == "top-hold-steady-small";
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int STEADY_FUNC        = 2;
localparam int STEADY_OTHER       = 3;
localparam int STEADY_STALL_LIMIT = 2;
localparam int STEADY_WARM        = 2;
localparam int STEADY_SAMPLES     = 4;
localparam int STEADY_SAMPLE_GAP  = 160;
localparam int STEADY_AROUND      = 2;
localparam int STEADY_PAIR_LOW    = 39;
localparam int STEADY_PAIR_HIGH   = 41;
localparam int STEADY_OUTSTANDING = 16;

// The fast pattern reads VF 2 after gaps of 4 to 8 cycles in turn, 5 reads
// in 30 cycles. Reads every 4 cycles would keep up with the configuration
// space only at its full rate, so its queue would fill and hold s_rx, and
// the stall would no longer repeat from one period to the next.
localparam int STEADY_FAST_READS  = 5;
localparam int STEADY_FAST_PERIOD = 30;
localparam int STEADY_FAST_PHASES = 10;
localparam int STEADY_PHASES      = 5;

// End of a command, the first cycle with irq high. Configuration reads never
// make a function busy, so VF 2 stays quiescent under every pattern. LOCK
// must then end within 32 cycles of its CMD write. STOP and UNLOCK take no
// snapshot but wait for the scrub, so they get the same 32 cycles counted
// from the later of the CMD write and the fall of scrub_ack that ends the
// scrub. A command still running after STEADY_END_LIMIT cycles fails its case,
// and the reads stop so that it can end.
localparam int STEADY_END_BOUND   = 32;
localparam int STEADY_END_LIMIT   = 400;
localparam int STEADY_AFTER_STOP  = 2000;

// Commands share the numbering of the hold sweep
localparam int STEADY_COMMANDS = SWEEP_COMMANDS;

localparam int STEADY_SINGLE   = 0;
localparam int STEADY_PAIR     = 1;
localparam int STEADY_BEHIND   = 2;
localparam int STEADY_FAST     = 3;
localparam int STEADY_PATTERNS = 4;

function automatic string steady_pattern_name(input int pattern);
  case (pattern)
    STEADY_SINGLE: return "one read";
    STEADY_PAIR: return "two reads";
    STEADY_BEHIND: return "VF 3 then VF 2";
    default: return "fast reads";
  endcase
endfunction

function automatic int steady_size(input int pattern);
  case (pattern)
    STEADY_SINGLE: return 1;
    STEADY_FAST: return STEADY_FAST_READS;
    default: return 2;
  endcase
endfunction

// Cycle of read index from the start of its instance
function automatic int steady_offset(input int pattern, input int index);
  int offset;
  offset = 0;
  if (pattern == STEADY_FAST)
    for (int i = 0; i < index; i++) offset += 4 + i;
  return offset;
endfunction

function automatic int steady_target(input int pattern, input int index);
  return pattern == STEADY_BEHIND && index == 0 ? STEADY_OTHER : STEADY_FUNC;
endfunction

// LOCK starts with clear completions, and the other commands with completions
// on stream 0
function automatic int steady_protection(input int command);
  return command == SWEEP_LOCK ? 0 : 1;
endfunction

// ----------------------------------------------------------------------------
// Host reads
// ----------------------------------------------------------------------------
// Every period the host puts the reads of one instance of the pattern at the
// head of the link queue, ahead of the stream completions of function 1,
// those due in the same cycle in one go. A fast read is skipped while 16
// reads await their completions.
bit steady_on = 0;
int steady_pattern = STEADY_SINGLE;
int steady_period = 40;
longint steady_due = 0;
longint steady_first_due = 0;
int steady_index = 0;
int steady_instances = 0;
int steady_skipped = 0;
int steady_pending = 0;
int steady_pushed[2] = '{0, 0};
int steady_cpls[2] = '{0, 0};

function automatic int steady_slot(input int func);
  return func == STEADY_FUNC ? 0 : 1;
endfunction

function automatic int steady_unanswered();
  return steady_pushed[0] + steady_pushed[1] - steady_cpls[0] - steady_cpls[1];
endfunction

function automatic void steady_push_due();
  rx_item items[$];
  rx_item item;
  string answer;
  int func;
  while (steady_index < steady_size(steady_pattern)
         && longint'(cycle) >= steady_due + steady_offset(steady_pattern, steady_index)) begin
    func = steady_target(steady_pattern, steady_index);
    steady_index++;
    if (steady_pattern == STEADY_FAST && steady_unanswered() >= STEADY_OUTSTANDING) begin
      steady_skipped++;
      continue;
    end
    answer = py($sformatf("cfg_rd %0d 0", func));
    if (answer == "error") continue;
    item = new(answer);
    items.push_back(item);
    steady_pushed[steady_slot(func)]++;
    steady_pending++;
  end
  for (int i = items.size() - 1; i >= 0; i--) u_link.queue.push_front(items[i]);
  if (steady_index == steady_size(steady_pattern)) begin
    steady_index = 0;
    steady_instances++;
    steady_due += steady_period;
  end
endfunction

always @(negedge clk) begin
  if (steady_on && !rst && !link_reset) steady_push_due();
end

// ----------------------------------------------------------------------------
// Monitors
// ----------------------------------------------------------------------------
bit steady_record = 0;
longint steady_refused_at[$];
longint steady_taken_at[$];
int steady_taken_func[$];
longint steady_cpl_at[$];
int steady_cpl_func[$];
longint steady_cmd_at = -1;
longint steady_irq_at = -1;
longint steady_scrub_end = -1;
bit steady_irq_watch = 0;
bit steady_scrub_ack = 0;
int steady_tx_open = -1;

always @(posedge clk) begin
  if (!rst && !link_reset) begin
    if (steady_record && s_rx_valid && !s_rx_ready) steady_refused_at.push_back(longint'(cycle));

    // CfgRd0 header: Fmt 000, Type 00100, target function in byte 9
    if (s_rx_valid && s_rx_ready)
      for (int seg = 0; seg < SEG_N; seg++)
        if (s_rx_sop[seg] && s_rx_data[256*seg+:8] == 8'h04) begin
          int func;
          func = int'(s_rx_data[256*seg+72+:8]);
          if (func == STEADY_FUNC || func == STEADY_OTHER) begin
            steady_pending--;
            if (steady_record) begin
              steady_taken_at.push_back(longint'(cycle));
              steady_taken_func.push_back(func);
            end
          end
        end

    // Cpl or CplD, clear or behind a stream prefix, completer in byte 5,
    // counted at its last beat
    if (m_tx_valid && m_tx_ready)
      for (int seg = 0; seg < SEG_N; seg++) begin
        if (m_tx_sop[seg]) begin
          int base, func;
          logic [7:0] fmt_type;
          base = m_tx_data[256*seg+:8] == 8'h9E ? 96 : 0;
          fmt_type = m_tx_data[256*seg+base+:8];
          func = int'(m_tx_data[256*seg+base+40+:8]);
          steady_tx_open = (fmt_type == 8'h0A || fmt_type == 8'h4A)
              && (func == STEADY_FUNC || func == STEADY_OTHER) ? func : -1;
        end
        if (m_tx_eop[seg] && steady_tx_open >= 0) begin
          steady_cpls[steady_slot(steady_tx_open)]++;
          if (steady_record) begin
            steady_cpl_at.push_back(longint'(cycle));
            steady_cpl_func.push_back(steady_tx_open);
          end
          steady_tx_open = -1;
        end
      end
  end else begin
    steady_tx_open = -1;
  end

  if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == REG_CMD)
    steady_cmd_at = longint'(cycle);
  if (steady_irq_watch && irq && steady_irq_at < 0) steady_irq_at = longint'(cycle);
  if (steady_irq_watch && steady_scrub_ack && !scrub_ack[STEADY_FUNC])
    steady_scrub_end = longint'(cycle);
  steady_scrub_ack = scrub_ack[STEADY_FUNC];
end

function automatic void steady_clear();
  steady_refused_at.delete();
  steady_taken_at.delete();
  steady_taken_func.delete();
  steady_cpl_at.delete();
  steady_cpl_func.delete();
endfunction

function automatic int steady_refused(input longint from, input longint upto);
  int count;
  count = 0;
  foreach (steady_refused_at[i])
    if (steady_refused_at[i] >= from && steady_refused_at[i] <= upto) count++;
  return count;
endfunction

function automatic string steady_cycles(input longint from, input longint upto);
  string text;
  int shown;
  text = "";
  shown = 0;
  foreach (steady_refused_at[i])
    if (steady_refused_at[i] >= from && steady_refused_at[i] <= upto && shown < 12) begin
      text = {text, $sformatf(" %0d", steady_refused_at[i] - from)};
      shown++;
    end
  return text == "" ? " none" : shown == 12 ? {text, " ..."} : text;
endfunction

// ----------------------------------------------------------------------------
// Pattern control
// ----------------------------------------------------------------------------
task automatic steady_start(input int pattern, input int period);
  @(negedge clk);
  steady_pattern = pattern;
  steady_period = period;
  steady_index = 0;
  steady_instances = 0;
  steady_skipped = 0;
  steady_due = longint'(cycle) + 1;
  steady_first_due = steady_due;
  steady_on = 1;
endtask

// Cycle in which instance n is put on the link
function automatic longint steady_due_of(input int n);
  return steady_first_due + longint'(n) * steady_period;
endfunction

task automatic steady_stop();
  int waited;
  steady_on = 0;
  waited = 0;
  while ((steady_pending != 0 || steady_unanswered() != 0) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(steady_pending == 0, $sformatf("%0d host reads of VF %0d and VF %0d never taken at s_rx",
                                       steady_pending, STEADY_FUNC, STEADY_OTHER));
  check(steady_unanswered() == 0,
        $sformatf("%0d host reads of VF %0d and VF %0d never answered at m_tx",
                  steady_unanswered(), STEADY_FUNC, STEADY_OTHER));
  sweep_wait_owed(STEADY_FUNC);
  sweep_wait_owed(STEADY_OTHER);
endtask

// Completion phase set for the large build, IRQ_STATUS bit 0 cleared
task automatic steady_settle(input int seg);
  if (SEG_N > 1) hold_phase_set(seg);
  hold_wait_steady();
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(2);
  check(!irq, "irq high with IRQ_STATUS bit 0 cleared");
endtask

// ----------------------------------------------------------------------------
// Round trip
// ----------------------------------------------------------------------------
// Cycles from the first read of VF 2 of an instance taken at s_rx to the last
// beat of the last completion of VF 2 of that instance taken at m_tx, the
// worst of a few instances far apart
task automatic steady_round_trip(input int pattern, input string state, output int worst);
  longint taken[$], done[$];
  int size, span;
  string text;
  steady_settle(0);
  steady_clear();
  steady_record = 1;
  steady_start(pattern, STEADY_SAMPLE_GAP + $urandom_range(7));
  while (steady_instances < STEADY_SAMPLES) @(posedge clk);
  steady_stop();
  steady_record = 0;

  foreach (steady_taken_at[i])
    if (steady_taken_func[i] == STEADY_FUNC) taken.push_back(steady_taken_at[i]);
  foreach (steady_cpl_at[i])
    if (steady_cpl_func[i] == STEADY_FUNC) done.push_back(steady_cpl_at[i]);
  size = steady_size(pattern);
  check(taken.size() == STEADY_SAMPLES * size && done.size() == STEADY_SAMPLES * size,
        $sformatf("round trip of %s: %0d reads of VF %0d taken and %0d completions, expected %0d",
                  steady_pattern_name(pattern), taken.size(), STEADY_FUNC, done.size(),
                  STEADY_SAMPLES * size));
  worst = 0;
  text = "";
  for (int n = 0; n < STEADY_SAMPLES && n * size + size <= done.size()
       && n * size < taken.size(); n++) begin
    span = int'(done[n*size+size-1] - taken[n*size]);
    text = {text, $sformatf(" %0d", span)};
    if (span > worst) worst = span;
  end
  $display("STEADY round trip of %s in %s: worst %0d cycles of%s", steady_pattern_name(pattern),
           state, worst, text);
endtask

// ----------------------------------------------------------------------------
// Command end
// ----------------------------------------------------------------------------
// CMD_STATUS is polled until busy falls. After STEADY_END_LIMIT cycles the
// reads stop, so that a command that waits for them can end and the run go on.
// The model takes the end at the first read that shows it, as in fw_cmd_wait.
task automatic steady_wait_end(input longint write_at, output bit ended,
                               output longint stopped_at, output logic [31:0] status);
  ended = 0;
  stopped_at = -1;
  do begin
    apb_read(REG_CMD_STATUS, status);
    if (status[0] && stopped_at < 0 && longint'(cycle) - write_at >= STEADY_END_LIMIT) begin
      steady_on = 0;
      stopped_at = longint'(cycle);
    end
  end while (status[0] && (stopped_at < 0 || longint'(cycle) - stopped_at < STEADY_AFTER_STOP));
  ended = !status[0];
  if (!ended) return;
  cmd_expected = py($sformatf("cmd_done %0d", status[7:4]));
  if (cmd_op == OP_UNLOCK && status[7:4] == 0) u_dut.u_top_chk.clear_fence(cmd_func);
endtask

// ----------------------------------------------------------------------------
// One case
// ----------------------------------------------------------------------------
int steady_worst[STEADY_COMMANDS][STEADY_PATTERNS];
string steady_worst_at[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_longest[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_longest_bound[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_cases[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_late[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_over[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_skips[STEADY_COMMANDS][STEADY_PATTERNS];
int steady_trip[2][STEADY_PATTERNS];
bit steady_broken = 0;

// Offset of the CMD write from the instance put on the link: with the reads,
// half a period later, and 2, 4 and 6 cycles before the next instance, whose
// reads then meet the decision. Fast reads take every third cycle of their
// period.
function automatic int steady_phase(input int pattern, input int index, input int period);
  if (pattern == STEADY_FAST) return 3 * index;
  case (index)
    0: return 0;
    1: return period / 2;
    default: return period - 2 * (index - 1);
  endcase
endfunction

task automatic steady_case(input int command, input int pattern, input int period,
                           input int phase_index, input int seg);
  int op, target, phase, failures_before, sv_before, chk_before, stall, base, pushed[2], cpls[2];
  int size, next, took, past;
  longint due, apb_at, write_at, end_at, origin, length, base_at, stopped_at;
  logic [31:0] status;
  bit ended, in_time, in_bound, failed;
  string name, outcome, since, verdict;

  if (steady_broken) return;
  op = sweep_opcode(command);
  phase = steady_phase(pattern, phase_index, period);
  name = $sformatf("%s, %s every %0d cycles, segment %0d", sweep_command_name(command),
                   steady_pattern_name(pattern), period, seg);

  // start state with the reads stopped
  sweep_prepare(command);
  steady_settle(seg);
  failures_before = sweep_model_failures();
  sv_before = sv_failed;
  chk_before = u_dut.u_top_chk.failures;
  pushed = steady_pushed;
  cpls = steady_cpls;
  steady_clear();
  steady_record = 1;

  // The reads of one read per period alternate between the segments, so the
  // command meets an even instance, whose read is in segment seg. Reads of
  // earlier instances may still wait on the link as the CMD write starts.
  steady_start(pattern, period);
  target = STEADY_WARM + STEADY_WARM % 2;
  due = steady_due_of(target);
  apb_at = due + phase - perf_apb_cycles;
  while (longint'(cycle) < apb_at) @(negedge clk);
  cmd_expected = py($sformatf("cmd %0d %0d 0 0", op, STEADY_FUNC));
  cmd_op = op;
  cmd_func = STEADY_FUNC;
  steady_cmd_at = -1;
  steady_irq_at = -1;
  steady_scrub_end = -1;
  steady_irq_watch = 1;
  apb_write(REG_CMD, 32'(op) | 32'(STEADY_FUNC) << 8);
  wait (steady_cmd_at >= 0);
  write_at = steady_cmd_at;
  name = $sformatf("%s, CMD write %0d cycles after the reads", name, write_at - due);

  steady_wait_end(write_at, ended, stopped_at, status);
  steady_irq_watch = 0;
  if (ended && status[7:4] == 0 && op != OP_LOCK) sweep_assigned = 0;
  check(ended, $sformatf("STEADY %s: the command never ended, %0d cycles after the reads stopped",
                         name, STEADY_AFTER_STOP));
  check(!ended || (status[7:4] == 0 && status[11:8] == op && cmd_expected.atoi() == 0),
        $sformatf("STEADY %s: CMD_STATUS %08x, expected OK (model %s)", name, status,
                  cmd_expected));
  check(!ended || steady_irq_at >= 0,
        $sformatf("STEADY %s: irq never rose at the end of the command", name));
  if (!ended) steady_broken = 1;

  // end against its bound
  in_time = ended && stopped_at < 0 && steady_irq_at >= 0;
  end_at = in_time ? steady_irq_at : write_at + STEADY_END_LIMIT - 1;
  origin = op != OP_LOCK && steady_scrub_end > write_at && steady_scrub_end <= end_at ?
      steady_scrub_end : write_at;
  took = int'(end_at - write_at);
  past = int'(end_at - origin);
  in_bound = in_time && past <= STEADY_END_BOUND;
  if (!in_time) since = $sformatf("no end within %0d cycles of the CMD write", STEADY_END_LIMIT);
  else if (origin == write_at) since = $sformatf("ended %0d cycles after the CMD write", took);
  else since = $sformatf("ended %0d cycles after the CMD write and %0d after the scrub", took,
                         past);
  named_check($sformatf("%s-end", test_name), in_bound,
              $sformatf("STEADY %s: %s, limit %0d", name, since, STEADY_END_BOUND));
  outcome = !ended ? $sformatf("no end by %0d", STEADY_END_LIMIT) :
      !in_time ? $sformatf("no end by %0d, ended after the reads stopped", STEADY_END_LIMIT) :
      origin == write_at ? $sformatf("ended at %0d", took) :
      $sformatf("ended at %0d, %0d after the scrub", took, past);
  length = end_at - write_at + 1;
  stall = steady_refused(write_at, end_at);
  check_if_status(STEADY_FUNC);

  // The same reads with no command, over as many cycles from a later even
  // instance at the same offset, in the state the command leaves
  if (!in_time) begin
    steady_stop();
    steady_settle(seg);
    steady_start(pattern, period);
    next = target;
  end else begin
    next = target + 2;
    while (steady_due_of(next) + (write_at - due) <= end_at) next += 2;
  end
  base_at = steady_due_of(next) + (write_at - due);
  while (longint'(cycle) <= base_at + length + 2) @(posedge clk);
  base = steady_refused(base_at, base_at + length - 1);
  steady_stop();
  steady_record = 0;

  // every read answered once
  size = 0;
  for (int slot = 0; slot < 2; slot++) begin
    check(steady_cpls[slot] - cpls[slot] == steady_pushed[slot] - pushed[slot],
          $sformatf("STEADY %s: %0d reads of VF %0d, %0d completions at m_tx", name,
                    steady_pushed[slot] - pushed[slot], slot == 0 ? STEADY_FUNC : STEADY_OTHER,
                    steady_cpls[slot] - cpls[slot]));
    size += steady_pushed[slot] - pushed[slot];
  end
  check_if_status(STEADY_FUNC);
  check_if_status(HOLD_RUNNER);
  if (pattern == STEADY_BEHIND) check_if_status(STEADY_OTHER);

  named_check($sformatf("%s-stall", test_name), stall - base <= STEADY_STALL_LIMIT,
              $sformatf("STEADY %s: s_rx refused in %0d cycles, %0d with no command, limit %0d more",
                        name, stall, base, STEADY_STALL_LIMIT));
  failed = sweep_model_failures() != failures_before || sv_failed != sv_before
      || u_dut.u_top_chk.failures != chk_before || !in_bound || stall - base > STEADY_STALL_LIMIT;

  steady_cases[command][pattern]++;
  steady_skips[command][pattern] += steady_skipped;
  if (!in_bound) steady_late[command][pattern]++;
  if (stall - base > STEADY_STALL_LIMIT) steady_over[command][pattern]++;
  if (stall - base > steady_worst[command][pattern]) begin
    steady_worst[command][pattern] = stall - base;
    steady_worst_at[command][pattern] = $sformatf("period %0d offset %0d segment %0d", period,
                                                  write_at - due, seg);
  end
  if (in_time && took > steady_longest[command][pattern]) steady_longest[command][pattern] = took;
  if (in_time && past > steady_longest_bound[command][pattern])
    steady_longest_bound[command][pattern] = past;
  verdict = "";
  if (failed) verdict = ", FAILED";
  $display("STEADY %s: %s, %0d reads, s_rx refused %0d (at%s) against %0d with no command, IF_STATUS %s%s",
           name, outcome, size, stall, steady_cycles(write_at, end_at), base,
           py($sformatf("if_status %0d", STEADY_FUNC)), verdict);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Function 1 runs on stream 0 and keeps 16 reads of 512 bytes open, answered
// with 64-byte stream completions, so s_rx carries a beat in every cycle. VF 2
// is the function under command and VF 3 is unlocked. One read goes every
// period from 2 below to 2 above its round trip, the two-read patterns every
// 39, 40 and 41 cycles, and fast reads every 4 to 8 cycles.
// +hold_steady_commands and +hold_steady_patterns take bit masks, for
// diagnosis only.
task automatic test_hold_steady();
  int commands, patterns, refused, idle, low, high, phases;
  int period_low[STEADY_PATTERNS], period_high[STEADY_PATTERNS];

  if (!$value$plusargs("hold_steady_commands=%d", commands)) commands = 'hF;
  if (!$value$plusargs("hold_steady_patterns=%d", patterns)) patterns = 'hF;
  if (commands != 'hF || patterns != 'hF)
    $display("STEADY runs commands %x patterns %x only, for diagnosis", commands, patterns);

  // set-up
  enumerate(4);
  stream_up(0);
  host($sformatf("cfg_wr %0d 0x48 3 %0d", HOLD_RUNNER, 32'h2910));
  wait_idle();
  bring_up(HOLD_RUNNER, 0);
  void'(py("set latency_check 0"));
  void'(py("set rcb 64"));
  cpl_gap = 1;
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  apb_write(REG_IRQ_ENABLE, 32'h1);
  perf_apb_measure();
  hold_feed = 1;

  // The enumeration's writes of VF 2 and VF 3 are not counted
  steady_pushed = '{0, 0};
  steady_cpls = '{0, 0};

  // full rate with no host read
  hold_wait_steady(64);
  refused = 0;
  idle = 0;
  for (int n = 0; n < HOLD_STEADY; n++) begin
    @(posedge clk);
    if (!s_rx_valid) idle++;
    else if (!s_rx_ready) refused++;
  end
  $display("STEADY full rate: %0d cycles, %0d without a beat offered, %0d refused", HOLD_STEADY,
           idle, refused);
  check(idle == 0 && refused == 0,
        $sformatf("full rate: s_rx idle in %0d and refused in %0d of %0d cycles", idle, refused,
                  HOLD_STEADY));

  // round trips, clear from CONFIG_UNLOCKED and on stream 0 from RUN
  sweep_prepare(SWEEP_LOCK);
  for (int pattern = 0; pattern < STEADY_BEHIND; pattern++)
    steady_round_trip(pattern, "CONFIG_UNLOCKED", steady_trip[0][pattern]);
  sweep_prepare(SWEEP_STOP);
  for (int pattern = 0; pattern < STEADY_BEHIND; pattern++)
    steady_round_trip(pattern, "RUN", steady_trip[1][pattern]);

  // sweep
  period_low[STEADY_PAIR] = STEADY_PAIR_LOW;
  period_high[STEADY_PAIR] = STEADY_PAIR_HIGH;
  period_low[STEADY_BEHIND] = STEADY_PAIR_LOW;
  period_high[STEADY_BEHIND] = STEADY_PAIR_HIGH;
  period_low[STEADY_FAST] = STEADY_FAST_PERIOD;
  period_high[STEADY_FAST] = STEADY_FAST_PERIOD;
  for (int command = 0; command < STEADY_COMMANDS; command++) begin
    if (!commands[command]) continue;
    period_low[STEADY_SINGLE] = steady_trip[steady_protection(command)][STEADY_SINGLE]
        - STEADY_AROUND;
    period_high[STEADY_SINGLE] = period_low[STEADY_SINGLE] + 2 * STEADY_AROUND;
    for (int pattern = 0; pattern < STEADY_PATTERNS; pattern++) begin
      if (!patterns[pattern]) continue;
      steady_worst[command][pattern] = -1000;
      steady_worst_at[command][pattern] = "";
      low = period_low[pattern];
      high = period_high[pattern];
      phases = pattern == STEADY_FAST ? STEADY_FAST_PHASES : STEADY_PHASES;
      // The first read after the CMD write takes each segment in turn, so
      // every offset meets both segments over two periods
      for (int period = low; period <= high; period++)
        for (int phase = 0; phase < phases; phase++)
          steady_case(command, pattern, period, phase, (period + phase) % SEG_N);
    end
  end

  // summary
  $display("STEADY stall above the same reads with no command, limit %0d, and the end, limit %0d cycles from the CMD write or the end of the scrub",
           STEADY_STALL_LIMIT, STEADY_END_BOUND);
  for (int command = 0; command < STEADY_COMMANDS; command++)
    for (int pattern = 0; pattern < STEADY_PATTERNS; pattern++)
      if (steady_cases[command][pattern] != 0)
        $display("STEADY SUMMARY %-26s %-15s %0d cases, worst stall %0d at %s, %0d over the limit, longest end %0d after the CMD write and %0d after its origin, %0d past the limit, %0d instances skipped",
                 sweep_command_name(command), steady_pattern_name(pattern),
                 steady_cases[command][pattern], steady_worst[command][pattern],
                 steady_worst_at[command][pattern], steady_over[command][pattern],
                 steady_longest[command][pattern], steady_longest_bound[command][pattern],
                 steady_late[command][pattern], steady_skips[command][pattern]);

  hold_feed = 0;
  wait_idle();
  check_if_status(STEADY_FUNC);
  check_if_status(HOLD_RUNNER);
  check_stream_status(0);
endtask

task automatic run_test_hold_steady(input string name);
  case (name)
    "top-hold-steady", "top-hold-steady-small": test_hold_steady();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
