// ============================================================================
// spk_tb_tests_fence.svh : fences, stream failures and resets under traffic
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// The model times the fence of a command from the end of the command
task automatic fw_cmd_fence(input int op, input int func, input int stream = 0);
  fw_cmd(op, func, stream);
  void'(py("cmd_end"));
endtask

// Discard TLPs and CA completions of a function seen at m_tx
task automatic tx_counts(input int func, output int discards, output int aborts);
  string field[$];
  words(py($sformatf("tx_counts %0d", func)), field);
  discards = field[0].atoi();
  aborts = field[1].atoi();
endtask

task automatic fence_traffic(input int func, input int count);
  for (int n = 0; n < count; n++) begin
    dma_write(func, $urandom_range(2, 4));
    dma_read(func, $urandom_range(1, 4));
    if (n % 2 == 0) mmio_read(func, 4 * $urandom_range(1, 16), "o");
    else mmio_write(func, 4 * $urandom_range(1, 16), "o");
  end
endtask

task automatic read_if_status(input int func, output logic [31:0] value);
  apb_read(REG_IF_STATUS + 16'(4 * func), value);
endtask

task automatic check_cmd_busy(input string what);
  logic [31:0] value;
  apb_read(REG_CMD_STATUS, value);
  check(value[0], $sformatf("%s: the command ended early", what));
endtask

// Completions of a function that the host held back
// Diagnosis only: state of the function and of every partner
task automatic fence_probe(input int func, input string when);
  logic [31:0] value;
  read_if_status(func, value);
  $display("%0d %s: IF_STATUS[%0d] %08x scrub_req %b ack %b, busy link %b dma %b mmio %b, model %s",
           cycle, when, func, value, scrub_req[func], scrub_ack[func], u_link.busy(),
           u_dma.busy(), u_mmio.busy(), py("idle"));
endtask

task automatic send_stale();
  string answer;
  do begin
    answer = py("cpl_stale");
    if (answer != "none" && answer != "error") u_link.push(answer);
  end while (answer != "none" && answer != "error");
endtask

task automatic wait_pf_reset();
  logic [31:0] value;
  for (int polls = 0; polls < 2000; polls++) begin
    read_if_status(0, value);
    if (!value[3]) break;
  end
  check(!value[3], "PF reset never finished");
  void'(py("flr_done 0"));
endtask

// ----------------------------------------------------------------------------
// ERROR, Initiate FLR or STOP on a running function with traffic queued
// ----------------------------------------------------------------------------
// Function 3 shares the stream and keeps running. The host holds back the
// completions of function 2 once the event has fired, so its read tags stay
// outstanding or orphaned, and the scrub is held, so that the command that
// ends the fence must wait for both.
task automatic test_fence_event(input string event_name);
  int target, other, stale, discards, aborts, marks;
  logic [31:0] value;
  bit stop, no_reads, no_mmio;
  // Diagnosis only: leave the reads or the MMIO requests of the function out
  no_reads = $test$plusargs("fence_no_reads");
  no_mmio = $test$plusargs("fence_no_mmio");
  target = 2;
  other = 3;
  stop = event_name == "stop";
  enumerate(6);
  stream_up(1);
  bring_up(target, 1);
  bring_up(other, 1);
  void'(py("set latency_check 0"));
  u_mmio.latency_min = 40;
  u_mmio.latency_max = 120;
  u_link.tx_ready_pct = 50;

  // reads outstanding and every queue of both functions filled
  scrub_hold[target] = 1;
  cpl_pump = 0;
  for (int n = 0; n < 8; n++) begin
    dma_write(target, $urandom_range(2, 4));
    if (!no_reads) dma_read(target, $urandom_range(1, 4));
    if (!no_mmio && n % 2 == 0) mmio_read(target, 4 * $urandom_range(1, 16), "o");
    if (!no_mmio && n % 2 == 1) mmio_write(target, 4 * $urandom_range(1, 16), "o");
  end
  fence_traffic(other, 8);
  wait_cycles(300);

  // fresh requests, so that some hold their counters when the fence rises
  for (int n = 0; n < 6; n++) begin
    dma_write(target, 4);
    dma_write(other, 4);
    if (!no_reads) dma_read(target, 2);
  end
  if (!no_mmio) for (int n = 0; n < 3; n++) mmio_read(target, 16, "o");
  wait_cycles(40);

  // The model takes the event when it is issued and each DMA request when its
  // address is offered, so no address may be offered in between.
  while (u_dma.write_queue.size() != 0 || u_dma.read_queue.size() != 0 || s_dma_awvalid
         || s_dma_arvalid)
    @(posedge clk);

  // event
  marks = u_dut.u_top_chk.fence_marks;
  case (event_name)
    "error": fw_cmd_fence(OP_FAIL, target);
    "flr": host($sformatf("cfg_wr %0d 0x48 3 43280", target));
    default: begin
      fw_cmd_issue(OP_STOP, target);
      void'(py($sformatf("set waiting %0d", 'h100 | target)));
    end
  endcase
  wait_cycles(40);
  stale = py($sformatf("cpl_stash %0d", target)).atoi();
  cpl_pump = 1;
  $display("%s: %0d completions of function %0d held back", event_name, stale, target);

  // new DMA of the function is refused while the fence is up
  dma_write(target, 1, 5);
  dma_read(target, 1, 6);
  wait_cycles(2500);
  if (event_name == "flr")
    check(u_dut.u_top_chk.fence_marks == marks + 1,
          $sformatf("Initiate FLR armed the fence check %0d times",
                    u_dut.u_top_chk.fence_marks - marks));

  // the command that lowers the fence waits for the tags and the scrub
  if (!stop) fw_cmd_issue(OP_UNLOCK, target);
  wait_cycles(300);
  read_if_status(target, value);
  if (stale != 0) begin
    check_cmd_busy($sformatf("%s with %0d read tags held", stop ? "STOP" : "UNLOCK", stale));
    check(value[1:0] == (stop ? 2 : 3) && value[3],
          $sformatf("IF_STATUS[%0d] is %08x with read tags held", target, value));
  end
  fence_probe(target, "tags held");
  send_stale();
  wait_cycles(600);
  fence_probe(target, "completions sent");
  read_if_status(target, value);
  check_cmd_busy($sformatf("%s with the scrub held", stop ? "STOP" : "UNLOCK"));
  check(scrub_req[target] && value[12] && value[3],
        $sformatf("scrub_req[%0d] %b and IF_STATUS %08x with the fence up and nothing in flight",
                  target, scrub_req[target], value));
  check(value[1:0] == (stop ? 2 : 3),
        $sformatf("IF_STATUS[%0d] is %08x before the scrub has finished", target, value));
  scrub_hold[target] = 0;
  fw_cmd_wait();
  if (stop) void'(py($sformatf("set waiting %0d", target)));
  wait_idle(40000);
  check_if_status(target);
  check_if_status(other);
  check_stream_status(1);

  // completions still left, MMIO read data after the fence became CA
  tx_counts(target, discards, aborts);
  $display("%s: function %0d sent %0d discard TLPs and %0d CA completions", event_name,
           target, discards, aborts);
  if (!no_mmio)
    check(aborts >= 1, $sformatf("%s: no MMIO read of function %0d ended in a CA completion",
                                 event_name, target));
  if (stop)
    check(discards == 0, $sformatf("STOP: %0d discard TLPs, the queue must drain", discards));

  // the function runs again on its stream
  bring_up(target, 1);
  fence_traffic(target, 4);
  fence_traffic(other, 4);
  wait_idle(40000);
  check_if_status(target);
  check_if_status(other);
