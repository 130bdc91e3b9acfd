// ============================================================================
// spk_tb_tests_lock.svh : lock, fence and key-set cases
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Host request whose receive ident the test needs
function automatic int host_id(input string command);
  string answer;
  string field[$];
  answer = py(command);
  if (answer == "error") return -1;
  u_link.push(answer);
  words(answer, field);
  return field[0].atoi();
endfunction

function automatic string stream_write(input int func, input int nbytes);
  return $sformatf("mem_wr %0d %0d %0d o", func, mmio_offset(func, nbytes), nbytes);
endfunction

task automatic check_same_beat(input int ending, input int starting, input string what);
  check(u_link.rx_end_beat.exists(ending) && u_link.rx_start_beat.exists(starting)
        && u_link.rx_end_beat[ending] == u_link.rx_start_beat[starting],
        $sformatf("%s: TLP %0d ends in beat %0d, TLP %0d starts in beat %0d", what, ending,
                  u_link.rx_end_beat.exists(ending) ? u_link.rx_end_beat[ending] : -1,
                  starting,
                  u_link.rx_start_beat.exists(starting) ? u_link.rx_start_beat[starting] : -1));
endtask

// Stream traffic of two functions in both directions
task automatic stream_traffic(input int count, input int func_a, input int func_b);
  for (int n = 0; n < count; n++) begin
    int f;
    f = n % 2 ? func_a : func_b;
    case ($urandom_range(4))
      0: mmio_write(f, 4 * $urandom_range(1, 16), "o");
      1: mmio_read(f, 4 * $urandom_range(9, 16), "o");
      2: dma_read(f, $urandom_range(1, 2));
      default: dma_write(f, $urandom_range(1, 2));
    endcase
  end
endtask

// ----------------------------------------------------------------------------
// Key-set switch in a beat that ends an old-key TLP, both directions
// ----------------------------------------------------------------------------
task automatic test_keyset_beat();
  int last_old, first_new;
  enumerate(6);
  stream_up(1, 1);
  bring_up(2, 1);
  bring_up(3, 1);
  void'(py("set latency_check 0"));
  u_mmio.latency_max = 4;

  // receive: with the link idle, a one-segment configuration read puts the
  // stream writes out of step with the beats, so each later beat ends one
  // write and starts the next
  for (int round = 0; round < 8; round++) begin
    stream_traffic(6, 2, 3);
    cpl_pump = 0;
    while (u_link.busy()) @(posedge clk);
    host("cfg_rd 0 0");
    for (int n = 0; n < 4; n++) last_old = host_id(stream_write(2 + n % 2, 8));
    void'(py($sformatf("set host_set %0d", 256 | (round + 1) % 2)));
    first_new = host_id(stream_write(3, 8));
    for (int n = 0; n < 3; n++) void'(host_id(stream_write(2 + n % 2, 8)));
    cpl_pump = 1;
    wait_idle(40000);
    check_same_beat(last_old, first_new, $sformatf("receive key-set switch %0d", round));
  end
  check_stream_status(1);

  // transmit: KEYSET with the link saturated by DMA writes. Completions of 28
  // to 56 bytes take three segments, and each puts the TLPs behind it out of
  // step with the beats, so TLP ends fall in segment 0 as well.
  for (int round = 0; round < 8; round++) begin
    for (int n = 0; n < 60; n++) begin
      dma_write(2 + n % 2, $urandom_range(1, 2));
      if (n % 3 == 0)
        host($sformatf("mem_rd %0d %0d %0d o", 2 + n % 2, mmio_offset(2 + n % 2, 64) & ~63,
                       4 * $urandom_range(7, 14)));
    end
    wait_cycles(60 + 3 * round);
    fw_cmd(OP_KEYSET, 0, 1, (round + 1) % 2);
    wait_idle(40000);
  end
  $display("transmit key-set changes: %0d, %0d of them in a beat that ends an old-key TLP",
           u_link.tx_set_changes, u_link.tx_set_changes_shared);
  check(u_link.tx_set_changes == 8, $sformatf("%0d transmit key-set changes seen, expected 8",
                                               u_link.tx_set_changes));
  check(u_link.tx_set_changes_shared >= 1,
        "no transmit key-set switch fell in a beat that ends an old-key TLP");
  check_stream_status(1);
  check_if_status(2);
  check_if_status(3);
endtask

