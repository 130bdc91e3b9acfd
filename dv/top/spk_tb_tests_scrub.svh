// ============================================================================
// spk_tb_tests_scrub.svh : scrub with read tags orphaned by a fence
// ============================================================================

function automatic bit scrub_test(input string name);
  return name == "top-scrub-orphaned" || name == "top-scrub-orphaned-small";
endfunction

// ----------------------------------------------------------------------------
// Scrub and R beats of the watched function
// ----------------------------------------------------------------------------
// The function of each read burst is kept per AXI ID, in AXI order, so that
// the R beats of the watched function are told from the others.
localparam int ORPHAN_SETTLE = 40;
localparam int ORPHAN_BURSTS = 4;

bit orphan_watch = 0;
int orphan_func = 0;
longint orphan_rise = -1;
longint orphan_first_r = -1;
longint orphan_last_r = -1;
int orphan_r_beats = 0;
int orphan_r_okay = 0;
int orphan_r_under_req = 0;
int orphan_rise_beats = -1;
bit orphan_rise_tx_held = 0;
bit orphan_stale_sent = 0;
bit orphan_rise_stale = 0;
int orphan_ar_func[16][$];

always @(posedge clk) begin
  if (rst) begin
    foreach (orphan_ar_func[id]) orphan_ar_func[id].delete();
  end else begin
    if (s_dma_arvalid && s_dma_arready) orphan_ar_func[s_dma_arid].push_back(int'(s_dma_aruser));
    if (s_dma_rvalid && s_dma_rready && orphan_ar_func[s_dma_rid].size() != 0) begin
      if (orphan_watch && orphan_ar_func[s_dma_rid][0] == orphan_func) begin
        orphan_r_beats++;
        if (orphan_first_r < 0) orphan_first_r = longint'(cycle);
        orphan_last_r = longint'(cycle);
        if (s_dma_rresp != 2'b10) orphan_r_okay++;
        if (scrub_req[orphan_func]) orphan_r_under_req++;
      end
      if (s_dma_rlast) void'(orphan_ar_func[s_dma_rid].pop_front());
    end
    if (orphan_watch && orphan_rise < 0 && scrub_req[orphan_func]) begin
      orphan_rise = longint'(cycle);
      orphan_rise_beats = orphan_r_beats;
      orphan_rise_tx_held = m_tx_valid && !m_tx_ready;
      orphan_rise_stale = orphan_stale_sent;
    end
  end
end

function automatic void orphan_arm(input int func);
  orphan_func = func;
  orphan_rise = -1;
  orphan_first_r = -1;
  orphan_last_r = -1;
  orphan_r_beats = 0;
  orphan_r_okay = 0;
  orphan_r_under_req = 0;
  orphan_rise_beats = -1;
  orphan_rise_tx_held = 0;
  orphan_stale_sent = 0;
  orphan_rise_stale = 0;
  orphan_watch = 1;
endfunction

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Reads of one to four rows on IDs 1 to 4, each within one or two MRds of
// 512 bytes, answered by none of the host's completions
task automatic orphan_reads(input int func, output int beats, output int mrds);
  int rows, tags, polls;
  rows = 256 / (DATA_W / 8);
  beats = 0;
  mrds = 0;
  cpl_pump = 0;
  tags = py("tags_out").atoi();
  for (int id = 1; id <= ORPHAN_BURSTS; id++) begin
    int count;
    longint addr;
    count = $urandom_range(1, rows);
    addr = dma_address(count);
    u_dma.read(id, func, addr, count);
    beats += count;
    mrds += int'(((addr + longint'(count * (DATA_W / 8)) - 1) >> 9) - (addr >> 9)) + 1;
  end
  polls = 0;
  while (py("tags_out").atoi() != tags + mrds && polls < 300) begin
    wait_cycles(10);
    polls++;
  end
  check(polls < 300, $sformatf("%s read tags of function %0d out, expected %0d", py("tags_out"),
                               func, tags + mrds));
endtask

// Cycle in which the write's last beat is taken at s_rx
task automatic orphan_cfg_write(input string write, output longint taken);
  int sent, waited;
  sent = u_link.rx_sent;
  host(write);
  waited = 0;
  while (u_link.rx_sent == sent && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 2000, $sformatf("%s never taken at s_rx", write));
  taken = longint'(cycle);
endtask

