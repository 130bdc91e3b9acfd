// ============================================================================
// spk_tb_dma.sv : accelerator DMA master
// ============================================================================
module spk_tb_dma
  import spk_tb_pkg::*;
#(
    parameter int DATA_W = 512
) (
    input  logic                clk,
    input  logic                rst,
    output logic [         3:0] awid,
    output logic [        63:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic [         7:0] awuser,
    output logic                awvalid,
    input  logic                awready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    output logic                wvalid,
    input  logic                wready,
    input  logic [         3:0] bid,
    input  logic [         1:0] bresp,
    input  logic                bvalid,
    output logic                bready,
    output logic [         3:0] arid,
    output logic [        63:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic [         7:0] aruser,
    output logic                arvalid,
    input  logic                arready,
    input  logic [         3:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rvalid,
    output logic                rready
);

  localparam int BEAT_BYTES = DATA_W / 8;

  typedef struct {
    int     id;
    int     func;
    longint addr;
    int     beats;
    int     size;
    int     burst;
  } request_t;

  int w_gap_pct = 0;
  int b_ready_pct = 100;
  int r_ready_pct = 100;
  int writes_open = 0;
  int reads_open = 0;
  int r_beats = 0;

  request_t write_queue[$];
  request_t read_queue[$];
  logic [DATA_W-1:0] w_data[$];
  logic w_last[$];
  int w_id[$];

  function automatic void write(input int id, input int func, input longint addr,
                                input int beats, input int size = -1, input int burst = 1);
    request_t r;
    r = '{id, func, addr, beats, size, burst};
    write_queue.push_back(r);
  endfunction

  function automatic void read(input int id, input int func, input longint addr,
                               input int beats, input int size = -1, input int burst = 1);
    request_t r;
    r = '{id, func, addr, beats, size, burst};
    read_queue.push_back(r);
  endfunction

  function automatic bit busy();
    return write_queue.size() != 0 || read_queue.size() != 0 || writes_open != 0
        || reads_open != 0 || awvalid || arvalid || w_data.size() != 0;
  endfunction

  bit in_reset = 0;

  // Set at a falling edge before the edge that lowers rst, so that the next
  // request is offered in the first cycle after it
  bit offer_at_reset_end = 0;

  function automatic void flush();
    write_queue.delete();
    read_queue.delete();
    w_data.delete();
    w_last.delete();
    w_id.delete();
    writes_open = 0;
    reads_open = 0;
  endfunction

  function automatic int full_size();
    return DATA_W == 512 ? 6 : 5;
  endfunction

  initial begin
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awid = 0;
    awaddr = 0;
    awlen = 0;
    awsize = 0;
    awburst = 0;
    awuser = 0;
    wdata = 0;
    wstrb = 0;
    wlast = 0;
    arid = 0;
    araddr = 0;
    arlen = 0;
    arsize = 0;
    arburst = 0;
    aruser = 0;
    forever begin
      @(posedge clk);
      // Flush at the first reset cycle only, so that a request pushed at the
      // last reset edge is still offered after the reset.
      if (rst && !offer_at_reset_end) begin
        awvalid <= 0;
        wvalid <= 0;
        arvalid <= 0;
        bready <= 0;
        rready <= 0;
        if (!in_reset) flush();
        in_reset = 1;
        continue;
      end
      in_reset = 0;
      offer_at_reset_end = 0;

      // write address
      if (awvalid && awready) awvalid <= 0;
      if ((!awvalid || awready) && write_queue.size() != 0) begin
        request_t r;
        string answer;
        string field[$];
        r = write_queue.pop_front();
        if (r.size < 0) r.size = full_size();
        answer = py($sformatf("dma_wr %0d %0d %0d %0d %0d %0d", r.id, r.func, r.addr, r.beats,
                              r.size, r.burst));
        words(answer, field);
        for (int b = 0; b < r.beats; b++) begin
          logic [DATA_W-1:0] beat;
          for (int i = 0; i < BEAT_BYTES; i++) begin
            int at;
            at = 2 * (b * BEAT_BYTES + i);
            beat[8*i+:8] = 8'(nibble(field[1][at]) * 16 + nibble(field[1][at+1]));
          end
          w_data.push_back(beat);
          w_last.push_back(b == r.beats - 1);
          w_id.push_back(r.id);
        end
        awid    <= 4'(r.id);
        awaddr  <= r.addr;
        awlen   <= 8'(r.beats - 1);
        awsize  <= 3'(r.size);
        awburst <= 2'(r.burst);
        awuser  <= 8'(r.func);
        awvalid <= 1;
        writes_open++;
      end

      // write data
      if (wvalid && wready) begin
        if (wlast) void'(py($sformatf("dma_wlast %0d %0d", w_id[0], cycle)));
        void'(w_data.pop_front());
        void'(w_last.pop_front());
        void'(w_id.pop_front());
        wvalid <= 0;
      end
      if (!wvalid || wready) begin
        if (w_data.size() != 0 && $urandom_range(99) >= w_gap_pct) begin
          wdata  <= w_data[0];
          wlast  <= w_last[0];
          wstrb  <= '1;
          wvalid <= 1;
        end else begin
          wvalid <= 0;
        end
      end

      // write response
      if (bvalid && bready) begin
        void'(py($sformatf("dma_b %0d %0d", bid, bresp)));
        writes_open--;
      end
      bready <= ($urandom_range(99) < b_ready_pct);

      // read address
      if (arvalid && arready) arvalid <= 0;
      if ((!arvalid || arready) && read_queue.size() != 0) begin
        request_t r;
        r = read_queue.pop_front();
        if (r.size < 0) r.size = full_size();
        void'(py($sformatf("dma_rd %0d %0d %0d %0d %0d %0d", r.id, r.func, r.addr, r.beats,
                           r.size, r.burst)));
        arid    <= 4'(r.id);
        araddr  <= r.addr;
        arlen   <= 8'(r.beats - 1);
        arsize  <= 3'(r.size);
        arburst <= 2'(r.burst);
        aruser  <= 8'(r.func);
        arvalid <= 1;
        reads_open++;
      end

      // read data
      if (rvalid && rready) begin
        void'(py($sformatf("dma_r %0d %0h %0d %0d", rid, rdata, rresp, rlast)));
        if (rlast) reads_open--;
      end
      rready <= ($urandom_range(99) < r_ready_pct);
    end
  end

endmodule
