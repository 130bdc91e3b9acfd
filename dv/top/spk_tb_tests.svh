// ============================================================================
// spk_tb_tests.svh : directed top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// Traffic helpers
// ----------------------------------------------------------------------------
function automatic int mmio_limit(input int func);
  return func == 0 ? 'hF0000 : 'hE000;
endfunction

// Random DW-aligned offset whose request stays in one 4 KiB page and out of MSI-X
function automatic int mmio_offset(input int func, input int nbytes);
  int offset;
  do begin
    offset = $urandom_range(mmio_limit(func) / 4 - 1) * 4;
  end while ((offset % 4096) + nbytes > 4096 || offset + nbytes > mmio_limit(func));
  return offset;
endfunction

task automatic mmio_write(input int func, input int nbytes, input string prot = "c",
                          input string extra = "");
  host($sformatf("mem_wr %0d %0d %0d %s %s", func, mmio_offset(func, nbytes), nbytes, prot,
                 extra));
endtask

task automatic mmio_read(input int func, input int nbytes, input string prot = "c");
  host($sformatf("mem_rd %0d %0d %0d %s", func, mmio_offset(func, nbytes), nbytes, prot));
endtask

function automatic longint dma_address(input int beats);
  longint page;
  page = longint'($urandom_range(1023)) << 12;
  if ($urandom_range(3) == 0) page = page | 64'h0000_0001_0000_0000;
  return page + longint'($urandom_range(64 - beats)) * (DATA_W / 8);
endfunction

task automatic dma_write(input int func, input int beats, input int id = -1);
  u_dma.write(id < 0 ? $urandom_range(15) : id, func, dma_address(beats), beats);
endtask

task automatic dma_read(input int func, input int beats, input int id = -1);
  u_dma.read(id < 0 ? $urandom_range(15) : id, func, dma_address(beats), beats);
endtask

task automatic set_mps(input int func, input int code);
  // keep the reset value of every other DEVCTL field
  host($sformatf("cfg_wr %0d 0x48 3 %0d", func, 32'h2910 & ~32'hE0 | code << 5));
endtask

