// ============================================================================
// spk_tb_tests_aer_write.svh : header log of MMIO writes with an error response
// ============================================================================

function automatic bit aer_write_test(input string name);
  return name == "top-aer-mmio-write" || name == "top-aer-mmio-write-small";
endfunction

// ----------------------------------------------------------------------------
// Error responses on B
// ----------------------------------------------------------------------------
localparam int AER_WRITE_OKAY   = 0;
localparam int AER_WRITE_SLVERR = 2;
localparam int AER_WRITE_DECERR = 3;
localparam int AER_COMP_ABORT   = 15;
localparam int AER_UNSUP        = 20;

// The host writes with requester ID 0x0008 and tag 0, so DW 1 of every header
// below reads 000800FF for a write of whole DWs
localparam string AER_WRITE_RID = "requester=8";

// Every write uses AWID 0, so B responses return in AW order and the
// function of each is taken from the AW queue
int aer_write_b_errors = 0;
longint aer_write_b_last[FUNC_N];
int aer_write_aw_func[$];

initial foreach (aer_write_b_last[f]) aer_write_b_last[f] = -1;

always @(posedge clk) begin
  if (rst) begin
    aer_write_aw_func.delete();
  end else begin
    if (m_mmio_awvalid && m_mmio_awready) aer_write_aw_func.push_back(int'(m_mmio_awuser));
    if (m_mmio_bvalid && m_mmio_bready && aer_write_aw_func.size() != 0) begin
      int func;
      func = aer_write_aw_func.pop_front();
      if (m_mmio_bresp != 2'b00 && func < FUNC_N) begin
        aer_write_b_errors++;
        aer_write_b_last[func] = longint'(cycle);
      end
    end
  end
end

// ----------------------------------------------------------------------------
// Checks
// ----------------------------------------------------------------------------
// The model's first error of the function must be settled, with the given
// pointer, and equal to the given header when it is not empty
function automatic string aer_write_expect(input int func, input int pointer,
                                           input string header, input string what);
  string expected;
  expected = py($sformatf("aer_expect %0d", func));
  check(expected != "free", $sformatf("%s: the model leaves the first error of function %0d open",
                                      what, func));
  if (header != "")
    check(expected == $sformatf("%0d %s", pointer, header),
          $sformatf("%s: the model expects %s for function %0d, the specification %0d %s", what,
                    expected, func, pointer, header));
  else
    check(expected.substr(0, 2) == $sformatf("%0d ", pointer),
          $sformatf("%s: the model expects %s for function %0d, first error %0d", what, expected,
                    func, pointer));
  return expected;
endfunction

// Status, First Error Pointer and header log read back and judged by the
// model, which then follows what was read
task automatic aer_write_read(input int func, input string what);
  string answer;
  foreach (RANDOM_AER_DWS[k]) begin
    answer = py($sformatf("aer_rd %0d %0d", func, RANDOM_AER_DWS[k]));
    check(answer != "none" && answer != "error",
          $sformatf("%s: AER of function %0d cannot be read", what, func));
    if (answer == "none" || answer == "error") return;
    u_link.push(answer);
  end
  wait_idle();
  answer = py($sformatf("aer_seen %0d", func));
  check(answer == "ok", $sformatf("%s: AER of function %0d: %s (its last error B at cycle %0d)",
                                  what, func, answer, aer_write_b_last[func]));
endtask

// One write answered with resp, the function's first error
task automatic aer_write_case(input int func, input string request, input int resp,
                              input string header, input string what);
  int errors;
  errors = aer_write_b_errors;
  void'(py($sformatf("mmio_b_plan %0d", resp)));
  host($sformatf("%s %s", request, AER_WRITE_RID));
  wait_idle();
  check(aer_write_b_errors == errors + 1, $sformatf("%s: %0d error responses on B, expected 1",
                                                    what, aer_write_b_errors - errors));
  void'(aer_write_expect(func, AER_COMP_ABORT, header, what));
  aer_write_read(func, what);
  aer_check(func);
endtask

// PCI_ERR_UNCOR_STATUS as the model expects it, every bit known
task automatic aer_write_status(input int func, input logic [31:0] status, input string what);
  string field[$];
  logic [31:0] value, mask;
  words(py($sformatf("cfg_expect %0d %0d", func, 'h104)), field);
  void'($sscanf(field[0], "%h", value));
  void'($sscanf(field[1], "%h", mask));
  check(value == status && mask == 32'hFFFF_FFFF,
        $sformatf("%s: the model expects status %08x mask %08x for function %0d, not %08x", what,
                  value, mask, func, status));
endtask

function automatic string aer_write_header64(input int dw0, input longint address);
  return $sformatf("%08x 000800ff %08x %08x", dw0, address[63:32], address[31:0]);
endfunction

// ----------------------------------------------------------------------------
// Cases
// ----------------------------------------------------------------------------
task automatic aer_write_single();
  longint vf_bar;
  void'($sscanf(py("bar 1"), "%h", vf_bar));
  check(vf_bar == HIGH_VF_BAR, $sformatf("VF 1 BAR0 at %x", vf_bar));

  // 4 DW to the PF, 3 DW header with DW 3 zero, and to VF 1 above 4 GiB
  aer_write_case(0, "mem_wr 0 0x6040 16 c", AER_WRITE_SLVERR,
                 "40000004 000800ff 80006040 00000000", "PF write SLVERR");
  aer_write_case(1, "mem_wr 1 0x6040 16 c", AER_WRITE_SLVERR,
                 "60000004 000800ff 00000040 00006040", "VF 1 write SLVERR");
  aer_write_case(0, "mem_wr 0 0x6040 16 c", AER_WRITE_DECERR,
                 "40000004 000800ff 80006040 00000000", "PF write DECERR");
  aer_write_case(1, "mem_wr 1 0x6040 16 c", AER_WRITE_DECERR,
                 "60000004 000800ff 00000040 00006040", "VF 1 write DECERR");
endtask

// Writes of several functions and lengths wait for their B responses while
// two MMIO reads end with SLVERR. Function 3 has a read and a write error,
// whose order the model leaves open.
task automatic aer_write_outstanding();
  int errors;
  string what;
  what = "outstanding writes";
  u_mmio.latency_min = 20;
  u_mmio.latency_max = 60;
  u_mmio.ready_pct = 60;
  u_mmio.r_error_resp = 2'b10;
  u_mmio.r_error_skip = 0;
  u_mmio.r_error_count = 2;
  errors = aer_write_b_errors;
  void'(py($sformatf("mmio_b_plan %0d %0d %0d %0d %0d %0d %0d %0d %0d", AER_WRITE_OKAY,
                     AER_WRITE_SLVERR, AER_WRITE_DECERR, AER_WRITE_DECERR, AER_WRITE_OKAY,
                     AER_WRITE_SLVERR, AER_WRITE_SLVERR, AER_WRITE_OKAY, AER_WRITE_SLVERR)));
  host($sformatf("mem_wr 0 0x1000 16 c %s", AER_WRITE_RID));
  host("mem_rd 2 0x0900 8 c");
  host($sformatf("mem_wr 0 0x2044 60 c %s", AER_WRITE_RID));
  host($sformatf("mem_wr 1 0x3000 128 c %s", AER_WRITE_RID));
  host("mem_rd 3 0x0100 4 c");
  host($sformatf("mem_wr 0 0x2100 8 c %s", AER_WRITE_RID));
  host($sformatf("mem_wr 2 0x0800 4 c %s", AER_WRITE_RID));
  host($sformatf("mem_wr 4 0x0A00 4 c fbe=0 %s", AER_WRITE_RID));
  host("mem_rd 5 0x0200 128 c");
  host($sformatf("mem_wr 1 0x3100 32 c %s", AER_WRITE_RID));
  host($sformatf("mem_wr 5 0x0400 12 c %s", AER_WRITE_RID));
  host($sformatf("mem_wr 3 0x5000 20 c %s", AER_WRITE_RID));
  wait_idle();
  check(aer_write_b_errors == errors + 6, $sformatf("%s: %0d error responses on B, expected 6",
                                                    what, aer_write_b_errors - errors));
  check(u_mmio.r_error_count == 0, $sformatf("%s: read errors never answered", what));
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 1;
  u_mmio.ready_pct = 100;

  // PF and VF 1: first of two write errors, VF 4: a write without enabled
  // bytes, VF 2: its read
  void'(aer_write_expect(0, AER_COMP_ABORT, "4000000f 000800ff 80002044 00000000", what));
  void'(aer_write_expect(1, AER_COMP_ABORT, aer_write_header64('h60000020, HIGH_VF_BAR + 'h3000),
                         what));
  void'(aer_write_expect(4, AER_COMP_ABORT, "", what));
  void'(aer_write_expect(2, AER_COMP_ABORT, "", what));
  for (int f = 0; f <= 5; f++) begin
    aer_write_read(f, what);
    aer_check(f);
  end
