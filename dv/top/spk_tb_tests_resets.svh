// ============================================================================
// spk_tb_tests_resets.svh : port outputs during resets, link_reset zeroization
// ============================================================================

function automatic bit resets_test(input string name);
  case (name)
    "top-reset-quiet", "top-reset-quiet-small", "top-reset-ports", "top-reset-ports-small",
        "top-zeroize-hold", "top-zeroize-hold-small":
      return 1;
    default: return 0;
  endcase
endfunction

// The power-up reset of these tests is five cycles long
function automatic bit short_power_up(input string name);
  return name == "top-reset-quiet" || name == "top-reset-quiet-small";
endfunction

// ----------------------------------------------------------------------------
// Outputs in every reset cycle
// ----------------------------------------------------------------------------
// The monitor runs at the rising edge, before the design's registers update,
// so it sees each output as it stood late in the cycle that ends there. The
// first cycle of a reset is therefore the one in which the reset is driven
// but not yet sampled by the design.
bit reset_watch = 0;
string reset_watch_name;
int rst_cycles = 0;
int rst_index = 0;
int link_reset_index = 0;
int rst_faults = 0;
int link_reset_faults = 0;
bit rst_before = 0;
bit link_reset_before = 0;
bit aw_held = 0;
bit ar_held = 0;
bit w_held = 0;
logic [63:0] w_held_data;
logic w_held_last;

initial
  if ($value$plusargs("test=%s", reset_watch_name))
    reset_watch = resets_test(reset_watch_name) && reset_watch_name.substr(0, 8) == "top-reset";

function automatic string rst_outputs();
  string text;
  text = "";
  if (s_rx_ready) text = {text, " s_rx_ready"};
  if (m_tx_valid) text = {text, " m_tx_valid"};
  if (rx_fc_ph_ret) text = {text, " rx_fc_ph_ret"};
  if (rx_fc_pd_ret != 0) text = {text, $sformatf(" rx_fc_pd_ret=%0d", rx_fc_pd_ret)};
  if (rx_fc_nph_ret) text = {text, " rx_fc_nph_ret"};
  if (rx_fc_npd_ret != 0) text = {text, $sformatf(" rx_fc_npd_ret=%0d", rx_fc_npd_ret)};
  if (m_mmio_awvalid) text = {text, " m_mmio_awvalid"};
  if (m_mmio_wvalid) text = {text, " m_mmio_wvalid"};
  if (m_mmio_bready) text = {text, " m_mmio_bready"};
  if (m_mmio_arvalid) text = {text, " m_mmio_arvalid"};
  if (m_mmio_rready) text = {text, " m_mmio_rready"};
  if (s_dma_awready) text = {text, " s_dma_awready"};
  if (s_dma_wready) text = {text, " s_dma_wready"};
  if (s_dma_bvalid) text = {text, " s_dma_bvalid"};
  if (s_dma_arready) text = {text, " s_dma_arready"};
  if (s_dma_rvalid) text = {text, " s_dma_rvalid"};
  if (s_msix_ready) text = {text, " s_msix_ready"};
  if (s_apb_pready) text = {text, " s_apb_pready"};
  if (scrub_req != 0) text = {text, $sformatf(" scrub_req=%0h", scrub_req)};
  if (irq) text = {text, " irq"};
  return text;
endfunction

// Transfers that the testbench offers and the block takes
function automatic string rst_handshakes();
  string text;
  text = "";
  if (s_rx_valid && s_rx_ready) text = {text, " s_rx"};
  if (s_dma_awvalid && s_dma_awready) text = {text, " s_dma_aw"};
  if (s_dma_wvalid && s_dma_wready) text = {text, " s_dma_w"};
  if (s_dma_arvalid && s_dma_arready) text = {text, " s_dma_ar"};
  if (m_mmio_bvalid && m_mmio_bready) text = {text, " m_mmio_b"};
  if (m_mmio_rvalid && m_mmio_rready) text = {text, " m_mmio_r"};
  if (s_msix_valid && s_msix_ready) text = {text, " s_msix"};
  if (s_apb_psel && s_apb_penable && s_apb_pready) text = {text, " s_apb"};
  return text;
endfunction

function automatic string link_reset_outputs();
  string text;
  text = "";
  if (s_rx_ready) text = {text, " s_rx_ready"};
  if (m_tx_valid) text = {text, " m_tx_valid"};
  if (rx_fc_ph_ret) text = {text, " rx_fc_ph_ret"};
  if (rx_fc_pd_ret != 0) text = {text, $sformatf(" rx_fc_pd_ret=%0d", rx_fc_pd_ret)};
  if (rx_fc_nph_ret) text = {text, " rx_fc_nph_ret"};
  if (rx_fc_npd_ret != 0) text = {text, $sformatf(" rx_fc_npd_ret=%0d", rx_fc_npd_ret)};
  if (s_msix_ready) text = {text, " s_msix_ready"};
  // an address already offered stays until taken, a new one is not offered
  if (m_mmio_awvalid && !aw_held) text = {text, " new m_mmio_awvalid"};
  if (m_mmio_arvalid && !ar_held) text = {text, " new m_mmio_arvalid"};
  if (w_held && !(m_mmio_wvalid && m_mmio_wdata == w_held_data && m_mmio_wlast == w_held_last))
    text = {text, " held W beat withdrawn"};
  return text;
