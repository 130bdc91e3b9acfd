// ============================================================================
// spk_tx_stage.v : transmit binding check, key and counter pick
// ============================================================================
`include "spk_defs.vh"

module spk_tx_stage #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter FUNC_N   = `SPK_FUNC_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter TAG_W    = `SPK_TAG_W,
    parameter CTR_W    = `SPK_CTR_W,
    parameter DESC_W   = 265 + FUNC_W + TAG_W
) (
    input  wire                       clk,
    input  wire                       rst,
    // entry taken by the arbiter
    input  wire                       take_valid,
    output wire                       take_ready,
    input  wire [                1:0] take_class,
    input  wire [         FUNC_W-1:0] take_func,
    input  wire [              127:0] take_hdr,
    input  wire                       take_h4,
    input  wire [                6:0] take_len,
    input  wire                       take_tag_report,
    input  wire                       take_bound,
    input  wire [       STREAM_W-1:0] take_stream,
    input  wire                       take_cfg,
    // interface and stream state
    input  wire [         FUNC_N-1:0] if_bound,
    input  wire [FUNC_N*STREAM_W-1:0] if_stream,
    input  wire [         FUNC_N-1:0] if_fence,
    input  wire [       STREAM_N-1:0] stream_active,
    input  wire [       STREAM_N-1:0] stream_failed,
    input  wire [       STREAM_N-1:0] stream_tx_set,
    input  wire [     (1<<KEY_W)-1:0] tx_key_valid,
    input  wire                       tx_ctr_set_valid,
    input  wire [          KEY_W-1:0] tx_ctr_set_key,
    input  wire [          CTR_W-1:0] tx_ctr_set_value,
    // message descriptor to the GCM
    output wire                       gcm_msg_valid,
    input  wire                       gcm_msg_ready,
    output wire [          KEY_W-1:0] gcm_msg_key,
    output wire [               95:0] gcm_msg_iv,
    output wire [                5:0] gcm_msg_aad_bytes,
    output wire [               12:0] gcm_msg_text_bytes,
    output wire                       gcm_msg_decrypt,
    output wire                       gcm_msg_late_discard,
    output wire                       gcm_msg_discard,
    // offered message that still waits, for the key store
    output wire                       key_hold_valid,
    output wire [          KEY_W-1:0] key_hold_key,
    // descriptor to the packer
    output wire                       desc_valid,
    input  wire                       desc_ready,
    output wire [         DESC_W-1:0] desc_data,
    // payload row commands
    output wire                       p_cmd_valid,
    input  wire                       p_cmd_ready,
    output wire                       cpl_cmd_valid,
    input  wire                       cpl_cmd_ready,
    output wire                       cmd_skip,
    output wire [                3:0] cmd_rows,
    // drops
    output wire                       drop_valid,
    output wire [         FUNC_W-1:0] drop_func,
    output wire                       drop_cfg,
    output wire                       ret_valid,
    output wire                       ret_hdr,
    output wire [                1:0] ret_class,
    output wire [                6:0] ret_len,
    input  wire                       rep_room,
    output wire                       rep_valid,
    output wire [          TAG_W-1:0] rep_tag,
    output reg                        tx_sfail_valid,
    output reg  [       STREAM_W-1:0] tx_sfail_stream,
    output reg  [   `SPK_SFAIL_W-1:0] tx_sfail_cause
);

  localparam KEY_N = 1 << KEY_W;
  localparam LOG_NDW = $clog2(DATA_W / 32);
  localparam NDW = DATA_W / 32;
  localparam [7:0] NDW_LESS = NDW[7:0] - 8'd1;
  localparam [7:0] NDW_COUNT = NDW[7:0];
  localparam CLASS_NP = 2'd1;
  localparam CLASS_CPL = 2'd2;

  localparam ACT_DROP = 2'd0;
  localparam ACT_CLEAR = 2'd1;
  localparam ACT_CA = 2'd2;
  localparam ACT_STREAM = 2'd3;

  // --------------------------------------------------------------------------
  // Stage register
  // --------------------------------------------------------------------------
  reg                 b_valid_reg;
  reg  [         1:0] b_class_reg;
  reg  [  FUNC_W-1:0] b_func_reg;
  reg  [       127:0] b_hdr_reg;
  reg                 b_h4_reg;
  reg  [         6:0] b_len_reg;
  reg                 b_tag_report_reg;
  reg                 b_bound_reg;
  reg  [STREAM_W-1:0] b_stream_reg;
  reg                 b_cfg_reg;
  wire                b_done;

  assign take_ready = !b_valid_reg || b_done;

  wire take_fire = take_valid && take_ready;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
    end else if (take_ready) begin
      b_valid_reg <= take_valid;
    end
  end

  always @(posedge clk) begin
    if (take_fire) begin
      b_class_reg      <= take_class;
      b_func_reg       <= take_func;
      b_hdr_reg        <= take_hdr;
      b_h4_reg         <= take_h4;
      b_len_reg        <= take_len;
      b_tag_report_reg <= take_tag_report;
      b_bound_reg      <= take_bound;
      b_stream_reg     <= take_stream;
      b_cfg_reg        <= take_cfg;
    end
  end

  // --------------------------------------------------------------------------
  // Binding check
  // --------------------------------------------------------------------------
  // The recorded stream selects the key, so the stream lookups run in parallel
  // with the function lookup. A mismatch never sends on the stream.
  wire bound_now = if_bound[b_func_reg];
  wire [STREAM_W-1:0] stream_now = if_stream[b_func_reg*STREAM_W+:STREAM_W];
  wire fence_now = if_fence[b_func_reg];
  wire mismatch = (bound_now != b_bound_reg) || (b_bound_reg && (stream_now != b_stream_reg));
  wire is_request = (b_class_reg != CLASS_CPL);
  wire is_mrd = (b_class_reg == CLASS_NP) && b_tag_report_reg;

  wire stream_ok = stream_active[b_stream_reg] && !stream_failed[b_stream_reg];

  // --------------------------------------------------------------------------
  // Key set
  // --------------------------------------------------------------------------
  // The counter table is read for the stream's key set when the arbiter hands
  // over a TLP. The TLP is offered only while that set is still the stream's
  // current one, so the key set and counter are both taken in the cycle of the
  // first offer. A KEYSET in between costs one cycle to read the other set.
  reg              offer_reg;
  reg              read_set_reg;
  wire             live_set = stream_tx_set[b_stream_reg];
  wire             set_wait = b_valid_reg && !offer_reg && (live_set != read_set_reg);
  wire             b_live = b_valid_reg && !set_wait;
  wire             key_set = read_set_reg;
  wire [KEY_W-1:0] key = {b_stream_reg, b_class_reg, key_set};
  wire             key_ok = tx_key_valid[key];
  wire             take_set = stream_tx_set[take_stream];
  wire             read_fire = take_fire || set_wait;
  wire [KEY_W-1:0] read_key = take_fire ? {take_stream, take_class, take_set} :
                                          {b_stream_reg, b_class_reg, live_set};

  always @(posedge clk) begin
    if (read_fire) begin
      read_set_reg <= read_key[0];
    end
  end

  // --------------------------------------------------------------------------
  // Counter table
  // --------------------------------------------------------------------------
  // The table is read when the arbiter hands over a TLP, one cycle before its
  // counter can be assigned, or again after a KEYSET. Writes from then on are
  // forwarded past the read data. The increment of the last counter assigned
  // and a counter start from a key load share the write port. A start waits
  // while an increment writes, and no counter is assigned while a start
  // waits, so it is written within three cycles.
  reg              c_valid_reg;
  reg  [KEY_W-1:0] c_key_reg;
  reg  [CTR_W-1:0] c_ctr_reg;
  reg  [KEY_N-1:0] exhausted_reg;
  wire [CTR_W-1:0] c_ctr_inc = c_ctr_reg + 1'b1;
  wire             c_last = &c_ctr_reg;

  reg              start_wait_reg;
  reg  [KEY_W-1:0] start_key_reg;
  reg  [CTR_W-1:0] start_value_reg;

  wire             start_valid = start_wait_reg || tx_ctr_set_valid;
  wire [KEY_W-1:0] start_key = start_wait_reg ? start_key_reg : tx_ctr_set_key;
  wire [CTR_W-1:0] start_value = start_wait_reg ? start_value_reg : tx_ctr_set_value;

  wire             table_wr_en = c_valid_reg || start_valid;
  wire [KEY_W-1:0] table_wr_key = c_valid_reg ? c_key_reg : start_key;
  wire [CTR_W-1:0] table_wr_data = c_valid_reg ? c_ctr_inc : start_value;

  wire [CTR_W-1:0] table_rd_data;

  spk_ram_1r1w #(
      .WIDTH(CTR_W),
      .DEPTH(KEY_N)
  ) u_ctr_table (
      .clk    (clk),
      .wr_en  (table_wr_en),
      .wr_addr(table_wr_key),
      .wr_data(table_wr_data),
      .rd_en  (read_fire),
      .rd_addr(read_key),
      .rd_data(table_rd_data)
  );

  // Write made with the read, or the last one to the key of the stage TLP.
  // The write with the read is kept whatever its key, so that its key is
  // compared after the handover and not on the arbiter's path.
  reg             forward_valid_reg;
  reg [KEY_W-1:0] forward_key_reg;
  reg [CTR_W-1:0] forward_ctr_reg;

  wire forward_take = table_wr_en && (table_wr_key == key);

  always @(posedge clk) begin
    if (rst) begin
      forward_valid_reg <= 1'b0;
    end else if (read_fire) begin
      forward_valid_reg <= table_wr_en;
    end else if (forward_take) begin
      forward_valid_reg <= 1'b1;
    end
    if (read_fire || forward_take) begin
      forward_key_reg <= table_wr_key;
      forward_ctr_reg <= table_wr_data;
    end
  end

  // A waiting start is also forwarded, ahead of every other value.
  reg [CTR_W-1:0] ctr;
  reg ctr_exhausted;

  always @* begin
    ctr           = (forward_valid_reg && (forward_key_reg == key)) ? forward_ctr_reg : table_rd_data;
    ctr_exhausted = exhausted_reg[key];
    if (c_valid_reg && (c_key_reg == key)) begin
      ctr           = c_ctr_inc;
      ctr_exhausted = c_last;
    end
    if (start_valid && (start_key == key)) begin
      ctr           = start_value;
      ctr_exhausted = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  // A message offered to the GCM keeps its decision, key set and counter until
  // it is taken, because an offer is never withdrawn. A fence that rises
  // meanwhile turns the request into a discard TLP at the transmit port.
  reg [1:0] action;
  reg       fail_key;
  reg       fail_exhausted;

  always @* begin
    fail_key       = 1'b0;
    fail_exhausted = 1'b0;
    if (offer_reg) begin
      action = ACT_STREAM;
    end else if (mismatch && is_request) begin
      action = ACT_DROP;
    end else if (mismatch && b_cfg_reg) begin
      action = ACT_CLEAR;
    end else if (mismatch) begin
      action = ACT_CA;
    end else if (is_request && fence_now) begin
      action = ACT_DROP;
    end else if (!b_bound_reg) begin
      action = ACT_CLEAR;
    end else if (!stream_ok) begin
      action = ACT_DROP;
    end else if (!key_ok) begin
      action   = ACT_DROP;
      fail_key = 1'b1;
    end else if (ctr_exhausted) begin
      action         = ACT_DROP;
      fail_exhausted = 1'b1;
    end else begin
      action = ACT_STREAM;
    end
  end

  // Only the quotient bits of the rounded length are used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] rows_round = {1'b0, b_len_reg} + NDW_LESS;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] rows = rows_round[LOG_NDW+3:LOG_NDW];
  wire       has_rows = (b_len_reg != 7'd0);
  wire       cmd_ready = (b_class_reg == CLASS_CPL) ? cpl_cmd_ready : p_cmd_ready;
  wire       cmd_ok = !has_rows || cmd_ready;
  wire       sends = (action != ACT_DROP);
  wire       drop_ok = !is_mrd || rep_room;

  wire commit;

  assign b_done = b_live && cmd_ok && (sends ? desc_ready : drop_ok) &&
                  ((action != ACT_STREAM) || commit);

  // --------------------------------------------------------------------------
  // Message descriptor
  // --------------------------------------------------------------------------
  wire [ 7:0] stream_byte = {{(8 - STREAM_W) {1'b0}}, b_stream_reg};
  wire [31:0] prefix_dw0 = {8'h00, b_class_reg, key_set, 5'd0, stream_byte, `SPK_PREFIX_TYPE};
  reg  [CTR_W-1:0] offer_ctr_reg;
  wire [CTR_W-1:0] msg_ctr = offer_reg ? offer_ctr_reg : ctr;
  wire [     63:0] ctr_wide = {{(64 - CTR_W) {1'b0}}, msg_ctr};
  wire [31:0] ctr_dw1 = {ctr_wide[39:32], ctr_wide[47:40], ctr_wide[55:48], ctr_wide[63:56]};
  wire [31:0] ctr_dw2 = {ctr_wide[7:0], ctr_wide[15:8], ctr_wide[23:16], ctr_wide[31:24]};

  // A first offer also waits for a counter start that would have to wait
  // behind the last increment, so no start waits while a message is offered.
  wire offer_new = b_live && (action == ACT_STREAM) && cmd_ok && desc_ready &&
                   !start_wait_reg && !(c_valid_reg && tx_ctr_set_valid);

  assign gcm_msg_valid        = offer_reg || offer_new;
  assign gcm_msg_key          = key;
  assign gcm_msg_iv           = {ctr_dw2, ctr_dw1, prefix_dw0};
  assign gcm_msg_aad_bytes    = b_h4_reg ? 6'd20 : 6'd16;
  assign gcm_msg_text_bytes   = {4'd0, b_len_reg, 2'b00};
  assign gcm_msg_decrypt      = 1'b0;
  assign gcm_msg_late_discard = is_request;
  assign gcm_msg_discard      = 1'b0;

  assign commit = gcm_msg_valid && gcm_msg_ready;

  always @(posedge clk) begin
    if (rst) begin
      offer_reg <= 1'b0;
    end else begin
      offer_reg <= gcm_msg_valid && !gcm_msg_ready;
    end
    if (!offer_reg) begin
      offer_ctr_reg <= ctr;
    end
  end

  // The key store keeps the rows of this key until the GCM takes the message.
  assign key_hold_valid = offer_reg;
  assign key_hold_key   = key;

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg    <= 1'b0;
      exhausted_reg  <= {KEY_N{1'b0}};
      start_wait_reg <= 1'b0;
    end else begin
      c_valid_reg <= commit;
      if (c_valid_reg && !(start_valid && (start_key == c_key_reg))) begin
        exhausted_reg[c_key_reg] <= c_last;
      end
      if (tx_ctr_set_valid) begin
        exhausted_reg[tx_ctr_set_key] <= 1'b0;
      end
      start_wait_reg <= start_valid && c_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (commit) begin
      c_key_reg <= key;
      c_ctr_reg <= msg_ctr;
    end
    if (tx_ctr_set_valid) begin
      start_key_reg   <= tx_ctr_set_key;
      start_value_reg <= tx_ctr_set_value;
    end
  end

  // --------------------------------------------------------------------------
  // Completer abort in clear
  // --------------------------------------------------------------------------
  // A completion whose binding changed leaves without data and with status CA,
  // except a completion of a configuration request, which leaves in the clear
  // as it is.
  wire [127:0] ca_hdr = {
    b_hdr_reg[127:56],
    `SPK_CPL_CA,
    b_hdr_reg[52:32],
    8'h00,
    b_hdr_reg[23:18],
    2'b00,
    b_hdr_reg[15:8],
    3'b000,
    `SPK_TYPE_CPL
  };

  // --------------------------------------------------------------------------
  // Beat layout for the packer
  // --------------------------------------------------------------------------
  // The packer's beat decision has no time for adders, so the layout of each
  // TLP is worked out here for its clear and stream forms from the stage
  // registers, and the action only selects one.
  localparam LAYOUT_W = 23;

  function automatic [LAYOUT_W-1:0] layout;
    input       stream;
    input       h4;
    input [6:0] len;
    reg   [3:0] poff;
    reg   [7:0] pend;
    reg   [7:0] last;
    begin
      poff   = (stream ? 4'd3 : 4'd0) + (h4 ? 4'd4 : 4'd3);
      pend   = {4'd0, poff} + {1'b0, len};
      last   = pend + (stream ? 8'd3 : 8'hFF);
      layout = {stream && (pend < 8'd8), last < 8'd8, last < NDW_COUNT, last, pend, poff};
    end
  endfunction

  wire [LAYOUT_W-1:0] clear_layout = layout(1'b0, b_h4_reg, b_len_reg);
  wire [LAYOUT_W-1:0] stream_layout = layout(1'b1, b_h4_reg, b_len_reg);
  localparam [LAYOUT_W-1:0] CA_LAYOUT = {1'b0, 1'b1, 1'b1, 8'd2, 8'd3, 4'd3};

  wire to_stream = (action == ACT_STREAM);
  wire [LAYOUT_W-1:0] out_layout = to_stream ? stream_layout :
                                   ((action == ACT_CA) ? CA_LAYOUT : clear_layout);
  wire [3:0] out_rows = (action == ACT_CA) ? 4'd0 : rows;
  wire [127:0] out_hdr = (action == ACT_CA) ? ca_hdr : b_hdr_reg;
  wire [6:0] out_len = (action == ACT_CA) ? 7'd0 : b_len_reg;
  wire out_h4 = (action == ACT_CA) ? 1'b0 : b_h4_reg;

  // A configuration completion released in the clear is marked unbound, so
  // that the packer and the output treat it as any clear TLP.
  wire cfg_release = !offer_reg && mismatch && b_cfg_reg;
  wire out_bound = b_bound_reg && !cfg_release;

  assign desc_valid = b_live && sends && cmd_ok && ((action != ACT_STREAM) || commit);
  assign desc_data = {
    b_cfg_reg,
    out_rows,
    out_layout,
    out_bound,
    b_hdr_reg[48+:TAG_W],
    is_mrd,
    b_func_reg,
    ctr_dw2,
    ctr_dw1,
    prefix_dw0,
    out_hdr,
    out_len,
    out_h4,
    b_class_reg,
    to_stream
  };

  // --------------------------------------------------------------------------
  // Row commands
  // --------------------------------------------------------------------------
  wire cmd_fire = b_live && has_rows && (sends ? desc_ready : drop_ok) &&
                  ((action != ACT_STREAM) || commit);
  assign p_cmd_valid   = cmd_fire && (b_class_reg != CLASS_CPL);
  assign cpl_cmd_valid = cmd_fire && (b_class_reg == CLASS_CPL);
  assign cmd_skip      = !sends || (action == ACT_CA);
  assign cmd_rows      = rows;

  // --------------------------------------------------------------------------
  // Drops, credit return, tag report, stream failure
  // --------------------------------------------------------------------------
  wire dropped = b_done && !sends;

  assign drop_valid = dropped;
  assign drop_func  = b_func_reg;
  assign drop_cfg   = b_cfg_reg;
  // A completer abort sent without its data gives the data credits back.
  assign ret_valid  = dropped || (b_done && (action == ACT_CA));
  assign ret_hdr    = dropped;
  assign ret_class  = b_class_reg;
  assign ret_len    = b_len_reg;
  assign rep_valid  = dropped && is_mrd;
  assign rep_tag    = b_hdr_reg[48+:TAG_W];

  always @(posedge clk) begin
    if (rst) begin
      tx_sfail_valid <= 1'b0;
    end else begin
      tx_sfail_valid <= dropped && (fail_key || fail_exhausted);
    end
  end

  always @(posedge clk) begin
    tx_sfail_stream <= b_stream_reg;
    tx_sfail_cause  <= fail_key ? `SPK_SFAIL_KEY : `SPK_SFAIL_EXHAUST;
  end

endmodule