endtask

// A stream MWr of a running VF logs its header without the prefix
task automatic aer_write_stream();
  longint vf_bar;
  stream_up(1);
  bring_up(2, 1);
  void'($sscanf(py("bar 2"), "%h", vf_bar));
  aer_write_case(2, "mem_wr 2 0x6040 16 o", AER_WRITE_SLVERR,
                 aer_write_header64('h60000004, vf_bar + 'h6040), "stream write SLVERR");
  check_if_status(2);
endtask

// A write error while a first error is held sets its status bit and leaves
// the pointer and header log as they were
task automatic aer_write_after_first();
  string first;
  int errors;

  // first error an unsupported request from a DECERR read
  u_mmio.r_error_resp = 2'b11;
  u_mmio.r_error_skip = 0;
  u_mmio.r_error_count = 1;
  host("mem_rd 3 0x0140 8 c");
  wait_idle();
  first = aer_write_expect(3, AER_UNSUP, "", "read DECERR");
  aer_write_read(3, "read DECERR");
  errors = aer_write_b_errors;
  void'(py($sformatf("mmio_b_plan %0d", AER_WRITE_SLVERR)));
  host($sformatf("mem_wr 3 0x6040 16 c %s", AER_WRITE_RID));
  wait_idle();
  check(aer_write_b_errors == errors + 1, "write after a read error: no error response on B");
  check(aer_write_expect(3, AER_UNSUP, "", "write after a read error") == first,
        $sformatf("write after a read error: the model no longer expects %s", first));
  aer_write_read(3, "write after a read error");
  aer_write_status(3, 1 << AER_UNSUP | 1 << AER_COMP_ABORT, "write after a read error");
  aer_check(3);

  // first error a write error, then a second one
  void'(py($sformatf("mmio_b_plan %0d", AER_WRITE_DECERR)));
  host($sformatf("mem_wr 0 0x6040 16 c %s", AER_WRITE_RID));
  wait_idle();
  void'(aer_write_expect(0, AER_COMP_ABORT, "40000004 000800ff 80006040 00000000",
                         "first write error"));
  aer_write_read(0, "first write error");
  void'(py($sformatf("mmio_b_plan %0d", AER_WRITE_SLVERR)));
  host($sformatf("mem_wr 0 0x7000 8 c %s", AER_WRITE_RID));
  wait_idle();
  void'(aer_write_expect(0, AER_COMP_ABORT, "40000004 000800ff 80006040 00000000",
                         "second write error"));
  aer_write_read(0, "second write error");
  aer_write_status(0, 1 << AER_COMP_ABORT, "second write error");
  aer_check(0);
