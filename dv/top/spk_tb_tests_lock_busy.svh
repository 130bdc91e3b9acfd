// ============================================================================
// spk_tb_tests_lock_busy.svh : LOCK of a quiescent VF under configuration traffic
// ============================================================================

function automatic bit lock_busy_test(input string name);
  return name == "top-lock-cfg-busy" || name == "top-lock-cfg-busy-small";
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
// LOCK of a quiescent function ends within LOCK_BUSY_LIMIT cycles of the
// cycle in which its CMD write is accepted, whatever configuration requests
// the other functions receive.
localparam int LOCK_BUSY_LIMIT        = 32;

localparam int LOCK_BUSY_FUNC         = 2;
localparam int LOCK_BUSY_OTHER        = 3;
localparam int LOCK_BUSY_OUTSTANDING  = 16;
localparam int LOCK_BUSY_FIRST_PERIOD = 2;
localparam int LOCK_BUSY_LAST_PERIOD  = 12;
localparam int LOCK_BUSY_WARM_UP      = 96;
localparam int LOCK_BUSY_GIVE_UP      = 1000;
localparam int LOCK_BUSY_DRAIN        = 2000;
localparam int LOCK_BUSY_LEAD         = 8;
localparam int LOCK_BUSY_TRIES        = 3;
localparam int LOCK_BUSY_FIRST_OFFSET = -4;
localparam int LOCK_BUSY_LAST_OFFSET  = 4;
localparam logic [31:0] LOCK_BUSY_CERE = 32'h1;

// Request patterns
localparam int LOCK_BUSY_VF       = 0;
localparam int LOCK_BUSY_PF       = 1;
localparam int LOCK_BUSY_MIX      = 2;
localparam int LOCK_BUSY_WRITES   = 3;
localparam int LOCK_BUSY_SEGMENT  = 4;
localparam int LOCK_BUSY_PATTERNS = 5;

// Periods of the VF 3 reads in the cases with a write of VF 2
localparam int LOCK_BUSY_OWN_FAST = 6;
localparam int LOCK_BUSY_OWN_SLOW = 9;

function automatic string lock_busy_pattern_name(input int pattern);
  case (pattern)
    LOCK_BUSY_VF: return "VF 3 reads";
    LOCK_BUSY_PF: return "PF reads";
    LOCK_BUSY_MIX: return "VF 3 and PF reads";
    LOCK_BUSY_WRITES: return "VF 3 writes and reads";
    default: return "pairs in both segments";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Configuration traffic of the other functions
// ----------------------------------------------------------------------------
// One slot every lock_busy_period cycles, while no more than
// LOCK_BUSY_OUTSTANDING requests wait for their completions. A slot of the
// pair pattern puts two requests in one beat, the second in segment 1.
bit lock_busy_on = 0;
int lock_busy_pattern = LOCK_BUSY_VF;
int lock_busy_period = 6;
longint lock_busy_last = 0;
int lock_busy_slot = 0;
int lock_busy_sent = 0;
int lock_busy_done = 0;

