// ============================================================================
// spk_tb_tests_hold.svh : receive stall of a request held by LOCK and UNLOCK
// ============================================================================

function automatic bit hold_test(input string name);
  return name == "top-hold-stall" || name == "top-hold-stall-small";
endfunction

localparam int HOLD_RUNNER     = 1;
localparam int HOLD_FUNC       = 2;
localparam int HOLD_READS      = 16;
localparam int HOLD_STEADY     = 400;
localparam int HOLD_SETTLE     = 64;
localparam int HOLD_OFFSETS    = 30;
localparam int HOLD_PAST_END   = 4;
localparam int HOLD_OFFSET_CAP = 200;
localparam int HOLD_PITCH      = 4 / SEG_N;

// ----------------------------------------------------------------------------
// Traffic and monitors
// ----------------------------------------------------------------------------
// The runner's read bursts are topped up to HOLD_READS queued or open on
// s_dma, each one MRd of 512 bytes at an aligned address.
bit hold_feed = 0;
int hold_fed = 0;

// Consecutive cycles in which s_rx took a beat, the segment in which the
// last stream TLP started and the completions seen at m_tx
int hold_run = 0;
int hold_phase = 0;
int hold_cpls_seen = 0;

// Window of one case
bit hold_count = 0;
int hold_stall = 0;
longint hold_stall_at[$];
longint hold_header = -1;
longint hold_irq = -1;
longint hold_written = -1;
longint hold_busy_low = -1;
longint hold_scrub_end = -1;
bit hold_scrub_ack = 0;
int hold_header_seg = -1;
int hold_cpls = 0;
int hold_cpl_stream = -2;
longint hold_cpl_at = -1;