endtask

// An MMIO read whose data returns after an Initiate FLR fenced its VF ends
// with a CA completion, which logs the read's own header
task automatic aer_write_fenced_read();
  string answer, header;
  string field[$];
  string aborts_before[$], aborts_after[$];
  int reads;
  logic [31:0] value;
  words(py("tx_counts 5"), aborts_before);
  u_mmio.latency_min = 300;
  u_mmio.latency_max = 300;
  reads = u_mmio.reads;
  answer = py("mem_rd 5 0x0300 8 c");
  words(answer, field);
  header = $sformatf("%s %s %s %s", field[5].substr(0, 7), field[5].substr(8, 15),
                     field[5].substr(16, 23), field[5].substr(24, 31));
  u_link.push(answer);
  wait (u_mmio.reads != reads);
  host($sformatf("cfg_wr 5 0x48 3 %0d", DEVCTL_RESET | 'h8000));
  wait_idle();
  u_mmio.latency_min = 1;
  u_mmio.latency_max = 1;
  for (int polls = 0; polls < 2000; polls++) begin
    apb_read(REG_IF_STATUS + 16'(4 * 5), value);
    if (!value[3]) break;
  end
  check(!value[3], "fenced read: reset of VF 5 never finished");
  void'(py("flr_done 5"));

  words(py("tx_counts 5"), aborts_after);
  check(aborts_after[1].atoi() == aborts_before[1].atoi() + 1,
        $sformatf("fenced read: %0d CA completions of VF 5, expected 1",
                  aborts_after[1].atoi() - aborts_before[1].atoi()));
  aer_write_read(5, "fenced read");
  void'(aer_write_expect(5, AER_COMP_ABORT, header, "fenced read"));
  aer_check(5);
endtask

task automatic test_aer_mmio_write();
  enumerate_high_vf_bar(6);
  aer_write_single();
  aer_write_outstanding();
  aer_write_stream();
  aer_write_after_first();
  aer_write_fenced_read();
endtask

task automatic run_test_aer_write(input string name);
  case (name)
    "top-aer-mmio-write", "top-aer-mmio-write-small": test_aer_mmio_write();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
