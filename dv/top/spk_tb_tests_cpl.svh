// ============================================================================
// spk_tb_tests_cpl.svh : completion statuses that disagree with their read
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// One MRd of 256 bytes in one 512-byte block, with its completions held
task automatic edge_read(input int func);
  longint base;
  int beats;
  beats = 256 / (DATA_W / 8);
  cpl_pump = 0;
  base = dma_address(beats) & ~longint'(511);
  u_dma.read($urandom_range(15), func, base, beats);
  wait_cycles(300);
endtask

// The host's completions still owed are sent, and the function's log is checked
task automatic edge_finish(input int func);
  cpl_pump = 1;
  wait_idle();
  aer_check(func);
endtask

task automatic edge_case(input int func, input string how);
  edge_read(func);
  rx_cpl($sformatf("func=%0d %s", func, how));
  edge_finish(func);
endtask

// An error status with a bad tag on VF 2's stream 1, followed at once by the
// host's own completions, then the stream torn down and VF 2 unlocked
task automatic edge_bad_tag(input int status);
  edge_read(2);
  rx_cpl($sformatf("func=2 status=%0d copy bad_tag", status));
  cpl_pump = 1;
  wait_idle();
  check_stream_status(1);
  check_stream_status(2);
  check_if_status(2);
  fw_cmd(OP_STREAM_OFF, 0, 1);
  fw_cmd(OP_UNLOCK, 2);
  check_if_status(2);
  aer_check(2);
endtask

// Every tag is taken by reads held without completions, then answered
task automatic edge_all_tags(input int func_a, input int func_b);
  int seen;
  cpl_pump = 0;
  void'(py("tags_seen clear"));
  for (int n = 0; n < `SPK_TAG_N; n++) dma_read(n % 2 ? func_a : func_b, 1);
  wait_cycles(2000);
  seen = py("tags_seen").atoi();
  check(seen == `SPK_TAG_N, $sformatf("%0d of %0d tags in use with every tag wanted", seen,
                                      `SPK_TAG_N));
  cpl_pump = 1;
  wait_idle(40000);
endtask

// ----------------------------------------------------------------------------
// Error statuses, poison and CRS off the expected bytes or protection
// ----------------------------------------------------------------------------
// The PF and VF 1 read in clear and VF 2 on stream 1. Stream 2 is active with
// no function bound, so a completion on it passes its stream checks.
task automatic test_cpl_status_edge();
  enumerate(6);
  stream_up(1);
  stream_up(2);
  bring_up(2, 1);
  void'(py("set rcb 64"));
  void'(py("set latency_check 0"));

  // UR, CA, a reserved status and CRS off the expected bytes end the read
  edge_case(0, "status=1 count_off=-4");
  edge_case(0, "status=4 lower_off=4");
  edge_case(1, "status=5 count_off=4");
  edge_case(2, "status=1 count_off=4");
  edge_case(2, "status=4 lower_off=-4");
  edge_case(2, "status=2 count_off=8");
  edge_case(1, "status=1 poison lower_off=8");

  // UR that repeats the byte count of the whole read after its first completion
  edge_read(0);
  rx_cpl("func=0");
  rx_cpl("func=0 status=1 count_off=64");
  edge_finish(0);
  edge_read(2);
  rx_cpl("func=2");
  rx_cpl("func=2 status=4 count_off=64 lower_off=-64");
  edge_finish(2);

  // error status after a break of the completion boundary, on and off the bytes
  void'(py("cpl_cuts 32"));
  edge_read(0);
  void'(py("cpl_cuts"));
  rx_cpl("func=0");
  rx_cpl("func=0 status=1");
  edge_finish(0);
  void'(py("cpl_cuts 32"));
  edge_read(2);
  void'(py("cpl_cuts"));
  rx_cpl("func=2");
  rx_cpl("func=2 status=4 count_off=8");
  edge_finish(2);

  // poisoned copies off the bytes fail the read, and the host's own retire the tag
  edge_case(0, "poison copy count_off=4");
  edge_case(2, "poison copy lower_off=4");
  edge_read(1);
  rx_cpl("func=1");
  rx_cpl("func=1 poison copy count_off=-4");
  edge_finish(1);

  // CRS off the read's protection leaves the read to finish with data
  edge_case(2, "status=2 copy stream=2");
  edge_case(2, "status=2 copy clear");
  edge_case(0, "status=2 copy stream=2");
  check_stream_status(1);
  check_stream_status(2);

  // the block's own UR and CA give the lower address of the first enabled byte
  host("mem_rd 0 0 8 c address=0x70000000 fbe=12");
  aer_check(0);
  host($sformatf("mem_rd 1 %0d 8 1 fbe=8", mmio_offset(1, 8)));
  aer_check(1);
  host($sformatf("mem_rd 2 %0d 12 c fbe=2", mmio_offset(2, 12)));
  aer_check(2);
  host("mem_rd 0 0xF0000 12 c fbe=14");
  aer_check(0);
  u_mmio.r_error_resp = 2'b10;
  u_mmio.r_error_skip = 0;
  u_mmio.r_error_count = 1;
  host($sformatf("mem_rd 0 %0d 16 c fbe=4", mmio_offset(0, 16)));
  wait_idle();
  aer_check(0);
  u_mmio.r_error_resp = 2'b11;
  u_mmio.r_error_count = 1;
  host($sformatf("mem_rd 2 %0d 8 o fbe=8", mmio_offset(2, 8)));
  wait_idle();
  aer_check(2);
  check(u_mmio.r_error_count == 0, "MMIO read error never answered");

  // every tag retired
  edge_all_tags(0, 2);

  // CRS, then UR, on the read's stream with a bad tag fail the stream and the
  // read. The function's completions would be dropped on the failed stream,
  // so its log is read once UNLOCK has unbound it.
  edge_bad_tag(2);
  stream_up(1);
  bring_up(2, 1);
  edge_bad_tag(1);
  edge_all_tags(0, 1);
endtask
