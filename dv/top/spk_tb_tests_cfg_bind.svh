// ============================================================================
// spk_tb_tests_cfg_bind.svh : configuration traffic across binding changes
// ============================================================================

function automatic bit cfg_bind_test(input string name);
  return name == "top-cfg-bind" || name == "top-cfg-bind-small";
endfunction

// ----------------------------------------------------------------------------
// Settings
// ----------------------------------------------------------------------------
localparam int BIND_FUNC          = 2;
localparam int BIND_RUNNER        = 1;
localparam int BIND_OUTSTANDING   = 16;
localparam int BIND_FIRST_GAP     = 3;
localparam int BIND_LAST_GAP      = 8;
localparam int BIND_WRITE_MIN     = 20;
localparam int BIND_WRITE_MAX     = 40;
localparam int BIND_LOCK_LIMIT    = 32;
localparam int BIND_LOCK_GIVE_UP  = 256;
localparam int BIND_GIVE_UP       = 600;
localparam int BIND_AFTER_STOP    = 2000;
localparam int BIND_WARM          = 40;
localparam int BIND_AFTER_END     = 48;
localparam int BIND_DRAIN         = 3000;
localparam int BIND_DMA_WRITES    = 4;
localparam logic [31:0] BIND_CERE = 32'h1;

// Gap modes: a fixed gap of 3 to 8 cycles, or a gap drawn from 3 to 8 for
// every read
localparam int BIND_RANDOM_GAP    = 0;

// Case kinds of the summary
localparam int BIND_KIND_LOCK       = 0;
localparam int BIND_KIND_UNLOCK     = 1;
localparam int BIND_KIND_STOP       = 2;
localparam int BIND_KIND_LOCK_WRITE = 3;
localparam int BIND_KIND_STREAM_OFF = 4;
localparam int BIND_KIND_UNLOCK_ERR = 5;
localparam int BIND_KINDS           = 6;

function automatic string bind_kind_name(input int kind);
  case (kind)
    BIND_KIND_LOCK: return "LOCK";
    BIND_KIND_UNLOCK: return "UNLOCK from CONFIG_LOCKED";
    BIND_KIND_STOP: return "STOP from RUN";
    BIND_KIND_LOCK_WRITE: return "LOCK with CfgWr";
    BIND_KIND_STREAM_OFF: return "STREAM_OFF, VF in ERROR";
    default: return "UNLOCK from ERROR";
  endcase
endfunction

function automatic string bind_mode_name(input int gap_mode);
  string text;
  if (gap_mode == BIND_RANDOM_GAP) text = "3 to 8";
  else text = $sformatf("%0d", gap_mode);
  return text;
endfunction

function automatic string bind_prot_name(input int stream);
  string text;
  if (stream < 0) text = "clear";
  else text = $sformatf("stream %0d", stream);
  return text;
endfunction

// Registers of a VF whose values the model holds, read in turn
localparam int BIND_REG_COUNT = 11;
localparam int BIND_REGS[BIND_REG_COUNT] = '{'h00, 'h08, 'h2C, 'h40, 'h44, 'h48, 'h80, 'h84,
                                              'h88, 'h90, 'h100};

// ----------------------------------------------------------------------------
// Requests of the VF
// ----------------------------------------------------------------------------
// Every configuration request of VF 2 is sent here and kept by its tag until
// its completion leaves m_tx. A request is put on the link behind the last
// one of VF 2 still queued, ahead of the traffic of function 1, so that the
// link takes them in the order the model decided them.
bit bind_armed = 0;
bit bind_reads_on = 0;
bit bind_writes_on = 0;
bit bind_writes_paused = 0;
int bind_gap_mode = 3;
longint bind_read_due = 0;
longint bind_write_due = 0;
int bind_reg_next = 0;
logic [31:0] bind_last_written = '0;

logic [31:0] bind_value[int];
logic [31:0] bind_mask[int];
bit bind_write[int];
int bind_register[int];
longint bind_taken_at[int];
bit bind_ident[int];

