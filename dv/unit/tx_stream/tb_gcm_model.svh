// ============================================================================
// tb_gcm_model.svh : behavioural transmit GCM for the unit testbench
// ============================================================================
// Fixed output latency after a beat is taken, a beat that starts a message is
// held until KS_LAT cycles after the message was taken, and each tag follows
// the last output beat of its message by 1 to TAG_GAP cycles (two messages
// can end in one beat, so the first tag comes at most TAG_GAP - 1 cycles late).

import "DPI-C" function void tb_gcm_keystream(
  input int index,
  input int load,
  input bit [95:0] iv,
  input int length,
  output bit [2047:0] stream
);

import "DPI-C" function void tb_gcm_tag(
  input int index,
  input int load,
  input bit [95:0] iv,
  input bit [255:0] aad,
  input int aad_length,
  input bit [2047:0] text,
  input int text_length,
  input int discard,
  output bit [127:0] tag
);

typedef struct {
  int key;
  int load;
  bit [95:0] iv;
  int aad_n;
  int text_n;
  longint taken;
  bit [2047:0] ks;
  bit [255:0] aad;
  bit [2047:0] text;
  int aad_got;
  int text_got;
  longint first_out;
  longint last_out;
  bit out_started;
  bit in_done;
  longint in_done_cycle;
} gcm_msg_t;

typedef struct {
  longint when;
  bit [DATA_W-1:0] data;
  int first_msg;
  int last_msg;
} gcm_out_t;

int key_load[KEY_N];
gcm_msg_t gmsg[$];
int g_cur = -1;
int g_next = 0;
int g_out_msg = 0;
int g_tag_msg = 0;
longint g_tag_time[$];
gcm_out_t g_outq[$];
longint g_last_tag_time = 0;

longint g_start_at = 64'h7fff_ffff_ffff_ffff;
reg gcm_stall_now = 1'b0;

// Set by a scenario to refuse every descriptor or every beat for a while
bit gcm_refuse = 1'b0;
bit g_offer_wait = 1'b0;
bit gcm_beats_off = 1'b0;

function automatic int g_outstanding();
  int n = 0;
  for (int i = gmsg.size() - 1; i >= 0 && i >= gmsg.size() - 64; i--) begin
    if (!gmsg[i].in_done) n++;
  end
  return n;
endfunction

// beat ready: hold a message start until its keystream is ready
always @* begin
  gcm_beat_ready = !gcm_stall_now && !gcm_beats_off;
  if (gcm_beat_valid && gcm_beat_sop && (cyc < g_start_at)) gcm_beat_ready = 1'b0;
end

