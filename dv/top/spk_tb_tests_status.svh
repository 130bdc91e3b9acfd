// ============================================================================
// spk_tb_tests_status.svh : lock snapshots, key load status, DOE interrupt
// ============================================================================

localparam logic [15:0] REG_SNAP_SEL = 16'h0200;
localparam logic [15:0] REG_SNAP_DATA = 16'h0204;

// The host sends its configuration requests on this bus, which LOCK captures
localparam logic [31:0] SNAP_BUS = 32'h02;

function automatic bit status_test(input string name);
  case (name)
    "top-snap-unlocked", "top-snap-unlocked-small", "top-key-refused", "top-key-refused-small",
        "top-doe-no-response", "top-doe-no-response-small":
      return 1;
    default: return 0;
  endcase
endfunction

// ----------------------------------------------------------------------------
// Lock snapshots
// ----------------------------------------------------------------------------
function automatic logic [31:0] cfg_value(input int func, input int offset);
  string field[$];
  logic [31:0] value;
  words(py($sformatf("cfg_expect %0d %0d", func, offset)), field);
  void'($sscanf(field[0], "%h", value));
  return value;
endfunction

// The eight words as LOCK must record them, built from the model's registers
task automatic snap_expected(input int func, output logic [31:0] word[8]);
  logic [31:0] command, sriov_ctrl;
  logic [63:0] base;
  bit mse;
  command = cfg_value(func, 'h04);
  sriov_ctrl = cfg_value(0, 'h148);
  mse = func == 0 ? command[1] : sriov_ctrl[3];
  void'($sscanf(py($sformatf("bar %0d", func)), "%h", base));
  word[0] = SNAP_BUS | 32'(mse) << 8 | 32'(command[2]) << 9 | cfg_value(func, 'h98) << 16;
  word[1] = cfg_value(func, 'h48) & 32'hFFF0 | (cfg_value(func, 'h68) & 32'h1F) << 16;
  word[2] = func == 0 ? cfg_value(0, 'h10) : base[31:0] | cfg_value(0, 'h164) & 32'hF;
  word[3] = func == 0 ? cfg_value(0, 'h14) : base[63:32];
  word[4] = sriov_ctrl & 32'hFFFF | (cfg_value(0, 'h150) & 32'hFFFF) << 16;
  word[5] = cfg_value(0, 'h160);
  word[6] = cfg_value(0, 'h164);
  word[7] = cfg_value(0, 'h168);
endtask

task automatic snap_read(input int func, input int index, output logic [31:0] value);
  apb_write(REG_SNAP_SEL, 32'(index) << 16 | 32'(func));
  apb_read(REG_SNAP_DATA, value);
endtask

task automatic snap_check_zero(input int func, input string when, inout int nonzero);
  for (int index = 0; index < 8; index++) begin
    logic [31:0] value;
    snap_read(func, index, value);
    if (value != 0) nonzero++;
    check(value == 0, $sformatf("%s: SNAP_DATA of function %0d word %0d is %08x, expected 0",
                                when, func, index, value));
  end
endtask

task automatic snap_check(input int func, input logic [31:0] word[8], input string when);
  for (int index = 0; index < 8; index++) begin
    logic [31:0] value;
    snap_read(func, index, value);
    check(value == word[index],
          $sformatf("%s: SNAP_DATA of function %0d word %0d is %08x, expected %08x", when, func,
                    index, value, word[index]));
  end
endtask

task automatic test_snap_unlocked();
  int funcs[4];
  int nonzero;
  logic [31:0] value;
  logic [31:0] expected[4][8];
  funcs = '{0, 1, FUNC_N / 2, FUNC_N - 1};
  void'(py($sformatf("set bus %0d", SNAP_BUS)));

  // after rst over random RAM content
  nonzero = 0;
  foreach (funcs[i]) snap_check_zero(funcs[i], "after rst", nonzero);
  $display("snapshot words nonzero after rst: %0d of 32", nonzero);
  snap_read(FUNC_N, 0, value);
  check(value == 0, $sformatf("SNAP_DATA of function FUNC_N reads %08x", value));
  snap_read(0, 8, value);
  check(value == 0, $sformatf("SNAP_DATA word 8 reads %08x", value));

  // LOCK records each function, others stay zero
  enumerate(FUNC_N - 1);
  set_mps(1, 1);
  host("cfg_wr 0 0x14 15 0x12");
  wait_idle();
  stream_up(1);
  foreach (funcs[i]) begin
    fw_cmd(OP_BIND, funcs[i], 1);
    fw_cmd(OP_LOCK, funcs[i]);
    snap_expected(funcs[i], expected[i]);
  end
  foreach (funcs[i]) snap_check(funcs[i], expected[i], "after LOCK");
  nonzero = 0;
  snap_check_zero(2, "never locked", nonzero);
  snap_check_zero(FUNC_N / 2 + 1, "never locked", nonzero);

  // link_reset keeps the snapshots and the lock generations
  link_reset <= 1;
  void'(py("link_reset"));
  wait_cycles(4);
  link_reset <= 0;
  wait_idle();
  foreach (funcs[i]) snap_check(funcs[i], expected[i], "after link_reset");
  foreach (funcs[i]) begin
    check_if_status(funcs[i]);
    fw_cmd(OP_UNLOCK, funcs[i]);
  end
  wait_zeroize();

  // rst clears them again
  rst <= 1;
  wait_cycles(4);
  void'(py("reset"));
  rst <= 0;
  @(posedge clk);
  wait_zeroize();
  nonzero = 0;
  foreach (funcs[i]) snap_check_zero(funcs[i], "after the second rst", nonzero);
endtask

// ----------------------------------------------------------------------------
// KEY_STATUS after a refused KEY_CTL write
// ----------------------------------------------------------------------------
// Each case starts after an accepted load, so KEY_STATUS bit 1 is clear. The
// first poll begins its setup phase two cycles after the write's access phase.
localparam logic [31:0] KEY_CTL_REFUSED = 32'h100;

task automatic key_refused_start();
  wait_zeroize();
  fw_key(0, 1, 0, 0);
  apb_write(REG_IRQ_STATUS, 32'h3FF);
endtask

// KEY_STATUS polled back to back. refused is set when the load was refused,
// as IRQ_STATUS shows after the polls.
task automatic key_status_polls(input string what, input bit must_refuse);
  logic [31:0] status, irq_status;
  bit shown, fault;
  int polls;
  logic [31:0] fault_value;
  int fault_poll;
  shown = 0;
  fault = 0;
  for (polls = 0; polls < 30 && !shown; polls++) begin
    apb_read(REG_KEY_STATUS, status);
    if (status[1]) shown = 1;
    else if (!status[0] && !fault) begin
      fault = 1;
      fault_value = status;
      fault_poll = polls;
    end
    if (!status[0] && !status[1]) break;
  end
  apb_read(REG_IRQ_STATUS, irq_status);
  $display("%s: KEY_STATUS %08x after %0d polls, IRQ_STATUS %08x", what, status, polls,
           irq_status);
  if (must_refuse)
    check(irq_status[2] && !irq_status[1],
          $sformatf("%s: IRQ_STATUS %08x, expected the refusal in bit 2", what, irq_status));
  if (irq_status[2])
    check(!fault && shown,
          $sformatf("%s: KEY_STATUS %08x at poll %0d shows neither a load nor a refusal, while IRQ_STATUS %08x has the refusal",
                    what, fault ? fault_value : status, fault ? fault_poll : polls, irq_status));
  else
    check(irq_status[1], $sformatf("%s: IRQ_STATUS %08x shows no end of the load", what,
                                   irq_status));
endtask

// STATUS bit 1 polled back to back, then KEY_STATUS as firmware reads it next
task automatic status_polls(input string what, input bit must_refuse);
  logic [31:0] status, key_status, irq_status;
  int polls;
  for (polls = 0; polls < 30; polls++) begin
    apb_read(REG_STATUS, status);
    if (!status[1]) break;
  end
  apb_read(REG_KEY_STATUS, key_status);
  apb_read(REG_IRQ_STATUS, irq_status);
  $display("%s: STATUS %08x after %0d polls, KEY_STATUS %08x, IRQ_STATUS %08x", what, status,
           polls, key_status, irq_status);
  if (must_refuse)
    check(irq_status[2] && !irq_status[1],
          $sformatf("%s: IRQ_STATUS %08x, expected the refusal in bit 2", what, irq_status));
  if (irq_status[2])
    check(key_status[1] && !key_status[0],
          $sformatf("%s: STATUS %08x shows no load, then KEY_STATUS %08x shows no refusal",
                    what, status, key_status));
endtask

// The KEY_CTL access phase falls in cycle offset of link_reset, counted from 0
task automatic key_refused_link_reset(input int offset, input bit by_status);
  string what;
  what = $sformatf("KEY_CTL %0d cycles into link_reset, %s polled", offset,
                   by_status ? "STATUS" : "KEY_STATUS");
  key_refused_start();
  @(posedge clk);
  fork
    begin
      wait_cycles(2);
      link_reset <= 1;
      void'(py("link_reset"));
    end
    begin
      wait_cycles(offset);
      apb_write(REG_KEY_CTL, KEY_CTL_REFUSED);
    end
  join
  if (by_status) status_polls(what, 1);
  else key_status_polls(what, 1);
  link_reset <= 0;
  @(posedge clk);
endtask

// The KEY_CTL access phase begins gap cycles after that of the CMD_STATUS
// read that shows the ZEROIZE ended
task automatic key_refused_zeroize(input int gap, input bit by_status);
  string what;
  what = $sformatf("KEY_CTL %0d cycles after ZEROIZE, %s polled", gap,
                   by_status ? "STATUS" : "KEY_STATUS");
  key_refused_start();
  fw_cmd(OP_ZEROIZE, 0);
  void'(py("zeroized"));
  wait_cycles(gap - 3);
  apb_write(REG_KEY_CTL, KEY_CTL_REFUSED);
  if (by_status) status_polls(what, 0);
  else key_status_polls(what, 0);
endtask

task automatic test_key_refused();
  int offsets[3] = '{0, 3, 40};
  int gaps[2] = '{4, 60};
  for (int by_status = 0; by_status < 2; by_status++) begin
    foreach (offsets[i]) key_refused_link_reset(offsets[i], by_status);
    foreach (gaps[i]) key_refused_zeroize(gaps[i], by_status);
  end

  // a load is accepted again and clears the refusal
  key_refused_start();
  begin
    logic [31:0] status;
    apb_read(REG_KEY_STATUS, status);
    check(status[2:0] == 0, $sformatf("KEY_STATUS %08x after an accepted load", status));
  end
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// DOE Send without a response
// ----------------------------------------------------------------------------
// Busy clears on a Send with DOE_RSP_LEN 0, which sets Interrupt Status and
// requests PF vector 0 although no Data Object Ready follows.
task automatic test_doe_no_response();
  int seen;
  logic [31:0] expected;
  enumerate(2);
  msix_entry(0, 0, 0);
  msix_control(0, 1, 0);
  host("cfg_wr 0 0x188 1 2");
  host("cfg_wr 0 0x18C 1 2");
  msix_settle();
  doe_host_status();
  seen = msix_seen();

  for (int round = 0; round < 2; round++) begin
    doe_object(3);
    doe_go();
    doe_fw_event();
    doe_fw_state();
    doe_fw_reads(3);
    doe_fw_write(REG_DOE_RSP_LEN, 0);
    doe_fw_write(REG_DOE_CTL, 1);
    msix_settle();
    doe_fw_state();
    void'($sscanf(py("cfg_expect 0 0x18C"), "%h", expected));
    check(expected == 32'h2, $sformatf("model PCI_DOE_STATUS %08x after Send without a response",
                                       expected));
    doe_host_status();
    check(msix_seen() == seen + 1,
          $sformatf("round %0d: %0d MSI-X messages after Send without a response, expected %0d",
                    round, msix_seen(), seen + 1));
    seen = msix_seen();
    host("cfg_wr 0 0x18C 1 2");
    wait_idle();
  end

  // an exchange with a response still raises the vector
  doe_exchange(4, 2);
  check(msix_seen() == seen + 1, $sformatf("%0d MSI-X messages after an exchange, expected %0d",
                                           msix_seen(), seen + 1));
endtask

task automatic run_test_status(input string name);
  case (name)
    "top-snap-unlocked", "top-snap-unlocked-small": test_snap_unlocked();
    "top-key-refused", "top-key-refused-small": test_key_refused();
    "top-doe-no-response", "top-doe-no-response-small": test_doe_no_response();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
