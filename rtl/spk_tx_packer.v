// ============================================================================
// spk_tx_packer.v : transmit beat assembly toward the GCM
// ============================================================================
module spk_tx_packer #(
    parameter DATA_W    = 512,
    parameter SEG_N     = 2,
    parameter FUNC_W    = 6,
    parameter TAG_W     = 7,
    parameter DESC_W    = 265 + FUNC_W + TAG_W,
    parameter OUT_DEPTH = 32,
    parameter SIDE_W    = SEG_N * (19 + 2 * FUNC_W + TAG_W) + (DATA_W / 32) * 3 + 1
) (
    input  wire                        clk,
    input  wire                        rst,
    // descriptors from the stream stage
    input  wire                        desc_valid,
    output wire                        desc_ready,
    input  wire [          DESC_W-1:0] desc_data,
    input  wire                        desc_next_valid,
    output wire                        desc_next_ready,
    input  wire [          DESC_W-1:0] desc_next_data,
    // payload rows
    input  wire                        p_row_valid,
    output wire                        p_row_ready,
    input  wire [          DATA_W-1:0] p_row_data,
    input  wire                        cpl_row_valid,
    output wire                        cpl_row_ready,
    input  wire [          DATA_W-1:0] cpl_row_data,
    // one output slot freed
    input  wire                        slot_free,
    // beats to the GCM
    output wire                        gcm_beat_valid,
    input  wire                        gcm_beat_ready,
    output wire [          DATA_W-1:0] gcm_beat_data,
    output wire [        DATA_W/8-1:0] gcm_beat_aad_mask,
    output wire [        DATA_W/8-1:0] gcm_beat_text_mask,
    output wire                        gcm_beat_sop,
    output wire [$clog2(DATA_W/8)-1:0] gcm_beat_sop_byte,
    // framing of each accepted beat
    output wire                        side_valid,
    output wire [          SIDE_W-1:0] side_data
);

  localparam NDW = DATA_W / 32;
  localparam LOG_NDW = $clog2(NDW);
  localparam SB_W = $clog2(DATA_W / 8);
  localparam CLASS_NP = 2'd1;
  localparam CLASS_CPL = 2'd2;
  localparam SEG_SIDE_W = 19 + 2 * FUNC_W + TAG_W;
  localparam [SB_W-1:0] SOP_BYTE0 = 8;
  localparam SOP_OFFSET1 = 40 % (DATA_W / 8);
  localparam [SB_W-1:0] SOP_BYTE1 = SOP_OFFSET1[SB_W-1:0];
  localparam CREDIT_W = $clog2(OUT_DEPTH) + 1;

  // descriptor fields
  localparam D_STREAM = 0;
  localparam D_CLASS = 1;
  localparam D_LEN = 4;
  localparam D_HDR = 11;
  localparam D_PDW0 = 139;
  localparam D_CDW1 = 171;
  localparam D_CDW2 = 203;
  localparam D_FUNC = 235;
  localparam D_TREP = 235 + FUNC_W;
  localparam D_TAG = 236 + FUNC_W;
  localparam D_BOUND = 236 + FUNC_W + TAG_W;
  localparam D_POFF = 237 + FUNC_W + TAG_W;
  localparam D_PEND = D_POFF + 4;
  localparam D_LAST = D_POFF + 12;
  localparam D_ONE = D_POFF + 20;
  localparam D_FITS = D_POFF + 21;
  localparam D_TAG8 = D_POFF + 22;
  localparam D_ROWS = D_POFF + 23;
  localparam D_CFG = D_POFF + 27;

  integer p;
  integer s;

  // --------------------------------------------------------------------------
  // Current TLP
  // --------------------------------------------------------------------------
  reg cur_valid_reg;
  reg [DESC_W-1:0] cur_desc_reg;
  reg [3:0] cur_beat_reg;
  reg cur_half_reg;
  reg [3:0] cur_last_beat_reg;
  reg [LOG_NDW-1:0] cur_end_pos_reg;
  reg [DATA_W-1:0] carry_reg;
  reg [CREDIT_W-1:0] credit_reg;

  // A continues or starts at DW 0; B may start at DW 8 behind it, and is the
  // descriptor after A when A starts in this beat.
  wire [DESC_W-1:0] a_desc = cur_valid_reg ? cur_desc_reg : desc_data;
  wire a_active = cur_valid_reg || desc_valid;
  wire [3:0] a_beat = cur_valid_reg ? cur_beat_reg : 4'd0;
  wire a_half = cur_valid_reg ? cur_half_reg : 1'b0;
  wire [DESC_W-1:0] b_desc = cur_valid_reg ? desc_data : desc_next_data;
  wire b_valid = cur_valid_reg ? desc_valid : desc_next_valid;

  // --------------------------------------------------------------------------
  // Per-TLP geometry
  // --------------------------------------------------------------------------
  // The layout comes with the descriptor. A TLP that starts in this beat
  // starts at DW 0 and takes its end from there, and a continuing one keeps
  // its end in registers.
  wire a_stream = a_desc[D_STREAM];
  wire [3:0] a_poff = a_desc[D_POFF+:4];
  wire [7:0] a_pend = a_desc[D_PEND+:8];
  wire [7:0] a_last = a_desc[D_LAST+:8];
  wire [4:0] a_start = a_half ? 5'd8 : 5'd0;
  wire [4:0] a_rot = a_start + {1'b0, a_poff};
  wire a_finish = cur_valid_reg ? (cur_beat_reg == cur_last_beat_reg) : desc_data[D_ONE];
  wire [LOG_NDW-1:0] a_end_pos = cur_valid_reg ? cur_end_pos_reg : desc_data[D_LAST+:LOG_NDW];
  wire a_pop = a_active && (a_beat < a_desc[D_ROWS+:4]);
  wire a_cpl = (a_desc[D_CLASS+:2] == CLASS_CPL);
  wire a_row_valid = a_cpl ? cpl_row_valid : p_row_valid;
  wire [9:0] a_beat_base = {6'd0, a_beat} << LOG_NDW;
  wire signed [9:0] a_base = $signed(a_beat_base - {5'd0, a_start});

  wire b_stream = b_desc[D_STREAM];
  wire [6:0] b_len = b_desc[D_LEN+:7];
  wire [3:0] b_poff = b_desc[D_POFF+:4];
  wire [7:0] b_pend = b_desc[D_PEND+:8];
  wire [7:0] b_last = b_desc[D_LAST+:8];
  wire [4:0] b_rot = 5'd8 + {1'b0, b_poff};
  wire b_cpl = (b_desc[D_CLASS+:2] == CLASS_CPL);
  wire b_row_valid = b_cpl ? cpl_row_valid : p_row_valid;
  wire b_finish = b_desc[D_FITS];
  // The top bit is only needed in the large build.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] b_last_pos = b_last + 8'd8;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Beat control
  // --------------------------------------------------------------------------
  reg beat_valid_reg;
  wire beat_load = !beat_valid_reg || gcm_beat_ready;
  wire credit_ok = (credit_reg != {CREDIT_W{1'b0}});

  // A second TLP starts at DW 8 when the first ends in segment 0. Only one
  // row is read per beat, so one of the two must carry no payload row here.
  // Only one tag may be placed per beat, so a stream TLP whose tag starts in
  // this beat does not follow a stream TLP ending here.
  wire b_tag_here = b_desc[D_TAG8];
  wire b_start = (SEG_N > 1) && a_active && a_finish && !a_end_pos[LOG_NDW-1] && b_valid &&
                 ((b_len == 7'd0) || (!a_pop && b_row_valid)) && !(a_stream && b_tag_here);
  wire b_pop = b_start && (b_len != 7'd0);

  wire advance = beat_load && credit_ok && a_active && (!a_pop || a_row_valid);
  wire b_go = advance && b_start;

  wire pop_cpl = advance && ((a_pop && a_cpl) || (b_pop && b_cpl));
  wire pop_p = advance && ((a_pop && !a_cpl) || (b_pop && !b_cpl));

  assign p_row_ready     = pop_p;
  assign cpl_row_ready   = pop_cpl;
  assign desc_ready      = advance && (!cur_valid_reg || b_go);
  assign desc_next_ready = advance && !cur_valid_reg && b_go;

  // --------------------------------------------------------------------------
  // Payload rotation
  // --------------------------------------------------------------------------
  wire [4:0] rot = a_pop ? a_rot : b_rot;
  wire [DATA_W-1:0] row = (a_pop ? a_cpl : b_cpl) ? cpl_row_data : p_row_data;
  // The rotated row is the upper half of the doubled row shifted left, so the
  // lower half is left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DATA_W-1:0] row_twice = {row, row} << {rot, 5'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [DATA_W-1:0] row_rot = row_twice[2*DATA_W-1:DATA_W];

  // --------------------------------------------------------------------------
  // Beat contents
  // --------------------------------------------------------------------------
  // The head is padded to eight DW so that every three-bit index is in range.
  wire [255:0] a_head = a_stream ?
      {32'd0, a_desc[D_HDR+:128], a_desc[D_PDW0+:32], a_desc[D_CDW2+:32], a_desc[D_CDW1+:32]} :
      {128'd0, a_desc[D_HDR+:128]};
  wire [255:0] b_head = b_stream ?
      {32'd0, b_desc[D_HDR+:128], b_desc[D_PDW0+:32], b_desc[D_CDW2+:32], b_desc[D_CDW1+:32]} :
      {128'd0, b_desc[D_HDR+:128]};

  reg [DATA_W-1:0] data;
  reg [DATA_W/8-1:0] aad_mask;
  reg [DATA_W/8-1:0] text_mask;
  reg [NDW-1:0] tag_here;
  reg [2*NDW-1:0] tag_index;
  reg signed [9:0] ta;
  reg signed [9:0] tb;

  always @* begin
    data      = {DATA_W{1'b0}};
    aad_mask  = {(DATA_W / 8) {1'b0}};
    text_mask = {(DATA_W / 8) {1'b0}};
    tag_here  = {NDW{1'b0}};
    tag_index = {(2 * NDW) {1'b0}};
    for (p = 0; p < NDW; p = p + 1) begin
      ta = a_base + p[9:0];
      tb = $signed(p[9:0]) - 10'sd8;
      if (a_active && (ta >= 0) && (ta <= $signed({2'b00, a_last}))) begin
        if (ta < $signed({6'd0, a_poff})) begin
          data[32*p+:32]   = a_head[32*ta[2:0]+:32];
          aad_mask[4*p+:4] = {4{a_stream && (ta >= 2)}};
        end else if (ta < $signed({2'b00, a_pend})) begin
          data[32*p+:32] = (p >= a_rot) ? row_rot[32*p+:32] : carry_reg[32*p+:32];
          text_mask[4*p+:4] = {4{a_stream}};
        end else begin
          tag_here[p] = 1'b1;
          tag_index[2*p+:2] = ta[1:0] - a_pend[1:0];
        end
      end else if (b_start && (tb >= 0) && (tb <= $signed({2'b00, b_last}))) begin
        if (tb < $signed({6'd0, b_poff})) begin
          data[32*p+:32]   = b_head[32*tb[2:0]+:32];
          aad_mask[4*p+:4] = {4{b_stream && (tb >= 2)}};
        end else if (tb < $signed({2'b00, b_pend})) begin
          data[32*p+:32] = row_rot[32*p+:32];
          text_mask[4*p+:4] = {4{b_stream}};
        end else begin
          tag_here[p] = 1'b1;
          tag_index[2*p+:2] = tb[1:0] - b_pend[1:0];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Framing per segment
  // --------------------------------------------------------------------------
  wire                        a_starts = (a_beat == 4'd0);
  wire                        a_start_seg = a_half;
  wire                        a_end_seg = (SEG_N > 1) ? a_end_pos[LOG_NDW-1] : 1'b0;

  reg  [SEG_N*SEG_SIDE_W-1:0] seg_side;
  reg                         sop_any;
  reg  [            SB_W-1:0] sop_byte;
  reg                         seg_sop;
  reg                         seg_eop;
  reg  [                 2:0] seg_ptr;
  reg  [          DESC_W-1:0] seg_start_desc;
  reg  [          FUNC_W-1:0] seg_end_func;
  reg                         seg_end_cfg;
  reg                         seg_stream;

  always @* begin
    seg_side = {(SEG_N * SEG_SIDE_W) {1'b0}};
    sop_any  = 1'b0;
    sop_byte = {SB_W{1'b0}};
    for (s = 0; s < SEG_N; s = s + 1) begin
      seg_sop        = 1'b0;
      seg_eop        = 1'b0;
      seg_ptr        = 3'd0;
      seg_start_desc = a_desc;
      seg_end_func   = a_desc[D_FUNC+:FUNC_W];
      seg_end_cfg    = a_desc[D_CFG];
      if (a_starts && (a_start_seg == s[0])) begin
        seg_sop = 1'b1;
      end
      if (a_finish && (a_end_seg == s[0])) begin
        seg_eop = 1'b1;
        seg_ptr = a_end_pos[2:0];
      end
      if ((s == 1) && b_start) begin
        seg_sop        = 1'b1;
        seg_start_desc = b_desc;
        if (b_finish) begin
          seg_eop      = 1'b1;
          seg_ptr      = b_last[2:0];
          seg_end_func = b_desc[D_FUNC+:FUNC_W];
          seg_end_cfg  = b_desc[D_CFG];
        end
      end
      seg_stream = seg_sop && seg_start_desc[D_STREAM];
      if (seg_stream) begin
        sop_any  = 1'b1;
        sop_byte = (s == 1) ? SOP_BYTE1 : SOP_BYTE0;
      end
      seg_side[s*SEG_SIDE_W+:SEG_SIDE_W] = {
        seg_end_cfg,
        seg_start_desc[D_LEN+:7],
        seg_start_desc[D_CLASS+:2] == CLASS_NP,
        seg_end_func,
        seg_start_desc[D_BOUND],
        seg_start_desc[D_TAG+:TAG_W],
        seg_start_desc[D_TREP],
        seg_start_desc[D_FUNC+:FUNC_W],
        seg_sop && (seg_start_desc[D_CLASS+:2] != CLASS_CPL),
        seg_stream,
        (seg_start_desc[D_LEN+:7] != 7'd0),
        seg_ptr,
        seg_eop,
        seg_sop
      };
    end
  end

  // --------------------------------------------------------------------------
  // State update
  // --------------------------------------------------------------------------
  reg  [  DATA_W-1:0] beat_data_reg;
  reg  [DATA_W/8-1:0] beat_aad_reg;
  reg  [DATA_W/8-1:0] beat_text_reg;
  reg                 beat_sop_reg;
  reg  [    SB_W-1:0] beat_sop_byte_reg;
  reg  [  SIDE_W-1:0] beat_side_reg;

  wire                beat_take = beat_valid_reg && gcm_beat_ready;

  always @(posedge clk) begin
    if (rst) begin
      cur_valid_reg     <= 1'b0;
      cur_beat_reg      <= 4'd0;
      cur_half_reg      <= 1'b0;
      cur_last_beat_reg <= 4'd0;
      cur_end_pos_reg   <= {LOG_NDW{1'b0}};
      beat_valid_reg    <= 1'b0;
      credit_reg        <= OUT_DEPTH[CREDIT_W-1:0];
    end else begin
      if (beat_load) begin
        beat_valid_reg <= advance;
      end
      credit_reg <= credit_reg - {{(CREDIT_W - 1) {1'b0}}, advance} +
          {{(CREDIT_W - 1) {1'b0}}, slot_free};
      if (advance) begin
        if (!a_finish) begin
          cur_valid_reg <= 1'b1;
          cur_beat_reg  <= a_beat + 4'd1;
          cur_half_reg  <= a_half;
          if (!cur_valid_reg) begin
            cur_last_beat_reg <= a_last[LOG_NDW+3:LOG_NDW];
            cur_end_pos_reg   <= a_last[LOG_NDW-1:0];
          end
        end else if (b_go && !b_finish) begin
          cur_valid_reg     <= 1'b1;
          cur_beat_reg      <= 4'd1;
          cur_half_reg      <= 1'b1;
          cur_last_beat_reg <= b_last_pos[LOG_NDW+3:LOG_NDW];
          cur_end_pos_reg   <= b_last_pos[LOG_NDW-1:0];
        end else begin
          cur_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      if (!a_finish) begin
        cur_desc_reg <= a_desc;
      end else if (b_go) begin
        cur_desc_reg <= b_desc;
      end
      if (a_pop || b_pop) begin
        carry_reg <= row_rot;
      end
      beat_data_reg     <= data;
      beat_aad_reg      <= aad_mask;
      beat_text_reg     <= text_mask;
      beat_sop_reg      <= sop_any;
      beat_sop_byte_reg <= sop_byte;
      beat_side_reg     <= {a_stream && a_finish, tag_index, tag_here, seg_side};
    end
  end

  assign gcm_beat_valid     = beat_valid_reg;
  assign gcm_beat_data      = beat_data_reg;
  assign gcm_beat_aad_mask  = beat_aad_reg;
  assign gcm_beat_text_mask = beat_text_reg;
  assign gcm_beat_sop       = beat_sop_reg;
  assign gcm_beat_sop_byte  = beat_sop_byte_reg;
  assign side_valid         = beat_take;
  assign side_data          = beat_side_reg;

endmodule
