// ============================================================================
// spk_tb_tests_hold_sweep.svh : host requests against LOCK, STOP and UNLOCK
// ============================================================================

function automatic bit hold_sweep_test(input string name);
  return name == "top-hold-sweep" || name == "top-hold-sweep-small";
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int SWEEP_FUNC        = 2;
localparam int SWEEP_OTHER       = 3;
localparam int SWEEP_TRAFFIC     = 1;
localparam int SWEEP_READS       = 16;
localparam int SWEEP_READ_BYTES  = 512;
localparam int SWEEP_CPL_SEGS    = 4;
localparam int SWEEP_STEADY      = 64;
localparam int SWEEP_FULL_RATE   = 400;
localparam int SWEEP_SETTLE      = 32;
localparam int SWEEP_MIN_OFFSET  = 30;
localparam int SWEEP_MAX_OFFSET  = 160;
localparam int SWEEP_TRIES       = 4;
localparam int SWEEP_PAST_END    = 3;
localparam int SWEEP_STALL_LIMIT = 2;

// Commands, request kinds and variants
localparam int SWEEP_LOCK           = 0;
localparam int SWEEP_STOP           = 1;
localparam int SWEEP_UNLOCK_LOCKED  = 2;
localparam int SWEEP_UNLOCK_ERROR   = 3;
localparam int SWEEP_COMMANDS       = 4;

localparam int SWEEP_CFGRD          = 0;
localparam int SWEEP_CFGWR_ALLOWED  = 1;
localparam int SWEEP_CFGWR_LOCKED   = 2;
localparam int SWEEP_MRD            = 3;
localparam int SWEEP_MWR            = 4;
localparam int SWEEP_KINDS          = 5;

localparam int SWEEP_SINGLE         = 0;
localparam int SWEEP_PAIR           = 1;
localparam int SWEEP_BUSY           = 2;
localparam int SWEEP_VARIANTS       = 6;

// DEVCTL fields written: CERE is allowed while locked and reports nothing,
// because no correctable error is ever sent. EXT_TAG and NOSNOOP_EN are
// error class.
localparam logic [31:0] SWEEP_CERE    = 32'h0001;
localparam logic [31:0] SWEEP_EXT_TAG = 32'h0100;
localparam logic [31:0] SWEEP_NOSNOOP = 32'h0800;
localparam logic [31:0] SWEEP_AER_IDE = 32'h1000_0000;

function automatic string sweep_command_name(input int command);
  case (command)
    SWEEP_LOCK: return "LOCK";
    SWEEP_STOP: return "STOP";
    SWEEP_UNLOCK_LOCKED: return "UNLOCK from CONFIG_LOCKED";
    default: return "UNLOCK from ERROR";
  endcase
endfunction

// State each command starts from, and the command whose start state is the
// state it leaves
function automatic string sweep_state_name(input int command);
  case (command)
    SWEEP_LOCK: return "CONFIG_UNLOCKED";
    SWEEP_STOP: return "RUN";
    SWEEP_UNLOCK_LOCKED: return "CONFIG_LOCKED";
    default: return "ERROR";
  endcase
endfunction

function automatic int sweep_after(input int command);
  return command == SWEEP_LOCK ? SWEEP_UNLOCK_LOCKED : SWEEP_LOCK;
endfunction

function automatic int sweep_opcode(input int command);
  case (command)
    SWEEP_LOCK: return OP_LOCK;
    SWEEP_STOP: return OP_STOP;
    default: return OP_UNLOCK;
  endcase
endfunction

function automatic string sweep_kind_name(input int kind);
  case (kind)
    SWEEP_CFGRD: return "CfgRd";
    SWEEP_CFGWR_ALLOWED: return "CfgWr allowed";
    SWEEP_CFGWR_LOCKED: return "CfgWr locked";
    SWEEP_MRD: return "MRd";
    default: return "MWr";
  endcase
endfunction

