// ============================================================================
// tb_sources.svh : enqueue-port drivers of the transmit testbench
// ============================================================================

typedef struct {
  int id;
  int src;
  int func;
  bit h4;
  int len;
  bit trep;
  bit [127:0] hdr;
  bit [2047:0] pay;
} tlp_t;

tlp_t pend_q[SRC_N][$];
tlp_t data_q[SRC_N][$];
int beat_no[SRC_N];
int src_gap[SRC_N];
int next_id = 1;
int func_of_id[int];
bit reset_last = 0;
int in_count = 0;

function automatic bit [7:0] byte_of(input bit [127:0] hdr, input int n);
  return hdr[8*n+:8];
endfunction

// Header bytes in wire order; bytes 4 and 5 carry the TLP number.
function automatic tlp_t make_tlp(input int src, input int func, input int len, input bit h4,
                                  input bit trep);
  tlp_t t;
  bit [7:0] b[16];
  int length_field;
  t.id = next_id;
  next_id++;
  t.src  = src;
  t.func = func;
  t.len  = len;
  t.h4   = h4;
  t.trep = trep;
  for (int i = 0; i < 16; i++) b[i] = 8'($urandom);
  length_field = len;
  case (src)
    SRC_P: b[0] = h4 ? 8'h60 : 8'h40;
    // an interrupt write, or a message without data when the length is zero
    SRC_MXP: begin
      if (len == 0) begin
        b[0] = 8'h30;
        t.h4 = 1;
      end else b[0] = h4 ? 8'h60 : 8'h40;
    end
    SRC_NP: begin
      b[0] = h4 ? 8'h20 : 8'h00;
      length_field = 1 + ($urandom % 128);
      t.len = 0;
    end
    SRC_RTR: begin
      b[0] = 8'h0A;
      t.h4 = 0;
      b[6] = 8'h20;
    end
    // completions with data, or a configuration write completion
    default: begin
      b[0] = (len == 0) ? 8'h0A : 8'h4A;
      t.h4 = 0;
      b[6] = 8'h00 | (b[6] & 8'h0F);
    end
  endcase
  b[1] = 8'h00;
  b[2] = {6'd0, 2'(length_field >> 8)};
  b[3] = 8'(length_field);
  b[4] = 8'(t.id >> 8);
  b[5] = 8'(t.id);
  if (!t.h4) for (int i = 12; i < 16; i++) b[i] = 8'h00;
  for (int i = 0; i < 16; i++) t.hdr[8*i+:8] = b[i];
  for (int i = 0; i < 64; i++) t.pay[32*i+:32] = (i < t.len) ? $urandom : 32'd0;
  return t;
endfunction

function automatic string tlp_hex(input tlp_t t);
  string s = "";
  int hdw = t.h4 ? 4 : 3;
  for (int i = 0; i < 4 * hdw; i++) s = {s, $sformatf("%02x", t.hdr[8*i+:8])};
  s = {s, " "};
  if (t.len == 0) s = {s, "-"};
  for (int i = 0; i < 4 * t.len; i++) s = {s, $sformatf("%02x", t.pay[8*i+:8])};
  return s;
endfunction

task automatic queue_tlp(input tlp_t t);
  pend_q[t.src].push_back(t);
endtask

function automatic int rows_of(input int len);
  return (len + NDW - 1) / NDW;
endfunction

bit src_enable [SRC_N];
int src_gap_pct[SRC_N];

always @(posedge clk) begin
  tlp_t t;
  if (rst) begin
    src_valid  <= '0;
    src_dvalid <= '0;
    src_dlast  <= '0;
    for (int s = 0; s < SRC_N; s++) begin
      beat_no[s] = 0;
      // offer a TLP in the first cycle after reset
      if (reset_last && pend_q[s].size() > 0) begin
        t = pend_q[s][0];
        src_valid[s] <= 1'b1;
        src_func[s]  <= FUNC_W'(t.func);
        src_hdr[s]   <= t.hdr;
        src_h4[s]    <= t.h4;
        src_len[s]   <= 11'(t.len);
        src_trep[s]  <= t.trep;
      end
    end
  end else begin
    for (int s = 0; s < SRC_N; s++) begin
      // header handshake
      if (src_valid[s] && src_ready[s]) begin
        t = pend_q[s].pop_front();
        $fdisplay(log_fd, "ACC %0d %0d %0d", cyc, t.id, t.func);
        func_of_id[t.id] = t.func;
        src_of_id[t.id]  = t.src;
        if (t.len == 0) begin
          $fdisplay(log_fd, "IN %0d %0d %0d %0d %0d %0d %s", cyc, t.id, t.src, t.func, t.h4,
                    t.trep, tlp_hex(t));
          in_count++;
        end else data_q[s].push_back(t);
      end
      // payload handshake
      if (src_dvalid[s] && src_dready[s]) begin
        if (src_dlast[s]) begin
          t = data_q[s].pop_front();
          $fdisplay(log_fd, "IN %0d %0d %0d %0d %0d %0d %s", cyc, t.id, t.src, t.func, t.h4,
                    t.trep, tlp_hex(t));
          in_count++;
          beat_no[s] = 0;
        end else beat_no[s]++;
      end
      // next header, held until taken
      if (src_valid[s] && !src_ready[s]) begin
      end else if (pend_q[s].size() > 0 && src_enable[s] && ($urandom % 100) >= src_gap_pct[s]) begin
        t = pend_q[s][0];
        src_valid[s] <= 1'b1;
        src_func[s]  <= FUNC_W'(t.func);
        src_hdr[s]   <= t.hdr;
        src_h4[s]    <= t.h4;
        src_len[s]   <= 11'(t.len);
        src_trep[s]  <= t.trep;
      end else begin
        src_valid[s] <= 1'b0;
        src_func[s]  <= FUNC_W'($urandom);
        src_hdr[s]   <= {$urandom, $urandom, $urandom, $urandom};
      end
      // next payload beat, held until taken
      if (src_dvalid[s] && !src_dready[s]) begin
      end else if (data_q[s].size() > 0 && ($urandom % 100) >= src_gap_pct[s]) begin
        t = data_q[s][0];
        src_dvalid[s] <= 1'b1;
        src_data[s]   <= t.pay[DATA_W*beat_no[s]+:DATA_W];
        src_dlast[s]  <= (beat_no[s] == rows_of(t.len) - 1);
      end else begin
        src_dvalid[s] <= 1'b0;
        src_dlast[s]  <= 1'b0;
      end
    end
  end
end
