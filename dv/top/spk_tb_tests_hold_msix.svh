// ============================================================================
// spk_tb_tests_hold_msix.svh : interrupt requests against LOCK, STOP and UNLOCK
// ============================================================================

function automatic bit hold_msix_test(input string name);
  return name == "top-hold-msix" || name == "top-hold-msix-small";
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int HOLD_MSIX_FUNC         = 2;
localparam int HOLD_MSIX_OTHER        = 3;
localparam int HOLD_MSIX_VECTOR       = 3;
localparam int HOLD_MSIX_OTHER_VECTOR = 1;
localparam int HOLD_MSIX_MIN_OFFSET   = 40;
localparam int HOLD_MSIX_PAST_END     = 3;
localparam int HOLD_MSIX_MAX_OFFSET   = 200;
localparam int HOLD_MSIX_BURST        = 40;
localparam int HOLD_MSIX_END_LIMIT    = 200;
localparam int HOLD_MSIX_GIVE_UP      = 4000;
localparam int HOLD_MSIX_SETTLE       = 48;

// Commands, request patterns and what a request leads to
localparam int HOLD_MSIX_LOCK     = 0;
localparam int HOLD_MSIX_STOP     = 1;
localparam int HOLD_MSIX_UNLOCK   = 2;
localparam int HOLD_MSIX_COMMANDS = 3;

localparam int HOLD_MSIX_SINGLE   = 0;
localparam int HOLD_MSIX_EVERY    = 1;
localparam int HOLD_MSIX_OTHERS   = 2;
localparam int HOLD_MSIX_PATTERNS = 3;

localparam int HOLD_MSIX_CLEAR    = -1;
localparam int HOLD_MSIX_NONE     = -3;

function automatic string hold_msix_command_name(input int command);
  case (command)
    HOLD_MSIX_LOCK: return "LOCK";
    HOLD_MSIX_STOP: return "STOP";
    default: return "UNLOCK";
  endcase
endfunction

function automatic int hold_msix_opcode(input int command);
  case (command)
    HOLD_MSIX_LOCK: return OP_LOCK;
    HOLD_MSIX_STOP: return OP_STOP;
    default: return OP_UNLOCK;
  endcase
endfunction

function automatic string hold_msix_pattern_name(input int pattern, input bit reads);
  string name;
  case (pattern)
    HOLD_MSIX_SINGLE: name = "VF 2 once";
    HOLD_MSIX_EVERY: name = "VF 2 every cycle";
    default: name = "VF 3 every cycle";
  endcase
  return reads ? {name, " with reads"} : name;
endfunction

// State codes of IF_STATUS before and after each command
function automatic int hold_msix_start_state(input int command);
  case (command)
    HOLD_MSIX_LOCK: return 0;
    HOLD_MSIX_STOP: return 2;
    default: return 1;
  endcase
endfunction

function automatic int hold_msix_end_state(input int command);
  return command == HOLD_MSIX_LOCK ? 1 : 0;
endfunction

// A request is seen before the command (phase 0), under the fence of STOP and
// UNLOCK (phase 1) or after the state change (phase 2). This gives its MWr.
function automatic int hold_msix_outcome(input int command, input int phase);
  if (command == HOLD_MSIX_LOCK) return phase == 0 ? HOLD_MSIX_CLEAR : 0;
  case (phase)
    0: return 0;
    1: return HOLD_MSIX_NONE;
    default: return HOLD_MSIX_CLEAR;
  endcase
endfunction

// Section 10.3 at the ports: before the CMD write the old state, after the
// read that shows busy low the new one, and either in between. LOCK raises
// no fence.
function automatic bit hold_msix_phase_allowed(input int command, input int phase,
                                               input longint taken, input longint written,
                                               input longint ended);
  if (command == HOLD_MSIX_LOCK && phase == 1) return 0;
  if (taken < written) return phase == 0;
  if (ended >= 0 && taken > ended) return phase == 2;
  return 1;
endfunction

function automatic string hold_msix_protection(input int stream);
  if (stream == HOLD_MSIX_CLEAR) return "clear";
  if (stream == HOLD_MSIX_NONE) return "none";
  return $sformatf("stream %0d", stream);
