// ============================================================================
// spk_tb_perf.svh : link throughput and event stall tests
// ============================================================================

localparam int PERF_TX = 0;
localparam int PERF_RX = 1;
localparam int PERF_FUNCS = STREAM_N;
localparam int PERF_SPARE = PERF_FUNCS + 1;
localparam real PERF_IDLE_LIMIT = 5.0;
localparam int PERF_STALL_LIMIT = 2;

// ----------------------------------------------------------------------------
// Beat counters
// ----------------------------------------------------------------------------
// An idle beat is a cycle between the first and the last beat of a run in
// which the stream carries no beat although traffic is waiting. The idle
// cycles after a beat are held until the next beat, so that the cycles after
// the last beat of the run never count.
bit perf_count = 0;
longint perf_beats[2];
longint perf_idle[2];
longint perf_gap[2];
longint perf_empty[2];
longint perf_gap_empty[2];
longint perf_first[2];
longint perf_last[2];
longint perf_refused;
longint perf_tx_tlps;
longint perf_tx_stream;
longint perf_tx_discard;

function automatic void perf_clear();
  for (int dir = 0; dir < 2; dir++) begin
    perf_beats[dir] = 0;
    perf_idle[dir] = 0;
    perf_gap[dir] = 0;
    perf_empty[dir] = 0;
    perf_gap_empty[dir] = 0;
    perf_first[dir] = 0;
    perf_last[dir] = 0;
  end
  perf_refused = 0;
  perf_tx_tlps = 0;
  perf_tx_stream = 0;
  perf_tx_discard = 0;
endfunction

function automatic void perf_step(input int dir, input bit beat, input bit waiting);
  if (beat) begin
    if (perf_beats[dir] == 0) begin
      perf_first[dir] = longint'(cycle);
    end else begin
      perf_idle[dir] += perf_gap[dir];
      perf_empty[dir] += perf_gap_empty[dir];
    end
    perf_gap[dir] = 0;
    perf_gap_empty[dir] = 0;
    perf_beats[dir]++;
    perf_last[dir] = longint'(cycle);
  end else if (perf_beats[dir] != 0) begin
    perf_gap_empty[dir]++;
    if (waiting) perf_gap[dir]++;
  end
endfunction

// Idle beats so far, counting those not yet closed by a beat
function automatic longint perf_idle_now(input int dir);
  return perf_idle[dir] + perf_gap[dir];
endfunction

