// ============================================================================
// tb_doe.sv : DOE mailbox testbench
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_doe;

  // --------------------------------------------------------------------------
  // Registers of the specification (sections 13.5 and 13.6)
  // --------------------------------------------------------------------------
  localparam R_HEADER = 0;
  localparam R_CAP = 1;
  localparam R_CTRL = 2;
  localparam R_STATUS = 3;
  localparam R_WRITE = 4;
  localparam R_READ = 5;
  localparam F_STATUS = 12'h000;
  localparam F_CTL = 12'h004;
  localparam F_RSP_LEN = 12'h008;
  localparam F_PTR = 12'h00C;
  localparam F_REQ_DATA = 12'h010;
  localparam F_RSP_DATA = 12'h014;
  localparam MB_DW = 1024;

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  reg link_reset = 1'b0;
  reg pf_reset = 1'b0;
  always #1 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  string mode;
  string test_name;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == 2000000) begin
      $display("FAIL @%0d: cycle limit reached", cycle);
      $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed + 1);
      $fatal(1, "doe cycle limit");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  reg doe_cfg_valid = 0;
  reg doe_cfg_write = 0;
  reg [2:0] doe_cfg_reg = 0;
  reg [3:0] doe_cfg_be = 0;
  reg [31:0] doe_cfg_data = 0;
  wire doe_cfg_done;
  wire [31:0] doe_cfg_rdata;
  reg doe_fw_valid = 0;
  reg doe_fw_write = 0;
  reg [9:0] doe_fw_addr = 0;
  reg [31:0] doe_fw_wdata = 0;
  wire doe_fw_done;
  wire [31:0] doe_fw_rdata;
  wire doe_fw_evt;
  wire doe_irq_valid;

  spk_doe dut (
      .clk          (clk),
      .rst          (rst),
      .link_reset   (link_reset),
      .pf_reset     (pf_reset),
      .doe_cfg_valid(doe_cfg_valid),
      .doe_cfg_write(doe_cfg_write),
      .doe_cfg_reg  (doe_cfg_reg),
      .doe_cfg_be   (doe_cfg_be),
      .doe_cfg_data (doe_cfg_data),
      .doe_cfg_done (doe_cfg_done),
      .doe_cfg_rdata(doe_cfg_rdata),
      .doe_fw_valid (doe_fw_valid),
      .doe_fw_write (doe_fw_write),
      .doe_fw_addr  (doe_fw_addr),
      .doe_fw_wdata (doe_fw_wdata),
      .doe_fw_done  (doe_fw_done),
      .doe_fw_rdata (doe_fw_rdata),
      .doe_fw_evt   (doe_fw_evt),
      .doe_irq_valid(doe_irq_valid)
  );

  // Interrupt and firmware event counters
  int n_irq = 0;
  int n_fw_evt = 0;

  always @(posedge clk) begin
    if (!rst) begin
      if (doe_irq_valid) n_irq <= n_irq + 1;
      if (doe_fw_evt) n_fw_evt <= n_fw_evt + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Drivers, at the falling edge with blocking assignments
  // --------------------------------------------------------------------------
  task automatic tick(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // Host access, with firmware access in the same cycle when fw_too is set
  task automatic host(input bit write, input int r, input bit [31:0] data, output bit [31:0] value,
                      input bit [3:0] be = 4'hF);
    doe_cfg_valid = 1;
    doe_cfg_write = write;
    doe_cfg_reg   = r;
    doe_cfg_be    = be;
    doe_cfg_data  = data;
    tick();
    doe_cfg_valid = 0;
    tick();
    check(doe_cfg_done, "host access done two cycles later");
    value = doe_cfg_rdata;
  endtask

  task automatic host_wr(int r, bit [31:0] data, bit [3:0] be = 4'hF);
    bit [31:0] v;
    host(1, r, data, v, be);
  endtask

  function automatic bit [31:0] host_rd_value();
    return doe_cfg_rdata;
  endfunction

  task automatic host_rd(input int r, output bit [31:0] v);
    host(0, r, 0, v);
  endtask

  task automatic fw(input bit write, input int addr, input bit [31:0] data,
                    output bit [31:0] value);
    doe_fw_valid = 1;
    doe_fw_write = write;
    doe_fw_addr  = addr[11:2];
    doe_fw_wdata = data;
    tick();
    doe_fw_valid = 0;
    tick();
    check(doe_fw_done, "firmware access done two cycles later");
    value = doe_fw_rdata;
  endtask

  task automatic fw_wr(int addr, bit [31:0] data);
    bit [31:0] v;
    fw(1, addr, data, v);
  endtask

  task automatic fw_rd(input int addr, output bit [31:0] v);
    fw(0, addr, 0, v);
  endtask

  // --------------------------------------------------------------------------
  // Reference state (what the host and firmware should see)
  // --------------------------------------------------------------------------
  bit m_busy;
  bit m_error;
  bit m_ready;
  bit m_int_status;
  bit m_int_en;
  bit m_req_ready;
  bit m_aborted;
  int m_req_len;

  task automatic model_clear();
    m_busy = 0;
    m_error = 0;
    m_ready = 0;
    m_int_status = 0;
    m_int_en = 0;
    m_req_ready = 0;
    m_aborted = 0;
    m_req_len = 0;
  endtask

  task automatic model_abort();
    m_busy = 0;
    m_error = 0;
    m_ready = 0;
    m_req_ready = 0;
    m_int_status = 1;
    m_aborted = 1;
  endtask

  task automatic status_check(string what);
    bit [31:0] v;
    host_rd(R_STATUS, v);
    check(v == {m_ready, 28'd0, m_error, m_int_status, m_busy}, $sformatf(
          "%s: host status %h, expected busy %0d int %0d error %0d ready %0d",
          what,
          v,
          m_busy,
          m_int_status,
          m_error,
          m_ready
          ));
    fw_rd(F_STATUS, v);
    check(
        v == {5'd0, m_req_ready ? 11'(m_req_len) : 11'd0, 11'd0, m_aborted, m_error, m_ready,
                m_busy, m_req_ready},
        $sformatf("%s: firmware status %h", what, v));
  endtask

  // --------------------------------------------------------------------------
  // Exchange steps
  // --------------------------------------------------------------------------
  bit [31:0] obj[$];
  bit [31:0] rsp[$];

  function automatic void make_object(int len, int length_field = -1);
    obj.delete();
    obj.push_back({8'h00, 8'h01, 16'h0001});
    obj.push_back((length_field < 0) ? 32'(len) : 32'(length_field));
    for (int i = 2; i < len; i++) obj.push_back($urandom());
  endfunction

  task automatic host_send(int stop_after = -1);
    foreach (obj[i]) begin
      if (stop_after >= 0 && i >= stop_after) return;
      host_wr(R_WRITE, obj[i]);
    end
  endtask

  task automatic host_go();
    int count_before = n_fw_evt;
    host_wr(R_CTRL, 32'h80000000 | {30'd0, m_int_en, 1'b0});
    tick(2);
    if (!m_error && !m_busy && !m_ready && obj.size() >= 2 && obj.size() <= MB_DW &&
        obj[1] == obj.size()) begin
      m_busy = 1;
      m_req_ready = 1;
      m_req_len = obj.size();
      check(n_fw_evt == count_before + 1, "firmware event on Go");
    end else if (!m_error) begin
      m_error = 1;
    end
  endtask

  task automatic fw_read_request(int stop_after = -1);
    bit [31:0] v;
    for (int i = 0; i < m_req_len; i++) begin
      if (stop_after >= 0 && i >= stop_after) return;
      fw_rd(F_REQ_DATA, v);
      check(v == obj[i], $sformatf("request DW %0d: %h, expected %h", i, v, obj[i]));
    end
    fw_rd(F_REQ_DATA, v);
    check(v == 0, "request read past its end returns zero");
    fw_rd(F_PTR, v);
    check(v[10:0] == m_req_len, "request pointer at the end");
  endtask

  task automatic fw_write_response(int len, int stop_after = -1);
    rsp.delete();
    for (int i = 0; i < len; i++) begin
      rsp.push_back($urandom());
      if (stop_after >= 0 && i >= stop_after) return;
      fw_wr(F_RSP_DATA, rsp[i]);
    end
  endtask

  task automatic fw_send(int len);
    int count_before = n_irq;
    fw_wr(F_RSP_LEN, len);
    fw_wr(F_CTL, 1);
    tick(2);
    if (m_req_ready) begin
      m_busy = 0;
      m_req_ready = 0;
      m_ready = len != 0;
      if (!m_int_status && m_int_en)
        check(n_irq == count_before + 1, $sformatf("MSI-X request on Send of %0d DW", len));
      else check(n_irq == count_before, $sformatf("no MSI-X request on Send of %0d DW", len));
      m_int_status = 1;
    end else begin
      check(n_irq == count_before, "no MSI-X request on an ignored Send");
    end
  endtask

  task automatic host_read_response(int len, int stop_after = -1);
    bit [31:0] v;
    for (int i = 0; i < len; i++) begin
      if (stop_after >= 0 && i >= stop_after) return;
      host_rd(R_READ, v);
      check(v == rsp[i], $sformatf("response DW %0d: %h, expected %h", i, v, rsp[i]));
      host_wr(R_READ, 0);
    end
    m_ready = 0;
    host_rd(R_READ, v);
    check(v == 0, "read mailbox reads zero when no object is ready");
  endtask

  task automatic host_abort();
    int count_before = n_irq;
    int fw_count_before = n_fw_evt;
    host_wr(R_CTRL, {30'd0, m_int_en, 1'b1});
    tick(2);
    if (!m_int_status && m_int_en) check(n_irq == count_before + 1, "MSI-X request on abort");
    else check(n_irq == count_before, "no MSI-X request on abort");
    check(n_fw_evt == fw_count_before + 1, "firmware event on abort");
    model_abort();
  endtask

  task automatic clear_int();
    host_wr(R_STATUS, 32'h2);
    m_int_status = 0;
  endtask

  task automatic exchange(int req_len, int rsp_len, string what);
    make_object(req_len);
    host_send();
    host_go();
    status_check({what, " after Go"});
    fw_read_request();
    fw_write_response(rsp_len);
    fw_send(rsp_len);
    status_check({what, " after Send"});
    host_read_response(rsp_len);
    status_check({what, " after the response"});
    clear_int();
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_basic();
    bit [31:0] v;
    host_rd(R_HEADER, v);
    check(v == 32'h0001002E, "DOE header");
    host_rd(R_CAP, v);
    check(v == 32'h00000001, "DOE capabilities");
    host_rd(R_CTRL, v);
    check(v == 0, "control reads zero");
    status_check("after reset");
    host_wr(R_CTRL, 32'h2);
    m_int_en = 1;
    host_rd(R_CTRL, v);
    check(v == 32'h2, "Interrupt Enable reads back");

    exchange(2, 1, "2 DW request, 1 DW response");
    exchange(100, 37, "mid-size");
    exchange(MB_DW, MB_DW, "full mailboxes");
    m_int_en = 0;
    host_wr(R_CTRL, 0);
    exchange(5, 5, "without interrupt");
    check(n_irq == 3, $sformatf("three MSI-X requests, saw %0d", n_irq));

    // Send with length 0 ends the request with no response
    make_object(3);
    host_send();
    host_go();
    fw_read_request();
    fw_send(0);
    status_check("empty response");
    clear_int();
    test_empty_send();
  endtask

  // Send with DOE_RSP_LEN 0 clears Busy, so it sets Interrupt Status and
  // requests vector 0 like a response would
  task automatic test_empty_send();
    bit [31:0] v;
    int count_before;
    host_wr(R_CTRL, 32'h2);
    m_int_en = 1;
    clear_int();
    count_before = n_irq;
    make_object(3);
    host_send();
    host_go();
    fw_read_request();
    fw_send(0);
    host_rd(R_STATUS, v);
    check(v == 32'h2, $sformatf("status after an empty Send %h, expected 00000002", v));
    check(n_irq == count_before + 1, "vector 0 requested on an empty Send");
    status_check("empty Send with Interrupt Enable");

    // With Interrupt Status still set, nothing more is requested
    make_object(4);
    host_send();
    host_go();
    fw_read_request();
    fw_send(0);
    status_check("empty Send with Interrupt Status set");
    check(n_irq == count_before + 1, "no second request while Interrupt Status is set");
    clear_int();

    // A Send after an abort finds no request and stays silent
    make_object(5);
    host_send();
    host_go();
    host_abort();
    clear_int();
    fw_send(0);
    status_check("empty Send after an abort");
    fw_wr(F_CTL, 4);
    m_aborted = 0;
    exchange(6, 2, "exchange after empty Sends");
    host_wr(R_CTRL, 32'h0);
    m_int_en = 0;
  endtask

  task automatic test_errors();
    // A 1 DW object and a length mismatch
    make_object(1);
    obj.delete();
    obj.push_back(32'h00010001);
    host_send();
    host_go();
    status_check("1 DW object");
    host_wr(R_WRITE, 32'h1234);
    status_check("write ignored while Error");
    host_abort();
    clear_int();
    make_object(6, 7);
    host_send();
    host_go();
    status_check("length mismatch");
    host_abort();
    clear_int();

    // Oversize object
    make_object(MB_DW + 1);
    host_send();
    m_error = 1;
    status_check("oversize object");
    host_abort();
    clear_int();
    exchange(8, 4, "after oversize");

    // Wrong-state accesses
    make_object(4);
    host_send();
    host_go();
    host_wr(R_WRITE, 32'hAAAA);
    m_error = 1;
    status_check("write while Busy");
    host_go();
    status_check("Go while Busy and Error");
    host_abort();
    clear_int();
    host_wr(R_READ, 0);
    m_error = 1;
    status_check("advance with no object");
    host_abort();
    clear_int();
    exchange(3, 3, "after wrong-state accesses");

    // Partial enables: Go needs byte 3, a status clear needs byte 0
    make_object(4);
    host_send();
    host_wr(R_CTRL, 32'h80000000, 4'h7);
    status_check("Go without its byte enable");
    host_go();
    fw_read_request();
    fw_write_response(2);
    fw_send(2);
    host_wr(R_STATUS, 32'h2, 4'hE);
    status_check("status clear without its byte enable");
    host_read_response(2);
    clear_int();
  endtask

  task automatic test_abort();
    bit [31:0] v;
    m_int_en = 1;
    host_wr(R_CTRL, 32'h2);

    // Abort while the host writes the request
    make_object(50);
    host_send(20);
    host_abort();
    status_check("abort during the request");
    clear_int();
    fw_wr(F_CTL, 4);
    m_aborted = 0;
    exchange(50, 10, "after abort during the request");

    // Abort while firmware reads the request
    make_object(200);
    host_send();
    host_go();
    fw_read_request(77);
    host_abort();
    status_check("abort during the firmware read");
    fw_rd(F_REQ_DATA, v);
    check(v == 0, "request withdrawn after abort");
    fw_wr(F_RSP_DATA, 32'h5555);
    fw_rd(F_PTR, v);
    check(v[26:16] == 0, "response write ignored after abort");
    fw_send(4);
    status_check("Send ignored after abort");
    clear_int();
    fw_wr(F_CTL, 4);
    m_aborted = 0;

    // Abort while firmware writes the response
    make_object(30);
    host_send();
    host_go();
    fw_read_request();
    fw_write_response(MB_DW, 500);
    host_abort();
    fw_send(MB_DW);
    status_check("abort during the response write");
    clear_int();
    fw_wr(F_CTL, 4);
    m_aborted = 0;

    // Abort while the host reads the response
    make_object(9);
    host_send();
    host_go();
    fw_read_request();
    fw_write_response(600);
    fw_send(600);
    host_read_response(600, 300);
    host_abort();
    status_check("abort during the response read");
    host_rd(R_READ, v);
    check(v == 0, "response gone after abort");
    clear_int();
    fw_wr(F_CTL, 4);
    m_aborted = 0;
    exchange(MB_DW, MB_DW, "second object after aborts");

    // Abort and Go in one write act as Abort
    make_object(4);
    host_send();
    host_wr(R_CTRL, 32'h80000003);
    model_abort();
    status_check("Abort with Go");
    clear_int();
    fw_wr(F_CTL, 4);
    m_aborted = 0;

    // Link reset and PF reset in the middle of an exchange
    make_object(40);
    host_send();
    host_go();
    fw_read_request(10);
    link_reset = 1;
    tick(2);
    link_reset = 0;
    tick();
    model_abort();
    m_int_status = 0;
    m_int_en = 0;
    status_check("link reset");
    fw_wr(F_CTL, 4);
    m_aborted = 0;
    exchange(12, 12, "after link reset");
    make_object(40);
    host_send();
    host_go();
    fw_read_request();
    fw_write_response(20);
    fw_send(20);
    pf_reset = 1;
    tick();
    pf_reset = 0;
    tick();
    model_abort();
    m_int_status = 0;
    status_check("PF reset");
    fw_wr(F_CTL, 4);
    m_aborted = 0;
    exchange(MB_DW, 1, "after PF reset");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  // Every mode runs in a process of its own. The simulator's compiler builds
  // each process as one function with every task inlined, and one function
  // holding all modes is slow to compile.
  localparam string MODES[3] = '{"basic", "errors", "abort"};
  localparam MODE_BASIC  = 0;
  localparam MODE_ERRORS = 1;
  localparam MODE_ABORT  = 2;
  int mode_index = -1;
  bit mode_done = 0;

  initial begin
    wait (mode_index == MODE_BASIC);
    test_basic();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_ERRORS);
    test_errors();
    mode_done = 1;
  end

  initial begin
    wait (mode_index == MODE_ABORT);
    test_abort();
    mode_done = 1;
  end

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "basic";
    if (!$value$plusargs("name=%s", test_name)) test_name = mode;
    @(negedge clk);
    rst = 1;
    tick(4);
    rst = 0;
    tick(2);
    model_clear();
    foreach (MODES[i]) if (mode == MODES[i]) mode_index = i;
    if (mode_index < 0) check(0, {"unknown mode ", mode});
    else wait (mode_done);
    $display("%s: %0d MSI-X requests, %0d firmware events", mode, n_irq, n_fw_evt);
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "doe failed");
    $finish;
  end

endmodule