endfunction

// ----------------------------------------------------------------------------
// Monitors
// ----------------------------------------------------------------------------
bit hold_msix_watch = 0;
bit hold_msix_reads = 0;
bit hold_msix_counting = 0;
bit hold_msix_beat_open = 0;
int hold_msix_stall = 0;
longint hold_msix_write_at = -1;

longint hold_msix_taken[$];
int hold_msix_taken_func[$];
longint hold_msix_refused[$];
longint hold_msix_read_planned[$];
longint hold_msix_read_offered[$];

// Interrupt MWrs at m_tx, with the stream or HOLD_MSIX_CLEAR, and the data
// of a clear one
longint hold_msix_mwr_at[$];
int hold_msix_mwr_func[$];
int hold_msix_mwr_stream[$];
longint hold_msix_mwr_address[$];
longint hold_msix_mwr_data[$];
int hold_msix_discards = 0;

// Completions of VF 2 at m_tx
longint hold_msix_cpl_at[$];

// Hold of the function, for the report only
longint hold_msix_hold_rise = -1;
longint hold_msix_hold_start[$];
int hold_msix_hold_length[$];

function automatic void hold_msix_clear();
  hold_msix_taken.delete();
  hold_msix_taken_func.delete();
  hold_msix_refused.delete();
  hold_msix_read_planned.delete();
  hold_msix_read_offered.delete();
  hold_msix_mwr_at.delete();
  hold_msix_mwr_func.delete();
  hold_msix_mwr_stream.delete();
  hold_msix_mwr_address.delete();
  hold_msix_mwr_data.delete();
  hold_msix_discards = 0;
  hold_msix_cpl_at.delete();
  hold_msix_hold_rise = -1;
  hold_msix_hold_start.delete();
  hold_msix_hold_length.delete();
  hold_msix_stall = 0;
  hold_msix_write_at = -1;
endfunction