always @(posedge clk) begin
  if (hold_feed && u_dma.read_queue.size() + u_dma.reads_open < HOLD_READS) begin
    u_dma.read(hold_fed % 16, HOLD_RUNNER, 64'h0000_0000_4000_0000 + longint'(hold_fed % 64) * 512,
               512 / (DATA_W / 8));
    hold_fed++;
  end

  if (s_rx_valid && s_rx_ready) hold_run++;
  else hold_run = 0;
  if (s_rx_valid && s_rx_ready)
    for (int seg = 0; seg < SEG_N; seg++)
      if (s_rx_sop[seg] && s_rx_data[256*seg+:8] == 8'h9E) hold_phase = seg;

  if (hold_count) begin
    if (s_rx_valid && !s_rx_ready) begin
      hold_stall++;
      hold_stall_at.push_back(longint'(cycle));
    end
    if (irq && hold_irq < 0) hold_irq = longint'(cycle);
    if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite
        && s_apb_paddr == REG_CMD_STATUS && !s_apb_prdata[0] && hold_busy_low < 0
        && hold_written >= 0 && longint'(cycle) > hold_written)
      hold_busy_low = longint'(cycle);
    if (hold_scrub_ack && !scrub_ack[HOLD_FUNC] && hold_scrub_end < 0)
      hold_scrub_end = longint'(cycle);

    // CfgRd0 header: Fmt 000, Type 00100
    for (int seg = 0; seg < SEG_N; seg++)
      if (s_rx_valid && s_rx_ready && s_rx_sop[seg] && s_rx_data[256*seg+:8] == 8'h04
          && hold_header < 0) begin
        hold_header = longint'(cycle);
        hold_header_seg = seg;
      end
  end

  // Cpl or CplD, clear or behind a stream prefix
  if (m_tx_valid && m_tx_ready)
    for (int seg = 0; seg < SEG_N; seg++)
      if (m_tx_sop[seg]) begin
        bit on_stream;
        logic [7:0] fmt_type;
        on_stream = m_tx_data[256*seg+:8] == 8'h9E;
        fmt_type  = on_stream ? m_tx_data[256*seg+96+:8] : m_tx_data[256*seg+:8];
        if (fmt_type == 8'h0A || fmt_type == 8'h4A) begin
          hold_cpls_seen++;
          if (hold_count) begin
            hold_cpls++;
            hold_cpl_stream = on_stream ? int'(m_tx_data[256*seg+8+:8]) : -1;
            hold_cpl_at = longint'(cycle);
          end
        end
      end
  hold_scrub_ack = scrub_ack[HOLD_FUNC];
end

function automatic void hold_arm();
  hold_written = -1;
  hold_header_seg = -1;
  hold_stall = 0;
  hold_stall_at.delete();
  hold_header = -1;
  hold_irq = -1;
  hold_busy_low = -1;
  hold_scrub_end = -1;
  hold_cpls = 0;
  hold_cpl_stream = -2;
  hold_cpl_at = -1;
endfunction

function automatic string hold_name(input int op);
  return op == OP_LOCK ? "LOCK" : "UNLOCK";
endfunction

function automatic string hold_prot(input int stream);
  return stream == -1 ? "clear" : stream < 0 ? "none" : $sformatf("stream %0d", stream);
endfunction

function automatic string hold_cycles(input longint origin);
  string text;
  text = "";
  foreach (hold_stall_at[i]) text = {text, $sformatf(" %0d", hold_stall_at[i] - origin)};
  return text == "" ? " none" : text;
endfunction

task automatic hold_wait_steady(input int beats = 32);
  int waited;
  waited = 0;
  while (hold_run < beats && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(hold_run >= beats, $sformatf("s_rx never carried %0d beats in a row", beats));
endtask

task automatic hold_window_end(input longint from, input longint length, input string name);
  int waited;
  waited = 0;
  while ((hold_cpls == 0 || longint'(cycle) < from + length) && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  check(hold_cpls == 1, $sformatf("%s: %0d completions of the CfgRd0 at m_tx, expected 1", name,
                                  hold_cpls));
  hold_count = 0;
endtask

// ----------------------------------------------------------------------------
// One case and its baseline
// ----------------------------------------------------------------------------
// Command done with IRQ_STATUS bit 0 cleared again. irq is sampled two cycles
// after the clear, because the testbench samples before the edge's updates.
task automatic hold_cmd(input int op, input int func, input int stream = 0);
  int waited;
  fw_cmd(op, func, stream);
  waited = 0;
  while (!irq && waited < 32) begin
    @(posedge clk);
    waited++;
  end
  check(irq, $sformatf("command %0d of function %0d ended with irq low", op, func));
  apb_write(REG_IRQ_STATUS, 32'h1);
  wait_cycles(2);
endtask

// A CfgRd0 moves the stream completions of 4 segments to the other segment,
// so the large build meets each case with its read in either segment. A read
// of the PF's register 0 moves them back between cases.
task automatic hold_phase_set(input int seg);
  int seen, waited;
  for (int tries = 0; tries < 3 && hold_phase != seg; tries++) begin
    seen = hold_cpls_seen;
    perf_push_read(0);
    waited = 0;
    while (hold_cpls_seen == seen && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    hold_wait_steady();
  end
  check(hold_phase == seg, $sformatf("stream completions start in segment %0d, wanted %0d",
                                     hold_phase, seg));
endtask

// The window opens with the APB write and closes HOLD_SETTLE cycles after
// the command's end, the read's header and its completion, whichever is last.
// The command's end is the first APB read of CMD_STATUS that shows busy low,
// and irq must be high by then, because IRQ_STATUS bit 0 is set as busy falls.
task automatic hold_case(input int op, input int offset, input int seg, input bit measured,
                         output int stall, output longint length, output longint end_at);
  string name;
  longint start, last, at;
  logic [31:0] status;
  name = $sformatf("%s k %0d segment %0d", hold_name(op), offset, seg);
  stall = 0;
  length = 0;
  end_at = -1;
  if (!measured) begin
    hold_cmd(op, HOLD_FUNC);
    return;
  end

  hold_phase_set(seg);
  hold_wait_steady();
  check(!irq, $sformatf("%s: irq high before the command", name));
  hold_arm();
  hold_count = 1;
  start = longint'(cycle);

  // command, and the read taken offset cycles after the write completes
  perf_cmd_align(offset, HOLD_PITCH, at);
  cmd_op = -1;
  fork
    perf_cmd_put_read(op, HOLD_FUNC, at);
    begin
      fw_cmd_issue(op, HOLD_FUNC);
      hold_written = longint'(cycle);
      fw_cmd_wait();
    end
  join
  apb_read(REG_CMD_STATUS, status);
  check(status[7:4] == 0 && status[11:8] == op,
        $sformatf("%s: CMD_STATUS %08x, expected OK", name, status));

  // window end
  while (hold_header < 0 || hold_irq < 0 || hold_busy_low < 0 || hold_cpls == 0) begin
    if (longint'(cycle) - hold_written > 4000) break;
    @(posedge clk);
  end
  last = hold_header > hold_irq ? hold_header : hold_irq;
  if (hold_busy_low > last) last = hold_busy_low;
  if (hold_cpl_at > last) last = hold_cpl_at;
  length = last + HOLD_SETTLE - start;
  hold_window_end(start, length, name);
  check(hold_busy_low >= 0 && hold_header >= 0 && hold_header_seg == seg,
        $sformatf("%s: command end %0d, read header %0d in segment %0d", name,
                  hold_busy_low, hold_header, hold_header_seg));
  check(hold_header == at || hold_header > hold_busy_low,
        $sformatf("%s: read header taken at %0d, meant %0d", name, hold_header - hold_written,
                  at - hold_written));
  check(hold_irq >= 0 && hold_irq <= hold_busy_low,
        $sformatf("%s: irq rose %0d cycles after CMD_STATUS showed the end", name,
                  hold_irq - hold_busy_low));
  stall = hold_stall;
  end_at = hold_busy_low - hold_written;

  // Section 10.3: a request taken after busy fell sees the new state
  if (hold_header >= hold_busy_low && hold_busy_low >= 0)
    check(hold_cpl_stream == (op == OP_LOCK ? 0 : -1),
          $sformatf("%s: header taken %0d cycles after the command ended, completion %s",
                    name, hold_header - hold_busy_low, hold_prot(hold_cpl_stream)));
  check(py("last_cpl_data") == "ffffffff",
        $sformatf("%s: completion data %s, expected ffffffff", name, py("last_cpl_data")));
  $display("hold %s: header at %0d, %sCMD_STATUS end at %0d, irq at %0d, completion %s, s_rx refused at%s",
           name, hold_header - hold_written,
           hold_scrub_end < 0 ? "" : $sformatf("scrub end at %0d, ", hold_scrub_end - hold_written),
           end_at, hold_irq - hold_written, hold_prot(hold_cpl_stream),
           hold_cycles(hold_written));
  apb_write(REG_IRQ_STATUS, 32'h1);
  check_if_status(HOLD_FUNC);
endtask

// The same read with no command, after an IRQ_ENABLE write of its own value
task automatic hold_baseline(input int op, input int offset, input int seg, input longint length,
                             output int stall);
  string name;
  longint start, at;
  name = $sformatf("%s k %0d segment %0d baseline", hold_name(op), offset, seg);
  hold_phase_set(seg);
  hold_wait_steady();
  hold_arm();
  hold_count = 1;
  start = longint'(cycle);
  perf_cmd_align(offset, HOLD_PITCH, at);
  fork
    perf_put_read(HOLD_FUNC, at);
    begin
      apb_write(REG_IRQ_ENABLE, 32'h1);
      hold_written = longint'(cycle);
    end
  join
  hold_window_end(start, length, name);
  check(hold_irq < 0 && hold_header_seg == seg,
        $sformatf("%s: irq rose with no command or header in segment %0d", name,
                  hold_header_seg));
  stall = hold_stall;
  if (stall != 0)
    $display("hold %s: header at %0d, s_rx refused at%s", name, hold_header - hold_written,
             hold_cycles(hold_written));
endtask

// ----------------------------------------------------------------------------
// LOCK and UNLOCK of VF 2 under full completion traffic
// ----------------------------------------------------------------------------
// VF 1 runs on stream 0 and keeps HOLD_READS reads of 512 bytes open, each
// answered with 64-byte stream completions, so s_rx carries a beat in every
// cycle. VF 2 is bound to stream 0 with no traffic of its own. Offsets run
// from 0 until HOLD_PAST_END cycles past the latest command end seen, and
// at least to HOLD_OFFSETS.
task automatic test_hold_stall();
  int stall, base, refused, idle, cases;
  int ops[2], worst[2], worst_k[2], worst_seg[2], worst_stall[2], worst_base[2], last_end[2];
  longint length, end_at;
  bit more[2];
  ops = '{OP_LOCK, OP_UNLOCK};

  // set-up
  enumerate(6);
  stream_up(0, 1);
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

  // steady state
  hold_wait_steady(64);
  refused = 0;
  idle = 0;
  for (int n = 0; n < HOLD_STEADY; n++) begin
    @(posedge clk);
    if (!s_rx_valid) idle++;
    else if (!s_rx_ready) refused++;
  end
  $display("hold steady state: %0d cycles, %0d without a beat offered, %0d refused",
           HOLD_STEADY, idle, refused);
  check(idle == 0 && refused == 0,
        $sformatf("steady state: s_rx idle in %0d and refused in %0d of %0d cycles", idle,
                  refused, HOLD_STEADY));

  // sweep
  foreach (ops[i]) begin
    worst[i] = -1000;
    worst_k[i] = -1;
    worst_seg[i] = -1;
    worst_stall[i] = 0;
    worst_base[i] = 0;
    last_end[i] = 0;
    more[i] = 1;
  end
  cases = 0;
  for (int offset = 0; (more[0] || more[1]) && offset <= HOLD_OFFSET_CAP; offset++) begin
    bit measured[2];
    measured = more;
    for (int seg = 0; seg < SEG_N; seg++) begin
      hold_cmd(OP_BIND, HOLD_FUNC, 0);
      foreach (ops[i]) begin
        hold_case(ops[i], offset, seg, measured[i], stall, length, end_at);
        if (!measured[i]) continue;
        hold_baseline(ops[i], offset, seg, length, base);
        $display("HOLD %s k %0d segment %0d: stall %0d baseline %0d", hold_name(ops[i]), offset,
                 seg, stall, base);
        check(stall - base <= PERF_STALL_LIMIT,
              $sformatf("%s k %0d segment %0d: s_rx refused in %0d cycles, baseline %0d, limit %0d more",
                        hold_name(ops[i]), offset, seg, stall, base, PERF_STALL_LIMIT));
        if (stall - base > worst[i]) begin
          worst[i] = stall - base;
          worst_k[i] = offset;
          worst_seg[i] = seg;
          worst_stall[i] = stall;
          worst_base[i] = base;
        end
        if (end_at > last_end[i]) last_end[i] = int'(end_at);
        more[i] = offset < HOLD_OFFSETS || offset < last_end[i] + HOLD_PAST_END;
        cases++;
      end
    end
  end
  check(!more[0] && !more[1], $sformatf("offsets stopped at %0d before the commands' ends",
                                        HOLD_OFFSET_CAP));
  foreach (ops[i])
    $display("HOLD worst %s: stall %0d baseline %0d at k %0d segment %0d, ends by %0d cycles",
             hold_name(ops[i]), worst_stall[i], worst_base[i], worst_k[i], worst_seg[i],
             last_end[i]);
  $display("HOLD %0d cases", cases);

  // traffic drained
  hold_feed = 0;
  wait_idle();
  check_if_status(HOLD_FUNC);
  check_if_status(HOLD_RUNNER);
  check_stream_status(0);
endtask

task automatic run_test_hold(input string name);
  case (name)
    "top-hold-stall", "top-hold-stall-small": test_hold_stall();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
