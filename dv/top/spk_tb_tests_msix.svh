// ============================================================================
// spk_tb_tests_msix.svh : MSI-X, AER and DOE top-level tests
// ============================================================================

// ----------------------------------------------------------------------------
// MSI-X table access
// ----------------------------------------------------------------------------
function automatic int msix_table(input int func);
  return func == 0 ? 'hF0000 : 'hE000;
endfunction

function automatic int msix_pba(input int func);
  return func == 0 ? 'hF8000 : 'hF000;
endfunction

function automatic int msix_vectors(input int func);
  return func == 0 ? 32 : 8;
endfunction

// Payload bytes of a value in wire order, least significant byte first
function automatic string wire_hex(input longint unsigned value, input int dws);
  string text;
  text = "";
  for (int i = 0; i < 4 * dws; i++) text = {text, $sformatf("%02x", value[8*i+:8])};
  return text;
endfunction

function automatic longint unsigned msix_address(input int func, input int vector);
  longint unsigned base;
  // every fifth vector takes a 64-bit address, so its MWr has a 4 DW header
  base = vector % 5 == 4 ? 64'h0000_0002_FEE0_0000 : 64'h0000_0000_FEE0_0000;
  return base + longint'(func) * 'h1000 + longint'(vector) * 'h10;
endfunction

