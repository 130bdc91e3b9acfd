// ============================================================================
// tb_cfg_tdi_tests.svh : directed sequence of the cfg, tdi and APB testbench
// ============================================================================

localparam logic [31:0] DEVCTL_DEFAULT = 32'h0000_2910;
localparam logic [31:0] DEVCTL_SETUP = 32'h0000_2935;
localparam int LAST_VF = FUNC_N - 1;

logic   [31:0] rd;
logic   [ 1:0] dec;
logic   [ 3:0] st;
longint        error_cycle[FUNC_N];

// Cycle at which every function last entered ERROR
always @(posedge clk) begin
  for (int f = 0; f < FUNC_N; f++) begin
    if (if_state[f*2+:2] != IF_ERROR && u_tdi.u_func.state_next[f*2+:2] == IF_ERROR) begin
      error_cycle[f] <= cycle;
    end
  end
end

task automatic reset_all();
  @(negedge clk);
  rst = 1'b1;
  wait_cycles(4);
  rst = 1'b0;
endtask

// --------------------------------------------------------------------------
// Enumeration of the PF and a VF
// --------------------------------------------------------------------------
task automatic test_enumeration();
  logic [7:0] ptr;
  int hops;

  // first access right after reset waits for the row sweep
  expect_read(0, R_ID, 32'hFFFF_FFFF, 32'h5350_1234, "PF vendor and device");
  expect_write(0, R_CMD, 4'h3, 32'h0000_0000, ALLOW, "bus capture write");
  check(cfg_bus == host_bus, "bus captured from the routing ID");
  expect_read(0, R_CLASS, 32'hFFFF_FFFF, 32'h1200_0001, "class and revision");
  expect_read(0, R_CACHE, 32'hFFFF_0000, 32'h0000_0000, "header type 0");
  expect_read(0, R_CMD, 32'hFFFF_0000, 32'h0010_0000, "status capability list");
  expect_read(0, R_CAPPTR, 32'h0000_00FF, 32'h0000_0040, "capability pointer");

  // walk the chain
  ptr  = 8'h40;
  hops = 0;
  while (ptr != 8'h00 && hops < 8) begin
    cfg_read(0, ptr / 4, rd);
    case (hops)
      0: check(ptr == 8'h40 && rd[7:0] == 8'h10, "chain: PCI Express at 0x40");
      1: check(ptr == 8'h80 && rd[7:0] == 8'h11, "chain: MSI-X at 0x80");
      2: check(ptr == 8'h90 && rd[7:0] == 8'h09 && rd[23:16] == 8'h10, "chain: vendor at 0x90");
      default: check(1'b0, "chain too long");
    endcase
    ptr = rd[15:8];
    hops++;
  end
  check(hops == 3, "three standard capabilities");
  expect_read(0, R_EXP, 32'hFFFF_FFFF, 32'h0002_8010, "PCI Express v2 endpoint");
  expect_read(0, R_DEVCAP, 32'h1000_0007, 32'h1000_0001, "DEVCAP MPS 256 and FLR");
  expect_read(0, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "Device Control default");
  expect_read(0, R_MSIX, 32'hFFFF_FFFF, 32'h001F_9011, "PF MSI-X 32 vectors");
  expect_read(0, R_MSIX_TBL, 32'hFFFF_FFFF, 32'h000F_0000, "PF MSI-X table");
  expect_read(0, R_MSIX_PBA, 32'hFFFF_FFFF, 32'h000F_8000, "PF MSI-X PBA");

  // walk the extended chain
  begin
    logic [11:0] next;
    next = 12'h100;
    hops = 0;
    while (next != 12'h000 && hops < 8) begin
      cfg_read(0, next / 4, rd);
      case (hops)
        0: check(next == 12'h100 && rd == AER_HEADER_PF, "extended chain: AER at 0x100");
        1: check(next == 12'h140 && rd == SRIOV_HEADER, "extended chain: SR-IOV at 0x140");
        2: check(next == 12'h180 && rd == DOE_HEADER, "extended chain: DOE at 0x180");
        default: check(1'b0, "extended chain too long");
      endcase
      next = rd[31:20];
      hops++;
    end
    check(hops == 3, "three extended capabilities on the PF");
  end
  expect_read(0, R_SRIOV_VFS, 32'hFFFF_FFFF, {16'(FUNC_N - 1), 16'(FUNC_N - 1)},
              "Total and Initial VFs");
  expect_read(0, R_VF_OFS, 32'hFFFF_FFFF, 32'h0001_0001, "VF offset and stride");
  expect_read(0, R_VF_DID, 32'hFFFF_0000, 32'h5351_0000, "VF device ID");
  expect_read(0, R_PGSUP, 32'hFFFF_FFFF, 32'h0000_0553, "supported page sizes");
  expect_read(0, R_PAGE, 32'hFFFF_FFFF, 32'h0000_0001, "system page size");
  expect_read(0, 'h1C0 / 4, 32'hFFFF_FFFF, 32'h0, "no capability at 0x1C0");

  // BAR sizing with all ones
  expect_write(0, R_BAR0, 4'hF, 32'hFFFF_FFFF, ALLOW, "BAR0 sizing");
  expect_read(0, R_BAR0, 32'hFFFF_FFFF, 32'hFFF0_0004, "BAR0 1 MiB 64-bit");
  expect_write(0, R_BAR1, 4'hF, 32'hFFFF_FFFF, ALLOW, "BAR1 sizing");
  expect_read(0, R_BAR1, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "BAR1 upper");
  expect_read(0, 'h18 / 4, 32'hFFFF_FFFF, 32'h0, "BAR2 absent");
  expect_write(0, R_VFBAR0, 4'hF, 32'hFFFF_FFFF, ALLOW, "VF BAR0 sizing");
  expect_read(0, R_VFBAR0, 32'hFFFF_FFFF, 32'hFFFF_0004, "VF BAR0 64 KiB 64-bit");
  expect_write(0, R_BAR0, 4'hF, 32'hA000_0000, ALLOW, "BAR0 assign");
  expect_write(0, R_BAR1, 4'hF, 32'h0000_0001, ALLOW, "BAR1 assign");
  expect_write(0, R_VFBAR0, 4'hF, 32'hB000_0000, ALLOW, "VF BAR0 assign");
  expect_write(0, R_VFBAR1, 4'hF, 32'h0000_0002, ALLOW, "VF BAR1 assign");
  check(cfg_pf_bar0 == 64'h0000_0001_A000_0000, "cfg_pf_bar0");
  check(cfg_vf_bar0 == 64'h0000_0002_B000_0000, "cfg_vf_bar0");
endtask

task automatic test_sriov();
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_FFFF, ALLOW, "NumVFs too large");
  expect_read(0, R_NUMVF, 32'h0000_FFFF, 32'(FUNC_N - 1), "NumVFs clamped to TotalVFs");
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "NumVFs 7");
  expect_write(0, R_PAGE, 4'hF, 32'h0000_0002, ALLOW, "page size 8 KiB");
  expect_read(0, R_PAGE, 32'hFFFF_FFFF, 32'h0000_0002, "page size read");
  expect_write(0, R_PAGE, 4'hF, 32'h0000_0001, ALLOW, "page size 4 KiB");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable, VF MSE, ARI");
  check(cfg_vf_en && cfg_vf_mse && cfg_num_vfs == 16'd7, "SR-IOV enabled with 7 VFs");
  check(cfg_mem_en[1] && cfg_mem_en[LAST_VF], "VF memory enable follows VF MSE");
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0003, ALLOW, "NumVFs while enabled");
  expect_read(0, R_NUMVF, 32'h0000_FFFF, 32'h0000_0007, "NumVFs read-only while enabled");

  // VF header
  expect_read(1, R_ID, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "VF vendor and device read as ones");
  expect_read(1, R_CLASS, 32'hFFFF_FFFF, 32'h1200_0001, "VF class");
  expect_read(1, R_CAPPTR, 32'h0000_00FF, 32'h0000_0040, "VF capability pointer");
  expect_read(1, R_BAR0, 32'hFFFF_FFFF, 32'h0, "VF header BAR0 zero");
  expect_read(1, R_MSIX, 32'hFFFF_FFFF, 32'h0007_9011, "VF MSI-X 8 vectors");
  expect_read(1, R_MSIX_TBL, 32'hFFFF_FFFF, 32'h0000_E000, "VF MSI-X table");
  expect_read(1, R_MSIX_PBA, 32'hFFFF_FFFF, 32'h0000_F000, "VF MSI-X PBA");
  expect_read(1, R_AER, 32'hFFFF_FFFF, AER_HEADER_VF, "VF extended chain is AER alone");
  expect_read(1, R_SRIOV, 32'hFFFF_FFFF, 32'h0, "VF has no SR-IOV capability");
  begin
    int doe_start = doe_count;
    expect_read(1, R_DOE, 32'hFFFF_FFFF, 32'h0, "VF has no DOE capability");
    check(doe_count == doe_start, "VF read at 0x180 not forwarded to the DOE");
  end
  expect_read(LAST_VF, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "last VF Device Control");

  // Clearing VF Enable resets the VFs' MSI-X Message Control
  expect_write(1, R_MSIX, 4'hC, 32'h4000_0000, ALLOW, "VF MSI-X Function Mask");
  expect_read(1, R_MSIX, 32'hFFFF_FFFF, 32'h4007_9011, "VF MSI-X Function Mask set");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ALLOW, "VF Enable cleared");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable set again");
  expect_read(1, R_MSIX, 32'hFFFF_FFFF, 32'h0007_9011, "VF MSI-X Function Mask reset");
endtask

// --------------------------------------------------------------------------
// AER and DOE forwarding, error status bits and enables
// --------------------------------------------------------------------------
task automatic test_ext_caps();
  int aer_before, doe_before, clr_before, reset_before;

  // AER of the PF and of a VF, every register of the block forwarded
  aer_before = aer_count;
  expect_write(0, R_AER_MASK, 4'hF, 32'h0010_1000, ALLOW, "PF AER mask write");
  check(aer_count == aer_before + 1 && aer_last_func == 0 && aer_last_reg == 2 && aer_last_write &&
            aer_last_be == 4'hF && aer_last_data == 32'h0010_1000,
        "PF AER write forwarded with register 2");
  expect_read(0, R_AER_MASK, 32'hFFFF_FFFF, 32'h0010_1000, "PF AER mask read back");
  check(aer_last_func == 0 && aer_last_reg == 2 && !aer_last_write, "PF AER read forwarded");
  expect_write(LAST_VF, R_AER_LOG3, 4'h6, 32'h00AB_CD00, ALLOW, "last VF AER write");
  check(aer_last_func == LAST_VF && aer_last_reg == 10 && aer_last_be == 4'h6,
        "VF AER write forwarded with its function and byte enables");
  expect_read(LAST_VF, R_AER_LOG3, 32'hFFFF_FFFF, 32'h00AB_CD00, "last VF AER read back");
  expect_read(0, R_AER_LOG3, 32'hFFFF_FFFF, 32'h0, "PF AER register of its own");
  expect_read(2, R_AER_LAST, 32'hFFFF_FFFF, 32'h0, "last AER offset");
  check(aer_last_func == 2 && aer_last_reg == 15, "offset 0x13C forwarded as register 15");
  check(aer_count == aer_before + 6, "one AER access per request");

  // DOE of the PF only, 0x180 to 0x197
  doe_before = doe_count;
  expect_write(0, R_DOE_CTRL, 4'h1, 32'h0000_0002, ALLOW, "DOE control write");
  check(doe_count == doe_before + 1 && doe_last_reg == 2 && doe_last_write,
        "DOE write forwarded with register 2");
  expect_read(0, R_DOE_CTRL, 32'hFFFF_FFFF, 32'h0000_0002, "DOE control read back");
  expect_write(0, R_DOE_READ, 4'hF, 32'h1234_5678, ALLOW, "DOE last register write");
  check(doe_last_reg == 5, "offset 0x194 forwarded as register 5");
  expect_read(0, R_DOE_READ, 32'hFFFF_FFFF, 32'h1234_5678, "DOE last register read back");
  expect_write(0, 'h198 / 4, 4'hF, 32'hFFFF_FFFF, ALLOW, "write past the DOE registers");
  expect_read(0, 'h198 / 4, 32'hFFFF_FFFF, 32'h0, "read past the DOE registers");
  expect_write(1, R_DOE_CTRL, 4'hF, 32'hFFFF_FFFF, ALLOW, "VF write at the DOE offset");
  check(doe_count == doe_before + 4, "only the PF's DOE range reaches the DOE");
  check(aer_count == aer_before + 6, "DOE accesses do not reach AER");

  // PCI_STATUS and PCI_EXP_DEVSTA error bits read through, W1C forwarded
  @(negedge clk);
  err_pci_status[3*5+:5] = 5'b10101;
  err_devsta[3*3+:3]     = 3'b101;
  expect_read(3, R_CMD, 32'hFFFF_0000, 32'hA810_0000, "VF status error bits");
  expect_read(3, R_DEVCTL, 32'hFFFF_0000, 32'h000A_0000, "VF Device Status error bits");
  expect_read(4, R_CMD, 32'hFFFF_0000, 32'h0010_0000, "other function's status clear");
  clr_before = sta_clr_count;
  expect_write(3, R_CMD, 4'h3, 32'hFFFF_0000, ALLOW, "Command write without the status bytes");
  expect_write(3, R_DEVCTL, 4'h3, 32'h000E_2910, ALLOW, "Device Control write only");
  check(sta_clr_count == clr_before, "no clear without the status byte enables");
  expect_write(3, R_CMD, 4'h8, 32'h2000_0000, ALLOW, "clear REC_MASTER_ABORT");
  check(sta_clr_count == clr_before + 1, "status clear forwarded once");
  expect_read(3, R_CMD, 32'hFFFF_0000, 32'h8810_0000, "REC_MASTER_ABORT cleared alone");
  expect_write(3, R_DEVCTL, 4'h4, 32'h0002_0000, ALLOW, "clear NFED");
  expect_read(3, R_DEVCTL, 32'hFFFF_0000, 32'h0008_0000, "NFED cleared alone");
  expect_write(3, R_CMD, 4'hC, 32'hFFFF_0000, ALLOW, "clear every status bit");
  expect_write(3, R_DEVCTL, 4'hC, 32'hFFFF_0000, ALLOW, "clear every Device Status bit");
  expect_read(3, R_CMD, 32'hFFFF_0000, 32'h0010_0000, "status error bits cleared");
  expect_read(3, R_DEVCTL, 32'hFFFF_0000, 32'h0000_0000, "Device Status error bits cleared");
  check(sta_clr_count == clr_before + 4, "one clear per W1C write");

  // error reporting enables and SERR Enable
  expect_write(3, R_DEVCTL, 4'h1, 32'h0000_001A, ALLOW, "VF error reporting enables");
  check(cfg_err_en[3*4+:4] == 4'hA && cfg_err_en[4*4+:4] == 4'h0, "cfg_err_en of the VF");
  expect_read(3, R_DEVCTL, 32'h0000_000F, 32'h0000_000A, "error reporting enables read back");
  expect_write(0, R_CMD, 4'h3, 32'h0000_0100, ALLOW, "PF SERR Enable");
  check(cfg_serr_en, "cfg_serr_en set");
  expect_write(3, R_CMD, 4'h3, 32'h0000_0100, ALLOW, "VF SERR Enable is read-only");
  expect_write(0, R_CMD, 4'h3, 32'h0000_0000, ALLOW, "PF SERR Enable cleared");
  check(!cfg_serr_en, "cfg_serr_en clear");

  // function-level reset pulse and the enables it clears
  reset_before = func_reset_count;
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "VF 3 Initiate FLR");
  wait_cycles(40);
  check(func_reset_count == reset_before + 1 && func_reset_last == 3, "one reset pulse for VF 3");
  check(cfg_err_en[3*4+:4] == 4'h0, "FLR clears the error reporting enables");

  // a VF Enable clear resets the VFs' enables without a reset pulse
  expect_write(2, R_DEVCTL, 4'h1, 32'h0000_001F, ALLOW, "VF 2 error reporting enables");
  expect_write(0, R_DEVCTL, 4'h1, 32'h0000_001F, ALLOW, "PF error reporting enables");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ALLOW, "VF Enable cleared");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable set again");
  check(cfg_err_en[2*4+:4] == 4'h0 && cfg_err_en[3:0] == 4'hF,
        "VF Enable clear resets the VF enables and keeps the PF's");
  check(func_reset_count == reset_before + 1, "no reset pulse for a VF Enable clear");
  expect_write(0, R_DEVCTL, 4'h1, 32'h0000_0010, ALLOW, "PF error reporting enables cleared");
endtask

// Register values the lock tests compare against
task automatic setup_function(input int f);
  expect_write(f, R_CMD, 4'h3, 32'h0000_0006, ALLOW, $sformatf("f%0d memory and bus master", f));
  expect_write(f, R_DEVCTL, 4'h3, DEVCTL_SETUP, ALLOW, $sformatf("f%0d Device Control", f));
  expect_write(f, R_DEVCTL2, 4'h3, 32'h0000_0005, ALLOW, $sformatf("f%0d Device Control 2", f));
  expect_write(f, R_MSIX, 4'h8, 32'h8000_0000, ALLOW, $sformatf("f%0d MSI-X enable", f));
endtask

task automatic test_fields();
  setup_function(0);
  expect_read(0, R_CMD, 32'h0000_FFFF, 32'h0000_0006, "PF command");
  expect_read(0, R_DEVCTL, 32'h0000_FFFF, DEVCTL_SETUP & 32'hFFFF, "PF Device Control");
  check(
      cfg_mem_en[0] && cfg_bm_en[0] && cfg_mps[2:0] == 3'd1 && cfg_mrrs[2:0] == 3'd2 &&
          cfg_relaxed_en[0] && cfg_msix_en[0],
      "PF datapath fields");
  expect_write(0, R_DEVCTL, 4'h1, 32'h0000_0075, ALLOW, "MPS code 3");
  expect_read(0, R_DEVCTL, 32'h0000_00E0, 32'h0000_0020, "MPS above 256 bytes reads 256");
  setup_function(1);
  expect_read(1, R_CMD, 32'h0000_FFFF, 32'h0000_0004, "VF command memory bit reads zero");
  check(cfg_bm_en[1] && cfg_msix_en[1] && cfg_mps[5:3] == 3'd1, "VF datapath fields");
  dma_busy[1] = 1'b1;
  expect_read(1, R_DEVCTL, 32'h0020_0000, 32'h0020_0000, "Transactions Pending");
  dma_busy[1] = 1'b0;
endtask

// --------------------------------------------------------------------------
// Commands and their failures
// --------------------------------------------------------------------------
task automatic test_commands();
  cmd(OP_STREAM_ON, 0, 0, 0, ST_KEY_INVALID, "STREAM_ON without keys");
  set_keys(0, 1'b0, 1'b1, 1'b0);
  cmd(OP_STREAM_ON, 0, 0, 0, ST_KEY_INVALID, "STREAM_ON without transmit keys");
  stream_on(0);
  check(stream_active[0] && !stream_tx_set[0], "stream 0 active on key set 0");
  cmd(OP_STREAM_ON, 0, 0, 0, ST_BAD_STATE, "STREAM_ON twice");
  cmd(OP_STREAM_ON, 0, 200, 0, ST_BAD_ARG, "STREAM_ON out of range");
  cmd(OP_BIND, 0, 1, 0, ST_BAD_STREAM, "BIND to inactive stream");
  cmd(OP_BIND, 200, 0, 0, ST_BAD_ARG, "BIND function out of range");
  txq_busy[0] = 1'b1;
  cmd(OP_BIND, 0, 0, 0, ST_BAD_STATE, "BIND while busy");
  txq_busy[0] = 1'b0;
  cmd(4'h7, 0, 0, 0, ST_BAD_ARG, "unknown opcode");
  cmd(OP_START, 0, 0, 0, ST_BAD_STATE, "START unlocked");
  cmd(OP_STOP, 0, 0, 0, ST_BAD_STATE, "STOP unlocked");
  cmd(OP_UNLOCK, 0, 0, 0, ST_BAD_STATE, "UNLOCK unlocked");
  cmd(OP_LOCK, 0, 0, 0, ST_BAD_STATE, "LOCK unbound");
  cmd(OP_FAIL, 3, 0, 0, ST_BAD_STATE, "FAIL unbound");
  cmd(OP_BIND, 0, 0, 0, ST_OK, "BIND 0 0");
  check(!if_bound[0] && if_stream[STREAM_W-1:0] == '0 && state_of(0) == UNLOCKED,
        "PF stream assigned, not bound while unlocked");
  cmd(OP_BIND, 0, 0, 0, ST_BAD_STATE, "BIND twice");

  // LOCK waits for quiescence with new DMA and requests refused
  dma_busy[0] = 1'b1;
  cmd_issue(OP_LOCK, 0, 0, 0);
  wait_cycles(20);
  check(state_of(0) == UNLOCKED && if_dma_block[0] && if_rx_block[0] && if_wait[0] && !if_fence[0],
        "LOCK waits with blocks up");
  apb_read(16'h0800, rd);
  check(rd[13] && !rd[14], "IF_STATUS waiting and not quiescent");
  cmd_issue(OP_START, 0, 0, 0);
  apb_read(16'h0024, rd);
  check(rd[0] && rd[7:4] == ST_BUSY, "command while busy reports BUSY");
  rx_busy[0]  = 1'b1;
  dma_busy[0] = 1'b0;
  wait_cycles(10);
  check(state_of(0) == UNLOCKED, "LOCK still waits on receive busy");
  rx_busy[0] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(0) == LOCKED && if_bound[0],
        "LOCK completes when quiescent and binds");
  check(if_dma_block[0] && !if_rx_block[0] && !if_fence[0], "locked: DMA refused, no fence");
  expect_read(0, R_VSEC_ST, 32'h0000_FFFF, {16'd0, 8'd0, 6'd0, 2'(LOCKED)} | 32'h4,
              "vendor capability state");
  expect_read(0, R_VSEC_GEN, 32'h0000_FFFF, 32'h1, "lock generation 1");
endtask

// --------------------------------------------------------------------------
// Snapshot readback
// --------------------------------------------------------------------------
task automatic snap_read(input int f, input int word, output logic [31:0] value);
  apb_write(16'h0200, {8'd0, 8'(word), 8'd0, 8'(f)});
  apb_read(16'h0204, value);
endtask

task automatic test_snapshot();
  snap_read(0, 0, rd);
  check(rd == {16'd1, 6'd0, 1'b1, 1'b1, host_bus}, $sformatf("snapshot word 0 %08x", rd));
  snap_read(0, 1, rd);
  check(rd == {11'd0, 5'd5, 16'h2930}, $sformatf("snapshot word 1 %08x", rd));
  snap_read(0, 2, rd);
  check(rd == 32'hA000_0004, $sformatf("snapshot word 2 %08x", rd));
  snap_read(0, 3, rd);
  check(rd == 32'h0000_0001, $sformatf("snapshot word 3 %08x", rd));
  snap_read(0, 4, rd);
  check(rd == 32'h0007_0019, $sformatf("snapshot word 4 %08x", rd));
  snap_read(0, 6, rd);
  check(rd == 32'hB000_0004, $sformatf("snapshot word 6 %08x", rd));
  snap_read(0, 9, rd);
  check(rd == 32'd0, "snapshot word out of range reads zero");
endtask

// --------------------------------------------------------------------------
// Write filter, PF locked
// --------------------------------------------------------------------------
task automatic test_filter_pf();
  expect_decision(0, R_CMD, 4'h3, 32'h0000_0006, ALLOW, 0, "Command unchanged");
  expect_decision(0, R_CMD, 4'h3, 32'h0000_0002, ERROR, 0, "Command Bus Master cleared");
  expect_decision(0, R_CMD, 4'h3, 32'h0000_0004, ERROR, 0, "Command Memory Space cleared");
  expect_decision(0, R_CMD, 4'h3, 32'h0000_0146, ALLOW, 0, "Command parity and SERR");
  expect_decision(0, R_CMD, 4'hC, 32'hFFFF_0000, ALLOW, 0, "Status W1C");
  expect_decision(0, R_BAR0, 4'hF, 32'hA000_0000, IGNORE, 0, "BAR0 unchanged");
  expect_decision(0, R_BAR0, 4'hF, 32'hFFFF_FFFF, ERROR, 0, "BAR0 sizing");
  expect_decision(0, R_BAR0, 4'h1, 32'h0000_00FF, IGNORE, 0, "BAR0 read-only byte");
  expect_decision(0, R_BAR1, 4'hF, 32'h0000_0001, IGNORE, 0, "BAR1 unchanged");
  expect_decision(0, R_BAR1, 4'hF, 32'h0000_0003, ERROR, 0, "BAR1 changed");
  expect_decision(0, R_CACHE, 4'h1, 32'h0000_0010, IGNORE, 0, "Cache Line Size");
  expect_decision(0, R_INTR, 4'h1, 32'h0000_000B, IGNORE, 0, "Interrupt Line");
  expect_decision(0, 'h30 / 4, 4'hF, 32'hFFFF_FFFF, IGNORE, 0, "Expansion ROM");
  expect_decision(0, R_ID, 4'hF, 32'h0, IGNORE, 0, "read-only ID");
  expect_decision(0, R_DEVCTL, 4'h3, 32'h0000_293F, ALLOW, 0, "error reporting enables");
  expect_decision(0, R_DEVCTL, 4'h1, 32'h0000_0020, ERROR, 0, "relaxed ordering cleared");
  expect_decision(0, R_DEVCTL, 4'h1, 32'h0000_0010, ERROR, 0, "MPS 128");
  expect_decision(0, R_DEVCTL, 4'h1, 32'h0000_0050, ALLOW, 0, "MPS 512 stays 256");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_2800, ERROR, 0, "extended tag cleared");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_2B00, ERROR, 0, "phantom functions");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_2D00, ERROR, 0, "AUX power");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_2100, ERROR, 0, "no snoop cleared");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_3900, ERROR, 0, "MRRS changed");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_A900, ERROR, 0, "Initiate FLR");
  expect_decision(0, R_DEVCTL, 4'h2, 32'h0000_2900, ALLOW, 0, "Device Control high byte same");
  expect_decision(0, R_DEVCTL, 4'hC, 32'h000F_0000, ALLOW, 0, "Device Status W1C");
  expect_decision(0, R_LNKCTL, 4'h3, 32'h0000_0003, ALLOW, 0, "PF Link Control");
  expect_decision(0, R_DEVCTL2, 4'h1, 32'h0000_0006, ERROR, 0, "completion timeout value");
  expect_decision(0, R_DEVCTL2, 4'h1, 32'h0000_0015, ERROR, 0, "completion timeout disable");
  expect_decision(0, R_DEVCTL2, 4'h3, 32'h0000_0105, IGNORE, 0, "Device Control 2 other bits");
  expect_decision(0, R_MSIX, 4'h8, 32'hC000_0000, ALLOW, 0, "MSI-X enable and mask");
  expect_decision(0, R_VSEC_ST, 4'hF, 32'hFFFF_FFFF, IGNORE, 0, "vendor capability");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ERROR, 0, "VF Enable, PF locked");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, IGNORE, 0, "SR-IOV control same");
  expect_decision(0, R_NUMVF, 4'h3, 32'h0000_0007, IGNORE, 0, "NumVFs same");
  expect_decision(0, R_SRIOV_CAP, 4'hF, 32'hFFFF_FFFF, IGNORE, 0, "SR-IOV other field");
  expect_decision(0, R_VFBAR0, 4'hF, 32'hC000_0000, ERROR, 0, "VF BAR0, PF locked");
  expect_decision(0, R_AER_STATUS, 4'hF, 32'hFFFF_FFFF, ALLOW, 0, "AER status W1C");
  expect_decision(0, R_AER_MASK, 4'hF, 32'h0000_0000, ALLOW, 0, "AER mask");
  expect_decision(0, R_AER_MASK + 1, 4'hF, 32'h0000_0000, ALLOW, 0, "AER severity");
  expect_decision(0, R_AER_LAST, 4'hF, 32'hFFFF_FFFF, ALLOW, 0, "AER unused offset");
  expect_decision(0, R_DOE_CTRL, 4'hF, 32'h8000_0000, ALLOW, 0, "DOE Go");
  expect_decision(0, R_DOE_READ, 4'hF, 32'h0000_0000, ALLOW, 0, "DOE read mailbox advance");
  expect_decision(0, 'h198 / 4, 4'hF, 32'hFFFF_FFFF, IGNORE, 0, "past the DOE registers");

  // bus number differs while a function is locked
  host_bus = 8'h3B;
  begin
    logic [1:0] d;
    bit v, a;
    probe(LAST_VF, R_CACHE, 4'h1, 32'h0, d, v, a);
    check(d == ERROR && a, "other bus: ERROR for every locked function");
  end
  host_bus = 8'h3A;

  // allowed and ignored writes applied or not
  expect_write(0, R_DEVCTL, 4'h3, 32'h0000_293F, ALLOW, "error enables while locked");
  expect_read(0, R_DEVCTL, 32'h0000_FFFF, 32'h0000_293F, "error enables applied");
  expect_write(0, R_CMD, 4'h3, 32'h0000_0146, ALLOW, "SERR and parity while locked");
  expect_read(0, R_CMD, 32'h0000_FFFF, 32'h0000_0146, "other command bits applied");
  expect_write(0, R_INTR, 4'h1, 32'h0000_000B, IGNORE, "Interrupt Line while locked");
  expect_read(0, R_INTR, 32'h0000_00FF, 32'h0, "ignored write had no effect");
  expect_write(0, R_LNKCTL, 4'h3, 32'h0000_0043, ALLOW, "Link Control while locked");
  expect_read(0, R_LNKCTL, 32'h0000_FFFF, 32'h0000_0043, "Link Control applied");
  check(state_of(0) == LOCKED, "allowed and ignored writes keep the lock");

  // a write allowed before the lock and applied after it leaves locked fields alone
  forced_wf = ALLOW;
  expect_write(0, R_CMD, 4'h3, 32'h0000_0000, ALLOW, "stale allow on Command");
  expect_write(0, R_DEVCTL, 4'h3, 32'h0000_0000, ALLOW, "stale allow on Device Control");
  expect_write(0, R_BAR0, 4'hF, 32'hFFFF_FFFF, ALLOW, "stale allow on BAR0");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0000, ALLOW, "stale allow on SR-IOV control");
  forced_wf = 2'd3;
  check(
      cfg_bm_en[0] && cfg_mem_en[0] && cfg_mps[2:0] == 3'd1 && cfg_vf_en &&
          cfg_pf_bar0 == 64'h0000_0001_A000_0000,
      "locked fields unchanged by stale allows");
  expect_read(0, R_DEVCTL, 32'h0000_FFFF, 32'h0000_2930, "error enables still follow the write");
  expect_write(0, R_DEVCTL, 4'h1, 32'h0000_003F, ALLOW, "restore error enables");

  // AER and DOE writes reach their units while the PF is locked
  begin
    int aer_before = aer_count, doe_before = doe_count, clr_before = sta_clr_count;
    expect_write(0, R_AER_MASK, 4'hF, 32'h0000_5000, ALLOW, "AER mask while locked");
    expect_read(0, R_AER_MASK, 32'hFFFF_FFFF, 32'h0000_5000, "AER mask applied while locked");
    expect_write(0, R_DOE_CTRL, 4'h1, 32'h0000_0000, ALLOW, "DOE control while locked");
    expect_write(0, R_CMD, 4'h8, 32'hF800_0000, ALLOW, "status W1C while locked");
    check(aer_count == aer_before + 2 && doe_count == doe_before + 1 &&
              sta_clr_count == clr_before + 1, "locked PF forwards AER, DOE and W1C writes");
  end
endtask

// --------------------------------------------------------------------------
// START, KEYSET, STOP with the scrub handshake
// --------------------------------------------------------------------------
task automatic test_run_stop();
  cmd(OP_START, 0, 0, 0, ST_OK, "START");
  check(state_of(0) == RUN && !if_dma_block[0], "RUN takes DMA");
  cmd(OP_START, 0, 0, 0, ST_BAD_STATE, "START twice");
  cmd(OP_KEYSET, 0, 0, 1, ST_KEY_INVALID, "KEYSET 1 without keys");
  set_keys(0, 1'b1, 1'b0, 1'b1);
  cmd(OP_KEYSET, 0, 0, 1, ST_OK, "KEYSET 1");
  check(stream_tx_set[0], "transmit key set 1");
  cmd(OP_KEYSET, 0, 1, 0, ST_BAD_STREAM, "KEYSET inactive stream");
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_BAD_STATE, "STREAM_OFF with a running function");

  // STOP: fence, scrub beside the drain, then the wait for the queue
  scrub_auto  = 1'b0;
  txq_busy[0] = 1'b1;
  cmd_issue(OP_STOP, 0, 0, 0);
  wait_cycles(12);
  check(if_fence[0] && state_of(0) == RUN && scrub_req[0], "STOP fences, scrub does not wait for the queue");
  wait_cycles(10);
  check(scrub_req[0], "scrub request held until acknowledged");
  @(negedge clk) scrub_ack[0] = 1'b1;
  wait_cycles(3);
  check(!scrub_req[0] && state_of(0) == RUN, "request falls, STOP waits for acknowledge low");
  @(negedge clk) scrub_ack[0] = 1'b0;
  scrub_auto = 1'b1;
  wait_cycles(12);
  check(state_of(0) == RUN && cmd_busy, "scrub done, STOP waits for the queue");
  txq_busy[0] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(0) == UNLOCKED && !if_bound[0] && !if_fence[0],
        "STOP ends unlocked and unbound");
  apb_read(16'h0010, rd);
  check(rd[5] && rd[0], "scrub done and command done interrupts");
endtask

// --------------------------------------------------------------------------
// VF write filter and PF SR-IOV writes with locked VFs
// --------------------------------------------------------------------------
task automatic test_vf_lock();
  setup_function(2);
  bind_lock(1, 0);
  bind_lock(2, 0);
  expect_decision(1, R_CMD, 4'h1, 32'h0000_0000, ERROR, 0, "VF Bus Master cleared");
  expect_decision(1, R_CMD, 4'h1, 32'h0000_0006, ALLOW, 0, "VF memory bit is read-only");
  expect_decision(1, R_BAR0, 4'hF, 32'hFFFF_FFFF, IGNORE, 0, "VF header BAR");
  expect_decision(1, R_DEVCTL, 4'h1, 32'h0000_0015, ERROR, 0, "VF MPS");
  expect_decision(1, R_DEVCTL, 4'h3, 32'h0000_293A, ALLOW, 0, "VF error enables");
  expect_decision(1, R_DEVCTL, 4'h2, 32'h0000_8000 | 32'h2900, ERROR, 0, "VF Initiate FLR");
  expect_decision(1, R_LNKCTL, 4'h3, 32'h0000_0003, IGNORE, 0, "VF Link Control");
  expect_decision(1, R_DEVCTL2, 4'h1, 32'h0000_0000, ERROR, 0, "VF completion timeout");
  expect_decision(1, R_MSIX, 4'h8, 32'h4000_0000, ALLOW, 0, "VF MSI-X control");
  expect_decision(1, R_SRIOV_CTRL, 4'h1, 32'h0, IGNORE, 0, "VF has no SR-IOV");
  expect_decision(1, R_AER_STATUS, 4'hF, 32'hFFFF_FFFF, ALLOW, 0, "VF AER status W1C");
  expect_decision(1, R_AER_MASK, 4'hF, 32'hFFFF_FFFF, ALLOW, 0, "VF AER mask");
  expect_decision(1, R_DOE_CTRL, 4'hF, 32'h8000_0000, IGNORE, 0, "VF has no DOE");
  expect_decision(1, R_CMD, 4'h8, 32'hF800_0000, ALLOW, 0, "VF status W1C");
  expect_decision(3, R_DEVCTL, 4'h1, 32'h0000_0010, ALLOW, 0, "unlocked VF writes freely");
  expect_decision(0, R_BAR0, 4'hF, 32'hFFFF_FFFF, ALLOW, 0, "unlocked PF BAR");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ERROR, 1, "VF Enable with VFs locked");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0011, ERROR, 1, "VF MSE with VFs locked");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0009, ERROR, 1, "ARI with VFs locked");
  expect_decision(0, R_PAGE, 4'hF, 32'h0000_0010, ERROR, 1, "page size with VFs locked");
  expect_decision(0, R_VFBAR0, 4'hF, 32'hC000_0000, ERROR, 1, "VF BAR0 with VFs locked");
  expect_decision(0, R_VFBAR1, 4'hF, 32'h0000_0000, ERROR, 1, "VF BAR1 with VFs locked");
  expect_decision(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, 0, "SR-IOV control same");

  // the real write: every locked VF to ERROR in one cycle, the PF stays
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ERROR, "clear VF Enable with VFs locked");
  wait_cycles(2);
  check(state_of(1) == IF_ERROR && state_of(2) == IF_ERROR && state_of(0) == UNLOCKED && state_of(3
        ) == UNLOCKED, "locked VFs to ERROR, PF and unlocked VF unchanged");
  check(error_cycle[1] == error_cycle[2], "both VFs in the same cycle");
  check(cause_of(1) == CAUSE_PF && if_fence[1] && if_fence[2], "cause PF, fences up");
  check(cfg_vf_en, "error write left VF Enable set");
  expect_decision(1, R_DEVCTL, 4'h1, 32'h0000_0015, ERROR, 0, "ERROR treated as locked");
  apb_read(16'h0010, rd);
  check(rd[3], "function entered ERROR interrupt");
endtask

// --------------------------------------------------------------------------
// STREAM_OFF with functions in ERROR, UNLOCK from ERROR
// --------------------------------------------------------------------------
task automatic test_stream_off();
  int zeroes;
  zeroes = kz_seen;
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF with functions in ERROR");
  check(!stream_active[0] && !if_bound[1] && !if_bound[2], "stream down, bindings ended");
  check(state_of(1) == IF_ERROR && if_fence[1] && if_fence[2], "ERROR and fences stay");
  check(kz_seen == zeroes + 1 && kz_last_stream == 0, "stream keys zeroized");
  mmio_busy[2] = 1'b1;
  cmd(OP_UNLOCK, 1, 0, 0, ST_OK, "UNLOCK 1 from ERROR");
  check(state_of(1) == UNLOCKED && !if_fence[1] && cause_of(1) == 0, "VF 1 unlocked");
  cmd_issue(OP_UNLOCK, 2, 0, 0);
  wait_cycles(30);
  check(state_of(2) == IF_ERROR && !scrub_req[2], "UNLOCK waits, no scrub while busy");
  mmio_busy[2] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED, "UNLOCK 2 after quiescence");
  cmd(OP_STREAM_OFF, 0, 200, 0, ST_BAD_ARG, "STREAM_OFF out of range");
endtask

// --------------------------------------------------------------------------
// Stream failure
// --------------------------------------------------------------------------
task automatic test_stream_fail();
  stream_on(1);
  bind_lock(1, 1);
  cmd(OP_START, 1, 0, 0, ST_OK, "START 1");
  cmd(OP_BIND, 3, 1, 0, ST_OK, "BIND 3 1 unlocked");
  @(negedge clk);
  rx_sfail_valid  = 1'b1;
  rx_sfail_stream = 1;
  rx_sfail_cause  = 3'd1;
  @(negedge clk);
  rx_sfail_valid = 1'b0;
  wait_cycles(2);
  check(stream_failed[1] && state_of(1) == IF_ERROR && cause_of(1) == CAUSE_STREAM,
        "bound running function to ERROR");
  check(state_of(3) == UNLOCKED, "unlocked function with the stream assigned stays unlocked");
  apb_read(16'h0404, rd);
  check(rd[0] && rd[1] && rd[4:2] == 3'd1 && rd[13:8] == 6'b010101, $sformatf(
        "STREAM_STATUS[1] %08x", rd));
  @(negedge clk);
  tx_sfail_valid  = 1'b1;
  tx_sfail_stream = 1;
  tx_sfail_cause  = 3'd3;
  @(negedge clk);
  tx_sfail_valid = 1'b0;
  wait_cycles(2);
  check(stream_cause[5:3] == 3'd1, "first failure cause kept");
  cmd(OP_KEYSET, 0, 1, 0, ST_BAD_STREAM, "KEYSET on failed stream");
  cmd(OP_STREAM_OFF, 0, 1, 0, ST_OK, "STREAM_OFF failed stream");
  check(!stream_failed[1] && !stream_active[1], "failed stream cleared");
  cmd(OP_UNLOCK, 1, 0, 0, ST_OK, "UNLOCK 1");
  cmd(OP_UNLOCK, 3, 0, 0, ST_BAD_STATE, "UNLOCK 3 never left CONFIG_UNLOCKED");
  apb_read(16'h0010, rd);
  check(rd[4], "stream failed interrupt");
endtask

// --------------------------------------------------------------------------
// Function-level reset
// --------------------------------------------------------------------------
task automatic test_flr();
  stream_on(0);
  setup_function(3);
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "VF 3 Initiate FLR unlocked");
  wait_cycles(2);
  check(if_fence[3] && state_of(3) == UNLOCKED, "FLR fences the function");
  check(cfg_bm_en[3], "registers kept until scrub");
  wait_cycles(30);
  check(!if_fence[3] && !cfg_bm_en[3] && !cfg_msix_en[3], "FLR resets the function");
  expect_read(3, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "Device Control after FLR");
  expect_read(3, R_DEVCTL2, 32'hFFFF_FFFF, 32'h0, "Device Control 2 after FLR");

  // locked VF: no FLR, ERROR
  setup_function(4);
  bind_lock(4, 0);
  expect_write(4, R_DEVCTL, 4'h2, 32'h0000_A900, ERROR, "Initiate FLR on locked VF");
  wait_cycles(2);
  check(state_of(4) == IF_ERROR && cause_of(4) == CAUSE_FLR, "locked VF FLR to ERROR, cause 2");
  check(cfg_bm_en[4] && cfg_msix_en[4], "locked VF FLR keeps the registers");

  // VF in ERROR: registers reset, ERROR, cause, fence and binding kept
  expect_write(4, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "Initiate FLR on VF in ERROR");
  wait_cycles(10);
  check(func_reset_last == 4, "FLR in ERROR gives the reset pulse");
  check(state_of(4) == IF_ERROR && cause_of(4) == CAUSE_FLR && if_fence[4] && if_bound[4],
        "FLR in ERROR keeps ERROR, fence and binding");
  check(!cfg_bm_en[4] && !cfg_msix_en[4], "FLR in ERROR resets the registers");
  expect_read(4, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "Device Control after FLR in ERROR");
  expect_read(4, R_DEVCTL2, 32'hFFFF_FFFF, 32'h0, "Device Control 2 after FLR in ERROR");
  expect_read(4, R_VSEC_GEN, 32'h0000_FFFF, 32'h1, "lock generation kept by FLR in ERROR");

  // PF FLR with a locked VF and an assigned unlocked VF
  bind_lock(5, 0);
  cmd(OP_BIND, 6, 0, 0, ST_OK, "BIND 6 before the PF reset");
  expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "PF Initiate FLR");
  wait_cycles(2);
  check(func_reset_last == 4, "no reset pulse while the PF is fenced");
  check(state_of(5) == IF_ERROR && cause_of(5) == CAUSE_PF, "PF FLR sends locked VF to ERROR");
  check(if_fence[0], "PF fenced");
  wait_cycles(FUNC_N * 2 + 40);
  check(!if_fence[0] && !cfg_vf_en && cfg_pf_bar0 == 64'd0 && !cfg_bm_en[1] && cfg_num_vfs == 16'd0,
        "PF FLR resets PF, SR-IOV and VFs");
  check(func_reset_last == 0, "PF FLR gives the reset pulse for the PF");
  expect_read(1, R_VSEC_GEN, 32'h0000_FFFF, 32'h2, "lock generation kept across FLR");
  check(state_of(5) == IF_ERROR && if_fence[5] && !u_tdi.u_func.bound_reg[5] &&
            !u_tdi.u_func.bound_reg[6],
        "PF reset ends the VFs' assignments, ERROR and fence kept");
  cmd(OP_UNLOCK, 4, 0, 0, ST_OK, "UNLOCK 4");
  cmd(OP_UNLOCK, 5, 0, 0, ST_OK, "UNLOCK 5");

  // PF in ERROR: its reset of the registers still resets the VFs
  expect_write(0, R_BAR0, 4'hF, 32'hC000_0000, ALLOW, "PF BAR0 before lock");
  bind_lock(0, 0);
  bind_lock(7, 0);
  cmd(OP_BIND, 6, 0, 0, ST_OK, "BIND 6 before the PF reset in ERROR");
  cmd(OP_FAIL, 0, 0, 0, ST_OK, "FAIL 0");
  expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "PF Initiate FLR in ERROR");
  wait_cycles(FUNC_N * 2 + 40);
  check(state_of(7) == IF_ERROR && cause_of(7) == CAUSE_PF && if_fence[7] &&
            !u_tdi.u_func.bound_reg[7] && !u_tdi.u_func.bound_reg[6],
        "PF reset in ERROR: locked VF to ERROR, VF assignments end");
  check(state_of(0) == IF_ERROR && cause_of(0) == CAUSE_FW && if_fence[0] && if_bound[0],
        "PF keeps ERROR, fence and binding");
  check(cfg_pf_bar0 == 64'd0 && !cfg_vf_en, "PF reset in ERROR resets PF and SR-IOV registers");
  cmd(OP_UNLOCK, 7, 0, 0, ST_OK, "UNLOCK 7");
  cmd(OP_UNLOCK, 0, 0, 0, ST_OK, "UNLOCK 0");
endtask

// --------------------------------------------------------------------------
// Function-level reset fenced from the filter
// --------------------------------------------------------------------------
// Initiate FLR of an unlocked function held at the filter for hold cycles.
// The fence must be up 2 cycles after the write first reaches the filter, and
// exactly one reset must follow, after the write has been applied.
task automatic flr_filter_case(input int f, input int hold, input string what);
  int  resets;
  longint start;
  longint fenced;

  resets = func_reset_count;
  fenced = -1;
  fork
    cfg_write(f, R_DEVCTL, 4'h3, 32'h0000_A935, dec, hold);
    begin
      @(posedge wf_valid);
      start = cycle;
      while (!if_fence[f] && cycle < start + 10) @(posedge clk);
      fenced = cycle;
      while (wf_valid) @(negedge clk);
      check(func_reset_count == resets && if_fence[f],
            $sformatf("%s: no reset before the write is applied", what));
    end
  join
  check(dec == ALLOW, $sformatf("%s: decision %0d", what, dec));
  check(fenced - start <= 2, $sformatf("%s: fenced %0d cycles after the filter", what, fenced - start));
  wait_cycles(FUNC_N * 2 + 40);
  check(!if_fence[f] && state_of(f) == UNLOCKED, $sformatf("%s: reset finished", what));
  check(func_reset_count == resets + 1 && func_reset_last == f,
        $sformatf("%s: %0d resets, last of f%0d", what, func_reset_count - resets, func_reset_last));
  expect_read(f, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, $sformatf("%s: Device Control", what));
endtask

task automatic test_flr_filter();
  int resets;

  // VF and PF, each with no function locked
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable before the filter FLR");
  setup_function(2);
  flr_filter_case(2, 0, "VF 2 FLR");
  setup_function(2);
  flr_filter_case(2, 14, "VF 2 FLR held at the filter");
  setup_function(0);
  flr_filter_case(0, 6, "PF FLR held at the filter");
  check(!cfg_vf_en && cfg_pf_bar0 == 64'd0, "PF FLR from the filter resets SR-IOV and BAR0");

  // A held write lost to link_reset still lets its reset finish
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable before link_reset");
  resets = func_reset_count;
  @(negedge clk);
  wf_valid = 1'b1;
  wf_func = 3'd3;
  wf_reg = R_DEVCTL;
  wf_be = 4'h2;
  wf_data = 32'h0000_A900;
  wf_bus = host_bus;
  wait_cycles(3);
  check(if_fence[3], "FLR fenced from the filter before link_reset");
  link_reset = 1'b1;
  wf_valid = 1'b0;
  wait_cycles(2);
  link_reset = 1'b0;
  wait_cycles(FUNC_N * 2 + 40);
  check(!if_fence[3] && state_of(3) == UNLOCKED, "FLR lost to link_reset finishes");
  check(func_reset_count == resets + 1 && func_reset_last == 3, "one reset for the lost FLR");
  stream_on(0);
endtask

// --------------------------------------------------------------------------
// VF resets and link_reset with locked VFs, stream assignments
// --------------------------------------------------------------------------
task automatic test_vf_reset_bindings();
  // VF Enable clear with VFs locked: no effect, one ERROR cycle, assignments kept
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable before the clear");
  bind_lock(4, 0);
  cmd(OP_START, 4, 0, 0, ST_OK, "START 4");
  bind_lock(5, 0);
  cmd(OP_BIND, 3, 0, 0, ST_OK, "BIND 3 before the VF Enable clear");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ERROR, "VF Enable clear with VFs locked");
  wait_cycles(2);
  check(state_of(4) == IF_ERROR && state_of(5) == IF_ERROR && cause_of(4) == CAUSE_PF &&
            cause_of(5) == CAUSE_PF && error_cycle[4] == error_cycle[5],
        "VF Enable clear sends every locked VF to ERROR in one cycle");
  check(cfg_vf_en && u_tdi.u_func.bound_reg[4] && u_tdi.u_func.bound_reg[5] &&
            u_tdi.u_func.bound_reg[3],
        "refused VF Enable clear keeps every assignment");
  cmd(OP_UNLOCK, 4, 0, 0, ST_OK, "UNLOCK 4 after the refused clear");
  cmd(OP_UNLOCK, 5, 0, 0, ST_OK, "UNLOCK 5 after the refused clear");

  // VF Enable clear with VFs assigned only: applied, every VF assignment ends
  cmd(OP_BIND, 4, 0, 0, ST_OK, "BIND 4 before the VF Enable clear");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ALLOW, "VF Enable clear with VFs assigned");
  check(!cfg_vf_en && !u_tdi.u_func.bound_reg[4] && !u_tdi.u_func.bound_reg[3],
        "VF Enable clear ends every VF assignment");
  check(state_of(4) == UNLOCKED && state_of(3) == UNLOCKED && !if_fence[4] && !if_fence[3],
        "VF Enable clear leaves unlocked VFs unfenced");

  // PF FLR: every locked VF to ERROR in one cycle, assignments end with the reset
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable before the PF FLR");
  bind_lock(4, 0);
  cmd(OP_START, 4, 0, 0, ST_OK, "START 4 before the PF FLR");
  bind_lock(5, 0);
  cmd(OP_BIND, 3, 0, 0, ST_OK, "BIND 3 before the PF FLR");
  scrub_auto = 1'b0;
  expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "PF FLR with VFs locked");
  check(state_of(4) == IF_ERROR && state_of(5) == IF_ERROR && cause_of(4) == CAUSE_PF &&
            cause_of(5) == CAUSE_PF && error_cycle[4] == error_cycle[5],
        "PF FLR sends every locked VF to ERROR in one cycle");
  check(if_fence[0] && u_tdi.u_func.bound_reg[4] && u_tdi.u_func.bound_reg[5] &&
            u_tdi.u_func.bound_reg[3],
        "assignments kept until the PF reset takes effect");
  scrub_auto = 1'b1;
  wait_cycles(FUNC_N * 2 + 40);
  check(!if_fence[0] && !cfg_vf_en && !u_tdi.u_func.bound_reg[4] && !u_tdi.u_func.bound_reg[5] &&
            !u_tdi.u_func.bound_reg[3], "PF reset ends every VF assignment");
  check(if_fence[4] && if_fence[5] && !if_fence[3], "VFs in ERROR keep their fences");
  cmd(OP_UNLOCK, 4, 0, 0, ST_OK, "UNLOCK 4 after the PF FLR");
  cmd(OP_UNLOCK, 5, 0, 0, ST_OK, "UNLOCK 5 after the PF FLR");

  // link_reset: every locked function to ERROR in one cycle, every binding ends
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "VF Enable before link_reset");
  bind_lock(4, 0);
  cmd(OP_START, 4, 0, 0, ST_OK, "START 4 before link_reset");
  bind_lock(5, 0);
  bind_lock(0, 0);
  cmd(OP_BIND, 3, 0, 0, ST_OK, "BIND 3 before link_reset");
  @(negedge clk);
  link_reset = 1'b1;
  @(negedge clk);
  link_reset = 1'b0;
  check(state_of(0) == IF_ERROR && state_of(4) == IF_ERROR && state_of(5) == IF_ERROR &&
            error_cycle[0] == error_cycle[4] && error_cycle[4] == error_cycle[5] &&
            cause_of(4) == CAUSE_LINK && cause_of(5) == CAUSE_LINK,
        "link_reset sends every locked function to ERROR in one cycle");
  check(!u_tdi.u_func.bound_reg[0] && !u_tdi.u_func.bound_reg[4] && !u_tdi.u_func.bound_reg[5] &&
            !u_tdi.u_func.bound_reg[3],
        "link_reset ends every binding and assignment");
  check(if_fence[0] && if_fence[4] && if_fence[5] && !if_fence[3], "ERROR fences kept");
  cmd(OP_UNLOCK, 0, 0, 0, ST_OK, "UNLOCK 0 after link_reset");
  cmd(OP_UNLOCK, 4, 0, 0, ST_OK, "UNLOCK 4 after link_reset");
  cmd(OP_UNLOCK, 5, 0, 0, ST_OK, "UNLOCK 5 after link_reset");
  stream_on(0);
endtask

// --------------------------------------------------------------------------
// Commands cut short by events
// --------------------------------------------------------------------------
task automatic test_aborts();
  // FLR while LOCK waits, stream 0 still active
  cmd(OP_BIND, 6, 0, 0, ST_OK, "BIND 6 0");
  dma_busy[6] = 1'b1;
  cmd_issue(OP_LOCK, 6, 0, 0);
  wait_cycles(10);
  expect_write(6, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "Initiate FLR while LOCK waits");
  cmd_wait(st);
  check(st == ST_BAD_STATE && state_of(6) == UNLOCKED && if_fence[6], "LOCK aborted by FLR");
  dma_busy[6] = 1'b0;
  wait_cycles(30);
  check(!if_fence[6] && !if_bound[6] && !if_wait[6], "FLR finished, binding ended");

  // locked-field write while STOP waits
  bind_lock(6, 0);
  cmd(OP_START, 6, 0, 0, ST_OK, "START 6");
  txq_busy[6] = 1'b1;
  cmd_issue(OP_STOP, 6, 0, 0);
  wait_cycles(10);
  check(if_fence[6] && state_of(6) == RUN, "STOP waiting");
  expect_write(6, R_DEVCTL2, 4'h1, 32'h0000_0009, ERROR, "completion timeout during STOP");
  cmd_wait(st);
  check(st == ST_BAD_STATE && state_of(6) == IF_ERROR && cause_of(6) == CAUSE_LOCKED_WR,
        "STOP ended by ERROR");
  txq_busy[6] = 1'b0;
  cmd(OP_START, 200, 0, 0, ST_BAD_ARG, "START out of range");
  cmd(OP_UNLOCK, 6, 0, 0, ST_OK, "UNLOCK 6 after aborted STOP");

  // locked-field write while UNLOCK from CONFIG_LOCKED waits, then UNLOCK
  // from the ERROR it left
  bind_lock(6, 0);
  txq_busy[6] = 1'b1;
  cmd_issue(OP_UNLOCK, 6, 0, 0);
  wait_cycles(10);
  check(if_fence[6] && state_of(6) == LOCKED, "UNLOCK from CONFIG_LOCKED waiting");
  expect_write(6, R_DEVCTL2, 4'h1, 32'h0000_0009, ERROR, "completion timeout during UNLOCK");
  cmd_wait(st);
  check(st == ST_BAD_STATE && state_of(6) == IF_ERROR && cause_of(6) == CAUSE_LOCKED_WR,
        "UNLOCK from CONFIG_LOCKED ended by ERROR");
  cmd_issue(OP_UNLOCK, 6, 0, 0);
  wait_cycles(10);
  check(state_of(6) == IF_ERROR, "UNLOCK from ERROR still waiting");
  txq_busy[6] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(6) == UNLOCKED, "UNLOCK from ERROR not ended by ERROR");
endtask

// --------------------------------------------------------------------------
// FAIL, VF Enable clear, link reset
// --------------------------------------------------------------------------
task automatic test_fail_and_link();
  bind_lock(6, 0);
  cmd(OP_FAIL, 6, 0, 0, ST_OK, "FAIL 6");
  check(state_of(6) == IF_ERROR && cause_of(6) == CAUSE_FW, "firmware ERROR");
  cmd(OP_FAIL, 6, 0, 0, ST_OK, "FAIL in ERROR");
  cmd(OP_UNLOCK, 6, 0, 0, ST_OK, "UNLOCK 6");

  // VF Enable cleared with no VF locked resets the VFs
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0004, ALLOW, "NumVFs 4");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0009, ALLOW, "VF Enable");
  expect_write(2, R_CMD, 4'h1, 32'h0000_0004, ALLOW, "VF 2 bus master");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0000, ALLOW, "VF Enable cleared");
  check(!cfg_vf_en && !cfg_bm_en[2], "VF Enable clear resets VFs");

  // bus change while locked
  bind_lock(7, 0);
  bind_lock(0, 0);
  host_bus = 8'h44;
  expect_write(3, R_CACHE, 4'h1, 32'h0, ERROR, "write from another bus");
  wait_cycles(2);
  check(state_of(7) == IF_ERROR && state_of(0) == IF_ERROR && state_of(3) == UNLOCKED,
        "every locked function to ERROR");
  check(cfg_bus == 8'h3A, "error write does not capture the bus");
  host_bus = 8'h3A;
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF");
  cmd(OP_UNLOCK, 7, 0, 0, ST_OK, "UNLOCK 7");
  cmd(OP_UNLOCK, 0, 0, 0, ST_OK, "UNLOCK 0");

  // link reset
  stream_on(0);
  bind_lock(1, 0);
  cmd(OP_START, 1, 0, 0, ST_OK, "START 1");
  bind_lock(2, 0);
  expect_write(0, R_BAR0, 4'hF, 32'hC000_0000, ALLOW, "BAR0 before link reset");
  @(negedge clk);
  link_reset = 1'b1;
  apb_read(16'h0000, rd);
  check(rd == 32'h5350_4B01, "APB works during link reset");
  apb_read(16'h0008, rd);
  check(rd[3], "STATUS shows link reset");
  @(negedge clk);
  link_reset = 1'b0;
  check(state_of(1) == IF_ERROR && cause_of(1) == CAUSE_LINK && state_of(2) == IF_ERROR,
        "locked functions to ERROR on link reset");
  check(!stream_active[0] && !if_bound[1] && if_fence[1], "streams down, fences kept");
  check(cfg_pf_bar0 == 64'd0, "configuration space to defaults");
  apb_read(16'h0804, rd);
  check(rd[1:0] == IF_ERROR && rd[18:16] == CAUSE_LINK, "IF_STATUS kept");
  apb_read(16'h0010, rd);
  check(rd[7], "link reset interrupt");
  expect_read(1, R_VSEC_GEN, 32'h0000_FFFF, 32'h3, "lock generation kept across link reset");
  cmd(OP_UNLOCK, 1, 0, 0, ST_OK, "UNLOCK 1 after link reset");
  cmd(OP_UNLOCK, 2, 0, 0, ST_OK, "UNLOCK 2 after link reset");
  cmd(OP_ZEROIZE, 0, 0, 0, ST_OK, "ZEROIZE");
  check(kz_all_seen == 1, "zeroize all");
  cmd(OP_STREAM_ON, 0, 0, 0, ST_KEY_INVALID, "STREAM_ON after ZEROIZE");
endtask

// --------------------------------------------------------------------------
// Bus number after a link reset, decisions overtaken by a lock, PF reset
// --------------------------------------------------------------------------
task automatic test_bus_after_link_reset();
  @(negedge clk);
  link_reset = 1'b1;
  @(negedge clk);
  link_reset = 1'b0;
  check(cfg_bus == 8'h00, "bus zero after link reset");

  // lock and start the PF with no configuration write since the reset
  stream_on(0);
  bind_lock(0, 0);
  cmd(OP_START, 0, 0, 0, ST_OK, "START 0");
  host_bus = 8'h01;
  expect_write(1, R_CACHE, 4'h1, 32'h0, ERROR, "first write after link reset, other bus");
  wait_cycles(2);
  check(cfg_bus == 8'h00, "reset bus kept while the PF runs");
  check(state_of(0) == IF_ERROR && cause_of(0) == CAUSE_LOCKED_WR, "PF to ERROR, cause 1");
  host_bus = 8'h3A;
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the bus case");
  cmd(OP_UNLOCK, 0, 0, 0, ST_OK, "UNLOCK 0 after the bus case");
endtask

task automatic test_stale_decision();
  host_bus = 8'h08;
  expect_write(3, R_CACHE, 4'h1, 32'h0, ALLOW, "capture bus 0x08");
  check(cfg_bus == 8'h08, "bus 0x08 captured");
  expect_read(1, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "VF 1 Device Control before");

  // a write from bus 0 allowed before the PF locked and applied after it
  stream_on(0);
  bind_lock(0, 0);
  host_bus = 8'h00;
  forced_wf = ALLOW;
  expect_write(1, R_DEVCTL, 4'h1, 32'h0000_0000, ALLOW, "stale allow from bus 0");
  forced_wf = 2'd3;
  check(cfg_bus == 8'h08, "stale write does not capture the bus");
  check(state_of(0) == LOCKED, "PF stays locked");
  host_bus = 8'h08;
  expect_read(1, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "stale write from bus 0 changed nothing");
  cmd(OP_STOP, 0, 0, 0, ST_OK, "STOP 0");

  // a PF SR-IOV write allowed before a VF locked and applied after it
  bind_lock(1, 0);
  forced_wf = ALLOW;
  expect_write(0, R_VFBAR0, 4'hF, 32'hC000_0000, ALLOW, "stale allow on VF BAR0");
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0002, ALLOW, "stale allow on NumVFs");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "stale allow on SR-IOV control");
  forced_wf = 2'd3;
  check(cfg_vf_bar0 == 64'd0 && cfg_num_vfs == 16'd0 && !cfg_vf_en && !cfg_vf_mse,
        "governing fields unchanged while a VF is locked");
  expect_write(0, R_CACHE, 4'h1, 32'h0000_0010, ALLOW, "unlocked PF field still written");
  expect_read(0, R_CACHE, 32'h0000_00FF, 32'h0000_0010, "PF Cache Line Size applied");
  cmd(OP_STOP, 1, 0, 0, ST_OK, "STOP 1");
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the stale cases");
  host_bus = 8'h3A;
endtask

task automatic test_pf_reset_lock();
  stream_on(0);
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0003, ALLOW, "NumVFs 3");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0009, ALLOW, "VF Enable and VF MSE");
  expect_write(1, R_DEVCTL, 4'h3, 32'h0000_1935, ALLOW, "VF 1 MPS 256, MRRS 256");
  check(cfg_mps[5:3] == 3'd1 && cfg_mrrs[5:3] == 3'd1, "VF 1 MPS and MRRS set");

  // LOCK of VF 2 waiting when the PF reset starts
  cmd(OP_BIND, 2, 0, 0, ST_OK, "BIND 2 0");
  dma_busy[2] = 1'b1;
  cmd_issue(OP_LOCK, 2, 0, 0);
  wait_cycles(10);
  txq_busy[0] = 1'b1;
  expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "PF Initiate FLR unlocked");
  cmd_wait(st);
  check(st == ST_BAD_STATE && state_of(2) == UNLOCKED, "waiting VF LOCK ends with BAD_STATE");
  dma_busy[2] = 1'b0;

  // BIND, LOCK and START of VF 1 while the PF reset is pending
  check(if_fence[0] && cfg_vf_en, "PF reset pending");
  cmd(OP_BIND, 1, 0, 0, ST_OK, "BIND 1 0 during PF reset");
  cmd(OP_LOCK, 1, 0, 0, ST_BAD_STATE, "LOCK 1 during PF reset");
  cmd(OP_START, 1, 0, 0, ST_BAD_STATE, "START 1 during PF reset");
  check(state_of(1) == UNLOCKED, "VF 1 not locked");
  txq_busy[0] = 1'b0;
  wait_cycles(FUNC_N * 2 + 40);
  check(!if_fence[0] && !cfg_vf_en && !cfg_vf_mse, "PF reset done, VF Enable cleared");
  check(cfg_mps[5:3] == 3'd0 && cfg_mrrs[5:3] == 3'd2, "VF 1 MPS and MRRS back to their defaults");
  check(state_of(1) == UNLOCKED && state_of(2) == UNLOCKED, "VFs stay unlocked");
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the PF reset");
endtask

// --------------------------------------------------------------------------
// Refusal of new requests while LOCK, STOP or UNLOCK waits
// --------------------------------------------------------------------------
// Every cycle of the wait must show the blocks of the waiting function and
// of no other, so the router and the DMA unit refuse its new requests.
task automatic check_wait_blocks(input int f, input int other, input int cycles,
                                 input bit fenced, input string what);
  int bad = 0;
  for (int n = 0; n < cycles; n++) begin
    @(negedge clk);
    if (!(if_rx_block[f] && if_dma_block[f] && if_wait[f] && if_fence[f] == fenced &&
          !if_rx_block[other] && !if_dma_block[other] && !if_wait[other]))
      bad++;
  end
  check(bad == 0, $sformatf("%s: blocks of f%0d alone in every cycle, %0d cycles wrong", what,
                            f, bad));
endtask

task automatic test_wait_refusal();
  int settle;
  stream_on(0);
  cmd(OP_BIND, 2, 0, 0, ST_OK, "BIND 2 0 for the refusal case");

  // LOCK: blocks from the cycle after the command starts
  dma_busy[2] = 1'b1;
  cmd_issue(OP_LOCK, 2, 0, 0);
  wait_cycles(2);
  check_wait_blocks(2, 3, 20, 1'b0, "LOCK waiting");
  apb_read(16'h0808, rd);
  check(rd[13] && rd[1:0] == UNLOCKED, "IF_STATUS shows the LOCK wait");

  // a request still in the router holds LOCK with the blocks up
  dma_busy[2] = 1'b0;
  rx_busy[2]  = 1'b1;
  check_wait_blocks(2, 3, 10, 1'b0, "LOCK waiting on the router");
  check(state_of(2) == UNLOCKED && cmd_busy, "LOCK holds while a request is in the router");

  // a request taken just before the block raises busy late and restarts the count
  rx_busy[2] = 1'b0;
  @(negedge clk);
  rx_busy[2] = 1'b1;
  @(negedge clk);
  rx_busy[2] = 1'b0;
  settle = 0;
  while (state_of(2) == UNLOCKED && settle < 20) begin
    @(negedge clk);
    settle++;
  end
  check(settle >= 3, $sformatf("LOCK %0d cycles after a late busy pulse, at least 3", settle));
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == LOCKED, "LOCK 2 after the late request");
  check(!if_rx_block[2] && if_dma_block[2] && !if_wait[2], "receive block drops with the LOCK");

  // STOP from RUN: fence and blocks while the queue drains
  cmd(OP_START, 2, 0, 0, ST_OK, "START 2");
  check(!if_rx_block[2] && !if_dma_block[2], "RUN takes requests");
  txq_busy[2] = 1'b1;
  cmd_issue(OP_STOP, 2, 0, 0);
  wait_cycles(2);
  check_wait_blocks(2, 3, 20, 1'b1, "STOP waiting");
  txq_busy[2] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED, "STOP 2 ends unlocked");
  check(!if_rx_block[2] && !if_dma_block[2] && !if_wait[2] && !if_fence[2],
        "blocks drop with the return to CONFIG_UNLOCKED");

  // UNLOCK from ERROR: blocks while an orphaned tag drains
  bind_lock(2, 0);
  cmd(OP_FAIL, 2, 0, 0, ST_OK, "FAIL 2");
  dma_busy[2] = 1'b1;
  cmd_issue(OP_UNLOCK, 2, 0, 0);
  wait_cycles(2);
  check_wait_blocks(2, 3, 20, 1'b1, "UNLOCK waiting");
  dma_busy[2] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED && !if_rx_block[2] && !if_dma_block[2],
        "UNLOCK 2 from ERROR ends with the blocks down");
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the refusal case");
endtask

// --------------------------------------------------------------------------
// APB map, key load and interrupt
// --------------------------------------------------------------------------
task automatic test_apb();
  bit err;
  apb_read(16'h0000, rd);
  check(rd == 32'h5350_4B01, "ID");
  apb_read(16'h0004, rd);
  check(rd == {8'(`SPK_TAG_W), 8'(`SPK_LANES), 8'(STREAM_N), 8'(FUNC_N)}, $sformatf("BUILD %08x", rd
        ));
  apb_read(16'h2000, rd);
  check(rd == 32'h0000_1234, "discard count");
  apb_access(1'b0, 16'h3000, 32'd0, rd, err);
  check(err, "unmapped offset: PSLVERR");
  apb_access(1'b0, 16'h000C, 32'd0, rd, err);
  check(err, "hole: PSLVERR");
  apb_access(1'b0, 16'h0002, 32'd0, rd, err);
  check(err, "misaligned: PSLVERR");
  apb_access(1'b0, 16'(16'h0800 + 4 * FUNC_N), 32'd0, rd, err);
  check(err || FUNC_N == 512, "IF_STATUS past the last function: PSLVERR");
  apb_access(1'b0, 16'(16'h0400 + 4 * STREAM_N), 32'd0, rd, err);
  check(err, "STREAM_STATUS past the last stream: PSLVERR");
  apb_access(1'b0, 16'h1000, 32'd0, rd, err);
  check(!err && rd == 32'h0D0E_0000, "DOE window answered by the DOE unit");

  // interrupt enable and W1C
  apb_write(16'h0010, 32'h1FF);
  apb_read(16'h0010, rd);
  check(rd == 32'd0, "IRQ_STATUS cleared");
  apb_write(16'h0014, 32'h001);
  check(!irq, "irq low with nothing pending");
  cmd(OP_FAIL, 3, 0, 0, ST_BAD_STATE, "command for interrupt");
  wait_cycles(1);
  check(irq, "command done raises irq");
  apb_write(16'h0010, 32'h001);
  wait_cycles(1);
  check(!irq, "W1C clears irq");
  apb_write(16'h0014, 32'h0);

  // key load
  for (int w = 0; w < 8; w++) apb_write(16'(16'h0100 + 4 * w), 32'h1111_1111 * (w + 1));
  apb_write(16'h0120, 32'hDEAD_BEEF);
  apb_write(16'h0124, 32'h0000_0001);
  apb_write(16'h0128, {16'd0, 8'(STREAM_N - 1), 4'd0, 1'b1, 2'd2, 1'b1});
  wait_cycles(2);
  check(
      kw_seen == 1 && kw_dir_seen && kw_key_seen == {STREAM_W'(STREAM_N - 1), 2'd2, 1'b1} &&
          kw_data_seen[31:0] == 32'h1111_1111 && kw_data_seen[255:224] == 32'h8888_8888 &&
          kw_ctr_seen == 64'h1_DEAD_BEEF,
      "key load fields");
  check(u_apb.key_data_reg == '0, "key bytes cleared after the load");
  apb_write(16'h0128, {16'd0, 8'(STREAM_N), 8'h00});
  apb_read(16'h012C, rd);
  check(rd[1] && kw_seen == 1, "key load to a missing stream refused");
  apb_write(16'h0128, {16'd0, 8'd0, 4'd0, 1'b0, 2'd3, 1'b0});
  apb_read(16'h012C, rd);
  check(rd[1] && kw_seen == 1, "key load to sub-stream 3 refused");
  @(negedge clk) kw_refused = 1'b1;
  @(negedge clk) kw_refused = 1'b0;
  apb_read(16'h0010, rd);
  check(rd[2], "key refused interrupt");
  @(negedge clk) kw_busy = 1'b1;
  @(negedge clk) kw_busy = 1'b0;
  apb_read(16'h0010, rd);
  check(rd[1], "key load done interrupt");
  apb_read(16'h0200, rd);
  check(rd[7:0] == 8'd0, "SNAP_SEL reads back");
endtask

// --------------------------------------------------------------------------
// Reset in mid-operation and the first access after it
// --------------------------------------------------------------------------
task automatic test_reset_midway();
  stream_on(2);
  cmd(OP_BIND, 4, 2, 0, ST_OK, "BIND 4 2");
  dma_busy[4] = 1'b1;
  cmd_issue(OP_LOCK, 4, 0, 0);
  wait_cycles(5);
  reset_all();
  dma_busy[4] = 1'b0;
  apb_read(16'h0024, rd);
  check(!rd[0], "command idle right after reset");
  check(state_of(4) == UNLOCKED && !if_bound[4] && !stream_active[2], "state reset");
  expect_read(0, R_ID, 32'hFFFF_FFFF, 32'h5350_1234, "first configuration read after reset");
endtask

// --------------------------------------------------------------------------
// Snapshots of functions not locked since rst
// --------------------------------------------------------------------------
task automatic expect_snapshot_zero(input string what);
  int funcs[4] = '{0, 1, FUNC_N / 2, FUNC_N - 1};
  foreach (funcs[i]) begin
    for (int word = 0; word < 8; word++) begin
      snap_read(funcs[i], word, rd);
      check(rd == 32'd0, $sformatf("%s: f%0d snapshot word %0d %08x, expected 0", what, funcs[i],
                                   word, rd));
    end
  end
endtask

// Run after rst, with function 0 locked before it
task automatic test_snapshot_after_reset();
  expect_snapshot_zero("after rst");

  // first LOCK after rst, generation 1 on bus 0 with nothing enabled
  stream_on(1);
  bind_lock(1, 1);
  snap_read(1, 0, rd);
  check(rd == 32'h0001_0000, $sformatf("f1 snapshot word 0 after LOCK %08x", rd));
  snap_read(0, 0, rd);
  check(rd == 32'd0, $sformatf("f0 snapshot word 0 still %08x", rd));

  // link_reset keeps the snapshot
  @(negedge clk);
  link_reset = 1'b1;
  @(negedge clk);
  link_reset = 1'b0;
  snap_read(1, 0, rd);
  check(rd == 32'h0001_0000, $sformatf("f1 snapshot word 0 after link_reset %08x", rd));
  snap_read(FUNC_N - 1, 0, rd);
  check(rd == 32'd0, $sformatf("f%0d snapshot word 0 after link_reset %08x", FUNC_N - 1, rd));
  cmd(OP_UNLOCK, 1, 0, 0, ST_OK, "UNLOCK 1 after link_reset");
endtask

// --------------------------------------------------------------------------
// APB ready and irq in the first cycle of rst
// --------------------------------------------------------------------------
task automatic test_apb_reset_outputs();
  apb_write(16'h0014, 32'h0000_0001);
  cmd(4'h0, 0, 0, 0, ST_OK, "NOP");
  wait_cycles(2);
  check(irq, "command interrupt raises irq");

  // IRQ_ENABLE write left in its access phase as rst rises
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = 16'h0014;
  pwdata = 32'h0000_03FF;
  @(negedge clk);
  penable = 1'b1;
  rst = 1'b1;
  #0.2;
  check(!irq, "irq low in the first cycle of rst");
  check(!pready, "APB ready low in the first cycle of rst");
  for (int n = 0; n < 3; n++) begin
    @(negedge clk);
    #0.2;
    check(!irq && !pready, $sformatf("irq and APB ready low in cycle %0d of rst", n + 2));
  end
  psel = 1'b0;
  penable = 1'b0;
  @(negedge clk);
  rst = 1'b0;
  apb_read(16'h0014, rd);
  check(rd == 32'd0, $sformatf("IRQ_ENABLE %08x, write during rst not taken", rd));
  apb_read(16'h0010, rd);
  check(rd == 32'd0 && !irq, "IRQ_STATUS clear after rst");
endtask

// --------------------------------------------------------------------------
// Busy output of the configuration space
// --------------------------------------------------------------------------
// Seen from the ports over the whole run: a write keeps exactly its own
// function busy from the cycle after the engine takes it until its
// completion header is taken, and a read never raises the output.
bit svc_open = 1'b0;
bit svc_write;
int svc_func;
bit svc_hdr_done;
bit svc_data_done;
int busy_read_cycles = 0;
int busy_write_cycles = 0;
int busy_write_misses = 0;
int busy_idle_cycles = 0;
int reads_served = 0;

always @(posedge clk) begin
  if (rst || link_reset) begin
    svc_open = 1'b0;
  end else begin
    if (svc_open) begin
      if (!svc_write && cfg_rx_busy != '0) busy_read_cycles++;
      if (svc_write && cfg_rx_busy == FUNC_N'(1) << svc_func) busy_write_cycles++;
      else if (svc_write) busy_write_misses++;
      if (cpl_valid && cpl_ready) svc_hdr_done = 1'b1;
      if (cpl_data_valid && cpl_data_ready) svc_data_done = 1'b1;
      if (svc_hdr_done && (svc_write || svc_data_done)) begin
        svc_open = 1'b0;
        if (!svc_write) reads_served++;
      end
    end else if (cfg_rx_busy != '0) begin
      busy_idle_cycles++;
    end
    if (cfg_req_valid && cfg_req_ready) begin
      svc_open      = 1'b1;
      svc_write     = cfg_req_write;
      svc_func      = int'(cfg_req_func);
      svc_hdr_done  = 1'b0;
      svc_data_done = 1'b0;
    end
  end
end

task automatic check_cfg_busy();
  check(busy_read_cycles == 0 && busy_write_misses == 0 && busy_idle_cycles == 0 &&
        busy_write_cycles != 0 && reads_served != 0, $sformatf(
        "configuration space busy in %0d cycles of %0d reads and in %0d cycles with no request, %0d write cycles without exactly the write's own bit, %0d with it",
        busy_read_cycles, reads_served, busy_idle_cycles, busy_write_misses, busy_write_cycles));
endtask

// --------------------------------------------------------------------------
// Configuration writes racing LOCK and UNLOCK of their function
// --------------------------------------------------------------------------
// Router stand-in that takes a write only in a cycle in which its function is
// not held, counts it busy from the cycle after and until its completion has
// been taken, and raises the locked-field event in the cycle after the take.
task automatic race_write(input int f, input int r, input logic [3:0] be, input logic [31:0] d,
                          output logic [1:0] decision);
  bit vfs, all;
  int n;
  @(negedge clk);
  while (if_rx_hold[f]) @(negedge clk);
  wf_valid = 1'b1;
  wf_func  = f[FUNC_W-1:0];
  wf_reg   = r[9:0];
  wf_be    = be;
  wf_data  = d;
  wf_bus   = host_bus;
  #0.2;
  decision = wf_decision;
  vfs      = wf_vfs;
  all      = wf_all;
  @(negedge clk);
  wf_valid      = 1'b0;
  rx_busy[f]    = 1'b1;
  err_evt_valid = decision == ERROR || vfs || all;
  err_evt_func  = f[FUNC_W-1:0];
  err_evt_vfs   = vfs;
  err_evt_all   = all;
  err_evt_flr   = decision == ERROR && wf_flr;
  @(negedge clk);
  err_evt_valid = 1'b0;
  cfg_req_valid = 1'b1;
  cfg_req_write = 1'b1;
  cfg_req_func  = f[FUNC_W-1:0];
  cfg_req_reg   = r[9:0];
  cfg_req_be    = be;
  cfg_req_data  = d;
  cfg_req_reqid = 16'h0008;
  cfg_req_tag   = next_tag;
  cfg_req_wf    = decision;
  cfg_req_bus   = host_bus;
  next_tag      = next_tag + 8'd1;
  n = 0;
  while (!cfg_req_ready && n < 1000) begin
    @(negedge clk);
    n++;
  end
  @(negedge clk);
  cfg_req_valid = 1'b0;
  n = 0;
  while (cpl_hdr_q.size() == 0 && n < 1000) begin
    @(negedge clk);
    n++;
  end
  rx_busy[f] = 1'b0;
  check(cpl_hdr_q.size() != 0, "racing write completed");
  void'(cpl_hdr_q.pop_front());
  void'(cpl_func_q.pop_front());
endtask

// Cycles in which a function changed state while not quiescent
int race_unquiet = 0;
always @(posedge clk) begin
  for (int f = 0; f < FUNC_N; f++) begin
    if (!rst && u_tdi.u_func.state_next[f*2+:2] != if_state[f*2+:2] &&
        (u_tdi.u_func.state_next[f*2+:2] == LOCKED ||
         u_tdi.u_func.state_next[f*2+:2] == UNLOCKED) && !if_quiescent[f]) begin
      race_unquiet <= race_unquiet + 1;
    end
  end
end

// The write is offered at the filter port delay cycles after the CMD
// transfer starts, or before it for a negative delay
task automatic race_start(input logic [3:0] op, input int f, input int r, input logic [3:0] be,
                          input logic [31:0] d, input int delay, output logic [1:0] decision,
                          output logic [3:0] status);
  fork
    begin
      if (delay < 0) wait_cycles(-delay);
      cmd_issue(op, f, 0, 0);
    end
    begin
      if (delay > 0) wait_cycles(delay);
      race_write(f, r, be, d, decision);
    end
  join
  cmd_wait(status);
endtask

task automatic test_lock_race();
  int unquiet_start;
  int applied = 0, filtered = 0;
  logic [31:0] devctl, word;
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "race NumVFs 7");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "race VF Enable");
  stream_on(0);

  // EXT_TAG flipped in DEVCTL of VF 2, an error-class field while locked
  for (int delay = -4; delay <= 18; delay++) begin
    cmd(OP_BIND, 2, 0, 0, ST_OK, $sformatf("race delay %0d: BIND 2 0", delay));
    expect_read(2, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "race: DEVCTL before");
    unquiet_start = race_unquiet;
    race_start(OP_LOCK, 2, R_DEVCTL, 4'h3, DEVCTL_DEFAULT ^ 32'h0100, delay, dec, st);
    wait_cycles(4);
    cfg_read(2, R_DEVCTL, devctl);
    snap_read(2, 1, word);
    check(race_unquiet == unquiet_start,
          $sformatf("race delay %0d: LOCK while a request of VF 2 was in flight", delay));
    check(st == ST_OK, $sformatf("race delay %0d: LOCK status %0d", delay, st));
    if (dec == ALLOW) begin
      applied++;
      check(state_of(2) == LOCKED && devctl[15:0] == 16'h2810 && word[15:4] == 12'h281,
            $sformatf("race delay %0d: unlocked write lost: state %0d DEVCTL %04x word 1 %08x",
                      delay, state_of(2), devctl[15:0], word));
    end else begin
      filtered++;
      check(dec == ERROR && state_of(2) == IF_ERROR && cause_of(2) == CAUSE_LOCKED_WR &&
            devctl[15:0] == 16'h2910 && word[15:4] == 12'h291,
            $sformatf("race delay %0d: locked write: decision %0d state %0d cause %0d DEVCTL %04x",
                      delay, dec, state_of(2), cause_of(2), devctl[15:0]));
    end
    cmd(OP_UNLOCK, 2, 0, 0, ST_OK, $sformatf("race delay %0d: UNLOCK 2", delay));
    expect_write(2, R_DEVCTL, 4'h3, DEVCTL_DEFAULT, ALLOW, "race: DEVCTL restored");
  end
  check(applied != 0 && filtered != 0,
        $sformatf("race outcomes: %0d applied, %0d filtered as locked", applied, filtered));

  // An allowed field written as UNLOCK returns VF 2 to CONFIG_UNLOCKED
  for (int delay = -4; delay <= 24; delay++) begin
    bind_lock(2, 0);
    unquiet_start = race_unquiet;
    race_start(OP_UNLOCK, 2, R_DEVCTL, 4'h1, DEVCTL_DEFAULT | 32'h0001, delay, dec, st);
    wait_cycles(4);
    cfg_read(2, R_DEVCTL, devctl);
    check(race_unquiet == unquiet_start,
          $sformatf("race delay %0d: UNLOCK while a request of VF 2 was in flight", delay));
    check(st == ST_OK && state_of(2) == UNLOCKED && dec == ALLOW && devctl[15:0] == 16'h2911,
          $sformatf("race delay %0d: UNLOCK status %0d state %0d decision %0d DEVCTL %04x",
                    delay, st, state_of(2), dec, devctl[15:0]));
    expect_write(2, R_DEVCTL, 4'h3, DEVCTL_DEFAULT, ALLOW, "race: DEVCTL restored");
  end
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the race cases");
endtask

// --------------------------------------------------------------------------
// Request hold of LOCK, STOP and UNLOCK
// --------------------------------------------------------------------------
// Cycles in which the watched function had its hold up, had its snapshot
// taken and showed a new state, and hold cycles of every other function
int          watch_func = -1;
longint      watch_hold  [$];
longint      watch_snap  [$];
longint      watch_change[$];
longint      watch_filter[$];
int          other_hold = 0;
logic  [1:0] watch_state;

always @(posedge clk) begin
  if (!rst && watch_func >= 0) begin
    if (if_rx_hold[watch_func]) watch_hold.push_back(cycle);
    if (snap_req_valid && snap_req_ready && int'(snap_req_func) == watch_func) begin
      watch_snap.push_back(cycle);
    end
    if (state_of(watch_func) != watch_state) watch_change.push_back(cycle);
    if (wf_valid && int'(wf_func) == watch_func) watch_filter.push_back(cycle);
    for (int f = 0; f < FUNC_N; f++) begin
      if (f != watch_func && if_rx_hold[f]) other_hold++;
    end
    watch_state = state_of(watch_func);
  end
end

task automatic watch_begin(input int f);
  watch_hold.delete();
  watch_snap.delete();
  watch_change.delete();
  watch_filter.delete();
  other_hold  = 0;
  watch_state = state_of(f);
  watch_func  = f;
endtask

function automatic string cycles_after(input longint list[$], input longint base);
  string text = "";
  foreach (list[i]) text = {text, $sformatf(" %0d", list[i] - base)};
  return text;
endfunction

// The command waits on a DMA tag of its function, which completes once the
// blocks are up and any scrub is done. Quiescence starts in the cycle
// returned.
task automatic held_command(input logic [3:0] op, input int f, input string what,
                            output longint quiet);
  int scrubs = scrub_done[f];
  dma_busy[f] = 1'b1;
  cmd_issue(op, f, 0, 0);
  wait_cycles(40);
  check(cmd_busy && if_rx_block[f] && if_dma_block[f] && !if_rx_hold[f] &&
        (op != OP_STOP || scrub_done[f] == scrubs + 1),
        $sformatf("%s: waiting with the blocks up, no hold, %0d scrubs", what,
                  scrub_done[f] - scrubs));
  watch_begin(f);
  @(negedge clk);
  dma_busy[f] = 1'b0;
  quiet = cycle;
endtask

// Hold, snapshot and state change of the watched command, as cycles after
// the start of quiescence
task automatic expect_hold_cycles(input longint quiet, input string hold, input string snap,
                                  input string change, input string what);
  watch_func = -1;
  check(cycles_after(watch_hold, quiet) == hold && cycles_after(watch_snap, quiet) == snap &&
        cycles_after(watch_change, quiet) == change && other_hold == 0, $sformatf(
        "%s: hold at%s, snapshot at%s, new state at%s, expected%s,%s,%s, %0d other holds",
        what, cycles_after(watch_hold, quiet), cycles_after(watch_snap, quiet),
        cycles_after(watch_change, quiet), hold, snap, change, other_hold));
endtask

// Lock generation advanced by one, and snapshot words 0 and 1 as the
// registers read after the LOCK
task automatic expect_lock_snapshot(input int f, input logic [31:0] gen_before,
                                    input logic [15:0] devctl_expected, input string what);
  logic [31:0] devctl, devctl2, gen, word0, word1;
  cfg_read(f, R_DEVCTL, devctl);
  cfg_read(f, R_DEVCTL2, devctl2);
  cfg_read(f, R_VSEC_GEN, gen);
  snap_read(f, 0, word0);
  snap_read(f, 1, word1);
  check(gen[15:0] == gen_before[15:0] + 16'd1 && word0[31:16] == gen[15:0] &&
        word0[7:0] == cfg_bus && devctl[15:0] == devctl_expected &&
        word1 == {11'd0, devctl2[4:0], devctl[15:4], 4'd0}, $sformatf(
        "%s: generation %0d after %0d, DEVCTL %04x, snapshot words %08x %08x", what, gen[15:0],
        gen_before[15:0], devctl[15:0], word0, word1));
endtask

// A configuration read of the PF reaches the engine in the cycle offset
// after the start of quiescence, with the LOCK of f waiting. The decision is
// not delayed, and the snapshot waits for the engine unless it is requested
// in the cycle in which the read arrives.
task automatic engine_busy_case(input int f, input int offset, input bit late,
                                input string what);
  longint quiet;
  logic [31:0] gen, value;
  cfg_read(f, R_VSEC_GEN, gen);
  held_command(OP_LOCK, f, what, quiet);
  fork
    begin
      // the read reaches the engine two cycles after the call
      wait_cycles(offset - 2);
      cfg_read(0, R_ID, value);
    end
    cmd_wait(st);
  join
  check(st == ST_OK && state_of(f) == LOCKED && watch_snap.size() == 1 &&
        (late ? watch_snap[0] > quiet + 4 && watch_snap[0] < quiet + 20 :
                watch_snap[0] == quiet + 4),
        $sformatf("%s: status %0d state %0d, snapshot at%s", what, st, state_of(f),
                  cycles_after(watch_snap, quiet)));
  watch_snap.delete();
  expect_hold_cycles(quiet, " 3 4", "", " 5", what);
  expect_lock_snapshot(f, gen, DEVCTL_DEFAULT[15:0], what);
  cmd(OP_UNLOCK, f, 0, 0, ST_OK, {what, ": UNLOCK"});
endtask

// A read of the function itself reaches the engine in the cycle offset
// after the start of quiescence, from the start to the cycle after the
// snapshot request. The decision is neither delayed nor spoiled. The
// snapshot waits for the engine only when the engine took the read before
// the snapshot request.
task automatic own_read_case(input int f, input int offset, input string what);
  longint quiet;
  logic [31:0] gen, value;
  cfg_read(f, R_VSEC_GEN, gen);
  dma_busy[f] = 1'b1;
  cmd_issue(OP_LOCK, f, 0, 0);
  wait_cycles(40);
  check(cmd_busy && if_rx_block[f] && if_dma_block[f] && !if_rx_hold[f],
        $sformatf("%s: waiting with the blocks up, no hold", what));
  watch_begin(f);
  fork
    begin
      wait_cycles(3);
      dma_busy[f] = 1'b0;
      quiet = cycle;
    end
    begin
      // the read reaches the engine two cycles after the call
      wait_cycles(offset + 1);
      cfg_read(f, R_ID, value);
    end
  join
  cmd_wait(st);
  check(st == ST_OK && state_of(f) == LOCKED && watch_snap.size() == 1 &&
        (offset >= 4 ? watch_snap[0] == quiet + 4 :
                       watch_snap[0] >= quiet + 4 && watch_snap[0] < quiet + 20),
        $sformatf("%s: status %0d state %0d, snapshot at%s", what, st, state_of(f),
                  cycles_after(watch_snap, quiet)));
  check(value == (f == 0 ? 32'h5350_1234 : 32'hFFFF_FFFF),
        $sformatf("%s: ID read %08x", what, value));
  watch_snap.delete();
  expect_hold_cycles(quiet, " 3 4", "", " 5", what);
  expect_lock_snapshot(f, gen, DEVCTL_DEFAULT[15:0], what);
  cmd(OP_UNLOCK, f, 0, 0, ST_OK, {what, ": UNLOCK"});
endtask

// A write of the function offered to the filter in the decision cycle is
// held in that cycle and the next, then filtered as locked. The command
// keeps its timing and ends with OK, and the write sends the function to
// ERROR afterwards.
task automatic decision_write_case(input int f, input string what);
  longint quiet;
  logic [1:0] decision;
  held_command(OP_LOCK, f, what, quiet);
  wait_cycles(2);
  race_write(f, R_DEVCTL, 4'h3, DEVCTL_DEFAULT ^ 32'h0100, decision);
  cmd_wait(st);
  watch_func = -1;
  check(st == ST_OK && decision == ERROR && state_of(f) == IF_ERROR &&
        cause_of(f) == CAUSE_LOCKED_WR, $sformatf(
        "%s: status %0d decision %0d state %0d cause %0d", what, st, decision, state_of(f),
        cause_of(f)));
  check(cycles_after(watch_hold, quiet) == " 3 4" && cycles_after(watch_snap, quiet) == " 4" &&
        watch_change.size() == 2 && watch_change[0] == quiet + 5 &&
        cycles_after(watch_filter, quiet) == " 5" && other_hold == 0, $sformatf(
        "%s: hold at%s, snapshot at%s, new state at%s, filter at%s, expected 3 4, 4, 5 and ERROR, 5",
        what, cycles_after(watch_hold, quiet), cycles_after(watch_snap, quiet),
        cycles_after(watch_change, quiet), cycles_after(watch_filter, quiet)));
  cmd(OP_UNLOCK, f, 0, 0, ST_OK, {what, ": UNLOCK"});
  expect_write(f, R_DEVCTL, 4'h3, DEVCTL_DEFAULT, ALLOW, {what, ": DEVCTL restored"});
endtask

// An s_msix request of the function taken in the decision cycle fails the
// decision, and one taken in the cycle before delays the hold
task automatic msix_take_case(input int f, input int offset, input string what);
  longint quiet;
  held_command(OP_LOCK, f, what, quiet);
  wait_cycles(offset - 1);
  msix_take[f] = 1'b1;
  @(negedge clk);
  msix_take[f] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(f) == LOCKED, $sformatf("%s: status %0d", what, st));
  expect_hold_cycles(quiet, offset == 4 ? " 3 5 6" : " 4 5", offset == 4 ? " 6" : " 5",
                     offset == 4 ? " 7" : " 6", what);
  cmd(OP_UNLOCK, f, 0, 0, ST_OK, {what, ": UNLOCK"});
endtask

task automatic test_hold_timing();
  longint quiet, released;
  logic [31:0] gen;
  stream_on(0);

  // LOCK: decision 3 cycles after quiescence starts, snapshot in the next
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold: BIND 2 0");
  cfg_read(2, R_VSEC_GEN, gen);
  held_command(OP_LOCK, 2, "hold LOCK", quiet);
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == LOCKED, $sformatf("hold LOCK: status %0d", st));
  expect_hold_cycles(quiet, " 3 4", " 4", " 5", "hold LOCK");
  expect_lock_snapshot(2, gen, DEVCTL_DEFAULT[15:0], "hold LOCK");

  // STOP from LOCKED, after the scrub of its fence
  held_command(OP_STOP, 2, "hold STOP", quiet);
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED, $sformatf("hold STOP: status %0d", st));
  expect_hold_cycles(quiet, " 3 4", "", " 5", "hold STOP");

  // UNLOCK from ERROR, whose scrub is done before the command
  bind_lock(2, 0);
  cmd(OP_FAIL, 2, 0, 0, ST_OK, "hold: FAIL 2");
  wait_cycles(20);
  held_command(OP_UNLOCK, 2, "hold UNLOCK", quiet);
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED, $sformatf("hold UNLOCK: status %0d", st));
  expect_hold_cycles(quiet, " 3 4", "", " 5", "hold UNLOCK");

  // A write in the router's first stage in the cycle before the hold would
  // rise delays the hold. The write is decided as unlocked, applied, and
  // then taken into the snapshot.
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold late write: BIND 2 0");
  cfg_read(2, R_VSEC_GEN, gen);
  held_command(OP_LOCK, 2, "hold late write", quiet);
  wait_cycles(1);
  race_write(2, R_DEVCTL, 4'h3, DEVCTL_DEFAULT ^ 32'h0100, dec);
  released = cycle;
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == LOCKED && dec == ALLOW,
        $sformatf("hold late write: status %0d decision %0d", st, dec));
  check(released > quiet + 4, $sformatf("hold late write: busy until %0d", released - quiet));
  expect_hold_cycles(quiet, $sformatf(" %0d %0d", released - quiet + 3, released - quiet + 4),
                     $sformatf(" %0d", released - quiet + 4),
                     $sformatf(" %0d", released - quiet + 5), "hold late write");
  expect_lock_snapshot(2, gen, 16'h2810, "hold late write");
  cmd(OP_UNLOCK, 2, 0, 0, ST_OK, "hold late write: UNLOCK");
  expect_write(2, R_DEVCTL, 4'h3, DEVCTL_DEFAULT, ALLOW, "hold late write: DEVCTL restored");

  // The configuration space is busy in the decision cycle or the cycle
  // after it, or takes a read in the cycle of the snapshot request
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold engine: BIND 2 0");
  engine_busy_case(2, 2, 1'b1, "hold engine busy at the decision");
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold engine: BIND 2 0 again");
  engine_busy_case(2, 3, 1'b1, "hold engine busy at the snapshot");
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold engine: BIND 2 0 third");
  engine_busy_case(2, 4, 1'b0, "hold engine read beside the snapshot");

  // Reads of the function itself around the decision, and a write of it
  // offered in the decision cycle
  for (int offset = 0; offset <= 5; offset++) begin
    cmd(OP_BIND, 2, 0, 0, ST_OK, $sformatf("hold own read at %0d: BIND 2 0", offset));
    own_read_case(2, offset, $sformatf("hold own read at %0d", offset));
  end
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold write at the decision: BIND 2 0");
  decision_write_case(2, "hold write at the decision");

  // An MSI-X request of the function in the cycle before the hold, and in
  // the decision cycle
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold msix: BIND 2 0");
  msix_take_case(2, 3, "hold msix before the hold");
  cmd(OP_BIND, 2, 0, 0, ST_OK, "hold msix: BIND 2 0 again");
  msix_take_case(2, 4, "hold msix in the decision cycle");
  cmd(OP_STREAM_OFF, 0, 0, 0, ST_OK, "STREAM_OFF after the hold cases");
endtask

// --------------------------------------------------------------------------
// scrub_req in the first cycle of rst
// --------------------------------------------------------------------------
task automatic test_scrub_reset();
  int n = 0;
  stream_on(1);
  bind_lock(3, 1);
  scrub_auto = 1'b0;
  cmd(OP_FAIL, 3, 0, 0, ST_OK, "FAIL 3 for the scrub reset case");
  while (!scrub_req[3] && n < 100) begin
    @(negedge clk);
    n++;
  end
  check(scrub_req[3], "scrub requested after FAIL");
  rst = 1'b1;
  #0.2;
  check(scrub_req == '0, "scrub_req low in the first cycle of rst");
  wait_cycles(4);
  check(scrub_req == '0, "scrub_req low while rst is held");
  rst = 1'b0;
  scrub_auto = 1'b1;
endtask

// --------------------------------------------------------------------------
// Scrub request under orphaned tags, open bursts and queued TLPs
// --------------------------------------------------------------------------
// Cycles at which every fence and scrub request last rose, requests raised
// and handshakes ended
longint            fence_rise [FUNC_N];
longint            scrub_rise [FUNC_N];
int                scrub_count[FUNC_N];
int                scrub_done [FUNC_N];
logic [FUNC_N-1:0] fence_last = '0;
logic [FUNC_N-1:0] scrub_last = '0;
logic [FUNC_N-1:0] ack_last = '0;

initial begin
  for (int f = 0; f < FUNC_N; f++) begin
    fence_rise[f]  = -1;
    scrub_rise[f]  = -1;
    scrub_count[f] = 0;
    scrub_done[f]  = 0;
  end
end

always @(posedge clk) begin
  fence_last <= if_fence;
  scrub_last <= scrub_req;
  ack_last   <= scrub_ack;
  for (int f = 0; f < FUNC_N; f++) begin
    if (!scrub_ack[f] && ack_last[f]) scrub_done[f] <= scrub_done[f] + 1;
    if (if_fence[f] && !fence_last[f]) fence_rise[f] <= cycle;
    if (scrub_req[f] && !scrub_last[f]) begin
      scrub_rise[f]  <= cycle;
      scrub_count[f] <= scrub_count[f] + 1;
    end
  end
end

// Functions answered by this responder while scrub_auto is clear
logic [FUNC_N-1:0] scrub_auto_mask = '0;
always @(posedge clk) begin
  for (int f = 0; f < FUNC_N; f++) begin
    if (!scrub_auto && scrub_auto_mask[f]) scrub_ack[f] <= scrub_req[f];
  end
end

// One more cycle after each wait, so that the rise records above are current
task automatic wait_scrub_req(input int f, input int limit);
  int n = 0;
  while (!scrub_req[f] && n < limit) begin
    @(negedge clk);
    n++;
  end
  @(negedge clk);
endtask

// The reset pulse and the reset register values may follow the fence
task automatic wait_fence_down(input int f, input int limit);
  int n = 0;
  while (if_fence[f] && n < limit) begin
    @(negedge clk);
    n++;
  end
  wait_cycles(4);
endtask

// Request raised within 8 cycles of since, counted from the cycle at which
// the design first sees the condition
task automatic expect_scrub_after(input int f, input longint since, input string what);
  wait_scrub_req(f, 16);
  check(scrub_req[f] && scrub_rise[f] >= since && scrub_rise[f] - since <= 8, $sformatf(
        "%s: scrub_req[%0d] %0d cycles after its condition, at most 8 (req %0d, rise %0d, from %0d)",
        what, f, scrub_rise[f] - since, scrub_req[f], scrub_rise[f], since));
endtask

// Four-phase handshake by hand, IRQ_STATUS bit 5 only once scrub_ack falls
task automatic scrub_by_hand(input int f, input string what);
  logic [31:0] value;
  int n = 0;
  apb_write(16'h0010, 32'h0000_0020);
  @(negedge clk) scrub_ack[f] = 1'b1;
  while (scrub_req[f] && n < 4) begin
    @(negedge clk);
    n++;
  end
  check(!scrub_req[f], $sformatf("%s: scrub_req falls after scrub_ack", what));
  apb_read(16'h0010, value);
  check(!value[5], $sformatf("%s: no scrub interrupt while scrub_ack is high", what));
  @(negedge clk) scrub_ack[f] = 1'b0;
  wait_cycles(2);
  apb_read(16'h0010, value);
  check(value[5], $sformatf("%s: IRQ_STATUS bit 5 once the scrub is done", what));
endtask

// Run after rst: bus capture, seven VFs, stream 1 up
task automatic scrub_setup();
  expect_write(0, R_CMD, 4'h3, 32'h0000_0006, ALLOW, "scrub: bus capture");
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "scrub: NumVFs 7");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "scrub: VF Enable");
  stream_on(1);
endtask

// ERROR with one condition of the scrub held: 0 open burst, 1 MMIO, 2 purge
task automatic scrub_held_case(input int f, input int which, input string what);
  int count;
  int early = 0;
  longint released;
  bind_lock(f, 1);
  cmd(OP_START, f, 0, 0, ST_OK, $sformatf("%s: START %0d", what, f));
  scrub_auto = 1'b0;
  @(negedge clk);
  case (which)
    0: begin
      dma_axi_busy[f] = 1'b1;
      dma_busy[f] = 1'b1;
    end
    1: mmio_busy[f] = 1'b1;
    default: rx_busy[f] = 1'b1;
  endcase
  count = scrub_count[f];
  cmd(OP_FAIL, f, 0, 0, ST_OK, $sformatf("%s: FAIL %0d", what, f));
  for (int n = 0; n < 30; n++) begin
    @(negedge clk);
    if (scrub_req[f]) early++;
  end
  check(state_of(f) == IF_ERROR && if_fence[f] && early == 0 && scrub_count[f] == count,
        $sformatf("%s: no scrub_req while held, %0d cycles high, %0d raised", what, early,
                  scrub_count[f] - count));
  @(negedge clk);
  released = cycle;
  dma_axi_busy[f] = 1'b0;
  mmio_busy[f] = 1'b0;
  rx_busy[f] = 1'b0;
  expect_scrub_after(f, released, what);
  scrub_by_hand(f, what);

  // orphaned tags of the finished burst still hold UNLOCK
  cmd_issue(OP_UNLOCK, f, 0, 0);
  wait_cycles(20);
  check(cmd_busy == (which == 0) && state_of(f) == (which == 0 ? IF_ERROR : UNLOCKED),
        $sformatf("%s: UNLOCK busy %0d state %0d", what, cmd_busy, state_of(f)));
  dma_busy[f] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(f) == UNLOCKED && !if_fence[f] && scrub_count[f] == count + 1,
        $sformatf("%s: UNLOCK status %0d state %0d fence %0d, %0d scrubs", what, st, state_of(f),
                  if_fence[f], scrub_count[f] - count));
  scrub_auto = 1'b1;
endtask

task automatic test_scrub_orphaned();
  int count;
  scrub_setup();

  // orphaned tags: the scrub runs at once, UNLOCK waits for the tags
  bind_lock(2, 1);
  cmd(OP_START, 2, 0, 0, ST_OK, "orphaned: START 2");
  scrub_auto = 1'b0;
  @(negedge clk) dma_busy[2] = 1'b1;
  count = scrub_count[2];
  cmd(OP_FAIL, 2, 0, 0, ST_OK, "orphaned: FAIL 2 with read tags outstanding");
  check(state_of(2) == IF_ERROR && if_fence[2], "orphaned: VF 2 in ERROR and fenced");
  expect_scrub_after(2, fence_rise[2], "orphaned, FAIL");
  scrub_by_hand(2, "orphaned, FAIL");
  cmd_issue(OP_UNLOCK, 2, 0, 0);
  wait_cycles(40);
  check(cmd_busy && state_of(2) == IF_ERROR && if_fence[2] && if_wait[2] && !scrub_req[2],
        "orphaned: UNLOCK waits in ERROR while the tags are orphaned");
  apb_read(16'h0024, rd);
  check(rd[0], "orphaned: CMD_STATUS busy during the UNLOCK wait");
  dma_busy[2] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(2) == UNLOCKED && !if_fence[2] && !if_bound[2],
        "orphaned: UNLOCK 2 once the tags have retired");
  check(scrub_count[2] == count + 1,
        $sformatf("orphaned: %0d scrub requests for one fence", scrub_count[2] - count));

  // same with the ERROR from a locked-field write
  bind_lock(0, 1);
  @(negedge clk) dma_busy[0] = 1'b1;
  expect_write(0, R_DEVCTL2, 4'h1, 32'h0000_0009, ERROR, "orphaned: PF completion timeout");
  check(state_of(0) == IF_ERROR && cause_of(0) == CAUSE_LOCKED_WR, "orphaned: PF in ERROR, cause 1");
  expect_scrub_after(0, fence_rise[0], "orphaned, locked-field write");
  scrub_by_hand(0, "orphaned, locked-field write");
  cmd_issue(OP_UNLOCK, 0, 0, 0);
  wait_cycles(40);
  check(cmd_busy && state_of(0) == IF_ERROR, "orphaned: PF UNLOCK waits for the tags");
  dma_busy[0] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(0) == UNLOCKED, "orphaned: PF UNLOCK once the tags have retired");
  scrub_auto = 1'b1;

  // each condition of the scrub held in turn
  scrub_held_case(3, 0, "open DMA burst");
  scrub_held_case(3, 1, "open MMIO transaction");
  scrub_held_case(3, 2, "purge under way");

  // queued transmit TLPs delay UNLOCK and not the scrub
  bind_lock(4, 1);
  scrub_auto = 1'b0;
  @(negedge clk) txq_busy[4] = 1'b1;
  cmd(OP_FAIL, 4, 0, 0, ST_OK, "queued: FAIL 4 with TLPs queued");
  expect_scrub_after(4, fence_rise[4], "queued TLPs");
  scrub_by_hand(4, "queued TLPs");
  cmd_issue(OP_UNLOCK, 4, 0, 0);
  wait_cycles(40);
  check(cmd_busy && state_of(4) == IF_ERROR, "queued: UNLOCK waits for the queue");
  txq_busy[4] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(4) == UNLOCKED, "queued: UNLOCK 4 once the queue is empty");

  // STOP with reads outstanding: early scrub, STOP waits for the tags
  bind_lock(5, 1);
  cmd(OP_START, 5, 0, 0, ST_OK, "outstanding: START 5");
  @(negedge clk) dma_busy[5] = 1'b1;
  cmd_issue(OP_STOP, 5, 0, 0);
  wait_scrub_req(5, 40);
  check(if_fence[5] && state_of(5) == RUN, "outstanding: STOP fences VF 5");
  expect_scrub_after(5, fence_rise[5], "STOP, reads outstanding");
  scrub_by_hand(5, "STOP, reads outstanding");
  wait_cycles(40);
  check(cmd_busy && state_of(5) == RUN && if_fence[5], "outstanding: STOP waits for the tags");
  dma_busy[5] = 1'b0;
  cmd_wait(st);
  check(st == ST_OK && state_of(5) == UNLOCKED && !if_fence[5],
        "outstanding: STOP 5 once the tags have retired");
  scrub_auto = 1'b1;
endtask

// --------------------------------------------------------------------------
// Function-level reset of an unlocked function with orphaned tags
// --------------------------------------------------------------------------
task automatic test_flr_orphaned();
  int resets, count;
  longint released;
  setup_function(3);
  scrub_auto = 1'b0;
  @(negedge clk) dma_busy[3] = 1'b1;
  resets = func_reset_count;
  count  = scrub_count[3];
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "FLR orphaned: VF 3 Initiate FLR");
  check(if_fence[3] && state_of(3) == UNLOCKED, "FLR orphaned: VF 3 fenced");
  expect_scrub_after(3, fence_rise[3], "FLR orphaned");
  scrub_by_hand(3, "FLR orphaned");
  wait_cycles(40);
  check(if_fence[3] && cfg_bm_en[3] && func_reset_count == resets,
        "FLR orphaned: reset waits for the tags after the scrub");
  dma_busy[3] = 1'b0;
  wait_fence_down(3, 40);
  check(!if_fence[3] && !cfg_bm_en[3] && func_reset_count == resets + 1 && func_reset_last == 3,
        "FLR orphaned: reset finishes once the tags have retired");
  check(scrub_count[3] == count + 1,
        $sformatf("FLR orphaned: %0d scrub requests for one reset", scrub_count[3] - count));
  expect_read(3, R_DEVCTL, 32'h0000_FFFF, DEVCTL_DEFAULT, "FLR orphaned: Device Control reset");

  // an open burst holds the scrub of the reset
  setup_function(3);
  resets = func_reset_count;
  @(negedge clk);
  dma_axi_busy[3] = 1'b1;
  dma_busy[3] = 1'b1;
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "FLR burst: VF 3 Initiate FLR");
  wait_cycles(30);
  check(if_fence[3] && !scrub_req[3] && func_reset_count == resets,
        "FLR burst: no scrub while the burst is open");
  @(negedge clk);
  released = cycle;
  dma_axi_busy[3] = 1'b0;
  expect_scrub_after(3, released, "FLR burst");
  scrub_by_hand(3, "FLR burst");
  wait_cycles(20);
  check(if_fence[3] && func_reset_count == resets, "FLR burst: reset waits for the tags");
  dma_busy[3] = 1'b0;
  wait_fence_down(3, 40);
  check(!if_fence[3] && func_reset_count == resets + 1, "FLR burst: reset finishes");
  scrub_auto = 1'b1;
endtask

// --------------------------------------------------------------------------
// Fence dropped and raised again while scrub_ack is still high
// --------------------------------------------------------------------------
// Holds scrub_ack of f high after the request has fallen
task automatic scrub_hold_ack(input int f, input string what);
  int n = 0;
  wait_scrub_req(f, 40);
  check(scrub_req[f], $sformatf("%s: first scrub_req", what));
  @(negedge clk) scrub_ack[f] = 1'b1;
  while (scrub_req[f] && n < 4) begin
    @(negedge clk);
    n++;
  end
  check(!scrub_req[f], $sformatf("%s: request falls, acknowledge held", what));
endtask

// Fence of f watched for cycles, cycles with it down counted
task automatic count_fence_down(input int f, input int cycles, output int down);
  down = 0;
  for (int n = 0; n < cycles; n++) begin
    @(negedge clk);
    if (!if_fence[f]) down++;
  end
endtask

// Initiate FLR of f, with scrub_ack of f released early (before the write
// reaches the filter) or late (in the cycle after a new fence is seen)
task automatic flr_release_ack(input int f, input bit late, input string what,
                               output bit renewed);
  longint start;
  start = cycle;
  fork
    expect_write(f, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, $sformatf("%s: Initiate FLR", what));
    begin
      int n = 0;
      if (late) begin
        while (!(if_fence[f] && !fence_last[f]) && n < 20) begin
          @(negedge clk);
          n++;
        end
      end
      scrub_ack[f] = 1'b0;
    end
  join
  @(negedge clk);
  renewed = fence_rise[f] >= start;
endtask

// A fence that rose anew needs a request of its own before the reset ends
task automatic expect_new_scrub(input int f, input string what);
  longint rise;
  rise = fence_rise[f];
  wait_scrub_req(f, 16);
  check(scrub_req[f] && scrub_rise[f] > rise, $sformatf(
        "%s: new scrub_req for the new fence (req %0d, last rise %0d, fence %0d, fence now %0d)",
        what, scrub_req[f], scrub_rise[f], rise, if_fence[f]));
  if (scrub_req[f]) begin
    check(if_fence[f], $sformatf("%s: fence up while the new scrub is requested", what));
    scrub_by_hand(f, what);
  end
endtask

task automatic test_scrub_probe();
  int down, resets;
  bit renewed;

  // VF Enable cleared under the open scrub of a VF reset
  scrub_auto = 1'b0;
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "probe clear: VF 3 Initiate FLR");
  scrub_hold_ack(3, "probe clear");
  count_fence_down(3, 10, down);
  check(down == 0, "probe clear: reset waits for scrub_ack to fall");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0018, ALLOW, "probe clear: VF Enable clear");
  count_fence_down(3, 20, down);
  check(down == 0, $sformatf("probe clear: VF 3 fence down %0d cycles under its open scrub", down));
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "probe clear: VF Enable again");
  flr_release_ack(3, 1'b1, "probe clear", renewed);
  if (renewed) expect_new_scrub(3, "probe clear");
  wait_fence_down(3, 60);
  check(!if_fence[3], "probe clear: VF 3 reset finished");

  // link_reset under the open scrub of a VF reset
  setup_function(3);
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "probe link: VF 3 Initiate FLR");
  scrub_hold_ack(3, "probe link");
  @(negedge clk) link_reset = 1'b1;
  @(negedge clk) link_reset = 1'b0;
  count_fence_down(3, 20, down);
  check(down == 0, $sformatf("probe link: VF 3 fence down %0d cycles under its open scrub", down));
  expect_write(0, R_CMD, 4'h3, 32'h0000_0006, ALLOW, "probe link: bus capture");
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "probe link: NumVFs 7");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "probe link: VF Enable");
  flr_release_ack(3, 1'b0, "probe link", renewed);
  if (renewed) expect_new_scrub(3, "probe link");
  wait_fence_down(3, 60);
  check(!if_fence[3], "probe link: VF 3 reset finished");

  // PF reset under the open scrub of a VF reset, the PF answered by the responder
  stream_on(1);
  setup_function(3);
  expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "probe PF: VF 3 Initiate FLR");
  scrub_hold_ack(3, "probe PF");
  scrub_auto_mask[0] = 1'b1;
  expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "probe PF: PF Initiate FLR");
  count_fence_down(3, FUNC_N * 2 + 40, down);
  check(down == 0, $sformatf("probe PF: VF 3 fence down %0d cycles under its open scrub", down));
  wait_fence_down(0, 60);
  check(!if_fence[0], "probe PF: PF reset finished");
  scrub_auto_mask[0] = 1'b0;
  expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "probe PF: NumVFs 7");
  expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "probe PF: VF Enable");
  flr_release_ack(3, 1'b1, "probe PF", renewed);
  if (renewed) expect_new_scrub(3, "probe PF");
  wait_fence_down(3, 60);
  check(!if_fence[3], "probe PF: VF 3 reset finished");

  // a second reset offered around the end of the first one's scrub, by
  // offset cycles before (negative) or after the release of scrub_ack
  for (int offset = -12; offset <= 4; offset++) begin
    string what;
    int scrubs;
    what = $sformatf("probe second reset, offset %0d", offset);
    expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, $sformatf("%s: first", what));
    scrub_hold_ack(3, what);
    resets = func_reset_count;
    scrubs = scrub_done[3];
    fork
      begin
        wait_cycles(offset > 0 ? offset : 0);
        scrub_ack[3] = 1'b0;
        scrub_auto_mask[3] = 1'b1;
      end
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, $sformatf("%s: second", what));
      end
    join
    wait_fence_down(3, 80);
    scrub_auto_mask[3] = 1'b0;
    check(!if_fence[3] && func_reset_count > resets &&
              func_reset_count - resets <= scrub_done[3] - scrubs,
          $sformatf("%s: fence %0d, %0d resets after %0d scrubs", what, if_fence[3],
                    func_reset_count - resets, scrub_done[3] - scrubs));
  end

  // STOP cut short by Initiate FLR of the locked VF, then by link_reset
  for (int cut = 0; cut < 2; cut++) begin
    string what;
    what = cut == 0 ? "probe STOP, FLR" : "probe STOP, link_reset";
    bind_lock(3, 1);
    cmd(OP_START, 3, 0, 0, ST_OK, $sformatf("%s: START 3", what));
    @(negedge clk) txq_busy[3] = 1'b1;
    cmd_issue(OP_STOP, 3, 0, 0);
    scrub_hold_ack(3, what);
    if (cut == 0) begin
      expect_write(3, R_DEVCTL, 4'h2, 32'h0000_A900, ERROR, $sformatf("%s: Initiate FLR", what));
    end else begin
      @(negedge clk) link_reset = 1'b1;
      @(negedge clk) link_reset = 1'b0;
    end
    cmd_wait(st);
    check(st == ST_BAD_STATE && state_of(3) == IF_ERROR &&
              cause_of(3) == (cut == 0 ? CAUSE_FLR : CAUSE_LINK),
          $sformatf("%s: STOP ended by ERROR, status %0d cause %0d", what, st, cause_of(3)));
    count_fence_down(3, 20, down);
    check(down == 0 && if_fence[3], $sformatf("%s: fence kept from STOP into ERROR", what));
    @(negedge clk) scrub_ack[3] = 1'b0;
    txq_busy[3] = 1'b0;
    scrub_auto = 1'b1;
    cmd(OP_UNLOCK, 3, 0, 0, ST_OK, $sformatf("%s: UNLOCK 3", what));
    check(state_of(3) == UNLOCKED && !if_fence[3], $sformatf("%s: VF 3 unlocked", what));
    scrub_auto = 1'b0;
    if (cut == 1) begin
      expect_write(0, R_CMD, 4'h3, 32'h0000_0006, ALLOW, "probe STOP: bus capture");
      expect_write(0, R_NUMVF, 4'h3, 32'h0000_0007, ALLOW, "probe STOP: NumVFs 7");
      expect_write(0, R_SRIOV_CTRL, 4'h1, 32'h0000_0019, ALLOW, "probe STOP: VF Enable");
      stream_on(1);
    end
  end

  // scrub_ack held across rst, released after the next fence and then before it
  bind_lock(0, 1);
  cmd(OP_FAIL, 0, 0, 0, ST_OK, "probe rst: FAIL 0");
  for (int late = 1; late >= 0; late--) begin
    string what;
    what = late != 0 ? "probe rst, late release" : "probe rst, early release";
    scrub_hold_ack(0, what);
    reset_all();
    check(scrub_ack[0] && !if_fence[0], $sformatf("%s: fence down, scrub_ack held", what));
    expect_write(0, R_CMD, 4'h3, 32'h0000_0006, ALLOW, $sformatf("%s: bus capture", what));
    resets = func_reset_count;
    flr_release_ack(0, late[0], what, renewed);
    check(renewed, $sformatf("%s: PF fenced by its reset", what));
    expect_new_scrub(0, what);
    wait_fence_down(0, FUNC_N * 2 + 40);
    check(!if_fence[0] && func_reset_count == resets + 1, $sformatf("%s: PF reset finished", what));
    if (late != 0) begin
      expect_write(0, R_DEVCTL, 4'h2, 32'h0000_A900, ALLOW, "probe rst: PF Initiate FLR");
    end
  end
  scrub_auto = 1'b1;
endtask

initial begin
  for (int f = 0; f < FUNC_N; f++) error_cycle[f] = -1;
  reset_all();
  test_enumeration();
  test_sriov();
  test_ext_caps();
  test_fields();
  expect_snapshot_zero("before the first LOCK");
  test_commands();
  test_snapshot();
  test_filter_pf();
  test_run_stop();
  test_vf_lock();
  test_stream_off();
  test_stream_fail();
  test_flr();
  test_flr_filter();
  test_vf_reset_bindings();
  test_aborts();
  test_fail_and_link();
  test_bus_after_link_reset();
  test_stale_decision();
  test_pf_reset_lock();
  test_wait_refusal();
  test_apb();
  test_apb_reset_outputs();
  test_reset_midway();
  test_snapshot_after_reset();
  test_lock_race();
  test_hold_timing();
  test_scrub_reset();
  test_scrub_orphaned();
  test_flr_orphaned();
  test_scrub_probe();
  check_cfg_busy();
  $display("RESULT: %s %0d passed, %0d failed", NAME, npass, nfail);
  if (nfail != 0) $fatal(1, "%0d checks failed", nfail);
  $finish;
end

initial begin
  #2000000;
  $display("RESULT: %s %0d passed, %0d failed", NAME, npass, nfail + 1);
  $fatal(1, "timeout");
end
