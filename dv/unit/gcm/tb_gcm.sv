// ============================================================================
// tb_gcm.sv : spk_gcm against vectors from the cryptography package
// ============================================================================
`include "spk_defs.vh"

module tb_gcm;

  localparam DATA_W = `SPK_DATA_W;
  localparam LANES = `SPK_LANES;
  localparam KEY_W = `SPK_KEY_W(`SPK_STREAM_W);
  localparam BYTES = DATA_W / 8;
  localparam POS_W = $clog2(BYTES);
  localparam KEY_N = 1 << KEY_W;
  localparam LATENCY = 15;
`ifdef GCM_HASH_INPUT
  localparam HASH_INPUT = 1;
`else
  localparam HASH_INPUT = 0;
`endif
  localparam TAG_GAP_LIMIT = ((HASH_INPUT != 0) ? 2 : 4) + ((LANES == 4) ? 0 : 2);
  localparam MAX_BYTES = 4096;

  // --------------------------------------------------------------------------
  // Clock, reset, device under test
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_init = 1'b1;
  logic cut_reg = 1'b0;
  logic rst;
  logic ks_rst;
  assign ks_rst = rst;
  always #5 clk = !clk;

  // The reset at the start, and the one-cycle cuts of the cut phase below
  assign rst = rst_init || cut_reg;

  logic                s_msg_valid;
  logic                s_msg_ready;
  logic [   KEY_W-1:0] s_msg_key;
  logic [        95:0] s_msg_iv;
  logic [         5:0] s_msg_aad_bytes;
  logic [        12:0] s_msg_text_bytes;
  logic                s_msg_decrypt;
  logic                s_msg_late_discard;
  logic                s_msg_discard;
  logic                s_beat_valid;
  logic                s_beat_ready;
  logic [  DATA_W-1:0] s_beat_data;
  logic [   BYTES-1:0] s_beat_aad_mask;
  logic [   BYTES-1:0] s_beat_text_mask;
  logic                s_beat_sop;
  logic [   POS_W-1:0] s_beat_sop_byte;
  logic                s_disc_valid;
  logic                s_disc;
  logic                m_beat_valid;
  logic [  DATA_W-1:0] m_beat_data;
  logic [   BYTES-1:0] m_beat_aad_mask;
  logic [   BYTES-1:0] m_beat_text_mask;
  logic                m_beat_sop;
  logic [   POS_W-1:0] m_beat_sop_byte;
  logic                m_tag_valid;
  logic [       127:0] m_tag;
  logic [       127:0] m_tag_h;
  logic [        14:0] ks_rk_rd_en;
  logic [15*KEY_W-1:0] ks_rk_rd_key;
  logic [  15*128-1:0] ks_rk_rd_data;
  logic                ks_h_rd_en;
  logic [   KEY_W-1:0] ks_h_rd_key;
  logic [   8*128-1:0] ks_h_rd_data;
  logic                ks_gap_req;
  logic                ks_gap_grant;

  spk_gcm #(
      .DATA_W    (DATA_W),
      .LANES     (LANES),
      .KEY_W     (KEY_W),
      .HASH_INPUT(HASH_INPUT)
  ) u_dut (
      .*
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------
  typedef struct {
    string        phase;
    int           key;
    logic [95:0]  iv;
    int           aad_len;
    int           text_len;
    bit           decrypt;
    bit           late;
    bit           discard;
    int           gap;
    int           align;
    byte          aad[];
    byte          text_in[];
    byte          text_out[];
    logic [127:0] tag;
  } message_t;

  message_t messages[$];
  logic [127:0] round_keys[KEY_N][15];
  logic [127:0] powers[KEY_N][8];

  task automatic load_vectors(string path);
    int file;
    string kind;
    logic [8*MAX_BYTES-1:0] wide;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "K") begin
        int index;
        void'($fscanf(file, "%d", index));
        for (int k = 0; k < 15; k++) void'($fscanf(file, "%h", round_keys[index][k]));
        for (int k = 0; k < 8; k++) void'($fscanf(file, "%h", powers[index][k]));
      end else begin
        message_t msg;
        int decrypt, late, discard;
        void'($fscanf(
            file,
            "%s %d %h %d %d %d %d %d %d %d",
            msg.phase,
            msg.key,
            msg.iv,
            msg.aad_len,
            msg.text_len,
            decrypt,
            late,
            discard,
            msg.gap,
            msg.align
        ));
        msg.decrypt = decrypt[0];
        msg.late = late[0];
        msg.discard = discard[0];
        msg.aad = new[msg.aad_len];
        msg.text_in = new[msg.text_len];
        msg.text_out = new[msg.text_len];
        void'($fscanf(file, "%h", wide));
        for (int i = 0; i < msg.aad_len; i++) msg.aad[i] = wide[8*i+:8];
        void'($fscanf(file, "%h", wide));
        for (int i = 0; i < msg.text_len; i++) msg.text_in[i] = wide[8*i+:8];
        void'($fscanf(file, "%h", wide));
        for (int i = 0; i < msg.text_len; i++) msg.text_out[i] = wide[8*i+:8];
        void'($fscanf(file, "%h", msg.tag));
        messages.push_back(msg);
      end
    end
    $fclose(file);
  endtask

  // --------------------------------------------------------------------------
  // Key store model
  // --------------------------------------------------------------------------
  // A write wave after each grant writes SRAM k at g+k and the H bank at g.
  // Any read in those cycles is a protocol error.
  longint cycle = 0;
  longint wave_cycle[$];
  int gap_errors = 0;
  int grants = 0;
  int gap_wait = 0;
  int gap_wait_max = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int k = 0; k < 15; k++) begin
      if (ks_rk_rd_en[k]) begin
        ks_rk_rd_data[128*k+:128] <= round_keys[ks_rk_rd_key[KEY_W*k+:KEY_W]][k];
      end else begin
        ks_rk_rd_data[128*k+:128] <= {4{$urandom}};
      end
    end
    if (ks_h_rd_en) begin
      for (int k = 0; k < 8; k++) ks_h_rd_data[128*k+:128] <= powers[ks_h_rd_key][k];
    end else begin
      ks_h_rd_data <= {32{$urandom}};
    end
    foreach (wave_cycle[i]) begin
      for (int k = 0; k < 15; k++) begin
        if (cycle == wave_cycle[i] + k && ks_rk_rd_en[k]) begin
          gap_errors++;
          $display("%0d: round key SRAM %0d read during a write wave", cycle, k);
        end
      end
      if (cycle == wave_cycle[i] && ks_h_rd_en) begin
        gap_errors++;
        $display("%0d: H bank read during a write wave", cycle);
      end
    end
    while (wave_cycle.size() > 0 && wave_cycle[0] + 15 < cycle) void'(wave_cycle.pop_front());
    if (rst) begin
      ks_gap_req <= 1'b0;
    end else if (ks_gap_grant) begin
      grants++;
      wave_cycle.push_back(cycle);
      ks_gap_req <= 1'b0;
      if (gap_wait > gap_wait_max) gap_wait_max = gap_wait;
    end else if (ks_gap_req) begin
      gap_wait++;
    end else if ($urandom_range(99) < 2) begin
      ks_gap_req <= 1'b1;
      gap_wait = 0;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor driver
  // --------------------------------------------------------------------------
  int desc_index = 0;
  int tag_msg = 0;  // next TLP whose tag is due

  always_comb begin
    s_msg_valid = !rst && (desc_index < messages.size());
    s_msg_key = '0;
    s_msg_iv = '0;
    s_msg_aad_bytes = '0;
    s_msg_text_bytes = '0;
    s_msg_decrypt = 1'b0;
    s_msg_late_discard = 1'b0;
    s_msg_discard = 1'b0;
    if (s_msg_valid) begin
      s_msg_key = messages[desc_index].key[KEY_W-1:0];
      s_msg_iv = messages[desc_index].iv;
      s_msg_aad_bytes = messages[desc_index].aad_len[5:0];
      s_msg_text_bytes = messages[desc_index].text_len[12:0];
      s_msg_decrypt = messages[desc_index].decrypt;
      s_msg_late_discard = messages[desc_index].late;
      s_msg_discard = messages[desc_index].late ? 1'b0 : messages[desc_index].discard;
    end
  end

  always @(posedge clk) begin
    if (cut_reg) desc_index <= tag_msg;
    else if (s_msg_valid && s_msg_ready) desc_index <= desc_index + 1;
  end

  // --------------------------------------------------------------------------
  // Beat builder
  // --------------------------------------------------------------------------
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [DATA_W-1:0] expected;
    logic [BYTES-1:0]  aad_mask;
    logic [BYTES-1:0]  text_mask;
    logic              sop;
    logic [POS_W-1:0]  sop_byte;
    int                first_msg;
    int                end_msgs[$];
    longint            accept_cycle;
  } beat_t;

  int build_msg = 0;     // next TLP to place
  int build_offset = 0;  // bytes of the current TLP already placed
  bit build_active = 0;  // a TLP is partly placed
  int idle_left = 0;
  bit beat_pending = 0;
  beat_t pending;
  int random_idle_percent = 0;

  function automatic void place(ref beat_t beat, input int msg, input int from, input int count,
                                input int position);
    for (int i = 0; i < count; i++) begin
      int offset = from + i;
      int p = position + i;
      if (offset < messages[msg].aad_len) begin
        beat.data[8*p+:8] = messages[msg].aad[offset];
        beat.expected[8*p+:8] = messages[msg].aad[offset];
        beat.aad_mask[p] = 1'b1;
      end else begin
        beat.data[8*p+:8] = messages[msg].text_in[offset-messages[msg].aad_len];
        beat.expected[8*p+:8] = messages[msg].text_out[offset-messages[msg].aad_len];
        beat.text_mask[p] = 1'b1;
      end
    end
  endfunction

  // Fills one beat: the tail of the TLP in progress, then at most one new TLP
  function automatic bit build_beat(output beat_t beat);
    int position = 0;
    beat.data = {(DATA_W / 32) {$urandom}};
    beat.expected = beat.data;
    beat.aad_mask = '0;
    beat.text_mask = '0;
    beat.sop = 1'b0;
    beat.sop_byte = '0;
    beat.first_msg = -1;
    beat.end_msgs = {};
    if (build_active) begin
      int total = messages[build_msg].aad_len + messages[build_msg].text_len;
      int count = total - build_offset;
      if (count > BYTES) count = BYTES;
      place(beat, build_msg, build_offset, count, 0);
      build_offset += count;
      position = count;
      if (build_offset == total) begin
        beat.end_msgs.push_back(build_msg);
        build_active = 0;
        build_msg++;
      end
    end
    if (!build_active && build_msg < messages.size() && position < BYTES &&
        (messages[build_msg].gap == 0 || position == 0)) begin
      int start = messages[build_msg].align < 0 ? position : messages[build_msg].align;
      if (start >= position) begin
        int total = messages[build_msg].aad_len + messages[build_msg].text_len;
        int count = total;
        if (count > BYTES - start) count = BYTES - start;
        beat.sop = 1'b1;
        beat.sop_byte = start[POS_W-1:0];
        beat.first_msg = build_msg;
        place(beat, build_msg, 0, count, start);
        messages[build_msg].gap = 0;
        if (count == total) begin
          beat.end_msgs.push_back(build_msg);
          build_msg++;
        end else begin
          build_active = 1;
          build_offset = count;
        end
      end
    end
    return (beat.sop || beat.aad_mask != 0 || beat.text_mask != 0 || beat.end_msgs.size() > 0);
  endfunction

  // --------------------------------------------------------------------------
  // Beat driver
  // --------------------------------------------------------------------------
  beat_t expected_beats[$];
  longint sop_cycles[$];
  string sop_phases[$];
  longint disc_due[$];
  bit disc_value[$];
  int disc_msg = 0;

  assign s_beat_valid = beat_pending;
  assign s_beat_data = pending.data;
  assign s_beat_aad_mask = pending.aad_mask;
  assign s_beat_text_mask = pending.text_mask;
  assign s_beat_sop = pending.sop;
  assign s_beat_sop_byte = pending.sop_byte;

  always @(posedge clk) begin
    bit free;
    free = !beat_pending;
    if (!rst && beat_pending && s_beat_ready) begin
      beat_t accepted;
      accepted = pending;
      accepted.accept_cycle = cycle;
      expected_beats.push_back(accepted);
      if (pending.sop) begin
        sop_cycles.push_back(cycle);
        sop_phases.push_back(messages[pending.first_msg].phase);
        if (messages[pending.first_msg].late) begin
          // decision due between now and the first output beat, two cycles
          // earlier when the input is hashed
          longint due;
          due = cycle + $urandom_range(LATENCY - 2 * HASH_INPUT);
          if (disc_due.size() > 0 && due <= disc_due[$]) due = disc_due[$] + 1;
          disc_due.push_back(due);
          disc_value.push_back(messages[pending.first_msg].discard);
        end
      end
      free = 1;
    end
    if (rst) begin
      beat_pending <= 1'b0;
      if (cut_reg) begin
        build_msg = tag_msg;
        build_active = 0;
        build_offset = 0;
        idle_left <= 0;
        expected_beats.delete();
        disc_due.delete();
        disc_value.delete();
      end
    end else if (free) begin
      beat_t next_beat;
      if (idle_left > 0) begin
        idle_left <= idle_left - 1;
        beat_pending <= 1'b0;
      end else if (!build_active && build_msg < messages.size() && messages[build_msg].gap > 0) begin
        idle_left <= messages[build_msg].gap - 1;
        messages[build_msg].gap = 0;
        beat_pending <= 1'b0;
      end else if (build_msg < messages.size() && messages[build_msg].phase != "rate" &&
                   messages[build_msg].phase != "packed" &&
                   $urandom_range(
              99
          ) < random_idle_percent) begin
        beat_pending <= 1'b0;
      end else if (build_msg < messages.size() && build_beat(next_beat)) begin
        pending <= next_beat;
        beat_pending <= 1'b1;
      end else begin
        beat_pending <= 1'b0;
      end
    end
  end

  // late discard decisions in message order
  always @(posedge clk) begin
    s_disc_valid <= 1'b0;
    s_disc <= 1'b0;
    if (!rst && disc_due.size() > 0 && disc_due[0] <= cycle + 1) begin
      s_disc_valid <= 1'b1;
      s_disc <= disc_value[0];
      void'(disc_due.pop_front());
      void'(disc_value.pop_front());
    end
  end

  // --------------------------------------------------------------------------
  // Output and tag checks
  // --------------------------------------------------------------------------
  int passed = 0;
  int failed = 0;
  int beat_errors = 0;
  int out_msg = 0;
  longint last_out_cycle[int];
  bit msg_bad[int];
  int tag_gap_max = 0;
  int tag_gap_min = 1000;

  always @(posedge clk) begin
    if (!rst && m_beat_valid) begin
      if (expected_beats.size() == 0) begin
        beat_errors++;
        $display("%0d: output beat with none expected", cycle);
      end else begin
        beat_t want;
        bit bad;
        want = expected_beats.pop_front();
        bad = (m_beat_data !== want.expected) || (m_beat_aad_mask !== want.aad_mask) ||
            (m_beat_text_mask !== want.text_mask) || (m_beat_sop !== want.sop) ||
            (want.sop && m_beat_sop_byte !== want.sop_byte) ||
            (cycle != want.accept_cycle + LATENCY);
        if (bad) begin
          beat_errors++;
          if (beat_errors < 10) begin
            $display("%0d: output beat mismatch (accepted %0d), first TLP %0d", cycle,
                     want.accept_cycle, want.first_msg);
            $display("  got  %h", m_beat_data);
            $display("  want %h", want.expected);
          end
          if (want.first_msg >= 0) msg_bad[want.first_msg] = 1;
          foreach (want.end_msgs[i]) msg_bad[want.end_msgs[i]] = 1;
        end
        foreach (want.end_msgs[i]) last_out_cycle[want.end_msgs[i]] = cycle;
      end
    end
    if (!rst && m_tag_valid) begin
      if (tag_msg >= messages.size() || !last_out_cycle.exists(tag_msg)) begin
        failed++;
        $display("%0d: tag before the last output beat of TLP %0d", cycle, tag_msg);
      end else begin
        int gap;
        bit bad;
        gap = int'(cycle - last_out_cycle[tag_msg]);
        bad = (m_tag !== messages[tag_msg].tag) || msg_bad.exists(tag_msg) || gap > TAG_GAP_LIMIT ||
            (m_tag_h !== powers[messages[tag_msg].key][0]);
        if (gap > tag_gap_max) tag_gap_max = gap;
        if (gap < tag_gap_min) tag_gap_min = gap;
        if (bad) begin
          failed++;
          if (failed < 10) begin
            $display(
                "%0d: TLP %0d (%s, text %0d, aad %0d, decrypt %0d, discard %0d) tag %h want %h gap %0d",
                cycle, tag_msg, messages[tag_msg].phase, messages[tag_msg].text_len,
                messages[tag_msg].aad_len, messages[tag_msg].decrypt, messages[tag_msg].discard,
                m_tag, messages[tag_msg].tag, gap);
            $display("  H %h want %h", m_tag_h, powers[messages[tag_msg].key][0]);
          end
        end else begin
          passed++;
        end
      end
      tag_msg <= tag_msg + 1;
    end
    if (cut_reg) begin : cut_forget
      int resent[$];
      foreach (last_out_cycle[i]) if (i >= tag_msg) resent.push_back(i);
      foreach (resent[k]) last_out_cycle.delete(resent[k]);
    end
  end

  // --------------------------------------------------------------------------
  // Cuts
  // --------------------------------------------------------------------------
  // With +cuts=N the reset is raised for one cycle, up to N times, while
  // TLPs of the sweep and corner phases are inside the datapath. Everything
  // in flight is lost, and the TLPs from the first one without a tag are sent
  // again after the cut, so each must still give its tag. The cut cycle falls
  // at a random depth, and never during a key store write wave, whose rows a
  // reset of the key store would end in the design.
  int cut_limit = 0;
  int cuts_done = 0;
  int cut_lost = 0;

  function automatic bit cut_phase(input int msg);
    return msg < messages.size() &&
        (messages[msg].phase == "sweep" || messages[msg].phase == "corner");
  endfunction

  always @(posedge clk) begin
    cut_reg <= 1'b0;
    if (!rst && cuts_done < cut_limit && desc_index > tag_msg && cut_phase(desc_index) &&
        cut_phase(tag_msg) && !ks_gap_req && !ks_gap_grant && wave_cycle.size() == 0 &&
        $urandom_range(63) == 0) begin
      cut_reg <= 1'b1;
      cuts_done <= cuts_done + 1;
      cut_lost <= cut_lost + (desc_index - tag_msg);
    end
  end

  // --------------------------------------------------------------------------
  // Trace
  // --------------------------------------------------------------------------
  int trace_cycles = 0;

  always @(posedge clk) begin
    if (!rst && cycle < trace_cycles) begin
      $display("%0d: msg %b/%b beat %b/%b sop %b@%0d out %b sop %b tag %b grant %b", cycle,
               s_msg_valid, s_msg_ready, s_beat_valid, s_beat_ready, s_beat_sop, s_beat_sop_byte,
               m_beat_valid, m_beat_sop, m_tag_valid, ks_gap_grant);
      $display("   ro %b rn %b lead %0d waiting %0d avail %0d curv %b issued %0d gen %0d",
               u_dut.u_input.ready_old_reg, u_dut.u_input.ready_new_reg, u_dut.u_input.lead_stay,
               u_dut.u_input.waiting_stay, $signed(u_dut.u_input.avail_new),
               u_dut.u_input.cur_valid_next, u_dut.u_issue.ks_issued_reg, u_dut.gen_msg);
    end
  end

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  string vector_path;
  string phase_names[2] = '{"rate", "packed"};
  longint cycle_limit;
  int seed_value;
  int coverage[string];
  int covered_align[int];

  initial begin
    longint rate_first;
    longint rate_last;
    longint interval;
    longint interval_max;
    int rate_count;
    if (!$value$plusargs("vectors=%s", vector_path)) $fatal(1, "+vectors= missing");
    if (!$value$plusargs("idle=%d", random_idle_percent)) random_idle_percent = 0;
    if (!$value$plusargs("trace=%d", trace_cycles)) trace_cycles = 0;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 2_000_000;
    if (!$value$plusargs("cuts=%d", cut_limit)) cut_limit = 0;
    load_vectors(vector_path);
    $display("tb_gcm: %0d TLPs, DATA_W %0d, LANES %0d", messages.size(), DATA_W, LANES);
    repeat (4) @(posedge clk);
    rst_init <= 1'b0;

    wait (tag_msg == messages.size() || cycle > cycle_limit);
    repeat (LATENCY + 8) @(posedge clk);

    // coverage summary
    foreach (messages[i]) begin
      coverage[messages[i].phase]++;
      if (messages[i].align >= 0) covered_align[messages[i].align]++;
    end
    $display("tb_gcm: sweep %0d TLPs (text 0..%0d once each), corner %0d, rate %0d, packed %0d",
             coverage["sweep"], coverage["sweep"] - 1, coverage["corner"], coverage["rate"],
             coverage["packed"]);
    $display("tb_gcm: %0d of %0d start bytes used, %0d gap grants (longest wait %0d cycles)",
             covered_align.num(), BYTES, grants, gap_wait_max);

    // throughput over the back-to-back 256-byte TLPs
    foreach (phase_names[k]) begin
      rate_count   = 0;
      interval_max = 0;
      foreach (sop_cycles[i]) begin
        if (sop_phases[i] == phase_names[k]) begin
          if (rate_count == 0) rate_first = sop_cycles[i];
          else begin
            interval = sop_cycles[i] - rate_last;
            if (interval > interval_max) interval_max = interval;
          end
          rate_last = sop_cycles[i];
          rate_count++;
        end
      end
      if (rate_count > 1) begin
        real average;
        average = real'(rate_last - rate_first) / (rate_count - 1);
        $display("tb_gcm: %0s 256-byte TLPs: %0d in %0d cycles, %.2f cycles each, longest %0d",
                 phase_names[k], rate_count, rate_last - rate_first, average, interval_max);
        if (DATA_W == 512 && phase_names[k] == "rate" && interval_max > 5) begin
          failed++;
          $display("tb_gcm: a beat-aligned 256-byte TLP waited more than 5 cycles");
        end
        if (DATA_W == 512 && average > 5.0) begin
          failed++;
          $display("tb_gcm: 256-byte TLPs averaged more than 5 cycles");
        end
      end
    end
    $display("tb_gcm: latency %0d cycles, tag gap %0d..%0d cycles", LATENCY, tag_gap_min,
             tag_gap_max);
    $display("tb_gcm: %0d one-cycle resets cut %0d TLPs inside the datapath, each sent again",
             cuts_done, cut_lost);

    if (tag_msg != messages.size()) begin
      failed += messages.size() - tag_msg;
      $display("tb_gcm: %0d tags missing", messages.size() - tag_msg);
    end
    if (expected_beats.size() != 0) begin
      beat_errors++;
      $display("tb_gcm: %0d beats never came out", expected_beats.size());
    end
    failed += beat_errors + gap_errors;
    if (passed == 0) failed++;
    $display("RESULT: gcm_%0s %0d passed, %0d failed", DATA_W == 512 ? "large" : "small", passed,
             failed);
    if (failed != 0) $fatal(1, "tb_gcm failed");
    $finish;
  end

endmodule
