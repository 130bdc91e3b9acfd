// ============================================================================
// tb_key_store.sv : key store testbench with a full-rate datapath model
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

// The models below update in clocked processes with blocking assignments on
// purpose, and helper functions take whole ints.
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
/* verilator lint_off UNUSEDSIGNAL */
module tb_key_store;

  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam KEY_W = `SPK_KEY_W(`SPK_STREAM_W);
  localparam CTR_W = `SPK_CTR_W;
  localparam KEY_N = 1 << KEY_W;
  localparam SLOT_W = KEY_W - STREAM_W;
  localparam STAGE_N = 15;
  localparam POWER_N = 8;
  localparam WORDS = 25;
  localparam RING = 32;
  localparam TIMEOUT = 20000;
  // A load on an idle store takes a fixed time, well inside the limit
  localparam LOAD_IDLE_CYCLES = 58;
  localparam LOAD_LIMIT_CYCLES = 200;
  // A held message waits well past the time of an idle load
  localparam HOLD_CYCLES = 100;

  // --------------------------------------------------------------------------
  // Clock and design under test
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                rst;
  logic                link_reset;
  logic                kw_valid;
  wire                 kw_ready;
  logic                kw_dir;
  logic [   KEY_W-1:0] kw_key;
  logic [       255:0] kw_data;
  logic [        63:0] kw_ctr;
  wire                 kw_busy;
  wire                 kw_refused;
  logic                kz_valid;
  logic                kz_all;
  logic [STREAM_W-1:0] kz_stream;
  wire                 kz_busy;

  logic [        14:0] rk_rd_en     [2];
  logic [15*KEY_W-1:0] rk_rd_key    [2];
  wire  [  15*128-1:0] rk_rd_data   [2];
  logic                h_rd_en      [2];
  logic [   KEY_W-1:0] h_rd_key     [2];
  wire  [   8*128-1:0] h_rd_data    [2];
  wire                 gap_req      [2];
  logic                gap_grant    [2];
  wire  [   KEY_N-1:0] key_valid    [2];
  wire                 ctr_set_valid[2];
  wire  [   KEY_W-1:0] ctr_set_key  [2];
  wire  [   CTR_W-1:0] ctr_set_value[2];

  // Transmit message admitted with its key and waiting to start. With
  // +ks_no_hold the store is not told, as before the hold existed.
  logic                hold_valid;
  logic [   KEY_W-1:0] hold_key;
  bit                  no_hold;
  initial no_hold = $test$plusargs("ks_no_hold");

  spk_key_store #(
      .STREAM_N(STREAM_N),
      .STREAM_W(STREAM_W),
      .KEY_W   (KEY_W),
      .CTR_W   (CTR_W)
  ) u_dut (
      .clk             (clk),
      .rst             (rst),
      .link_reset      (link_reset),
      .kw_valid        (kw_valid),
      .kw_ready        (kw_ready),
      .kw_dir          (kw_dir),
      .kw_key          (kw_key),
      .kw_data         (kw_data),
      .kw_ctr          (kw_ctr),
      .kw_busy         (kw_busy),
      .kw_refused      (kw_refused),
      .kz_valid        (kz_valid),
      .kz_all          (kz_all),
      .kz_stream       (kz_stream),
      .kz_busy         (kz_busy),
      .rx_ks_rk_rd_en  (rk_rd_en[0]),
      .rx_ks_rk_rd_key (rk_rd_key[0]),
      .rx_ks_rk_rd_data(rk_rd_data[0]),
      .rx_ks_h_rd_en   (h_rd_en[0]),
      .rx_ks_h_rd_key  (h_rd_key[0]),
      .rx_ks_h_rd_data (h_rd_data[0]),
      .rx_ks_gap_req   (gap_req[0]),
      .rx_ks_gap_grant (gap_grant[0]),
      .rx_key_valid    (key_valid[0]),
      .rx_ctr_set_valid(ctr_set_valid[0]),
      .rx_ctr_set_key  (ctr_set_key[0]),
      .rx_ctr_set_value(ctr_set_value[0]),
      .tx_ks_rk_rd_en  (rk_rd_en[1]),
      .tx_ks_rk_rd_key (rk_rd_key[1]),
      .tx_ks_rk_rd_data(rk_rd_data[1]),
      .tx_ks_h_rd_en   (h_rd_en[1]),
      .tx_ks_h_rd_key  (h_rd_key[1]),
      .tx_ks_h_rd_data (h_rd_data[1]),
      .tx_ks_gap_req   (gap_req[1]),
      .tx_ks_gap_grant (gap_grant[1]),
      .tx_key_valid    (key_valid[1]),
      .tx_hold_valid   (hold_valid && !no_hold),
      .tx_hold_key     (hold_key),
      .tx_ctr_set_valid(ctr_set_valid[1]),
      .tx_ctr_set_key  (ctr_set_key[1]),
      .tx_ctr_set_value(ctr_set_value[1])
  );

  // --------------------------------------------------------------------------
  // Expected rows
  // --------------------------------------------------------------------------
  localparam VEC_N = 64;
  int           vec_n = VEC_N;
  logic [127:0] vec_mem       [VEC_N*WORDS];

  function automatic logic [127:0] expect_rk(int vec, int stage);
    return (vec < 0) ? 128'd0 : vec_mem[vec*WORDS+2+stage];
  endfunction

  function automatic logic [127:0] expect_h(int vec, int power);
    return (vec < 0) ? 128'd0 : vec_mem[vec*WORDS+2+STAGE_N+power];
  endfunction

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  string test_name;

  // The message is formatted only when the check fails
  `define KS_CHECK(ok, what) \
    begin \
      if (ok) passed++; \
      else fail(what); \
    end

  task automatic fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL %0t: %s", $time, what);
  endtask

  // --------------------------------------------------------------------------
  // Key model
  // --------------------------------------------------------------------------
  // model_vec is the content of a key's rows (-1 for zero). A load sets it
  // when the valid bit rises, a zeroization when it starts.
  int          model_vec               [2][KEY_N];
  bit          model_valid             [2][KEY_N];
  bit          model_loading           [2][KEY_N];
  int          load_vec                [2][KEY_N];
  logic [63:0] load_ctr                [2][KEY_N];
  int          load_start              [2][KEY_N];

  int          cycle = 0;
  int          kw_vec;
  bit          refused_expect = 1'b0;
  int          refused_count = 0;
  int          accepted_count = 0;
  int          aborted_count = 0;
  int          load_time_min = 1 << 30;
  int          load_time_max = 0;

  function automatic bit bad_target(logic [KEY_W-1:0] key);
    return (key[2:1] == 2'd3) || ((int'(key) >> SLOT_W) >= STREAM_N);
  endfunction

  task automatic model_zero(int stream);
    for (int d = 0; d < 2; d++) begin
      for (int slot = 0; slot < (1 << SLOT_W); slot++) begin
        int key = (stream << SLOT_W) | slot;
        if (model_loading[d][key]) aborted_count++;
        model_vec[d][key]     = -1;
        model_valid[d][key]   = 1'b0;
        model_loading[d][key] = 1'b0;
      end
    end
  endtask

  // Events of the cycle that ends at this edge
  bit rst_seen = 1'b0;

  always @(posedge clk) begin
    bit refuse;
    cycle <= cycle + 1;
    rst_seen = rst;
    if (cycle > 0) `KS_CHECK(kw_refused === refused_expect, "kw_refused");
    refused_expect = 1'b0;
    if (rst) begin
      for (int stream = 0; stream < (KEY_N >> SLOT_W); stream++) model_zero(stream);
    end else begin
      if (kw_valid && kw_ready) begin
        refuse = kz_busy || kz_valid || link_reset || bad_target(kw_key);
        refused_expect = refuse;
        if (refuse) begin
          refused_count++;
        end else begin
          accepted_count++;
          model_valid[kw_dir][kw_key]   = 1'b0;
          model_loading[kw_dir][kw_key] = 1'b1;
          load_vec[kw_dir][kw_key]      = kw_vec;
          load_ctr[kw_dir][kw_key]      = kw_ctr;
          load_start[kw_dir][kw_key]    = cycle;
        end
      end
      if (link_reset || (kz_valid && kz_all)) begin
        for (int stream = 0; stream < (KEY_N >> SLOT_W); stream++) model_zero(stream);
      end else if (kz_valid) begin
        model_zero(int'(kz_stream));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Datapath model
  // --------------------------------------------------------------------------
  // A message starting at cycle s reads the H bank at s and SRAM k at s+k.
  // Every cycle without a gap starts a message on a random valid key.
  bit               traffic_on = 1'b0;
  bit               readback_on = 1'b0;
  int               readback_key       [2];
  int               gap_max = 8;
  int               gap_wait           [2];
  int               req_since          [2];
  int               gap_wait_max = 0;
  int               grant_count        [2];
  int               message_count = 0;
  bit               slot_valid         [2] [RING];
  int               slot_key           [2] [RING];
  int               slot_vec           [2] [RING];
  logic [KEY_N-1:0] valid_prev         [2];
  bit               hold_go = 1'b0;
  bit               hold_release = 1'b0;
  int               hold_vec;
  int               hold_count = 0;

  function automatic int pick_key(int d);
    int key;
    for (int attempt = 0; attempt < 4; attempt++) begin
      key = $urandom_range(KEY_N - 1);
      if (key_valid[d][key]) return key;
    end
    key = $urandom_range(KEY_N - 1);
    for (int step = 0; step < KEY_N; step++) begin
      if (key_valid[d][(key+step)%KEY_N]) return (key + step) % KEY_N;
    end
    return -1;
  endfunction

  task automatic datapath_cycle(int d);
    int key;
    int start;
    bit grant;

    // Read data of earlier starts
    for (int stage = 0; stage < STAGE_N; stage++) begin
      int s = cycle - 1 - stage;
      if (s >= 0 && slot_valid[d][s%RING]) begin
        `KS_CHECK(rk_rd_data[d][128*stage+:128] === expect_rk(slot_vec[d][s%RING], stage),
                  $sformatf("dir %0d key %0d round key %0d", d, slot_key[d][s%RING], stage));
      end
    end
    if (cycle >= 1 && slot_valid[d][(cycle-1)%RING]) begin
      for (int power = 0; power < POWER_N; power++) begin
        `KS_CHECK(h_rd_data[d][128*power+:128] === expect_h(slot_vec[d][(cycle-1)%RING], power),
                  $sformatf("dir %0d key %0d H^%0d", d, slot_key[d][(cycle-1)%RING], power + 1));
      end
    end

    // Valid bits that rose at the last edge, with their counter start
    for (int k = 0; k < KEY_N; k++) begin
      if (key_valid[d][k] && !valid_prev[d][k]) begin
        int load_time = int'(cycle - load_start[d][k]);
        `KS_CHECK(model_loading[d][k], $sformatf("dir %0d key %0d valid without a live load", d, k
                  ));
        `KS_CHECK(
            ctr_set_valid[d] && int'(ctr_set_key[d]) == k && ctr_set_value[d] == load_ctr[d][k][CTR_W-1:0],
            $sformatf("dir %0d key %0d counter start", d, k));
        model_vec[d][k]     = load_vec[d][k];
        model_valid[d][k]   = 1'b1;
        model_loading[d][k] = 1'b0;
        if (load_time < load_time_min) load_time_min = load_time;
        if (load_time > load_time_max) load_time_max = load_time;
      end
    end
    if (ctr_set_valid[d]) begin
      `KS_CHECK(key_valid[d][ctr_set_key[d]] && !valid_prev[d][ctr_set_key[d]], $sformatf(
                "dir %0d counter start without a new key", d));
    end
    for (int k = 0; k < KEY_N; k++) begin
      `KS_CHECK(key_valid[d][k] == model_valid[d][k], $sformatf("dir %0d key %0d valid bit", d, k));
    end
    valid_prev[d] = key_valid[d];

    // Gap grant after a random bounded wait
    grant = 1'b0;
    if (gap_req[d]) begin
      if (gap_wait[d] == 0) begin
        grant = 1'b1;
        grant_count[d]++;
        if (int'(cycle - req_since[d]) > gap_wait_max) gap_wait_max = int'(cycle - req_since[d]);
        req_since[d] = cycle + 1;
        gap_wait[d]  = $urandom_range(gap_max);
      end else begin
        gap_wait[d]--;
      end
    end else begin
      // Now and then a gap nobody asked for, which the store must ignore
      grant        = $urandom_range(31) == 0;
      req_since[d] = cycle + 1;
      gap_wait[d]  = $urandom_range(gap_max);
    end
    gap_grant[d] = grant;

    // Message start. The held message starts in the first free cycle and
    // keeps its hold in that cycle, as the transmit stage does.
    if (d == 1 && hold_release) begin
      hold_valid   = 1'b0;
      hold_release = 1'b0;
    end
    key = -1;
    if (d == 1 && hold_go && !grant) begin
      key          = int'(hold_key);
      hold_go      = 1'b0;
      hold_release = 1'b1;
    end else if (!grant && readback_on && readback_key[d] < KEY_N) begin
      key = readback_key[d];
      readback_key[d]++;
    end else if (!grant && traffic_on) begin
      key = pick_key(d);
    end
    start = int'(cycle % RING);
    slot_valid[d][start] = key >= 0;
    slot_key[d][start] = key;
    slot_vec[d][start] = (key >= 0) ? model_vec[d][key] : -1;
    if (d == 1 && hold_release) slot_vec[d][start] = hold_vec;
    if (key >= 0) message_count++;

    h_rd_en[d]  = slot_valid[d][start];
    h_rd_key[d] = KEY_W'(key);
    for (int stage = 0; stage < STAGE_N; stage++) begin
      int s = cycle - stage;
      bit on = s >= 0 && slot_valid[d][s%RING];
      rk_rd_en[d][stage] = on;
      rk_rd_key[d][KEY_W*stage+:KEY_W] = on ? KEY_W'(slot_key[d][s%RING]) : KEY_W'(0);
    end
  endtask

  always @(negedge clk) begin
    for (int d = 0; d < 2; d++) begin
      if (rst) begin
        for (int s = 0; s < RING; s++) slot_valid[d][s] = 1'b0;
        rk_rd_en[d]   = 15'd0;
        h_rd_en[d]    = 1'b0;
        gap_grant[d]  = 1'b0;
        valid_prev[d] = key_valid[d];
        if (rst_seen) begin
          for (int k = 0; k < KEY_N; k++) begin
            `KS_CHECK(!key_valid[d][k], $sformatf("dir %0d key %0d valid in reset", d, k));
          end
        end
      end else begin
        datapath_cycle(d);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence helpers
  // --------------------------------------------------------------------------
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until_idle();
    int waited = 0;
    while ((kz_busy || kw_busy || gap_req[0] || gap_req[1]) && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    `KS_CHECK(waited < TIMEOUT, "key store idle in time");
  endtask

  // Drive one key write and wait for its handshake
  task automatic key_write(int dir, int key, int vec, logic [63:0] ctr);
    kw_valid = 1'b1;
    kw_dir   = dir[0];
    kw_key   = KEY_W'(key);
    kw_data  = {vec_mem[vec*WORDS+1], vec_mem[vec*WORDS]};
    kw_ctr   = ctr;
    kw_vec   = vec;
    while (!kw_ready) @(negedge clk);
    @(negedge clk);
    kw_valid = 1'b0;
    kw_data  = {8{$urandom}};
  endtask

  task automatic load(int dir, int key, int vec);
    int waited = 0;
    key_write(dir, key, vec, {$urandom, $urandom});
    while (kw_busy && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    `KS_CHECK(waited < TIMEOUT, "key load ends in time");
  endtask

  function automatic int random_target();
    int stream = $urandom_range(STREAM_N - 1);
    int sub = $urandom_range(2);
    return (stream << SLOT_W) | (sub << 1) | $urandom_range(1);
  endfunction

  function automatic int random_valid_target(int dir);
    int found[$];
    for (int k = 0; k < KEY_N; k++) if (model_valid[dir][k]) found.push_back(k);
    if (found.size() == 0) return random_target();
    return found[$urandom_range(found.size()-1)];
  endfunction

  // Read every row of both directions once the store is idle
  task automatic readback();
    bit traffic = traffic_on;
    wait_until_idle();
    traffic_on = 1'b0;
    cycles(STAGE_N + 2);
    readback_key[0] = 0;
    readback_key[1] = 0;
    readback_on = 1'b1;
    cycles(KEY_N + STAGE_N + 2);
    readback_on = 1'b0;
    traffic_on  = traffic;
  endtask

  task automatic wait_zeroized();
    int waited = 0;
    while (kz_busy && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    `KS_CHECK(waited < TIMEOUT, "zeroization ends in time");
  endtask

  task automatic zeroize(bit all, int stream);
    kz_valid  = 1'b1;
    kz_all    = all;
    kz_stream = STREAM_W'(stream);
    @(negedge clk);
    kz_valid = 1'b0;
    `KS_CHECK(kz_busy, "zeroize busy after the command");
  endtask

  task automatic fill(int count);
    for (int n = 0; n < count; n++) begin
      load($urandom_range(1), random_target(), $urandom_range(vec_n - 1));
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  int zero_all_cycles;
  int zero_command_cycles;
  int zero_start;

  task automatic test_reset();
    int waited = 0;
    rst = 1'b1;
    cycles(4);
    `KS_CHECK(kz_busy, "zeroize busy in reset");
    rst = 1'b0;
    @(negedge clk);
    key_write(0, random_target(), 0, 64'd1);
    while (kz_busy) begin
      @(negedge clk);
      waited++;
    end
    zero_all_cycles = waited;
    readback();
  endtask

  task automatic test_load_idle();
    gap_max = 0;
    for (int n = 0; n < 8; n++) load(n % 2, random_target(), n);
    `KS_CHECK(load_time_max == LOAD_IDLE_CYCLES && load_time_min == LOAD_IDLE_CYCLES, $sformatf(
              "load time %0d..%0d cycles", load_time_min, load_time_max));
    gap_max = 8;
    fill(8);
    readback();
  endtask

  task automatic test_load_traffic();
    traffic_on = 1'b1;
    for (int n = 0; n < 60; n++) begin
      int dir = $urandom_range(1);
      int key = ($urandom_range(1) == 0) ? random_valid_target(dir) : random_target();
      load(dir, key, $urandom_range(vec_n - 1));
      cycles($urandom_range(3));
    end
    readback();
  endtask

  task automatic test_bad_target();
    int key = random_target() | 6;
    key_write($urandom_range(1), key, 1, 64'd5);
    cycles(2);
    `KS_CHECK(!kw_busy, "no load for sub-stream 3");
  endtask

  task automatic test_teardown();
    traffic_on = 1'b1;
    for (int n = 0; n < 6; n++) begin
      int stream = random_valid_target($urandom_range(1)) >> SLOT_W;
      zeroize(1'b0, stream);
      cycles($urandom_range(4));
      if (kz_busy) key_write($urandom_range(1), random_target(), 2, 64'd7);
      wait_zeroized();
      fill(4);
    end
    readback();
  endtask

  task automatic test_zeroize_during_load();
    traffic_on = 1'b1;
    for (int n = 0; n < 24; n++) begin
      int dir = $urandom_range(1);
      int key = random_target();
      int stream = ($urandom_range(2) == 0) ? ($urandom_range(STREAM_N - 1)) : (key >> SLOT_W);
      key_write(dir, key, $urandom_range(vec_n - 1), {$urandom, $urandom});
      cycles($urandom_range(45));
      zeroize($urandom_range(7) == 0, stream);
      wait_until_idle();
    end
    readback();
    fill(8);
  endtask

  // Only one stream holds keys, so most messages use it when its zero waves
  // start right behind them
  task automatic test_race();
    traffic_on = 1'b1;
    for (int n = 0; n < 3; n++) begin
      int stream = $urandom_range(STREAM_N - 1);
      zeroize(1'b1, 0);
      wait_zeroized();
      for (int key = 0; key < 6; key++) begin
        load(0, (stream << SLOT_W) | key, $urandom_range(vec_n - 1));
        load(1, (stream << SLOT_W) | key, $urandom_range(vec_n - 1));
      end
      gap_max = 0;
      cycles(20);
      zeroize(1'b0, stream);
      wait_zeroized();
      gap_max = 8;
      readback();
    end
  endtask

  task automatic test_zeroize_all();
    traffic_on = 1'b1;
    gap_max = 0;
    fill(6);
    zero_start = cycle;
    zeroize(1'b1, 0);
    key_write(1, random_target(), 3, 64'd9);
    wait_zeroized();
    zero_command_cycles = cycle - zero_start;
    gap_max = 8;
    readback();
  endtask

  task automatic test_link_reset();
    traffic_on = 1'b1;
    for (int n = 0; n < 4; n++) begin
      fill(6);
      if (n % 2 == 1) begin
        key_write($urandom_range(1), random_target(), 4, 64'd11);
        cycles($urandom_range(40));
      end
      link_reset = 1'b1;
      cycles(1 + $urandom_range(8));
      key_write($urandom_range(1), random_target(), 5, 64'd13);
      link_reset = 1'b0;
      wait_zeroized();
      readback();
    end
  endtask

  // A transmit message admitted with a key waits while that key is reloaded
  // or its stream zeroized. The rows must not change until it has started.
  task automatic test_hold(bit zero);
    traffic_on = 1'b1;
    for (int n = 0; n < 6; n++) begin
      int key = random_target();
      int stream = key >> SLOT_W;
      wait_until_idle();
      load(1, key, $urandom_range(vec_n - 1));
      cycles(2);
      hold_key   = KEY_W'(key);
      hold_vec   = model_vec[1][key];
      hold_valid = 1'b1;
      cycles(1 + $urandom_range(3));
      if (zero) zeroize(1'b0, stream);
      else key_write(1, key, $urandom_range(vec_n - 1), {$urandom, $urandom});
      cycles(HOLD_CYCLES);
      `KS_CHECK(zero ? kz_busy : kw_busy, $sformatf("key %0d rewritten under a held message", key));
      hold_go = 1'b1;
      while (hold_go || hold_valid) @(negedge clk);
      hold_count++;
    end
    wait_until_idle();
    readback();
  endtask

  task automatic test_rst_mid_load();
    traffic_on = 1'b1;
    fill(6);
    key_write($urandom_range(1), random_target(), 6, 64'd15);
    cycles($urandom_range(40));
    rst = 1'b1;
    cycles(3);
    rst = 1'b0;
    wait_zeroized();
    readback();
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    string vec_file;
    if (!$value$plusargs("vectors=%s", vec_file)) vec_file = "vectors.hex";
    if (!$value$plusargs("name=%s", test_name)) test_name = "key_store";
    $readmemh(vec_file, vec_mem);
    `KS_CHECK(vec_mem[vec_n*WORDS-1] !== 'x, "vectors read");

    rst        = 1'b1;
    link_reset = 1'b0;
    hold_valid = 1'b0;
    hold_key   = '0;
    kw_valid   = 1'b0;
    kw_dir     = 1'b0;
    kw_key     = '0;
    kw_data    = '0;
    kw_ctr     = '0;
    kw_vec     = 0;
    kz_valid   = 1'b0;
    kz_all     = 1'b0;
    kz_stream  = '0;
    for (int d = 0; d < 2; d++) begin
      rk_rd_en[d] = '0;
      rk_rd_key[d] = '0;
      h_rd_en[d] = 1'b0;
      h_rd_key[d] = '0;
      gap_grant[d] = 1'b0;
      grant_count[d] = 0;
    end
    cycles(2);

    $display("%s: reset at cycle %0d", test_name, cycle);
    test_reset();
    $display("%s: load_idle at cycle %0d", test_name, cycle);
    test_load_idle();
    $display("%s: load_traffic at cycle %0d", test_name, cycle);
    test_load_traffic();
    $display("%s: bad_target at cycle %0d", test_name, cycle);
    test_bad_target();
    $display("%s: teardown at cycle %0d", test_name, cycle);
    test_teardown();
    $display("%s: zeroize_during_load at cycle %0d", test_name, cycle);
    test_zeroize_during_load();
    $display("%s: race at cycle %0d", test_name, cycle);
    test_race();
    $display("%s: zeroize_all at cycle %0d", test_name, cycle);
    test_zeroize_all();
    $display("%s: link_reset at cycle %0d", test_name, cycle);
    test_link_reset();
    $display("%s: hold_reload at cycle %0d", test_name, cycle);
    test_hold(1'b0);
    $display("%s: hold_zeroize at cycle %0d", test_name, cycle);
    test_hold(1'b1);
    $display("%s: rst_mid_load at cycle %0d", test_name, cycle);
    test_rst_mid_load();

    $display("%s: load time %0d..%0d cycles, longest gap wait %0d", test_name, load_time_min,
             load_time_max, gap_wait_max);
    `KS_CHECK(load_time_max <= LOAD_LIMIT_CYCLES, $sformatf(
              "longest load %0d cycles, limit %0d", load_time_max, LOAD_LIMIT_CYCLES));
    $display("%s: zeroize all %0d cycles after rst (random gap wait), %0d on command (no wait)",
             test_name, zero_all_cycles, zero_command_cycles);
    $display("%s: %0d loads, %0d refused, %0d aborted, %0d messages, %0d/%0d waves, %0d held",
             test_name, accepted_count, refused_count, aborted_count, message_count,
             grant_count[0], grant_count[1], hold_count);
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  end

  initial begin
    if ($test$plusargs("dump")) begin
      $dumpfile("tb_key_store.fst");
      $dumpvars(0, tb_key_store);
    end
  end

  initial begin
    #(10 * 400000);
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed + 1);
    $fatal(1, "WATCHDOG: %s did not finish", test_name);
  end

endmodule
