// ============================================================================
// spk_tb_tests_corner.svh : error logs, lock races, framing, late completions
// ============================================================================

localparam logic [31:0] DEVCTL_RESET = 32'h2910;
localparam logic [31:0] DEVCTL_EXT_TAG = 32'h0100;

// ----------------------------------------------------------------------------
// Header log of MMIO reads that end in error and of table accesses
// ----------------------------------------------------------------------------
// The VF BAR is placed above 4 GiB, so a VF's requests carry 4 DW headers
localparam longint HIGH_VF_BAR = 64'h0000_0040_0000_0000;

task automatic enumerate_high_vf_bar(input int num_vfs);
  host($sformatf("cfg_wr 0 0x10 15 %0d", PF_BAR[31:0]));
  host("cfg_wr 0 0x14 15 0");
  host("cfg_wr 0 0x04 3 6");
  host($sformatf("cfg_wr 0 0x150 3 %0d", num_vfs));
  host($sformatf("cfg_wr 0 0x164 15 %0d", HIGH_VF_BAR[31:0]));
  host($sformatf("cfg_wr 0 0x168 15 %0d", HIGH_VF_BAR[63:32]));
  host("cfg_wr 0 0x148 3 9");
  wait_idle();
  for (int f = 1; f <= num_vfs; f++) host($sformatf("cfg_wr %0d 0x04 3 4", f));
  wait_idle();
endtask

