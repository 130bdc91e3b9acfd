// ============================================================================
// spk_tx_arbiter.v : transmit queue arbitration, ordering and credits
// ============================================================================
module spk_tx_arbiter #(
    parameter SEQ_W = 16
) (
    input  wire             clk,
    input  wire             rst,
    // queue heads
    input  wire             p_valid,
    input  wire [      6:0] p_len,
    input  wire             np_valid,
    input  wire [      6:0] np_len,
    input  wire [SEQ_W-1:0] np_seq,
    input  wire             cpl_valid,
    input  wire [      6:0] cpl_len,
    input  wire [SEQ_W-1:0] cpl_seq,
    // grant, one TLP per cycle
    input  wire             take_ready,
    output wire             take_valid,
    output wire [      1:0] take_class,
    // credit return for TLPs dropped before transmission
    input  wire             ret_valid,
    input  wire             ret_hdr,
    input  wire [      1:0] ret_class,
    input  wire [      6:0] ret_len,
    // credit return for clear requests dropped at the transmit port
    input  wire [      1:0] drop_ph,
    input  wire [      5:0] drop_pd,
    input  wire [      1:0] drop_nph,
    // credit limits
    input  wire [      7:0] tx_fc_ph_limit,
    input  wire [      7:0] tx_fc_nph_limit,
    input  wire [      7:0] tx_fc_cplh_limit,
    input  wire [     11:0] tx_fc_pd_limit,
    input  wire [     11:0] tx_fc_npd_limit,
    input  wire [     11:0] tx_fc_cpld_limit,
    input  wire [      5:0] tx_fc_inf
);

  localparam CLASS_P = 2'd0;
  localparam CLASS_NP = 2'd1;
  localparam CLASS_CPL = 2'd2;

  // --------------------------------------------------------------------------
  // Credits consumed
  // --------------------------------------------------------------------------
  reg [7:0] ph_used_reg;
  reg [7:0] nph_used_reg;
  reg [7:0] cplh_used_reg;
  reg [11:0] pd_used_reg;
  reg [11:0] npd_used_reg;
  reg [11:0] cpld_used_reg;

  // Data credits count the payload only, 16 bytes each.
  wire [4:0] p_need = p_len[6:2] + {4'd0, (p_len[1:0] != 2'd0)};
  wire [4:0] np_need = np_len[6:2] + {4'd0, (np_len[1:0] != 2'd0)};
  wire [4:0] cpl_need = cpl_len[6:2] + {4'd0, (cpl_len[1:0] != 2'd0)};
  wire [4:0] ret_need = ret_len[6:2] + {4'd0, (ret_len[1:0] != 2'd0)};

  // --------------------------------------------------------------------------
  // Credit limits
  // --------------------------------------------------------------------------
  // The limits are registered to keep the port off the grant path. A limit
  // only grows, so using it a cycle late never overspends, and the registers
  // hold zero through a reset, which grants nothing in its first cycle after.
  reg [7:0] ph_limit_reg;
  reg [7:0] nph_limit_reg;
  reg [7:0] cplh_limit_reg;
  reg [11:0] pd_limit_reg;
  reg [11:0] npd_limit_reg;
  reg [11:0] cpld_limit_reg;

  always @(posedge clk) begin
    if (rst) begin
      ph_limit_reg   <= 8'd0;
      nph_limit_reg  <= 8'd0;
      cplh_limit_reg <= 8'd0;
      pd_limit_reg   <= 12'd0;
      npd_limit_reg  <= 12'd0;
      cpld_limit_reg <= 12'd0;
    end else begin
      ph_limit_reg   <= tx_fc_ph_limit;
      nph_limit_reg  <= tx_fc_nph_limit;
      cplh_limit_reg <= tx_fc_cplh_limit;
      pd_limit_reg   <= tx_fc_pd_limit;
      npd_limit_reg  <= tx_fc_npd_limit;
      cpld_limit_reg <= tx_fc_cpld_limit;
    end
  end

  // Limit minus (consumed + pending) modulo the field must not exceed half
  // the field range.
  wire [7:0] ph_gap = ph_limit_reg - (ph_used_reg + 8'd1);
  wire [7:0] nph_gap = nph_limit_reg - (nph_used_reg + 8'd1);
  wire [7:0] cplh_gap = cplh_limit_reg - (cplh_used_reg + 8'd1);
  wire [11:0] pd_gap = pd_limit_reg - (pd_used_reg + {7'd0, p_need});
  wire [11:0] npd_gap = npd_limit_reg - (npd_used_reg + {7'd0, np_need});
  wire [11:0] cpld_gap = cpld_limit_reg - (cpld_used_reg + {7'd0, cpl_need});

  wire p_credit = (tx_fc_inf[0] || (ph_gap <= 8'd128)) && (tx_fc_inf[1] || (pd_gap <= 12'd2048));
  wire np_credit = (tx_fc_inf[2] || (nph_gap <= 8'd128)) &&
                   (tx_fc_inf[3] || (np_need == 5'd0) || (npd_gap <= 12'd2048));
  wire cpl_credit = (tx_fc_inf[4] || (cplh_gap <= 8'd128)) &&
                    (tx_fc_inf[5] || (cpl_need == 5'd0) || (cpld_gap <= 12'd2048));

  // --------------------------------------------------------------------------
  // Ordering
  // --------------------------------------------------------------------------
  // A non-posted request or completion waits until every posted entry queued
  // before it has been taken. Its recorded count is at most a queue depth
  // ahead of the taken count, so a small positive distance means waiting and
  // anything else means passed, wrapping only after 2^(SEQ_W-1) posted TLPs.
  reg [SEQ_W-1:0] p_taken_reg;
  wire [SEQ_W-1:0] np_ahead = np_seq - p_taken_reg;
  wire [SEQ_W-1:0] cpl_ahead = cpl_seq - p_taken_reg;
  wire np_wait = (np_ahead != {SEQ_W{1'b0}}) && !np_ahead[SEQ_W-1];
  wire cpl_wait = (cpl_ahead != {SEQ_W{1'b0}}) && !cpl_ahead[SEQ_W-1];

  wire p_ok = p_valid && p_credit;
  wire np_ok = np_valid && np_credit && !np_wait;
  wire cpl_ok = cpl_valid && cpl_credit && !cpl_wait;

  // --------------------------------------------------------------------------
  // Round robin
  // --------------------------------------------------------------------------
  reg [1:0] last_reg;
  reg [1:0] pick;
  reg pick_found;

  always @* begin
    pick_found = p_ok || np_ok || cpl_ok;
    pick       = CLASS_P;
    case (last_reg)
      CLASS_P:  pick = np_ok ? CLASS_NP : (cpl_ok ? CLASS_CPL : CLASS_P);
      CLASS_NP: pick = cpl_ok ? CLASS_CPL : (p_ok ? CLASS_P : CLASS_NP);
      default:  pick = p_ok ? CLASS_P : (np_ok ? CLASS_NP : CLASS_CPL);
    endcase
  end

  assign take_valid = pick_found;
  assign take_class = pick;

  wire       take = take_valid && take_ready;
  wire       take_p = take && (pick == CLASS_P);
  wire       take_np = take && (pick == CLASS_NP);
  wire       take_cpl = take && (pick == CLASS_CPL);
  wire       ret_p = ret_valid && (ret_class == CLASS_P);
  wire       ret_np = ret_valid && (ret_class == CLASS_NP);
  wire       ret_cpl = ret_valid && (ret_class == CLASS_CPL);

  // --------------------------------------------------------------------------
  // Credit return
  // --------------------------------------------------------------------------
  // Returns from the stream stage and from the transmit port are merged and
  // registered, so they reach the consumed counters a cycle late and stay off
  // the path from the queue heads.
  reg  [1:0] ret_ph_reg;
  reg  [1:0] ret_nph_reg;
  reg        ret_cplh_reg;
  reg  [5:0] ret_pd_reg;
  reg  [4:0] ret_npd_reg;
  reg  [4:0] ret_cpld_reg;

  always @(posedge clk) begin
    if (rst) begin
      ret_ph_reg   <= 2'd0;
      ret_nph_reg  <= 2'd0;
      ret_cplh_reg <= 1'b0;
      ret_pd_reg   <= 6'd0;
      ret_npd_reg  <= 5'd0;
      ret_cpld_reg <= 5'd0;
    end else begin
      ret_ph_reg   <= drop_ph + {1'b0, ret_p && ret_hdr};
      ret_nph_reg  <= drop_nph + {1'b0, ret_np && ret_hdr};
      ret_cplh_reg <= ret_cpl && ret_hdr;
      ret_pd_reg   <= drop_pd + (ret_p ? {1'b0, ret_need} : 6'd0);
      ret_npd_reg  <= ret_np ? ret_need : 5'd0;
      ret_cpld_reg <= ret_cpl ? ret_need : 5'd0;
    end
  end

  // Next consumed counts with and without the grant, formed while the grant
  // is decided, so the grant only selects one.
  wire [ 7:0] ph_kept = ph_used_reg - {6'd0, ret_ph_reg};
  wire [ 7:0] nph_kept = nph_used_reg - {6'd0, ret_nph_reg};
  wire [ 7:0] cplh_kept = cplh_used_reg - {7'd0, ret_cplh_reg};
  wire [11:0] pd_kept = pd_used_reg - {6'd0, ret_pd_reg};
  wire [11:0] npd_kept = npd_used_reg - {7'd0, ret_npd_reg};
  wire [11:0] cpld_kept = cpld_used_reg - {7'd0, ret_cpld_reg};
  wire [ 7:0] ph_taken = ph_kept + 8'd1;
  wire [ 7:0] nph_taken = nph_kept + 8'd1;
  wire [ 7:0] cplh_taken = cplh_kept + 8'd1;
  wire [11:0] pd_taken = pd_kept + {7'd0, p_need};
  wire [11:0] npd_taken = npd_kept + {7'd0, np_need};
  wire [11:0] cpld_taken = cpld_kept + {7'd0, cpl_need};

  always @(posedge clk) begin
    if (rst) begin
      ph_used_reg   <= 8'd0;
      nph_used_reg  <= 8'd0;
      cplh_used_reg <= 8'd0;
      pd_used_reg   <= 12'd0;
      npd_used_reg  <= 12'd0;
      cpld_used_reg <= 12'd0;
      p_taken_reg   <= {SEQ_W{1'b0}};
      last_reg      <= CLASS_CPL;
    end else begin
      if (take) begin
        last_reg <= pick;
      end
      if (take_p) begin
        p_taken_reg <= p_taken_reg + 1'b1;
      end
      ph_used_reg   <= take_p ? ph_taken : ph_kept;
      nph_used_reg  <= take_np ? nph_taken : nph_kept;
      cplh_used_reg <= take_cpl ? cplh_taken : cplh_kept;
      pd_used_reg   <= take_p ? pd_taken : pd_kept;
      npd_used_reg  <= take_np ? npd_taken : npd_kept;
      cpld_used_reg <= take_cpl ? cpld_taken : cpld_kept;
    end
  end

endmodule