endtask

// ----------------------------------------------------------------------------
// Initiate FLR written to a function in ERROR
// ----------------------------------------------------------------------------
task automatic test_fence_flr_error();
  int target, other;
  target = 2;
  other = 3;
  enumerate(6);
  stream_up(1);

  // registers away from their reset values before the lock
  set_mps(target, 1);
  host($sformatf("cfg_wr %0d 0x48 1 %0d", target, 32'h28));
  host($sformatf("cfg_wr %0d 0x80 12 %0d", target, 32'h8000_0000));
  wait_idle();
  bring_up(target, 1);
  bring_up(other, 1);
  void'(py("set latency_check 0"));
  fence_traffic(target, 6);
  fence_traffic(other, 6);
  wait_cycles(100);
  fw_cmd_fence(OP_FAIL, target);
  wait_cycles(100);

  // registers reset, ERROR, the fence and the binding kept
  host($sformatf("cfg_wr %0d 0x48 3 43280", target));
  host($sformatf("cfg_rd %0d 0x04", target));
  host($sformatf("cfg_rd %0d 0x48", target));
  host($sformatf("cfg_rd %0d 0x80", target));
  wait_idle(40000);
  check_if_status(target);
  check_if_status(other);
  dma_write(target, 1);
  mmio_write(target, 8, "o");
  wait_idle();
  fw_cmd(OP_UNLOCK, target);
  check_if_status(target);

  // Bus Master Enable was reset, so DMA is refused until it is set again
  dma_read(target, 1);
  wait_idle();
  host($sformatf("cfg_wr %0d 0x04 3 4", target));
  wait_idle();
  bring_up(target, 1);
  fence_traffic(target, 4);
  fence_traffic(other, 4);
  wait_idle(40000);
  check_if_status(target);
  check_if_status(other);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// PF FLR, VF Enable clear and link_reset with locked VFs running
// ----------------------------------------------------------------------------
task automatic test_fence_pf_reset(input bit with_pf_flr);
  int marks;
  enumerate(6);
  stream_up(1);
  stream_up(2);
  void'(py("set latency_check 0"));

  if (with_pf_flr) begin
    // PF FLR: VFs 2 and 3 in RUN, 4 in CONFIG_LOCKED, 5 assigned only
    bring_up(2, 1);
    bring_up(3, 1);
    fw_cmd(OP_BIND, 4, 2);
    fw_cmd(OP_LOCK, 4);
    fw_cmd(OP_BIND, 5, 2);
    fence_traffic(2, 6);
    fence_traffic(3, 6);
    dma_write(0, 2);
    wait_cycles(80);

    // The PF scrub is held so that the reset cannot take effect before the
    // VFs are checked.
    scrub_hold[0] = 1;
    marks = u_dut.u_top_chk.fence_marks;
    host("cfg_wr 0 0x48 3 43280");
    wait_idle(40000);
    check(u_dut.u_top_chk.fence_marks == marks + 3,
          $sformatf("PF FLR armed the fence check of %0d VFs, expected 3",
                    u_dut.u_top_chk.fence_marks - marks));
    for (int f = 2; f <= 5; f++) check_if_status(f);
    scrub_hold[0] = 0;
    wait_pf_reset();
    for (int f = 0; f <= 5; f++) check_if_status(f);
    fw_cmd(OP_LOCK, 5);
    for (int f = 2; f <= 4; f++) fw_cmd(OP_UNLOCK, f);
    for (int f = 2; f <= 5; f++) check_if_status(f);
    enumerate(6);
  end

  // VF Enable clear with VFs locked has no effect and sends them to ERROR
  bring_up(2, 1);
  bring_up(3, 2);
  fence_traffic(2, 6);
  fence_traffic(3, 6);
  wait_cycles(80);
  marks = u_dut.u_top_chk.fence_marks;
  host("cfg_wr 0 0x148 3 8");
  host("cfg_rd 0 0x148");
  wait_idle(40000);
  check(u_dut.u_top_chk.fence_marks == marks + 2,
        $sformatf("VF Enable clear armed the fence check of %0d VFs, expected 2",
                  u_dut.u_top_chk.fence_marks - marks));
  check_if_status(2);
  check_if_status(3);
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);

  // with no VF locked it takes effect and ends the assignment of VF 2
  fw_cmd(OP_BIND, 2, 1);
  host("cfg_wr 0 0x148 3 8");
  wait_idle();
  wait_cycles(200);
  check_if_status(2);
  fw_cmd(OP_LOCK, 2);
  enumerate(6);

  // link_reset: VFs in RUN to ERROR, every binding and stream ended
  bring_up(2, 1);
  bring_up(3, 2);
  fw_cmd(OP_BIND, 4, 1);
  fence_traffic(2, 6);
  fence_traffic(3, 6);
  wait_cycles(120);
  link_reset <= 1;
  void'(py("link_reset"));
  wait_cycles(6);
  link_reset <= 0;
  wait_idle(60000);
  for (int f = 2; f <= 4; f++) check_if_status(f);
  check_stream_status(1);
  check_stream_status(2);
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);
  check_if_status(2);
  check_if_status(3);
endtask

// ----------------------------------------------------------------------------
// Tag failure of a posted write and of a completion, traffic alongside
// ----------------------------------------------------------------------------
task automatic test_fence_tag_fail();
  int writes_before;
  enumerate(6);
  stream_up(1);
  stream_up(2);
  bring_up(2, 1);
  bring_up(3, 1);
  bring_up(4, 2);
  bring_up(5, 2);
  void'(py("set latency_check 0"));

  // Posted write on stream 1. No byte of it reaches AXI. Stream 2 runs on.
  fence_traffic(2, 4);
  fence_traffic(3, 6);
  fence_traffic(4, 6);
  wait_cycles(400);
  writes_before = mmio_aw_count[2];
  host($sformatf("mem_wr 2 %0d 64 o bad_tag", mmio_offset(2, 64)));
  wait_idle(40000);
  check(mmio_aw_count[2] == writes_before,
        "a write of function 2 reached AXI after the tag failure");
  check_stream_status(1);
  check_stream_status(2);
  for (int f = 2; f <= 5; f++) check_if_status(f);

  // Completion on stream 2. Its read ends with SLVERR and zero data.
  void'(py("set rcb 64"));
  cpl_pump = 0;
  dma_read(4, 256 / (DATA_W / 8), 9);
  fence_traffic(4, 4);
  fence_traffic(5, 4);
  wait_cycles(400);
  host("cpl_take func=4");
  host("cpl_take func=4 bad_tag");
  wait_cycles(100);
  cpl_pump = 1;
  wait_idle(40000);
  check_stream_status(1);
  check_stream_status(2);
  for (int f = 2; f <= 5; f++) check_if_status(f);
  void'(py("set rcb 0"));
endtask

// ----------------------------------------------------------------------------
// STREAM_OFF with completions of its functions in ERROR still queued
// ----------------------------------------------------------------------------
task automatic test_fence_teardown();
  int discards, aborts;
  enumerate(6);
  stream_up(1);
  void'(py("set latency_check 0"));

  // MMIO read data returns after the teardown
  bring_up(2, 1);
  bring_up(3, 1);
  u_mmio.latency_min = 300;
  u_mmio.latency_max = 400;
  for (int n = 0; n < 3; n++) begin
    mmio_read(2, 16, "o");
    mmio_read(3, 16, "o");
    dma_write(2, 2);
    dma_write(3, 2);
  end
  wait_cycles(60);
  fw_cmd_fence(OP_FAIL, 2);
  fw_cmd_fence(OP_FAIL, 3);
  fw_cmd(OP_STREAM_OFF, 0, 1);
  wait_idle(40000);
  check_if_status(2);
  check_if_status(3);
  check_stream_status(1);
  for (int f = 2; f <= 3; f++) begin
    tx_counts(f, discards, aborts);
    check(aborts == 3, $sformatf("function %0d: %0d of 3 MMIO reads ended in a CA completion", f,
                                 aborts));
  end
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);

  // completions held in the transmit queue by the controller at the teardown
  stream_up(1);
  bring_up(2, 1);
  bring_up(3, 1);
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 4;
  for (int n = 0; n < 4; n++) begin
    mmio_read(2, 64, "o");
    mmio_read(3, 64, "o");
  end
  wait_cycles(40);
  u_link.tx_ready_pct = 0;
  wait_cycles(200);
  fw_cmd_fence(OP_FAIL, 2);
  fw_cmd_fence(OP_FAIL, 3);
  fw_cmd(OP_STREAM_OFF, 0, 1);
  u_link.tx_ready_pct = 100;
  wait_idle(40000);
  check_if_status(2);
  check_if_status(3);
  check_stream_status(1);
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);
  check_if_status(2);
