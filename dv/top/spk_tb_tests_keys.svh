// ============================================================================
// spk_tb_tests_keys.svh : key reload, zeroize and key-set hazards
// ============================================================================

// ----------------------------------------------------------------------------
// Key loads in steps
// ----------------------------------------------------------------------------
// Key bytes and counter start, written ahead of KEY_CTL so that the load can
// start in the cycles right after a command
task automatic key_stage(input int dir, input int stream, input int sub, input int key_set);
  string field[$];
  bit [31:0] dws[$];
  logic [63:0] counter;
  words(py($sformatf("key %0d %0d %0d %0d", dir, stream, sub, key_set)), field);
  hex_to_dws(field[0], dws);
  void'($sscanf(field[1], "%h", counter));
  for (int i = 0; i < 8; i++) apb_write(REG_KEY_DATA + 16'(4 * i), dws[i]);
  apb_write(REG_KEY_CTR_LO, counter[31:0]);
  apb_write(REG_KEY_CTR_HI, counter[63:32]);
endtask

task automatic key_start(input int dir, input int stream, input int sub, input int key_set);
  apb_write(REG_KEY_CTL, 32'(dir) | 32'(sub) << 1 | 32'(key_set) << 3 | 32'(stream) << 8);
endtask

// Polls KEY_STATUS until the load ends, and gives the cycles it took
task automatic key_wait(input int dir, input int stream, input int sub, input int key_set,
                        output int cycles);
  logic [31:0] status;
  longint unsigned start;
  int polls;
  start = cycle;
  polls = 0;
  do begin
    apb_read(REG_KEY_STATUS, status);
    polls++;
  end while (status[0] && polls < 500);
  cycles = int'(cycle - start);
  check(!status[0] && !status[1], $sformatf("key load %0d/%0d/%0d/%0d status %x", dir, stream,
                                            sub, key_set, status));
endtask

task automatic key_finish(input int dir, input int stream, input int sub, input int key_set);
  int cycles;
  key_wait(dir, stream, sub, key_set, cycles);
  void'(py($sformatf("key_loaded %0d %0d %0d %0d", dir, stream, sub, key_set)));
endtask

// DMA writes of two functions, with a read now and then for the non-posted sub-stream
task automatic key_traffic(input int count, input int func_a, input int func_b);
  for (int n = 0; n < count; n++) begin
    dma_write(n % 2 ? func_a : func_b, $urandom_range(1, 4));
    if (n % 6 == 5) dma_read(n % 2 ? func_b : func_a, $urandom_range(1, 2));
  end
endtask

task automatic key_checks(input int stream, input int func_a, input int func_b);
  check_stream_status(stream);
  check_if_status(func_a);
  check_if_status(func_b);
endtask

// ----------------------------------------------------------------------------
// KEYSET under saturating writes, then a reload of the old set at once
// ----------------------------------------------------------------------------
// The TLPs offered to the GCM before the switch leave under the old key with
// their counters, and the reload waits for them.
task automatic test_key_reload();
  int stream;
  stream = 1;
  enumerate(6);
  stream_up(stream, 1);
  bring_up(2, stream);
  bring_up(3, stream);
  void'(py("set latency_check 0"));

  for (int round = 0; round < 6; round++) begin
    int old_set, new_set;
    old_set = round % 2;
    new_set = 1 - old_set;
    u_link.tx_ready_pct = 35 + 15 * (round % 3);
    key_traffic(40, 2, 3);
    wait_cycles(120 + 25 * round);

    key_stage(1, stream, 0, old_set);
    fw_cmd(OP_KEYSET, 0, stream, new_set);
    key_start(1, stream, 0, old_set);
    key_finish(1, stream, 0, old_set);
    fw_key(1, stream, 1, old_set);
    fw_key(1, stream, 2, old_set);
    key_traffic(6, 2, 3);
    wait_idle(60000);
    key_checks(stream, 2, 3);
  end
  $display("transmit key-set changes: %0d", u_link.tx_set_changes);
  check(u_link.tx_set_changes == 6, $sformatf("%0d transmit key-set changes seen, expected 6",
                                               u_link.tx_set_changes));
endtask

// ----------------------------------------------------------------------------
// Keys of the stream zeroized while admitted TLPs wait
// ----------------------------------------------------------------------------
// Even rounds use ZEROIZE, after which the next TLP finds its key invalid and
// fails the stream. Odd rounds send both functions to ERROR and tear the stream
// down at once, so its discard TLPs wait while STREAM_OFF zeroizes the keys.
task automatic test_key_zeroize();
  int stream;
  logic [31:0] status;
  stream = 1;
  enumerate(6);
  void'(py("set latency_check 0"));

  for (int round = 0; round < 4; round++) begin
    stream_up(stream);
    bring_up(2, stream);
    bring_up(3, stream);
    u_link.tx_ready_pct = 35 + 20 * (round % 3);
    key_traffic(40, 2, 3);
    wait_cycles(120 + 30 * round);

    if (round % 2 == 0) begin
      fw_cmd(OP_ZEROIZE, 0);
      void'(py("zeroized"));
      void'(py($sformatf("tx_fail %0d 5", stream)));
      dma_write(2, 1);
    end else begin
      fw_cmd_fence(OP_FAIL, 2);
      fw_cmd_fence(OP_FAIL, 3);
      fw_cmd(OP_STREAM_OFF, 0, stream);
    end
    wait_idle(60000);
    key_checks(stream, 2, 3);
    apb_read(REG_STREAM_STATUS + 16'(4 * stream), status);
    if (round % 2 == 0)
      check(status[1] && status[4:2] == 5,
            $sformatf("stream %0d after ZEROIZE reads %08x, expected failed on an invalid key",
                      stream, status));

    if (round % 2 == 0) fw_cmd(OP_STREAM_OFF, 0, stream);
    fw_cmd(OP_UNLOCK, 2);
    fw_cmd(OP_UNLOCK, 3);
    wait_zeroize();
    key_checks(stream, 2, 3);
  end

  // the stream runs again on new keys
  stream_up(stream);
  bring_up(2, stream);
  bring_up(3, stream);
  key_traffic(20, 2, 3);
  wait_idle(60000);
  key_checks(stream, 2, 3);
endtask

// ----------------------------------------------------------------------------
// KEYSET while the posted queue waits for credits
// ----------------------------------------------------------------------------
// Nothing is offered to the GCM while the credits are held, so once the
// transmit side is quiet every TLP still queued must leave under the new set,
// and the reload of the old set must not touch them.
task automatic test_keyset_hold();
  int stream, seen;
  stream = 1;
  enumerate(6);
  stream_up(stream, 1);
  bring_up(2, stream);
  bring_up(3, stream);
  void'(py("set latency_check 0"));

  for (int round = 0; round < 4; round++) begin
    int old_set, new_set, quiet, held;
    old_set = round % 2;
    new_set = 1 - old_set;
    u_link.tx_hold = 1;
    wait_cycles(8);
    for (int n = 0; n < 40; n++) dma_write(2 + n % 2, $urandom_range(1, 2));
    wait_cycles(50);

    // quiet for 200 cycles, with TLPs still queued behind the credits
    seen = u_link.tx_received;
    quiet = 0;
    for (int waited = 0; waited < 20000 && quiet < 200; waited++) begin
      @(posedge clk);
      if (u_link.tx_received != seen) begin
        seen = u_link.tx_received;
        quiet = 0;
      end else begin
        quiet++;
      end
    end
    check(quiet >= 200, "transmit never went quiet with the credits held");

    fw_cmd(OP_KEYSET, 0, stream, new_set);
    void'(py($sformatf("keyset_settled %0d", stream)));
    for (int sub = 0; sub < 3; sub++) fw_key(1, stream, sub, old_set);
    held = u_link.tx_received;
    u_link.tx_hold = 0;
    wait_idle(60000);
    check(u_link.tx_received > held, $sformatf("round %0d: no TLP was held for credits", round));
    key_checks(stream, 2, 3);
  end
  check(u_link.tx_set_changes == 4, $sformatf("%0d transmit key-set changes seen, expected 4",
                                               u_link.tx_set_changes));
endtask

// ----------------------------------------------------------------------------
// Receive key load racing the first TLPs under the new key
// ----------------------------------------------------------------------------
// Each round loads receive key set 1 of the posted sub-stream and sends writes
// under it from a given cycle after KEY_CTL, stepping that cycle across the end
// of the load. The first write decides the round: it sees the key invalid and
// fails the stream with cause 5, so every later one is dropped, or it sees the
// whole new key and every write arrives. A tag failure is never allowed.
task automatic test_rx_key_race();
  int stream, vf, load_cycles, invalid_rounds, valid_rounds;
  stream = 1;
  vf = 2;
  invalid_rounds = 0;
  valid_rounds = 0;
  enumerate(6);
  stream_up(stream);
  bring_up(vf, stream);
  void'(py("set latency_check 0"));

  // length of a receive load, on a key that no TLP uses
  key_stage(0, stream, 2, 1);
  key_start(0, stream, 2, 1);
  key_wait(0, stream, 2, 1, load_cycles);
  void'(py($sformatf("key_loaded 0 %0d 2 1", stream)));
  $display("receive key load: %0d cycles from KEY_CTL to the end of the load", load_cycles);

  for (int round = 0; round < 40; round++) begin
    int delay, writes_before, ident[$], cycles;
    logic [31:0] status;
    string idents;
    delay = load_cycles - 30 + round;
    if (delay < 0) delay = 0;
    writes_before = mmio_aw_count[vf];
    ident.delete();

    key_stage(0, stream, 0, 1);
    void'(py($sformatf("set host_set %0d", 256 * stream + 1)));
    key_start(0, stream, 0, 1);
    void'(py($sformatf("key_loaded 0 %0d 0 1", stream)));
    wait_cycles(delay);
    for (int n = 0; n < 6; n++)
      ident.push_back(host_id(stream_write(vf, 4 * $urandom_range(1, 16))));
    key_wait(0, stream, 0, 1, cycles);
    while (u_link.busy()) @(posedge clk);
    wait_cycles(80);

    apb_read(REG_STREAM_STATUS + 16'(4 * stream), status);
    $display("receive key race round %0d: writes %0d cycles after KEY_CTL, stream %s", round,
             delay, status[1] ? "failed" : "running");
    if (status[1]) begin
      invalid_rounds++;
      check(status[4:2] == 5,
            $sformatf("round %0d, writes %0d cycles after KEY_CTL: stream failed with cause %0d, expected 5 (invalid key)",
                      round, delay, status[4:2]));
      check(mmio_aw_count[vf] == writes_before,
            $sformatf("round %0d: %0d writes reached AXI on the stream that failed", round,
                      mmio_aw_count[vf] - writes_before));
      idents = "";
      foreach (ident[i]) idents = {idents, $sformatf(" %0d", ident[i])};
      void'(py($sformatf("rx_race_lost %0d%s", stream, idents)));
      wait_idle();
      check_stream_status(stream);
      check_if_status(vf);

      fw_cmd(OP_STREAM_OFF, 0, stream);
      fw_cmd(OP_UNLOCK, vf);
      wait_zeroize();
      stream_up(stream);
      bring_up(vf, stream);
    end else begin
      valid_rounds++;
      wait_idle();
      check_stream_status(stream);
      check_if_status(vf);
      void'(py($sformatf("set host_set %0d", 256 * stream)));
    end
  end
  $display("receive key race: %0d rounds saw the key invalid, %0d saw it valid", invalid_rounds,
           valid_rounds);
  check(invalid_rounds != 0 && valid_rounds != 0,
        "the writes never met the end of the load from both sides");
endtask
