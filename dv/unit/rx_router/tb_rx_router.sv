// ============================================================================
// tb_rx_router.sv : parser and router testbench with environment models
// ============================================================================
`include "spk_defs.vh"

module tb_rx_router;

  localparam DATA_W = `SPK_DATA_W;
  localparam SEG_N = `SPK_SEG_N;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam TAG_N = `SPK_TAG_N;
  localparam TAG_W = `SPK_TAG_W;
  localparam HDR_W = `SPK_HDR_W;
  localparam PTR_W = `SPK_PTR_W;
  localparam SLOT_ROWS = `SPK_SLOT_BYTES * 8 / DATA_W;
  localparam ROW_BYTES = DATA_W / 8;
  localparam ROW_W = TAG_W + $clog2(SLOT_ROWS);

  // --------------------------------------------------------------------------
  // Clock and reset
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic link_reset = 1'b0;
  always #1 clk = !clk;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic [DATA_W-1:0] s_rx_data;
  logic s_rx_valid;
  logic s_rx_ready;
  logic [SEG_N-1:0] s_rx_sop;
  logic [SEG_N-1:0] s_rx_eop;
  logic [PTR_W*SEG_N-1:0] s_rx_eop_ptr;
  logic rxp_valid;
  logic rxp_ready;
  logic [DATA_W-1:0] rxp_data;
  logic [SEG_N-1:0] rxp_sop;
  logic [SEG_N-1:0] rxp_eop;
  logic [PTR_W*SEG_N-1:0] rxp_eop_ptr;
  logic [SEG_N*HDR_W-1:0] rxp_hdr;
  logic [SEG_N-1:0] rxp_bad;
  logic rxp_err_valid;
  logic [127:0] rxp_err_hdr;

  logic rtr_valid;
  logic rtr_ready;
  logic [DATA_W-1:0] rtr_data;
  logic [SEG_N-1:0] rtr_sop;
  logic [SEG_N-1:0] rtr_eop;
  logic [PTR_W*SEG_N-1:0] rtr_eop_ptr;
  logic [SEG_N*HDR_W-1:0] rtr_hdr;
  logic [SEG_N-1:0] rtr_bad;
  logic [2*SEG_N-1:0] rtr_disp;
  logic [2*SEG_N-1:0] rtr_dest;
  logic [SEG_N*FUNC_W-1:0] rtr_func;
  logic [SEG_N*ROW_W-1:0] rtr_cpl_row;
  logic [SEG_N-1:0] rtr_report;
  logic rtr_cfg_credit;
  logic rtr_cfg_credit_data;
  logic wf_valid;
  logic [FUNC_W-1:0] wf_func;
  logic [9:0] wf_reg;
  logic [3:0] wf_be;
  logic [31:0] wf_data;
  logic [7:0] wf_bus;
  logic [1:0] wf_decision;
  logic wf_vfs;
  logic err_evt_valid;
  logic [FUNC_W-1:0] err_evt_func;
  logic err_evt_vfs;
  logic cfg_req_valid;
  logic cfg_req_ready;
  logic cfg_req_write;
  logic [FUNC_W-1:0] cfg_req_func;
  logic [9:0] cfg_req_reg;
  logic [3:0] cfg_req_be;
  logic [31:0] cfg_req_data;
  logic [15:0] cfg_req_reqid;
  logic [7:0] cfg_req_tag;
  logic [2:0] cfg_req_attr;
  logic [2:0] cfg_req_tc;
  logic [1:0] cfg_req_wf;
  logic [7:0] cfg_req_bus;
  logic cl_valid;
  logic [TAG_W-1:0] cl_tag;
  logic [FUNC_W-1:0] cl_func;
  logic cl_stream_valid;
  logic [STREAM_W-1:0] cl_stream;
  logic [6:0] cl_laddr;
  logic [11:0] cl_bcnt;
  logic [10:0] cl_len_dw;
  logic [2:0] cl_status;
  logic cl_poisoned;
  logic cl_hit;
  logic cl_match;
  logic cl_quiet;
  logic [ROW_W-1:0] cl_row;
  logic [ROW_W-TAG_W:0] cl_rows;
  logic rtr_cpl_tx_valid;
  logic rtr_cpl_tx_ready;
  logic [FUNC_W-1:0] rtr_cpl_tx_func;
  logic [127:0] rtr_cpl_tx_hdr;
  logic rtr_cpl_tx_h4;
  logic [10:0] rtr_cpl_tx_len_dw;
  logic [SEG_N-1:0] rtr_evt_valid;
  logic [SEG_N*FUNC_W-1:0] rtr_evt_func;
  logic [SEG_N*4-1:0] rtr_evt_code;
  logic [SEG_N*128-1:0] rtr_evt_hdr;
  logic [FUNC_N*2-1:0] if_state;
  logic [FUNC_N-1:0] if_bound;
  logic [FUNC_N*STREAM_W-1:0] if_stream;
  logic [FUNC_N-1:0] if_fence;
  logic [7:0] cfg_bus;
  logic [FUNC_N-1:0] cfg_mem_en;
  logic [3*FUNC_N-1:0] cfg_mps;
  logic [63:0] cfg_pf_bar0;
  logic [63:0] cfg_vf_bar0;
  logic cfg_vf_en;
  logic cfg_vf_mse;
  logic [15:0] cfg_num_vfs;
  logic [FUNC_N-1:0] rtr_rx_busy;
  logic [FUNC_N-1:0] rtr_rx_busy_next;

  // --------------------------------------------------------------------------
  // DUT: parser then router
  // --------------------------------------------------------------------------
  spk_rx_parser u_parser (
      .clk          (clk),
      .rst          (rst),
      .link_reset   (link_reset),
      .s_rx_data    (s_rx_data),
      .s_rx_valid   (s_rx_valid),
      .s_rx_ready   (s_rx_ready),
      .s_rx_sop     (s_rx_sop),
      .s_rx_eop     (s_rx_eop),
      .s_rx_eop_ptr (s_rx_eop_ptr),
      .rxp_valid    (rxp_valid),
      .rxp_ready    (rxp_ready),
      .rxp_data     (rxp_data),
      .rxp_sop      (rxp_sop),
      .rxp_eop      (rxp_eop),
      .rxp_eop_ptr  (rxp_eop_ptr),
      .rxp_hdr      (rxp_hdr),
      .rxp_bad      (rxp_bad),
      .rxp_err_valid(rxp_err_valid),
      .rxp_err_hdr  (rxp_err_hdr)
  );

  spk_rx_router u_router (
      .clk                (clk),
      .rst                (rst),
      .link_reset         (link_reset),
      .rxp_valid          (rxp_valid),
      .rxp_ready          (rxp_ready),
      .rxp_data           (rxp_data),
      .rxp_sop            (rxp_sop),
      .rxp_eop            (rxp_eop),
      .rxp_eop_ptr        (rxp_eop_ptr),
      .rxp_hdr            (rxp_hdr),
      .rxp_bad            (rxp_bad),
      .rtr_valid          (rtr_valid),
      .rtr_ready          (rtr_ready),
      .rtr_data           (rtr_data),
      .rtr_sop            (rtr_sop),
      .rtr_eop            (rtr_eop),
      .rtr_eop_ptr        (rtr_eop_ptr),
      .rtr_hdr            (rtr_hdr),
      .rtr_bad            (rtr_bad),
      .rtr_disp           (rtr_disp),
      .rtr_dest           (rtr_dest),
      .rtr_func           (rtr_func),
      .rtr_cpl_row        (rtr_cpl_row),
      .rtr_report         (rtr_report),
      .rtr_cfg_credit     (rtr_cfg_credit),
      .rtr_cfg_credit_data(rtr_cfg_credit_data),
      .wf_valid           (wf_valid),
      .wf_func            (wf_func),
      .wf_reg             (wf_reg),
      .wf_be              (wf_be),
      .wf_data            (wf_data),
      .wf_bus             (wf_bus),
      .wf_decision        (wf_decision),
      .wf_vfs             (wf_vfs),
      .wf_all             (1'b0),
      .wf_flr             (1'b0),
      .err_evt_valid      (err_evt_valid),
      .err_evt_func       (err_evt_func),
      .err_evt_vfs        (err_evt_vfs),
      .err_evt_all        (),
      .err_evt_flr        (),
      .cfg_req_valid      (cfg_req_valid),
      .cfg_req_ready      (cfg_req_ready),
      .cfg_req_write      (cfg_req_write),
      .cfg_req_func       (cfg_req_func),
      .cfg_req_reg        (cfg_req_reg),
      .cfg_req_be         (cfg_req_be),
      .cfg_req_data       (cfg_req_data),
      .cfg_req_reqid      (cfg_req_reqid),
      .cfg_req_tag        (cfg_req_tag),
      .cfg_req_attr       (cfg_req_attr),
      .cfg_req_tc         (cfg_req_tc),
      .cfg_req_wf         (cfg_req_wf),
      .cfg_req_bus        (cfg_req_bus),
      .cl_valid           (cl_valid),
      .cl_tag             (cl_tag),
      .cl_func            (cl_func),
      .cl_stream_valid    (cl_stream_valid),
      .cl_stream          (cl_stream),
      .cl_laddr           (cl_laddr),
      .cl_bcnt            (cl_bcnt),
      .cl_len_dw          (cl_len_dw),
      .cl_status          (cl_status),
      .cl_poisoned        (cl_poisoned),
      .cl_hit             (cl_hit),
      .cl_match           (cl_match),
      .cl_quiet           (cl_quiet),
      .cl_row             (cl_row),
      .cl_rows            (cl_rows),
      .rtr_cpl_tx_valid   (rtr_cpl_tx_valid),
      .rtr_cpl_tx_ready   (rtr_cpl_tx_ready),
      .rtr_cpl_tx_func    (rtr_cpl_tx_func),
      .rtr_cpl_tx_hdr     (rtr_cpl_tx_hdr),
      .rtr_cpl_tx_h4      (rtr_cpl_tx_h4),
      .rtr_cpl_tx_len_dw  (rtr_cpl_tx_len_dw),
      .rtr_evt_valid      (rtr_evt_valid),
      .rtr_evt_func       (rtr_evt_func),
      .rtr_evt_code       (rtr_evt_code),
      .rtr_evt_hdr        (rtr_evt_hdr),
      .if_state           (if_state),
      .if_bound           (if_bound),
      .if_stream          (if_stream),
      .if_fence           (if_fence),
      .if_rx_block        ({FUNC_N{1'b0}}),
      .if_rx_hold         (rx_hold),
      .cfg_bus            (cfg_bus),
      .cfg_mem_en         (cfg_mem_en),
      .cfg_mps            (cfg_mps),
      .cfg_pf_bar0        (cfg_pf_bar0),
      .cfg_vf_bar0        (cfg_vf_bar0),
      .cfg_vf_en          (cfg_vf_en),
      .cfg_vf_mse         (cfg_vf_mse),
      .cfg_num_vfs        (cfg_num_vfs),
      .rtr_rx_busy        (rtr_rx_busy),
      .rtr_rx_busy_next   (rtr_rx_busy_next)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [SEG_N-1:0] sop;
    logic [SEG_N-1:0] eop;
    logic [PTR_W*SEG_N-1:0] ptr;
  } beat_t;

  typedef struct packed {
    logic [HDR_W-1:0] hdr;
    logic [1:0] disp;
    logic [1:0] dest;
    logic [FUNC_W-1:0] func;
    logic [ROW_W-1:0] row;
    logic row_valid;
    logic bad;
    logic [31:0] chk;
    logic report;
  } tlp_t;

  typedef struct packed {
    logic write;
    logic [FUNC_W-1:0] func;
    logic [9:0] regnum;
    logic [3:0] be;
    logic [31:0] data;
    logic [15:0] reqid;
    logic [7:0] tag;
    logic [2:0] attr;
    logic [2:0] tc;
    logic [1:0] wf;
    logic [7:0] bus;
  } cfg_t;

  beat_t in_beats[$];
  tlp_t exp_tlps[$];
  cfg_t exp_cfgs[$];
  logic [FUNC_W+127:0] exp_cpls[$];
  logic [FUNC_W+131:0] exp_evts[$];
  logic [FUNC_W:0] exp_errs[$];
  int probe_beat;
  int exp_credits;
  int exp_credit_data;

  // Directed hold cases, and where their expected entries start
  typedef struct {
    int beat;
    int write;
    int poisoned;
    int offset;
  } hold_case_t;

  hold_case_t hold_cases[$];
  int hold_func;
  int hold_tlp;
  int hold_cfg;
  int hold_writes;
  int hold_cpl;
  int hold_evt;
  int hold_err;
  string dir;
  string name;
  int passed = 0;
  int failed = 0;

  // Environment settings and tag table from the generator
  logic [1:0] state_init[FUNC_N];
  logic bound_init[FUNC_N];
  logic [STREAM_W-1:0] stream_init[FUNC_N];
  logic fence_init[FUNC_N];
  logic tag_live[TAG_N];
  logic [FUNC_W-1:0] tag_func[TAG_N];
  logic tag_pv[TAG_N];
  logic [STREAM_W-1:0] tag_ps[TAG_N];

  task automatic load();
    int fd;
    int code;
    logic [DATA_W-1:0] d;
    logic [SEG_N-1:0] sop;
    logic [SEG_N-1:0] eop;
    logic [PTR_W*SEG_N-1:0] ptr;
    logic [HDR_W-1:0] hdr;
    logic [8*FUNC_N-1:0] wide;
    logic [63:0] v[12];
    logic [31:0] a0, a1, a2, a3, a4, a5, a6, a7, a8, a9, a10;
    beat_t b;
    tlp_t  t;
    cfg_t  c;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    if (!$value$plusargs("name=%s", name)) name = "rx_router";

    fd = $fopen({dir, "/in.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/in.hex", dir);
    while (!$feof(
        fd
    )) begin
      code   = $fscanf(fd, "%h %h %h %h\n", d, sop, eop, ptr);
      b.data = d;
      b.sop  = sop;
      b.eop  = eop;
      b.ptr  = ptr;
      if (code == 4) in_beats.push_back(b);
    end
    $fclose(fd);

    fd = $fopen({dir, "/env.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/env.hex", dir);
    for (int i = 0; i < 6; i++) code = $fscanf(fd, "%h\n", v[i]);
    cfg_bus = v[0][7:0];
    cfg_pf_bar0 = v[1];
    cfg_vf_bar0 = v[2];
    cfg_vf_en = v[3][0];
    cfg_vf_mse = v[4][0];
    cfg_num_vfs = v[5][15:0];
    code = $fscanf(fd, "%h\n", wide);
    cfg_mem_en = wide[FUNC_N-1:0];
    code = $fscanf(fd, "%h\n", wide);
    cfg_mps = wide;
    code = $fscanf(fd, "%h\n", wide);
    for (int f = 0; f < FUNC_N; f++) state_init[f] = wide[2*f+:2];
    code = $fscanf(fd, "%h\n", wide);
    for (int f = 0; f < FUNC_N; f++) bound_init[f] = wide[f];
    code = $fscanf(fd, "%h\n", wide);
    for (int f = 0; f < FUNC_N; f++) stream_init[f] = wide[STREAM_W*f+:STREAM_W];
    code = $fscanf(fd, "%h\n", wide);
    for (int f = 0; f < FUNC_N; f++) fence_init[f] = wide[f];
    for (int i = 0; i < TAG_N; i++) begin
      code = $fscanf(fd, "%h %h %h %h\n", a0, a1, a2, a3);
      tag_live[i] = a0[0];
      tag_func[i] = a1[FUNC_W-1:0];
      tag_pv[i] = a2[0];
      tag_ps[i] = a3[STREAM_W-1:0];
    end
    $fclose(fd);

    fd = $fopen({dir, "/rtr.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/rtr.hex", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h\n", hdr, a0, a1, a2, a3, a4, a5, a6, a7);
      t.hdr = hdr;
      t.disp = a0[1:0];
      t.dest = a1[1:0];
      t.func = a2[FUNC_W-1:0];
      t.row = a3[ROW_W-1:0];
      t.row_valid = a4[0];
      t.bad = a5[0];
      t.chk = a6;
      t.report = a7[0];
      if (code == 9) exp_tlps.push_back(t);
    end
    $fclose(fd);

    fd = $fopen({dir, "/cfg.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/cfg.hex", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h\n", a0, a1, a2, a3, a4, a5, a6, a7, a8,
                     a9, a10);
      c = {
        a0[0],
        a1[FUNC_W-1:0],
        a2[9:0],
        a3[3:0],
        a4,
        a5[15:0],
        a6[7:0],
        a7[2:0],
        a8[2:0],
        a9[1:0],
        a10[7:0]
      };
      if (code == 11) exp_cfgs.push_back(c);
    end
    $fclose(fd);

    fd = $fopen({dir, "/cpl.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/cpl.hex", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h\n", a0, hdr);
      if (code == 2) exp_cpls.push_back({a0[FUNC_W-1:0], hdr[127:0]});
    end
    $fclose(fd);

    fd = $fopen({dir, "/err.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/err.hex", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h\n", a0, a1);
      if (code == 2) exp_errs.push_back({a0[FUNC_W-1:0], a1[0]});
    end
    $fclose(fd);

    fd = $fopen({dir, "/evt.hex"}, "r");
    if (fd == 0) $fatal(1, "missing %s/evt.hex", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%h %h %h\n", a0, a1, hdr);
      if (code == 3) exp_evts.push_back({a0[FUNC_W-1:0], a1[3:0], hdr[127:0]});
    end
    $fclose(fd);

    fd   = $fopen({dir, "/count.txt"}, "r");
    code = $fscanf(fd, "%d %d %d\n", probe_beat, exp_credits, exp_credit_data);
    code = $fscanf(fd, "%d %d %d\n", fence_func, exp_fence_lookups, exp_quiet_lookups);
    code = $fscanf(fd, "%d %d %d %d %d %d %d\n", hold_func, hold_tlp, hold_cfg, hold_writes,
                   hold_cpl, hold_evt, hold_err);
    $fclose(fd);

    fd = $fopen({dir, "/hold.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/hold.txt", dir);
    while (!$feof(
        fd
    )) begin
      hold_case_t h;
      code = $fscanf(fd, "%d %d %d %d\n", h.beat, h.write, h.poisoned, h.offset);
      if (code == 4) hold_cases.push_back(h);
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Interface state model: locked functions go to ERROR the cycle after the
  // event, with their fences
  // --------------------------------------------------------------------------
  logic [1:0] state_reg[FUNC_N];
  logic fence_reg[FUNC_N];
  bit env_loaded = 0;

  always @(posedge clk) begin
    if (!env_loaded) begin
      for (int f = 0; f < FUNC_N; f++) begin
        state_reg[f] <= state_init[f];
        fence_reg[f] <= fence_init[f];
      end
    end else if (err_evt_valid) begin
      for (int f = 0; f < FUNC_N; f++) begin
        if ((f == err_evt_func || (err_evt_vfs && f != 0)) &&
            (state_reg[f] == `SPK_IF_LOCKED || state_reg[f] == `SPK_IF_RUN)) begin
          state_reg[f] <= `SPK_IF_ERROR;
          fence_reg[f] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int f = 0; f < FUNC_N; f++) begin
      if_state[2*f+:2] = state_reg[f];
      if_fence[f] = fence_reg[f];
      if_bound[f] = bound_init[f];
      if_stream[STREAM_W*f+:STREAM_W] = stream_init[f];
    end
  end

  // --------------------------------------------------------------------------
  // Write filter model
  // --------------------------------------------------------------------------
  always_comb begin
    logic held;
    logic vfs_held;
    held = (state_reg[wf_func] != `SPK_IF_UNLOCKED);
    vfs_held = 1'b0;
    for (int f = 1; f < FUNC_N; f++) if (state_reg[f] != `SPK_IF_UNLOCKED) vfs_held = 1'b1;
    wf_decision = `SPK_WF_ALLOW;
    wf_vfs = 1'b0;
    if (wf_func == 0 && wf_reg == 10'd66 && vfs_held) begin
      wf_decision = `SPK_WF_ERROR;
      wf_vfs = 1'b1;
    end else if (wf_reg == 10'd4 && held && wf_be != 0) begin
      wf_decision = `SPK_WF_ERROR;
    end else if (wf_reg == 10'd12 && held) begin
      wf_decision = `SPK_WF_IGNORE;
    end
  end

  // --------------------------------------------------------------------------
  // Tag table model: rows claimed by the lookup, result one cycle later
  // --------------------------------------------------------------------------
  // A fenced function's tags count as orphaned
  logic [SLOT_ROWS-1:0] claimed[TAG_N];
  int fence_func;
  int exp_fence_lookups;
  int fence_lookups = 0;
  int exp_quiet_lookups;
  int quiet_lookups = 0;
  bit count_lookups = 1;

  always @(posedge clk) begin
    if (!env_loaded) begin
      for (int i = 0; i < TAG_N; i++) claimed[i] <= '0;
      cl_hit   <= 1'b0;
      cl_match <= 1'b0;
      cl_quiet <= 1'b0;
    end else begin
      cl_hit   <= 1'b0;
      cl_match <= 1'b0;
      cl_quiet <= 1'b0;
      if (cl_valid) begin
        int offset;
        int first;
        int rows;
        logic [2*SLOT_ROWS-1:0] mask;
        logic match;
        logic quiet;
        logic hit;
        offset = `SPK_SLOT_BYTES - cl_bcnt;
        first = offset / ROW_BYTES;
        rows = (cl_len_dw * 4 + ROW_BYTES - 1) / ROW_BYTES;
        mask = ((1 << rows) - 1) << first;
        match = tag_live[cl_tag] && tag_func[cl_tag] == cl_func &&
            tag_pv[cl_tag] == cl_stream_valid && (!cl_stream_valid || tag_ps[cl_tag] == cl_stream);
        quiet = match && if_fence[cl_func];
        hit = match && !quiet && !cl_poisoned && cl_status == 0 && cl_bcnt != 0 &&
            cl_bcnt <= `SPK_SLOT_BYTES && rows > 0 && first + rows <= SLOT_ROWS &&
            (claimed[cl_tag] & mask[SLOT_ROWS-1:0]) == 0;
        if (count_lookups && int'(cl_func) == fence_func) fence_lookups <= fence_lookups + 1;
        if (count_lookups && quiet) quiet_lookups <= quiet_lookups + 1;
        cl_hit   <= hit;
        cl_match <= match;
        cl_quiet <= quiet;
        cl_row  <= ROW_W'(cl_tag * SLOT_ROWS + first);
        cl_rows <= rows[ROW_W-TAG_W:0];
        if (hit) claimed[cl_tag] <= claimed[cl_tag] | mask[SLOT_ROWS-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sinks
  // --------------------------------------------------------------------------
  int ready_pct = 75;

  // The side queues are also held off for long windows so they fill
  int window = 0;

  always @(posedge clk) begin
    window <= (window + 1) % 400;
    rtr_ready <= ($urandom_range(99) < ready_pct);
    cfg_req_ready <= ($urandom_range(99) < ready_pct - 20) && (ready_pct > 100 || window < 300);
    rtr_cpl_tx_ready <= ($urandom_range(
        99
    ) < ready_pct - 10) && (ready_pct > 100 || window < 200 || window >= 300);
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  int tlp_index = 0;
  int cfg_index = 0;
  int cpl_index = 0;
  int err_index = 0;
  int evt_index = 0;
  int credits = 0;
  int credit_data = 0;
  bit open_tlp = 0;
  bit checking = 1;
  tlp_t got;
  logic [31:0] chk;

  function automatic void fail(string what);
    failed++;
    if (failed < 15) $display("ERROR: %s", what);
  endfunction

  always @(posedge clk) begin
    if (rst || link_reset) open_tlp = 0;
    if (checking && !rst && rtr_valid && rtr_ready) begin
      for (int s = 0; s < SEG_N; s++) begin
        if (rtr_sop[s]) begin
          if (open_tlp) fail("sop inside a TLP");
          open_tlp = 1;
          chk = 0;
          got.hdr = rtr_hdr[s*HDR_W+:HDR_W];
          got.disp = rtr_disp[2*s+:2];
          got.dest = rtr_dest[2*s+:2];
          got.func = rtr_func[s*FUNC_W+:FUNC_W];
          got.row = rtr_cpl_row[s*ROW_W+:ROW_W];
          got.report = rtr_report[s];
        end
        if (open_tlp) begin
          for (int k = 0; k < 8; k++) begin
            if (!(rtr_eop[s] && k > rtr_eop_ptr[3*s+:3])) begin
              chk = {chk[30:0], chk[31]} ^ rtr_data[256*s+32*k+:32];
            end
          end
        end
        if (rtr_eop[s]) begin
          tlp_t e;
          if (!open_tlp) fail("eop outside a TLP");
          open_tlp = 0;
          got.bad  = rtr_bad[s];
          got.chk  = chk;
          if (tlp_index >= exp_tlps.size()) begin
            fail("extra TLP");
          end else begin
            e = exp_tlps[tlp_index];
            if (got.hdr != e.hdr || got.disp != e.disp || got.dest != e.dest ||
                got.func != e.func || got.bad != e.bad || got.chk != e.chk ||
                got.report != e.report || (e.row_valid && got.row != e.row)) begin
              fail($sformatf(
                   "TLP %0d kind %0d: disp %0d/%0d dest %0d/%0d func %0d/%0d bad %0d/%0d row %0d/%0d report %0d/%0d chk %0d",
                   tlp_index,
                   e.hdr[3:0],
                   got.disp,
                   e.disp,
                   got.dest,
                   e.dest,
                   got.func,
                   e.func,
                   got.bad,
                   e.bad,
                   got.row,
                   e.row,
                   got.report,
                   e.report,
                   got.chk == e.chk
                   ));
            end else begin
              passed++;
            end
          end
          tlp_index++;
        end
      end
    end

    if (checking && !rst && cfg_req_valid && cfg_req_ready) begin
      cfg_t c;
      c = {
        cfg_req_write,
        cfg_req_func,
        cfg_req_reg,
        cfg_req_be,
        cfg_req_data,
        cfg_req_reqid,
        cfg_req_tag,
        cfg_req_attr,
        cfg_req_tc,
        cfg_req_wf,
        cfg_req_bus
      };
      if (cfg_index < exp_cfgs.size() && c == exp_cfgs[cfg_index]) passed++;
      else fail($sformatf("cfg request %0d: %h exp %h", cfg_index, c, exp_cfgs[cfg_index]));
      cfg_index++;
    end

    if (checking && !rst && rtr_cpl_tx_valid && rtr_cpl_tx_ready) begin
      if (cpl_index < exp_cpls.size() && {rtr_cpl_tx_func, rtr_cpl_tx_hdr} == exp_cpls[cpl_index] &&
          !rtr_cpl_tx_h4 && rtr_cpl_tx_len_dw == 0) begin
        passed++;
      end else begin
        fail($sformatf(
             "completion %0d: %h %h exp %h",
             cpl_index,
             rtr_cpl_tx_func,
             rtr_cpl_tx_hdr,
             cpl_index < exp_cpls.size() ? exp_cpls[cpl_index] : '0
             ));
      end
      cpl_index++;
    end

    if (checking && !rst && err_evt_valid) begin
      if (err_index < exp_errs.size() && {err_evt_func, err_evt_vfs} == exp_errs[err_index])
        passed++;
      else fail($sformatf("error event %0d: %0d %0d", err_index, err_evt_func, err_evt_vfs));
      err_index++;
    end

    // error events, lanes in segment order within a cycle
    if (checking && !rst) begin
      for (int s = 0; s < SEG_N; s++) begin
        if (rtr_evt_valid[s]) begin
          logic [FUNC_W+131:0] e;
          e = {rtr_evt_func[s*FUNC_W+:FUNC_W], rtr_evt_code[s*4+:4], rtr_evt_hdr[s*128+:128]};
          if (evt_index < exp_evts.size() && e == exp_evts[evt_index]) passed++;
          else
            fail($sformatf(
                 "error event %0d lane %0d: %h exp %h",
                 evt_index,
                 s,
                 e,
                 evt_index < exp_evts.size() ? exp_evts[evt_index] : '0
                 ));
          evt_index++;
        end
      end
    end

    if (!rst && rtr_cfg_credit) credits++;
    if (!rst && rtr_cfg_credit_data) credit_data++;
  end

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  int gap_pct = 20;
  longint cycle = 0;
  longint in_cycle = 0;
  longint out_cycle = 0;
  longint evt_cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (s_rx_valid && s_rx_ready) in_cycle <= cycle;
    if (rtr_valid && rtr_ready && (|rtr_eop)) out_cycle <= cycle;
    if (err_evt_valid) evt_cycle <= cycle;
  end

  task automatic drive(int first, int last, bit allow_gaps);
    for (int i = first; i < last; i++) begin
      while (allow_gaps && $urandom_range(
          99
      ) < gap_pct) begin
        s_rx_valid <= 1'b0;
        @(posedge clk);
      end
      s_rx_valid   <= 1'b1;
      s_rx_data    <= in_beats[i].data;
      s_rx_sop     <= in_beats[i].sop;
      s_rx_eop     <= in_beats[i].eop;
      s_rx_eop_ptr <= in_beats[i].ptr;
      @(posedge clk);
      while (!s_rx_ready) @(posedge clk);
    end
    s_rx_valid <= 1'b0;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while (guard < 50000 && (rtr_valid || rtr_cpl_tx_valid || cfg_req_valid || rxp_valid ||
                             (|rtr_rx_busy))) begin
      @(posedge clk);
      guard++;
    end
    repeat (10) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Receive hold
  // --------------------------------------------------------------------------
  // The random mix toggles holds of single functions. A request of a held
  // function must stay at the first stage, while reads that the
  // configuration space serves are still taken. Holds only delay, so the
  // expected routing and its order are unchanged.
  //
  // In the directed cases a command model raises the hold of case_func in
  // the decision cycle when no request of the function entered the first
  // stage in the cycle before, and keeps it for the next cycle when the
  // function is not busy in the decision cycle. The decision cycle is placed
  // relative to the cycle in which the case's request reaches the first
  // stage, found from the parser's latency. The first case measures that
  // latency, so it must reach the first stage before its decision cycle.
  logic [FUNC_N-1:0] rx_hold = '0;
  bit hold_random = 0;
  int hold_stalls = 0;
  int held_reads = 0;

  int case_func = -1;
  int case_offset = 0;
  int parse_cycles = -1;
  longint case_sent;
  longint case_arrive;
  longint case_taken;
  longint decide_cycle;
  longint cfg_taken;
  longint cpl_taken;
  longint busy_first;
  longint busy_last;
  int busy_cycles;
  int busy_next_cycles;
  int other_busy;
  bit hold_rose;
  bit decided;

  always @(posedge clk) begin
    logic [FUNC_N-1:0] hold_next;
    hold_next = '0;
    if (hold_random) begin
      hold_next = rx_hold;
      if ($urandom_range(99) < 8) hold_next = hold_next ^ (FUNC_N'(1) << $urandom_range(FUNC_N - 1));
    end else if (case_func >= 0) begin
      if (s_rx_valid && s_rx_ready && case_sent < 0) begin
        case_sent = cycle;
        if (parse_cycles >= 0) decide_cycle = case_sent + parse_cycles - case_offset;
      end
      if (rxp_valid && (|rxp_sop) && case_arrive < 0) begin
        case_arrive = cycle;
        if (parse_cycles < 0) begin
          parse_cycles = int'(case_arrive - case_sent);
          decide_cycle = case_arrive - case_offset;
        end
      end
      if (decide_cycle >= 0 && cycle == decide_cycle - 1) begin
        hold_next[case_func] = !rtr_rx_busy_next[case_func];
      end
      if (decide_cycle >= 0 && cycle == decide_cycle && rx_hold[case_func]) begin
        hold_rose = 1'b1;
        decided = !rtr_rx_busy[case_func];
        hold_next[case_func] = decided;
      end
    end
    rx_hold <= hold_next;
  end

  always @(posedge clk) begin
    if (!rst && !link_reset && u_router.u_in.s1_take) begin
      for (int s = 0; s < SEG_N; s++) begin
        logic [HDR_W-1:0] hdr;
        logic [15:0] target;
        hdr = rxp_hdr[s*HDR_W+:HDR_W];
        target = hdr[`SPK_HDR_CPLID];
        if (u_router.u_in.busy_valid[s] && rx_hold[u_router.u_in.busy_func[s*FUNC_W+:FUNC_W]])
          fail($sformatf("request of held function %0d taken in segment %0d",
                         u_router.u_in.busy_func[s*FUNC_W+:FUNC_W], s));
        if (u_router.u_in.cfg_go[s] && hdr[`SPK_HDR_KIND] == `SPK_KIND_CFGRD &&
            rx_hold[target[FUNC_W-1:0]])
          held_reads++;
      end
    end
    if (!rst && rxp_valid && u_router.u_in.s1_free && u_router.u_in.req_hold) hold_stalls++;
  end

  // Timing of the directed case in flight
  always @(posedge clk) begin
    if (case_func >= 0 && !rst) begin
      if (rxp_valid && rxp_ready && (|rxp_sop) && case_taken < 0) case_taken = cycle;
      if (rtr_rx_busy[case_func]) begin
        if (busy_first < 0) busy_first = cycle;
        busy_last = cycle;
        busy_cycles++;
      end
      if (rtr_rx_busy_next[case_func]) busy_next_cycles++;
      if ((rtr_rx_busy | rtr_rx_busy_next) & ~(FUNC_N'(1) << case_func)) other_busy++;
      if (cfg_req_valid && cfg_req_ready) cfg_taken = cycle;
      if (rtr_cpl_tx_valid && rtr_cpl_tx_ready) cpl_taken = cycle;
    end
  end

  // One case: the request alone in its beat, with every output ready
  task automatic hold_case(input int number);
    hold_case_t c;
    string what;
    string kind_name;
    string sign;
    longint taken_expected;
    c = hold_cases[number];
    kind_name = c.write ? "CfgWr0" : "CfgRd0";
    if (c.poisoned) kind_name = {"poisoned ", kind_name};
    sign = (c.offset > 0) ? "+" : "";
    what = $sformatf("hold case %0d, %s reaching the first stage at decision %s%0d", number,
                     kind_name, sign, c.offset);
    case_sent = -1;
    case_arrive = -1;
    case_taken = -1;
    decide_cycle = -1;
    cfg_taken = -1;
    cpl_taken = -1;
    busy_first = -1;
    busy_last = -1;
    busy_cycles = 0;
    busy_next_cycles = 0;
    other_busy = 0;
    hold_rose = 0;
    decided = 0;
    case_offset = c.offset;
    case_func = hold_func;
    drive(c.beat, c.beat + 1, 1'b0);
    wait_idle();
    case_func = -1;

    if (case_arrive != case_sent + parse_cycles || decide_cycle - 1 < case_sent ||
        (number == 0 && c.offset >= 0)) begin
      fail($sformatf("%s: reached the first stage %0d cycles after s_rx, planned %0d", what,
                     case_arrive - case_sent, parse_cycles));
      return;
    end
    if (other_busy != 0) fail($sformatf("%s: other functions busy in %0d cycles", what, other_busy));
    else passed++;

    if (c.poisoned) begin
      // The configuration space never sees it. It is answered UR under any
      // state and counts until its completion leaves.
      if (case_taken == case_arrive && busy_cycles > 0 && busy_last == cpl_taken &&
          busy_cycles == busy_last - busy_first + 1)
        passed++;
      else
        fail($sformatf("%s: taken %0d cycles late, busy %0d cycles from %0d to %0d, completion %0d",
                       what, case_taken - case_arrive, busy_cycles, busy_first - case_arrive,
                       busy_last - case_arrive, cpl_taken - case_arrive));
    end else if (!c.write) begin
      // A read is neither held nor counted, so the decision is made as planned
      if (case_taken == case_arrive && busy_cycles == 0 && busy_next_cycles == 0 && hold_rose &&
          decided)
        passed++;
      else
        fail($sformatf(
             "%s: taken %0d cycles late, busy %0d cycles, busy_next %0d cycles, hold %0d, decided %0d",
             what, case_taken - case_arrive, busy_cycles, busy_next_cycles, hold_rose, decided));
    end else begin
      // A write in the first stage in the cycle before keeps the hold down.
      // Otherwise the decision is made, the write is held in the decision
      // cycle and the cycle after, and it counts from the cycle after the
      // first stage takes it until the configuration space takes it.
      taken_expected = (c.offset < 0) ? case_arrive : decide_cycle + 2;
      if (hold_rose == (c.offset >= 0) && (!hold_rose || decided) &&
          case_taken == taken_expected && busy_next_cycles == int'(case_taken - case_arrive + 1) &&
          busy_first == case_taken + 1 && busy_last == cfg_taken &&
          busy_cycles == busy_last - busy_first + 1)
        passed++;
      else
        fail($sformatf(
             "%s: hold %0d, decided %0d, taken at %0d (expected %0d), busy_next %0d cycles, busy from %0d to %0d (%0d cycles), cfg at %0d, cycles after the decision",
             what, hold_rose, decided, case_taken - decide_cycle, taken_expected - decide_cycle,
             busy_next_cycles, busy_first - decide_cycle, busy_last - decide_cycle, busy_cycles,
             cfg_taken - decide_cycle));
    end
  endtask

  int mwr_latency;
  int fence_latency;

  initial begin
    s_rx_valid = 1'b0;
    s_rx_data = '0;
    s_rx_sop = '0;
    s_rx_eop = '0;
    s_rx_eop_ptr = '0;
    load();
    repeat (4) @(posedge clk);
    env_loaded = 1;
    @(posedge clk);
    rst <= 1'b0;

    // Random mix with gaps, backpressure on every output and random holds
    hold_random = 1;
    drive(0, probe_beat, 1'b1);
    hold_random = 0;
    wait_idle();
    if (hold_stalls == 0) fail("no request met a receive hold");
    else passed++;
    if (held_reads == 0) fail("no configuration read passed a receive hold");
    else passed++;
    if (rtr_rx_busy != 0) fail("busy while idle");
    count_lookups = 0;
    if (fence_lookups != exp_fence_lookups)
      fail($sformatf("%0d of %0d lookups of fenced function %0d", fence_lookups,
                     exp_fence_lookups, fence_func));
    else passed++;
    if (quiet_lookups != exp_quiet_lookups)
      fail($sformatf("%0d of %0d matching lookups of fenced functions", quiet_lookups,
                     exp_quiet_lookups));
    else passed++;

    if (credits != hold_cfg - 1 || credit_data != hold_writes - 1)
      fail($sformatf("credits %0d/%0d data %0d/%0d", credits, hold_cfg - 1, credit_data,
                     hold_writes - 1));

    // A link reset, then a full reset, under traffic. Outputs are not
    // compared here, but every output must go quiet and stay so.
    checking = 0;
    for (int which = 0; which < 2; which++) begin
      fork
        drive(0, 40, 1'b1);
      join_none
      repeat (30) @(posedge clk);
      if (which == 0) link_reset <= 1'b1;
      else rst <= 1'b1;
      @(posedge clk);
      repeat (3) begin
        @(posedge clk);
        if (s_rx_ready || rtr_valid || cfg_req_valid || rtr_cpl_tx_valid || err_evt_valid ||
            (|rtr_evt_valid) ||
            cl_valid || rtr_cfg_credit || (|rtr_rx_busy))
          fail("output active in reset");
        else passed++;
      end
      disable fork;
      s_rx_valid <= 1'b0;
      link_reset <= 1'b0;
      rst <= 1'b0;
      if (which == 0) repeat (10) @(posedge clk);
    end

    // Latency probes with every output ready, the first one in the cycle
    // after the reset ends
    checking = 1;
    tlp_index = hold_tlp - 1;
    cfg_index = hold_cfg - 1;
    err_index = hold_err - 1;
    cpl_index = hold_cpl;
    evt_index = hold_evt;
    credits = hold_cfg - 1;
    credit_data = hold_writes - 1;
    ready_pct = 120;
    drive(probe_beat, probe_beat + 1, 1'b0);
    repeat (20) @(posedge clk);
    mwr_latency = int'(out_cycle - in_cycle);
    drive(probe_beat + 1, probe_beat + 2, 1'b0);
    repeat (20) @(posedge clk);
    fence_latency = int'(evt_cycle - in_cycle);
    $display("LATENCY: last beat at s_rx to last beat at rtr %0d cycles", mwr_latency);
    $display("LATENCY: configuration write last beat to err_evt_valid %0d cycles", fence_latency);
    wait_idle();

    // Configuration requests of one function around the decision cycle of a
    // command that waits for it
    if (hold_cases.size() == 0) fail("no hold cases");
    for (int i = 0; i < hold_cases.size(); i++) hold_case(i);

    if (tlp_index != exp_tlps.size())
      fail($sformatf("%0d of %0d TLPs", tlp_index, exp_tlps.size()));
    if (cfg_index != exp_cfgs.size()) fail($sformatf("%0d of %0d cfg", cfg_index, exp_cfgs.size()));
    if (cpl_index != exp_cpls.size()) fail($sformatf("%0d of %0d cpl", cpl_index, exp_cpls.size()));
    if (evt_index != exp_evts.size())
      fail($sformatf("%0d of %0d error events", evt_index, exp_evts.size()));
    if (err_index != exp_errs.size())
      fail($sformatf("%0d of %0d events", err_index, exp_errs.size()));
    if (credits != exp_credits || credit_data != exp_credit_data)
      fail($sformatf(
           "credits %0d/%0d data %0d/%0d", credits, exp_credits, credit_data, exp_credit_data));
    if (mwr_latency != 4) fail("receive latency");
    if (fence_latency > 3) fail("fence timing");

    $display("RESULT: %s %0d passed, %0d failed", name, passed, failed);
    if (failed != 0) $fatal(1, "%s failed", name);
    $finish;
  end

  initial begin
    #8000000;
    $display("RESULT: %s %0d passed, %0d failed", name, passed, failed + 1);
    $fatal(1, "timeout");
  end

endmodule
