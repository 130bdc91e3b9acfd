// ============================================================================
// spk_tb_tests_random_logs.svh : error logs of the random test
// ============================================================================

// AER DWs read from each function, at offsets from 0x100
localparam int RANDOM_AER_DWS[8] = '{'h04, 'h10, 'h14, 'h18, 'h1C, 'h20, 'h24, 'h28};
localparam int RANDOM_AER_GROUP = 16;

// IRQ_STATUS bit 5, DISCARD_COUNT and the AER registers of every function at
// the end of an epoch. Each log is then cleared, so the next epoch starts
// clean.
task automatic random_check_logs();
  logic [31:0] value;
  string answer;
  bit read_back[FUNC_N];
  int polls;
  int rx_before, tx_before;
  rx_before = u_link.rx_sent;
  tx_before = u_link.tx_received;

  // scrub handshakes ended
  polls = 0;
  while ((scrub_req != '0 || scrub_ack != '0) && polls < 4000) begin
    wait_cycles(1);
    polls++;
  end
  check(scrub_req == '0 && scrub_ack == '0,
        $sformatf("scrub handshakes still open: req %b ack %b", scrub_req, scrub_ack));

  // scrub done
  apb_read(REG_IRQ_STATUS, value);
  answer = py("scrub_events clear");
  check(value[5] == answer.atoi(),
        $sformatf("IRQ_STATUS is %08x, expected %s in bit 5", value, answer));
  apb_write(REG_IRQ_STATUS, 32'h20);

  // discard TLPs
  apb_read(REG_DISCARD_COUNT, value);
  answer = py("discard_count");
  check(value == answer.atoi(), $sformatf("DISCARD_COUNT is %0d, expected %s", value, answer));

  // AER registers
  // A VF that does not exist now (after link_reset) keeps its sticky log for
  // the next epoch. The reads go out 16 functions at a time, because the
  // host has only 256 tags.
  for (int group = 0; group < FUNC_N; group += RANDOM_AER_GROUP) begin
    for (int f = group; f < group + RANDOM_AER_GROUP && f < FUNC_N; f++) begin
      read_back[f] = 0;
      foreach (RANDOM_AER_DWS[k]) begin
        answer = py($sformatf("aer_rd %0d %0d", f, RANDOM_AER_DWS[k]));
        if (answer == "none" || answer == "error") break;
        u_link.push(answer);
        read_back[f] = 1;
      end
    end
    wait_idle();
    for (int f = group; f < group + RANDOM_AER_GROUP && f < FUNC_N; f++) begin
      if (!read_back[f]) continue;
      answer = py($sformatf("aer_seen %0d", f));
      check(answer == "ok", $sformatf("AER of function %0d: %s", f, answer));
    end
  end

  // uncorrectable status cleared
  for (int f = 0; f < FUNC_N; f++)
    if (read_back[f]) host($sformatf("cfg_wr %0d 0x104 15 %0d", f, 32'hFFFF_FFFF));
  wait_idle();

  // The readback is not random traffic, so it is kept out of the TLP floor.
  u_link.rx_sent = rx_before;
  u_link.tx_received = tx_before;
endtask
