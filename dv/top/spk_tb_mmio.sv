// ============================================================================
// spk_tb_mmio.sv : accelerator MMIO target with random latency
// ============================================================================
module spk_tb_mmio
  import spk_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst,
    input  logic [ 3:0] awid,
    input  logic [31:0] awaddr,
    input  logic [ 7:0] awlen,
    input  logic [ 2:0] awsize,
    input  logic [ 1:0] awburst,
    input  logic [ 7:0] awuser,
    input  logic        awvalid,
    output logic        awready,
    input  logic [63:0] wdata,
    input  logic [ 7:0] wstrb,
    input  logic        wlast,
    input  logic        wvalid,
    output logic        wready,
    output logic [ 3:0] bid,
    output logic [ 1:0] bresp,
    output logic        bvalid,
    input  logic        bready,
    input  logic [ 3:0] arid,
    input  logic [31:0] araddr,
    input  logic [ 7:0] arlen,
    input  logic [ 2:0] arsize,
    input  logic [ 1:0] arburst,
    input  logic [ 7:0] aruser,
    input  logic        arvalid,
    output logic        arready,
    output logic [ 3:0] rid,
    output logic [63:0] rdata,
    output logic [ 1:0] rresp,
    output logic        rlast,
    output logic        rvalid,
    input  logic        rready
);

  int ready_pct = 100;
  int latency_min = 1;
  int latency_max = 1;
  int writes = 0;
  int reads = 0;

  // After r_error_skip more read bursts, the next r_error_count end with
  // r_error_resp on their last beat
  int r_error_count = 0;
  int r_error_skip = 0;
  logic [1:0] r_error_resp = 2'b10;

  // --------------------------------------------------------------------------
  // Write channels
  // --------------------------------------------------------------------------
  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
    logic [7:0]  user;
    longint      first;
  } addr_t;

  addr_t aw_queue[$];
  string w_bursts[$];
  longint w_first[$];
  string w_text = "";
  int w_beats = 0;
  longint aw_seen = -1;
  longint w_seen = -1;
  longint ar_seen = -1;
  longint unsigned b_at[$];
  logic [3:0] b_ids[$];
  logic [1:0] b_resps[$];

  // --------------------------------------------------------------------------
  // Read channels
  // --------------------------------------------------------------------------
  logic [3:0] r_id[$];
  logic [63:0] r_data[$];
  logic r_last[$];
  logic [1:0] r_resp[$];
  longint unsigned r_at[$];

  function automatic bit busy();
    return aw_queue.size() != 0 || w_bursts.size() != 0 || w_beats != 0 || b_at.size() != 0
        || r_id.size() != 0 || bvalid || rvalid;
  endfunction

  function automatic void flush();
    aw_queue.delete();
    w_bursts.delete();
    w_first.delete();
    w_text = "";
    w_beats = 0;
    b_at.delete();
    b_ids.delete();
    b_resps.delete();
    r_id.delete();
    r_data.delete();
    r_last.delete();
    r_resp.delete();
    r_at.delete();
    aw_seen = -1;
    w_seen = -1;
    ar_seen = -1;
  endfunction

  initial begin
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    bid = 0;
    bresp = 0;
    rid = 0;
    rdata = 0;
    rresp = 0;
    rlast = 0;
    flush();
    forever begin
      @(posedge clk);
      if (rst) begin
        awready <= 0;
        wready <= 0;
        arready <= 0;
        bvalid <= 0;
        rvalid <= 0;
        flush();
        continue;
      end

      // first valid cycle of each request, for the release latency
      if (awvalid && aw_seen < 0) aw_seen = longint'(cycle);
      if (wvalid && w_seen < 0) w_seen = longint'(cycle);
      if (arvalid && ar_seen < 0) ar_seen = longint'(cycle);

      if (awvalid && awready) begin
        addr_t a;
        a = '{awid, awaddr, awlen, awsize, awburst, awuser, aw_seen};
        aw_queue.push_back(a);
        aw_seen = -1;
      end
      if (wvalid && wready) begin
        if (w_beats == 0) w_first.push_back(w_seen);
        w_text = {w_text, $sformatf(" %016x %02x", wdata, wstrb)};
        w_beats++;
        w_seen = -1;
        if (wlast) begin
          w_bursts.push_back(w_text);
          w_text = "";
          w_beats = 0;
        end
      end
      while (aw_queue.size() != 0 && w_bursts.size() != 0) begin
        addr_t a;
        longint first;
        string resp;
        a = aw_queue.pop_front();
        first = w_first.pop_front();
        if (a.first < first) first = a.first;
        // the model answers slverr or decerr for a write it wants refused
        resp = py($sformatf("mmio_w %0d %0d %0d %0d %0d %0d%s", a.user, a.addr, a.len, a.size,
                            a.burst, first, w_bursts.pop_front()));
        b_resps.push_back(resp == "slverr" ? 2'b10 : resp == "decerr" ? 2'b11 : 2'b00);
        check(a.id == 0, "MMIO AWID not zero");
        check(a.user < 64, "MMIO AWUSER upper bits set");
        b_at.push_back(cycle + $urandom_range(latency_max, latency_min));
        b_ids.push_back(a.id);
        writes++;
      end
      if (bvalid && bready) begin
        bvalid <= 0;
        void'(py("mmio_b"));
      end
      if ((!bvalid || bready) && b_at.size() != 0 && b_at[0] <= cycle) begin
        void'(b_at.pop_front());
        bid    <= b_ids.pop_front();
        bresp  <= b_resps.pop_front();
        bvalid <= 1;
      end

      // reads
      if (arvalid && arready) begin
        string answer;
        string beat[$];
        longint unsigned at;
        bit error;
        answer = py($sformatf("mmio_ar %0d %0d %0d %0d %0d %0d", aruser, araddr, arlen, arsize,
                              arburst, ar_seen));
        words(answer, beat);
        at = cycle + $urandom_range(latency_max, latency_min);
        error = r_error_count > 0 && aruser < 64;
        if (error && r_error_skip > 0) begin
          r_error_skip--;
          error = 0;
        end
        if (error) begin
          r_error_count--;
          void'(py($sformatf("mmio_r_error %0d %0d %0d", aruser, araddr, r_error_resp)));
        end
        for (int i = 0; i <= arlen; i++) begin
          logic [63:0] value;
          value = 64'h0;
          if (i < beat.size()) void'($sscanf(beat[i], "%h", value));
          r_id.push_back(arid);
          r_data.push_back(value);
          r_last.push_back(i == arlen);
          r_resp.push_back(error && i == arlen ? r_error_resp : 2'b00);
          r_at.push_back(at);
        end
        reads++;
        ar_seen = -1;
      end
      if (rvalid && rready) rvalid <= 0;
      if ((!rvalid || rready) && r_id.size() != 0 && r_at[0] <= cycle) begin
        void'(r_at.pop_front());
        rid    <= r_id.pop_front();
        rdata  <= r_data.pop_front();
        rlast  <= r_last.pop_front();
        rresp  <= r_resp.pop_front();
        rvalid <= 1;
      end

      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
      arready <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