// Variant 0 is one request, 1 two requests a beat apart, and 2 to 5 a
// configuration read of VF 3 one to four cycles ahead of the request
function automatic string sweep_variant_name(input int variant);
  case (variant)
    SWEEP_SINGLE: return "single";
    SWEEP_PAIR: return "pair";
    default: return $sformatf("VF 3 read %0d ahead", variant - 1);
  endcase
endfunction

// ----------------------------------------------------------------------------
// Background reads of function 1
// ----------------------------------------------------------------------------
// Sixteen reads of 512 bytes stay queued or open on s_dma. The host answers
// each with 64-byte stream completions, so s_rx carries a beat every cycle.
bit sweep_traffic = 0;
int sweep_read_count = 0;

always @(posedge clk) begin
  if (sweep_traffic && !rst && u_dma.read_queue.size() + u_dma.reads_open < SWEEP_READS) begin
    u_dma.read(sweep_read_count % 16, SWEEP_TRAFFIC,
               64'h0000_0000_4000_0000 + longint'(sweep_read_count % 64) * SWEEP_READ_BYTES,
               SWEEP_READ_BYTES / (DATA_W / 8));
    sweep_read_count++;
  end
end

// ----------------------------------------------------------------------------
// Receive monitor
// ----------------------------------------------------------------------------
// Every background TLP is a stream completion, so a clear TLP start is one of
// the requests of the case. Each is recorded in the cycle its first beat is
// first offered and in the cycle that beat is taken.
bit sweep_watch = 0;
bit sweep_counting = 0;
bit sweep_beat_open = 0;
int sweep_beat_clear = 0;
int sweep_steady = 0;
longint sweep_stall = 0;
longint sweep_gaps = 0;
longint sweep_offered[$];
longint sweep_taken[$];
longint sweep_cmd_at = -1;
longint sweep_write_at = -1;

