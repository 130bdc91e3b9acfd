// ============================================================================
// spk_dma_order.v : posted-write ordering epochs of completion verdicts
// ============================================================================
module spk_dma_order #(
    parameter EPOCH_N = 8
) (
    input wire clk,
    input wire rst,
    input wire link_reset,

    input wire        cv_valid,
    input wire        cv_ok,
    input wire [15:0] cv_pseq,
    input wire        cv_relaxed,
    input wire [15:0] mmio_p_done_seq,

    output wire                       vd_wait,
    output wire [$clog2(EPOCH_N)-1:0] vd_epoch,
    output wire                       epoch_pop,
    output wire [$clog2(EPOCH_N)-1:0] epoch_head
);

  localparam EPOCH_W = $clog2(EPOCH_N);

  integer e;

  // Verdict sequence numbers never decrease, so waiting completions form
  // epochs that retire in order. When every epoch is in use a new verdict
  // joins the newest one, which only delays release.
  reg [15:0] epoch_seq_reg[0:EPOCH_N-1];
  reg [EPOCH_W-1:0] epoch_head_reg;
  reg [EPOCH_W-1:0] epoch_tail_reg;
  reg [EPOCH_W:0] epoch_count_reg;

  wire [EPOCH_W-1:0] epoch_last = epoch_tail_reg - 1'b1;
  wire vd_behind = ((mmio_p_done_seq - cv_pseq) >= 16'h8000);
  assign vd_wait = cv_valid && cv_ok && !cv_relaxed && vd_behind;
  wire epoch_full = (epoch_count_reg == EPOCH_N);
  wire               epoch_join = vd_wait && (epoch_count_reg != 0) &&
      ((epoch_seq_reg[epoch_last] == cv_pseq) || epoch_full);
  wire epoch_push = vd_wait && !epoch_join;
  assign vd_epoch = epoch_join ? epoch_last : epoch_tail_reg;
  wire head_behind = ((mmio_p_done_seq - epoch_seq_reg[epoch_head_reg]) >= 16'h8000);
  assign epoch_pop = (epoch_count_reg != 0) && !head_behind &&
      !(epoch_join && (epoch_last == epoch_head_reg));
  wire join_newer = ((cv_pseq - epoch_seq_reg[epoch_last]) < 16'h8000);

  always @(posedge clk) begin
    if (rst) begin
      epoch_head_reg  <= {EPOCH_W{1'b0}};
      epoch_tail_reg  <= {EPOCH_W{1'b0}};
      epoch_count_reg <= {(EPOCH_W + 1) {1'b0}};
      for (e = 0; e < EPOCH_N; e = e + 1) begin
        epoch_seq_reg[e] <= 16'd0;
      end
    end else if (link_reset) begin
      epoch_head_reg  <= {EPOCH_W{1'b0}};
      epoch_tail_reg  <= {EPOCH_W{1'b0}};
      epoch_count_reg <= {(EPOCH_W + 1) {1'b0}};
    end else begin
      if (epoch_push) begin
        epoch_tail_reg <= epoch_tail_reg + 1'b1;
      end
      if (epoch_pop) begin
        epoch_head_reg <= epoch_head_reg + 1'b1;
      end
      epoch_count_reg <= epoch_count_reg + {{EPOCH_W{1'b0}}, epoch_push} -
          {{EPOCH_W{1'b0}}, epoch_pop};
    end
    if (!rst && epoch_push) begin
      epoch_seq_reg[epoch_tail_reg] <= cv_pseq;
    end else if (!rst && epoch_join && join_newer) begin
      epoch_seq_reg[epoch_last] <= cv_pseq;
    end
  end

  assign epoch_head = epoch_head_reg;

endmodule
