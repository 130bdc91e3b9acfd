// ============================================================================
// spk_tb_tests_cpl_end.svh : completions after an error status ended the read
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// The R beats of the ended read are held, so the model owes only those and
// the host's completions that are not sent yet
function automatic bit end_held_quiet(input bit owed);
  return !u_link.busy() && !u_mmio.busy()
         && py("idle") == (owed ? "DMA R, host completions" : "DMA R");
endfunction

task automatic end_held_wait(input bit owed, input int timeout = 20000);
  int waited;
  waited = 0;
  while (waited < timeout && !end_held_quiet(owed)) begin
    wait_cycles(16);
    waited += 16;
  end
  wait_cycles(32);
  check(end_held_quiet(owed), $sformatf("traffic never finished with the R beats held: %s",
                                        py("idle")));
endtask

// Read back, then release the first error and clear every error bit, with
// the R beats still held
task automatic end_held_aer_check(input int func, input bit owed);
  logic [31:0] value;
  string expected;
  end_held_wait(owed);
  aer_read(func);
  end_held_wait(owed);
  apb_read(REG_IRQ_STATUS, value);
  expected = py("aer_event clear");
  check(value[9] == (expected == "1"), $sformatf("IRQ_STATUS %08x, AER event expected %s",
                                                 value, expected));
  apb_write(REG_IRQ_STATUS, 32'h200);
  host($sformatf("cfg_wr %0d 0x104 15 0x%08x", func, 32'hFFFF_FFFF));
  host($sformatf("cfg_wr %0d 0x04 8 0x%08x", func, 32'hF800_0000));
  host($sformatf("cfg_wr %0d 0x48 4 0x%08x", func, 32'h000E_0000));
  end_held_wait(owed);
  aer_read(func);
  end_held_wait(owed);
endtask

task automatic end_tags_check(input int expected, input string when);
  string held;
  held = py("tags_out");
  check(held == $sformatf("%0d", expected), $sformatf("%s read tags outstanding %s, expected %0d",
                                                      held, when, expected));
endtask

// One 256-byte read of func ended by the completion ending, then the host's
// first completion and one copy of each of late while the R beats are held,
// and the rest of the host's completions. Once the tag has retired each of
// after is sent with the same tag.
task automatic end_case(input int func, input string ending, input string late[$],
                        input string after[$]);
  u_dma.r_ready_pct = 0;
  edge_read(func);
  end_tags_check(1, "before the ending completion");

  // error status that ends the read
  rx_cpl($sformatf("func=%0d %s copy", func, ending));
  end_held_aer_check(func, 1);

  // late completions while the tag is held
  rx_cpl($sformatf("func=%0d", func));
  foreach (late[i]) rx_cpl($sformatf("func=%0d %s copy", func, late[i]));
  cpl_pump = 1;
  end_held_wait(0);
  end_tags_check(1, "with the R beats held");
  end_held_aer_check(func, 0);

  // SLVERR beats leave and the tag retires
  u_dma.r_ready_pct = 100;
  wait_idle();
  end_tags_check(0, "after the R beats");
  aer_check(func);

  // same tag after retirement
  foreach (after[i]) begin
    rx_cpl({"again ", after[i]});
    aer_check(func);
  end
endtask

// ----------------------------------------------------------------------------
// Completions after the read has ended
// ----------------------------------------------------------------------------
// The PF and VF 1 read in clear and VF 2 on stream 1
task automatic test_cpl_after_end();
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  void'(py("set rcb 64"));
  void'(py("set latency_check 0"));

  // UR, a reserved status and CA end the read
  end_case(0, "status=1", '{"status=4", "status=2", "poison"}, '{"", "copy status=4"});
  end_case(1, "status=5 count_off=4", '{"status=1", "status=7", "count_off=4"},
           '{"copy status=1"});
  end_case(2, "status=4", '{"status=1", "status=2", "poison", "status=6"},
           '{"", "copy status=2"});

  // CRS that names the read ends it and is itself unexpected
  end_case(0, "status=2", '{"status=1", "status=4", "lower_off=4"}, '{""});
  end_case(2, "status=2 count_off=8", '{"status=4", "status=5", "poison"},
           '{"copy status=1"});
  check_stream_status(1);
  check_if_status(2);

  // every tag retired
  edge_all_tags(0, 2);
endtask