task automatic msix_entry(input int func, input int vector, input bit masked,
                          input string prot = "c");
  int base;
  base = msix_table(func) + 16 * vector;
  host($sformatf("mem_wr %0d %0d 8 %s data=%s", func, base, prot,
                 wire_hex(msix_address(func, vector), 2)));
  host($sformatf("mem_wr %0d %0d 4 %s data=%s", func, base + 8, prot,
                 wire_hex(32'h5A00_0000 | func << 8 | vector, 1)));
  host($sformatf("mem_wr %0d %0d 4 %s data=%s", func, base + 12, prot, wire_hex(masked, 1)));
endtask

task automatic msix_mask(input int func, input int vector, input bit masked,
                         input string prot = "c");
  host($sformatf("mem_wr %0d %0d 4 %s data=%s", func, msix_table(func) + 16 * vector + 12, prot,
                 wire_hex(masked, 1)));
endtask

task automatic msix_read_entry(input int func, input int vector, input string prot = "c");
  int base;
  base = msix_table(func) + 16 * vector;
  host($sformatf("mem_rd %0d %0d 8 %s", func, base, prot));
  host($sformatf("mem_rd %0d %0d 4 %s", func, base + 8, prot));
  host($sformatf("mem_rd %0d %0d 4 %s", func, base + 12, prot));
endtask

task automatic msix_read_pba(input int func, input string prot = "c");
  host($sformatf("mem_rd %0d %0d 8 %s", func, msix_pba(func), prot));
  host($sformatf("mem_rd %0d %0d 4 %s", func, msix_pba(func) + 4, prot));
endtask

task automatic msix_control(input int func, input bit enable, input bit mask_all);
  host($sformatf("cfg_wr %0d 0x80 12 0x%08x", func, 32'(enable) << 31 | 32'(mask_all) << 30));
  host($sformatf("cfg_rd %0d 0x80", func));
endtask

task automatic msix_request(input int func, input int vector);
  msix_queue.push_back({8'(func), 8'(vector)});
endtask

// Table writes reach the MSI-X unit some cycles after the link goes idle
task automatic msix_settle();
  wait_idle();
  wait_cycles(32);
endtask

function automatic int msix_seen();
  return py("msix_seen").atoi();
endfunction

// ----------------------------------------------------------------------------
// Interrupts of the PF, a clear VF and a bound VF in RUN
// ----------------------------------------------------------------------------
task automatic test_msix();
  int bound, seen;
  bound = 2;
  enumerate(6);
  stream_up(1);

  // tables in clear, then the bound VF's own table on its stream
  for (int v = 0; v < 5; v++) msix_entry(0, v, 0);
  for (int v = 0; v < 3; v++) msix_entry(1, v, 0);
  msix_entry(3, 7, 0);
  wait_idle();
  bring_up(bound, 1);
  for (int v = 0; v < 5; v++) msix_entry(bound, v, 0, "o");
  for (int f = 0; f < 4; f++) msix_control(f, 1, 0);
  msix_settle();
  for (int v = 0; v < 5; v++) msix_read_entry(0, v);
  for (int v = 0; v < 3; v++) msix_read_entry(1, v);
  for (int v = 0; v < 5; v++) msix_read_entry(bound, v, "o");
  msix_read_pba(0);
  msix_read_pba(bound, "o");
  wait_idle();

  // one message per request
  seen = msix_seen();
  for (int v = 0; v < 5; v++) msix_request(0, v);
  for (int v = 0; v < 3; v++) msix_request(1, v);
  for (int v = 0; v < 5; v++) msix_request(bound, v);
  msix_request(3, 7);
  wait_idle();
  check(msix_seen() - seen == 14, $sformatf("%0d MSI-X MWrs for 14 requests",
                                            msix_seen() - seen));

  // masked vectors collect pending bits, one message each on unmask
  msix_mask(0, 1, 1);
  msix_mask(bound, 0, 1, "o");
  msix_settle();
  seen = msix_seen();
  msix_request(0, 1);
  msix_request(0, 1);
  msix_request(bound, 0);
  msix_request(bound, 0);
  wait_idle();
  check(msix_seen() == seen, "MSI-X MWr sent from a masked vector");
  msix_read_pba(0);
  msix_read_pba(bound, "o");
  wait_idle();
  msix_mask(0, 1, 0);
  msix_mask(bound, 0, 0, "o");
  msix_settle();
  check(msix_seen() - seen == 2, $sformatf("%0d MSI-X MWrs after unmasking two pending vectors",
                                           msix_seen() - seen));
  msix_read_pba(0);
  msix_read_pba(bound, "o");
  wait_idle();

  // function mask of the PF and of the bound VF
  msix_control(0, 1, 1);
  msix_control(bound, 1, 1);
  wait_idle();
  seen = msix_seen();
  msix_request(0, 0);
  msix_request(0, 2);
  msix_request(0, 3);
  msix_request(bound, 1);
  msix_request(bound, 2);
  wait_idle();
  msix_read_pba(0);
  msix_read_pba(bound, "o");
  wait_idle();
  msix_control(0, 1, 0);
  msix_control(bound, 1, 0);
  wait_idle();
  check(msix_seen() - seen == 5, $sformatf("%0d MSI-X MWrs after the function masks cleared",
                                           msix_seen() - seen));
  msix_read_pba(0);
  msix_read_pba(bound, "o");
  wait_idle();

  // Bus Master Enable cleared holds the messages of VF 1
  host("cfg_wr 1 0x04 3 0");
  wait_idle();
  msix_request(1, 0);
  msix_request(1, 2);
  wait_idle();
  msix_read_pba(1);
  wait_idle();
  host("cfg_wr 1 0x04 3 4");
  wait_idle();
  msix_read_pba(1);
  wait_idle();

  // dropped: vector past the count, VF past NumVFs, MSI-X disabled, past FUNC_N
  seen = msix_seen();
  msix_request(1, 8);
  msix_request(0, 32);
  msix_request(7, 0);
  msix_request(4, 0);
  msix_request(FUNC_N, 0);
  wait_idle();
  check(msix_seen() == seen, "MSI-X MWr sent for a request that must be dropped");

  // other offsets of the MSI-X region reach the MMIO master
  host("mem_wr 0 0xF1000 8 c");
  host("mem_rd 0 0xF9000 8 c");
  host("mem_rd 1 0xE800 8 c");
  host("mem_wr 1 0xF800 8 c");
  host("mem_rd 2 0xE400 8 o");
  wait_idle();

  // a fenced function sends nothing
  fw_cmd(OP_FAIL, bound);
  seen = msix_seen();
  msix_request(bound, 3);
  wait_idle();
  check(msix_seen() == seen, "MSI-X MWr sent by a fenced function");
  check_if_status(bound);
endtask

// ----------------------------------------------------------------------------
// Requests at full rate from every function, against posted DMA traffic
// ----------------------------------------------------------------------------
task automatic test_msix_burst();
  int taken, seen, count;
  count = 600;
  enumerate(6);
  stream_up(1);
  for (int f = 0; f <= 6; f++)
    for (int v = 0; v < msix_vectors(f); v++) msix_entry(f, v, 0);
  wait_idle();
  bring_up(3, 1);
  for (int f = 0; f <= 6; f++) msix_control(f, 1, 0);
  msix_settle();

  void'(py("set latency_check 0"));
  u_link.tx_ready_pct = 70;
  taken = msix_taken;
  seen = msix_seen();
  msix_gap_pct = 0;
  for (int n = 0; n < count; n++) begin
    int f;
    f = $urandom_range(6);
    msix_request(f, $urandom_range(msix_vectors(f) - 1));
    if (n % 40 == 0) dma_write($urandom_range(6), $urandom_range(1, 4));
  end
  wait_idle(100000);
  check(msix_taken - taken == count, $sformatf("%0d of %0d requests taken", msix_taken - taken,
                                               count));
  check(msix_seen() - seen == count, $sformatf("%0d MSI-X MWrs for %0d requests",
                                               msix_seen() - seen, count));
endtask

// ----------------------------------------------------------------------------
// Error logging, header log and messages
// ----------------------------------------------------------------------------
task automatic aer_read(input int func, input string prot = "c");
  int regs[10] = '{'h04, 'h48, 'h104, 'h108, 'h10C, 'h118, 'h11C, 'h120, 'h124, 'h128};
  foreach (regs[i]) host($sformatf("cfg_rd %0d %0d", func, regs[i]));
endtask

// Read back, then release the first error and clear every error bit
task automatic aer_check(input int func, input bit clear = 1);
  logic [31:0] value;
  string expected;
  wait_idle();
  aer_read(func);
  wait_idle();
  apb_read(REG_IRQ_STATUS, value);
  expected = py("aer_event clear");
  check(value[9] == (expected == "1"), $sformatf("IRQ_STATUS %08x, AER event expected %s",
                                                 value, expected));
  apb_write(REG_IRQ_STATUS, 32'h200);
  if (!clear) return;
  host($sformatf("cfg_wr %0d 0x104 15 0x%08x", func, 32'hFFFF_FFFF));
  host($sformatf("cfg_wr %0d 0x04 8 0x%08x", func, 32'hF800_0000));
  host($sformatf("cfg_wr %0d 0x48 4 0x%08x", func, 32'h000E_0000));
  wait_idle();
  aer_read(func);
  wait_idle();
endtask

function automatic int messages_seen();
  return py("messages_seen").atoi();
endfunction

task automatic test_aer();
  int sent;
  enumerate(6);
  stream_up(1);
  stream_up(2);
  // NFERE, FERE and URRE on the PF and VFs 1 to 3
  for (int f = 0; f < 4; f++) host($sformatf("cfg_wr %0d 0x48 1 %0d", f, 'h1E));
  wait_idle();
  for (int f = 0; f < 4; f++) aer_read(f);
  wait_idle();
  sent = messages_seen();

  // unsupported requests: outside every BAR, and a stream request to an unlocked VF
  host("mem_rd 0 0 8 c address=0x70000000");
  aer_check(0);
  host("mem_wr 0 0 8 c address=0x70000000");
  aer_check(0);
  host($sformatf("mem_rd 1 %0d 8 1", mmio_offset(1, 8)));
  aer_check(1);

  // malformed: past the Max Payload Size of VF 1, and across 4 KiB on the PF
  host($sformatf("mem_wr 1 %0d 256 c", 'h1000));
  aer_check(1);
  host("mem_wr 0 0xFFC 8 c");
  aer_check(0);

  // poisoned write and read, unexpected completion
  host($sformatf("mem_wr 3 %0d 8 c poison", mmio_offset(3, 8)));
  aer_check(3);
  host($sformatf("mem_rd 3 %0d 8 c poison", mmio_offset(3, 8)));
  aer_check(3);
  host("cpl_bogus 0 0x77");
  aer_check(0);

  // table accesses of three DW: CA completion for the read, none for the write
  host("mem_rd 0 0xF0000 12 c");
  aer_check(0);
  host("mem_wr 0 0xF0010 12 c");
  aer_check(0);
  host("mem_rd 1 0xE004 8 c");
  aer_check(1);

  // A TLP on a stream that is not active, which the router also rejects, so
  // its UR and IDE errors may send one message or two.
  host($sformatf("mem_wr 0 %0d 8 5", mmio_offset(0, 8)));
  aer_check(0);

  // MMIO write answered with SLVERR
  void'(py("set mmio_slverr 1"));
  mmio_write(1, 8);
  aer_check(1);
  check(messages_seen() - sent inside {[13 : 14]},
        $sformatf("%0d error messages for 13 errors and one that may merge",
                  messages_seen() - sent));

  // completions with UR and CA status end DMA reads of VF 1, and are not AER errors
  sent = messages_seen();
  cpl_pump = 0;
  dma_read(1, 1, 3);
  wait_cycles(300);
  host("cpl_take func=1 status=1");
  dma_read(1, 1, 4);
  wait_cycles(300);
  host("cpl_take func=1 status=4");
  cpl_pump = 1;
  aer_check(1);
  check(messages_seen() == sent, "message sent for a completion with UR or CA status");

  // masked error: logged in the status, no first error and no message
  host($sformatf("cfg_wr 0 0x108 15 0x%08x", 32'h0010_0000));
  wait_idle();
  sent = messages_seen();
  host("mem_rd 0 0 8 c address=0x70000000");
  aer_check(0);
  check(messages_seen() == sent, "message sent for a masked error");
  host("cfg_wr 0 0x108 15 0");

  // SERR Enable of the PF stands in for the reporting enables, but not for URRE
  host("cfg_wr 1 0x48 1 16");
  host("cfg_wr 0 0x04 3 0x146");
  wait_idle();
  host($sformatf("mem_wr 1 %0d 8 c poison", mmio_offset(1, 8)));
  aer_check(1);
  sent = messages_seen();
  host($sformatf("mem_rd 1 %0d 8 1", mmio_offset(1, 8)));
  aer_check(1);
  check(messages_seen() == sent, "UR message sent without URRE");
  host("cfg_wr 0 0x04 3 6");
  wait_idle();

  // poisoned write on the stream of the bound VF in RUN, then a tag failure
  bring_up(2, 2);
  host($sformatf("mem_wr 2 %0d 8 o poison", mmio_offset(2, 8)));
  aer_check(2);
  host($sformatf("mem_wr 2 %0d 8 o bad_tag", mmio_offset(2, 8)));
  wait_idle();
  check_stream_status(2);
  check_if_status(2);

  // The failed stream drops every TLP of VF 2, its completions included, so
  // the stream is torn down before the host reads the VF's registers.
  fw_cmd(OP_STREAM_OFF, 0, 2);
  aer_check(2, 0);

  // an error of the fenced VF is logged without a message
  sent = messages_seen();
  host($sformatf("mem_rd 2 %0d 8 c", mmio_offset(2, 8)));
  aer_check(2, 0);
  check(messages_seen() == sent, "error message sent by a fenced function");

  // poisoned TLP made fatal on VF 3
  // A posted write may pass the configuration write, so the severity write
  // completes first.
  host($sformatf("cfg_wr 3 0x10C 15 0x%08x", 32'h0004_1000));
  wait_idle();
  host($sformatf("mem_wr 3 %0d 8 c poison", mmio_offset(3, 8)));
  aer_check(3);
endtask

// A DMA read of VF 2 that the host never answers times out
task automatic test_aer_timeout();
  enumerate(6);
  host("cfg_wr 2 0x48 1 30");
  wait_idle();
  cpl_pump = 0;
  dma_read(2, 1, 5);
  wait_cycles(300);
  void'(py("timeout 2"));
  cpl_pump = 1;
  wait_idle(100000);
  // the timeout is logged up to TAG_N cycles after the read ends
  wait_cycles(256);
  aer_check(2);
endtask

// ----------------------------------------------------------------------------
// DOE exchanges between the host and firmware
// ----------------------------------------------------------------------------
localparam logic [15:0] REG_DOE_STATUS = 16'h1000;
localparam logic [15:0] REG_DOE_CTL = 16'h1004;
localparam logic [15:0] REG_DOE_RSP_LEN = 16'h1008;
localparam logic [15:0] REG_DOE_PTR = 16'h100C;
localparam logic [15:0] REG_DOE_REQ_DATA = 16'h1010;
localparam logic [15:0] REG_DOE_RSP_DATA = 16'h1014;

task automatic doe_object(input int length, input int count = -1);
  if (count < 0) count = length;
  for (int i = 0; i < count; i++) begin
    logic [31:0] value;
    value = i == 0 ? 32'h0001_1234 : (i == 1 ? 32'(length) : $urandom);
    host($sformatf("cfg_wr 0 0x190 15 0x%08x", value));
    if (i % 100 == 99) wait_idle();
  end
  wait_idle();
endtask

task automatic doe_go();
  host($sformatf("cfg_wr 0 0x188 8 0x%08x", 32'h8000_0000));
  wait_idle();
endtask

// Abort with Interrupt Enable kept set
task automatic doe_abort();
  host("cfg_wr 0 0x188 1 3");
  wait_idle();
endtask

task automatic doe_host_status();
  host("cfg_rd 0 0x188");
  host("cfg_rd 0 0x18C");
  host("cfg_rd 0 0x194");
  wait_idle();
endtask

task automatic doe_fw_check(input logic [15:0] addr);
  logic [31:0] value, expected;
  apb_read(addr, value);
  void'($sscanf(py($sformatf("doe_fw_rd %0d", addr - REG_DOE_STATUS)), "%h", expected));
  check(value == expected, $sformatf("DOE register %04x is %08x, expected %08x", addr, value,
                                     expected));
endtask

task automatic doe_fw_write(input logic [15:0] addr, input logic [31:0] value);
  apb_write(addr, value);
  void'(py($sformatf("doe_fw_wr %0d %0d", addr - REG_DOE_STATUS, value)));
endtask

task automatic doe_fw_event();
  logic [31:0] value;
  string expected;
  apb_read(REG_IRQ_STATUS, value);
  expected = py("doe_event clear");
  check(value[8] == (expected == "1"), $sformatf("IRQ_STATUS %08x, DOE event expected %s",
                                                 value, expected));
  apb_write(REG_IRQ_STATUS, 32'h100);
endtask

task automatic doe_fw_state();
  doe_fw_check(REG_DOE_STATUS);
  doe_fw_check(REG_DOE_PTR);
  doe_fw_check(REG_DOE_RSP_LEN);
endtask

task automatic doe_fw_reads(input int count);
  for (int i = 0; i < count; i++) doe_fw_check(REG_DOE_REQ_DATA);
endtask

task automatic doe_fw_answer(input int length);
  doe_fw_write(REG_DOE_RSP_LEN, length);
  for (int i = 0; i < length; i++) doe_fw_write(REG_DOE_RSP_DATA, $urandom);
  doe_fw_state();
  doe_fw_write(REG_DOE_CTL, 1);
endtask

task automatic doe_host_reads(input int count);
  for (int i = 0; i < count; i++) begin
    host("cfg_rd 0 0x194");
    host("cfg_wr 0 0x194 15 0");
    if (i % 60 == 59) wait_idle();
  end
  wait_idle();
endtask

task automatic doe_exchange(input int request, input int response);
  doe_object(request);
  doe_go();
  doe_host_status();
  doe_fw_event();
  doe_fw_state();
  doe_fw_reads(request + 1);
  doe_fw_answer(response);
  wait_idle();
  doe_host_status();
  doe_host_reads(response);
  doe_host_status();
  host("cfg_wr 0 0x18C 1 2");
  wait_idle();
  doe_fw_state();
endtask

task automatic test_doe();
  enumerate(2);
  // vector 0 of the PF carries the DOE interrupt
  msix_entry(0, 0, 0);
  msix_control(0, 1, 0);
  host("cfg_wr 0 0x188 1 2");
  msix_settle();
  doe_host_status();
  doe_fw_state();

  // exchanges of the shortest, a mid-size and a full object each way
  doe_exchange(2, 1);
  doe_exchange(100, 37);
  doe_exchange(1024, 1024);

  // abort while the host writes, then a new object
  doe_object(100, 50);
  doe_host_status();
  doe_abort();
  doe_host_status();
  doe_fw_event();
  doe_fw_state();
  doe_fw_write(REG_DOE_CTL, 4);
  host("cfg_wr 0 0x18C 1 2");
  doe_exchange(8, 8);

  // abort while firmware reads the request, whose later writes and Send are ignored
  doe_object(200);
  doe_go();
  doe_fw_event();
  doe_fw_reads(100);
  doe_abort();
  doe_fw_event();
  doe_fw_state();
  doe_fw_reads(2);
  doe_fw_answer(4);
  wait_idle();
  doe_host_status();
  doe_fw_write(REG_DOE_CTL, 4);
  host("cfg_wr 0 0x18C 1 2");

  // abort while the host reads the response
  doe_object(64);
  doe_go();
  doe_fw_event();
  doe_fw_reads(64);
  doe_fw_answer(64);
  wait_idle();
  doe_host_reads(30);
  doe_abort();
  doe_host_status();
  doe_fw_event();
  doe_fw_write(REG_DOE_CTL, 4);
  host("cfg_wr 0 0x18C 1 2");

  // an object past the mailbox, and Go on an object of one DW
  doe_object(1024, 1025);
  doe_host_status();
  doe_go();
  doe_host_status();
  doe_abort();
  doe_object(2, 1);
  doe_go();
  doe_host_status();
  doe_abort();
  doe_fw_event();
  doe_fw_write(REG_DOE_CTL, 4);
  host("cfg_wr 0 0x18C 1 2");
  doe_exchange(16, 4);
endtask