int bind_reads_sent = 0;
int bind_reads_done = 0;
int bind_writes_sent = 0;
int bind_writes_done = 0;
int bind_taken = 0;
int bind_writes_taken = 0;
int bind_most_open = 0;

function automatic int bind_open_reads();
  return bind_reads_sent - bind_reads_done;
endfunction

function automatic int bind_open();
  return bind_reads_sent + bind_writes_sent - bind_reads_done - bind_writes_done;
endfunction

function automatic void bind_expect_of(input int offset, output logic [31:0] value,
                                       output logic [31:0] mask);
  string field[$];
  words(py($sformatf("cfg_expect %0d %0d", BIND_FUNC, offset)), field);
  void'($sscanf(field[0], "%h", value));
  void'($sscanf(field[1], "%h", mask));
endfunction

function automatic void bind_enqueue(input rx_item item);
  int at;
  at = 0;
  foreach (u_link.queue[i]) if (bind_ident.exists(u_link.queue[i].ident)) at = i + 1;
  u_link.queue.insert(at, item);
endfunction

function automatic void bind_submit(input string command, input bit write, input int offset,
                                    input logic [31:0] value, input logic [31:0] mask);
  string answer;
  string field[$];
  int tag;
  rx_item item;
  answer = py(command);
  if (answer == "error") return;
  words(answer, field);
  void'($sscanf(field[5].substr(12, 13), "%h", tag));
  check(!bind_value.exists(tag),
        $sformatf("host tag %02x of VF %0d given again while its request is open", tag,
                  BIND_FUNC));
  item = new(answer);
  bind_value[tag] = value;
  bind_mask[tag] = mask;
  bind_write[tag] = write;
  bind_register[tag] = offset;
  bind_taken_at[tag] = -1;
  bind_ident[item.ident] = 1;
  bind_enqueue(item);
  if (write) bind_writes_sent++;
  else bind_reads_sent++;
  if (bind_open() > bind_most_open) bind_most_open = bind_open();
endfunction

function automatic void bind_send_read(input int offset);
  logic [31:0] value, mask;
  bind_expect_of(offset, value, mask);
  bind_submit($sformatf("cfg_rd %0d %0d", BIND_FUNC, offset), 0, offset, value, mask);
endfunction