endfunction

always @(posedge clk) begin
  if (reset_watch) begin
    string seen;
    if (rst) begin
      seen = {rst_outputs(), rst_handshakes()};
      if (seen != "") begin
        rst_faults++;
        check(0, $sformatf("cycle %0d of rst:%s", rst_before ? rst_index + 1 : 0, seen));
      end
    end else if (link_reset) begin
      seen = link_reset_outputs();
      if (seen != "") begin
        link_reset_faults++;
        check(0, $sformatf("cycle %0d of link_reset:%s",
                           link_reset_before ? link_reset_index + 1 : 0, seen));
      end
    end
  end
  if (rst) rst_cycles++;
  rst_index <= rst && rst_before ? rst_index + 1 : 0;
  link_reset_index <= link_reset && link_reset_before ? link_reset_index + 1 : 0;
  rst_before <= rst;
  link_reset_before <= link_reset && !rst;
  aw_held <= m_mmio_awvalid && !m_mmio_awready;
  ar_held <= m_mmio_arvalid && !m_mmio_arready;
  w_held <= m_mmio_wvalid && !m_mmio_wready;
  w_held_data <= m_mmio_wdata;
  w_held_last <= m_mmio_wlast;
end

// ----------------------------------------------------------------------------
// rst on an idle block
// ----------------------------------------------------------------------------
// Requests queued at a falling edge are offered from the next rising edge,
// even in reset. The partners flush their queues at the first reset edge and
// at the first reset edge after an offer, so nothing is queued at those edges.
task automatic reset_offers(input bit full_reset, input int vector);
  @(negedge clk);
  if (full_reset) begin
    void'(py("reset"));
    host("cfg_rd 0 0");
  end else begin
    host("cfg_rd 0 0x04");
    host("mem_rd 0 0x100 8 c");
  end
  u_dma.read(1, 0, 64'h4000, 1);
  u_dma.write(2, full_reset ? 0 : 1, 64'h8000, 1);
  msix_request(0, vector);
  u_link.rx_offer_at_reset_end = 1;
  if (full_reset) begin
    u_dma.offer_at_reset_end = 1;
    msix_offer_at_reset_end = 1;
  end
endtask

// The power-up reset is five cycles long and skips the zeroization wait, so
// 50 idle cycles follow it before a reset of four cycles.
task automatic test_reset_quiet();
  logic [31:0] value;
  logic error;
  check(rst_cycles == 5, $sformatf("power-up reset of %0d cycles, expected 5", rst_cycles));
  wait_cycles(50);

  // offered in the second and third cycles and flushed at the fourth
  rst <= 1;
  @(posedge clk);
  reset_offers(1, 2);
  wait_cycles(2);
  check(s_rx_valid && s_dma_arvalid && s_dma_awvalid && s_msix_valid,
        "requests not offered during rst");

  // offered in the first cycle after the reset
  reset_offers(1, 0);
  @(posedge clk);
  rst <= 0;
  check_first_cycle("rst", 1);
  u_apb.transfer(0, REG_ID, 0, value, error, 1);
  check(value == 32'h53504B01 && !error, $sformatf("first APB read after rst: %08x", value));
  check(rst_cycles == 9, $sformatf("%0d cycles of rst in all, expected 9", rst_cycles));
  wait_idle();
  wait_zeroize();
  apb_read(REG_IRQ_STATUS, value);
  check(value[7:0] == 8'h40, $sformatf("IRQ_STATUS %08x after rst, expected bit 6 alone", value));
  $display("rst cycles with an output high or a transfer taken: %0d", rst_faults);

  // the block works after both resets
  enumerate(3);
  clear_traffic(16);
  wait_idle();
endtask

// ----------------------------------------------------------------------------
// rst and link_reset under traffic
// ----------------------------------------------------------------------------
task automatic reset_ports_setup();
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
endtask

task automatic reset_ports_round(input int round, input bit full_reset);
  logic [31:0] value;
  logic error;
  int delay, hold, waited;
  u_mmio.ready_pct = 20;
  u_mmio.latency_max = 8;
  u_link.tx_ready_pct = 80;
  mixed_traffic(30, 2);
  clear_traffic(10);
  for (int n = 0; n < 4; n++) mmio_write(0, 256);
  msix_request(0, 1);

  // a W beat held by wready low, then the reset in a random cycle
  delay = $urandom_range(250, 20);
  wait_cycles(delay);
  waited = 0;
  do begin
    @(posedge clk);
    waited++;
  end while (!(m_mmio_wvalid && !m_mmio_wready) && waited < 3000);
  check(m_mmio_wvalid && !m_mmio_wready,
        $sformatf("round %0d: no W beat held at m_mmio before the reset", round));
  wait_cycles($urandom_range(3));
  hold = $urandom_range(6, 1);
  $display("round %0d: %s of %0d cycles at cycle %0d, %0d cycles into the traffic", round,
           full_reset ? "rst" : "link_reset", hold, cycle, delay + waited);

  if (full_reset) begin
    rst <= 1;
    // requests for the first cycle after the reset need a reset edge after
    // the one at which the partners flush
    if (hold > 1) begin
      wait_cycles(hold - 1);
      reset_offers(1, 0);
    end else begin
      void'(py("reset"));
    end
    @(posedge clk);
    rst <= 0;
    if (hold > 1) begin
      check_first_cycle("rst", 1);
      u_apb.transfer(0, REG_IRQ_ENABLE, 0, value, error, 1);
      check(value == 0 && !error, $sformatf("first APB read after rst: IRQ_ENABLE %08x", value));
    end
    u_mmio.ready_pct = 100;
    wait_idle(60000);
    wait_zeroize();
  end else begin
    link_reset <= 1;
    void'(py("link_reset"));
    if (hold > 1) begin
      wait_cycles(hold - 1);
      reset_offers(0, 1);
    end
    @(posedge clk);
    link_reset <= 0;
    if (hold > 1) begin
      check_first_cycle("link_reset", 1);
      u_apb.transfer(0, REG_IRQ_STATUS, 0, value, error, 1);
      check(value[7] && !error, $sformatf("first APB read after link_reset: IRQ_STATUS %08x",
                                          value));
    end
    u_mmio.ready_pct = 100;
    wait_idle(60000);
    check_if_status(2);
    check_stream_status(1);
    fw_cmd(OP_UNLOCK, 2);
    wait_zeroize();
  end
  apb_write(REG_IRQ_STATUS, 32'h3FF);
endtask

task automatic test_reset_ports();
  void'(py("set latency_check 0"));
  for (int round = 0; round < 12; round++) begin
    reset_ports_setup();
    reset_ports_round(round, round % 2 == 1);
  end
  $display("reset cycles with an output high: rst %0d, link_reset %0d", rst_faults,
           link_reset_faults);
  reset_ports_setup();
  mixed_traffic(30, 2);
  wait_idle(60000);
  check_if_status(2);
  check_stream_status(1);
endtask

// ----------------------------------------------------------------------------
// Zeroization while link_reset is held
// ----------------------------------------------------------------------------
localparam int ZEROIZE_BOUND = 4096;

// STATUS is read back to back from the first cycle of link_reset. The last
// read that still shows the zeroization bounds its end from below.
task automatic zeroize_hold(input int hold);
  logic [31:0] status, key_status, irq_status;
  longint unsigned start, last_busy;
  bit busy_seen;
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  @(posedge clk);
  link_reset <= 1;
  void'(py("link_reset"));
  start = cycle;
  busy_seen = 0;
  last_busy = start;
  fork
    begin
      wait_cycles(hold);
      link_reset <= 0;
    end
  join_none
  while (cycle - start < ZEROIZE_BOUND + hold + 64) begin
    apb_read(REG_STATUS, status);
    if (cycle - start < hold - 4)
      check(status[3], $sformatf("STATUS %08x %0d cycles into link_reset misses bit 3", status,
                                 cycle - start));
    if (status[0]) begin
      busy_seen = 1;
      last_busy = cycle;
    end else if (busy_seen || cycle - start > 64) begin
      break;
    end
  end
  while (cycle - start <= hold) @(posedge clk);

  $display("link_reset held %0d cycles: zeroization seen until %0d cycles after its start%s",
           hold, last_busy - start, status[0] ? ", never ended" : "");
  check(!status[0] && last_busy - start < ZEROIZE_BOUND,
        $sformatf("link_reset of %0d cycles: zeroization still running %0d cycles after the start of link_reset, bound %0d",
                  hold, last_busy - start, ZEROIZE_BOUND));
  apb_read(REG_KEY_STATUS, key_status);
  check(!key_status[2], $sformatf("KEY_STATUS %08x after the zeroization", key_status));
  apb_read(REG_IRQ_STATUS, irq_status);
  check(irq_status[6] && irq_status[7],
        $sformatf("IRQ_STATUS %08x after link_reset and its zeroization, expected bits 6 and 7",
                  irq_status));
  apb_write(REG_IRQ_STATUS, 32'h3FF);
endtask

task automatic test_zeroize_hold();
  int holds[4] = '{70, 200, 1000, 5000};
  void'(py("set latency_check 0"));
  foreach (holds[i]) begin
    stream_up(1);
    check_stream_status(1);
    wait_idle();
    zeroize_hold(holds[i]);
    wait_zeroize();
    check_stream_status(1);
  end

  // keys load again and stream traffic passes
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  mixed_traffic(30, 2);
  wait_idle(60000);
  check_if_status(2);
  check_stream_status(1);
endtask

task automatic run_test_resets(input string name);
  case (name)
    "top-reset-quiet", "top-reset-quiet-small": test_reset_quiet();
    "top-reset-ports", "top-reset-ports-small": test_reset_ports();
    "top-zeroize-hold", "top-zeroize-hold-small": test_zeroize_hold();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
