// ============================================================================
// spk_tb_tests_cover.svh : resets, credits, MMIO errors and firmware cases
// ============================================================================

// ----------------------------------------------------------------------------
// First access after each reset
// ----------------------------------------------------------------------------
// Requests queued now are offered on every port in the first cycle after the
// reset that ends at the next rising edge. The link, DMA and MSI-X drivers are
// told at a falling edge, so that none of them sees the flag a cycle early.
task automatic offer_at_reset_end(input bit full_reset);
  @(negedge clk);
  u_link.rx_offer_at_reset_end = 1;
  if (full_reset) begin
    u_dma.offer_at_reset_end = 1;
    msix_offer_at_reset_end = 1;
  end
endtask

// Every port offers its request in the cycle that first sees the reset low
task automatic check_first_cycle(input string reset_name, input bit dma);
  fork
    begin
      @(posedge clk);
      check(s_rx_valid, $sformatf("no TLP offered in the first cycle after %s", reset_name));
      check(s_msix_valid, $sformatf("no interrupt request in the first cycle after %s",
                                    reset_name));
      check(s_apb_psel, $sformatf("no APB access in the first cycle after %s", reset_name));
      check(!dma || s_dma_arvalid && s_dma_awvalid,
            $sformatf("no DMA AW and AR in the first cycle after %s", reset_name));
    end
  join_none
endtask