function automatic string lock_busy_write_other();
  logic [31:0] devctl;
  devctl = cfg_value(LOCK_BUSY_OTHER, 'h48);
  return $sformatf("cfg_wr %0d %0d 1 %0d", LOCK_BUSY_OTHER, 'h48, devctl ^ LOCK_BUSY_CERE);
endfunction

function automatic void lock_busy_send(input string command);
  string answer;
  answer = py(command);
  if (answer == "error") return;
  u_link.push(answer);
  lock_busy_sent++;
endfunction

function automatic void lock_busy_fill();
  int width;
  width = lock_busy_pattern == LOCK_BUSY_SEGMENT ? 2 : 1;
  if (lock_busy_sent - lock_busy_done + width > LOCK_BUSY_OUTSTANDING) return;
  case (lock_busy_pattern)
    LOCK_BUSY_VF: lock_busy_send($sformatf("cfg_rd %0d 0", LOCK_BUSY_OTHER));
    LOCK_BUSY_PF: lock_busy_send("cfg_rd 0 0");
    LOCK_BUSY_MIX: lock_busy_send(lock_busy_slot % 2 == 0 ? $sformatf("cfg_rd %0d 0", LOCK_BUSY_OTHER)
                                                          : "cfg_rd 0 0");
    LOCK_BUSY_WRITES:
      case (lock_busy_slot % 3)
        0: lock_busy_send(lock_busy_write_other());
        1: lock_busy_send($sformatf("cfg_rd %0d %0d", LOCK_BUSY_OTHER, 'h48));
        default: lock_busy_send($sformatf("cfg_rd %0d 0", LOCK_BUSY_OTHER));
      endcase
    default: begin
      lock_busy_send($sformatf("cfg_rd %0d 0", LOCK_BUSY_OTHER));
      lock_busy_send(lock_busy_slot % 2 == 0 ? "cfg_rd 0 0" : lock_busy_write_other());
    end
  endcase
  lock_busy_slot++;
  lock_busy_last = longint'(cycle);
endfunction

always @(negedge clk) begin
  if (lock_busy_on && !rst && !link_reset
      && longint'(cycle) >= lock_busy_last + longint'(lock_busy_period))
    lock_busy_fill();
end

// ----------------------------------------------------------------------------
// Monitors
// ----------------------------------------------------------------------------
// The CMD write is the APB access phase that completes at REG_CMD. The
// command's end is the first cycle with irq high after it, which is the
// first cycle in which CMD_STATUS reads busy low.
bit lock_busy_watch = 0;
bit lock_busy_own_open = 0;
longint lock_busy_apb_at = -1;
longint lock_busy_cmd_at = -1;
longint lock_busy_end_at = -1;
longint lock_busy_own_taken = -1;
int lock_busy_own_segment = -1;
longint lock_busy_own_cpl = -1;
int lock_busy_segment1 = 0;
int lock_busy_disagree = 0;

function automatic bit lock_busy_cfg_header(input logic [7:0] fmt_type);
  return fmt_type == 8'h04 || fmt_type == 8'h44;
endfunction

always @(posedge clk) begin
  if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite)
    lock_busy_apb_at = longint'(cycle);
  if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == REG_CMD) begin
    lock_busy_cmd_at = longint'(cycle);
    lock_busy_end_at = -1;
  end else if (lock_busy_cmd_at >= 0 && lock_busy_end_at < 0 && irq) begin
    lock_busy_end_at = longint'(cycle);
  end

  // CMD_STATUS and irq agree, give or take the cycle of the read data
  if (lock_busy_watch && s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite
      && s_apb_paddr == REG_CMD_STATUS && lock_busy_cmd_at >= 0
      && longint'(cycle) > lock_busy_cmd_at) begin
    if (!s_apb_prdata[0] && lock_busy_end_at < 0) lock_busy_disagree++;
    if (s_apb_prdata[0] && lock_busy_end_at >= 0 && longint'(cycle) > lock_busy_end_at + 1)
      lock_busy_disagree++;
  end

  // configuration requests taken on s_rx
  if (s_rx_valid && s_rx_ready)
    for (int seg = 0; seg < SEG_N; seg++)
      if (s_rx_sop[seg] && lock_busy_cfg_header(s_rx_data[256*seg+:8])) begin
        if (seg == 1 && lock_busy_on) lock_busy_segment1++;
        if (lock_busy_own_open && lock_busy_own_taken < 0 && s_rx_data[256*seg+:8] == 8'h44
            && s_rx_data[256*seg+72+:8] == 8'(LOCK_BUSY_FUNC)) begin
          lock_busy_own_taken = longint'(cycle);
          lock_busy_own_segment = seg;
        end
      end

  // completions at m_tx, clear or behind a stream prefix
  if (m_tx_valid && m_tx_ready)
    for (int seg = 0; seg < SEG_N; seg++)
      if (m_tx_sop[seg]) begin
        int base;
        logic [7:0] fmt_type, completer;
        base = m_tx_data[256*seg+:8] == 8'h9E ? 96 : 0;
        fmt_type = m_tx_data[256*seg+base+:8];
        completer = m_tx_data[256*seg+base+40+:8];
        if (fmt_type == 8'h0A || fmt_type == 8'h4A) begin
          if (completer != 8'(LOCK_BUSY_FUNC)) lock_busy_done++;
          else if (lock_busy_own_open && lock_busy_own_cpl < 0)
            lock_busy_own_cpl = longint'(cycle);
        end
      end
end

// ----------------------------------------------------------------------------
// One LOCK
// ----------------------------------------------------------------------------
bit lock_busy_assigned = 0;
bit lock_busy_abort = 0;
int lock_busy_apb_lead = 2;
int lock_busy_push_lead = 1;
int lock_busy_cases = 0;
int lock_busy_failed_cases = 0;

// Cycles from the CMD write to the end, or -1 when the command outlived the
// traffic's limit, with the cycles from the stop of the traffic to the end
int lock_busy_end[LOCK_BUSY_PATTERNS][LOCK_BUSY_LAST_PERIOD+1];
int lock_busy_late[LOCK_BUSY_PATTERNS][LOCK_BUSY_LAST_PERIOD+1];
string lock_busy_own_text[$];

function automatic int lock_busy_failures();
  string field[$];
  words(py("result"), field);
  return field[1].atoi() + sv_failed + u_dut.u_top_chk.failures;
endfunction

task automatic lock_busy_drain(input string name);
  int waited;
  lock_busy_on = 0;
  waited = 0;
  while ((lock_busy_done < lock_busy_sent || u_link.busy()) && waited < LOCK_BUSY_DRAIN) begin
    @(posedge clk);
    waited++;
  end
  check(lock_busy_done == lock_busy_sent,
        $sformatf("%s: %0d of %0d configuration requests of VF 3 and the PF completed", name,
                  lock_busy_done, lock_busy_sent));
  sweep_wait_owed(0);
  sweep_wait_owed(LOCK_BUSY_OTHER);
endtask

// LOCK of VF 2, bound and in CONFIG_UNLOCKED, with the traffic of pattern at
// period running. With own set, VF 2 also gets a CfgWr of DEVCTL CERE, which
// is allowed while locked, taken offset cycles from the CMD write. Returns
// the cycles from the CMD write to the end (-1 if it never ended under the
// traffic), the cycles from the stop of the traffic to the end, and the
// offset at which the write of VF 2 was taken.
task automatic lock_busy_case(input int pattern, input int period, input bit own,
                              input int offset, output int ended, output int late,
                              output int reached);
  string name, phase, answer;
  logic [31:0] status, if_value, devctl, written, word[8];
  longint call_at, write_at, base, stop_at;
  int outstanding, waited, failures_before, segment1, own_ident;
  string outcome, own_text, verdict;
  rx_item item;

  name = own ? $sformatf("LOCK with a VF 2 write at k %0d, VF 3 reads every %0d", offset, period)
             : $sformatf("LOCK under %s every %0d", lock_busy_pattern_name(pattern), period);
  ended = -1;
  late = -1;
  reached = -1000;
  own_ident = -1;
  failures_before = lock_busy_failures();

  // VF 2 bound, quiescent, traffic running
  if (!lock_busy_assigned) begin
    fw_cmd(OP_BIND, LOCK_BUSY_FUNC, 0);
    lock_busy_assigned = cmd_expected.atoi() == 0;
  end
  apb_write(REG_IRQ_STATUS, 32'h1);
  lock_busy_pattern = pattern;
  lock_busy_period = period;
  lock_busy_slot = 0;
  lock_busy_segment1 = 0;
  lock_busy_last = longint'(cycle);
  lock_busy_sent = 0;
  lock_busy_done = 0;
  lock_busy_on = 1;
  wait_cycles(LOCK_BUSY_WARM_UP);
  check(lock_busy_done > 0 && !irq,
        $sformatf("%s: %0d completions in %0d cycles of traffic, irq %b before the command", name,
                  lock_busy_done, LOCK_BUSY_WARM_UP, irq));

  // CMD write, and the write of VF 2 put at the head of the link queue
  lock_busy_cmd_at = -1;
  lock_busy_end_at = -1;
  lock_busy_own_taken = -1;
  lock_busy_own_segment = -1;
  lock_busy_own_cpl = -1;
  lock_busy_disagree = 0;
  lock_busy_watch = 1;
  lock_busy_own_open = own;
  cmd_op = -1;
  @(negedge clk);
  call_at = longint'(cycle) + (own ? LOCK_BUSY_LEAD : 0);
  written = cfg_value(LOCK_BUSY_FUNC, 'h48) ^ LOCK_BUSY_CERE;
  fork
    begin
      while (longint'(cycle) < call_at) @(negedge clk);
      outstanding = lock_busy_sent - lock_busy_done;
      fw_cmd_issue(OP_LOCK, LOCK_BUSY_FUNC);
    end
    if (own) begin
      while (longint'(cycle) < call_at + lock_busy_apb_lead + offset - lock_busy_push_lead)
        @(negedge clk);
      if (longint'(cycle) >= call_at) wait (cmd_op == OP_LOCK);
      answer = py($sformatf("cfg_wr %0d %0d 1 %0d", LOCK_BUSY_FUNC, 'h48, written));
      if (answer != "error") begin
        item = new(answer);
        u_link.queue.push_front(item);
        own_ident = item.ident;
      end
    end
  join
  wait (lock_busy_cmd_at >= 0);
  write_at = lock_busy_cmd_at;

  // wait for the end, then stop the traffic if it has not come
  stop_at = -1;
  do apb_read(REG_CMD_STATUS, status);
  while (status[0] && longint'(cycle) - write_at < LOCK_BUSY_GIVE_UP);
  if (status[0]) begin
    check(0, $sformatf("%s: LOCK of quiescent VF 2 still running %0d cycles after the CMD write, %0d requests of other functions outstanding at the CMD write",
                       name, longint'(cycle) - write_at, outstanding));
    lock_busy_on = 0;
    stop_at = longint'(cycle);
    do apb_read(REG_CMD_STATUS, status);
    while (status[0] && longint'(cycle) - stop_at < LOCK_BUSY_GIVE_UP);
  end
  if (status[0]) begin
    check(0, $sformatf("%s: LOCK still running %0d cycles after the traffic stopped", name,
                       longint'(cycle) - stop_at));
    lock_busy_abort = 1;
    lock_busy_watch = 0;
    lock_busy_own_open = 0;
    return;
  end
  wait (lock_busy_end_at >= 0);
  lock_busy_watch = 0;
  answer = py($sformatf("cmd_done %0d", status[7:4]));
  check(status[7:4] == 0 && answer == "0" && status[11:8] == OP_LOCK,
        $sformatf("%s: CMD_STATUS %08x, model status %s, expected LOCK with OK", name, status,
                  answer));
  check(lock_busy_disagree == 0,
        $sformatf("%s: %0d CMD_STATUS reads disagree with irq on the end at %0d", name,
                  lock_busy_disagree, lock_busy_end_at - write_at));
  if (stop_at < 0) ended = int'(lock_busy_end_at - write_at);
  else late = int'(lock_busy_end_at - stop_at);

  // VF 2 is quiescent from the CMD write, or from the completion of its own
  // write when that leaves m_tx before the end
  base = write_at;
  if (own) begin
    reached = lock_busy_own_taken < 0 ? -1000 : int'(lock_busy_own_taken - write_at);
    if (lock_busy_own_cpl > base && lock_busy_own_cpl < lock_busy_end_at)
      base = lock_busy_own_cpl;
  end
  if (stop_at < 0)
    check(lock_busy_end_at - base <= LOCK_BUSY_LIMIT,
          $sformatf("%s: LOCK ended %0d cycles after the CMD write%s, limit %0d", name,
                    lock_busy_end_at - write_at,
                    base == write_at ? "" : $sformatf(" and %0d after VF 2's completion",
                                                      lock_busy_end_at - base),
                    LOCK_BUSY_LIMIT));

  // state and snapshot, read while the traffic runs on
  apb_read(REG_IF_STATUS + 16'(4 * LOCK_BUSY_FUNC), if_value);
  check(if_value[1:0] == 2'd1 && if_value[2],
        $sformatf("%s: IF_STATUS[%0d] %08x, expected CONFIG_LOCKED and bound", name,
                  LOCK_BUSY_FUNC, if_value));
  check_if_status(LOCK_BUSY_FUNC);
  snap_expected(LOCK_BUSY_FUNC, word);
  snap_check(LOCK_BUSY_FUNC, word, name);

  // every request answered
  segment1 = lock_busy_segment1;
  lock_busy_drain(name);
  if (own) begin
    sweep_wait_owed(LOCK_BUSY_FUNC);
    lock_busy_own_open = 0;
    check(lock_busy_own_cpl >= 0, $sformatf("%s: the write of VF 2 got no completion", name));
    host($sformatf("cfg_rd %0d %0d", LOCK_BUSY_FUNC, 'h48));
    sweep_wait_owed(LOCK_BUSY_FUNC);
    void'($sscanf(py("last_cpl_data"), "%h", devctl));
    check(devctl[15:0] == written[15:0],
          $sformatf("%s: DEVCTL of VF 2 reads %04x, expected the write %04x", name, devctl[15:0],
                    written[15:0]));
    phase = own_ident < 0 ? "none" : py($sformatf("race_phase %0d", own_ident));
  end
  if (pattern == LOCK_BUSY_SEGMENT)
    check(segment1 > 0, $sformatf("%s: no configuration request started in segment 1", name));

  // back to CONFIG_UNLOCKED
  fw_cmd(OP_STOP, LOCK_BUSY_FUNC);
  if (cmd_expected.atoi() == 0) lock_busy_assigned = 0;
  check_if_status(LOCK_BUSY_FUNC);
  check_if_status(LOCK_BUSY_OTHER);

  lock_busy_cases++;
  if (stop_at < 0) outcome = $sformatf("ended after %0d cycles", ended);
  else
    outcome = $sformatf("not ended after %0d cycles, ended %0d cycles after the traffic stopped",
                        stop_at - write_at, late);
  own_text = "";
  if (own)
    own_text = $sformatf(", VF 2 write taken at %0d in segment %0d, completion at %0d, %s", reached,
                         lock_busy_own_segment, lock_busy_own_cpl - write_at, phase);
  verdict = "";
  if (lock_busy_failures() != failures_before) begin
    lock_busy_failed_cases++;
    verdict = ", FAILED";
  end
  $display("LOCK BUSY %s: CMD write at cycle %0d, %0d outstanding, %s%s, %0d requests in segment 1%s",
           name, write_at, outstanding, outcome, own_text, segment1, verdict);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Stream 0 is active and VF 2 is assigned to it by BIND with no traffic of
// its own. For each pattern and period VF 2 is locked, checked and stopped.
// Then VF 2 gets an allowed CfgWr at each offset around its CMD write.
function automatic string lock_busy_result(input int ended, input int late);
  return ended >= 0 ? $sformatf("%0d", ended) : late >= 0 ? $sformatf("hang (%0d)", late) : "-";
endfunction

task automatic test_lock_cfg_busy();
  int ended, late, reached;
  longint started;
  string line;

  enumerate(6);
  stream_up(0);
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  apb_write(REG_IRQ_ENABLE, 32'h1);

  // cycles from the call of an APB write at a falling edge to its access phase
  @(negedge clk);
  started = longint'(cycle);
  lock_busy_apb_at = -1;
  apb_write(REG_IRQ_ENABLE, 32'h1);
  wait (lock_busy_apb_at >= 0);
  lock_busy_apb_lead = int'(lock_busy_apb_at - started);
  $display("LOCK BUSY APB write accepted %0d cycles after its call", lock_busy_apb_lead);

  foreach (lock_busy_end[p, k]) begin
    lock_busy_end[p][k] = -1;
    lock_busy_late[p][k] = -1;
  end

  // each pattern at each period
  for (int pattern = 0; pattern < LOCK_BUSY_PATTERNS && !lock_busy_abort; pattern++) begin
    if (pattern == LOCK_BUSY_SEGMENT && SEG_N == 1) continue;
    for (int period = LOCK_BUSY_FIRST_PERIOD; period <= LOCK_BUSY_LAST_PERIOD && !lock_busy_abort;
         period++) begin
      lock_busy_case(pattern, period, 0, 0, ended, late, reached);
      lock_busy_end[pattern][period] = ended;
      lock_busy_late[pattern][period] = late;
    end
  end

  // an allowed write of VF 2 around its CMD write
  for (int i = 0; i < 2; i++) begin
    int period;
    period = i == 0 ? LOCK_BUSY_OWN_FAST : LOCK_BUSY_OWN_SLOW;
    line = "";
    for (int offset = LOCK_BUSY_FIRST_OFFSET; offset <= LOCK_BUSY_LAST_OFFSET && !lock_busy_abort;
         offset++) begin
      reached = -1000;
      for (int attempt = 0; attempt < LOCK_BUSY_TRIES && reached != offset && !lock_busy_abort;
           attempt++) begin
        lock_busy_case(LOCK_BUSY_VF, period, 1, offset, ended, late, reached);
        if (reached != offset && reached > -1000) lock_busy_push_lead += reached - offset;
      end
      check(reached == offset || lock_busy_abort,
            $sformatf("LOCK with a VF 2 write: offset %0d never reached", offset));
      line = {line, $sformatf(" k %0d: %s", offset, lock_busy_result(ended, late))};
    end
    lock_busy_own_text.push_back($sformatf("VF 3 reads every %0d with a VF 2 write,%s",
                                           period, line));
  end

  // summary
  $display("LOCK BUSY cycles from the CMD write to the end, limit %0d, hang (n) = not ended after %0d cycles and ended n cycles after the traffic stopped",
           LOCK_BUSY_LIMIT, LOCK_BUSY_GIVE_UP);
  for (int pattern = 0; pattern < LOCK_BUSY_PATTERNS; pattern++) begin
    if (pattern == LOCK_BUSY_SEGMENT && SEG_N == 1) continue;
    line = "";
    for (int period = LOCK_BUSY_FIRST_PERIOD; period <= LOCK_BUSY_LAST_PERIOD; period++)
      line = {line, $sformatf(" p %0d: %s", period,
                              lock_busy_result(lock_busy_end[pattern][period],
                                               lock_busy_late[pattern][period]))};
    $display("LOCK BUSY SUMMARY %s,%s", lock_busy_pattern_name(pattern), line);
  end
  foreach (lock_busy_own_text[i]) $display("LOCK BUSY SUMMARY %s", lock_busy_own_text[i]);
  $display("LOCK BUSY %0d cases, %0d with a failed check", lock_busy_cases,
           lock_busy_failed_cases);
  lock_busy_on = 0;
endtask

task automatic run_test_lock_busy(input string name);
  case (name)
    "top-lock-cfg-busy", "top-lock-cfg-busy-small": test_lock_cfg_busy();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