// ----------------------------------------------------------------------------
// Locked-field write and a trusted MMIO write to one function in one beat
// ----------------------------------------------------------------------------
task automatic test_lock_beat();
  int id_write, id_mwr, writes_before;
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  bring_up(3, 1);
  bring_up(4, 1);
  void'(py("set latency_check 0"));

  // the write in segment 0, the stream write starting in segment 1
  writes_before = mmio_aw_count[2];
  id_write = host_id("cfg_wr 2 4 3 0");
  id_mwr = host_id(stream_write(2, 8));
  void'(py("purge 2"));
  wait_idle();
  check_same_beat(id_write, id_mwr, "write before the stream write");
  check(u_link.rx_start_beat[id_write] == u_link.rx_start_beat[id_mwr],
        "the locked-field write and the stream write do not start in one beat");
  check(mmio_aw_count[2] == writes_before, "a write of function 2 reached AXI after the ERROR");
  check_if_status(2);

  // the stream write ending in segment 0, the write in segment 1
  writes_before = mmio_aw_count[3];
  host("cfg_rd 0 0");
  id_mwr = host_id(stream_write(3, 8));
  id_write = host_id("cfg_wr 3 4 3 0");
  void'(py("purge 3"));
  wait_idle();
  check_same_beat(id_mwr, id_write, "stream write before the write");
  check(mmio_aw_count[3] == writes_before,
        "the stream write ahead of the locked-field write reached AXI");
  check_if_status(3);

  // the stream counters moved with both writes
  mmio_write(4, 8, "o");
  mmio_read(4, 8, "o");
  wait_idle();
  check_stream_status(1);
  check_if_status(4);
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);
  check_if_status(2);
  check_if_status(3);
endtask

// ----------------------------------------------------------------------------
// Tag failure on the third of four completions, other reads in flight
// ----------------------------------------------------------------------------
task automatic test_tag_fail();
  int beats;
  beats = 256 / (DATA_W / 8);
  enumerate(6);
  stream_up(1);
  stream_up(2);
  bring_up(2, 1);
  bring_up(4, 2);
  void'(py("set rcb 64"));
  void'(py("set latency_check 0"));

  cpl_pump = 0;
  dma_read(4, beats, 9);
  dma_read(2, beats, 3);
  dma_read(0, beats, 5);
  dma_read(5, beats / 2, 6);
  wait_cycles(400);
  host("cpl_take func=4");
  host("cpl_take func=2");
  host("cpl_take func=4");
  host("cpl_take func=0");
  host("cpl_take func=4 bad_tag");
  host("cpl_take func=2");
  host("cpl_take func=5");
  host("cpl_take func=4");
  wait_cycles(100);
  cpl_pump = 1;
  wait_idle();
  check_stream_status(2);
  check_stream_status(1);
  check_if_status(4);
  check_if_status(2);

  // the other stream and clear reads still run
  dma_read(2, beats, 3);
  dma_read(0, beats, 5);
  dma_write(2, 2);
  wait_idle();
  check_stream_status(1);
  void'(py("set rcb 0"));
endtask

// ----------------------------------------------------------------------------
// Counter at its maximum on transmit with requests queued behind it
// ----------------------------------------------------------------------------
task automatic test_counter_queue();
  enumerate(6);
  // only the transmit posted sub-stream starts four short of the maximum
  for (int dir = 0; dir < 2; dir++)
    for (int sub = 0; sub < 3; sub++)
      if (dir == 1 && sub == 0)
        fw_key_known(dir, 3, sub, 0, py("key 1 3 0 0 0xFFFFFFFFFFFFFFFC"));
      else fw_key(dir, 3, sub, 0);
  fw_cmd(OP_STREAM_ON, 0, 3);
  bring_up(5, 3);
  bring_up(6, 3);
  void'(py("set latency_check 0"));

  // four posted TLPs use the last four counters, the rest are discarded
  for (int n = 0; n < 10; n++) begin
    dma_write(5 + n % 2, 1);
    dma_read(5 + n % 2, 1);
  end
  wait_cycles(3000);
  void'(py("tx_exhaust 3"));
  wait_idle();
  check_stream_status(3);
  check_if_status(5);
  check_if_status(6);

  // the failed stream sends nothing more and the functions refuse DMA
  dma_write(5, 1);
  dma_read(6, 1);
  wait_idle();
  fw_cmd(OP_STREAM_OFF, 0, 3);
  fw_cmd(OP_UNLOCK, 5);
  fw_cmd(OP_UNLOCK, 6);
  check_if_status(5);
  check_stream_status(3);
endtask