task automatic orphan_irq_check(input string name, input string when);
  logic [31:0] value;
  string scrubbed, events;
  apb_read(REG_IRQ_STATUS, value);
  scrubbed = py("scrub_events clear");
  events = py("irq_events clear");
  check(value[5] == scrubbed.atoi(), $sformatf("%s, %s: IRQ_STATUS is %08x, expected %s in bit 5",
                                               name, when, value, scrubbed));
  check((value & 32'h98) == 32'(events.atoi()),
        $sformatf("%s, %s: IRQ_STATUS is %08x, expected %02x in bits 3, 4 and 7", name, when,
                  value, events.atoi()));
  apb_write(REG_IRQ_STATUS, 32'hB8);
endtask

// ----------------------------------------------------------------------------
// One fence over reads whose completions the host holds back
// ----------------------------------------------------------------------------
// The fence is up 4 cycles after the event. The fence may reach the open
// reads over a walk of the read tags, TAG_N cycles as for a timeout, and a
// failed read then waits for the release pick and shows its first beat 4
// cycles after it is ready. Each burst is allowed 8 cycles and each beat 2,
// and scrub_req then has ORPHAN_SETTLE cycles after the last R beat. With
// the R beats held the bound starts when s_dma_rready rises.
task automatic orphan_case(input int func, input string event_name, input bit held_r,
                           input bit held_tx);
  string name, write, start, ending;
  logic [31:0] value;
  int beats, mrds, stale, limit, waited;
  longint event_at, free_at, cpl_at, end_at;
  bit flr;
  flr = event_name == "flr";
  name = $sformatf("%s of function %0d", event_name, func);
  if (held_r) name = {name, ", R beats held"};
  if (held_tx) name = {name, ", m_tx held"};
  start = "the event";
  if (held_r) start = "s_dma_rready";
  ending = "UNLOCK";
  if (flr) ending = "reset";

  // interrupt events and the model's copy cleared
  wait_idle();
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  void'(py("scrub_events clear"));
  void'(py("irq_events clear"));
  void'(py("aer_event clear"));

  // reads left waiting for the host
  orphan_reads(func, beats, mrds);

  // DMA writes queued for m_tx, their B responses returned
  if (held_tx) begin
    u_link.tx_ready_pct = 0;
    dma_write(func, 2, 7);
    dma_write(func, 3, 8);
    waited = 0;
    while ((u_dma.write_queue.size() != 0 || u_dma.writes_open != 0) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, $sformatf("%s: the B responses never returned with m_tx held", name));
  end
  if (held_r) u_dma.r_ready_pct = 0;
  scrub_hold[func] = 1;
  orphan_arm(func);

  // event
  case (event_name)
    "fail": begin
      fw_cmd_issue(OP_FAIL, func);
      fw_cmd_wait();
      void'(py("cmd_end"));
      event_at = longint'(cycle);
    end
    "flr": begin
      write = $sformatf("cfg_wr %0d 0x48 3 %0d", func, cfg_value(func, 'h48) & 32'hFFFF | 'h8000);
      orphan_cfg_write(write, event_at);
    end
    default: orphan_cfg_write($sformatf("cfg_wr %0d 0x04 3 0", func), event_at);
  endcase
  stale = py($sformatf("cpl_stash %0d", func)).atoi();
  check(stale >= mrds, $sformatf("%s: %0d completions held back for %0d MRds", name, stale, mrds));

  // held R beats keep the request down
  free_at = event_at;
  if (held_r) begin
    wait_cycles(600);
    read_if_status(func, value);
    check(orphan_rise < 0 && !value[12] && orphan_r_beats == 0,
          $sformatf("%s: scrub_req rose or an R beat left with s_dma_rready low (IF_STATUS %08x, %0d beats)",
                    name, value, orphan_r_beats));
    u_dma.r_ready_pct = 100;
    free_at = longint'(cycle);
  end

  // request within the bound, before any held completion is sent
  limit = 4 + `SPK_TAG_N + 8 * ORPHAN_BURSTS + 2 * beats + ORPHAN_SETTLE;
  waited = 0;
  while ((orphan_rise < 0 || orphan_r_beats < beats) && waited < 3000) begin
    @(posedge clk);
    waited++;
  end
  check(orphan_r_beats == beats && orphan_r_okay == 0,
        $sformatf("%s: %0d of %0d R beats left, %0d without SLVERR", name, orphan_r_beats, beats,
                  orphan_r_okay));
  check(orphan_rise >= 0 && !orphan_rise_stale,
        $sformatf("%s: scrub_req[%0d] not raised within %0d cycles of the fence with the completions held",
                  name, func, limit + 3000));
  if (orphan_rise >= 0) begin
    check(orphan_rise - free_at <= limit,
          $sformatf("%s: scrub_req rose %0d cycles after %s, limit %0d", name,
                    orphan_rise - free_at, start, limit));
    check(orphan_rise_beats == beats && orphan_r_under_req == 0,
          $sformatf("%s: scrub_req rose with %0d of %0d R beats gone, %0d beats left under it",
                    name, orphan_rise_beats, beats, orphan_r_under_req));
    check(orphan_rise - orphan_last_r <= ORPHAN_SETTLE,
          $sformatf("%s: scrub_req rose %0d cycles after the last R beat, limit %0d", name,
                    orphan_rise - orphan_last_r, ORPHAN_SETTLE));
    if (held_tx)
      check(orphan_rise_tx_held, $sformatf("%s: m_tx held no TLP when scrub_req rose", name));
  end

  // request held high by the accelerator, scrub not yet done
  read_if_status(func, value);
  check(value[12] && value[3] && !value[14],
        $sformatf("%s: IF_STATUS[%0d] is %08x with the scrub acknowledge held", name, func, value));
  check_if_status(func);
  apb_read(REG_IRQ_STATUS, value);
  check(!value[5], $sformatf("%s: IRQ_STATUS is %08x before the scrub ended", name, value));

  // scrub done
  scrub_hold[func] = 0;
  waited = 0;
  while ((orphan_rise < 0 || scrub_req[func] || scrub_ack[func]) && waited < 500) begin
    @(posedge clk);
    waited++;
  end
  check(waited < 500, $sformatf("%s: scrub handshake not ended (req %b ack %b)", name,
                                scrub_req[func], scrub_ack[func]));
  wait_cycles(4);
  orphan_irq_check(name, "scrub ended");
  u_link.tx_ready_pct = 100;

  // the command or the reset waits for the orphaned tags
  if (flr) begin
    wait_cycles(1000);
    read_if_status(func, value);
    check(value[1:0] == 0 && value[3] && !value[12] && !value[14],
          $sformatf("%s: IF_STATUS[%0d] is %08x with the orphaned tags held", name, func, value));
  end else begin
    fw_cmd_issue(OP_UNLOCK, func);
    wait_cycles(1000);
    check_cmd_busy($sformatf("%s: UNLOCK with orphaned tags", name));
    read_if_status(func, value);
    check(value[1:0] == 3 && value[3] && !value[12] && value[13] && !value[14],
          $sformatf("%s: IF_STATUS[%0d] is %08x while UNLOCK waits", name, func, value));
  end
  check_if_status(func);

  // host completions at last
  orphan_stale_sent = 1;
  send_stale();
  cpl_pump = 1;
  while (u_link.busy()) @(posedge clk);
  cpl_at = longint'(cycle);
  if (flr) begin
    for (int polls = 0; polls < 2000; polls++) begin
      read_if_status(func, value);
      if (!value[3]) break;
    end
    check(!value[3], $sformatf("%s: reset never finished", name));
    void'(py($sformatf("flr_done %0d", func)));
  end else begin
    fw_cmd_wait();
  end
  end_at = longint'(cycle);
  $display("scrub orphaned: %s: %0d MRds, %0d R beats from %0d to %0d cycles after %s, scrub_req %0d cycles after it and %0d after the last R beat, %s ended %0d cycles after the last completion",
           name, mrds, beats, orphan_first_r - free_at, orphan_last_r - free_at, start,
           orphan_rise - free_at, orphan_rise - orphan_last_r, ending, end_at - cpl_at);
  orphan_watch = 0;
  wait_idle();
  check_if_status(func);

  // late completions dropped without a log, no second scrub
  host($sformatf("cfg_rd %0d 0x104", func));
  wait_idle();
  void'($sscanf(py("last_cpl_data"), "%h", value));
  check(!value[16] && !value[14],
        $sformatf("%s: uncorrectable status %08x after the late completions", name, value));
  aer_check(func);
  orphan_irq_check(name, {"after the ", ending});
endtask

// The function runs again, reads with data and no scrub
task automatic orphan_reuse(input int func, input bit locked);
  int rows, beats;
  rows = 256 / (DATA_W / 8);
  if (locked) begin
    bring_up(func, 1);
  end else begin
    host($sformatf("cfg_wr %0d 0x04 3 4", func));
    wait_idle();
  end
  orphan_arm(func);
  cpl_pump = 1;
  beats = 0;
  for (int id = 1; id <= ORPHAN_BURSTS; id++) begin
    int count;
    count = $urandom_range(1, rows);
    dma_read(func, count, id);
    dma_write(func, $urandom_range(1, 4), id + 8);
    beats += count;
  end
  wait_idle();
  check(orphan_r_beats == beats && orphan_r_okay == beats && orphan_rise < 0,
        $sformatf("function %0d used again: %0d of %0d R beats, %0d OKAY, scrub_req raised %0d",
                  func, orphan_r_beats, beats, orphan_r_okay, orphan_rise >= 0));
  orphan_watch = 0;
  check_if_status(func);
endtask

// ----------------------------------------------------------------------------
// Scrub of a function whose read tags are orphaned
// ----------------------------------------------------------------------------
// VF 2 runs on stream 1 and is sent to ERROR by a locked-field write (Bus
// Master Enable cleared) or by FAIL. VF 3 is unlocked with Bus Master Enable
// and reset by Initiate FLR.
task automatic test_scrub_orphaned();
  enumerate(6);
  stream_up(1);
  void'(py("set latency_check 0"));
  bring_up(2, 1);

  // ERROR of a running function
  orphan_case(2, "locked write", 0, 1);
  orphan_reuse(2, 1);
  orphan_case(2, "fail", 0, 0);
  orphan_reuse(2, 1);
  orphan_case(2, "locked write", 1, 0);
  orphan_reuse(2, 1);
  orphan_case(2, "fail", 1, 1);
  orphan_reuse(2, 1);

  // function-level reset of an unlocked function
  orphan_case(3, "flr", 0, 0);
  orphan_reuse(3, 0);
  orphan_case(3, "flr", 1, 0);
  orphan_reuse(3, 0);
  check_stream_status(1);
  check_if_status(2);
  check_if_status(3);
endtask

task automatic run_test_scrub(input string name);
  case (name)
    "top-scrub-orphaned", "top-scrub-orphaned-small": test_scrub_orphaned();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