task automatic first_access_rst();
  logic [31:0] value;
  logic error;
  rst <= 1;
  wait_cycles(6);
  void'(py("reset"));
  host("cfg_rd 0 0");
  host("cfg_rd 0 0x10");
  u_dma.read(1, 0, 64'h4000, 1);
  u_dma.write(2, 0, 64'h8000, 1);
  msix_request(0, 0);
  offer_at_reset_end(1);
  @(posedge clk);
  rst <= 0;
  check_first_cycle("rst", 1);
  u_apb.transfer(0, REG_IRQ_ENABLE, 0, value, error, 1);
  check(value == 0 && !error, $sformatf("first APB read after rst: IRQ_ENABLE %08x", value));
  wait_idle();
  wait_zeroize();
  for (int f = 0; f < 3; f++) check_if_status(f);
endtask

// The DMA driver keeps running through link_reset, so a request queued at the
// falling edge before its end is offered in the first cycle after it.
task automatic first_access_link_reset();
  logic [31:0] value;
  logic error;
  host("cfg_rd 0 0x04");
  host("mem_rd 0 0x100 8 c");
  host("mem_wr 0 0x200 8 c");
  offer_at_reset_end(0);
  u_dma.read(3, 0, 64'h4000, 1);
  u_dma.write(4, 1, 64'h8000, 1);
  msix_request(0, 1);
  @(posedge clk);
  link_reset <= 0;
  check_first_cycle("link_reset", 1);
  u_apb.transfer(0, REG_IRQ_STATUS, 0, value, error, 1);
  check(value[7] && !error, $sformatf("first APB read after link_reset: IRQ_STATUS %08x", value));
  wait_idle();
endtask

// TLP still open after the beats of one edge, segment by segment
function automatic bit open_after(input bit open, input bit beat, input logic [SEG_N-1:0] sop,
                                  input logic [SEG_N-1:0] eop);
  if (!beat) return open;
  for (int seg = 0; seg < SEG_N; seg++) begin
    if (sop[seg]) open = 1;
    if (eop[seg]) open = 0;
  end
  return open;
endfunction

// link_reset is raised at an edge where a received TLP was open after the
// previous one, so that the cover sees the TLP open in the cycle before
task automatic link_reset_in_rx_tlp();
  bit open;
  int waited;
  open = 0;
  waited = 0;
  u_link.rx_gap_pct = 60;
  mmio_write(0, 256);
  mmio_write(0, 256);
  forever begin
    @(posedge clk);
    waited++;
    if (open || waited > 2000) break;
    open = open_after(open, s_rx_valid && s_rx_ready, s_rx_sop, s_rx_eop);
  end
  check(open, "no received TLP open to cut with link_reset");
  link_reset <= 1;
  void'(py("link_reset"));
  u_link.rx_gap_pct = 0;
  wait_cycles(6);
endtask

task automatic link_reset_in_tx_tlp();
  bit open;
  int waited;
  open = 0;
  waited = 0;
  u_link.tx_ready_pct = 40;
  dma_write(0, 8);
  forever begin
    @(posedge clk);
    waited++;
    open = open_after(open, m_tx_valid && m_tx_ready, m_tx_sop, m_tx_eop);
    if (open || waited > 2000) break;
  end
  check(open, "no transmitted TLP open to cut with link_reset");
  link_reset <= 1;
  void'(py("link_reset"));
  u_link.tx_ready_pct = 100;
  wait_cycles(6);
  link_reset <= 0;
  wait_idle();
endtask

task automatic clear_traffic(input int count);
  for (int n = 0; n < count; n++) begin
    int f;
    f = $urandom_range(2);
    case ($urandom_range(3))
      0: mmio_write(f, 4 * $urandom_range(1, 16));
      1: mmio_read(f, 4 * $urandom_range(1, 16));
      2: dma_write(f, $urandom_range(1, 4));
      default: dma_read(f, $urandom_range(1, 4));
    endcase
  end
endtask

task automatic test_first_access();
  enumerate(3);
  set_mps(0, 1);
  wait_idle();
  clear_traffic(20);
  wait_cycles(100);
  first_access_rst();

  enumerate(3);
  set_mps(0, 1);
  stream_up(1);
  bring_up(2, 1);
  wait_idle();
  link_reset_in_rx_tlp();
  first_access_link_reset();
  check_if_status(2);
  check_stream_status(1);
  fw_cmd(OP_UNLOCK, 2);

  enumerate(3);
  link_reset_in_tx_tlp();
  check_if_status(0);

  enumerate(3);
  clear_traffic(20);
  wait_idle();
endtask

// ----------------------------------------------------------------------------
// Receive and transmit credits at their limits
// ----------------------------------------------------------------------------
int tx_double_starts = 0;

always @(posedge clk)
  if (m_tx_valid && m_tx_ready && &m_tx_sop && SEG_N > 1) tx_double_starts++;

function automatic longint rx_held_pd();
  return u_link.rx_used_pd - u_link.rx_ret_pd;
endfunction

function automatic longint rx_held_npd();
  return u_link.rx_used_npd - u_link.rx_ret_npd;
endfunction

task automatic test_credit_limits();
  longint most;
  int sent_before, posted_before, np_before;
  enumerate(6);
  set_mps(0, 1);
  wait_idle();
  void'(py("set latency_check 0"));

  // posted data held while the MMIO target takes nothing
  u_mmio.ready_pct = 0;
  for (int n = 0; n < 36; n++) mmio_write(0, 256);
  most = 0;
  repeat (600) begin
    @(posedge clk);
    if (rx_held_pd() > most) most = rx_held_pd();
  end
  check(most > PD_CREDITS - 16, $sformatf("at most %0d of %0d posted data credits held", most,
                                          PD_CREDITS));
  u_mmio.ready_pct = 100;
  wait_idle();

  // configuration writes held behind completions that cannot leave
  u_link.tx_ready_pct = 0;
  for (int n = 0; n < 48; n++) host("cfg_wr 0 0x04 3 6");
  most = 0;
  repeat (600) begin
    @(posedge clk);
    if (rx_held_npd() > most) most = rx_held_npd();
  end
  // The large build stops s_rx with 13 configuration writes in its pipeline,
  // short of its 16 credits, so only the small build fills them.
  $display("at most %0d of %0d non-posted data credits held", most, NPD_CREDITS);
  if (BUILD == "small")
    check(most == NPD_CREDITS, $sformatf("at most %0d of %0d non-posted data credits held", most,
                                         NPD_CREDITS));
  u_link.tx_ready_pct = 100;
  wait_idle();

  // transmit posted data credits run out before the headers do
  u_link.tx_window_ph = 64;
  wait_cycles(20);
  u_link.tx_hold = 1;
  wait_cycles(20);
  posted_before = u_link.tx_used_pd;
  for (int n = 0; n < 6; n++) dma_write(n % 3, 2048 / (DATA_W / 8));
  wait_cycles(1500);
  check(12'(u_link.tx_fc_pd_limit - u_link.tx_used_pd) < 16,
        $sformatf("posted data credits left with the limit held: %0d",
                  12'(u_link.tx_fc_pd_limit - u_link.tx_used_pd)));
  check(u_link.tx_used_pd - posted_before <= 256,
        $sformatf("%0d posted data credits used against a window of 256",
                  u_link.tx_used_pd - posted_before));
  u_link.tx_hold = 0;
  wait_idle(60000);

  // transmit non-posted headers run out
  u_link.tx_hold = 1;
  wait_cycles(20);
  np_before = u_link.tx_used_nph;
  for (int n = 0; n < 3; n++) dma_read(n, 4096 / (DATA_W / 8), n);
  wait_cycles(1500);
  check(8'(u_link.tx_fc_nph_limit - u_link.tx_used_nph) == 0,
        $sformatf("non-posted headers left with the limit held: %0d",
                  8'(u_link.tx_fc_nph_limit - u_link.tx_used_nph)));
  check(u_link.tx_used_nph - np_before <= 16,
        $sformatf("%0d MRds sent against a window of 16", u_link.tx_used_nph - np_before));
  u_link.tx_hold = 0;
  wait_idle(60000);

  // short completions, reads and interrupts queued behind a slow link
  for (int v = 0; v < 4; v++) msix_entry(0, v, 0);
  msix_control(0, 1, 0);
  msix_settle();
  u_link.tx_ready_pct = 15;
  sent_before = tx_double_starts;
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < 12; n++) host($sformatf("cfg_rd %0d 0", n % 4));
    for (int n = 0; n < 6; n++) dma_read(n % 3, 1);
    for (int v = 0; v < 4; v++) msix_request(0, v);
    wait_cycles(150);
  end
  u_link.tx_ready_pct = 100;
  wait_idle(60000);
  $display("two TLP starts in %0d transmit beats", tx_double_starts - sent_before);
endtask

// ----------------------------------------------------------------------------
// Two transmit starts per beat
// ----------------------------------------------------------------------------
// Clear MRds, MSI-X MWrs and configuration completions fit in segment 0, and
// a one-beat DMA write ends in segment 0 of its second beat, so each of them
// leaves segment 1 free for the next TLP. The PF and VFs 1 and 2 are clear.
longint tx_beats = 0;

always @(posedge clk) if (m_tx_valid && m_tx_ready) tx_beats++;

task automatic two_starts_burst(input int count);
  for (int n = 0; n < count; n++) begin
    int f;
    f = $urandom_range(2);
    case ($urandom_range(5))
      0, 1: dma_read(f, 1, n % 8);
      2: dma_write(f, 1);
      3: msix_request(f, $urandom_range(7));
      4: host($sformatf("cfg_rd %0d 0x%0x", f, 4 * $urandom_range(15)));
      default: host($sformatf("cfg_wr %0d 0x04 3 %0d", f, f == 0 ? 6 : 4));
    endcase
  end
endtask

task automatic test_tx_two_starts();
  longint beats_before;
  int starts_before, rounds;
  rounds = 12;
  enumerate(6);
  for (int f = 0; f < 3; f++) begin
    for (int v = 0; v < 8; v++) msix_entry(f, v, 0);
    msix_control(f, 1, 0);
  end
  msix_settle();

  // TLPs queue behind one another, so none of them is timed
  void'(py("set latency_check 0"));

  // The limits only grow, so the wider windows stay for the rest of the run.
  u_link.tx_window_ph = 64;
  u_link.tx_window_pd = 1024;
  u_link.tx_window_nph = 64;
  u_link.tx_window_npd = 64;
  wait_cycles(20);
  beats_before = tx_beats;
  starts_before = tx_double_starts;

  // free-running link
  for (int round = 0; round < rounds; round++) begin
    two_starts_burst(40);
    wait_idle(40000);
  end

  // m_tx held low in most cycles, so every queue holds several TLPs
  u_link.tx_ready_pct = 25;
  for (int round = 0; round < rounds; round++) begin
    two_starts_burst(40);
    wait_cycles(200);
  end
  u_link.tx_ready_pct = 100;
  wait_idle(60000);

  $display("two TLP starts in %0d of %0d transmit beats", tx_double_starts - starts_before,
           tx_beats - beats_before);
  check(SEG_N == 1 || tx_double_starts != starts_before,
        $sformatf("no transmit beat of %0d carried two TLP starts", tx_beats - beats_before));
endtask

// ----------------------------------------------------------------------------
// MMIO read errors
// ----------------------------------------------------------------------------
task automatic mmio_read_error(input int func, input int offset, input int nbytes,
                               input logic [1:0] resp, input string prot = "c",
                               input int skip = 0);
  u_mmio.r_error_resp = resp;
  u_mmio.r_error_skip = skip;
  u_mmio.r_error_count = 1;
  host($sformatf("mem_rd %0d %0d %0d %s", func, offset, nbytes, prot));
  wait_idle();
  check(u_mmio.r_error_count == 0, "MMIO read error never answered");
endtask

task automatic test_mmio_errors();
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  wait_idle();

  // SLVERR and DECERR on one-block reads, clear and on a stream
  mmio_read_error(0, 'h1000, 8, 2'b10);
  aer_check(0);
  mmio_read_error(0, 'h1040, 64, 2'b11);
  aer_check(0);
  mmio_read_error(1, 'h2008, 4, 2'b10);
  mmio_read_error(1, 'h2010, 16, 2'b11);
  aer_check(1);
  mmio_read_error(2, 'h3000, 32, 2'b10, "o");
  mmio_read_error(2, 'h3100, 8, 2'b11, "o");
  aer_check(2);

  // reads after the errors return data
  for (int n = 0; n < 4; n++) begin
    mmio_read(0, 4 * $urandom_range(1, 32));
    mmio_read(2, 4 * $urandom_range(1, 32), "o");
  end
  wait_idle();
  check_if_status(2);
  check_stream_status(1);
endtask

// An error on the last block of a read ends it after the earlier blocks
task automatic test_mmio_error_tail();
  enumerate(6);
  stream_up(1);
  bring_up(2, 1);
  mmio_read_error(0, 'h4020, 96, 2'b11, "c", 1);
  mmio_read_error(2, 'h5000, 128, 2'b10, "o", 1);
  aer_check(0);
  aer_check(2);
  mmio_read(0, 64);
  wait_idle();
endtask

// ----------------------------------------------------------------------------
// Firmware register and command cases
// ----------------------------------------------------------------------------
task automatic check_irq();
  logic [31:0] status, enable;
  apb_read(REG_IRQ_STATUS, status);
  apb_read(REG_IRQ_ENABLE, enable);
  wait_cycles(1);
  check(irq == |(status & enable), $sformatf("irq %0d with IRQ_STATUS %08x IRQ_ENABLE %08x", irq,
                                             status, enable));
endtask

task automatic apb_unmapped(input logic [15:0] addr);
  logic [31:0] value;
  logic error;
  u_apb.transfer(1, addr, 32'hFFFF_FFFF, value, error);
  check(error, $sformatf("APB write to %04x outside the map without PSLVERR", addr));
  u_apb.transfer(0, addr, 0, value, error);
  check(error && value == 0, $sformatf("APB read of %04x outside the map: %08x, PSLVERR %0d",
                                       addr, value, error));
endtask

task automatic key_load_refused(input int stream, input int sub);
  logic [31:0] status;
  apb_write(REG_IRQ_STATUS, 32'h4);
  apb_write(REG_KEY_CTL, 32'(sub) << 1 | 32'(stream) << 8);
  apb_read(REG_KEY_STATUS, status);
  check(status[1] && !status[0], $sformatf("KEY_STATUS %08x after a refused load of %0d/%0d",
                                           status, stream, sub));
  apb_read(REG_IRQ_STATUS, status);
  check(status[2], $sformatf("IRQ_STATUS %08x misses the refused key load", status));
endtask

task automatic test_firmware();
  logic [31:0] value;
  int vf;
  vf = 4;
  enumerate(6);

  // addresses outside the register map
  apb_unmapped(16'h0030);
  apb_unmapped(16'h0130);
  apb_unmapped(16'h2004);
  apb_read(REG_ID, value);
  check(value == 32'h53504B01, $sformatf("ID register %08x after unmapped accesses", value));

  // irq follows IRQ_STATUS and IRQ_ENABLE
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  check_irq();
  apb_write(REG_IRQ_ENABLE, 32'h1);
  fw_cmd(OP_STREAM_OFF, 0, 3);
  wait_zeroize();
  check_irq();
  check(irq, "irq low with command done enabled");
  apb_write(REG_IRQ_ENABLE, 32'h0);
  check_irq();
  apb_write(REG_IRQ_ENABLE, 32'h1);
  check_irq();
  apb_write(REG_IRQ_STATUS, 32'h1);
  check_irq();
  check(!irq, "irq high after command done was cleared");
  apb_write(REG_IRQ_ENABLE, 32'h3FF);
  check_irq();

  // arguments out of range, inactive stream, keys not loaded
  fw_cmd(OP_BIND, FUNC_N, 0);
  fw_cmd(OP_LOCK, FUNC_N + 1);
  fw_cmd(7, 0);
  fw_cmd(15, 0);
  fw_cmd(OP_STREAM_ON, 0, STREAM_N);
  fw_cmd(OP_KEYSET, 0, STREAM_N, 1);
  fw_cmd(OP_BIND, vf, 1);
  fw_cmd(OP_KEYSET, 0, 1, 0);
  fw_cmd(OP_STREAM_ON, 0, 1);
  check_irq();

  // refused key loads, then a load that clears the refusal
  key_load_refused(1, 3);
  key_load_refused(STREAM_N, 0);
  check_stream_status(1);
  check_irq();
  stream_up(1);
  stream_up(2);
  fw_cmd(OP_KEYSET, 0, 1, 1);
  check_stream_status(1);

  // CMD written while LOCK waits for the function's reads
  fw_cmd(OP_BIND, vf, 1);
  cpl_pump = 0;
  dma_read(vf, 4, 3);
  wait_cycles(400);
  fw_cmd_issue(OP_LOCK, vf);
  void'(py($sformatf("set waiting %0d", 'h100 | vf)));
  wait_cycles(100);
  apb_write(REG_CMD, OP_STREAM_OFF | 2 << 16);
  apb_read(REG_CMD_STATUS, value);
  check(value[0] && value[7:4] == 5 && value[11:8] == OP_LOCK,
        $sformatf("CMD_STATUS %08x after a CMD write during LOCK", value));
  cpl_pump = 1;
  fw_cmd_wait();
  void'(py($sformatf("set waiting %0d", vf)));
  wait_idle();
  check_stream_status(2);
  fw_cmd(OP_START, vf);

  // ignore-class and error-class writes seen after an IF_STATUS read of RUN
  check_if_status(vf);
  host($sformatf("cfg_wr %0d 0x08 15 0x%08x", vf, 32'h1234_5678));
  host($sformatf("cfg_wr %0d 0x00 15 0x%08x", vf, 32'h0));
  host($sformatf("cfg_rd %0d 0x08", vf));
  wait_idle();
  check_if_status(vf);
  host($sformatf("cfg_wr %0d 0x48 2 0x%08x", vf, 32'h2910 & ~32'h7000 | 32'h1000));
  host($sformatf("cfg_rd %0d 0x48", vf));
  wait_idle();
  check_if_status(vf);
  fw_cmd(OP_UNLOCK, vf);

  // a counter mismatch fails the stream, whose commands then end BAD_STREAM
  bring_up(3, 2);
  host($sformatf("mem_wr 3 %0d 8 o", mmio_offset(3, 8)));
  host($sformatf("mem_wr 3 %0d 8 o counter=40", mmio_offset(3, 8)));
  wait_idle();
  check_stream_status(2);
  check_if_status(3);
  fw_cmd(OP_KEYSET, 0, 2, 0);
  fw_cmd(OP_BIND, 5, 2);
  fw_cmd(OP_UNLOCK, 3);
  fw_cmd(OP_STREAM_OFF, 0, 2);
  check_stream_status(2);
  check_irq();

  // DOE Error and Data Object Ready as firmware reads them
  host("cfg_wr 0 0x190 15 0x00011234");
  wait_idle();
  doe_go();
  doe_fw_check(REG_DOE_STATUS);
  host("cfg_wr 0 0x188 1 1");
  wait_idle();
  doe_fw_event();
  doe_fw_state();
  doe_fw_write(REG_DOE_CTL, 4);
  doe_object(3);
  doe_go();
  doe_fw_event();
  doe_fw_reads(4);
  doe_fw_answer(2);
  wait_idle();
  doe_fw_check(REG_DOE_STATUS);
  doe_host_status();
  doe_host_reads(2);
  doe_host_status();
  doe_fw_state();

  apb_write(REG_IRQ_ENABLE, 32'h0);
  apb_write(REG_IRQ_STATUS, 32'h3FF);
  check_irq();
endtask

task automatic test_cmd_nop();
  enumerate(2);
  fw_cmd(0, 0);
  fw_cmd(0, 1, 2);
  check_if_status(0);
endtask

// ----------------------------------------------------------------------------
// Longest DMA bursts
// ----------------------------------------------------------------------------
// A full-width burst of 256 beats would cross 4 KiB in either build, so the
// longest legal one is a 4 KiB page. A burst of 256 16-byte beats fills one
// page as well, and is refused for its size.
task automatic test_dma_longest();
  int page_beats;
  page_beats = 4096 / (DATA_W / 8);
  enumerate(6);
  wait_idle();
  void'(py("set latency_check 0"));
  for (int f = 0; f < 3; f++) begin
    dma_write(f, page_beats);
    dma_read(f, page_beats);
  end
  wait_idle(60000);
  u_dma.write(5, 1, 64'h0000_0001_0000_3000, 256, 4);
  u_dma.read(6, 1, 64'h0000_0001_0000_5000, 256, 4);
  u_dma.read(7, 2, 64'h7800, 256, 3);
  wait_idle(60000);
  dma_write(1, page_beats);
  dma_read(2, page_beats);
  wait_idle(60000);
endtask

// ----------------------------------------------------------------------------
// MSI-X pick between the PF and VF 63
// ----------------------------------------------------------------------------
int msix_order[$];
bit msix_watch = 0;

function automatic logic [7:0] tx_byte(input logic [255:0] segment, input int index);
  return segment[8*index+:8];
endfunction

// MSI-X MWrs at m_tx, by the function that their address names
always @(posedge clk)
  if (msix_watch && m_tx_valid && m_tx_ready)
    for (int seg = 0; seg < SEG_N; seg++) begin
      logic [255:0] segment;
      logic [31:0] address;
      int body;
      segment = m_tx_data[256*seg+:256];
      if (!m_tx_sop[seg] || segment[7:0] == 8'h9E) continue;
      if (segment[7:0] != 8'h40 && segment[7:0] != 8'h60) continue;
      if (tx_byte(segment, 3) != 1 || tx_byte(segment, 7) != 8'h0F) continue;
      body = segment[5] ? 16 : 12;
      address = {tx_byte(segment, body - 4), tx_byte(segment, body - 3),
                 tx_byte(segment, body - 2), tx_byte(segment, body - 1)};
      if (address[31:20] == 12'hFEE) msix_order.push_back(int'(address[19:12]));
    end

task automatic test_msix_fair();
  int last, pf_run, pf_run_most, start;
  int counts[2];
  last = FUNC_N - 1;
  enumerate(last);
  for (int v = 0; v < msix_vectors(0); v++) msix_entry(0, v, 0);
  for (int v = 0; v < msix_vectors(last); v++) msix_entry(last, v, 0);
  msix_control(0, 1, 1);
  msix_control(last, 1, 1);
  msix_settle();

  // every vector of both functions pending behind the Function Mask
  for (int v = 0; v < msix_vectors(0); v++) begin
    msix_request(0, v);
    if (v < msix_vectors(last)) msix_request(last, v);
  end
  wait_idle();
  // both unmask writes go out together, VF 63 first
  msix_order.delete();
  msix_watch = 1;
  host($sformatf("cfg_wr %0d 0x80 12 0x%08x", last, 32'h8000_0000));
  host($sformatf("cfg_wr 0 0x80 12 0x%08x", 32'h8000_0000));
  msix_settle();
  msix_watch = 0;

  // After a start-up of a few messages the two functions alternate, so the PF
  // never sends two in a row while VF 63 still has a vector pending.
  counts = '{0, 0};
  pf_run = 0;
  pf_run_most = 0;
  start = 4;
  foreach (msix_order[i]) begin
    counts[msix_order[i] == last]++;
    if (msix_order[i] == last) pf_run = 0;
    else pf_run++;
    if (i >= start && counts[1] < msix_vectors(last) && pf_run > pf_run_most)
      pf_run_most = pf_run;
  end
  check(counts[0] == msix_vectors(0) && counts[1] == msix_vectors(last),
        $sformatf("%0d PF and %0d VF %0d messages on unmask", counts[0], counts[1], last));
  check(pf_run_most <= 1 && pf_run_most < FUNC_N,
        $sformatf("%0d PF messages in a row while VF %0d had vectors pending", pf_run_most,
                  last));
endtask

// ----------------------------------------------------------------------------
// Test selection
// ----------------------------------------------------------------------------
function automatic bit cover_test(input string name);
  case (name)
    "top-first-access", "top-first-access-small", "top-credit-limits",
    "top-credit-limits-small", "top-mmio-errors", "top-mmio-error-tail", "top-firmware",
    "top-cmd-nop", "top-dma-longest", "top-dma-longest-small", "top-msix-fair",
    "top-tx-two-starts":
      return 1;
    default: return 0;
  endcase
endfunction

task automatic run_test_cover(input string name);
  case (name)
    "top-first-access", "top-first-access-small": test_first_access();
    "top-credit-limits", "top-credit-limits-small": test_credit_limits();
    "top-mmio-errors": test_mmio_errors();
    "top-mmio-error-tail": test_mmio_error_tail();
    "top-firmware": test_firmware();
    "top-cmd-nop": test_cmd_nop();
    "top-dma-longest", "top-dma-longest-small": test_dma_longest();
    "top-msix-fair": test_msix_fair();
    "top-tx-two-starts": test_tx_two_starts();
    default: check(0, $sformatf("unknown test %s", name));
  endcase
endtask
