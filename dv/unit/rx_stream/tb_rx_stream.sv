// ============================================================================
// tb_rx_stream.sv : receive stream engine unit testbench
// ============================================================================
`timescale 1ns / 1ps
`include "spk_defs.vh"

module tb_rx_stream;

  // --------------------------------------------------------------------------
  // Build sizes
  // --------------------------------------------------------------------------
  localparam DATA_W = `SPK_DATA_W;
  localparam SEG_N = `SPK_SEG_N;
  localparam FUNC_N = `SPK_FUNC_N;
  localparam FUNC_W = `SPK_FUNC_W;
  localparam STREAM_N = `SPK_STREAM_N;
  localparam STREAM_W = `SPK_STREAM_W;
  localparam KEY_W = STREAM_W + 3;
  localparam KEY_N = 1 << KEY_W;
  localparam TAG_W = `SPK_TAG_W;
  localparam CTR_W = `SPK_CTR_W;
  localparam ROW_W = TAG_W + $clog2(4096 / DATA_W);
  localparam BYTES = DATA_W / 8;
  localparam HW = `SPK_HDR_W;
  localparam PH_ADV = 32;
`ifdef SPK_SMALL
  localparam PD_ADV = 256;
`else
  localparam PD_ADV = 512;
`endif
  localparam NPH_ADV = 16;
  localparam NPD_ADV = 16;

  // GCM model timing: output beat GCM_LAT cycles after input, tag up to
  // GCM_GAP cycles after the message's last output beat
  int GCM_LAT;
  int GCM_GAP;
  string gcm_name;

  // --------------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // --------------------------------------------------------------------------
  reg clk = 1'b0;
  reg rst = 1'b1;
  always #1 clk = ~clk;

  int cycle = 0;
  int passed = 0;
  int failed = 0;
  string case_dir;
  int seed;
  int ready_pct;
  int lat_limit;
  string test_name;
  int gcm_ready_pct;
  int np_block;
  int cover_paths;
  bit np_block_done = 0;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
    end
  endtask

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------
  reg                      link_reset = 0;
  reg                      rtr_valid = 0;
  wire                     rtr_ready;
  reg  [       DATA_W-1:0] rtr_data;
  reg  [        SEG_N-1:0] rtr_sop;
  reg  [        SEG_N-1:0] rtr_eop;
  reg  [        SEG_N-1:0] rtr_bad;
  reg  [      3*SEG_N-1:0] rtr_eop_ptr;
  reg  [     SEG_N*HW-1:0] rtr_hdr;
  reg  [      SEG_N*2-1:0] rtr_disp;
  reg  [      SEG_N*2-1:0] rtr_dest;
  reg  [ SEG_N*FUNC_W-1:0] rtr_func;
  reg  [  SEG_N*ROW_W-1:0] rtr_cpl_row;
  reg  [        SEG_N-1:0] rtr_report;
  reg                      rtr_cfg_credit = 0;
  reg                      rxp_take = 0;
  reg  [       DATA_W-1:0] rxp_data;
  reg  [        SEG_N-1:0] rxp_sop;
  reg  [        SEG_N-1:0] rxp_eop;
  reg  [     SEG_N*HW-1:0] rxp_hdr;
  reg                      rtr_cfg_credit_data = 0;

  wire                     rx_fc_ph_ret;
  wire [              4:0] rx_fc_pd_ret;
  wire                     rx_fc_nph_ret;
  wire [              4:0] rx_fc_npd_ret;

  reg  [     STREAM_N-1:0] stream_active = 0;
  reg  [     STREAM_N-1:0] stream_failed = 0;
  reg  [        KEY_N-1:0] rx_key_valid = 0;
  reg                      rx_ctr_set_valid = 0;
  reg                      load_valid = 0;
  reg  [        KEY_W-1:0] load_key = 0;
  reg  [        CTR_W-1:0] load_value = 0;
  reg  [        KEY_W-1:0] rx_ctr_set_key = 0;
  reg  [        CTR_W-1:0] rx_ctr_set_value = 0;
  wire                     rx_sfail_valid;
  wire [     STREAM_W-1:0] rx_sfail_stream;
  wire [ `SPK_SFAIL_W-1:0] rx_sfail_cause;
  wire [             31:0] rx_discard_count;
  wire [       FUNC_N-1:0] rxs_rx_busy;
  wire                     rxs_evt_valid;
  wire [       FUNC_W-1:0] rxs_evt_func;
  wire [              3:0] rxs_evt_code;
  wire [            127:0] rxs_evt_hdr;

  wire                     gcm_msg_valid;
  reg                      gcm_msg_ready = 0;
  wire [        KEY_W-1:0] gcm_msg_key;
  wire [             95:0] gcm_msg_iv;
  wire [              5:0] gcm_msg_aad_bytes;
  wire [             12:0] gcm_msg_text_bytes;
  wire                     gcm_msg_decrypt;
  wire                     gcm_msg_late_discard;
  wire                     gcm_msg_discard;
  wire                     gcm_beat_valid;
  reg                      gcm_beat_ready = 0;
  wire [       DATA_W-1:0] gcm_beat_data;
  wire [        BYTES-1:0] gcm_beat_aad_mask;
  wire [        BYTES-1:0] gcm_beat_text_mask;
  wire                     gcm_beat_sop;
  wire [$clog2(BYTES)-1:0] gcm_beat_sop_byte;
  wire                     gcm_disc_valid;
  wire                     gcm_disc;
  reg                      gcm_out_beat_valid = 0;
  reg  [       DATA_W-1:0] gcm_out_beat_data;
  reg  [        BYTES-1:0] gcm_out_beat_aad_mask;
  reg  [        BYTES-1:0] gcm_out_beat_text_mask;
  reg                      gcm_out_beat_sop;
  reg  [$clog2(BYTES)-1:0] gcm_out_beat_sop_byte;
  reg                      gcm_tag_valid = 0;
  reg  [            127:0] gcm_tag;

  wire                     mq_p_valid;
  reg                      mq_p_ready = 0;
  wire [       FUNC_W-1:0] mq_p_func;
  wire [             31:0] mq_p_addr;
  wire [             10:0] mq_p_len_dw;
  wire [              3:0] mq_p_fbe;
  wire [              3:0] mq_p_lbe;
  wire [            127:0] mq_p_hdr;
  wire [       DATA_W-1:0] mq_p_data;
  wire                     mq_p_data_valid;
  reg                      mq_p_data_ready = 0;
  wire                     mq_p_data_last;
  wire                     mq_np_valid;
  reg                      mq_np_ready = 0;
  wire [       FUNC_W-1:0] mq_np_func;
  wire [             31:0] mq_np_addr;
  wire [             10:0] mq_np_len_dw;
  wire [              3:0] mq_np_fbe;
  wire [              3:0] mq_np_lbe;
  wire [             15:0] mq_np_reqid;
  wire [              7:0] mq_np_tag;
  wire [              2:0] mq_np_attr;
  wire [              2:0] mq_np_tc;
  wire [             15:0] mq_np_seq;
  wire [            127:0] mq_np_hdr;
  wire                     cb_wr_valid;
  wire [        ROW_W-1:0] cb_wr_row;
  wire [       DATA_W-1:0] cb_wr_data;
  wire                     cb_wr2_valid;
  wire [        ROW_W-1:0] cb_wr2_row;
  wire [       DATA_W-1:0] cb_wr2_data;
  wire                     cv_valid;
  wire [        TAG_W-1:0] cv_tag;
  wire                     cv_ok;
  wire                     cv_fail;
  wire [             15:0] cv_pseq;
  wire                     cv_relaxed;

  // --------------------------------------------------------------------------
  // GCM seen by the engine: the model, or the real datapath
  // --------------------------------------------------------------------------
  wire                     dut_msg_ready;
  wire                     dut_beat_ready;
  wire                     dut_out_valid;
  wire [       DATA_W-1:0] dut_out_data;
  wire [        BYTES-1:0] dut_out_aad;
  wire [        BYTES-1:0] dut_out_text;
  wire                     dut_out_sop;
  wire [$clog2(BYTES)-1:0] dut_out_sop_byte;
  wire                     dut_tag_valid;
  wire [            127:0] dut_tag;

`ifdef RX_REAL_GCM
  wire  [        14:0] ks_rk_rd_en;
  wire  [15*KEY_W-1:0] ks_rk_rd_key;
  reg   [  15*128-1:0] ks_rk_rd_data;
  wire                 ks_h_rd_en;
  wire  [   KEY_W-1:0] ks_h_rd_key;
  reg   [   8*128-1:0] ks_h_rd_data;
  logic [       127:0] round_keys    [KEY_N][15];
  logic [       127:0] powers        [KEY_N][ 8];

  spk_gcm #(
      .DATA_W(DATA_W),
      .KEY_W (KEY_W)
  ) u_gcm (
      .clk               (clk),
      .rst               (rst || link_reset),
      .s_msg_valid       (gcm_msg_valid),
      .s_msg_ready       (dut_msg_ready),
      .s_msg_key         (gcm_msg_key),
      .s_msg_iv          (gcm_msg_iv),
      .s_msg_aad_bytes   (gcm_msg_aad_bytes),
      .s_msg_text_bytes  (gcm_msg_text_bytes),
      .s_msg_decrypt     (gcm_msg_decrypt),
      .s_msg_late_discard(gcm_msg_late_discard),
      .s_msg_discard     (gcm_msg_discard),
      .s_beat_valid      (gcm_beat_valid),
      .s_beat_ready      (dut_beat_ready),
      .s_beat_data       (gcm_beat_data),
      .s_beat_aad_mask   (gcm_beat_aad_mask),
      .s_beat_text_mask  (gcm_beat_text_mask),
      .s_beat_sop        (gcm_beat_sop),
      .s_beat_sop_byte   (gcm_beat_sop_byte),
      .s_disc_valid      (gcm_disc_valid),
      .s_disc            (gcm_disc),
      .m_beat_valid      (dut_out_valid),
      .m_beat_data       (dut_out_data),
      .m_beat_aad_mask   (dut_out_aad),
      .m_beat_text_mask  (dut_out_text),
      .m_beat_sop        (dut_out_sop),
      .m_beat_sop_byte   (dut_out_sop_byte),
      .m_tag_valid       (dut_tag_valid),
      .m_tag             (dut_tag),
      .ks_rk_rd_en       (ks_rk_rd_en),
      .ks_rk_rd_key      (ks_rk_rd_key),
      .ks_rk_rd_data     (ks_rk_rd_data),
      .ks_h_rd_en        (ks_h_rd_en),
      .ks_h_rd_key       (ks_h_rd_key),
      .ks_h_rd_data      (ks_h_rd_data),
      .ks_gap_req        (1'b0),
      .ks_gap_grant      ()
  );

  // key store: round keys and H powers one cycle after the read
  always @(posedge clk) begin
    for (int k = 0; k < 15; k++) begin
      ks_rk_rd_data[128*k+:128] <= round_keys[ks_rk_rd_key[KEY_W*k+:KEY_W]][k];
    end
    for (int k = 0; k < 8; k++) ks_h_rd_data[128*k+:128] <= powers[ks_h_rd_key][k];
  end

  // The errors case names a stream beyond the build, whose key index is past
  // the key store. Its line is read and dropped, because a write at that
  // index would land on key 0.
  task automatic load_keys();
    int fd, n, index;
    logic [127:0] round_key[15];
    logic [127:0] power[8];
    fd = $fopen({case_dir, "/keys.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/keys.txt", case_dir);
    while ($fscanf(
        fd, "%d", index
    ) == 1) begin
      for (int k = 0; k < 15; k++) n = $fscanf(fd, "%h", round_key[k]);
      for (int k = 0; k < 8; k++) n = $fscanf(fd, "%h", power[k]);
      if (index < KEY_N) begin
        round_keys[index] = round_key;
        powers[index] = power;
      end
    end
    $fclose(fd);
  endtask
`else
  assign dut_msg_ready    = gcm_msg_ready;
  assign dut_beat_ready   = gcm_beat_ready;
  assign dut_out_valid    = gcm_out_beat_valid;
  assign dut_out_data     = gcm_out_beat_data;
  assign dut_out_aad      = gcm_out_beat_aad_mask;
  assign dut_out_text     = gcm_out_beat_text_mask;
  assign dut_out_sop      = gcm_out_beat_sop;
  assign dut_out_sop_byte = gcm_out_beat_sop_byte;
  assign dut_tag_valid    = gcm_tag_valid;
  assign dut_tag          = gcm_tag;

  task automatic load_keys();
  endtask
`endif

  spk_rx_stream dut (
      .clk                   (clk),
      .rst                   (rst),
      .link_reset            (link_reset),
      .rtr_valid             (rtr_valid),
      .rtr_ready             (rtr_ready),
      .rtr_data              (rtr_data),
      .rtr_sop               (rtr_sop),
      .rtr_eop               (rtr_eop),
      .rtr_eop_ptr           (rtr_eop_ptr),
      .rtr_hdr               (rtr_hdr),
      .rtr_bad               (rtr_bad),
      .rtr_disp              (rtr_disp),
      .rtr_dest              (rtr_dest),
      .rtr_func              (rtr_func),
      .rtr_cpl_row           (rtr_cpl_row),
      .rtr_report            (rtr_report),
      .rtr_cfg_credit        (rtr_cfg_credit),
      .rtr_cfg_credit_data   (rtr_cfg_credit_data),
      .rxp_take              (rxp_take),
      .rxp_data              (rxp_data),
      .rxp_sop               (rxp_sop),
      .rxp_eop               (rxp_eop),
      .rxp_hdr               (rxp_hdr),
      .rx_fc_ph_ret          (rx_fc_ph_ret),
      .rx_fc_pd_ret          (rx_fc_pd_ret),
      .rx_fc_nph_ret         (rx_fc_nph_ret),
      .rx_fc_npd_ret         (rx_fc_npd_ret),
      .stream_active         (stream_active),
      .stream_failed         (stream_failed),
      .rx_key_valid          (rx_key_valid),
      .rx_ctr_set_valid      (rx_ctr_set_valid || load_valid),
      .rx_ctr_set_key        (load_valid ? load_key : rx_ctr_set_key),
      .rx_ctr_set_value      (load_valid ? load_value : rx_ctr_set_value),
      .rx_sfail_valid        (rx_sfail_valid),
      .rx_sfail_stream       (rx_sfail_stream),
      .rx_sfail_cause        (rx_sfail_cause),
      .rx_discard_count      (rx_discard_count),
      .rxs_rx_busy           (rxs_rx_busy),
      .rxs_evt_valid         (rxs_evt_valid),
      .rxs_evt_func          (rxs_evt_func),
      .rxs_evt_code          (rxs_evt_code),
      .rxs_evt_hdr           (rxs_evt_hdr),
      .gcm_msg_valid         (gcm_msg_valid),
      .gcm_msg_ready         (dut_msg_ready),
      .gcm_msg_key           (gcm_msg_key),
      .gcm_msg_iv            (gcm_msg_iv),
      .gcm_msg_aad_bytes     (gcm_msg_aad_bytes),
      .gcm_msg_text_bytes    (gcm_msg_text_bytes),
      .gcm_msg_decrypt       (gcm_msg_decrypt),
      .gcm_msg_late_discard  (gcm_msg_late_discard),
      .gcm_msg_discard       (gcm_msg_discard),
      .gcm_beat_valid        (gcm_beat_valid),
      .gcm_beat_ready        (dut_beat_ready),
      .gcm_beat_data         (gcm_beat_data),
      .gcm_beat_aad_mask     (gcm_beat_aad_mask),
      .gcm_beat_text_mask    (gcm_beat_text_mask),
      .gcm_beat_sop          (gcm_beat_sop),
      .gcm_beat_sop_byte     (gcm_beat_sop_byte),
      .gcm_disc_valid        (gcm_disc_valid),
      .gcm_disc              (gcm_disc),
      .gcm_out_beat_valid    (dut_out_valid),
      .gcm_out_beat_data     (dut_out_data),
      .gcm_out_beat_aad_mask (dut_out_aad),
      .gcm_out_beat_text_mask(dut_out_text),
      .gcm_out_beat_sop      (dut_out_sop),
      .gcm_out_beat_sop_byte (dut_out_sop_byte),
      .gcm_tag_valid         (dut_tag_valid),
      .gcm_tag               (dut_tag),
      .mq_p_valid            (mq_p_valid),
      .mq_p_ready            (mq_p_ready),
      .mq_p_func             (mq_p_func),
      .mq_p_addr             (mq_p_addr),
      .mq_p_len_dw           (mq_p_len_dw),
      .mq_p_fbe              (mq_p_fbe),
      .mq_p_lbe              (mq_p_lbe),
      .mq_p_hdr              (mq_p_hdr),
      .mq_p_data             (mq_p_data),
      .mq_p_data_valid       (mq_p_data_valid),
      .mq_p_data_ready       (mq_p_data_ready),
      .mq_p_data_last        (mq_p_data_last),
      .mq_np_valid           (mq_np_valid),
      .mq_np_ready           (mq_np_ready),
      .mq_np_func            (mq_np_func),
      .mq_np_addr            (mq_np_addr),
      .mq_np_len_dw          (mq_np_len_dw),
      .mq_np_fbe             (mq_np_fbe),
      .mq_np_lbe             (mq_np_lbe),
      .mq_np_reqid           (mq_np_reqid),
      .mq_np_tag             (mq_np_tag),
      .mq_np_attr            (mq_np_attr),
      .mq_np_tc              (mq_np_tc),
      .mq_np_seq             (mq_np_seq),
      .mq_np_hdr             (mq_np_hdr),
      .cb_wr_valid           (cb_wr_valid),
      .cb_wr_row             (cb_wr_row),
      .cb_wr_data            (cb_wr_data),
      .cb_wr2_valid          (cb_wr2_valid),
      .cb_wr2_row            (cb_wr2_row),
      .cb_wr2_data           (cb_wr2_data),
      .cv_valid              (cv_valid),
      .cv_tag                (cv_tag),
      .cv_ok                 (cv_ok),
      .cv_fail               (cv_fail),
      .cv_pseq               (cv_pseq),
      .cv_relaxed            (cv_relaxed)
  );

  // --------------------------------------------------------------------------
  // Test case files
  // --------------------------------------------------------------------------
  typedef struct {
    int gap;
    logic [SEG_N-1:0] sop;
    logic [SEG_N-1:0] eop;
    logic [3*SEG_N-1:0] ptr;
    logic [SEG_N-1:0] bad;
    logic [2*SEG_N-1:0] disp;
    logic [2*SEG_N-1:0] dest;
    logic [SEG_N*FUNC_W-1:0] func;
    logic [SEG_N*ROW_W-1:0] row;
    logic [SEG_N-1:0] report;
    int cr[4];
    int lat_p;
    int lat_c;
    int lat_n;
    logic [DATA_W-1:0] data;
    logic [SEG_N*HW-1:0] hdr;
  } beat_t;

  typedef struct {
    logic [KEY_W-1:0] key;
    logic [95:0] iv;
    bit disc;
    int aad_len;
    logic [255:0] aad;
    int text_len;
    logic [4095:0] ct;
    logic [4095:0] ks;
    logic [127:0] tag;
    bit check;
  } msg_t;

  typedef struct {
    logic [FUNC_W-1:0] func;
    logic [31:0] addr;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    logic [4095:0] payload;
    logic [127:0] hdr;
  } exp_p_t;

  typedef struct {
    logic [FUNC_W-1:0] func;
    logic [31:0] addr;
    int len;
    logic [3:0] fbe;
    logic [3:0] lbe;
    logic [15:0] reqid;
    logic [7:0] tag;
    logic [2:0] attr;
    logic [2:0] tc;
    logic [15:0] seq;
    logic [127:0] hdr;
  } exp_np_t;

  typedef struct {
    logic [TAG_W-1:0] tag;
    bit ok;
    logic [15:0] seq;
    bit relaxed;
    int row;
    int lane;
    int len;
    logic [4095:0] payload;
  } exp_cv_t;

  beat_t beats[$];
  msg_t msgs[$];
  exp_p_t exp_p[$];
  exp_np_t exp_np[$];
  exp_cv_t exp_cv[$];
  int exp_sf_stream[$];
  logic [FUNC_W+131:0] exp_ev[$];
  int ev_idx = 0;
  int exp_sf_cause[$];
  logic [STREAM_N-1:0] setup_active;
  logic [KEY_N-1:0] setup_valid;
  int exp_discards;
  int exp_credits[4];
  int ctr_keys[$];
  logic [63:0] ctr_values[$];

  task automatic load_case();
    int fd, n, k;
    beat_t b;
    msg_t m;
    exp_p_t p;
    exp_np_t q;
    exp_cv_t c;
    int s, cause, nctr;
    logic [63:0] v;
    int i0, i1, i2, i3, i4, i5, i6, i7, i8, i9;
    logic [63:0] h0, h1, h2, h3, h4, h5, h6, h7, h8, h9;
    logic [4095:0] w0, w1;
    logic [DATA_W-1:0] d0;
    logic [SEG_N*HW-1:0] r0;
    logic [255:0] a0;
    logic [127:0] t0;
    logic [127:0] t1;
    fd = $fopen({case_dir, "/beats.txt"}, "r");
    if (fd == 0) $fatal(1, "missing %s/beats.txt", case_dir);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(
          fd,
          "%d %h %h %h %h %h %h %h %h %d %d %d %d %d %d %d %h %h %h\n",
          i0,
          h1,
          h2,
          h3,
          h8,
          h4,
          h5,
          h6,
          h7,
          i1,
          i2,
          i3,
          i4,
          i5,
          i6,
          i7,
          d0,
          r0,
          h9
      );
      if (n == 19) begin
        b.bad   = h8[SEG_N-1:0];
        b.gap   = i0;
        b.sop   = h1[SEG_N-1:0];
        b.eop   = h2[SEG_N-1:0];
        b.ptr   = h3[3*SEG_N-1:0];
        b.disp  = h4[2*SEG_N-1:0];
        b.dest  = h5[2*SEG_N-1:0];
        b.func  = h6[SEG_N*FUNC_W-1:0];
        b.row   = h7[SEG_N*ROW_W-1:0];
        b.report = h9[SEG_N-1:0];
        b.cr[0] = i1;
        b.cr[1] = i2;
        b.cr[2] = i3;
        b.cr[3] = i4;
        b.lat_p = i5;
        b.lat_c = i6;
        b.lat_n = i7;
        b.data  = d0;
        b.hdr   = r0;
        beats.push_back(b);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/msgs.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %d %d %h %d %h %h %h %d\n", h0, t1, i0, i1, a0, i2, w0, w1, t0, i3);
      if (n == 10) begin
        m.check = i3[0];
        m.key = h0[KEY_W-1:0];
        m.iv = t1[95:0];
        m.disc = i0[0];
        m.aad_len = i1;
        m.aad = a0;
        m.text_len = i2;
        m.ct = w0;
        m.ks = w1;
        m.tag = t0;
        msgs.push_back(m);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/exp_p.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h\n", h0, h1, h2, h3, h4, w0, t0);
      if (n == 7) begin
        p.func = h0[FUNC_W-1:0];
        p.addr = h1[31:0];
        p.len = int'(h2);
        p.fbe = h3[3:0];
        p.lbe = h4[3:0];
        p.payload = w0;
        p.hdr = t0;
        exp_p.push_back(p);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/exp_np.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h\n", h0, h1, h2, h3, h4, h5, h6, h7, h8, h9,
                  t0);
      if (n == 11) begin
        q.func = h0[FUNC_W-1:0];
        q.addr = h1[31:0];
        q.len = int'(h2);
        q.fbe = h3[3:0];
        q.lbe = h4[3:0];
        q.reqid = h5[15:0];
        q.tag = h6[7:0];
        q.attr = h7[2:0];
        q.tc = h8[2:0];
        q.seq = h9[15:0];
        q.hdr = t0;
        exp_np.push_back(q);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/exp_cv.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %d %h %d %h %h %h %h\n", h0, i0, h1, i1, h2, h3, h4, w0);
      if (n == 8) begin
        c.tag = h0[TAG_W-1:0];
        c.ok = i0[0];
        c.seq = h1[15:0];
        c.relaxed = i1[0];
        c.row = int'(h2);
        c.lane = int'(h3);
        c.len = int'(h4);
        c.payload = w0;
        exp_cv.push_back(c);
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/exp_ev.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h %h\n", h0, h1, w0);
      if (n == 3) exp_ev.push_back({h0[FUNC_W-1:0], h1[3:0], w0[127:0]});
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/exp_sf.txt"}, "r");
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%h %h\n", h0, h1);
      if (n == 2) begin
        exp_sf_stream.push_back(int'(h0));
        exp_sf_cause.push_back(int'(h1));
      end
    end
    $fclose(fd);
    fd = $fopen({case_dir, "/setup.txt"}, "r");
    n = $fscanf(fd, "%h %h %d %d %d %d %d\n", h0, w0, i0, i1, i2, i3, i4);
    setup_active = h0[STREAM_N-1:0];
    setup_valid = w0[KEY_N-1:0];
    exp_discards = i0;
    exp_credits[0] = i1;
    exp_credits[1] = i2;
    exp_credits[2] = i3;
    exp_credits[3] = i4;
    n = $fscanf(fd, "%d\n", nctr);
    for (k = 0; k < nctr; k++) begin
      n = $fscanf(fd, "%h %h\n", h0, v);
      ctr_keys.push_back(int'(h0));
      ctr_values.push_back(v);
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Credits
  // --------------------------------------------------------------------------
  int used[4];
  int returned[4];
  int cfg_used[2];
  localparam int ADV[4] = '{PH_ADV, PD_ADV, NPH_ADV, NPD_ADV};

  always @(posedge clk) begin
    if (!rst) begin
      returned[0] <= returned[0] + int'(rx_fc_ph_ret);
      returned[1] <= returned[1] + int'(rx_fc_pd_ret);
      returned[2] <= returned[2] + int'(rx_fc_nph_ret);
      returned[3] <= returned[3] + int'(rx_fc_npd_ret);
    end
  end

  function automatic bit credits_ok(beat_t b);
    for (int i = 0; i < 4; i++) begin
      if (used[i] + b.cr[i] - returned[i] > ADV[i]) return 0;
    end
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Router driver
  // --------------------------------------------------------------------------
  int beat_idx = 0;
  int gap_left = 0;
  bit started = 0;
  bit setup_done = 0;
  int acc_p[int];
  int acc_c[int];
  int acc_n[int];

  // The router model takes a beat from the parser side, shown to the engine
  // on rxp_*, and offers it on rtr_* router_lat cycles later. It holds at
  // most router_lat + 1 beats, so it runs at full rate.
  int router_lat;
  int pipe_idx[$];
  int pipe_at[$];
  bit rtr_shown = 0;

  always @(posedge clk) begin
    rtr_cfg_credit <= 1'b0;
    rxp_take <= 1'b0;
    if (started && setup_done) begin
      if (rtr_valid && rtr_ready) begin
        int b;
        b = pipe_idx.pop_front();
        void'(pipe_at.pop_front());
        if (beats[b].lat_p >= 0) acc_p[beats[b].lat_p] = cycle;
        if (beats[b].lat_c >= 0) acc_c[beats[b].lat_c] = cycle;
        if (beats[b].lat_n >= 0) acc_n[beats[b].lat_n] = cycle;
        rtr_valid <= 1'b0;
        rtr_shown = 0;
      end

      // parser side
      if (beat_idx < beats.size() && pipe_idx.size() <= router_lat) begin
        if (gap_left > 0) begin
          gap_left--;
          // configuration requests take NP credits too
          if (used[2] + 1 - returned[2] <= NPH_ADV && used[3] + 1 - returned[3] <= NPD_ADV &&
              $urandom_range(
                  0, 7
              ) == 0) begin
            rtr_cfg_credit <= 1'b1;
            rtr_cfg_credit_data <= $urandom_range(0, 1);
            used[2]++;
            cfg_used[0]++;
          end
        end else if (credits_ok(beats[beat_idx])) begin
          for (int i = 0; i < 4; i++) used[i] += beats[beat_idx].cr[i];
          rxp_take <= 1'b1;
          rxp_data <= beats[beat_idx].data;
          rxp_sop  <= beats[beat_idx].sop;
          rxp_eop  <= beats[beat_idx].eop;
          rxp_hdr  <= beats[beat_idx].hdr;
          pipe_idx.push_back(beat_idx);
          pipe_at.push_back(cycle + 1);
          beat_idx++;
          if (beat_idx < beats.size()) gap_left = beats[beat_idx].gap;
        end
      end

      // router side
      if (!rtr_shown && pipe_idx.size() > 0 && cycle + 1 >= pipe_at[0] + router_lat) begin
        int b;
        b = pipe_idx[0];
        rtr_valid <= 1'b1;
        rtr_data <= beats[b].data;
        rtr_sop <= beats[b].sop;
        rtr_eop <= beats[b].eop;
        rtr_bad <= beats[b].bad;
        rtr_eop_ptr <= beats[b].ptr;
        rtr_hdr <= beats[b].hdr;
        rtr_disp <= beats[b].disp;
        rtr_dest <= beats[b].dest;
        rtr_func <= beats[b].func;
        rtr_cpl_row <= beats[b].row;
        rtr_report <= beats[b].report;
        rtr_shown = 1;
      end
    end
  end

  // NP data credit of a configuration write is counted as it is sent
  always @(posedge clk) begin
    if (rtr_cfg_credit && rtr_cfg_credit_data) begin
      used[3]++;
      cfg_used[1]++;
    end
  end

  // --------------------------------------------------------------------------
  // GCM model
  // --------------------------------------------------------------------------
  typedef struct {
    logic [KEY_W-1:0] key;
    logic [95:0] iv;
    bit disc;
    int aad_bytes;
    int text_bytes;
  } desc_t;

  typedef struct {
    int due;
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0] aad;
    logic [BYTES-1:0] text;
    bit sop;
    logic [$clog2(BYTES)-1:0] sop_byte;
  } out_t;

  desc_t descs[$];
  out_t outq[$];
  int tag_due[$];
  logic [127:0] tag_val[$];
  int msg_next = 0;
  int cur = -1;
  int aad_got;
  int text_got;
  logic [255:0] aad_buf;
  logic [4095:0] ct_buf;
  desc_t cur_desc;
  int last_tag_due = 0;
  int gcm_errors = 0;

  task automatic finish_msg(int due);
    msg_t m;
    logic [127:0] tag;
    bit ok;
    m = msgs[cur];
    ok = (cur_desc.key == m.key) && (cur_desc.iv == m.iv) && (cur_desc.disc == m.disc) &&
        (cur_desc.aad_bytes == m.aad_len) && (cur_desc.text_bytes == m.text_len);
    for (int i = 0; i < m.aad_len; i++) if (aad_buf[8*i+:8] != m.aad[8*i+:8]) ok = 0;
    for (int i = 0; i < m.text_len; i++) if (ct_buf[8*i+:8] != m.ct[8*i+:8]) ok = 0;
    if (!m.check) ok = 1;
    check(ok, $sformatf("GCM message %0d inputs", cur));
    if (!ok && gcm_errors < 3) begin
      $display("  key %h/%h iv %h/%h disc %0d/%0d aad %0d/%0d text %0d/%0d", cur_desc.key, m.key,
               cur_desc.iv, m.iv, cur_desc.disc, m.disc, cur_desc.aad_bytes, m.aad_len,
               cur_desc.text_bytes, m.text_len);
      $display("  aad %h\n  exp %h", aad_buf, m.aad);
    end
    if (!ok) gcm_errors++;
    tag = ok ? m.tag : ~m.tag;
    due = due + $urandom_range(0, GCM_GAP);
    if (due <= last_tag_due) due = last_tag_due + 1;
    last_tag_due = due;
    tag_due.push_back(due);
    tag_val.push_back(tag);
    cur = -1;
  endtask

  always @(posedge clk) begin
    out_t o;
    if (rst || link_reset) begin
      outq.delete();
      descs.delete();
      tag_due.delete();
      tag_val.delete();
      cur = -1;
      gcm_msg_ready <= 1'b0;
      gcm_beat_ready <= 1'b0;
      gcm_out_beat_valid <= 1'b0;
      gcm_tag_valid <= 1'b0;
    end else begin
      if (gcm_msg_valid && dut_msg_ready) begin
        descs.push_back('{gcm_msg_key, gcm_msg_iv, gcm_msg_discard, int'(gcm_msg_aad_bytes),
                        int'(gcm_msg_text_bytes)});
        check(gcm_msg_decrypt && !gcm_msg_late_discard, "message direction and discard mode");
      end
      if (gcm_beat_valid && dut_beat_ready) begin
        o.due = cycle + GCM_LAT;
        o.data = gcm_beat_data;
        o.aad = gcm_beat_aad_mask;
        o.text = gcm_beat_text_mask;
        o.sop = gcm_beat_sop;
        o.sop_byte = gcm_beat_sop_byte;
        for (int b = 0; b < BYTES; b++) begin
          if (gcm_beat_sop && b == int'(gcm_beat_sop_byte)) begin
            if (cur >= 0) begin
              check(0, "message started before the previous one ended");
              cur = -1;
            end
            if (descs.size() == 0) begin
              check(0, "beat starts a message with no descriptor");
            end else begin
              cur_desc = descs.pop_front();
              cur = msg_next;
              msg_next++;
              aad_got  = 0;
              text_got = 0;
              aad_buf  = '0;
              ct_buf   = '0;
            end
          end
          if (gcm_beat_aad_mask[b] || gcm_beat_text_mask[b]) begin
            if (cur < 0) begin
              check(0, "masked byte outside a message");
            end else if (gcm_beat_aad_mask[b]) begin
              if (text_got != 0) check(0, "AAD byte after text");
              aad_buf[8*aad_got+:8] = gcm_beat_data[8*b+:8];
              aad_got++;
            end else begin
              ct_buf[8*text_got+:8] = gcm_beat_data[8*b+:8];
              o.data[8*b+:8] = gcm_beat_data[8*b+:8] ^ msgs[cur].ks[8*text_got+:8];
              text_got++;
            end
          end
          if (cur >= 0 && aad_got == cur_desc.aad_bytes && text_got == cur_desc.text_bytes) begin
            finish_msg(cycle + GCM_LAT);
          end
        end
        outq.push_back(o);
      end
      gcm_out_beat_valid <= 1'b0;
      if (outq.size() > 0 && outq[0].due == cycle + 1) begin
        o = outq.pop_front();
        gcm_out_beat_valid <= 1'b1;
        gcm_out_beat_data <= o.data;
        gcm_out_beat_aad_mask <= o.aad;
        gcm_out_beat_text_mask <= o.text;
        gcm_out_beat_sop <= o.sop;
        gcm_out_beat_sop_byte <= o.sop_byte;
      end
      gcm_tag_valid <= 1'b0;
      if (tag_due.size() > 0 && tag_due[0] == cycle + 1) begin
        void'(tag_due.pop_front());
        gcm_tag_valid <= 1'b1;
        gcm_tag <= tag_val.pop_front();
      end
      gcm_msg_ready  <= $urandom_range(0, 99) < gcm_ready_pct;
      gcm_beat_ready <= $urandom_range(0, 99) < gcm_ready_pct;
    end
  end

  // --------------------------------------------------------------------------
  // Consumers and checks
  // --------------------------------------------------------------------------
  int p_hdr_idx = 0;
  int p_data_idx = 0;
  int p_beat = 0;
  int np_idx = 0;
  int cv_idx = 0;
  int sf_idx = 0;
  int lat_max_p = 0;
  int lat_max_n = 0;
  int lat_max_c = 0;
  int lat_count = 0;
  bit seen_p[int];
  bit seen_n[int];
  logic [DATA_W-1:0] cb_mem[int];
  int fail_due[$];
  int fail_stream[$];

  function automatic logic [DATA_W-1:0] expect_beat(exp_p_t p, int k);
    logic [DATA_W-1:0] v;
    for (int i = 0; i < BYTES; i++) begin
      v[8*i+:8] = (k * BYTES + i < 4 * p.len) ? p.payload[8*(k*BYTES+i)+:8] : 8'h00;
    end
    return v;
  endfunction

  function automatic logic [DATA_W-1:0] beat_mask(int len, int k);
    logic [DATA_W-1:0] v;
    for (int i = 0; i < BYTES; i++) v[8*i+:8] = (k * BYTES + i < 4 * len) ? 8'hFF : 8'h00;
    return v;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      mq_p_ready <= 1'b0;
      mq_p_data_ready <= 1'b0;
      mq_np_ready <= 1'b0;
    end else begin
      // latency: first cycle an entry is visible, plus the MMIO address register
      if (mq_p_valid && !seen_p.exists(p_hdr_idx)) begin
        seen_p[p_hdr_idx] = 1;
        if (acc_p.exists(p_hdr_idx)) begin
          int lat;
          lat = cycle + 1 - acc_p[p_hdr_idx];
          if (lat > lat_max_p) lat_max_p = lat;
          lat_count++;
          if (lat_limit > 0) check(lat <= lat_limit, $sformatf("posted release latency %0d", lat));
        end
      end
      if (mq_np_valid && !seen_n.exists(np_idx)) begin
        seen_n[np_idx] = 1;
        if (acc_n.exists(np_idx)) begin
          int lat;
          lat = cycle + 1 - acc_n[np_idx];
          if (lat > lat_max_n) lat_max_n = lat;
          lat_count++;
          if (lat_limit > 0) check(lat <= lat_limit, $sformatf("read release latency %0d", lat));
        end
      end

      if (mq_p_valid && mq_p_ready) begin
        if (p_hdr_idx >= exp_p.size()) begin
          check(0, "unexpected posted request");
        end else begin
          exp_p_t p;
          p = exp_p[p_hdr_idx];
          check(
              mq_p_func == p.func && mq_p_addr == p.addr && int'(mq_p_len_dw) == p.len &&
                mq_p_fbe == p.fbe && mq_p_lbe == p.lbe && mq_p_hdr == p.hdr,
              $sformatf(
              "posted header %0d: got %h %h %0d %h exp %h %h %0d %h",
              p_hdr_idx,
              mq_p_func,
              mq_p_addr,
              mq_p_len_dw,
              mq_p_hdr,
              p.func,
              p.addr,
              p.len,
              p.hdr
              ));
        end
        p_hdr_idx++;
      end
      if (mq_p_data_valid && mq_p_data_ready) begin
        if (p_data_idx >= exp_p.size()) begin
          check(0, "unexpected posted data");
        end else begin
          exp_p_t p;
          int beats_n;
          logic [DATA_W-1:0] m;
          p = exp_p[p_data_idx];
          beats_n = (4 * p.len + BYTES - 1) / BYTES;
          m = beat_mask(p.len, p_beat);
          check((mq_p_data & m) == expect_beat(p, p_beat), $sformatf(
                "posted data %0d beat %0d", p_data_idx, p_beat));
          check(mq_p_data_last == (p_beat == beats_n - 1), $sformatf(
                "posted last %0d beat %0d", p_data_idx, p_beat));
          if (mq_p_data_last) begin
            p_data_idx++;
            p_beat = 0;
          end else begin
            p_beat++;
          end
        end
      end
      if (mq_np_valid && mq_np_ready) begin
        if (np_idx >= exp_np.size()) begin
          check(0, "unexpected read request");
        end else begin
          exp_np_t q;
          q = exp_np[np_idx];
          check(
              mq_np_func == q.func && mq_np_addr == q.addr && int'(mq_np_len_dw) == q.len &&
                mq_np_fbe == q.fbe && mq_np_lbe == q.lbe && mq_np_reqid == q.reqid &&
                mq_np_tag == q.tag && mq_np_attr == q.attr && mq_np_tc == q.tc &&
                mq_np_seq == q.seq && mq_np_hdr == q.hdr,
              $sformatf("read request %0d: header %h exp %h", np_idx, mq_np_hdr, q.hdr));
        end
        np_idx++;
      end
      if (cb_wr_valid) cb_mem[int'(cb_wr_row)] = cb_wr_data;
      if (cb_wr2_valid) cb_mem[int'(cb_wr2_row)] = cb_wr2_data;
      if (cv_valid) begin
        check(cv_ok != cv_fail, "verdict ok and fail exclusive");
        if (cv_idx >= exp_cv.size()) begin
          check(0, "unexpected completion verdict");
        end else begin
          exp_cv_t c;
          c = exp_cv[cv_idx];
          check(cv_tag == c.tag && cv_ok == c.ok && cv_pseq == c.seq && cv_relaxed == c.relaxed,
                $sformatf(
                "verdict %0d: tag %h/%h ok %0d/%0d seq %0d/%0d",
                cv_idx,
                cv_tag,
                c.tag,
                cv_ok,
                c.ok,
                cv_pseq,
                c.seq
                ));
          if (cv_ok && c.ok) begin
            bit good;
            good = 1;
            for (int k = 0; k < c.len; k++) begin
              int pos, row, lane;
              pos  = c.lane + k;
              row  = c.row + pos / (BYTES / 4);
              lane = pos % (BYTES / 4);
              if (!cb_mem.exists(row) || cb_mem[row][32*lane+:32] != c.payload[32*k+:32]) good = 0;
            end
            check(good, $sformatf("completion %0d rows", cv_idx));
          end
          if (acc_c.exists(cv_idx)) begin
            int lat;
            lat = cycle - acc_c[cv_idx];
            if (lat > lat_max_c) lat_max_c = lat;
          end
        end
        cv_idx++;
      end
      if (rxs_evt_valid) begin
        check(ev_idx < exp_ev.size() && {rxs_evt_func, rxs_evt_code, rxs_evt_hdr} == exp_ev[ev_idx],
              $sformatf("error event %0d: %h %h %h", ev_idx, rxs_evt_func, rxs_evt_code,
                        rxs_evt_hdr));
        ev_idx++;
      end
      if (rx_sfail_valid) begin
        if (sf_idx >= exp_sf_stream.size()) begin
          check(0, "unexpected stream failure");
        end else begin
          check(
              int'(rx_sfail_stream) == exp_sf_stream[sf_idx] &&
                int'(rx_sfail_cause) == exp_sf_cause[sf_idx],
              $sformatf("stream failure %0d: %0d cause %0d", sf_idx, rx_sfail_stream, rx_sfail_cause
              ));
        end
        sf_idx++;
        fail_due.push_back(cycle + 2);
        fail_stream.push_back(int'(rx_sfail_stream));
      end
      if (fail_due.size() > 0 && fail_due[0] <= cycle) begin
        int fs;
        void'(fail_due.pop_front());
        fs = fail_stream.pop_front();
        stream_failed <= stream_failed | (STREAM_N'(1) << fs);
      end
      mq_p_ready <= $urandom_range(0, 99) < ready_pct;
      mq_p_data_ready <= $urandom_range(0, 99) < ready_pct;
      // a stalled MMIO read path must not hold back writes or completions
      if (np_block && (p_data_idx < exp_p.size() || cv_idx < exp_cv.size())) begin
        mq_np_ready <= 1'b0;
      end else begin
        if (np_block && !np_block_done) begin
          np_block_done = 1;
          check(np_idx == 0 && exp_np.size() > 0, "writes and completions passed stalled reads");
        end
        mq_np_ready <= $urandom_range(0, 99) < ready_pct;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  always @(posedge clk) cycle <= cycle + 1;

  // paths worth seeing: split beats, two-row flushes, held head rows,
  // verdicts waiting for tags
  int n_split = 0;
  int n_hold = 0;
  int n_two = 0;
  int n_tag_wait = 0;
  int n_pad = 0;
  int n_head = 0;
  int n_pair = 0;
  always @(posedge clk) begin
    if (!rst && dut.pw_valid && dut.pw2_valid) n_pair++;
    if (!rst && dut.u_out.st_b_en) n_head++;
    if (!rst && dut.u_in.beat_fire && dut.u_in.s1_split_reg) n_split++;
    if (!rst && dut.cb_wr_valid && dut.cb_wr2_valid) n_two++;
    if (!rst && dut.u_out.hold_load) n_hold++;
    if (!rst && dut.u_in.beat_fire && dut.u_in.pad_reg) n_pad++;
    if (!rst && !dut.u_out.vq_empty && !dut.u_out.vd_go) n_tag_wait++;
  end

  // Refused beats by the cause that holds stage 1
  int refused_pad = 0;
  int refused_descriptor = 0;
  int refused_gcm = 0;
  int refused_split = 0;
  always @(posedge clk) begin
    if (!rst && started && setup_done && rtr_valid && !rtr_ready) begin
      if (dut.u_in.pad_reg) refused_pad++;
      else if (dut.u_in.beat_go && !dut.gcm_beat_ready) refused_gcm++;
      else if (dut.u_in.s1_valid_reg && !dut.u_in.beat_go) refused_descriptor++;
      else refused_split++;
    end
  end

  // Throughput: cycles in which an offered beat is not taken, and cycles
  // without a beat between the first and the last beat taken
  int rate_check;
  int n_stall = 0;
  int n_taken = 0;
  int first_taken = -1;
  int last_taken = 0;
  always @(posedge clk) begin
    if (!rst && started && setup_done && rtr_valid) begin
      if (!rtr_ready) n_stall++;
      else begin
        n_taken++;
        if (first_taken < 0) first_taken = cycle;
        last_taken = cycle;
      end
    end
  end

  // Key loads during traffic: every load_every cycles a counter start is
  // written for a key of sub-stream 3, which no TLP names, so the results
  // are unchanged while the loads take the counter table's write port.
  int load_every;
  int n_park = 0;
  always @(posedge clk) begin
    load_valid <= 1'b0;
    if (!rst && started && setup_done && load_every > 0 && cycle % load_every == 0) begin
      load_valid <= 1'b1;
      load_key <= KEY_W'({$urandom_range(0, STREAM_N - 1), 3'b110});
      load_value <= CTR_W'({$urandom, $urandom});
    end
    if (!rst && dut.u_in.u_lookup.park_valid_reg) n_park++;
  end

  // Malformed frame ends: beside the next TLP's start in one beat, in the
  // cycle of the TLP's own lookup, and in the TLP's start beat
  int n_bad_beside = 0;
  int n_bad_lookup = 0;
  int n_bad_start = 0;
  always @(posedge clk) begin
    if (!rst && dut.u_in.in_fire && dut.u_in.u_lookup.open_bad) begin
      if (dut.u_in.msg_here) n_bad_beside++;
      if (dut.u_in.lk_fire) n_bad_lookup++;
    end
    if (!rst && dut.u_in.in_fire && dut.u_in.u_lookup.msg_bad) n_bad_start++;
  end

  // No credit return and no ready in any cycle of a reset, the first included
  bit reset_watch = 0;
  always @(posedge clk) begin
    if (reset_watch && (rst || link_reset)) begin
      check(!rx_fc_ph_ret && rx_fc_pd_ret == 5'd0 && !rx_fc_nph_ret && rx_fc_npd_ret == 5'd0 &&
                !rtr_ready,
            $sformatf("returns %0d %0d %0d %0d and ready %0d during a reset", rx_fc_ph_ret,
                      rx_fc_pd_ret, rx_fc_nph_ret, rx_fc_npd_ret, rtr_ready));
    end
  end

  // Link reset, or rst with reset_kind 1, in the middle of traffic: from
  // link_reset_at, at once, or at the next posted (reset_on 1) or
  // non-posted (reset_on 2) buffer pop, so that a credit return is due in
  // the first cycle of the reset. Everything in flight is discarded, nothing
  // is released afterwards, and link_reset keeps the discard counter.
  int link_reset_at;
  int reset_kind;
  int reset_on;
  task automatic link_reset_test();
    int released_after, credits_after, discards_before;
    while (cycle < link_reset_at) @(posedge clk);
    while ((reset_on == 1 && !dut.ph_pop) || (reset_on == 2 && !dut.np_pop)) @(posedge clk);
    started = 0;
    rtr_valid <= 1'b0;
    rxp_take <= 1'b0;
    pipe_idx.delete();
    pipe_at.delete();
    rtr_shown = 0;
    discards_before = reset_kind == 1 ? 0 : int'(rx_discard_count);
    if (reset_kind == 1) rst <= 1'b1;
    else link_reset <= 1'b1;
    repeat (3) @(posedge clk);
    rst <= 1'b0;
    link_reset <= 1'b0;
    @(posedge clk);
    released_after = 0;
    credits_after  = 0;
    check(rxs_rx_busy == '0, "no request held after the link reset");
    repeat (200) begin
      @(posedge clk);
      if (mq_p_valid || mq_p_data_valid || mq_np_valid || cv_valid || cb_wr_valid ||
          rx_sfail_valid || rxs_evt_valid) begin
        released_after++;
      end
      if (rx_fc_ph_ret || rx_fc_pd_ret != 0 || rx_fc_nph_ret || rx_fc_npd_ret != 0) credits_after++;
    end
    check(released_after == 0, $sformatf("%0d releases after the link reset", released_after));
    check(credits_after == 0, "no credit returned for discarded TLPs");
    check(int'(rx_discard_count) == discards_before, "discard count kept");
    check(p_hdr_idx > 0 && p_hdr_idx < exp_p.size(), "link reset came in the middle of traffic");
    check(rtr_ready, "ready again after the link reset");
  endtask

  initial begin
    int timeout;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "no +case");
    if (!$value$plusargs("ready=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("lat_limit=%d", lat_limit)) lat_limit = 0;
    if (!$value$plusargs("name=%s", test_name)) test_name = "rx_stream";
    if (!$value$plusargs("gcm_ready=%d", gcm_ready_pct)) gcm_ready_pct = 92;
    if (!$value$plusargs("np_block=%d", np_block)) np_block = 0;
    if (!$value$plusargs("cover=%d", cover_paths)) cover_paths = 0;
    if (!$value$plusargs("gcm_lat=%d", GCM_LAT)) GCM_LAT = 15;
    if (!$value$plusargs("gcm_gap=%d", GCM_GAP)) GCM_GAP = 2;
    if (!$value$plusargs("link_reset_at=%d", link_reset_at)) link_reset_at = 0;
    if (!$value$plusargs("reset_kind=%d", reset_kind)) reset_kind = 0;
    if (!$value$plusargs("reset_on=%d", reset_on)) reset_on = 0;
    if (!$value$plusargs("load_every=%d", load_every)) load_every = 0;
    if (!$value$plusargs("router_lat=%d", router_lat)) router_lat = 2;
    if (!$value$plusargs("rate_check=%d", rate_check)) rate_check = 0;
`ifdef RX_REAL_GCM
    gcm_name = "real GCM";
`else
    gcm_name = $sformatf("GCM model %0d+%0d", GCM_LAT, GCM_GAP);
`endif
    load_case();
    load_keys();
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    stream_active <= setup_active;
    rx_key_valid <= setup_valid;
    @(posedge clk);
    for (int k = 0; k < ctr_keys.size(); k++) begin
      rx_ctr_set_valid <= 1'b1;
      rx_ctr_set_key   <= ctr_keys[k][KEY_W-1:0];
      rx_ctr_set_value <= ctr_values[k][CTR_W-1:0];
      @(posedge clk);
    end
    rx_ctr_set_valid <= 1'b0;
    @(posedge clk);
    setup_done = 1;
    started = 1;
    reset_watch = 1;
    gap_left = beats.size() > 0 ? beats[0].gap : 0;
    timeout = 0;
    if (link_reset_at > 0) begin
      link_reset_test();
      $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
      if (failed != 0) $fatal(1, "rx_stream failed");
      $finish;
    end
    while (!(beat_idx == beats.size() && p_hdr_idx >= exp_p.size() &&
             p_data_idx >= exp_p.size() && np_idx >= exp_np.size() &&
             cv_idx >= exp_cv.size()) && timeout < 400000) begin
      @(posedge clk);
      timeout++;
    end
    check(timeout < 400000, "all releases seen before the timeout");
    repeat (100) @(posedge clk);
    check(p_hdr_idx == exp_p.size() && np_idx == exp_np.size() && cv_idx == exp_cv.size(),
          $sformatf(
          "release counts %0d/%0d %0d/%0d %0d/%0d",
          p_hdr_idx,
          exp_p.size(),
          np_idx,
          exp_np.size(),
          cv_idx,
          exp_cv.size()
          ));
    check(sf_idx == exp_sf_stream.size(), $sformatf(
          "stream failures %0d/%0d", sf_idx, exp_sf_stream.size()));
    check(ev_idx == exp_ev.size(), $sformatf("error events %0d/%0d", ev_idx, exp_ev.size()));
    check(msg_next == msgs.size(), $sformatf("GCM messages %0d/%0d", msg_next, msgs.size()));
    check(int'(rx_discard_count) == exp_discards, $sformatf(
          "discard count %0d/%0d", rx_discard_count, exp_discards));
    check(returned[0] == exp_credits[0] && returned[1] == exp_credits[1], $sformatf(
          "posted credits %0d/%0d %0d/%0d", returned[0], exp_credits[0], returned[1], exp_credits[1]
          ));
    check(
        returned[2] == exp_credits[2] + cfg_used[0] && returned[3] == exp_credits[3] + cfg_used[1],
        $sformatf(
        "non-posted credits %0d/%0d %0d/%0d",
        returned[2],
        exp_credits[2] + cfg_used[0],
        returned[3],
        exp_credits[3] + cfg_used[1]
        ));
    check(rxs_rx_busy == '0, "no request held at the end");
    $display("latency: %0d measured, posted max %0d, read max %0d, verdict max %0d (%s)",
             lat_count, lat_max_p, lat_max_n, lat_max_c, gcm_name);
    $display(
        "paths: %0d split beats, %0d heads beside a tail, %0d held head rows, %0d completion row pairs, %0d posted row pairs, %0d cycles waiting for a tag, %0d pad beats, %0d parked counter writes",
        n_split, n_head, n_hold, n_two, n_pair, n_tag_wait, n_pad, n_park);
    $display("rate: refused beats by cause: pad %0d, descriptor %0d, GCM %0d, split %0d",
             refused_pad, refused_descriptor, refused_gcm, refused_split);
    $display("rate: %0d beats taken in %0d cycles, %0d cycles with a beat refused, %0d idle beats",
             n_taken, last_taken - first_taken + 1, n_stall,
             last_taken - first_taken + 1 - n_taken);
    if (rate_check) check(n_stall == 0, $sformatf("%0d beats refused at full rate", n_stall));
    if (cover_paths == 2) check(n_pad > 0, "pad beats covered");
    if (cover_paths == 3) begin
      $display("paths: malformed ends %0d beside a start, %0d at their own lookup, %0d in %s",
               n_bad_beside, n_bad_lookup, n_bad_start, "the start beat");
      check(n_bad_lookup > 0 && (SEG_N == 1 || (n_bad_beside > 0 && n_bad_start > 0)),
            "malformed frame ends covered");
      if (load_every > 0) check(n_park > 0, "parked counter write covered");
    end
    if (cover_paths == 1) begin
      check(n_two > 0 && n_tag_wait > 0 &&
                (SEG_N == 1 || (n_split > 0 && n_head > 0 && n_hold > 0 && n_pair > 0)),
            "paths covered");
      if (load_every > 0) check(n_park > 0, "parked counter write covered");
    end
    $display("RESULT: %s %0d passed, %0d failed", test_name, passed, failed);
    if (failed != 0) $fatal(1, "rx_stream failed");
    $finish;
  end

endmodule