// One DW MWr with First DW BE 0xF, clear or behind a stream prefix, and
// completions of VF 2
function automatic void hold_msix_tx(input logic [255:0] segment);
  int stream, base, header_dw;
  logic [7:0] fmt_type;
  logic [9:0] length;
  logic [31:0] low, high;
  stream = segment[7:0] == 8'h9E ? int'(segment[15:8]) : HOLD_MSIX_CLEAR;
  base = stream == HOLD_MSIX_CLEAR ? 0 : 96;
  fmt_type = segment[base+:8];
  length = {segment[base+16+:2], segment[base+24+:8]};
  if ((fmt_type == 8'h0A || fmt_type == 8'h4A) && segment[base+40+:8] == HOLD_MSIX_FUNC)
    hold_msix_cpl_at.push_back(longint'(cycle));
  if ((fmt_type != 8'h40 && fmt_type != 8'h60) || length != 1 || segment[base+56+:8] != 8'h0F)
    return;
  if (stream != HOLD_MSIX_CLEAR && segment[20]) begin
    hold_msix_discards++;
    return;
  end
  header_dw = fmt_type == 8'h40 ? 3 : 4;
  low = {segment[base+32*(header_dw-1)+:8], segment[base+32*(header_dw-1)+8+:8],
         segment[base+32*(header_dw-1)+16+:8], segment[base+32*(header_dw-1)+24+:8]};
  high = fmt_type == 8'h40 ? 32'h0 :
      {segment[base+64+:8], segment[base+72+:8], segment[base+80+:8], segment[base+88+:8]};
  hold_msix_mwr_at.push_back(longint'(cycle));
  hold_msix_mwr_func.push_back(int'(segment[base+40+:8]));
  hold_msix_mwr_stream.push_back(stream);
  hold_msix_mwr_address.push_back(longint'({high, low & 32'hFFFF_FFFC}));
  hold_msix_mwr_data.push_back(stream == HOLD_MSIX_CLEAR ?
                               longint'(segment[32*header_dw+:32]) : -1);
endfunction

always @(posedge clk) begin
  if (hold_msix_watch) begin
    if (s_msix_valid && s_msix_ready) begin
      hold_msix_taken.push_back(longint'(cycle));
      hold_msix_taken_func.push_back(int'(s_msix_func));
    end
    if (s_msix_valid && !s_msix_ready) hold_msix_refused.push_back(longint'(cycle));

    if (u_dut.u_tdi.if_rx_hold[HOLD_MSIX_FUNC]) begin
      if (hold_msix_hold_rise < 0) hold_msix_hold_rise = longint'(cycle);
    end else if (hold_msix_hold_rise >= 0) begin
      hold_msix_hold_start.push_back(hold_msix_hold_rise);
      hold_msix_hold_length.push_back(int'(longint'(cycle) - hold_msix_hold_rise));
      hold_msix_hold_rise = -1;
    end

    if (m_tx_valid && m_tx_ready)
      for (int seg = 0; seg < SEG_N; seg++)
        if (m_tx_sop[seg]) hold_msix_tx(m_tx_data[256*seg+:256]);

    // CfgRd0 headers in the cycle they are first offered
    if (s_rx_valid && !hold_msix_beat_open) begin
      hold_msix_beat_open = 1;
      for (int seg = 0; seg < SEG_N; seg++)
        if (s_rx_sop[seg] && s_rx_data[256*seg+:8] == 8'h04)
          hold_msix_read_offered.push_back(longint'(cycle));
    end
    if (s_rx_valid && s_rx_ready) hold_msix_beat_open = 0;

    if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && hold_msix_write_at < 0)
      hold_msix_write_at = longint'(cycle);
  end
  if (hold_msix_counting && s_rx_valid && !s_rx_ready) hold_msix_stall++;
end

// The read follows a request that s_msix takes at the coming edge, so the link
// offers its header in the cycle after the take.
always @(negedge clk) begin
  if (hold_msix_watch && hold_msix_reads && s_msix_valid && s_msix_ready) begin
    string answer;
    answer = py($sformatf("cfg_rd %0d 0", HOLD_MSIX_FUNC));
    if (answer != "error") u_link.push(answer);
    hold_msix_read_planned.push_back(longint'(cycle) + 1);
  end
end

// ----------------------------------------------------------------------------
// State of VF 2
// ----------------------------------------------------------------------------
bit hold_msix_assigned = 0;
int hold_msix_apb = 2;

function automatic logic [31:0] hold_msix_model_if(input int func);
  logic [31:0] value;
  void'($sscanf(py($sformatf("if_status %0d", func)), "%h", value));
  return value;
endfunction

task automatic hold_msix_command(input int op);
  fw_cmd(op, HOLD_MSIX_FUNC, 0);
  if (cmd_expected.atoi() == 0) begin
    if (op == OP_BIND) hold_msix_assigned = 1;
    if (op == OP_STOP || op == OP_UNLOCK) hold_msix_assigned = 0;
  end
endtask

// CONFIG_UNLOCKED with stream 0 assigned, RUN, or CONFIG_LOCKED
task automatic hold_msix_prepare(input int command);
  logic [31:0] state;
  int wanted;
  wanted = hold_msix_start_state(command);
  state = hold_msix_model_if(HOLD_MSIX_FUNC);
  if (state[1:0] == wanted && (wanted != 0 || hold_msix_assigned)) return;
  if (state[1:0] == 2) hold_msix_command(OP_STOP);
  else if (state[1:0] != 0) hold_msix_command(OP_UNLOCK);
  if (!hold_msix_assigned) hold_msix_command(OP_BIND);
  if (wanted != 0) hold_msix_command(OP_LOCK);
  if (wanted == 2) hold_msix_command(OP_START);
endtask

task automatic hold_msix_wait_owed(input int func);
  int waited;
  string left;
  waited = 0;
  left = py($sformatf("owed %0d", func));
  while (left != "0" && waited < 4000) begin
    wait_cycles(8);
    waited += 8;
    left = py($sformatf("owed %0d", func));
  end
  check(left == "0", $sformatf("function %0d still owed %s completions", func, left));
endtask

// ----------------------------------------------------------------------------
// Outcome of a case
// ----------------------------------------------------------------------------
// Whether the MWrs of the function, in the order they left, can be matched to
// its requests in the order taken, with each request seen in one phase that
// its take allows and the phases never going back.
function automatic bit hold_msix_fits(input int command, ref longint taken[$], ref int streams[$],
                                      input longint written, input longint ended);
  int n, m;
  bit fit[];
  n = taken.size();
  m = streams.size();
  fit = new[(n + 1) * (m + 1) * 3];
  for (int i = n; i >= 0; i--)
    for (int j = m; j >= 0; j--)
      for (int phase = 2; phase >= 0; phase--) begin
        bit ok;
        ok = i == n && j == m;
        for (int next = phase; i < n && next < 3 && !ok; next++) begin
          int outcome;
          if (!hold_msix_phase_allowed(command, next, taken[i], written, ended)) continue;
          outcome = hold_msix_outcome(command, next);
          if (outcome == HOLD_MSIX_NONE) ok = fit[((i + 1) * (m + 1) + j) * 3 + next];
          else if (j < m && streams[j] == outcome)
            ok = fit[((i + 1) * (m + 1) + j + 1) * 3 + next];
        end
        fit[(i * (m + 1) + j) * 3 + phase] = ok;
      end
  return fit[0];
endfunction

// Checks the MWrs of the case against its requests and returns a summary
function automatic string hold_msix_outcomes(input int command, input int pattern,
                                             input bit with_command, input longint written,
                                             input longint ended, input string name);
  int func, vector, clear, streamed;
  longint address, data;
  longint taken[$];
  int streams[$];
  string text;
  func = pattern == HOLD_MSIX_OTHERS ? HOLD_MSIX_OTHER : HOLD_MSIX_FUNC;
  vector = pattern == HOLD_MSIX_OTHERS ? HOLD_MSIX_OTHER_VECTOR : HOLD_MSIX_VECTOR;
  address = longint'(msix_address(func, vector));
  data = longint'(32'h5A00_0000 | func << 8 | vector);
  foreach (hold_msix_taken[i]) begin
    check(hold_msix_taken_func[i] == func,
          $sformatf("%s: request of function %0d taken, expected only %0d", name,
                    hold_msix_taken_func[i], func));
    if (hold_msix_taken_func[i] == func) taken.push_back(hold_msix_taken[i]);
  end
  clear = 0;
  streamed = 0;
  foreach (hold_msix_mwr_at[i]) begin
    check(hold_msix_mwr_func[i] == func,
          $sformatf("%s: interrupt MWr of function %0d at m_tx, expected only %0d", name,
                    hold_msix_mwr_func[i], func));
    if (hold_msix_mwr_func[i] != func) continue;
    check(hold_msix_mwr_address[i] == address
          && (hold_msix_mwr_data[i] < 0 || hold_msix_mwr_data[i] == data),
          $sformatf("%s: interrupt MWr to %x data %x, expected %x data %x", name,
                    hold_msix_mwr_address[i], hold_msix_mwr_data[i], address, data));
    streams.push_back(hold_msix_mwr_stream[i]);
    if (hold_msix_mwr_stream[i] == HOLD_MSIX_CLEAR) clear++;
    else streamed++;
  end
  check(hold_msix_discards == 0,
        $sformatf("%s: %0d interrupt MWrs sent as discard TLPs", name, hold_msix_discards));

  // VF 3 stays unlocked, and VF 2 without a command keeps its state
  if (pattern == HOLD_MSIX_OTHERS || !with_command) begin
    int expected;
    expected = pattern != HOLD_MSIX_OTHERS && hold_msix_start_state(command) != 0 ? 0 :
        HOLD_MSIX_CLEAR;
    check(streams.size() == taken.size(),
          $sformatf("%s: %0d interrupt MWrs for %0d requests", name, streams.size(),
                    taken.size()));
    foreach (streams[i])
      check(streams[i] == expected,
            $sformatf("%s: interrupt MWr %0d %s, expected %s", name, i,
                      hold_msix_protection(streams[i]), hold_msix_protection(expected)));
  end else begin
    string order;
    order = "";
    foreach (taken[i]) order = {order, $sformatf(" %0d", taken[i] - written)};
    foreach (streams[i])
      order = {order, i == 0 ? ", MWrs " : " ", hold_msix_protection(streams[i])};
    check(hold_msix_fits(command, taken, streams, written, ended),
          $sformatf("%s: requests taken at%s fit no order of states (CMD write at 0, end at %0d)",
                    name, order, ended - written));
  end

  if (pattern == HOLD_MSIX_SINGLE && taken.size() == 1)
    text = streams.size() == 0 ? "no MWr" : $sformatf("MWr %s", hold_msix_protection(streams[0]));
  else
    text = $sformatf("%0d taken, %0d clear, %0d on a stream", taken.size(), clear, streamed);
  return text;
endfunction

function automatic string hold_msix_holds(input longint written, output int retries);
  string text;
  text = "";
  foreach (hold_msix_hold_start[i])
    text = {text, $sformatf(" %0d+%0d", hold_msix_hold_start[i] - written,
                            hold_msix_hold_length[i])};
  retries = hold_msix_hold_start.size() > 1 ? hold_msix_hold_start.size() - 1 : 0;
  return text == "" ? " none" : text;
endfunction

// ----------------------------------------------------------------------------
// One case
// ----------------------------------------------------------------------------
function automatic int hold_msix_model_failures();
  string field[$];
  words(py("result"), field);
  return field[1].atoi();
endfunction

// The requests of the pattern are placed from the CMD write on, the single
// one offset cycles after it. A baseline writes IRQ_ENABLE in its place.
// Returns the offset of the first request taken, the end of the command
// from its write (-1 when it did not end), the refused cycles of s_rx, the
// requests taken, the holds that ended while the command still waited,
// whether the last request came after the end, and whether a check failed.
task automatic hold_msix_case(input int command, input int pattern, input bit reads,
                              input int offset, input bit with_command, output int reached,
                              output int end_at, output int stall, output int requests,
                              output int retries, output bit past_end, output bit failed);
  int op, func, vector, failures_before, sv_before, chk_before, dropped;
  longint start, planned, written, ended, waited, busy;
  logic [31:0] status, if_value;
  string name, outcome, holds;

  op = hold_msix_opcode(command);
  func = pattern == HOLD_MSIX_OTHERS ? HOLD_MSIX_OTHER : HOLD_MSIX_FUNC;
  vector = pattern == HOLD_MSIX_OTHERS ? HOLD_MSIX_OTHER_VECTOR : HOLD_MSIX_VECTOR;
  name = $sformatf("HOLD MSIX %s %s%s", with_command ? hold_msix_command_name(command) :
                   {"baseline of ", hold_msix_command_name(command)},
                   hold_msix_pattern_name(pattern, reads),
                   pattern == HOLD_MSIX_SINGLE ? $sformatf(" k %0d", offset) : "");
  hold_msix_prepare(command);
  wait_idle();
  failures_before = hold_msix_model_failures();
  sv_before = sv_failed;
  chk_before = u_dut.u_top_chk.failures;

  hold_msix_clear();
  hold_msix_reads = reads;
  hold_msix_watch = 1;
  @(negedge clk);
  start = longint'(cycle);
  planned = start + hold_msix_apb;
  hold_msix_counting = 1;
  ended = -1;
  status = 0;
  if (with_command) msix_free_func = HOLD_MSIX_FUNC;
  fork
    begin
      if (pattern == HOLD_MSIX_SINGLE) begin
        while (longint'(cycle) < planned + offset - 1) @(negedge clk);
        msix_request(func, vector);
      end else begin
        while (longint'(cycle) < planned - 1) @(negedge clk);
        while (longint'(cycle) < planned + HOLD_MSIX_BURST - 1) begin
          if (msix_queue.size() == 0) msix_request(func, vector);
          @(negedge clk);
        end
      end
    end
    begin
      if (with_command) begin
        fw_cmd_issue(op, HOLD_MSIX_FUNC);
        do begin
          apb_read(REG_CMD_STATUS, status);
          if (!status[0]) ended = longint'(cycle);
        end while (ended < 0 && longint'(cycle) - start < HOLD_MSIX_GIVE_UP);
        if (ended >= 0) fw_cmd_wait();
        msix_free_func = -1;
      end else begin
        apb_write(REG_IRQ_ENABLE, 0);
      end
    end
  join
  for (int n = 0; n < 8 && hold_msix_write_at < 0; n++) @(negedge clk);
  written = hold_msix_write_at;
  if (written != planned) begin
    $display("HOLD MSIX the write took %0d cycles from its start, not %0d", written - start,
             hold_msix_apb);
    hold_msix_apb = int'(written - start);
  end

  // requests, reads and their MWrs done
  waited = 0;
  while ((msix_queue.size() != 0 || s_msix_valid || u_link.busy()) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  hold_msix_wait_owed(HOLD_MSIX_FUNC);
  waited = 0;
  while (py("idle") != "idle" && waited < 400) begin
    wait_cycles(8);
    waited += 8;
  end
  wait_cycles(HOLD_MSIX_SETTLE);
  hold_msix_counting = 0;
  hold_msix_watch = 0;
  stall = hold_msix_stall;
  dropped = with_command ? py($sformatf("msix_free_end %0d", HOLD_MSIX_FUNC)).atoi() : 0;

  // Command end, state and MWrs. The reads of VF 2 keep it busy until their
  // completions leave, so the limit counts from the last of them before the
  // end when that is later than the CMD write.
  end_at = ended < 0 ? -1 : int'(ended - written);
  busy = written;
  foreach (hold_msix_cpl_at[i])
    if (hold_msix_cpl_at[i] > busy && (ended < 0 || hold_msix_cpl_at[i] <= ended))
      busy = hold_msix_cpl_at[i];
  if (with_command) begin
    check(ended >= 0, $sformatf("%s: command still running %0d cycles after its CMD write",
                                name, HOLD_MSIX_GIVE_UP));
    check(ended >= 0 && ended - busy <= HOLD_MSIX_END_LIMIT,
          $sformatf("%s: command ended %0d cycles after its CMD write and %0d after the last completion of VF 2, limit %0d",
                    name, end_at, ended - busy, HOLD_MSIX_END_LIMIT));
    check(ended >= 0 && status[7:4] == 0 && status[11:8] == op,
          $sformatf("%s: CMD_STATUS %08x, expected OK of opcode %0d", name, status, op));
    if (ended >= 0 && status[7:4] == 0 && op != OP_LOCK) hold_msix_assigned = 0;
  end
  apb_read(REG_IF_STATUS + 16'(4 * HOLD_MSIX_FUNC), if_value);
  begin
    int state;
    state = with_command ? hold_msix_end_state(command) : hold_msix_start_state(command);
    check(if_value[1:0] == state && if_value[2] == (state != 0) && if_value[3] == 0
          && (state == 0 || if_value[11:8] == 0),
          $sformatf("%s: IF_STATUS[%0d] %08x, expected state %0d %s", name, HOLD_MSIX_FUNC,
                    if_value, state, state == 0 ? "unbound" : "bound to stream 0"));
  end
  check_if_status(HOLD_MSIX_FUNC);
  if (pattern == HOLD_MSIX_OTHERS) check_if_status(HOLD_MSIX_OTHER);

  outcome = hold_msix_outcomes(command, pattern, with_command, written, ended, name);
  holds = hold_msix_holds(written, retries);
  reached = hold_msix_taken.size() == 0 ? -1000 : int'(hold_msix_taken[0] - written);
  requests = hold_msix_taken.size();
  past_end = ended >= 0 && hold_msix_taken.size() != 0
      && hold_msix_taken[hold_msix_taken.size()-1] > ended;
  if (hold_msix_refused.size() != 0) begin
    string refused;
    refused = "";
    foreach (hold_msix_refused[i])
      refused = {refused, $sformatf(" %0d", hold_msix_refused[i] - written)};
    outcome = {outcome, ", s_msix_ready low at", refused};
  end
  if (reads) begin
    int late;
    late = 0;
    foreach (hold_msix_read_planned[i])
      if (i >= hold_msix_read_offered.size()
          || hold_msix_read_offered[i] != hold_msix_read_planned[i])
        late++;
    outcome = {outcome, $sformatf(", %0d reads, %0d offered later than the cycle after their request",
                                  hold_msix_read_planned.size(), late)};
  end
  failed = hold_msix_model_failures() != failures_before || sv_failed != sv_before
      || u_dut.u_top_chk.failures != chk_before;
  $display("%s: taken at %0d, end at %0d%s, hold at%s, %s, %0d dropped free, stall %0d%s", name,
           reached, end_at,
           busy > written ? $sformatf(" (last completion at %0d)", busy - written) : "", holds,
           outcome, dropped, stall, failed ? ", FAILED" : "");
endtask

// ----------------------------------------------------------------------------
// Sweep and summary
// ----------------------------------------------------------------------------
int hold_msix_cases[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_failures[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_retries[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_end_min[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_end_max[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_worst[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_worst_at[HOLD_MSIX_COMMANDS][HOLD_MSIX_PATTERNS][2];
int hold_msix_last_offset[HOLD_MSIX_COMMANDS];
int hold_msix_missed = 0;

task automatic hold_msix_run(input int command, input int pattern, input bit reads,
                             input int offset, output int end_at, output bit past_end);
  int reached, stall, baseline, requests, base_requests, retries, base_end, base_retries;
  bit failed, base_past;
  baseline = 0;
  base_requests = 0;
  if (reads)
    hold_msix_case(command, pattern, reads, offset, 0, reached, base_end, baseline, base_requests,
                   base_retries, base_past, failed);
  hold_msix_case(command, pattern, reads, offset, 1, reached, end_at, stall, requests, retries,
                 past_end, failed);
  if (pattern == HOLD_MSIX_SINGLE && reached != offset) begin
    hold_msix_missed++;
    check(0, $sformatf("HOLD MSIX %s k %0d: request taken at %0d",
                       hold_msix_command_name(command), offset, reached));
  end
  if (reads)
    $display("HOLD MSIX %s %s%s: stall %0d with %0d requests, baseline %0d with %0d, %0d more",
             hold_msix_command_name(command), hold_msix_pattern_name(pattern, reads),
             pattern == HOLD_MSIX_SINGLE ? $sformatf(" k %0d", offset) : "", stall, requests,
             baseline, base_requests, stall - baseline);

  if (hold_msix_cases[command][pattern][reads] == 0) begin
    hold_msix_end_min[command][pattern][reads] = end_at;
    hold_msix_end_max[command][pattern][reads] = end_at;
    hold_msix_worst[command][pattern][reads] = stall - baseline;
    hold_msix_worst_at[command][pattern][reads] = offset;
  end
  hold_msix_cases[command][pattern][reads]++;
  if (failed) hold_msix_failures[command][pattern][reads]++;
  hold_msix_retries[command][pattern][reads] += retries;
  if (end_at < hold_msix_end_min[command][pattern][reads])
    hold_msix_end_min[command][pattern][reads] = end_at;
  if (end_at > hold_msix_end_max[command][pattern][reads])
    hold_msix_end_max[command][pattern][reads] = end_at;
  if (stall - baseline > hold_msix_worst[command][pattern][reads]) begin
    hold_msix_worst[command][pattern][reads] = stall - baseline;
    hold_msix_worst_at[command][pattern][reads] = offset;
  end
endtask

// Offsets from 0 until HOLD_MSIX_PAST_END cases in a row took their request
// after the command had ended, and at least to HOLD_MSIX_MIN_OFFSET. The
// commands run as LOCK, UNLOCK, STOP, which needs the fewest commands between.
task automatic hold_msix_sweep(input bit reads);
  int order[HOLD_MSIX_COMMANDS];
  int after[HOLD_MSIX_COMMANDS];
  bit more[HOLD_MSIX_COMMANDS];
  int end_at;
  bit past_end;
  order = '{HOLD_MSIX_LOCK, HOLD_MSIX_UNLOCK, HOLD_MSIX_STOP};
  foreach (more[c]) begin
    more[c] = 1;
    after[c] = 0;
  end
  for (int offset = 0; offset <= HOLD_MSIX_MAX_OFFSET && (more[0] || more[1] || more[2]);
       offset++)
    foreach (order[i]) begin
      int command;
      command = order[i];
      if (!more[command]) continue;
      hold_msix_run(command, HOLD_MSIX_SINGLE, reads, offset, end_at, past_end);
      if (end_at < 0) return;
      after[command] = past_end ? after[command] + 1 : 0;
      hold_msix_last_offset[command] = offset;
      more[command] = offset < HOLD_MSIX_MIN_OFFSET || after[command] < HOLD_MSIX_PAST_END;
    end
  foreach (more[c])
    check(!more[c], $sformatf("HOLD MSIX %s: requests never came after the end by offset %0d",
                              hold_msix_command_name(c), HOLD_MSIX_MAX_OFFSET));

  foreach (order[i])
    for (int pattern = HOLD_MSIX_EVERY; pattern <= HOLD_MSIX_OTHERS; pattern++) begin
      hold_msix_run(order[i], pattern, reads, 0, end_at, past_end);
      if (end_at < 0) return;
    end
endtask

task automatic hold_msix_summary();
  int retries;
  retries = 0;
  for (int reads = 0; reads < 2; reads++)
    for (int command = 0; command < HOLD_MSIX_COMMANDS; command++)
      for (int pattern = 0; pattern < HOLD_MSIX_PATTERNS; pattern++) begin
        if (hold_msix_cases[command][pattern][reads] == 0) continue;
        retries += hold_msix_retries[command][pattern][reads];
        $display("HOLD MSIX SUMMARY %-6s %-27s %s%0d cases, end %0d to %0d, %0d holds ended while the command waited, %s%0d failed",
                 hold_msix_command_name(command), hold_msix_pattern_name(pattern, reads),
                 pattern == HOLD_MSIX_SINGLE ?
                     $sformatf("offsets 0 to %0d, ", hold_msix_last_offset[command]) : "",
                 hold_msix_cases[command][pattern][reads],
                 hold_msix_end_min[command][pattern][reads],
                 hold_msix_end_max[command][pattern][reads],
                 hold_msix_retries[command][pattern][reads],
                 reads ? $sformatf("worst stall %0d above the baseline%s, ",
                                   hold_msix_worst[command][pattern][reads],
                                   pattern == HOLD_MSIX_SINGLE ?
                                       $sformatf(" at k %0d",
                                                 hold_msix_worst_at[command][pattern][reads]) :
                                       "") : "",
                 hold_msix_failures[command][pattern][reads]);
      end

  // c_hold_retry of the cover points
  $display("HOLD MSIX %0d holds ended while their command waited, %0d offsets missed", retries,
           hold_msix_missed);
  check(retries != 0, "no hold of VF 2 ended while its command still waited (c_hold_retry)");
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// VF 2 and VF 3 have MSI-X and Bus Master Enable set and one unmasked vector
// each. VF 2 is bound to stream 0, and VF 3 stays unlocked.
task automatic test_hold_msix();
  longint started;
  enumerate(4);
  stream_up(0);
  msix_entry(HOLD_MSIX_FUNC, HOLD_MSIX_VECTOR, 0);
  msix_entry(HOLD_MSIX_OTHER, HOLD_MSIX_OTHER_VECTOR, 0);
  msix_control(HOLD_MSIX_FUNC, 1, 0);
  msix_control(HOLD_MSIX_OTHER, 1, 0);
  msix_settle();
  apb_write(REG_IRQ_ENABLE, 0);

  // the write's length from its start at a falling edge
  @(negedge clk);
  started = longint'(cycle);
  apb_write(REG_IRQ_ENABLE, 0);
  hold_msix_apb = int'(longint'(cycle) - started);

  hold_msix_sweep(0);
  hold_msix_sweep(1);
  hold_msix_summary();
endtask

task automatic run_test_hold_msix(input string name);
  case (name)
    "top-hold-msix", "top-hold-msix-small": test_hold_msix();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