endtask

// ----------------------------------------------------------------------------
// link_reset in the middle of AXI bursts on both ports
// ----------------------------------------------------------------------------
// Each round waits for a different pair of open bursts before the reset. The
// DMA requests are pushed half a cycle before the reset ends, so that the
// partner offers them in the first cycle after it, with the APB read.
task automatic test_link_reset_axi();
  string wanted[3] = '{"DMA write and MMIO write", "DMA read and MMIO read",
                       "DMA write, DMA read and an MMIO burst"};
  logic [31:0] value;
  logic error;
  bit open;
  int waited;
  enumerate(6);
  stream_up(1);
  void'(py("set latency_check 0"));

  for (int round = 0; round < 3; round++) begin
    bring_up(2, 1);
    u_dma.w_gap_pct = 60;
    u_dma.r_ready_pct = 40;
    u_mmio.ready_pct = 30;
    u_mmio.latency_min = 2;
    u_mmio.latency_max = 12;
    for (int n = 0; n < 12; n++) begin
      int f;
      f = n % 2 ? 2 : 0;
      dma_write(f, 16);
      dma_read(f, 16);
      mmio_write(f, 64, f == 2 ? "o" : "c");
      mmio_read(f, 64, f == 2 ? "o" : "c");
      if (round == 1) mmio_read(0, 64);
    end

    // bursts open
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      case (round)
        0: open = dma_w_open && mmio_w_open;
        1: open = dma_r_open && mmio_r_open;
        default: open = dma_w_open && dma_r_open && (mmio_w_open || mmio_r_open);
      endcase
    end while (!open && waited < 6000);
    check(open, $sformatf("link_reset %0d: no cycle with a %s open", round, wanted[round]));
    link_reset <= 1;
    void'(py("link_reset"));
    wait_cycles(5);

    // accesses in the first cycle after the reset
    @(negedge clk);
    u_dma.read(1, 0, dma_address(1), 1);
    u_dma.write(2, 2, dma_address(1), 1);
    @(posedge clk);
    link_reset <= 0;
    host("cfg_rd 0 0");
    u_apb.transfer(0, REG_IRQ_STATUS, 0, value, error, 1);
    check(first_after_link_reset == 3'b111,
          $sformatf("link_reset %0d: APB, AW and AR offered in the first cycle after it: %03b",
                    round, first_after_link_reset));
    check(value[7] && !error, $sformatf("IRQ_STATUS %08x after link_reset %0d", value, round));
    u_dma.w_gap_pct = 0;
    u_dma.r_ready_pct = 100;
    u_mmio.ready_pct = 100;
    wait_idle(60000);
    check_if_status(2);
    check_stream_status(1);
    fw_cmd(OP_UNLOCK, 2);
    apb_write(REG_IRQ_STATUS, 32'h80);
    enumerate(6);
    stream_up(1);
  end

  // traffic again, clear and on the stream
  bring_up(2, 1);
  for (int n = 0; n < 16; n++) begin
    dma_write(n % 2 ? 2 : 0, $urandom_range(1, 8));
    dma_read(n % 2 ? 2 : 0, $urandom_range(1, 8));
    mmio_write(n % 2 ? 2 : 0, 4 * $urandom_range(1, 16), n % 2 ? "o" : "c");
    mmio_read(n % 2 ? 2 : 0, 4 * $urandom_range(1, 16), n % 2 ? "o" : "c");
  end
  wait_idle(60000);
  check_if_status(2);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// link_reset with a stream TLP inside the receive path
// ----------------------------------------------------------------------------
// One stream TLP at a time on an idle path: a posted write of 4 or 256 bytes,
// or the single completion of a DMA read of one beat or of 256 bytes. The
// block first sees link_reset a given number of edges after the edge that
// takes the TLP's first beat, and that offset steps one cycle at a time from
// the next edge to past the latest release that section 12.1 allows (24
// cycles after the last beat), so the reset meets the TLP at every depth:
// first beat just taken, mid message, all data in with the tag pending, the
// verdict pending, and released. link_reset lasts one cycle at odd offsets
// and five at even ones. The outcome of the cut TLP is free (it
// reaches AXI or not), except that a write not yet offered on AW when the
// reset is seen never starts (section 11.2).
//
// After each reset the functions leave ERROR, the host enumerates again and
// firmware loads new keys for every stream, turns every stream on and binds
// VF s+1 to stream s. The host then sends a TLP like the cut one on its
// stream, and then posted writes and completions of both sizes on every
// stream. Every one must verify and reach AXI as the model has it, with no
// stream failure and no function in ERROR.
localparam int LRG_KINDS = 4;

bit lrg_armed = 0;
int lrg_func = -1;
longint lrg_first = -1;
longint lrg_last = -1;
longint lrg_fire = -1;
bit lrg_cut = 0;
longint lrg_aw = -1;
longint lrg_r_ok = -1;
longint lrg_slverr = 0;

// Edges are given by the value of cycle that an edge samples
always @(posedge clk) begin
  if (s_dma_rvalid && s_dma_rready && s_dma_rresp != 0) lrg_slverr++;
  if (lrg_armed) begin
    if (lrg_first < 0 && s_rx_valid && s_rx_ready && |s_rx_sop) lrg_first = cycle;
    // the last beat of the cut TLP, never one of a TLP after the reset
    if (link_reset) lrg_cut = 1;
    if (lrg_first >= 0 && lrg_last < 0 && !lrg_cut && s_rx_valid && s_rx_ready && |s_rx_eop)
      lrg_last = cycle;
    if (lrg_aw < 0 && m_mmio_awvalid && int'(m_mmio_awuser) == lrg_func) lrg_aw = cycle;
    if (lrg_r_ok < 0 && s_dma_rvalid && s_dma_rready && s_dma_rresp == 0) lrg_r_ok = cycle;
  end
end

function automatic int lrg_bytes(input int kind);
  case (kind)
    0: return 4;
    2: return DATA_W / 8;
    default: return 256;
  endcase
endfunction

function automatic string lrg_name(input int kind);
  return $sformatf("%s of %0d bytes", kind < 2 ? "posted write" : "completion", lrg_bytes(kind));
endfunction

function automatic void lrg_arm(input int func);
  lrg_func = func;
  lrg_first = -1;
  lrg_last = -1;
  lrg_fire = -1;
  lrg_cut = 0;
  lrg_aw = -1;
  lrg_r_ok = -1;
  lrg_armed = 1;
endfunction

// For a completion, the DMA read whose MRd the host answers: one MRd, answered
// by a single completion that the host holds until it is sent
task automatic lrg_prepare(input int kind, input int func);
  int nbytes, polls;
  if (kind < 2) return;
  nbytes = lrg_bytes(kind);
  cpl_pump = 0;
  void'(py($sformatf("set cpl_tail %0d", nbytes)));
  u_dma.read($urandom_range(15), func,
             (longint'($urandom_range(1023)) << 12) + longint'($urandom_range(15)) * 256,
             nbytes / (DATA_W / 8));
  polls = 0;
  while (py("cpl_count") == "0" && polls < 200) begin
    wait_cycles(10);
    polls++;
  end
  check(polls < 200, $sformatf("the MRd of function %0d never left", func));
  void'(py("set cpl_tail 0"));
endtask

task automatic lrg_push(input int kind, input int func);
  int nbytes;
  nbytes = lrg_bytes(kind);
  if (kind < 2) host($sformatf("mem_wr %0d %0d %0d o", func, mmio_offset(func, nbytes), nbytes));
  else rx_cpl($sformatf("func=%0d", func));
endtask

// Host enumeration, new keys on every stream, VF s+1 bound to stream s in RUN
task automatic lrg_setup();
  enumerate(STREAM_N);
  for (int f = 1; f <= STREAM_N; f++) set_mps(f, 1);
  wait_idle();
  for (int s = 0; s < STREAM_N; s++) stream_up(s);
  for (int s = 0; s < STREAM_N; s++) bring_up(s + 1, s);
  apb_write(REG_IRQ_STATUS, 32'h98);
  void'(py("irq_events clear"));
endtask

// Errors counted so far, by the model, the testbench and the port checker
function automatic int lrg_errors();
  string field[$];
  words(py("result"), field);
  return field[1].atoi() + sv_failed + u_dut.u_top_chk.failures;
endfunction

// TLPs on every stream after the re-keying, the first one like the cut TLP
task automatic lrg_traffic(input int kind, input int stream, input string where);
  logic [31:0] value;
  longint slverr;
  int writes[int];
  slverr = lrg_slverr;
  for (int f = 1; f <= STREAM_N; f++) writes[f] = mmio_aw_count[f];
  lrg_prepare(kind, stream + 1);
  lrg_push(kind, stream + 1);
  cpl_pump = 1;
  wait_idle(8000);
  for (int s = 0; s < STREAM_N; s++) begin
    for (int k = 0; k < LRG_KINDS; k++) begin
      int nbytes;
      nbytes = lrg_bytes(k);
      if (k < 2) lrg_push(k, s + 1);
      else dma_read(s + 1, nbytes / (DATA_W / 8));
    end
  end
  wait_idle(12000);
  for (int s = 0; s < STREAM_N; s++) check_stream_status(s);
  for (int f = 1; f <= STREAM_N; f++) check_if_status(f);
  apb_read(REG_IRQ_STATUS, value);
  check(value[4:3] == 0,
        $sformatf("%s: IRQ_STATUS %08x shows a stream failure or an ERROR entry", where, value));
  check(lrg_slverr == slverr,
        $sformatf("%s: %0d DMA R beats with an error response", where, lrg_slverr - slverr));
  for (int f = 1; f <= STREAM_N; f++) begin
    int want;
    want = 2 + (kind < 2 && f == stream + 1);
    check(mmio_aw_count[f] - writes[f] == want,
          $sformatf("%s: %0d of %0d posted writes of function %0d reached AXI", where,
                    mmio_aw_count[f] - writes[f], want, f));
  end
endtask

// One run of the sequence: the TLP sent, link_reset seen offset edges after
// its first beat was taken, the recovery and the traffic after it
task automatic lrg_round(input int kind, input int stream, input int offset,
                         input longint released_at, output bit failed);
  logic [31:0] value;
  logic error;
  int func, errors, waited;
  string where, depth, outcome;
  func = stream + 1;
  errors = lrg_errors();
  where = $sformatf("%s on stream %0d, link_reset of %0d cycles seen %0d cycles after its first beat",
                    lrg_name(kind), stream, offset % 2 ? 1 : 5, offset);
  lrg_prepare(kind, func);
  lrg_arm(func);
  lrg_push(kind, func);

  // link_reset is set at the edge before the one that must first see it
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(s_rx_valid && s_rx_ready && |s_rx_sop) && waited < 2000);
  check(waited < 2000, $sformatf("%s: the TLP never started", where));
  repeat (offset - 1) @(posedge clk);
  link_reset <= 1;
  void'(py("link_reset"));

  if (offset % 2) begin
    // the shortest link_reset, one cycle, and accesses soon after it
    @(posedge clk);
    link_reset <= 0;
    wait_cycles(2);
    host("cfg_rd 0 0x04");
    host($sformatf("mem_rd 0 %0d 8 c", mmio_offset(0, 8)));
    apb_read(REG_IRQ_STATUS, value);
    error = 0;
  end else begin
    // five cycles, and accesses in the first cycle after it (section 11.4)
    wait_cycles(3);
    host("cfg_rd 0 0x04");
    host($sformatf("mem_rd 0 %0d 8 c", mmio_offset(0, 8)));
    offer_at_reset_end(0);
    @(posedge clk);
    link_reset <= 0;
    u_apb.transfer(0, REG_IRQ_STATUS, 0, value, error, 1);
  end
  lrg_fire = lrg_first + offset;
  check(value[7] && !error, $sformatf("%s: IRQ_STATUS %08x misses link_reset", where, value));
  cpl_pump = 1;
  wait_idle(20000);
  lrg_armed = 0;

  // a write not offered on AW by the edge that sees link_reset is discarded
  check(kind >= 2 || lrg_aw < 0 || lrg_aw <= lrg_fire,
        $sformatf("%s: the write was first offered on AW %0d cycles after link_reset",
                  where, lrg_aw - lrg_fire));
  if (lrg_last < 0 || offset <= lrg_last - lrg_first) depth = "arriving";
  else if (offset <= released_at) depth = "inside";
  else depth = "released";
  if (kind < 2) outcome = lrg_aw >= 0 ? "reached AXI" : "dropped";
  else outcome = lrg_r_ok >= 0 ? "reached AXI" : "ended with SLVERR";

  for (int s = 0; s < STREAM_N; s++) check_stream_status(s);
  for (int f = 1; f <= STREAM_N; f++) check_if_status(f);
  for (int f = 1; f <= STREAM_N; f++) fw_cmd(OP_UNLOCK, f);
  wait_zeroize();
  apb_write(REG_IRQ_STATUS, 32'h98);
  void'(py("irq_events clear"));
  lrg_setup();
  lrg_traffic(kind, stream, where);
  errors = lrg_errors() - errors;
  failed = errors != 0;
  $display("link_reset gcm: %s (%s, last beat +%0d): cut TLP %s, traffic after re-keying %s",
           where, depth, lrg_last >= 0 ? lrg_last - lrg_first : -1, outcome,
           failed ? $sformatf("FAILED with %0d errors", errors) : "passed");
endtask

task automatic test_link_reset_gcm();
  string failing;
  int rounds, fails;
  failing = "";
  rounds = 0;
  fails = 0;
  lrg_setup();
  void'(py("set latency_check 0"));
  for (int kind = 0; kind < LRG_KINDS; kind++) begin
    longint released_at, last, limit;
    int stream;

    // reference run without a reset: last beat and release, as edges after the first beat
    stream = kind % STREAM_N;
    lrg_prepare(kind, stream + 1);
    lrg_arm(stream + 1);
    lrg_push(kind, stream + 1);
    wait_idle(8000);
    lrg_armed = 0;
    last = lrg_last - lrg_first;
    released_at = (kind < 2 ? lrg_aw : lrg_r_ok) - lrg_first;
    check(lrg_first >= 0 && lrg_last >= 0 && (kind < 2 ? lrg_aw : lrg_r_ok) >= 0,
          $sformatf("%s without a reset: never released", lrg_name(kind)));
    // the latest release that section 12.1 allows, and two cycles past it
    limit = last + 24;
    if (released_at > limit) limit = released_at;
    limit += 2;
    $display("link_reset gcm: %s, last beat %0d and release %0d cycles after the first beat, offsets 1 to %0d",
             lrg_name(kind), last, released_at, limit);

    for (int offset = 1; offset <= limit; offset++) begin
      bit failed;
      stream = (offset * 5 + kind) % STREAM_N;
      lrg_round(kind, stream, offset, released_at, failed);
      rounds++;
      if (failed) begin
        fails++;
        failing = {failing, $sformatf(" %s/stream %0d/+%0d;", lrg_name(kind), stream, offset)};
      end
    end
  end
  $display("link_reset gcm: %0d of %0d rounds failed%s", fails, rounds,
           fails != 0 ? {":", failing} : "");
endtask

// ----------------------------------------------------------------------------
// link_reset in a burst of stream TLPs
// ----------------------------------------------------------------------------
// The host sends a burst of stream TLPs back to back, which the large build
// packs two TLPs to a beat where one ends in segment 0: posted writes of 4 to
// 256 bytes and one 256-byte completion, spread over several streams. A
// stream TLP is longer than a segment, so no beat of the burst carries two
// starts. link_reset is seen an offset of
// edges after the burst's first beat, stepped one cycle at a time to two
// cycles past the latest release of its last TLP, so every depth of the
// receive GCM holds a cut TLP in some round, and most rounds cut several at
// once. The reset lasts one cycle at odd offsets and four at even ones.
//
// After each reset the block is brought up again as in the sweep above. The
// same burst is then sent again, followed by traffic on every stream, and
// every TLP must verify and reach AXI with no stream failure and no
// function leaving RUN.
localparam int LRB_TLPS = 7;
localparam int LRB_CPL = 2;

bit lrb_armed = 0;
bit lrb_cut = 0;
longint lrb_first = -1;
longint lrb_last = -1;
longint lrb_release = -1;
int lrb_ends = 0;
int lrb_pairs = 0;

always @(posedge clk) begin
  if (lrb_armed) begin
    if (lrb_first < 0 && s_rx_valid && s_rx_ready && |s_rx_sop) lrb_first = cycle;
    if (link_reset) lrb_cut = 1;
    if (!lrb_cut && s_rx_valid && s_rx_ready) begin
      lrb_ends += $countones(s_rx_eop);
      if (|s_rx_eop) lrb_last = cycle;
      if (SEG_N > 1 && s_rx_eop[0] && s_rx_sop[SEG_N-1]) lrb_pairs++;
    end
    if ((m_mmio_awvalid && m_mmio_awready) || (s_dma_rvalid && s_dma_rready && s_dma_rlast))
      lrb_release = cycle;
  end
end

// Payload bytes of each TLP of the burst, the completion at LRB_CPL
function automatic int lrb_bytes(input int index);
  case (index)
    0: return 4;
    1: return 256;
    3: return 36;
    4: return 4;
    5: return 128;
    6: return 12;
    default: return 256;
  endcase
endfunction

function automatic int lrb_stream(input int base, input int index);
  return (base + 3 * index) % STREAM_N;
endfunction

function automatic void lrb_arm();
  lrb_cut = 0;
  lrb_first = -1;
  lrb_last = -1;
  lrb_release = -1;
  lrb_ends = 0;
  lrb_pairs = 0;
  lrb_armed = 1;
endfunction

// The read whose completion rides in the burst is sent first, and the host
// holds its completion until the burst is queued.
task automatic lrb_send(input int base);
  lrg_prepare(3, lrb_stream(base, LRB_CPL) + 1);
  for (int i = 0; i < LRB_TLPS; i++) begin
    int func;
    func = lrb_stream(base, i) + 1;
    if (i == LRB_CPL) lrg_push(3, func);
    else host($sformatf("mem_wr %0d %0d %0d o", func, mmio_offset(func, lrb_bytes(i)),
                        lrb_bytes(i)));
  end
endtask

// The burst again after re-keying, then traffic on every stream
task automatic lrb_traffic(input int base, input string where);
  longint slverr;
  int writes[int];
  slverr = lrg_slverr;
  for (int f = 1; f <= STREAM_N; f++) writes[f] = mmio_aw_count[f];
  lrb_send(base);
  cpl_pump = 1;
  wait_idle(8000);
  check(lrg_slverr == slverr,
        $sformatf("%s: the burst after re-keying gave %0d DMA R beats with an error response",
                  where, lrg_slverr - slverr));
  for (int f = 1; f <= STREAM_N; f++) begin
    int want;
    want = 0;
    for (int i = 0; i < LRB_TLPS; i++) want += i != LRB_CPL && lrb_stream(base, i) + 1 == f;
    check(mmio_aw_count[f] - writes[f] == want,
          $sformatf("%s: %0d of %0d posted writes of function %0d in the burst after re-keying reached AXI",
                    where, mmio_aw_count[f] - writes[f], want, f));
  end
  lrg_traffic(0, base, where);
endtask

task automatic lrb_round(input int base, input int offset, output bit failed);
  logic [31:0] value;
  int errors, waited, hold, ends;
  string where;
  errors = lrg_errors();
  hold = offset % 2 ? 1 : 4;
  where = $sformatf("burst from stream %0d, link_reset of %0d cycles seen %0d cycles after its first beat",
                    base, hold, offset);
  lrb_arm();
  lrb_send(base);

  // link_reset is set at the edge before the one that must first see it
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(s_rx_valid && s_rx_ready && |s_rx_sop) && waited < 2000);
  check(waited < 2000, $sformatf("%s: the burst never started", where));
  repeat (offset - 1) @(posedge clk);
  link_reset <= 1;
  void'(py("link_reset"));
  repeat (hold) @(posedge clk);
  link_reset <= 0;
  ends = lrb_ends;
  wait_cycles(2);
  apb_read(REG_IRQ_STATUS, value);
  check(value[7], $sformatf("%s: IRQ_STATUS %08x misses link_reset", where, value));
  cpl_pump = 1;
  wait_idle(20000);
  lrb_armed = 0;

  for (int s = 0; s < STREAM_N; s++) check_stream_status(s);
  for (int f = 1; f <= STREAM_N; f++) check_if_status(f);
  for (int f = 1; f <= STREAM_N; f++) fw_cmd(OP_UNLOCK, f);
  wait_zeroize();
  apb_write(REG_IRQ_STATUS, 32'h98);
  void'(py("irq_events clear"));
  lrg_setup();
  lrb_traffic(base, where);
  errors = lrg_errors() - errors;
  failed = errors != 0;
  $display("link_reset burst: %s (%0d of %0d TLPs fully taken): traffic after re-keying %s",
           where, ends, LRB_TLPS, failed ? $sformatf("FAILED with %0d errors", errors) : "passed");
endtask

task automatic test_link_reset_burst();
  string failing;
  int fails, rounds;
  longint last, released, limit;
  failing = "";
  fails = 0;
  rounds = 0;
  lrg_setup();
  void'(py("set latency_check 0"));

  // reference run without a reset
  lrb_arm();
  lrb_send(0);
  wait_idle(8000);
  lrb_armed = 0;
  check(lrb_first >= 0 && lrb_ends == LRB_TLPS && lrb_release >= 0,
        $sformatf("burst without a reset: %0d of %0d TLPs taken", lrb_ends, LRB_TLPS));
  check(SEG_N == 1 || lrb_pairs > 0, "burst without a reset: no beat carried the end of one TLP and the start of another");
  last = lrb_last - lrb_first;
  released = lrb_release - lrb_first;
  // the latest release that section 12.1 allows, and two cycles past it
  limit = last + 24;
  if (released > limit) limit = released;
  limit += 2;
  $display("link_reset burst: %0d TLPs, %0d beats shared by two TLPs, last beat %0d and release %0d cycles after the first beat, offsets 1 to %0d",
           LRB_TLPS, lrb_pairs, last, released, limit);

  for (int offset = 1; offset <= limit; offset++) begin
    bit failed;
    int base;
    base = (offset * 5) % STREAM_N;
    lrb_round(base, offset, failed);
    rounds++;
    if (failed) begin
      fails++;
      failing = {failing, $sformatf(" stream %0d/+%0d;", base, offset)};
    end
  end
  $display("link_reset burst: %0d of %0d rounds failed%s", fails, rounds,
           fails != 0 ? {":", failing} : "");
endtask