// ----------------------------------------------------------------------------
// FLR of a VF with reads outstanding, reassigned before its completions come
// ----------------------------------------------------------------------------
task automatic test_flr_reassign();
  int stale;
  string answer;
  enumerate(6);
  stream_up(1);
  stream_up(2);
  bring_up(3, 1);
  bring_up(4, 2);
  void'(py("set latency_check 0"));

  // reads outstanding, their completions kept back by the host
  cpl_pump = 0;
  for (int n = 0; n < 4; n++) dma_read(3, 1 + n, n);
  wait_cycles(400);
  stale = py("cpl_stash 3").atoi();
  check(stale >= 4, $sformatf("only %0d completions outstanding", stale));
  cpl_pump = 1;

  // Initiate FLR of the running VF: ERROR and the fence, the tags orphaned
  // until their timeout and hold have passed
  host("cfg_wr 3 0x48 3 43280");
  wait_idle(20000);
  check_if_status(3);
  fw_cmd_issue(OP_UNLOCK, 3);
  fw_cmd_wait(200000);
  check_if_status(3);

  // reassigned to stream 2 and started again
  fw_cmd(OP_BIND, 3, 2);
  fw_cmd(OP_LOCK, 3);
  fw_cmd(OP_START, 3);
  check_if_status(3);
  cpl_pump = 0;
  for (int n = 0; n < 4; n++) dma_read(3, 1 + n, 4 + n);
  wait_cycles(400);

  // the old completions come now, on the old stream
  do begin
    answer = py("cpl_stale");
    if (answer != "none" && answer != "error") u_link.push(answer);
  end while (answer != "none" && answer != "error");
  wait_cycles(200);
  cpl_pump = 1;
  wait_idle();
  check_stream_status(1);
  check_stream_status(2);
  check_if_status(3);

  // every tag is used again: the new tenant's reads cycle through the tags
  for (int n = 0; n < 2 * `SPK_TAG_N; n++) dma_read(n % 2 ? 3 : 4, 1);
  wait_idle(100000);
  check_if_status(3);
  check_if_status(4);
endtask

// ----------------------------------------------------------------------------
// Fence after a locked-field write of each class, with traffic running
// ----------------------------------------------------------------------------
// Each class goes to its own VF, so no UNLOCK has to wait for the orphaned
// tags of an earlier one. The shared-field and bus cases come last, when the
// VF under test is the only one still locked and running.
task automatic test_fence_write();
  string writes[6] = '{
      "cfg_wr 1 4 3 0",              // Bus Master Enable cleared
      "cfg_wr 2 0x48 3 6416",        // Max Read Request Size changed
      "cfg_wr 3 0x48 3 43280",       // Initiate FLR while locked
      "cfg_wr 4 0x68 1 5",           // completion timeout range changed
      "cfg_wr 0 0x148 3 1",          // VF MSE of the PF cleared with a VF locked
      "cfg_wr 0 0x3C 1 0 3"          // a write with a new bus number
  };
  int marks;
  enumerate(6);
  stream_up(1);
  void'(py("set latency_check 0"));
  u_mmio.latency_min = 10;
  u_mmio.latency_max = 40;
  u_link.tx_ready_pct = 70;
  u_dma.r_ready_pct = 70;

  foreach (writes[k]) begin
    int vf;
    vf = k + 1;
    bring_up(vf, 1);
    marks = u_dut.u_top_chk.fence_marks;
    for (int n = 0; n < 16; n++) begin
      dma_write(vf, $urandom_range(1, 4));
      dma_read(vf, $urandom_range(1, 4));
      if (n % 4 == 0) mmio_write(vf, 64, "o");
      if (n % 4 == 2) mmio_read(vf, 64, "o");
    end
    wait_cycles(80);
    host(writes[k]);
    wait_idle(20000);
    check(u_dut.u_top_chk.fence_marks == marks + 1,
          $sformatf("write %0d (%s) armed the fence check %0d times", k, writes[k],
                    u_dut.u_top_chk.fence_marks - marks));
    check_if_status(vf);
  end
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Requests of a function refused while its LOCK waits for quiescence
// ----------------------------------------------------------------------------
task automatic test_lock_wait();
  logic [31:0] value;
  int vf;
  vf = 4;
  enumerate(6);
  stream_up(1);
  fw_cmd(OP_BIND, vf, 1);
  void'(py("set latency_check 0"));

  cpl_pump = 0;
  for (int n = 0; n < 2; n++) dma_read(vf, 2, n);
  wait_cycles(400);
  fw_cmd_issue(OP_LOCK, vf);
  void'(py($sformatf("set waiting %0d", 'h100 | vf)));
  wait_cycles(100);
  apb_read(REG_IF_STATUS + 16'(4 * vf), value);
  check(value[13], $sformatf("IF_STATUS[%0d] does not show the wait (%08x)", vf, value));

  // both directions refused: UR for the reads, posted writes dropped, SLVERR on DMA
  mmio_read(vf, 8, "c");
  mmio_write(vf, 16, "c");
  mmio_read(vf, 64, "c");
  dma_write(vf, 2, 6);
  dma_read(vf, 1, 7);
  // other functions are not held
  mmio_write(1, 8, "c");
  mmio_read(1, 8, "c");
  dma_read(1, 1, 8);
  wait_cycles(300);
  apb_read(REG_CMD_STATUS, value);
  check(value[0], "LOCK ended with DMA reads outstanding");
  cpl_pump = 1;
  fw_cmd_wait();
  void'(py($sformatf("set waiting %0d", vf)));
  wait_idle();
  check_if_status(vf);
  fw_cmd(OP_START, vf);
  mmio_write(vf, 8, "o");
  mmio_read(vf, 8, "o");
  dma_read(vf, 1);
  wait_idle();
  check_if_status(vf);
  check_stream_status(1);

  // STOP and then UNLOCK held by the scrub, which refuse requests until they end
  for (int step = 0; step < 2; step++) begin
    string prot;
    prot = step == 0 ? "o" : "c";
    if (step == 1) begin
      fw_cmd(OP_BIND, vf, 1);
      fw_cmd(OP_LOCK, vf);
    end
    scrub_hold[vf] = 1;
    fw_cmd_issue(step == 0 ? OP_STOP : OP_UNLOCK, vf);
    void'(py($sformatf("set waiting %0d", 'h100 | vf)));
    wait_cycles(100);
    mmio_read(vf, 8, prot);
    mmio_write(vf, 16, prot);
    mmio_read(vf, 64, prot);
    dma_write(vf, 2, 6);
    dma_read(vf, 1, 7);
    mmio_write(1, 8, "c");
    dma_read(1, 1, 8);
    wait_cycles(300);
    check_cmd_busy(step == 0 ? "STOP with the scrub held" : "UNLOCK with the scrub held");
    scrub_hold[vf] = 0;
    fw_cmd_wait();
    void'(py($sformatf("set waiting %0d", vf)));
    wait_idle();
    check_if_status(vf);
  end

  // clear requests reach the function again
  mmio_write(vf, 8, "c");
  mmio_read(vf, 8, "c");
  dma_read(vf, 1);
  wait_idle();
  check_if_status(vf);
endtask

// ----------------------------------------------------------------------------
// LOCK, STOP and UNLOCK with TLPs of the function held at m_tx
// ----------------------------------------------------------------------------
// Requests of the function, each of which leaves one TLP or more on m_tx
task automatic queue_function_tlps(input int func, input string prot, input int vector,
                                   input bit dma);
  host($sformatf("cfg_rd %0d 0", func));
  mmio_read(func, 8, prot);
  msix_request(func, vector);
  if (dma) begin
    dma_write(func, 2);
    dma_read(func, 1);
  end
endtask

// The command must wait while the TLPs are held, and the model checks that
// each of them left before the command ended
task automatic command_over_held_tlps(input int op, input int func, input string what);
  wait_cycles(300);
  fw_cmd_issue(op, func);
  wait_cycles(100);
  check_cmd_busy($sformatf("%s with TLPs of function %0d held at m_tx", what, func));
  u_link.tx_ready_pct = 50;
  fw_cmd_wait();
  wait_idle();
  u_link.tx_ready_pct = 100;
  check_if_status(func);
endtask

task automatic test_quiesce_tx();
  int vf;
  vf = 3;
  enumerate(6);
  stream_up(1);
  for (int v = 0; v < 4; v++) msix_entry(vf, v, 0);
  msix_control(vf, 1, 0);
  msix_settle();
  void'(py("set latency_check 0"));

  // LOCK from CONFIG_UNLOCKED, clear TLPs queued
  fw_cmd(OP_BIND, vf, 1);
  u_link.tx_ready_pct = 0;
  queue_function_tlps(vf, "c", 0, 1);
  command_over_held_tlps(OP_LOCK, vf, "LOCK");

  // STOP from RUN, stream TLPs queued
  fw_cmd(OP_START, vf);
  u_link.tx_ready_pct = 0;
  queue_function_tlps(vf, "o", 1, 1);
  command_over_held_tlps(OP_STOP, vf, "STOP");

  // UNLOCK from CONFIG_LOCKED, where memory requests get UR on the stream
  fw_cmd(OP_BIND, vf, 1);
  fw_cmd(OP_LOCK, vf);
  u_link.tx_ready_pct = 0;
  queue_function_tlps(vf, "o", 2, 0);
  command_over_held_tlps(OP_UNLOCK, vf, "UNLOCK");

  // UNLOCK from ERROR, entered while the TLPs are held
  bring_up(vf, 1);
  u_link.tx_ready_pct = 0;
  queue_function_tlps(vf, "o", 3, 0);
  wait_cycles(300);
  fw_cmd(OP_FAIL, vf);
  command_over_held_tlps(OP_UNLOCK, vf, "UNLOCK from ERROR");
  check_stream_status(1);
endtask