always @(posedge clk) begin
  gcm_msg_t m;
  bit [DATA_W-1:0] out;
  int first_msg;
  int last_msg;
  int target;
  if (rst) begin
    gcm_msg_ready <= 1'b0;
    gcm_out_beat_valid <= 1'b0;
    gcm_tag_valid <= 1'b0;
    gmsg.delete();
    g_outq.delete();
    g_tag_time.delete();
    g_cur = -1;
    g_next = 0;
    g_offer_wait = 1'b0;
    g_tag_msg = 0;
    g_last_tag_time = 0;
    g_start_at = 64'h7fff_ffff_ffff_ffff;
  end else begin
    // A message is admitted with a valid key at its first offer. Its key may
    // become invalid while it waits, because a load or zeroization has started.
    if (gcm_msg_valid && !g_offer_wait && !tx_key_valid[gcm_msg_key])
      fail($sformatf("gcm: message offered on invalid key %0d", gcm_msg_key));
    g_offer_wait = gcm_msg_valid && !gcm_msg_ready;

    // message descriptor
    if (gcm_msg_valid && gcm_msg_ready) begin
      m = '{default: 0};
      m.key = int'(gcm_msg_key);
      m.load = key_load[gcm_msg_key];
      m.iv = gcm_msg_iv;
      m.aad_n = int'(gcm_msg_aad_bytes);
      m.text_n = int'(gcm_msg_text_bytes);
      m.taken = cyc;
      if (gcm_msg_decrypt) fail("gcm: decrypt on transmit");
      if (gcm_msg_late_discard) fail("gcm: late discard on transmit");
      if (gcm_msg_discard) fail("gcm: early discard");
      if (m.text_n > 0) tb_gcm_keystream(m.key, m.load, m.iv, m.text_n, m.ks);
      gmsg.push_back(m);
      $fdisplay(log_fd, "GTAKE %0d %0d %0d", cyc, m.key, m.load);
    end
    // data beat
    if (gcm_beat_valid && gcm_beat_ready) begin
      out = gcm_beat_data;
      first_msg = g_cur;
      for (int b = 0; b < NB; b++) begin
        if (gcm_beat_sop && b == int'(gcm_beat_sop_byte)) begin
          if (g_cur >= 0 && !gmsg[g_cur].in_done) fail("gcm: new message before the last ended");
          g_cur = g_next;
          g_next++;
          if (first_msg < 0) first_msg = g_cur;
        end
        if (gcm_beat_aad_mask[b] || gcm_beat_text_mask[b]) begin
          if (g_cur < 0 || gmsg[g_cur].in_done) begin
            fail($sformatf(
                 "gcm: masked byte %0d outside a message (sop %b at %0d, aad %h, text %h)",
                 b,
                 gcm_beat_sop,
                 gcm_beat_sop_byte,
                 gcm_beat_aad_mask,
                 gcm_beat_text_mask
                 ));
          end else if (gcm_beat_aad_mask[b]) begin
            if (gmsg[g_cur].aad_got >= gmsg[g_cur].aad_n || gmsg[g_cur].text_got > 0)
              fail("gcm: AAD byte out of place");
            else gmsg[g_cur].aad[8*gmsg[g_cur].aad_got+:8] = gcm_beat_data[8*b+:8];
            gmsg[g_cur].aad_got++;
          end else begin
            if (gmsg[g_cur].aad_got != gmsg[g_cur].aad_n || gmsg[g_cur].text_got >= gmsg[g_cur].text_n)
              fail("gcm: text byte out of place");
            else begin
              gmsg[g_cur].text[8*gmsg[g_cur].text_got+:8] = gcm_beat_data[8*b+:8];
              out[8*b+:8] = gcm_beat_data[8*b+:8] ^ gmsg[g_cur].ks[8*gmsg[g_cur].text_got+:8];
            end
            gmsg[g_cur].text_got++;
          end
          if (g_cur >= 0 && gmsg[g_cur].aad_got == gmsg[g_cur].aad_n &&
              gmsg[g_cur].text_got == gmsg[g_cur].text_n && !gmsg[g_cur].in_done) begin
            gmsg[g_cur].in_done = 1;
            gmsg[g_cur].in_done_cycle = cyc;
          end
        end
      end
      if (gcm_beat_sop && g_cur < 0) fail("gcm: start byte missing");
      g_outq.push_back('{cyc + beat_lat, out, first_msg, g_cur});
    end
    // outputs
    gcm_out_beat_valid <= 1'b0;
    if (g_outq.size() > 0 && g_outq[0].when <= cyc + 1) begin
      gcm_out_beat_valid <= 1'b1;
      gcm_out_beat_data  <= g_outq[0].data;
      // visible in cycle cyc + 1
      for (
          int i = (g_outq[0].first_msg < 0 ? g_outq[0].last_msg : g_outq[0].first_msg);
          i <= g_outq[0].last_msg && i >= 0;
          i++
      ) begin
        if (!gmsg[i].out_started) begin
          gmsg[i].out_started = 1;
          gmsg[i].first_out   = cyc + 1;
        end
        if (gmsg[i].in_done && gmsg[i].last_out == 0 &&
            (i < g_outq[0].last_msg || gmsg[i].in_done_cycle + beat_lat <= cyc + 1)) begin
          gmsg[i].last_out = cyc + 1;
          target = int'(cyc + 1) + 1 + ($urandom % (TAG_GAP - 1));
          if (target <= g_last_tag_time) target = int'(g_last_tag_time) + 1;
          if (target > cyc + 1 + TAG_GAP)
            fail($sformatf(
                 "gcm model: tag gap exceeded msg %0d first %0d last %0d prev %0d",
                 i,
                 g_outq[0].first_msg,
                 g_outq[0].last_msg,
                 g_last_tag_time
                 ));
          g_last_tag_time = target;
          g_tag_time.push_back(target);
        end
      end
      void'(g_outq.pop_front());
    end
    gcm_tag_valid <= 1'b0;
    if (g_tag_time.size() > 0 && g_tag_time[0] == cyc + 1) begin
      bit [127:0] t;
      bit [127:0] t_discard;
      tb_gcm_tag(gmsg[g_tag_msg].key, gmsg[g_tag_msg].load, gmsg[g_tag_msg].iv, gmsg[g_tag_msg].aad,
                 gmsg[g_tag_msg].aad_n, gmsg[g_tag_msg].text, gmsg[g_tag_msg].text_n, 0, t);
      tb_gcm_tag(gmsg[g_tag_msg].key, gmsg[g_tag_msg].load, gmsg[g_tag_msg].iv, gmsg[g_tag_msg].aad,
                 gmsg[g_tag_msg].aad_n, gmsg[g_tag_msg].text, gmsg[g_tag_msg].text_n, 1, t_discard);
      // H of the key is the difference of the two tags
      gcm_tag_h <= t ^ t_discard;
      gcm_tag_valid <= 1'b1;
      gcm_tag <= t;
      g_tag_msg++;
      void'(g_tag_time.pop_front());
    end
    g_start_at = (g_next < gmsg.size()) ? gmsg[g_next].taken + ks_lat : 64'h7fff_ffff_ffff_ffff;
    gcm_msg_ready <= (g_outstanding() < gcm_ctx) && !gcm_refuse &&
                     !(gcm_stall != 0 && ($urandom % 100) < gcm_stall);
    gcm_stall_now <= (gcm_stall != 0) && (($urandom % 100) < gcm_stall);
  end
end