// DEVCTL with CERE toggled, a field that the write filter allows while locked
function automatic void bind_send_write();
  logic [31:0] value, mask;
  bind_expect_of('h48, value, mask);
  bind_last_written = value ^ BIND_CERE;
  bind_submit($sformatf("cfg_wr %0d %0d 1 %0d", BIND_FUNC, 'h48, bind_last_written), 1, 'h48,
              0, 0);
endfunction

function automatic int bind_gap();
  return bind_gap_mode == BIND_RANDOM_GAP ? $urandom_range(BIND_LAST_GAP, BIND_FIRST_GAP)
                                          : bind_gap_mode;
endfunction

always @(negedge clk) begin
  if (bind_reads_on && !rst && !link_reset) begin
    if (longint'(cycle) >= bind_read_due && bind_open_reads() < BIND_OUTSTANDING) begin
      bind_send_read(BIND_REGS[bind_reg_next]);
      bind_reg_next = (bind_reg_next + 1) % BIND_REG_COUNT;
      bind_read_due = longint'(cycle) + bind_gap();
    end
    if (bind_writes_on && !bind_writes_paused && longint'(cycle) >= bind_write_due) begin
      bind_send_write();
      bind_write_due = longint'(cycle) + $urandom_range(BIND_WRITE_MAX, BIND_WRITE_MIN);
    end
  end
end

// ----------------------------------------------------------------------------
// Traffic of function 1
// ----------------------------------------------------------------------------
// The reads of the hold tests fill s_rx with stream completions, and DMA
// writes of 256 bytes keep m_tx busy with posted writes, which the
// completions of VF 2 may not pass.
bit bind_dma_on = 0;
int bind_dma_count = 0;

always @(posedge clk) begin
  if (bind_dma_on && !rst && u_dma.write_queue.size() + u_dma.writes_open < BIND_DMA_WRITES) begin
    u_dma.write(bind_dma_count % 4, BIND_RUNNER,
                64'h0000_0000_6000_0000 + longint'(bind_dma_count % 64) * 256,
                256 / (DATA_W / 8));
    bind_dma_count++;
  end
end

// ----------------------------------------------------------------------------
// Monitors
// ----------------------------------------------------------------------------
// One window covers one command. Its completions must leave under the old
// protection up to the CMD write and under the new one for requests taken
// after the end, and either one in between.
bit bind_watch = 0;
bit bind_trace = 0;
initial bind_trace = $test$plusargs("cfg_bind_trace");
longint bind_cmd_at = -1;
longint bind_end_at = -1;
int bind_old = -1;
int bind_new = -1;
int bind_cpl_old = 0;
int bind_cpl_new = 0;
int bind_free_clear = 0;
int bind_free_stream = 0;
int bind_aborts = 0;
longint bind_rx_beats = 0;
longint bind_tx_beats = 0;
longint bind_beats_from = 0;

function automatic void bind_completion(input int seg, input bit on_stream);
  int base, tag, stream, protection, expected, status, length;
  logic [7:0] fmt_type;
  logic [31:0] data;
  bit write, ok;
  string what, kind, expected_kind;

  base = 256 * seg + (on_stream ? 96 : 0);
  fmt_type = m_tx_data[base+:8];
  length = int'({m_tx_data[base+16+:2], m_tx_data[base+24+:8]});
  status = int'(m_tx_data[base+53+:3]);
  tag = int'(m_tx_data[base+80+:8]);
  data = m_tx_data[base+96+:32];
  stream = on_stream ? int'(m_tx_data[256*seg+8+:8]) : -1;
  protection = stream;

  if (!bind_value.exists(tag)) begin
    check(0, $sformatf("completion of VF %0d with tag %02x at m_tx, %s, that no request awaits",
                       BIND_FUNC, tag, bind_prot_name(protection)));
    return;
  end
  write = bind_write[tag];
  if (write) begin
    kind = "CfgWr";
    expected_kind = "Cpl";
  end else begin
    kind = "CfgRd";
    expected_kind = "CplD of 1 DW";
  end
  what = $sformatf("%s of VF %0d register %03x, tag %02x, taken at %0d", kind, BIND_FUNC,
                   bind_register[tag], tag, bind_taken_at[tag]);
  check(bind_taken_at[tag] >= 0, $sformatf("%s: completion before the request was taken", what));

  // Successful Completion, with its data for a read
  if (status != 0) bind_aborts++;
  ok = status == 0 && fmt_type == (write ? 8'h0A : 8'h4A) && (write || length == 1);
  check(ok, $sformatf("%s: completion type %02x status %0d length %0d, %s, expected %s with Successful Completion",
                      what, fmt_type, status, length, bind_prot_name(protection),
                      expected_kind));
  if (ok && !write && !on_stream)
    check(((data ^ bind_value[tag]) & bind_mask[tag]) == 0,
          $sformatf("%s: data %08x, expected %08x", what, data, bind_value[tag]));

  // protection against the command of the window
  if (bind_cmd_at < 0 || longint'(cycle) <= bind_cmd_at) begin
    expected = bind_old;
    bind_cpl_old++;
  end else if (bind_end_at >= 0 && bind_taken_at[tag] > bind_end_at) begin
    expected = bind_new;
    bind_cpl_new++;
  end else begin
    expected = protection == bind_new ? bind_new : bind_old;
    if (protection < 0) bind_free_clear++;
    else bind_free_stream++;
  end
  check(protection == expected,
        $sformatf("%s: completion first beat at %0d %s, expected %s (CMD write %0d, end %0d)",
                  what, cycle, bind_prot_name(protection), bind_prot_name(expected),
                  bind_cmd_at, bind_end_at));

  if (bind_trace)
    $display("%0d cfg bind completion of %s, %s", cycle, what, bind_prot_name(protection));
  if (write) bind_writes_done++;
  else bind_reads_done++;
  bind_value.delete(tag);
  bind_mask.delete(tag);
  bind_write.delete(tag);
  bind_register.delete(tag);
  bind_taken_at.delete(tag);
endfunction

always @(posedge clk) begin
  if (bind_armed && !rst && !link_reset) begin
    if (s_rx_valid && s_rx_ready) bind_rx_beats++;
    if (m_tx_valid && m_tx_ready) bind_tx_beats++;

    // CfgRd0 or CfgWr0 of the VF: tag in byte 6, target function in byte 9
    if (s_rx_valid && s_rx_ready)
      for (int seg = 0; seg < SEG_N; seg++)
        if (s_rx_sop[seg] && (s_rx_data[256*seg+:8] == 8'h04 || s_rx_data[256*seg+:8] == 8'h44)
            && s_rx_data[256*seg+72+:8] == 8'(BIND_FUNC)) begin
          int tag;
          tag = int'(s_rx_data[256*seg+48+:8]);
          if (bind_taken_at.exists(tag) && bind_taken_at[tag] < 0) begin
            bind_taken_at[tag] = longint'(cycle);
            bind_taken++;
            if (bind_write[tag]) bind_writes_taken++;
            if (bind_trace) $display("%0d cfg bind request tag %02x taken", cycle, tag);
          end
        end

    // Cpl or CplD of the VF, clear or behind a stream prefix, completer in byte 5
    if (m_tx_valid && m_tx_ready)
      for (int seg = 0; seg < SEG_N; seg++)
        if (m_tx_sop[seg]) begin
          bit on_stream;
          int base;
          logic [7:0] fmt_type;
          on_stream = m_tx_data[256*seg+:8] == 8'h9E;
          base = 256 * seg + (on_stream ? 96 : 0);
          fmt_type = m_tx_data[base+:8];
          if ((fmt_type == 8'h0A || fmt_type == 8'h4A) && m_tx_data[base+40+:8] == 8'(BIND_FUNC))
            bind_completion(seg, on_stream);
        end
  end

  if (bind_watch && s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite
      && s_apb_paddr == REG_CMD && bind_cmd_at < 0) begin
    bind_cmd_at = longint'(cycle);
    if (bind_trace) $display("%0d cfg bind CMD write %08x", cycle, s_apb_pwdata);
  end
  if (bind_watch && bind_cmd_at >= 0 && longint'(cycle) > bind_cmd_at && bind_end_at < 0
      && irq) begin
    bind_end_at = longint'(cycle);
    if (bind_trace) $display("%0d cfg bind command end", cycle);
  end
end

// ----------------------------------------------------------------------------
// Traffic control
// ----------------------------------------------------------------------------
task automatic bind_requests_start(input int gap_mode, input bit writes);
  @(negedge clk);
  bind_gap_mode = gap_mode;
  bind_read_due = longint'(cycle);
  bind_write_due = longint'(cycle) + $urandom_range(BIND_WRITE_MAX, BIND_WRITE_MIN) / 2;
  bind_writes_on = writes;
  bind_reads_on = 1;
endtask

// Stops the requests and waits for every one of them to be answered
task automatic bind_requests_drain(input string name);
  int waited;
  bind_reads_on = 0;
  bind_writes_on = 0;
  waited = 0;
  while (bind_open() != 0 && waited < BIND_DRAIN) begin
    @(posedge clk);
    waited++;
  end
  check(bind_open() == 0,
        $sformatf("%s: %0d of %0d reads and %0d of %0d writes of VF %0d answered, %0d taken at s_rx",
                  name, bind_reads_done, bind_reads_sent, bind_writes_done, bind_writes_sent,
                  BIND_FUNC, bind_taken));
  sweep_wait_owed(BIND_FUNC);
endtask

task automatic bind_traffic(input bit on);
  if (on == hold_feed) return;
  hold_feed = on;
  bind_dma_on = on;
  if (on) wait_cycles(200);
  else wait_idle();
endtask

// ----------------------------------------------------------------------------
// One command under the reads
// ----------------------------------------------------------------------------
bit bind_broken = 0;
int bind_cases[BIND_KINDS];
int bind_failed[BIND_KINDS];
int bind_late[BIND_KINDS];
int bind_longest[BIND_KINDS];
int bind_kind_clear[BIND_KINDS];
int bind_kind_stream[BIND_KINDS];
int bind_kind_aborts[BIND_KINDS];

function automatic int bind_failures();
  string field[$];
  words(py("result"), field);
  return field[1].atoi() + sv_failed + u_dut.u_top_chk.failures;
endfunction

// Runs op while VF 2 is read every gap cycles (and written every 20 to 40
// with writes set), from BIND_WARM cycles before the CMD write to
// BIND_AFTER_END cycles after the end. old and new are the protections of
// the VF's completions before and after the command. A limit above zero
// bounds the cycles from the CMD write to the end. Returns the status the
// command ended with, or -1.
task automatic bind_case(input int kind, input int op, input int stream, input int old,
                         input int new_prot, input int gap_mode, input bit writes,
                         input bit traffic, input int limit, input int give_up,
                         output int result);
  string name, outcome, verdict;
  logic [31:0] status;
  longint stopped_at, ended;
  int failures_before, waited;
  bit in_time;

  result = -1;
  if (bind_broken) return;
  name = $sformatf("%s, reads every %s", bind_kind_name(kind), bind_mode_name(gap_mode));
  if (writes) name = {name, " and CfgWr every 20 to 40"};
  if (traffic) name = {name, ", function 1 at full rate"};
  else name = {name, ", no other traffic"};
  failures_before = bind_failures();

  // irq rises at the end of this command only
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(2);
  check(!irq, $sformatf("%s: irq high before the command", name));

  bind_old = old;
  bind_new = new_prot;
  bind_cmd_at = -1;
  bind_end_at = -1;
  bind_cpl_old = 0;
  bind_cpl_new = 0;
  bind_free_clear = 0;
  bind_free_stream = 0;
  bind_aborts = 0;
  bind_reads_sent = 0;
  bind_reads_done = 0;
  bind_writes_sent = 0;
  bind_writes_done = 0;
  bind_taken = 0;
  bind_writes_taken = 0;
  bind_most_open = 0;
  bind_watch = 1;
  bind_requests_start(gap_mode, writes);
  wait_cycles(BIND_WARM + $urandom_range(7));
  bind_beats_from = longint'(cycle);
  bind_rx_beats = 0;
  bind_tx_beats = 0;

  // CMD write, and its end under the requests. The model must take the
  // command ahead of every write that the block can hold, so the writes
  // pause until none waits on the link. The reads go on, since none is held.
  bind_writes_paused = 1;
  waited = 0;
  while (bind_writes_taken != bind_writes_sent && waited < BIND_DRAIN) begin
    @(negedge clk);
    waited++;
  end
  check(bind_writes_taken == bind_writes_sent,
        $sformatf("%s: %0d of %0d writes of VF %0d taken at s_rx", name, bind_writes_taken,
                  bind_writes_sent, BIND_FUNC));
  fw_cmd_issue(op, BIND_FUNC, stream);
  bind_writes_paused = 0;
  wait (bind_cmd_at >= 0);
  stopped_at = -1;
  do begin
    apb_read(REG_CMD_STATUS, status);
    if (status[0] && stopped_at < 0 && longint'(cycle) - bind_cmd_at >= give_up) begin
      bind_reads_on = 0;
      bind_writes_on = 0;
      stopped_at = longint'(cycle);
    end
  end while (status[0] && (stopped_at < 0 || longint'(cycle) - stopped_at < BIND_AFTER_STOP));
  in_time = !status[0] && stopped_at < 0;
  check(stopped_at < 0,
        $sformatf("%s: not ended %0d cycles after the CMD write while VF %0d was read, the reads were stopped",
                  name, give_up, BIND_FUNC));
  if (status[0]) begin
    check(0, $sformatf("%s: still running %0d cycles after the reads stopped", name,
                       BIND_AFTER_STOP));
    bind_broken = 1;
    bind_watch = 0;
    bind_reads_on = 0;
    bind_writes_on = 0;
    return;
  end
  while (bind_end_at < 0 && longint'(cycle) - bind_cmd_at < BIND_AFTER_STOP + give_up)
    @(posedge clk);
  check(bind_end_at >= 0, $sformatf("%s: irq never rose at the end of the command", name));
  ended = bind_end_at >= 0 ? bind_end_at : longint'(cycle);
  cmd_expected = py($sformatf("cmd_done %0d", status[7:4]));
  result = status[7:4];
  check(status[7:4] == 0 && status[11:8] == op && cmd_expected.atoi() == 0,
        $sformatf("%s: CMD_STATUS %08x, expected opcode %0d with OK (model %s)", name, status, op,
                  cmd_expected));
  if (op == OP_UNLOCK && status[7:4] == 0) u_dut.u_top_chk.clear_fence(BIND_FUNC);
  if (limit > 0 && in_time)
    check(ended - bind_cmd_at <= limit,
          $sformatf("%s: ended %0d cycles after the CMD write, limit %0d", name,
                    ended - bind_cmd_at, limit));

  // requests on past the end, then every one answered
  if (stopped_at < 0) while (longint'(cycle) < ended + BIND_AFTER_END) @(posedge clk);
  bind_requests_drain(name);
  bind_watch = 0;

  // summary of the case
  bind_cases[kind]++;
  if (!in_time) bind_late[kind]++;
  else if (ended - bind_cmd_at > bind_longest[kind]) bind_longest[kind] = int'(ended - bind_cmd_at);
  bind_kind_clear[kind] += bind_free_clear;
  bind_kind_stream[kind] += bind_free_stream;
  bind_kind_aborts[kind] += bind_aborts;
  verdict = "";
  if (bind_failures() != failures_before) begin
    bind_failed[kind]++;
    verdict = ", FAILED";
  end
  outcome = in_time ? $sformatf("ended at %0d", ended - bind_cmd_at)
                    : $sformatf("not ended by %0d, ended %0d cycles after the reads stopped",
                                give_up, ended - stopped_at);
  $display("CFG BIND %s: CMD write at cycle %0d, %s, %0d reads and %0d writes, at most %0d open, completions %0d %s before, %0d %s after, %0d clear and %0d on the stream in between, %0d not successful, s_rx %0d and m_tx %0d beats in %0d cycles%s",
           name, bind_cmd_at, outcome, bind_reads_sent, bind_writes_sent, bind_most_open,
           bind_cpl_old, bind_prot_name(old), bind_cpl_new, bind_prot_name(new_prot),
           bind_free_clear, bind_free_stream, bind_aborts, bind_rx_beats, bind_tx_beats,
           longint'(cycle) - bind_beats_from, verdict);
endtask

// ----------------------------------------------------------------------------
// State of VF 2 between cases
// ----------------------------------------------------------------------------
// CONFIG_UNLOCKED with no stream assigned
task automatic bind_release();
  logic [31:0] state;
  state = sweep_model_if(BIND_FUNC);
  if (state[1:0] == 0 && sweep_assigned) begin
    sweep_command(OP_LOCK);
    state = sweep_model_if(BIND_FUNC);
  end
  if (state[1:0] == 2) sweep_command(OP_STOP);
  else if (state[1:0] != 0) sweep_command(OP_UNLOCK);
  state = sweep_model_if(BIND_FUNC);
  check(state[1:0] == 0 && !sweep_assigned,
        $sformatf("VF %0d not back in CONFIG_UNLOCKED without a stream: IF_STATUS %08x",
                  BIND_FUNC, state));
endtask

// Snapshot taken by LOCK, read with the requests stopped
task automatic bind_snapshot(input string name);
  logic [31:0] word[8];
  check_if_status(BIND_FUNC);
  snap_expected(BIND_FUNC, word);
  snap_check(BIND_FUNC, word, name);
endtask

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
// LOCK of VF 2, quiescent but for the reads, then UNLOCK from CONFIG_LOCKED
// and STOP from RUN under the same reads, VF 2 on stream 0
task automatic bind_lock_cases(input int gap_mode, input bit traffic);
  int result;
  sweep_prepare(SWEEP_LOCK);
  bind_case(BIND_KIND_LOCK, OP_LOCK, 0, -1, 0, gap_mode, 0, traffic, BIND_LOCK_LIMIT,
            BIND_LOCK_GIVE_UP, result);
  if (result != 0) return;
  bind_snapshot($sformatf("LOCK under reads every %s", bind_mode_name(gap_mode)));

  bind_case(BIND_KIND_UNLOCK, OP_UNLOCK, 0, 0, -1, gap_mode, 0, traffic, 0, BIND_GIVE_UP,
            result);
  if (result == 0) sweep_assigned = 0;
  check_if_status(BIND_FUNC);

  sweep_prepare(SWEEP_STOP);
  bind_case(BIND_KIND_STOP, OP_STOP, 0, 0, -1, gap_mode, 0, traffic, 0, BIND_GIVE_UP, result);
  if (result == 0) sweep_assigned = 0;
  check_if_status(BIND_FUNC);
endtask

// LOCK of VF 2 under the reads and an allowed CfgWr of DEVCTL every 20 to 40
// cycles. Every write is allowed in both states, so DEVCTL must end at the
// last value written, and snapshot word 1 must hold DEVCTL as it was at LOCK.
task automatic bind_write_cases(input int gap_mode, input bit traffic);
  int result;
  logic [31:0] devctl, mask;
  string name;
  name = $sformatf("LOCK under reads every %s and CfgWr", bind_mode_name(gap_mode));
  sweep_prepare(SWEEP_LOCK);
  bind_case(BIND_KIND_LOCK_WRITE, OP_LOCK, 0, -1, 0, gap_mode, 1, traffic, 0, BIND_GIVE_UP,
            result);
  if (result != 0) return;
  bind_snapshot(name);

  // DEVCTL read back, its data checked by the model
  bind_expect_of('h48, devctl, mask);
  check(devctl[15:0] == bind_last_written[15:0],
        $sformatf("%s: the model holds DEVCTL %04x, the last write was %04x", name, devctl[15:0],
                  bind_last_written[15:0]));
  bind_watch = 1;
  bind_old = 0;
  bind_new = 0;
  bind_cmd_at = -1;
  bind_send_read('h48);
  bind_requests_drain(name);
  bind_watch = 0;

  bind_case(BIND_KIND_UNLOCK, OP_UNLOCK, 0, 0, -1, gap_mode, 0, traffic, 0, BIND_GIVE_UP,
            result);
  if (result == 0) sweep_assigned = 0;
  check_if_status(BIND_FUNC);
endtask

// VF 2 alone on stream 1 sent to ERROR by FAIL, then STREAM_OFF of stream 1
// and UNLOCK from ERROR while the host reads VF 2. Stream 1 is brought up
// again for the next case.
task automatic bind_teardown_cases(input int gap_mode, input bit traffic);
  int result;
  logic [31:0] state;
  bind_release();
  fw_cmd(OP_BIND, BIND_FUNC, 1);
  if (cmd_expected.atoi() != 0) return;
  sweep_assigned = 1;
  sweep_command(OP_LOCK);
  sweep_command(OP_START);
  sweep_command(OP_FAIL);
  state = sweep_model_if(BIND_FUNC);
  check(state[1:0] == 3, $sformatf("VF %0d not in ERROR after FAIL: IF_STATUS %08x", BIND_FUNC,
                                   state));
  if (state[1:0] != 3) return;
  wait_cycles(64);

  bind_case(BIND_KIND_STREAM_OFF, OP_STREAM_OFF, 1, 1, -1, gap_mode, 0, traffic, 0, BIND_GIVE_UP,
            result);
  check_if_status(BIND_FUNC);
  check_stream_status(1);
  if (result != 0) return;

  bind_case(BIND_KIND_UNLOCK_ERR, OP_UNLOCK, 0, -1, -1, gap_mode, 0, traffic, 0, BIND_GIVE_UP,
            result);
  if (result == 0) sweep_assigned = 0;
  check_if_status(BIND_FUNC);
  wait_zeroize();
  stream_up(1);
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
// Function 1 runs on stream 0. Without traffic it is idle, and with traffic
// it keeps s_rx full of stream completions and m_tx busy with its writes. VF 2
// is the function under command and gets no requests but those of the host.
// +cfg_bind_trace prints each request of VF 2 and its completion, for
// diagnosis only.
task automatic test_cfg_bind();
  int lock_gaps[$], write_gaps[$], teardown_gaps[$];
  lock_gaps = '{3, 4, 5, 6, 7, 8, BIND_RANDOM_GAP};
  write_gaps = '{3, 5, 8, BIND_RANDOM_GAP};
  teardown_gaps = '{3, BIND_RANDOM_GAP};

  // set-up
  enumerate(4);
  stream_up(0);
  stream_up(1);
  host($sformatf("cfg_wr %0d 0x48 3 %0d", BIND_RUNNER, 32'h2910));
  wait_idle();
  bring_up(BIND_RUNNER, 0);
  void'(py("set latency_check 0"));
  void'(py("set rcb 64"));
  cpl_gap = 1;
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  apb_write(REG_IRQ_ENABLE, 32'h1);
  bind_armed = 1;

  for (int traffic = 0; traffic < 2; traffic++) begin
    bind_traffic(traffic);
    foreach (lock_gaps[i]) bind_lock_cases(lock_gaps[i], traffic);
    foreach (write_gaps[i]) bind_write_cases(write_gaps[i], traffic);
    foreach (teardown_gaps[i]) bind_teardown_cases(teardown_gaps[i], traffic);
  end
  bind_traffic(0);

  // summary
  for (int kind = 0; kind < BIND_KINDS; kind++)
    $display("CFG BIND SUMMARY %-26s %0d cases, %0d failed, %0d not ended under the reads, longest end %0d cycles, %0d clear and %0d on the stream between CMD write and end, %0d not successful",
             bind_kind_name(kind), bind_cases[kind], bind_failed[kind], bind_late[kind],
             bind_longest[kind], bind_kind_clear[kind], bind_kind_stream[kind],
             bind_kind_aborts[kind]);

  // every kind of case met completions in flight across its command
  for (int kind = 0; kind < BIND_KINDS; kind++)
    check(bind_kind_clear[kind] + bind_kind_stream[kind] > 0,
          $sformatf("%s: no completion of VF %0d left between a CMD write and the end",
                    bind_kind_name(kind), BIND_FUNC));
  bind_armed = 0;
  check_if_status(BIND_FUNC);
  check_if_status(BIND_RUNNER);
  check_stream_status(0);
  check_stream_status(1);
endtask

task automatic run_test_cfg_bind(input string name);
  case (name)
    "top-cfg-bind", "top-cfg-bind-small": test_cfg_bind();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