always @(posedge clk) begin
  if (perf_count && !rst) begin
    perf_step(PERF_TX, m_tx_valid && m_tx_ready, u_dma.busy());
    perf_step(PERF_RX, s_rx_valid && s_rx_ready, u_link.busy());
    if (s_rx_valid && !s_rx_ready) perf_refused++;

    // prefix DW0 in the first wire bytes: type, stream, then discard at bit 12
    if (m_tx_valid && m_tx_ready) begin
      for (int seg = 0; seg < SEG_N; seg++) begin
        if (m_tx_sop[seg]) begin
          perf_tx_tlps++;
          if (m_tx_data[256*seg+:8] == 8'h9E) begin
            perf_tx_stream++;
            if (m_tx_data[256*seg+20]) perf_tx_discard++;
          end
        end
      end
    end
  end
end

// With result given, the limit is reported as a RESULT of that name alone
function automatic void perf_report(input string name, input int dir, input bit limited,
                                    input string result = "");
  longint window;
  real percent;
  window = perf_beats[dir] == 0 ? 0 : perf_last[dir] - perf_first[dir] + 1;
  percent = window == 0 ? 100.0 : 100.0 * real'(perf_idle[dir]) / real'(window);
  $display("PERF %s: %0d idle beats in %0d cycles (%0.2f%%), %0d beats, %0d cycles without a beat%s, limit %0.0f%%%s",
           name, perf_idle[dir], window, percent, perf_beats[dir], perf_empty[dir],
           dir == PERF_RX ? $sformatf(", %0d refused", perf_refused) : "", PERF_IDLE_LIMIT,
           limited ? "" : " (reported only)");
  if (limited && result != "")
    named_check(result, window != 0 && percent <= PERF_IDLE_LIMIT,
                $sformatf("%s idle beats %0.2f%% over the limit of %0.0f%%", name, percent,
                          PERF_IDLE_LIMIT));
  else if (limited)
    check(window != 0 && percent <= PERF_IDLE_LIMIT,
          $sformatf("%s idle beats %0.2f%% over the limit of %0.0f%%", name, percent,
                    PERF_IDLE_LIMIT));
endfunction

// ----------------------------------------------------------------------------
// Set-up and traffic
// ----------------------------------------------------------------------------
// Function f (1 to 16) is bound to stream f - 1 with a 256-byte payload size.
task automatic perf_setup(input bit both_sets);
  enumerate(PERF_SPARE);
  for (int stream = 0; stream < STREAM_N; stream++) stream_up(stream, both_sets);
  for (int f = 1; f <= PERF_FUNCS; f++) set_mps(f, 1);
  wait_idle();
  for (int f = 1; f <= PERF_FUNCS; f++) bring_up(f, f - 1);
  void'(py("set latency_check 0"));
endtask

function automatic int perf_func(input int n);
  return 1 + n % PERF_FUNCS;
endfunction

// Host addresses repeat over a small window to bound the model's memory
function automatic longint perf_host_address(input int n, input int beats);
  longint base;
  base = (n % 4 == 3) ? 64'h0000_0001_0000_0000 : 64'h0000_0000_4000_0000;
  return base + (longint'(perf_func(n)) << 16) + longint'((n / PERF_FUNCS) % 16) * 256
      + longint'($urandom_range(0, 4 - beats)) * (DATA_W / 8);
endfunction

task automatic perf_dma_writes(input int count, input int beats = 256 / (DATA_W / 8));
  for (int n = 0; n < count; n++)
    u_dma.write((n % PERF_FUNCS) % 16, perf_func(n), perf_host_address(n, beats), beats);
endtask

task automatic perf_dma_reads(input int count, input bit mixed = 0);
  for (int n = 0; n < count; n++) begin
    int beats;
    beats = mixed ? $urandom_range(1, 256 / (DATA_W / 8)) : 256 / (DATA_W / 8);
    u_dma.read((n % PERF_FUNCS) % 16, perf_func(n), perf_host_address(n, beats), beats);
  end
endtask

// Reads of 512 bytes, each answered by two 256-byte completions. An MRd
// leaves only between two 256-byte writes on m_tx, so one completion per MRd
// would leave s_rx idle one cycle in six.
task automatic perf_dma_long_reads(input int count);
  for (int n = 0; n < count; n++)
    u_dma.read((n % PERF_FUNCS) % 16, perf_func(n),
               64'h0000_0000_4000_0000 + (longint'(perf_func(n)) << 16)
               + longint'((n / PERF_FUNCS) % 8) * 512, 512 / (DATA_W / 8));
endtask

// Posted writes to the MMIO window of each function, kept within a 4 KiB page
task automatic perf_host_write(input int n, input int nbytes);
  int offset;
  offset = 4096 * ((n / PERF_FUNCS) % 4) + 4 * $urandom_range(0, (4096 - nbytes) / 4);
  host($sformatf("mem_wr %0d %0d %0d o", perf_func(n), offset, nbytes));
endtask

// Keeps the receive queue filled, so that the host offers at full rate
task automatic perf_host_writes(input int count, input int depth, input bit mixed = 0);
  for (int n = 0; n < count; n++) begin
    while (u_link.queue.size() >= depth) @(posedge clk);
    perf_host_write(n, mixed ? 4 * $urandom_range(1, 64) : 256);
  end
endtask

task automatic perf_start();
  perf_clear();
  perf_count = 1;
endtask

task automatic perf_check_tx(input longint expected);
  check(perf_tx_tlps == expected && perf_tx_stream == expected && perf_tx_discard == 0,
        $sformatf("m_tx carried %0d TLPs, %0d on a stream, %0d discards, expected %0d stream TLPs",
                  perf_tx_tlps, perf_tx_stream, perf_tx_discard, expected));
endtask

// ----------------------------------------------------------------------------
// 256-byte posted writes at full rate in both directions
// ----------------------------------------------------------------------------
task automatic test_perf_posted(input int count);
  int sent_before;
  perf_setup(0);
  sent_before = u_link.rx_sent;
  perf_start();
  fork
    perf_dma_writes(count);
    perf_host_writes(count, 4);
  join
  wait_idle(count * 64);
  perf_count = 0;
  perf_check_tx(count);
  check(u_link.rx_sent - sent_before == count,
        $sformatf("%0d posted writes received, expected %0d", u_link.rx_sent - sent_before, count));
  perf_report("m_tx posted writes", PERF_TX, 1);

  // The 64-bit MMIO master drains 8 bytes a cycle, so the receive figure is a
  // known miss and is reported under its own name
  perf_report("s_rx posted writes", PERF_RX, 1, "top-perf-posted-rx-idle");
endtask

// ----------------------------------------------------------------------------
// 256-byte completions of DMA reads at full rate
// ----------------------------------------------------------------------------
task automatic test_perf_cpl(input int count);
  int sent_before;
  perf_setup(0);
  void'(py("set rcb 256"));
  cpl_gap = 1;
  sent_before = u_link.rx_sent;
  perf_start();
  perf_dma_reads(count);
  wait_idle(count * 64);
  perf_count = 0;
  perf_check_tx(count);
  check(u_link.rx_sent - sent_before == count,
        $sformatf("%0d completions received, expected %0d", u_link.rx_sent - sent_before, count));
  perf_report("s_rx completions", PERF_RX, 1);
  perf_report("m_tx read requests", PERF_TX, 0);
endtask

// ----------------------------------------------------------------------------
// Completions and posted writes of mixed sizes, back to back
// ----------------------------------------------------------------------------
// Every beat the host offers fits the receive credits, so s_rx_ready must
// never be low while s_rx_valid is high.
task automatic test_perf_mixed(input int reads, input int writes);
  int sent_before;
  perf_setup(0);
  cpl_gap = 1;
  sent_before = u_link.rx_sent;
  perf_start();
  perf_dma_reads(reads, 1);
  perf_host_writes(writes, 2, 1);
  wait_idle(200000);
  perf_count = 0;
  check(u_link.rx_sent - sent_before >= 2000,
        $sformatf("%0d receive TLPs, expected at least 2000", u_link.rx_sent - sent_before));
  check(perf_refused == 0,
        $sformatf("s_rx_ready low in %0d cycles with a beat offered within the credits",
                  perf_refused));
  $display("PERF s_rx mixed: %0d TLPs, %0d beats refused", u_link.rx_sent - sent_before,
           perf_refused);
  perf_report("s_rx mixed sizes", PERF_RX, 0);
endtask

// ----------------------------------------------------------------------------
// Host read at a chosen cycle
// ----------------------------------------------------------------------------
// A CfgRd0 put at the head of the link queue starts at the next TLP start.
// When the host sends TLPs of one length, those starts come on a grid of
// fixed pitch, and a test places its CMD write on that grid so that the read
// is taken exactly the cycles after the write that it asks for.
int perf_apb_cycles = 3;

// Cycle in which the header of a TLP put at the head of the link queue now is
// taken, with every beat taken in turn. Called at a falling edge.
function automatic longint perf_landing();
  int left;
  left = u_link.current == null ? 0 : u_link.current.dws.size() - u_link.current_pos;
  return longint'(cycle) + 1 + longint'((left + 7) / 8 / SEG_N);
endfunction

// A read put now or later can be taken in cycle at
function automatic bit perf_on_grid(input longint at, input int pitch);
  return at >= perf_landing() && (at - perf_landing()) % pitch == 0;
endfunction

// Cycles from the call of an APB write at a falling edge to its return
task automatic perf_apb_measure();
  longint called;
  @(negedge clk);
  called = longint'(cycle);
  apb_write(REG_IRQ_STATUS, 32'h0);
  perf_apb_cycles = int'(longint'(cycle) - called);
endtask

// CfgRd0 of register 0 of func at the head of the link queue
task automatic perf_push_read(input int func);
  string answer;
  rx_item item;
  answer = py($sformatf("cfg_rd %0d 0", func));
  if (answer == "error") return;
  item = new(answer);
  u_link.queue.push_front(item);
endtask

// The read is put on the link so that its header is taken in cycle at, or at
// the first TLP start after it. Called at a falling edge.
task automatic perf_put_read(input int func, input longint at);
  while (perf_landing() < at) @(negedge clk);
  perf_push_read(func);
endtask

// A read put as perf_put_read does, once the command op issued in the same
// time step has reached the model, which must see the read after the command.
// fw_cmd_issue sets cmd_op after its model call.
task automatic perf_cmd_put_read(input int op, input int func, input longint at);
  wait (cmd_op == op);
  perf_put_read(func, at);
endtask

// Waits for the falling edge from which an APB write completes on the grid,
// offset cycles before a TLP start. Returns the cycle of that start.
task automatic perf_cmd_align(input int offset, input int pitch, output longint at);
  int waited;
  @(negedge clk);
  waited = 0;
  while (!perf_on_grid(longint'(cycle) + perf_apb_cycles + offset, pitch) && waited < 1000) begin
    @(negedge clk);
    waited++;
  end
  check(waited < 1000, $sformatf("no TLP start on s_rx at a pitch of %0d: valid %b ready %b",
                                 pitch, s_rx_valid, s_rx_ready));
  at = longint'(cycle) + perf_apb_cycles + offset;
endtask

// ----------------------------------------------------------------------------
// Key-set switches and lock and unlock of one function under full traffic
// ----------------------------------------------------------------------------
int perf_events = 0;
longint perf_tx_ref, perf_rx_ref, perf_tx_start, perf_rx_start, perf_event_start;

// Idle beats from the CMD write until 128 cycles after the command has ended,
// beside those of a reference window of 64 cycles just before it. The 128
// cycles cover the next TLP of the switched stream in both directions, which
// comes about every 80 cycles with 16 functions in turn.
task automatic perf_event_open();
  perf_tx_ref = perf_idle_now(PERF_TX);
  perf_rx_ref = perf_idle_now(PERF_RX);
  wait_cycles(64);
  perf_tx_start = perf_idle_now(PERF_TX);
  perf_rx_start = perf_idle_now(PERF_RX);
  perf_tx_ref = perf_tx_start - perf_tx_ref;
  perf_rx_ref = perf_rx_start - perf_rx_ref;
  perf_event_start = longint'(cycle);
endtask

longint perf_rx_allow = 0;
longint perf_read_base = 0;

task automatic perf_event_close(input string name);
  wait_cycles(128);
  check(u_dma.write_queue.size() != 0 && u_dma.read_queue.size() != 0,
        $sformatf("%s: the accelerator ran out of requests before the event ended", name));
  $display("PERF %s: stall m_tx %0d s_rx %0d over %0d cycles (64 cycles before: %0d and %0d)",
           name, perf_idle_now(PERF_TX) - perf_tx_start, perf_idle_now(PERF_RX) - perf_rx_start,
           longint'(cycle) - perf_event_start, perf_tx_ref, perf_rx_ref);
  check(perf_idle_now(PERF_TX) - perf_tx_start <= PERF_STALL_LIMIT
        && perf_idle_now(PERF_RX) - perf_rx_start <= PERF_STALL_LIMIT + perf_rx_allow,
        $sformatf("%s stalled m_tx %0d and s_rx %0d cycles, limit %0d and %0d", name,
                  perf_idle_now(PERF_TX) - perf_tx_start, perf_idle_now(PERF_RX) - perf_rx_start,
                  PERF_STALL_LIMIT, PERF_STALL_LIMIT + perf_rx_allow));
  perf_events++;
endtask

task automatic perf_event(input string name, input int op, input int func, input int stream,
                          input int key_set);
  perf_event_open();

  // the host switches its transmit set in the same cycle as the firmware
  if (op == OP_KEYSET) void'(py($sformatf("set host_set %0d", stream << 8 | key_set)));
  fw_cmd(op, func, stream, key_set);
  perf_event_close(name);
endtask

// ----------------------------------------------------------------------------
// Host reads of the spare function during its LOCK and UNLOCK
// ----------------------------------------------------------------------------
// The read's header is taken offset cycles after the CMD write completes, or
// after scrub_ack falls. Every TLP that the host sends here is a 256-byte
// completion of 10 segments, so TLP starts come every 10 / SEG_N cycles, and
// the accelerator's scrub acknowledge is held so that it falls on that grid
// as well.
//
// An event with a read may stall s_rx by PERF_STALL_LIMIT cycles beyond the
// read's own cost, which is measured once with no command running, by the
// same read at the same place on the grid of completion starts.
localparam int PERF_PAST_END = -100;
localparam int PERF_PITCH    = 10 / SEG_N;

int perf_reads = 0;
int perf_reads_clear = 0;
bit perf_watch = 0;
longint perf_read_header;
longint perf_cmd_end;
longint perf_scrub_end;
bit perf_scrub_ack = 0;
int perf_read_cpl;

always @(posedge clk) begin
  if (perf_watch) begin
    for (int seg = 0; seg < SEG_N; seg++)
      if (s_rx_valid && s_rx_ready && s_rx_sop[seg] && s_rx_data[256*seg+:8] == 8'h04
          && perf_read_header < 0)
        perf_read_header = longint'(cycle);
    if (s_apb_psel && s_apb_penable && s_apb_pready && !s_apb_pwrite
        && s_apb_paddr == REG_CMD_STATUS && !s_apb_prdata[0] && perf_cmd_end < 0)
      perf_cmd_end = longint'(cycle);
    if (perf_scrub_ack && !scrub_ack[PERF_SPARE] && perf_scrub_end < 0)
      perf_scrub_end = longint'(cycle);

    // the read's completion is the only one at m_tx
    if (m_tx_valid && m_tx_ready)
      for (int seg = 0; seg < SEG_N; seg++)
        if (m_tx_sop[seg]) begin
          bit on_stream;
          logic [7:0] fmt_type;
          on_stream = m_tx_data[256*seg+:8] == 8'h9E;
          fmt_type  = on_stream ? m_tx_data[256*seg+96+:8] : m_tx_data[256*seg+:8];
          if (fmt_type == 8'h0A || fmt_type == 8'h4A)
            perf_read_cpl = on_stream ? int'(m_tx_data[256*seg+8+:8]) : -1;
        end
  end
  perf_scrub_ack = scrub_ack[PERF_SPARE];
end

// The accelerator acknowledges the scrub of func, and the fall of its
// acknowledge is held until the read of func can be taken at a TLP start
// after cycles from it. Returns the cycle of the fall.
task automatic perf_scrub_read(input int func, input int after, output longint fall);
  int waited, left;
  longint at;
  waited = 0;
  while (!scrub_req[func] && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  scrub_hold[func] = 0;
  while (!scrub_ack[func] && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  scrub_hold[func] = 1;
  while (scrub_req[func] && waited < 4000) begin
    @(negedge clk);
    waited++;
  end
  check(waited < 4000, $sformatf("scrub handshake of function %0d stuck (req %b ack %b)", func,
                                 scrub_req[func], scrub_ack[func]));

  // One step of the countdown draws its length. The fall then comes left
  // cycles after the release.
  scrub_hold[func] = 0;
  @(negedge clk);
  scrub_hold[func] = 1;
  left = scrub_delay[func];
  at = perf_landing();
  while (at - after - left < longint'(cycle)) at += PERF_PITCH;
  fall = at - after;
  fork
    perf_put_read(func, at);
    begin
      while (longint'(cycle) < fall - left) @(negedge clk);
      scrub_hold[func] = 0;
    end
  join
endtask

task automatic perf_event_read(input string name, input int op, input int func, input int offset,
                               input bit from_scrub, output longint header_at, output longint end_at,
                               output longint scrub_at, output int read_stream);
  longint written, fall, at;
  int waited;
  perf_event_open();
  perf_read_header = -1;
  perf_cmd_end = -1;
  perf_scrub_end = -1;
  perf_read_cpl = -2;
  perf_watch = 1;
  perf_reads++;
  if (!from_scrub) begin
    perf_cmd_align(offset, PERF_PITCH, at);
    cmd_op = -1;
    fork
      perf_cmd_put_read(op, func, at);
      begin
        fw_cmd_issue(op, func);
        written = longint'(cycle);
        fw_cmd_wait();
      end
    join
    check(written + offset == at, $sformatf("%s: CMD write completed at %0d, meant %0d", name,
                                            written, at - offset));
  end else begin
    scrub_hold[func] = 1;
    fw_cmd_issue(op, func);
    written = longint'(cycle);
    fork
      perf_scrub_read(func, offset, fall);
      fw_cmd_wait();
    join
  end
  perf_rx_allow = perf_read_base;
  perf_event_close(name);
  perf_rx_allow = 0;

  // the read's completion
  waited = 0;
  while (perf_read_cpl == -2 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  perf_watch = 0;
  header_at = perf_read_header < 0 ? -1 : perf_read_header - written;
  end_at = perf_cmd_end < 0 ? -1 : perf_cmd_end - written;
  scrub_at = perf_scrub_end < 0 ? -1 : perf_scrub_end - written;
  if (from_scrub)
    check(perf_scrub_end == fall, $sformatf("%s: scrub_ack fell at %0d, meant %0d", name,
                                            scrub_at, fall - written));
  read_stream = perf_read_cpl;
  if (read_stream == -1) perf_reads_clear++;
  $display("PERF %s: CfgRd0 header taken at %0d, %sCMD_STATUS end at %0d, completion %s",
           name, header_at, scrub_at < 0 ? "" : $sformatf("scrub end at %0d, ", scrub_at),
           end_at, read_stream == -1 ? "clear" : read_stream < 0 ? "none" :
           $sformatf("on stream %0d", read_stream));
  check(read_stream != -2 && header_at >= 0 && end_at >= 0,
        $sformatf("%s: CfgRd0 header at %0d, completion %0d, command end at %0d", name,
                  header_at, read_stream, end_at));
endtask

// The same read with no command running, put on the grid as the event reads
// are. The function is unbound, so its completion leaves clear.
task automatic perf_read_baseline(input int func);
  perf_event_open();
  perf_put_read(func, perf_landing());
  wait_cycles(128);
  perf_read_base = perf_idle_now(PERF_RX) - perf_rx_start;
  perf_reads++;
  perf_reads_clear++;
  $display("PERF CfgRd0 of function %0d with no command: s_rx %0d idle beats", func,
           perf_read_base);
  check(perf_read_base <= PERF_STALL_LIMIT,
        $sformatf("CfgRd0 with no command stalled s_rx %0d cycles", perf_read_base));
endtask

// Offsets of the read, one event per round. LOCK of the idle spare function
// decides a few cycles after the CMD write, and UNLOCK once the function has
// been quiescent for 3 cycles after its scrub, so most UNLOCK reads count from
// the fall of scrub_ack. The reads step through every cycle near each
// decision, and the last of each comes 2 cycles after the latest end seen.
int perf_lock_offsets[8] = '{0, 1, 2, 3, 4, 5, 6, PERF_PAST_END};
int perf_unlock_offsets[8] = '{0, -1, 0, 1, 2, 3, 4, PERF_PAST_END};
bit perf_unlock_from_scrub[8] = '{0, 1, 1, 1, 1, 1, 1, 0};

task automatic test_perf_events(input int rounds, input int writes, input int reads);
  int sent_before, read_stream;
  longint header_at, end_at, scrub_at;
  int last_end[2], first[2], after_end[2], flips[2], last_new[2];
  longint last_header[2];
  perf_setup(1);
  void'(py("set rcb 256"));
  cpl_gap = 1;
  perf_apb_measure();
  sent_before = u_link.rx_sent;
  perf_start();
  perf_dma_writes(writes);
  perf_dma_long_reads(reads);
  wait_cycles(400);
  perf_read_baseline(PERF_SPARE);
  for (int i = 0; i < 2; i++) begin
    last_end[i] = 0;
    first[i] = 0;
    after_end[i] = 0;
    flips[i] = 0;
    last_new[i] = -1;
    last_header[i] = -1000;
  end
  for (int round = 0; round < rounds; round++) begin
    int stream, offset;
    bit now_new, from_scrub;
    string origin;
    stream = round % STREAM_N;
    perf_event($sformatf("KEYSET stream %0d", stream), OP_KEYSET, 0, stream,
               (round / STREAM_N + 1) % 2);

    // LOCK: a clear completion is the old state and one on the stream the new.
    // Section 10.3 gives the new state to a read taken after busy fell.
    fw_cmd(OP_BIND, PERF_SPARE, stream);
    offset = perf_lock_offsets[round % 8];
    if (offset == PERF_PAST_END) offset = last_end[0] + 2;
    perf_event_read($sformatf("LOCK function %0d, read at %0d", PERF_SPARE, offset), OP_LOCK,
                    PERF_SPARE, offset, 0, header_at, end_at, scrub_at, read_stream);
    now_new = read_stream == stream;
    if (end_at > last_end[0]) last_end[0] = int'(end_at);
    if (header_at == 0) first[0]++;
    if (header_at >= end_at) begin
      after_end[0]++;
      check(now_new, $sformatf("LOCK round %0d: CfgRd0 taken after the command ended, completion %0d",
                               round, read_stream));
    end
    if (last_new[0] == 0 && now_new && header_at == last_header[0] + 1) flips[0]++;
    last_new[0] = now_new;
    last_header[0] = header_at;

    // UNLOCK: the other way round, counted from the fall of scrub_ack
    offset = perf_unlock_offsets[round % 8];
    from_scrub = perf_unlock_from_scrub[round % 8];
    if (offset == PERF_PAST_END) offset = last_end[1] + 2;
    origin = from_scrub ? " from the scrub end" : "";
    perf_event_read($sformatf("UNLOCK function %0d, read at %0d%s", PERF_SPARE, offset, origin),
                    OP_UNLOCK, PERF_SPARE, offset, from_scrub, header_at, end_at, scrub_at,
                    read_stream);
    now_new = read_stream == -1;
    if (end_at > last_end[1]) last_end[1] = int'(end_at);
    if (header_at == 0) first[1]++;
    if (header_at >= end_at) begin
      after_end[1]++;
      check(now_new, $sformatf("UNLOCK round %0d: CfgRd0 taken after the command ended, completion %0d",
                               round, read_stream));
    end
    if (from_scrub) begin
      header_at -= scrub_at;
      if (last_new[1] == 0 && now_new && header_at == last_header[1] + 1) flips[1]++;
    end
    last_new[1] = from_scrub ? int'(now_new) : -1;
    last_header[1] = header_at;
  end
  wait_idle(writes * 64);
  perf_count = 0;

  // every MRd and MWr on a stream, and one completion per read
  check(perf_tx_tlps == writes + reads + perf_reads && perf_tx_discard == 0
        && perf_tx_stream == writes + reads + perf_reads - perf_reads_clear,
        $sformatf("m_tx carried %0d TLPs, %0d on a stream, %0d discards, expected %0d with %0d clear",
                  perf_tx_tlps, perf_tx_stream, perf_tx_discard, writes + reads + perf_reads,
                  perf_reads_clear));
  check(u_link.rx_sent - sent_before == 2 * reads + perf_reads,
        $sformatf("%0d TLPs received, expected %0d completions and %0d reads",
                  u_link.rx_sent - sent_before, 2 * reads, perf_reads));
  check(perf_events == 3 * rounds, $sformatf("%0d events of %0d", perf_events, 3 * rounds));

  // Each command needs a read at its CMD write and one after its end. A read
  // is never held, and where its completion goes is free while the binding
  // changes under it (section 10.3), so the cycle in which the completions
  // flip from the old state to the new is only reported.
  for (int i = 0; i < 2; i++) begin
    $display("PERF %s reads: %0d at the CMD write, %0d after the end, %0d flips to the new state",
             i == 0 ? "LOCK" : "UNLOCK", first[i], after_end[i], flips[i]);
    check(first[i] != 0 && after_end[i] != 0,
          $sformatf("%s reads: %0d at the CMD write, %0d after the end", i == 0 ? "LOCK" : "UNLOCK",
                    first[i], after_end[i]));
  end
  perf_report("m_tx under events", PERF_TX, 0);
  perf_report("s_rx under events", PERF_RX, 0);
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
// +perf_tlps shortens the two long runs for diagnosis only
task automatic run_perf(input string name);
  int count;
  if (!$value$plusargs("perf_tlps=%d", count)) count = 20000;
  if (count != 20000) $display("PERF runs %0d TLPs instead of 20000, for diagnosis", count);
  case (name)
    "top-perf-posted": test_perf_posted(count);
    "top-perf-cpl": test_perf_cpl(count);
    "top-perf-mixed": test_perf_mixed(800, 1200);
    "top-perf-events": test_perf_events(8, 3000, 2000);
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