always @(posedge clk) begin
  if (rst || link_reset) begin
    sweep_beat_open = 0;
    sweep_steady = 0;
  end else begin
    if (s_rx_valid && s_rx_ready) sweep_steady++;
    else sweep_steady = 0;
    if (sweep_counting && s_rx_valid && !s_rx_ready) sweep_stall++;
    if (sweep_counting && !s_rx_valid) sweep_gaps++;

    if (s_rx_valid && !sweep_beat_open) begin
      sweep_beat_open = 1;
      sweep_beat_clear = 0;
      for (int seg = 0; seg < SEG_N; seg++) begin
        if (s_rx_sop[seg] && s_rx_data[256*seg+:8] != 8'h9E) begin
          sweep_beat_clear++;
          if (sweep_watch) sweep_offered.push_back(longint'(cycle));
        end
      end
    end
    if (s_rx_valid && s_rx_ready) begin
      if (sweep_watch) repeat (sweep_beat_clear) sweep_taken.push_back(longint'(cycle));
      sweep_beat_open = 0;
    end
  end

  if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite) begin
    sweep_write_at = longint'(cycle);
    if (s_apb_paddr == REG_CMD) sweep_cmd_at = longint'(cycle);
  end
end

// ----------------------------------------------------------------------------
// Link pump
// ----------------------------------------------------------------------------
// The pump keeps one TLP queued for the link, refilled at the falling edge,
// so that the cycle in which the next TLP is first offered can be told from
// the TLP on the link. The completions are sent in the order the model gives
// them, and the requests of a case take their place in the cycles planned.
// The CMD write is started at the cycle that puts the first request on a
// completion boundary, and a cycle without a beat is left only where no
// completion fits before a request.
bit sweep_pump = 0;
bit sweep_armed = 0;
string sweep_plan[$];
int sweep_deltas[$];
longint sweep_start[$];
int sweep_idents[$];
int sweep_offset = 0;
int sweep_apb = 2;
longint sweep_go = -1;
string sweep_cmd_line = "";
int sweep_bubbles = 0;

// First offered cycle and segment of a TLP queued now
function automatic void sweep_slot(output longint start, output int segment);
  int left, segments;
  if (u_link.current == null) begin
    start = longint'(cycle) + 1;
    segment = 0;
    return;
  end
  left = u_link.current.dws.size() - u_link.current_pos;
  segments = (left + 7) / 8;
  start = longint'(cycle) + 1 + segments / SEG_N;
  segment = segments % SEG_N;
endfunction

// The model takes the command here, ahead of every request of the case
function automatic void sweep_align(input longint start, input int segment);
  int period, delay;
  longint first;
  period = (segment + SWEEP_CPL_SEGS) / SEG_N;
  first = longint'(cycle) + sweep_apb + sweep_offset + sweep_deltas[0];
  delay = 0;
  while (first + delay < start || (first + delay - start) % period != 0) delay++;
  sweep_go = longint'(cycle) + delay;
  sweep_start.delete();
  foreach (sweep_deltas[i]) sweep_start.push_back(sweep_go + sweep_apb + sweep_offset + sweep_deltas[i]);
  if (sweep_cmd_line != "") cmd_expected = py(sweep_cmd_line);
endfunction

function automatic void sweep_push_request();
  string answer;
  string field[$];
  answer = py(sweep_plan.pop_front());
  void'(sweep_start.pop_front());
  if (answer == "error") return;
  u_link.push(answer);
  words(answer, field);
  sweep_idents.push_back(field[0].atoi());
endfunction

function automatic void sweep_push_completion();
  string answer;
  answer = py("cpl_pop");
  if (answer != "none" && answer != "error") u_link.push(answer);
endfunction

always @(negedge clk) begin
  if (sweep_pump && !rst && !link_reset && u_link.queue.size() == 0) begin
    longint start;
    int segment;
    sweep_slot(start, segment);
    if (sweep_armed && sweep_go < 0) sweep_align(start, segment);
    if (sweep_armed && sweep_plan.size() != 0) begin
      if (start >= sweep_start[0]) sweep_push_request();
      else if (start + (segment + SWEEP_CPL_SEGS) / SEG_N <= sweep_start[0])
        sweep_push_completion();
      else sweep_bubbles++;
    end else begin
      sweep_push_completion();
    end
  end
end

// ----------------------------------------------------------------------------
// State of the function
// ----------------------------------------------------------------------------
bit sweep_assigned = 0;

function automatic logic [31:0] sweep_model_if(input int func);
  logic [31:0] value;
  void'($sscanf(py($sformatf("if_status %0d", func)), "%h", value));
  return value;
endfunction

function automatic logic [31:0] sweep_model_cfg(input int func, input int offset);
  logic [31:0] value;
  void'($sscanf(py($sformatf("cfg_expect %0d %0d", func, offset)), "%h", value));
  return value;
endfunction

task automatic sweep_command(input int op);
  fw_cmd(op, SWEEP_FUNC);
  if (cmd_expected.atoi() == 0) begin
    if (op == OP_BIND) sweep_assigned = 1;
    if (op == OP_STOP || op == OP_UNLOCK) sweep_assigned = 0;
  end
  if (op == OP_FAIL) void'(py("cmd_end"));
endtask

// From CONFIG_UNLOCKED with stream 0 assigned (LOCK), RUN (STOP),
// CONFIG_LOCKED (UNLOCK) or ERROR entered by FAIL (UNLOCK)
task automatic sweep_prepare(input int command);
  logic [31:0] state;
  int wanted;
  wanted = command == SWEEP_LOCK ? 0 : command == SWEEP_STOP ? 2 :
      command == SWEEP_UNLOCK_LOCKED ? 1 : 3;
  state = sweep_model_if(SWEEP_FUNC);
  if (state[1:0] == wanted && (wanted != 0 || sweep_assigned)
      && (wanted != 3 || state[18:16] == 3'd6))
    return;

  if (state[1:0] == 2) sweep_command(OP_STOP);
  else if (state[1:0] != 0) sweep_command(OP_UNLOCK);
  if (!sweep_assigned) sweep_command(OP_BIND);
  if (wanted != 0) sweep_command(OP_LOCK);
  if (wanted >= 2) sweep_command(OP_START);
  if (wanted == 3) sweep_command(OP_FAIL);
endtask

task automatic sweep_wait_steady();
  int waited;
  waited = 0;
  while (sweep_steady < SWEEP_STEADY && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  check(sweep_steady >= SWEEP_STEADY, "the completions of function 1 never filled s_rx");
endtask

task automatic sweep_wait_owed(input int func);
  int waited;
  string left;
  waited = 0;
  left = py($sformatf("owed %0d", func));
  while (left != "0" && waited < 4000) begin
    wait_cycles(8);
    waited += 8;
    left = py($sformatf("owed %0d", func));
  end
  check(left == "0", $sformatf("function %0d still owed %s transfers, completions or messages",
                               func, left));
endtask

// ----------------------------------------------------------------------------
// Requests of a case
// ----------------------------------------------------------------------------
function automatic string sweep_request(input int kind, input int index, input int serial);
  logic [31:0] devctl, mask;
  int offset;
  devctl = sweep_model_cfg(SWEEP_FUNC, 'h48);
  offset = 'h100 * (serial % 48) + 'h40 * index;
  case (kind)
    SWEEP_CFGRD: return $sformatf("cfg_rd %0d %0d", SWEEP_FUNC, index == 0 ? 'h00 : 'h08);
    SWEEP_CFGWR_ALLOWED: begin
      if (index == 0)
        return $sformatf("cfg_wr %0d %0d 1 %0d", SWEEP_FUNC, 'h48, devctl ^ SWEEP_CERE);
      mask = sweep_model_cfg(SWEEP_FUNC, 'h108);
      return $sformatf("cfg_wr %0d %0d 15 %0d", SWEEP_FUNC, 'h108, mask ^ SWEEP_AER_IDE);
    end
    SWEEP_CFGWR_LOCKED:
      return $sformatf("cfg_wr %0d %0d 3 %0d", SWEEP_FUNC, 'h48,
                       devctl ^ SWEEP_EXT_TAG ^ (index == 0 ? 32'h0 : SWEEP_NOSNOOP));
    SWEEP_MRD: return $sformatf("mem_rd %0d %0d 4 c", SWEEP_FUNC, offset);
    default: return $sformatf("mem_wr %0d %0d 4 c", SWEEP_FUNC, offset);
  endcase
endfunction

// ----------------------------------------------------------------------------
// One case
// ----------------------------------------------------------------------------
int sweep_serial = 0;
int sweep_baseline[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_baseline_start[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_worst[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_worst_at[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_cases[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_failures[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];
int sweep_last_offset[SWEEP_COMMANDS][SWEEP_KINDS][SWEEP_VARIANTS];

function automatic int sweep_model_failures();
  string field[$];
  words(py("result"), field);
  return field[1].atoi();
endfunction

// Runs one case with the first request of the function offset cycles after
// the CMD write completes, or after the cycle it would complete in when the
// case is a baseline without a command. Returns the offset reached, the
// stall, whether the last request of the function came after the command
// had ended, and whether any check of the case failed.
task automatic sweep_case(input int command, input int kind, input int variant, input int offset,
                          input bit with_command, output int reached, output int stall,
                          output bit past_end, output bit failed);
  int op, first, count, waited, failures_before, sv_before, chk_before, status;
  longint write_at, ended, last;
  logic [31:0] if_value, snapshot, devctl;
  string phases, verdict;

  op = sweep_opcode(command);
  sweep_prepare(command);
  sweep_wait_steady();
  failures_before = sweep_model_failures();
  sv_before = sv_failed;
  chk_before = u_dut.u_top_chk.failures;
  sweep_serial++;

  // plan
  sweep_plan.delete();
  sweep_deltas.delete();
  first = 0;
  if (variant >= SWEEP_BUSY) begin
    sweep_plan.push_back($sformatf("cfg_rd %0d 0", SWEEP_OTHER));
    sweep_deltas.push_back(1 - variant);
    first = 1;
  end
  sweep_plan.push_back(sweep_request(kind, 0, sweep_serial));
  sweep_deltas.push_back(0);
  if (variant == SWEEP_PAIR) begin
    sweep_plan.push_back(sweep_request(kind, 1, sweep_serial));
    sweep_deltas.push_back(1);
  end
  count = sweep_plan.size();
  sweep_offset = offset;
  sweep_cmd_line = with_command ? $sformatf("cmd %0d %0d 0 0", op, SWEEP_FUNC) : "";
  sweep_idents.delete();
  sweep_offered.delete();
  sweep_taken.delete();
  sweep_go = -1;
  sweep_watch = 1;
  sweep_armed = 1;

  // command, with the stall counted from its start
  wait (sweep_go >= 0);
  while (longint'(cycle) < sweep_go) @(negedge clk);
  sweep_stall = 0;
  sweep_gaps = 0;
  sweep_counting = 1;
  sweep_cmd_at = -1;
  status = 0;
  if (with_command) begin
    cmd_op = op;
    cmd_func = SWEEP_FUNC;
    apb_write(REG_CMD, 32'(op) | 32'(SWEEP_FUNC) << 8);
    wait (sweep_cmd_at >= 0);
    write_at = sweep_cmd_at;
    fw_cmd_wait();
    ended = longint'(cycle);
    status = cmd_expected.atoi();
    if (op != OP_LOCK && status == 0) sweep_assigned = 0;
    if (write_at - sweep_go != sweep_apb) begin
      $display("HOLD the CMD write took %0d cycles from its start, not %0d", write_at - sweep_go,
               sweep_apb);
      sweep_apb = int'(write_at - sweep_go);
    end
  end else begin
    write_at = sweep_go + sweep_apb;
    ended = write_at;
  end

  waited = 0;
  while (sweep_taken.size() < count && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(sweep_taken.size() == count && sweep_offered.size() == count,
        $sformatf("HOLD %s %s: %0d of %0d requests taken", sweep_command_name(command),
                  sweep_kind_name(kind), sweep_taken.size(), count));
  last = ended;
  foreach (sweep_taken[i]) if (sweep_taken[i] > last) last = sweep_taken[i];
  while (longint'(cycle) < last + SWEEP_SETTLE) @(posedge clk);
  sweep_counting = 0;
  sweep_armed = 0;
  sweep_watch = 0;
  stall = int'(sweep_stall);
  reached = sweep_offered.size() > first ? int'(sweep_offered[first] - write_at) : -1000;
  past_end = sweep_offered.size() == count && sweep_offered[count-1] > ended;

  // outcomes against the model
  sweep_wait_owed(SWEEP_FUNC);
  if (variant >= SWEEP_BUSY) sweep_wait_owed(SWEEP_OTHER);
  check_if_status(SWEEP_FUNC);
  check_if_status(SWEEP_TRAFFIC);
  if (variant >= SWEEP_BUSY) check_if_status(SWEEP_OTHER);
  phases = "";
  for (int i = first; i < sweep_idents.size(); i++)
    phases = {phases, i == first ? "" : " ", py($sformatf("race_phase %0d", sweep_idents[i]))};

  // A delivered write reaches m_mmio before its function's AER status is read
  if (kind == SWEEP_MWR) wait_cycles(SWEEP_SETTLE);
  case (kind)
    SWEEP_CFGWR_ALLOWED, SWEEP_CFGWR_LOCKED: begin
      host($sformatf("cfg_rd %0d %0d", SWEEP_FUNC, 'h48));
      if (variant == SWEEP_PAIR && kind == SWEEP_CFGWR_ALLOWED)
        host($sformatf("cfg_rd %0d %0d", SWEEP_FUNC, 'h108));
    end
    SWEEP_MRD, SWEEP_MWR: begin
      host($sformatf("cfg_rd %0d %0d", SWEEP_FUNC, 'h104));
      host($sformatf("cfg_wr %0d %0d 15 %0d", SWEEP_FUNC, 'h104, 32'hFFFF_FFFF));
    end
    default: ;
  endcase
  sweep_wait_owed(SWEEP_FUNC);

  // LOCK records every write applied before it, and the later ones are
  // filtered as locked, so snapshot word 1 matches DEVCTL whatever the order
  if (with_command && command == SWEEP_LOCK && status == 0
      && (kind == SWEEP_CFGWR_ALLOWED || kind == SWEEP_CFGWR_LOCKED)) begin
    apb_write(REG_SNAP_SEL, 32'(SWEEP_FUNC) | 32'd1 << 16);
    apb_read(REG_SNAP_DATA, snapshot);
    devctl = sweep_model_cfg(SWEEP_FUNC, 'h48);
    check(snapshot[15:4] == devctl[15:4],
          $sformatf("HOLD LOCK %s k %0d: snapshot word 1 %08x, DEVCTL %04x", sweep_kind_name(kind),
                    reached, snapshot, devctl[15:0]));
  end

  if_value = sweep_model_if(SWEEP_FUNC);
  failed = sweep_model_failures() != failures_before || sv_failed != sv_before
      || u_dut.u_top_chk.failures != chk_before;
  verdict = failed ? ", FAILED" : "";
  $display("HOLD %s %s %s k %0d: CMD write at cycle %0d, offered %0d taken %0d end %0d, stall %0d, %0d cycles without a beat, requests %s, state %0d cause %0d, CMD_STATUS %0d%s",
           with_command ? sweep_command_name(command) : {"baseline in ", sweep_state_name(command)},
           sweep_kind_name(kind),
           sweep_variant_name(variant), reached, write_at,
           sweep_offered.size() == count ? sweep_offered[count-1] - write_at : -1,
           sweep_taken.size() == count ? sweep_taken[count-1] - write_at : -1, ended - write_at,
           stall, sweep_gaps, phases, if_value[1:0], if_value[18:16], status, verdict);
endtask

// ----------------------------------------------------------------------------
// Sweep of one command, kind and variant
// ----------------------------------------------------------------------------
task automatic sweep_offsets(input int command, input int kind, input int variant);
  int reached, stall, baseline, after, excess;
  bit past_end, failed, hit;

  // A held request is decided under the state that the command leaves, and a
  // locked-field write that sends its function to ERROR costs a cycle of its
  // own there. The baseline is therefore the worse of the same requests in the
  // start state and in the state left, each at two phases of the completions.
  baseline = 0;
  for (int offset = 0; offset < 4; offset++) begin
    sweep_case(offset < 2 ? command : sweep_after(command), kind, variant, offset % 2, 0,
               reached, stall, past_end, failed);
    if (stall > baseline) baseline = stall;
    if (offset == 1) sweep_baseline_start[command][kind][variant] = baseline;
  end
  sweep_baseline[command][kind][variant] = baseline;
  sweep_worst[command][kind][variant] = -1000;

  after = 0;
  for (int offset = 0; offset <= SWEEP_MAX_OFFSET; offset++) begin
    hit = 0;
    for (int attempt = 0; attempt < SWEEP_TRIES && !hit; attempt++) begin
      sweep_case(command, kind, variant, offset, 1, reached, stall, past_end, failed);
      hit = reached == offset;
      excess = stall - baseline;
      named_check($sformatf("%s-stall", test_name), excess <= SWEEP_STALL_LIMIT,
                  $sformatf("HOLD %s %s %s k %0d: s_rx stalled %0d cycles, baseline %0d, limit %0d",
                            sweep_command_name(command), sweep_kind_name(kind),
                            sweep_variant_name(variant), reached, stall, baseline,
                            SWEEP_STALL_LIMIT));
      sweep_cases[command][kind][variant]++;
      if (failed || excess > SWEEP_STALL_LIMIT) sweep_failures[command][kind][variant]++;
      if (excess > sweep_worst[command][kind][variant]) begin
        sweep_worst[command][kind][variant] = excess;
        sweep_worst_at[command][kind][variant] = reached;
      end
    end
    check(hit, $sformatf("HOLD %s %s %s: offset %0d never reached", sweep_command_name(command),
                         sweep_kind_name(kind), sweep_variant_name(variant), offset));
    after = past_end ? after + 1 : 0;
    sweep_last_offset[command][kind][variant] = offset;
    if (offset >= SWEEP_MIN_OFFSET && after >= SWEEP_PAST_END) break;
  end
  check(after >= SWEEP_PAST_END,
        $sformatf("HOLD %s %s %s: the requests never came after the end of the command",
                  sweep_command_name(command), sweep_kind_name(kind),
                  sweep_variant_name(variant)));
endtask

task automatic sweep_summary();
  $display("HOLD worst stall above the baseline per command, kind and variant, limit %0d",
           SWEEP_STALL_LIMIT);
  for (int command = 0; command < SWEEP_COMMANDS; command++)
    for (int kind = 0; kind < SWEEP_KINDS; kind++)
      for (int variant = 0; variant < SWEEP_VARIANTS; variant++)
        if (sweep_cases[command][kind][variant] != 0)
          $display("HOLD SUMMARY %-26s %-14s %-18s offsets 0 to %0d, %0d cases, baseline %0d (%0d in the start state), worst %0d at k %0d, %0d failed",
                   sweep_command_name(command), sweep_kind_name(kind),
                   sweep_variant_name(variant), sweep_last_offset[command][kind][variant],
                   sweep_cases[command][kind][variant], sweep_baseline[command][kind][variant],
                   sweep_baseline_start[command][kind][variant],
                   sweep_worst[command][kind][variant], sweep_worst_at[command][kind][variant],
                   sweep_failures[command][kind][variant]);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Stream 0 carries function 1 in RUN and VF 2, the function swept. VF 3 is
// unlocked. +hold_sweep_commands, +hold_sweep_kinds and +hold_sweep_variants
// take bit masks that shorten the run, for diagnosis only.
task automatic test_hold_sweep();
  int commands, kinds, variants;
  longint started;
  if (!$value$plusargs("hold_sweep_commands=%d", commands)) commands = 'hF;
  if (!$value$plusargs("hold_sweep_kinds=%d", kinds)) kinds = 'h1F;
  if (!$value$plusargs("hold_sweep_variants=%d", variants)) variants = 'h7;
  if (commands != 'hF || kinds != 'h1F || variants != 'h7)
    $display("HOLD runs commands %x kinds %x variants %x only, for diagnosis", commands, kinds,
             variants);

  enumerate(4);
  stream_up(0);
  bring_up(SWEEP_TRAFFIC, 0);
  void'(py("set latency_check 0"));
  void'(py("set rcb 64"));
  cpl_pump = 0;
  sweep_pump = 1;
  sweep_traffic = 1;

  // the write's length from its start at a falling edge
  @(negedge clk);
  started = longint'(cycle);
  sweep_write_at = -1;
  apb_write(REG_IRQ_ENABLE, 0);
  wait (sweep_write_at >= 0);
  sweep_apb = int'(sweep_write_at - started);

  // full rate with no command
  sweep_wait_steady();
  sweep_counting = 1;
  sweep_stall = 0;
  sweep_gaps = 0;
  wait_cycles(SWEEP_FULL_RATE);
  sweep_counting = 0;
  $display("HOLD steady state: %0d cycles, %0d refused, %0d without a beat", SWEEP_FULL_RATE,
           sweep_stall, sweep_gaps);
  check(sweep_stall == 0 && sweep_gaps == 0,
        $sformatf("s_rx refused %0d and missed %0d beats in %0d cycles of completions",
                  sweep_stall, sweep_gaps, SWEEP_FULL_RATE));

  for (int command = 0; command < SWEEP_COMMANDS; command++) begin
    if (!commands[command]) continue;
    for (int kind = 0; kind < SWEEP_KINDS; kind++) begin
      if (!kinds[kind]) continue;
      if (variants[0]) sweep_offsets(command, kind, SWEEP_SINGLE);
      if (variants[1]) sweep_offsets(command, kind, SWEEP_PAIR);
      if (variants[2] && command == SWEEP_LOCK)
        for (int lead = 1; lead <= 4; lead++) sweep_offsets(command, kind, SWEEP_BUSY + lead - 1);
    end
  end

  sweep_summary();
  $display("HOLD %0d cycles without a beat left ahead of requests", sweep_bubbles);
  sweep_traffic = 0;
endtask

task automatic run_test_hold_sweep(input string name);
  case (name)
    "top-hold-sweep", "top-hold-sweep-small": test_hold_sweep();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
