// ============================================================================
// spk_tb_tests_rx.svh : receive kinds, release, completion splits, full rate
// ============================================================================

// ----------------------------------------------------------------------------
// Receive beat monitor
// ----------------------------------------------------------------------------
// Credit class of the TLP that starts a segment: 0 posted, 1 non-posted,
// 2 completion. CplLk counts as non-posted, as the cover points take it.
function automatic int rx_class(input logic [255:0] segment);
  int base;
  logic [7:0] fmt_type;
  base = (segment[7:0] == 8'h9E) ? 3 : 0;
  fmt_type = segment[32*base+:8];
  if (fmt_type[4:0] == 5'b01010) return 2;
  if (fmt_type[4:3] == 2'b10 || (fmt_type[4:0] == 5'b00000 && fmt_type[6])) return 0;
  return 1;
endfunction

int rx_pairs[3][3];
longint rx_offered = 0;
longint rx_refused = 0;

// Beats in which two TLPs end are counted for the report. The requirement
// takes every beat at full rate, so none of them excuses a refused cycle.
longint rx_two_ends = 0;
bit rx_beat_held = 0;

// The router looks up one completion per cycle, so a beat with two completion
// starts may cost one refused cycle, either its own or one within the four
// cycles after it is taken. Every other refused cycle is counted.
longint rx_cpl_pairs = 0;
longint rx_cpl_pair_waits = 0;
longint rx_refused_other = 0;
bit rx_pair_spare = 0;
longint unsigned rx_pair_due[$];

function automatic bit rx_both_end(input logic [SEG_N-1:0] sop, input logic [SEG_N-1:0] eop);
  return SEG_N > 1 && sop[SEG_N-1] && &eop;
endfunction

function automatic bit rx_two_cpl_starts();
  return SEG_N > 1 && &s_rx_sop && rx_class(s_rx_data[255:0]) == 2
         && rx_class(s_rx_data[256*(SEG_N-1)+:256]) == 2;
endfunction

always @(posedge clk) begin
  while (rx_pair_due.size() != 0 && rx_pair_due[0] < cycle) void'(rx_pair_due.pop_front());
  if (!rst && !link_reset && s_rx_valid) begin
    if (!rx_beat_held) begin
      if (rx_both_end(s_rx_sop, s_rx_eop)) rx_two_ends++;
      rx_pair_spare = rx_two_cpl_starts();
      if (rx_pair_spare) rx_cpl_pairs++;
    end
    rx_beat_held = !s_rx_ready;
    rx_offered++;
    if (!s_rx_ready) begin
      rx_refused++;
      if (rx_pair_due.size() != 0) begin
        void'(rx_pair_due.pop_front());
        rx_cpl_pair_waits++;
      end else if (rx_pair_spare) begin
        rx_pair_spare = 0;
        rx_cpl_pair_waits++;
      end else begin
        rx_refused_other++;
        if (rx_refused_other <= 8)
          $display("%0d rx refused sop %b eop %b ptr %o %h", cycle, s_rx_sop, s_rx_eop,
                   s_rx_eop_ptr, s_rx_data[255:0]);
      end
    end else begin
      if (rx_pair_spare) rx_pair_due.push_back(cycle + 4);
      rx_pair_spare = 0;
    end
  end else begin
    rx_beat_held = 0;
  end
  if (!rst && s_rx_valid && s_rx_ready && SEG_N > 1 && &s_rx_sop)
    rx_pairs[rx_class(s_rx_data[255:0])][rx_class(s_rx_data[256*(SEG_N-1)+:256])]++;
end

// A clear configuration read of one segment, so that the next TLP starts in segment 1
task automatic rx_filler();
  host("cfg_rd 0 0x00");
endtask

// Host completion, when a read waits for one
task automatic rx_cpl(input string how = "");
  string answer;
  answer = py({"cpl_take ", how});
  if (answer != "none" && answer != "error") u_link.push(answer);
endtask

// ----------------------------------------------------------------------------
// Receive release over every payload size and start
// ----------------------------------------------------------------------------
// Posted writes and MMIO reads of 4 to 256 bytes start at either DW of an
// 8-byte MMIO word and in either segment of a beat. A DMA read is whole beats,
// so its single completion carries one to four beats (eight in the small
// build), and it starts at every beat offset of a 256-byte window and in
// either segment. Every size and start is held to the release limit, in both
// builds, which is stricter than the shortest stream TLP of the definition.
task automatic rx_latency_limit(input bit shortest);
  void'(py("set latency_check 1"));
endtask

task automatic test_rx_latency();
  int beat_bytes, segments;
  int read_sizes[6] = '{4, 8, 32, 64, 128, 256};
  beat_bytes = DATA_W / 8;
  segments = SEG_N;
  enumerate(6);
  set_mps(2, 1);
  wait_idle();
  stream_up(1);
  bring_up(2, 1);

  // one TLP at a time on an idle path
  void'(py("set release_all 1"));
  for (int seg = 0; seg < segments; seg++)
    for (int dw = 0; dw < 2; dw++) begin
      void'(py($sformatf("latency_label seg%0d+%0d", seg, 4 * dw)));
      for (int nbytes = 4; nbytes <= 256; nbytes += 4) begin
        int offset;
        offset = (mmio_offset(2, nbytes + 8) & ~7) + 4 * dw;
        rx_latency_limit(nbytes == 4);
        if (seg != 0) rx_filler();
        host($sformatf("mem_wr 2 %0d %0d o", offset, nbytes));
        wait_idle(4000);
      end
      foreach (read_sizes[i]) begin
        int offset;
        offset = (mmio_offset(2, read_sizes[i] + 8) & ~7) + 4 * dw;
        rx_latency_limit(read_sizes[i] == 4);
        if (seg != 0) rx_filler();
        host($sformatf("mem_rd 2 %0d %0d o", offset, read_sizes[i]));
        wait_idle(4000);
      end
    end

  // one completion for the whole read, placed after a filler for segment 1
  cpl_pump = 0;
  for (int seg = 0; seg < segments; seg++)
    for (int beats = 1; beats <= 256 / beat_bytes; beats++)
      for (int start = 0; start < 256 / beat_bytes; start++) begin
        longint addr;
        addr = (longint'($urandom_range(1023)) << 12) + longint'(start * beat_bytes);
        void'(py($sformatf("latency_label seg%0d+%0d", seg, start * beat_bytes)));
        void'(py($sformatf("set cpl_tail %0d", beats * beat_bytes)));
        rx_latency_limit(beats == 1);
        u_dma.read($urandom_range(15), 2, addr, beats);
        wait_cycles(120);
        if (seg != 0) rx_filler();
        rx_cpl();
        wait_idle(4000);
      end
  cpl_pump = 1;
  rx_latency_limit(1);
  void'(py("set cpl_tail 0"));
  void'(py("set release_all 0"));
  $display("receive release by kind, payload size and start: %s", py("latency_table"));
endtask

// ----------------------------------------------------------------------------
// Completions split on and off the 64-byte read completion boundary
// ----------------------------------------------------------------------------
// One read per round is split at the cuts given, with reads of the PF in clear
// and of VFs 2 and 3 on the stream in flight beside it. A completion that
// leaves bytes to follow and ends off a 64-byte boundary fails its read, and
// the host still sends the rest, which is dropped without a log and retires
// the tag.
task automatic split_round(input int func, input int nbytes, input string cuts);
  longint base;
  void'(py("cpl_cuts"));
  cpl_pump = 0;
  dma_read(0, $urandom_range(1, 4), 1);
  dma_read(3, $urandom_range(1, 4), 2);
  dma_read(func == 0 ? 2 : 0, $urandom_range(1, 4), 3);
  wait_cycles(300);

  // one MRd for the whole read, so the cuts fall where they are meant to
  void'(py({"cpl_cuts ", cuts}));
  base = dma_address(8) & ~longint'(511);
  u_dma.read(4, func, base, nbytes / (DATA_W / 8));
  wait_cycles(300);
  void'(py("cpl_cuts"));
  cpl_pump = 1;
  wait_idle(4000);
  aer_check(func);
endtask

task automatic test_cpl_split();
  string legal[8] = '{"64", "256", "64 128 192", "192", "64", "256", "64 320", "128 256 384"};
  int legal_bytes[8] = '{64, 256, 256, 256, 256, 512, 512, 512};
  string broken[10] = '{"4", "60", "100", "132", "196", "252", "64 100", "256 260",
                        "64 128 160", "32"};
  int broken_bytes[10] = '{64, 64, 256, 256, 256, 256, 256, 512, 512, 64};
  string field[$];
  string waited;
  int seen;
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  bring_up(3, 1);
  void'(py("set latency_check 0"));

  // split on the boundary: every byte arrives
  foreach (legal[i]) split_round(i % 2 ? 2 : 0, legal_bytes[i], legal[i]);

  // split off the boundary: SLVERR with zero data, one unexpected completion
  foreach (broken[i]) split_round(i % 2 ? 2 : 0, broken_bytes[i], broken[i]);
  words(py("tags_failed"), field);
  check(field[0].atoi() == $size(broken),
        $sformatf("%0d of %0d failed reads retired their tags", field[0].atoi(),
                  $size(broken)));
  waited = py("idle");
  check(waited == "idle", $sformatf("model still waits for %s", waited));

  // Every tag is free again, so TAG_N reads held without completions take
  // every tag, the failed reads' tags among them.
  aer_check(3);
  cpl_pump = 0;
  void'(py("tags_seen clear"));
  for (int n = 0; n < `SPK_TAG_N; n++) dma_read(n % 3 == 0 ? 0 : 2 + n % 2, 1);
  wait_cycles(2000);
  seen = py("tags_seen").atoi();
  check(seen == `SPK_TAG_N, $sformatf("%0d of %0d tags in use with every tag wanted", seen,
                                      `SPK_TAG_N));
  words(py("tags_failed"), field);
  check(field[2].atoi() == field[1].atoi(),
        $sformatf("%0d of %0d tags of failed reads used again", field[2].atoi(),
                  field[1].atoi()));
  cpl_pump = 1;
  wait_idle(40000);
  check_stream_status(1);
  check_if_status(2);
  check_if_status(3);
endtask

// ----------------------------------------------------------------------------
// Completion statuses, messages and the unsupported request types
// ----------------------------------------------------------------------------
// The PF and VF 1 are clear and VF 2 runs on stream 1. Each step is checked
// in the AER registers of the function that must log it.
task automatic rx_status_read(input int func, input string how, input int beats = 0);
  cpl_pump = 0;
  dma_read(func, beats != 0 ? beats : $urandom_range(1, 4));
  wait_cycles(300);
  rx_cpl($sformatf("func=%0d %s", func, how));
  cpl_pump = 1;
  aer_check(func);
endtask

task automatic rx_kinds_setup();
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  void'(py("set latency_check 0"));
  void'(py("set rcb 64"));
endtask

// Completion statuses, poisoned data, messages in the clear, I/O requests
task automatic test_rx_status();
  rx_kinds_setup();

  // completions without data: UR on the stream, CRS, CA and reserved statuses
  rx_status_read(2, "status=1");
  rx_status_read(2, "status=2");
  rx_status_read(0, "status=2");
  rx_status_read(0, "status=3");
  rx_status_read(2, "status=5");
  rx_status_read(1, "status=4");

  // poisoned data of a one-completion read, in clear and on the stream
  rx_status_read(0, "poison", 1);
  rx_status_read(2, "poison", 1);
  rx_status_read(1, "poison", 1);

  // messages: vendor-defined type 1 is dropped silently, others log UR
  host("other vendor1 0 c");
  aer_check(0);
  host("other msg 0 c");
  aer_check(0);
  host("other msg 1 c code=0x20");
  aer_check(0);

  // I/O requests, which hit no BAR, each answered with UR by the PF
  host("other io_rd 0 c");
  aer_check(0);
  host("other io_wr 0 c");
  aer_check(0);
  check_if_status(2);
  check_stream_status(1);
endtask

// Locked and atomic TLPs, a message on a stream and the rest of a poisoned read
task automatic test_rx_kinds();
  string atomics[3] = '{"fetch_add", "swap", "cas"};
  rx_kinds_setup();

  // atomic requests, answered with UR by the function whose BAR they hit
  foreach (atomics[i]) begin
    host($sformatf("other %s %0d c", atomics[i], i % 2));
    aer_check(i % 2);
  end

  // CplLk, logged in the function its requester ID names, and no credit taken
  host("other cpllk 1 c");
  aer_check(1);
  host("other cpllk 2 c tag=0x55");
  aer_check(2);

  // MRdLk answered with UR as a Cpl
  host("other mrdlk 0 c");
  aer_check(0);
  host("other mrdlk 1 c");
  aer_check(1);

  // a message on a stream passes its checks and logs UR in the PF
  host("other msg 2 1 code=0x20");
  aer_check(0);
  host("other vendor1 2 1");
  aer_check(0);

  // the completions after a poisoned one are dropped without a log
  rx_status_read(0, "poison", 4);
  rx_status_read(2, "poison", 4);
  check_if_status(2);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Mixed receive traffic at full rate, two starts per beat
// ----------------------------------------------------------------------------
// The host queue is filled in bursts, so the link offers a beat in every cycle
// that the credits allow. Completions of reads of the PF and VF 1 (clear) and
// of VF 2 (stream 1) are interleaved with posted writes and reads of 4 to 256
// bytes. A clear write of at most 20 bytes or a completion without data fits in
// segment 0, so the next TLP can start in segment 1 of the same beat.
task automatic rx_mixed_item(input int func);
  string prot;
  int nbytes;
  prot = func == 2 ? "o" : "c";
  nbytes = $urandom_range(3) == 0 ? 4 * $urandom_range(1, 5) : 4 * $urandom_range(1, 64);
  case ($urandom_range(5))
    0, 1: rx_cpl();
    2: host($sformatf("mem_wr %0d %0d %0d c", func == 2 ? 0 : func,
                      mmio_offset(func == 2 ? 0 : func, 20), 4 * $urandom_range(1, 5)));
    3: host($sformatf("mem_wr %0d %0d %0d %s", func, mmio_offset(func, nbytes), nbytes, prot));
    4: host($sformatf("mem_rd %0d %0d %0d %s", func, mmio_offset(func, nbytes), nbytes, prot));
    default: rx_cpl($sformatf("func=%0d status=1", func == 2 ? 0 : func));
  endcase
endtask

task automatic test_rx_mixed(input int rounds);
  longint offered, refused, other, two_ends, pairs, waits;
  enumerate(6);
  for (int f = 0; f < 3; f++) set_mps(f, 1);
  wait_idle();
  stream_up(1);
  bring_up(2, 1);
  void'(py("set latency_check 0"));
  u_mmio.latency_max = 2;
  offered = rx_offered;
  refused = rx_refused;
  other = rx_refused_other;
  two_ends = rx_two_ends;
  pairs = rx_cpl_pairs;
  waits = rx_cpl_pair_waits;

  for (int round = 0; round < rounds; round++) begin
    // reads outstanding, their completions held by the host
    cpl_pump = 0;
    for (int n = 0; n < 12; n++) dma_read(n % 3, $urandom_range(1, 4));
    wait_cycles(400);

    // one burst of everything
    for (int n = 0; n < 60; n++) rx_mixed_item(n % 3);
    cpl_pump = 1;
    wait_idle(40000);
  end

  offered = rx_offered - offered;
  refused = rx_refused - refused;
  other = rx_refused_other - other;
  two_ends = rx_two_ends - two_ends;
  pairs = rx_cpl_pairs - pairs;
  waits = rx_cpl_pair_waits - waits;
  $display("receive beats offered %0d, refused %0d, beats with two ends %0d", offered, refused,
           two_ends);
  $display("beats with two completion starts %0d, %0d of them took a second cycle", pairs,
           waits);
  $display("two starts p/np/cpl first x second: %p", rx_pairs);
  check(other == 0, $sformatf("%0d of %0d receive beats refused within the credits, other than a second cycle of two completion starts",
                              other, offered));
  check(pairs != 0, "no beat with two completion starts was sent");
  check(rx_pairs[0][2] != 0 && rx_pairs[2][0] != 0 && rx_pairs[2][1] != 0
        && rx_pairs[2][2] != 0, $sformatf("a pair with a completion was never sent: %p",
                                          rx_pairs));
  check_if_status(2);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Non-posted drain against a slow MMIO target
// ----------------------------------------------------------------------------
// MMIO reads of every length, then a long mix of short reads and configuration
// writes, which take a non-posted data credit each. At the end every
// non-posted credit must be back with the controller.
localparam int NPH_CREDITS = 16;

longint np_reads = 0;
longint np_writes = 0;
longint np_most_headers = 0;
longint np_most_data = 0;

function automatic longint np_held_headers();
  return u_link.rx_used_nph - u_link.rx_ret_nph;
endfunction

function automatic longint np_held_data();
  return u_link.rx_used_npd - u_link.rx_ret_npd;
endfunction

// Cycles of the sweep (phase 1) and of the mixed run (phase 2), and those in
// which every non-posted header or every non-posted data credit is held
int np_phase = 0;
longint np_cycles[3];
longint np_exhausted_cycles[3];

always @(posedge clk) begin
  if (np_held_headers() > np_most_headers) np_most_headers = np_held_headers();
  if (np_held_data() > np_most_data) np_most_data = np_held_data();
  if (np_phase != 0) begin
    np_cycles[np_phase]++;
    if (np_held_headers() == NPH_CREDITS || np_held_data() == NPD_CREDITS)
      np_exhausted_cycles[np_phase]++;
  end
end

function automatic void np_report(input string name, input int phase);
  $display("%s done at cycle %0d, non-posted credits exhausted in %0d of its %0d cycles (%0.1f%%)",
           name, cycle, np_exhausted_cycles[phase], np_cycles[phase],
           100.0 * real'(np_exhausted_cycles[phase]) / real'(np_cycles[phase]));
endfunction

// Read of dws DWs, trimmed by its byte enables at either end. The PF and VF 1
// read in clear and VF 2 on its stream.
task automatic np_read(input int func, input int dws, input int shift = 0, input int trim = 0,
                       input string extra = "");
  int offset;
  offset = mmio_offset(func, 4 * dws);
  host($sformatf("mem_rd %0d %0d %0d %s %s", func, offset + shift, 4 * dws - shift - trim,
                 func == 2 ? "o" : "c", extra));
  np_reads++;
endtask

task automatic np_cfg_write(input int func);
  host($sformatf("cfg_wr %0d 0x04 3 %0d", func, func == 0 ? 6 : 4));
  np_writes++;
endtask

// Diagnosis only: one latency range of the slow target for the whole run
task automatic np_latency_override();
  if ($value$plusargs("np_latency_min=%d", u_mmio.latency_min)
      | $value$plusargs("np_latency_max=%d", u_mmio.latency_max))
    $display("MMIO target latency %0d to %0d cycles, for diagnosis", u_mmio.latency_min,
             u_mmio.latency_max);
endtask

task automatic test_np_drain(input int items);
  longint headers_back, data_back;
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  void'(py("set latency_check 0"));
  u_mmio.ready_pct = 40;
  np_most_headers = 0;
  np_most_data = 0;

  // Every length from 1 to 1024 DW, at most four reads held at once, so that
  // no head waits for credits behind 4 KiB reads. The sweep holds at most four
  // header credits whatever the latency, so its target answers in 10 to 60
  // cycles, and only the mixed run waits out the slower range.
  u_mmio.latency_min = 10;
  u_mmio.latency_max = 60;
  np_latency_override();
  np_phase = 1;
  for (int dws = 1; dws <= 1024; dws++) begin
    int shift, trim;
    shift = $urandom_range(3);
    trim = $urandom_range(3);
    if (dws == 1 && shift + trim > 3) trim = 3 - shift;
    while (np_held_headers() + u_link.queue.size() >= 4) @(posedge clk);
    np_read(dws % 3, dws, shift, trim);
  end
  np_read(0, 1, 0, 0, "fbe=0");
  np_read(2, 1, 0, 0, "fbe=0");
  np_report("length sweep", 1);

  // One read in eight, the rest configuration writes of the PF and VF 1. The
  // slow reads hold the non-posted queue while the writes fill it.
  u_mmio.latency_min = 40;
  u_mmio.latency_max = 240;
  np_latency_override();
  np_phase = 2;
  for (int n = 0; n < items; n++) begin
    while (u_link.queue.size() >= 8) @(posedge clk);
    if (n % 8 == 0) np_read(n % 3, $urandom_range(3) == 0 ? $urandom_range(1, 64)
                                                          : $urandom_range(1, 4),
                            $urandom_range(1), $urandom_range(1));
    else np_cfg_write(n % 2);
  end
  wait_idle(100000);
  np_phase = 0;
  np_report("mixed run", 2);

  wait_cycles(64);
  headers_back = NPH_CREDITS - np_held_headers();
  data_back = NPD_CREDITS - np_held_data();
  $display("non-posted TLPs %0d: %0d MMIO reads, %0d configuration writes", np_reads + np_writes,
           np_reads, np_writes);
  $display("most held: %0d of %0d header and %0d of %0d data credits", np_most_headers,
           NPH_CREDITS, np_most_data, NPD_CREDITS);
  check(headers_back == NPH_CREDITS && data_back == NPD_CREDITS,
        $sformatf("after the drain %0d of %0d non-posted header and %0d of %0d data credits back",
                  headers_back, NPH_CREDITS, data_back, NPD_CREDITS));
  for (int f = 0; f < 3; f++) check_if_status(f);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit is_rx_test(input string name);
  case (name)
    "top-rx-latency", "top-rx-latency-small", "top-cpl-split", "top-rx-status", "top-rx-kinds",
        "top-rx-mixed", "top-np-drain", "top-np-drain-small":
    return 1;
    default: return 0;
  endcase
endfunction

task automatic run_test_rx(input string name);
  case (name)
    "top-rx-latency", "top-rx-latency-small": test_rx_latency();
    "top-cpl-split": test_cpl_split();
    "top-rx-status": test_rx_status();
    "top-rx-kinds": test_rx_kinds();
    "top-rx-mixed": test_rx_mixed(40);
    "top-np-drain", "top-np-drain-small": test_np_drain(19200);
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