// ----------------------------------------------------------------------------
// Enumeration of the PF and the VFs with SR-IOV enabled
// ----------------------------------------------------------------------------
task automatic test_enum();
  logic [31:0] value;
  int vfs;
  vfs = 6;
  apb_read(REG_ID, value);
  check(value == 32'h53504B01, $sformatf("ID register %08x", value));
  apb_read(REG_BUILD, value);
  check(value == py("build_word").atohex(), $sformatf("BUILD register %08x", value));

  // the PF's extended chain runs AER, SR-IOV, DOE, and a VF's is AER alone
  for (int offset = 0; offset < 'h1A0; offset += 4) host($sformatf("cfg_rd 0 %0d", offset));
  wait_idle();
  enumerate(vfs);
  for (int offset = 0; offset < 'h1A0; offset += 4) host($sformatf("cfg_rd 0 %0d", offset));
  wait_idle();
  for (int i = 0; i < 3; i++) begin
    int f;
    f = i == 0 ? 1 : (i == 1 ? 2 : vfs);
    for (int offset = 0; offset < 'h1A0; offset += 4) host($sformatf("cfg_rd %0d %0d", f, offset));
    wait_idle();
  end

  // a VF above NumVFs and a function past FUNC_N
  host($sformatf("cfg_rd %0d 0", vfs + 1));
  host($sformatf("cfg_wr %0d 4 3 4", vfs + 1));
  wait_idle();
  for (int f = 0; f <= vfs + 1; f++) check_if_status(f);
endtask

// ----------------------------------------------------------------------------
// Host MMIO to the PF and VFs in clear
// ----------------------------------------------------------------------------
task automatic test_mmio_clear();
  int funcs[4] = '{0, 1, 3, 6};
  int sizes[7] = '{4, 8, 12, 60, 64, 68, 128};
  enumerate(6);
  set_mps(0, 1);
  wait_idle();

  // one at a time, path idle, release latency checked
  foreach (funcs[i]) begin
    int f;
    f = funcs[i];
    for (int k = 0; k < 7; k++) begin
      mmio_write(f, sizes[k]);
      wait_idle();
      mmio_read(f, sizes[k]);
      wait_idle();
    end
  end
  mmio_write(0, 256);
  wait_idle();
  mmio_write(1, 4, "c", "fbe=6");
  mmio_write(1, 8, "c", "fbe=8 lbe=1");
  mmio_write(3, 16, "c", "fbe=12 lbe=3");
  mmio_write(3, 4, "c", "fbe=0");
  wait_idle();

  // rejected: outside every BAR, MSI-X region, VF above NumVFs
  host("mem_rd 0 0 8 c address=0x70000000");
  host("mem_wr 0 0 8 c address=0x70000000");
  host("mem_rd 0 0xF0000 8 c");
  host("mem_wr 0 0xF0000 8 c");
  host("mem_rd 1 0xE000 8 c");
  host("mem_rd 0 0 8 c address=0x90070000");
  wait_idle();

  // back to back with AXI latency and link gaps
  void'(py("set latency_check 0"));
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 20;
  u_mmio.ready_pct = 60;
  u_link.rx_gap_pct = 20;
  for (int n = 0; n < 120; n++) begin
    int f;
    f = funcs[$urandom_range(3)];
    if ($urandom_range(1)) mmio_write(f, 4 * $urandom_range(1, 32));
    else mmio_read(f, 4 * $urandom_range(1, 32));
  end
  wait_idle(60000);
endtask

// ----------------------------------------------------------------------------
// DMA in clear
// ----------------------------------------------------------------------------
task automatic test_dma_clear();
  enumerate(6);
  wait_idle();

  // one at a time, transmit latency checked
  for (int n = 0; n < 12; n++) begin
    dma_write(n % 2 ? 0 : 1 + n % 6, 1 + n % 8);
    wait_idle();
  end
  set_mps(2, 1);
  wait_idle();
  for (int n = 0; n < 6; n++) begin
    dma_write(2, 1 + 3 * n);
    wait_idle();
  end
  for (int n = 0; n < 12; n++) begin
    dma_read(n % 3, 1 + n);
    wait_idle();
  end

  // several IDs and reads interleaved, with R and B backpressure
  void'(py("set latency_check 0"));
  u_dma.r_ready_pct = 50;
  u_dma.b_ready_pct = 50;
  u_dma.w_gap_pct = 20;
  u_link.tx_ready_pct = 70;
  for (int n = 0; n < 60; n++) begin
    int f;
    f = $urandom_range(6);
    if ($urandom_range(1)) dma_write(f, $urandom_range(1, 16));
    else dma_read(f, $urandom_range(1, 16));
  end
  wait_idle(100000);

  // refused bursts: narrow size, function without Bus Master, VF past NumVFs
  u_dma.write(1, 0, 64'h1000, 2, 3);
  u_dma.read(2, 0, 64'h1000, 2, 3);
  u_dma.write(3, 7, 64'h2000, 1);
  u_dma.read(3, 9, 64'h2000, 1);
  wait_idle();
endtask

// ----------------------------------------------------------------------------
// One VF bound, locked and started on one stream, with clear traffic on the PF
// ----------------------------------------------------------------------------
task automatic test_stream();
  int stream, vf;
  int sizes[4] = '{4, 8, 64, 128};
  stream = 1;
  vf = 2;
  enumerate(6);
  stream_up(stream);
  check_stream_status(stream);
  bring_up(vf, stream);
  check_if_status(vf);

  // directed, latency checked
  for (int k = 0; k < 4; k++) begin
    mmio_write(vf, sizes[k], "o");
    wait_idle();
    if (k == 0) begin
      check_stream_status(stream);
      check_if_status(vf);
    end
    mmio_read(vf, sizes[k], "o");
    wait_idle();
  end
  for (int n = 0; n < 8; n++) begin
    dma_write(vf, 1 + n);
    wait_idle();
    dma_read(vf, 1 + n);
    wait_idle();
  end

  // both directions at once, clear traffic on the PF alongside
  void'(py("set latency_check 0"));
  u_mmio.latency_max = 10;
  u_link.rx_gap_pct = 10;
  u_link.tx_ready_pct = 80;
  for (int n = 0; n < 80; n++) begin
    case ($urandom_range(5))
      0: mmio_write(vf, 4 * $urandom_range(1, 32), "o");
      1: mmio_read(vf, 4 * $urandom_range(1, 32), "o");
      2: dma_write(vf, $urandom_range(1, 8));
      3: dma_read(vf, $urandom_range(1, 8));
      4: mmio_write(0, 4 * $urandom_range(1, 32));
      default: dma_read(0, $urandom_range(1, 8));
    endcase
  end
  wait_idle(100000);
  check_if_status(vf);
  check_if_status(0);
  check_stream_status(stream);
endtask

// ----------------------------------------------------------------------------
// LOCK with DMA reads outstanding, then a clear completion to the running VF
// ----------------------------------------------------------------------------
task automatic test_lock_drain();
  logic [31:0] value;
  int vf;
  vf = 3;
  enumerate(6);
  stream_up(1);
  fw_cmd(OP_BIND, vf, 1);

  cpl_pump = 0;
  for (int n = 0; n < 3; n++) dma_read(vf, 4 + 2 * n, n);
  wait_cycles(400);
  fw_cmd_issue(OP_LOCK, vf);
  void'(py($sformatf("set waiting %0d", 'h100 | vf)));
  wait_cycles(200);
  apb_read(REG_CMD_STATUS, value);
  check(value[0], "LOCK ended with DMA reads outstanding");
  apb_read(REG_IF_STATUS + 16'(4 * vf), value);
  check(value[13], $sformatf("IF_STATUS[%0d] does not show the wait (%08x)", vf, value));
  dma_write(vf, 1, 5);
  mmio_write(vf, 8, "c");
  wait_cycles(200);
  cpl_pump = 1;
  fw_cmd_wait();
  void'(py($sformatf("set waiting %0d", vf)));
  wait_idle();
  fw_cmd(OP_START, vf);
  check_if_status(vf);

  // a clear completion aimed at a stream read of the running function
  cpl_pump = 0;
  dma_read(vf, 2, 7);
  wait_cycles(400);
  host("cpl_take clear garbage");
  wait_cycles(200);
  cpl_pump = 1;
  wait_idle();
  check_if_status(vf);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Forged completion from another stream, TLP naming an unloaded key set
// ----------------------------------------------------------------------------
task automatic test_forge();
  enumerate(6);
  stream_up(1);
  stream_up(2);
  bring_up(1, 1);
  bring_up(2, 2);
  void'(py("set rcb 64"));

  cpl_pump = 0;
  dma_read(1, 8 * 64 / (DATA_W / 8), 3);
  wait_cycles(400);
  host("cpl_take");
  wait_cycles(100);
  host("cpl_take again garbage stream=2");
  host("cpl_take again garbage clear");
  wait_cycles(100);
  cpl_pump = 1;
  wait_idle();
  check_stream_status(1);
  check_stream_status(2);
  check_if_status(1);

  // key set 1 of stream 1 was never loaded
  host($sformatf("mem_wr 1 %0d 8 1 key_set=1", mmio_offset(1, 8)));
  wait_idle();
  check_stream_status(1);
  check_if_status(1);
  check_if_status(2);
  dma_write(1, 1);
  dma_read(1, 1);
  wait_idle();

  fw_cmd(OP_STREAM_OFF, 0, 1);
  fw_cmd(OP_UNLOCK, 1);
  check_if_status(1);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Traffic that the resets interrupt
// ----------------------------------------------------------------------------
task automatic mixed_traffic(input int count, input int vf);
  for (int n = 0; n < count; n++) begin
    case ($urandom_range(5))
      0: mmio_write(vf, 4 * $urandom_range(1, 16), "o");
      1: mmio_read(vf, 4 * $urandom_range(1, 16), "o");
      2: dma_write(vf, $urandom_range(1, 4));
      3: dma_read(vf, $urandom_range(1, 4));
      4: mmio_write(0, 4 * $urandom_range(1, 16));
      default: dma_read(0, $urandom_range(1, 4));
    endcase
  end
endtask

task automatic test_reset();
  logic [31:0] value;
  logic error;
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  u_mmio.latency_max = 8;
  mixed_traffic(40, 2);
  wait_cycles(150);

  // rst in mid-traffic, every partner reset with it
  rst <= 1;
  wait_cycles(6);
  void'(py("reset"));
  rst <= 0;
  host("cfg_rd 0 0");
  u_dma.read(1, 0, 64'h4000, 1);
  u_apb.transfer(0, REG_ID, 0, value, error, 1);
  check(value == 32'h53504B01 && !error, $sformatf("first APB read after rst: %08x", value));
  wait_idle();
  check_if_status(2);
  wait_zeroize();
  apb_read(REG_IRQ_STATUS, value);
  check(value[6], "zeroization after rst did not set IRQ_STATUS bit 6");

  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  mixed_traffic(30, 2);
  wait_idle(60000);
endtask

task automatic test_link_reset();
  logic [31:0] value;
  logic error;
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  u_mmio.latency_max = 8;
  mixed_traffic(40, 2);
  wait_cycles(150);

  // link_reset in mid-traffic; APB, DMA and MMIO partners keep running
  link_reset <= 1;
  void'(py("link_reset"));
  wait_cycles(6);
  link_reset <= 0;
  host("cfg_rd 0 0");
  host("mem_rd 0 0 8 c");
  u_dma.read(1, 0, 64'h4000, 1);
  u_apb.transfer(0, REG_IRQ_STATUS, 0, value, error, 1);
  check(value[7], $sformatf("IRQ_STATUS %08x misses link_reset", value));
  wait_idle(60000);
  check_if_status(2);
  check_stream_status(1);
  fw_cmd(OP_UNLOCK, 2);
  check_if_status(2);

  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  mixed_traffic(30, 2);
  wait_idle(60000);
endtask

// ----------------------------------------------------------------------------
// Transmit credits at zero, controller and AXI backpressure
// ----------------------------------------------------------------------------
task automatic test_credits();
  int sent_before;
  enumerate(6);
  wait_idle();
  void'(py("set latency_check 0"));
  u_link.tx_hold = 1;
  wait_cycles(20);
  sent_before = u_link.tx_received;
  for (int n = 0; n < 12; n++) dma_write(n % 3, 4);
  for (int n = 0; n < 12; n++) dma_read(n % 3, 2);
  wait_cycles(1500);
  check(u_link.tx_received - sent_before <= 32,
        $sformatf("%0d TLPs left with the credit limits held", u_link.tx_received - sent_before));
  u_link.tx_hold = 0;
  wait_idle(60000);

  u_link.tx_ready_pct = 25;
  u_dma.r_ready_pct = 30;
  u_dma.b_ready_pct = 30;
  u_mmio.ready_pct = 20;
  u_mmio.latency_min = 10;
  u_mmio.latency_max = 60;
  u_link.rx_gap_pct = 0;
  for (int n = 0; n < 120; n++) begin
    case ($urandom_range(3))
      0: mmio_write($urandom_range(3), 4 * $urandom_range(16, 32));
      1: mmio_read($urandom_range(3), 4 * $urandom_range(1, 32));
      2: dma_write($urandom_range(3), $urandom_range(1, 8));
      default: dma_read($urandom_range(3), $urandom_range(1, 8));
    endcase
  end
  wait_idle(200000);
endtask

// ----------------------------------------------------------------------------
// Special cases of the requirements
// ----------------------------------------------------------------------------
task automatic test_special();
  logic [31:0] value;
  enumerate(6);
  stream_up(1, 1);
  stream_up(2);
  bring_up(2, 1);
  bring_up(3, 1);
  bring_up(4, 2);

  // key-set switch in the beat that ends an old-key TLP, both directions
  host($sformatf("mem_wr 2 %0d 8 o", mmio_offset(2, 8)));
  void'(py("set host_set 257"));
  host($sformatf("mem_wr 2 %0d 8 o", mmio_offset(2, 8)));
  host($sformatf("mem_wr 2 %0d 8 o", mmio_offset(2, 8)));
  for (int n = 0; n < 6; n++) dma_write(2, 1);
  wait_cycles(30);
  fw_cmd(OP_KEYSET, 0, 1, 1);
  for (int n = 0; n < 6; n++) dma_write(3, 1);
  wait_idle();
  check_stream_status(1);

  // locked-field write and a trusted write to one function in one beat
  host("cfg_wr 2 4 3 0");
  host($sformatf("mem_wr 2 %0d 8 o", mmio_offset(2, 8)));
  host($sformatf("mem_wr 3 %0d 8 o", mmio_offset(3, 8)));
  host("cfg_wr 3 4 3 0");
  void'(py("purge 3"));
  wait_idle();
  check_if_status(2);
  check_if_status(3);
  dma_write(2, 1);
  wait_idle();

  // tag failure on the third completion of a four-completion read
  void'(py("set rcb 64"));
  cpl_pump = 0;
  dma_read(4, 256 / (DATA_W / 8), 9);
  wait_cycles(400);
  host("cpl_take");
  host("cpl_take");
  host("cpl_take bad_tag");
  wait_cycles(100);
  cpl_pump = 1;
  wait_idle();
  check_stream_status(2);
  check_if_status(4);
  void'(py("set rcb 0"));
endtask

task automatic test_counter_max();
  enumerate(6);
  for (int stream = 0; stream < 4; stream += 3) begin
    for (int dir = 0; dir < 2; dir++)
      for (int sub = 0; sub < 3; sub++)
        fw_key_known(dir, stream, sub, 0,
                     py($sformatf("key %0d %0d %0d 0 0xFFFFFFFFFFFFFFFE", dir, stream, sub)));
    fw_cmd(OP_STREAM_ON, 0, stream);
  end
  bring_up(5, 3);
  bring_up(6, 0);

  // transmit: the all-ones counter is used once, then the stream fails
  dma_write(5, 1);
  dma_write(5, 1);
  wait_idle();
  check_stream_status(3);
  dma_write(5, 1);
  wait_cycles(300);
  void'(py("tx_exhaust 3"));
  wait_idle();
  check_stream_status(3);
  check_if_status(5);

  // receive: the TLP after the all-ones counter fails the stream
  host($sformatf("mem_wr 6 %0d 8 o", mmio_offset(6, 8)));
  host($sformatf("mem_wr 6 %0d 8 o", mmio_offset(6, 8)));
  wait_idle();
  check_stream_status(0);
  host($sformatf("mem_wr 6 %0d 8 o", mmio_offset(6, 8)));
  wait_idle();
  check_stream_status(0);
  check_if_status(6);
endtask

// ----------------------------------------------------------------------------
// Cases of the interface review
// ----------------------------------------------------------------------------
task automatic test_review();
  logic [31:0] value;
  enumerate(6);

  // Every case here loads the receive path or backpressures AXI, while the
  // release latency limit holds only for an idle path.
  void'(py("set latency_check 0"));
  stream_up(1);
  stream_up(2);

  // LOCK of a VF while a PF reset is pending, held by the PF scrub
  bring_up(4, 2);
  fw_cmd(OP_BIND, 6, 2);
  check_if_status(6);
  scrub_hold[0] = 1;
  host("cfg_wr 0 0x48 3 43280");
  wait_idle();
  check_if_status(0);
  check_if_status(4);
  fw_cmd(OP_LOCK, 6);
  scrub_hold[0] = 0;
  for (int polls = 0; polls < 2000; polls++) begin
    apb_read(REG_IF_STATUS, value);
    if (!value[3]) break;
  end
  check(!value[3], "PF reset never finished");
  void'(py("flr_done 0"));
  check_if_status(0);
  check_if_status(4);
  host("cfg_rd 0 0x148");
  host("cfg_rd 0 0x04");
  wait_idle();
  fw_cmd(OP_UNLOCK, 4);
  fw_cmd(OP_STREAM_OFF, 0, 2);
  stream_up(2);
  enumerate(6);

  // quiescence with requests buffered behind a slow MMIO target
  fw_cmd(OP_BIND, 1, 1);
  u_mmio.ready_pct = 10;
  u_mmio.latency_min = 40;
  u_mmio.latency_max = 80;
  for (int n = 0; n < 8; n++) mmio_write(1, 64);
  wait_cycles(40);
  fw_cmd(OP_LOCK, 1);
  check(py("idle") == "idle" && !u_mmio.busy(), "LOCK ended with writes still buffered");
  u_mmio.ready_pct = 100;
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 4;
  fw_cmd(OP_START, 1);
  wait_idle();

  // write filter decisions from the write data
  host("cfg_wr 1 0x48 3 10512");
  host("cfg_wr 1 0x48 1 10527");
  host("cfg_rd 1 0x48");
  wait_idle();
  check_if_status(1);
  host("cfg_wr 1 0x48 1 10544");
  wait_idle();
  check_if_status(1);

  // Initiate FLR in ERROR resets the registers and keeps ERROR and the fence
  host("cfg_wr 1 0x48 3 43280");
  host("cfg_rd 1 0x48");
  host("cfg_rd 1 0x04");
  wait_idle();
  check_if_status(1);
  fw_cmd(OP_UNLOCK, 1);
  check_if_status(1);

  // PF SR-IOV write with two VFs locked and the PF unlocked
  bring_up(2, 1);
  bring_up(3, 1);
  host($sformatf("cfg_wr 0 0x164 15 %0d", VF_BAR[31:0] + 32'h0100_0000));
  host("cfg_rd 0 0x164");
  wait_idle();
  check_if_status(0);
  check_if_status(2);
  check_if_status(3);
  fw_cmd(OP_UNLOCK, 2);
  fw_cmd(OP_UNLOCK, 3);

  // completions of an ERROR function after its stream is torn down
  bring_up(4, 2);
  u_mmio.latency_min = 200;
  u_mmio.latency_max = 300;
  for (int n = 0; n < 3; n++) mmio_read(4, 16, "o");
  wait_cycles(60);
  fw_cmd(OP_FAIL, 4);
  fw_cmd(OP_STREAM_OFF, 0, 2);
  wait_idle();
  check_if_status(4);
  fw_cmd(OP_UNLOCK, 4);
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 4;

  // zeroize with stream traffic in flight
  bring_up(5, 1);
  mixed_traffic(20, 5);
  wait_cycles(40);
  fw_cmd(OP_ZEROIZE, 0);
  void'(py("zeroized"));
  wait_idle(60000);
  host($sformatf("mem_wr 5 %0d 8 o", mmio_offset(5, 8)));
  wait_idle();
  check_stream_status(1);
  check_if_status(5);

  // a completion never passes a posted write
  u_mmio.latency_min = 150;
  u_mmio.latency_max = 200;
  cpl_pump = 0;
  dma_read(0, 2, 4);
  wait_cycles(300);
  for (int n = 0; n < 4; n++) mmio_write(0, 8);
  cpl_pump = 1;
  wait_idle();

  wait_idle();
endtask
