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
// Key-set switches and lock and unlock of one function under full traffic
// ----------------------------------------------------------------------------
int perf_events = 0;

// Idle beats from the CMD write until 128 cycles after the command has ended,
// beside those of a reference window of 64 cycles just before it. The 128
// cycles cover the next TLP of the switched stream in both directions, which
// comes about every 80 cycles with 16 functions in turn.
task automatic perf_event(input string name, input int op, input int func, input int stream,
                          input int key_set);
  longint tx_ref, rx_ref, tx_start, rx_start, start;
  tx_ref = perf_idle_now(PERF_TX);
  rx_ref = perf_idle_now(PERF_RX);
  wait_cycles(64);
  tx_start = perf_idle_now(PERF_TX);
  rx_start = perf_idle_now(PERF_RX);
  tx_ref = tx_start - tx_ref;
  rx_ref = rx_start - rx_ref;
  start = longint'(cycle);

  // the host switches its transmit set in the same cycle as the firmware
  if (op == OP_KEYSET) void'(py($sformatf("set host_set %0d", stream << 8 | key_set)));
  fw_cmd(op, func, stream, key_set);
  wait_cycles(128);
  check(u_dma.write_queue.size() != 0 && u_dma.read_queue.size() != 0,
        $sformatf("%s: the accelerator ran out of requests before the event ended", name));
  $display("PERF %s: stall m_tx %0d s_rx %0d over %0d cycles (64 cycles before: %0d and %0d)",
           name, perf_idle_now(PERF_TX) - tx_start, perf_idle_now(PERF_RX) - rx_start,
           longint'(cycle) - start, tx_ref, rx_ref);
  check(perf_idle_now(PERF_TX) - tx_start <= PERF_STALL_LIMIT
        && perf_idle_now(PERF_RX) - rx_start <= PERF_STALL_LIMIT,
        $sformatf("%s stalled m_tx %0d and s_rx %0d cycles, limit %0d", name,
                  perf_idle_now(PERF_TX) - tx_start, perf_idle_now(PERF_RX) - rx_start,
                  PERF_STALL_LIMIT));
  perf_events++;
endtask

task automatic test_perf_events(input int rounds, input int writes, input int reads);
  int sent_before;
  perf_setup(1);
  void'(py("set rcb 256"));
  cpl_gap = 1;
  sent_before = u_link.rx_sent;
  perf_start();
  perf_dma_writes(writes);
  perf_dma_long_reads(reads);
  wait_cycles(400);
  for (int round = 0; round < rounds; round++) begin
    int stream;
    stream = round % STREAM_N;
    perf_event($sformatf("KEYSET stream %0d", stream), OP_KEYSET, 0, stream,
               (round / STREAM_N + 1) % 2);

    fw_cmd(OP_BIND, PERF_SPARE, stream);
    perf_event($sformatf("LOCK function %0d", PERF_SPARE), OP_LOCK, PERF_SPARE, 0, 0);
    perf_event($sformatf("UNLOCK function %0d", PERF_SPARE), OP_UNLOCK, PERF_SPARE, 0, 0);
  end
  wait_idle(writes * 64);
  perf_count = 0;
  perf_check_tx(writes + reads);
  check(u_link.rx_sent - sent_before == 2 * reads,
        $sformatf("%0d completions received, expected %0d", u_link.rx_sent - sent_before,
                  2 * reads));
  check(perf_events == 3 * rounds, $sformatf("%0d events of %0d", perf_events, 3 * rounds));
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