task automatic header_case(input int func, input string request, input logic [1:0] resp = 2'b00);
  if (resp != 2'b00) begin
    u_mmio.r_error_resp = resp;
    u_mmio.r_error_skip = 0;
    u_mmio.r_error_count = 1;
  end
  host(request);
  wait_idle();
  check(u_mmio.r_error_count == 0, $sformatf("MMIO read error never answered: %s", request));
  aer_check(func);
endtask

task automatic test_aer_mmio_header();
  int table_pf, table_vf;
  enumerate_high_vf_bar(2);
  table_pf = msix_table(0);
  table_vf = msix_table(1);
  check(py("bar 1") == $sformatf("%0x", HIGH_VF_BAR), $sformatf("VF 1 BAR0 at %s", py("bar 1")));

  // SLVERR ends a one-DW read with CA, DECERR with UR
  header_case(0, "mem_rd 0 0x6038 4 c", 2'b10);
  header_case(1, "mem_rd 1 0x6038 4 c", 2'b10);
  header_case(0, "mem_rd 0 0x2100 8 c", 2'b11);
  header_case(1, "mem_rd 1 0x2100 8 c", 2'b11);

  // an error on a later block of a longer read
  u_mmio.r_error_resp = 2'b10;
  u_mmio.r_error_skip = 1;
  u_mmio.r_error_count = 1;
  host("mem_rd 1 0x3000 128 c");
  wait_idle();
  aer_check(1);

  // table accesses of the wrong size, read and write
  header_case(0, $sformatf("mem_rd 0 %0d 12 c", table_pf));
  header_case(1, $sformatf("mem_rd 1 %0d 12 c", table_vf + 16));
  header_case(0, $sformatf("mem_wr 0 %0d 12 c", table_pf + 32));
  header_case(1, $sformatf("mem_wr 1 %0d 8 c", table_vf + 4));
endtask

// ----------------------------------------------------------------------------
// Configuration write against LOCK of its function
// ----------------------------------------------------------------------------
// The outcome of a write accepted between the CMD write and the fall of busy
// is free. The model takes it from the write's completion and checks IF_STATUS
// and the DEVCTL read that follow. It holds no snapshot, so the outcome is
// judged here from the registers as well.
longint race_offer = -1;
longint race_cmd = -1;
logic [15:0] race_addr = REG_CMD;

always @(posedge clk) begin
  if (race_offer < 0 && s_rx_valid && s_rx_sop[0] && s_rx_data[7:0] == 8'h44)
    race_offer = longint'(cycle);
  if (race_cmd < 0 && s_apb_psel && !s_apb_penable && s_apb_pwrite && s_apb_paddr == race_addr)
    race_cmd = longint'(cycle);
end

task automatic race_setup();
  apply_reset();
  wait_zeroize();
  enumerate(6);
  stream_up(0);
  fw_cmd(OP_BIND, 2, 0);
  wait_idle();
endtask

// The CfgWr0 and the APB write start lead cycles apart. Returns the cycles
// from the cycle the write is offered on s_rx to the APB setup phase.
task automatic race_start(input int lead, input string write, input logic [15:0] addr,
                          input logic [31:0] data, input string model_cmd,
                          output longint offset);
  race_offer = -1;
  race_cmd = -1;
  race_addr = addr;
  fork
    begin
      if (lead < 0) wait_cycles(-lead);
      host(write);
    end
    begin
      if (lead > 0) wait_cycles(lead);
      if (model_cmd != "") void'(py(model_cmd));
      apb_write(addr, data);
    end
  join
  wait (race_offer >= 0 && race_cmd >= 0);
  offset = race_cmd - race_offer;
endtask

task automatic race_snap_word(input int func, input int word, output logic [31:0] value);
  apb_write(REG_SNAP_SEL, 32'(func) | 32'(word) << 16);
  apb_read(REG_SNAP_DATA, value);
endtask

// One round from rst. A rehearsal with a write that changes nothing (VF 3's
// DEVCTL at its reset value) and an IRQ_ENABLE write gives the lead, then CMD
// = LOCK of VF 2 starts offset cycles after the racing write is offered.
task automatic race_round(input int offset);
  logic [31:0] cmd_status, if_status, snap, devctl, written;
  string expected;
  longint seen;
  int lead, polls;
  bit applied;
  written = DEVCTL_RESET ^ DEVCTL_EXT_TAG;
  race_setup();
  lead = offset;
  race_start(lead, $sformatf("cfg_wr 3 0x48 3 %0d", DEVCTL_RESET), REG_IRQ_ENABLE, 0, "", seen);
  lead += offset - int'(seen);
  wait_idle();

  race_start(lead, $sformatf("cfg_wr 2 0x48 3 %0d", written), REG_CMD,
             32'(OP_LOCK) | 32'd2 << 8, $sformatf("cmd %0d 2 0 0", OP_LOCK), seen);
  check(seen == offset, $sformatf("LOCK race: CMD started %0d cycles after the write, meant %0d",
                                  seen, offset));
  polls = 0;
  do begin
    apb_read(REG_CMD_STATUS, cmd_status);
    polls++;
  end while (cmd_status[0] && polls < 2000);
  expected = py($sformatf("cmd_done %0d", cmd_status[7:4]));
  check(cmd_status[7:4] == expected.atoi(),
        $sformatf("LOCK race offset %0d: LOCK ended with status %0d, expected %s", offset,
                  cmd_status[7:4], expected));
  wait_idle(4000);
  check_if_status(2);
  apb_read(REG_IF_STATUS + 16'd8, if_status);
  race_snap_word(2, 1, snap);
  host("cfg_rd 2 0x48");
  wait_idle(4000);
  void'($sscanf(py("last_cpl_data"), "%h", devctl));

  applied = if_status[1:0] != 2'd3;
  $display("LOCK race offset %0d: CMD_STATUS %08x IF_STATUS[2] %08x DEVCTL %04x snapshot word 1 %08x, write %s",
           offset, cmd_status, if_status, devctl[15:0], snap,
           applied ? "taken as applied" : "taken as filtered as locked");
  check(!cmd_status[0], $sformatf("LOCK race offset %0d: LOCK never ended", offset));
  if (applied) begin
    check(cmd_status[7:4] == 0 && cmd_status[11:8] == OP_LOCK && if_status[1:0] == 2'd1,
          $sformatf("LOCK race offset %0d: CMD_STATUS %08x IF_STATUS %08x, expected LOCK OK and CONFIG_LOCKED",
                    offset, cmd_status, if_status));
    check(devctl[15:0] == written[15:0] && snap[15:4] == written[15:4],
          $sformatf("LOCK race offset %0d: DEVCTL %04x snapshot word 1 %08x, expected the write %04x in both",
                    offset, devctl[15:0], snap, written[15:0]));
  end else begin
    check(if_status[18:16] == 3'd1 && cmd_status[11:8] == OP_LOCK
          && (cmd_status[7:4] == 0 || cmd_status[7:4] == 1),
          $sformatf("LOCK race offset %0d: CMD_STATUS %08x IF_STATUS %08x, expected ERROR cause 1",
                    offset, cmd_status, if_status));
    check(devctl[15:0] == DEVCTL_RESET[15:0]
          && (cmd_status[7:4] != 0 || snap[15:4] == DEVCTL_RESET[15:4]),
          $sformatf("LOCK race offset %0d: DEVCTL %04x snapshot word 1 %08x, expected %04x in both",
                    offset, devctl[15:0], snap, DEVCTL_RESET[15:0]));
  end
endtask

task automatic test_lock_cfg_race();
  for (int offset = 2; offset >= -6; offset--) race_round(offset);
endtask

// ----------------------------------------------------------------------------
// Stream write whose frame disagrees with its Length
// ----------------------------------------------------------------------------
// The counter of stream 0's posted sub-stream is tracked here, so that the
// malformed write carries the counter that the stream expects next.
longint frame_counter;

task automatic frame_stream_up();
  string answer;
  string field[$];
  for (int dir = 0; dir < 2; dir++)
    for (int sub = 0; sub < 3; sub++) begin
      answer = py($sformatf("key %0d 0 %0d 0", dir, sub));
      if (dir == 0 && sub == 0) begin
        words(answer, field);
        void'($sscanf(field[1], "%h", frame_counter));
      end
      fw_key_known(dir, 0, sub, 0, answer);
    end
  fw_cmd(OP_STREAM_ON, 0, 0);
endtask

function automatic string hex_byte(input int value);
  return $sformatf("%02x", value & 'hFF);
endfunction

// A stream MWr of 16 DW to VF 1 at offset, delta bytes off its framing. Its
// payload and tag are random, because the parser drops it before its tag.
function automatic string frame_bad(input int offset, input int delta);
  string text;
  longint address;
  int bytes;
  void'($sscanf(py("bar 1"), "%h", address));
  address += offset;
  text = {"9e000000", $sformatf("%016x", frame_counter)};
  text = {text, "40000010", "000000ff", $sformatf("%08x", address[31:0])};
  bytes = 64 + 16 + delta;
  for (int i = 0; i < bytes; i++) text = {text, hex_byte($urandom_range(255))};
  return text;
endfunction

// The log of the PF is read and cleared as aer_check does, with short waits,
// so that a case that fails does not hold up the others
task automatic frame_log_check();
  logic [31:0] value;
  string expected;
  wait_idle(2000);
  aer_read(0);
  wait_idle(2000);
  apb_read(REG_IRQ_STATUS, value);
  expected = py("aer_event clear");
  check(value[9] == (expected == "1"), $sformatf("IRQ_STATUS %08x, AER event expected %s",
                                                 value, expected));
  apb_write(REG_IRQ_STATUS, 32'h200);
  host($sformatf("cfg_wr 0 0x104 15 0x%08x", 32'hFFFF_FFFF));
  host($sformatf("cfg_wr 0 0x04 8 0x%08x", 32'hF800_0000));
  host($sformatf("cfg_wr 0 0x48 4 0x%08x", 32'h000E_0000));
  wait_idle(2000);
  aer_read(0);
  wait_idle(2000);
endtask

task automatic frame_case(input int delta, input bit back_to_back);
  int offset;
  offset = 256 * $urandom_range(1, 15);
  $display("frame case: Length 16 DW, frame %0d bytes off, correct write %s", delta,
           back_to_back ? "right behind" : "after the log is read");
  host({"raw ", frame_bad(offset, delta)});
  if (!back_to_back) frame_log_check();
  host($sformatf("mem_wr 1 %0d 64 o counter=0x%016x", offset + 64, frame_counter));
  frame_counter++;
  frame_log_check();
  check_stream_status(0);
  check_if_status(1);
endtask

// Each case starts from rst, so that every frame is judged on its own
task automatic frame_setup();
  apply_reset();
  wait_zeroize();
  enumerate(6);
  frame_stream_up();
  bring_up(1, 0);
  wait_idle();
endtask

task automatic test_stream_frame();
  int deltas[5] = '{-4, -8, -20, 4, 8};
  foreach (deltas[i]) begin
    frame_setup();
    frame_case(deltas[i], 0);
    frame_setup();
    frame_case(deltas[i], 1);

    // the sub-stream goes on after the case
    host($sformatf("mem_wr 1 %0d 16 o counter=0x%016x", 4096, frame_counter));
    frame_counter++;
    wait_idle(2000);
    check_stream_status(0);
    check_if_status(1);
  end
endtask

// ----------------------------------------------------------------------------
// Completions after an error status ended a held read of four beats
// ----------------------------------------------------------------------------
// One 4-beat read of func with its R beats held, ended by the completion
// ending. 100 cycles later the host sends its first CplD of 64 bytes, a copy
// of the CA completion, the CplD of the rest and a copy of a CRS completion.
task automatic held_case(input int func, input string ending);
  longint base;
  u_dma.r_ready_pct = 0;
  cpl_pump = 0;
  void'(py("cpl_cuts 64"));
  base = dma_address(4) & ~longint'(511);
  u_dma.read($urandom_range(15), func, base, 4);
  wait_cycles(300);
  void'(py("cpl_cuts"));
  end_tags_check(1, "before the ending completion");

  rx_cpl($sformatf("func=%0d %s copy", func, ending));
  while (u_link.busy()) @(posedge clk);
  wait_cycles(100);
  rx_cpl($sformatf("func=%0d", func));
  rx_cpl($sformatf("func=%0d status=4 copy", func));
  rx_cpl($sformatf("func=%0d", func));
  rx_cpl($sformatf("func=%0d again status=2 copy", func));
  end_held_wait(0);
  end_tags_check(1, "with the R beats held");
  end_held_aer_check(func, 0);

  // SLVERR beats leave and the tag retires
  u_dma.r_ready_pct = 100;
  cpl_pump = 1;
  wait_idle();
  end_tags_check(0, "after the R beats");
  aer_check(func);
endtask

// VF 2 reads unlocked with Bus Master Enable, VF 3 in RUN on stream 1
task automatic test_cpl_end_held();
  enumerate(6);
  stream_up(1);
  bring_up(3, 1);
  void'(py("set rcb 256"));
  void'(py("set latency_check 0"));

  // UR, CA and a reserved status end the read
  held_case(2, "status=1");
  held_case(2, "status=4");
  held_case(2, "status=5");
  held_case(3, "status=1");
  held_case(3, "status=6");
  check_stream_status(1);
  check_if_status(2);
  check_if_status(3);
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit corner_test(input string name);
  case (name)
    "top-aer-mmio-header", "top-aer-mmio-header-small", "top-lock-cfg-race",
    "top-lock-cfg-race-small", "top-stream-frame", "top-stream-frame-small",
    "top-cpl-end-held", "top-cpl-end-held-small":
      return 1;
    default: return 0;
  endcase
endfunction

task automatic run_test_corner(input string name);
  case (name)
    "top-aer-mmio-header", "top-aer-mmio-header-small": test_aer_mmio_header();
    "top-lock-cfg-race", "top-lock-cfg-race-small": test_lock_cfg_race();
    "top-stream-frame", "top-stream-frame-small": test_stream_frame();
    "top-cpl-end-held", "top-cpl-end-held-small": test_cpl_end_held();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
