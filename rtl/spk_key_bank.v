// ============================================================================
// spk_key_bank.v : key SRAMs, write waves and zeroization
// ============================================================================
module spk_key_bank #(
    parameter STREAM_N = 16,
    parameter STREAM_W = 4,
    parameter KEY_W    = 7,
    parameter CTR_W    = 64
) (
    input wire clk,
    input wire rst,

    // key load
    input  wire             load_clear,
    input  wire [KEY_W-1:0] load_clear_key,
    input  wire             load_req,
    output wire             load_grant,
    input  wire [KEY_W-1:0] load_key,
    input  wire [CTR_W-1:0] load_ctr,
    input  wire [   1919:0] load_rk,
    input  wire [   1023:0] load_h,

    // zeroization, one bit per stream
    input  wire [STREAM_N-1:0] zero_req,
    output wire                zero_busy,

    // key of a message admitted but not yet reading its rows
    input wire             hold_valid,
    input wire [KEY_W-1:0] hold_key,

    // datapath reads
    input  wire [          14:0] rk_rd_en,
    input  wire [  15*KEY_W-1:0] rk_rd_key,
    output wire [    15*128-1:0] rk_rd_data,
    input  wire                  h_rd_en,
    input  wire [     KEY_W-1:0] h_rd_key,
    output wire [     8*128-1:0] h_rd_data,
    output wire                  gap_req,
    input  wire                  gap_grant,
    output wire [(1<<KEY_W)-1:0] key_valid,

    // counter start
    output wire             ctr_set_valid,
    output wire [KEY_W-1:0] ctr_set_key,
    output wire [CTR_W-1:0] ctr_set_value,

    // row writes, for the checker
    output wire [        14:0] rk_wr_en,
    output wire [15*KEY_W-1:0] rk_wr_key,
    output wire [        14:0] rk_wr_zero,
    output wire                h_wr_en,
    output wire [   KEY_W-1:0] h_wr_key,
    output wire                h_wr_zero
);

  localparam KEY_N = 1 << KEY_W;
  localparam STAGE_N = 15;
  localparam LAST_STAGE = 14;
  localparam POWER_N = 8;
  localparam SLOT_W = KEY_W - STREAM_W;
  localparam SLOT_N = 1 << SLOT_W;

  // --------------------------------------------------------------------------
  // Wave start
  // --------------------------------------------------------------------------
  // A grant starts one wave. A pending load goes ahead of zeroization.
  // The request is withdrawn while a message that was admitted with the wave's
  // key still waits for the GCM, because that message has not read its rows
  // yet and must finish with the old key.
  reg                 sweep_active_reg;
  reg  [STREAM_W-1:0] sweep_stream_reg;
  reg  [  SLOT_W-1:0] sweep_slot_reg;

  wire                wave_start = gap_grant && gap_req;
  wire                wave_load = load_req;
  wire [   KEY_W-1:0] wave_key = wave_load ? load_key : {sweep_stream_reg, sweep_slot_reg};
  wire                wave_held = hold_valid && (hold_key == wave_key);
  wire                zero_start = wave_start && !wave_load;

  assign gap_req    = (load_req || sweep_active_reg) && !wave_held;
  assign load_grant = wave_start && wave_load;

  // --------------------------------------------------------------------------
  // Wave pipeline
  // --------------------------------------------------------------------------
  // Stage k of a wave that started at cycle g writes round-key SRAM k at g+k.
  reg [STAGE_N-1:1] pipe_valid_reg;
  reg [STAGE_N-1:1] pipe_zero_reg;
  reg [  KEY_W-1:0] pipe_key_reg   [1:STAGE_N-1];

  integer stage;
  always @(posedge clk) begin
    if (rst) begin
      pipe_valid_reg <= {(STAGE_N - 1) {1'b0}};
      pipe_zero_reg  <= {(STAGE_N - 1) {1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[STAGE_N-2:1], wave_start};
      pipe_zero_reg  <= {pipe_zero_reg[STAGE_N-2:1], zero_start};
    end
  end

  always @(posedge clk) begin
    pipe_key_reg[1] <= wave_key;
    for (stage = 2; stage < STAGE_N; stage = stage + 1) begin
      pipe_key_reg[stage] <= pipe_key_reg[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Load wave in flight
  // --------------------------------------------------------------------------
  // A zeroization that covers the key kills the wave. Its rows are still
  // written and later overwritten by the zero wave, and the key stays invalid.
  reg                 load_live_reg;
  reg                 load_live_next;
  reg  [   KEY_W-1:0] live_key_reg;
  wire [STREAM_W-1:0] live_stream = live_key_reg[KEY_W-1:SLOT_W];
  wire [STREAM_W-1:0] load_stream = load_key[KEY_W-1:SLOT_W];
  wire                load_finish = pipe_valid_reg[LAST_STAGE] && !pipe_zero_reg[LAST_STAGE];
  wire                load_done = load_finish && load_live_reg && !zero_req[live_stream];

  always @(*) begin
    load_live_next = load_live_reg;
    if (load_finish || zero_req[live_stream]) begin
      load_live_next = 1'b0;
    end
    if (load_grant && !zero_req[load_stream]) begin
      load_live_next = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      load_live_reg <= 1'b0;
    end else begin
      load_live_reg <= load_live_next;
    end
  end

  always @(posedge clk) begin
    if (load_grant) begin
      live_key_reg <= load_key;
    end
  end

  // --------------------------------------------------------------------------
  // Zeroization sweep
  // --------------------------------------------------------------------------
  // Each requested stream is swept once, all SLOT_N keys in turn, one wave
  // per key. A request that arrives during its own sweep sweeps it again.
  reg [STREAM_N-1:0] pend_reg;
  reg [STREAM_N-1:0] pick_onehot;
  reg [STREAM_W-1:0] pick_stream;

  integer stream;
  always @(*) begin
    pick_onehot = {STREAM_N{1'b0}};
    pick_stream = {STREAM_W{1'b0}};
    for (stream = STREAM_N - 1; stream >= 0; stream = stream - 1) begin
      if (pend_reg[stream]) begin
        pick_onehot = {STREAM_N{1'b0}};
        pick_onehot[stream] = 1'b1;
        pick_stream = stream[STREAM_W-1:0];
      end
    end
  end

  wire pick = !sweep_active_reg && (|pend_reg);
  wire sweep_last = zero_start && (sweep_slot_reg == SLOT_N - 1);

  always @(posedge clk) begin
    if (rst) begin
      pend_reg         <= {STREAM_N{1'b1}};
      sweep_active_reg <= 1'b0;
      sweep_stream_reg <= {STREAM_W{1'b0}};
      sweep_slot_reg   <= {SLOT_W{1'b0}};
    end else begin
      pend_reg <= (pend_reg & ~(pick ? pick_onehot : {STREAM_N{1'b0}})) | zero_req;
      if (pick) begin
        sweep_active_reg <= 1'b1;
        sweep_stream_reg <= pick_stream;
        sweep_slot_reg   <= {SLOT_W{1'b0}};
      end else if (zero_start) begin
        sweep_slot_reg <= sweep_slot_reg + 1'b1;
        if (sweep_last) begin
          sweep_active_reg <= 1'b0;
        end
      end
    end
  end

  assign zero_busy = (|pend_reg) || sweep_active_reg || (|(pipe_valid_reg & pipe_zero_reg));

  // --------------------------------------------------------------------------
  // Valid bits
  // --------------------------------------------------------------------------
  // Cleared when a load or zeroization starts, set after the last row of a
  // live load wave. A clear in the same cycle wins.
  reg  [KEY_N-1:0] valid_reg;
  wire [KEY_N-1:0] valid_clear;
  wire [KEY_N-1:0] valid_set;

  genvar key;
  generate
    for (key = 0; key < KEY_N; key = key + 1) begin : g_valid
      localparam [KEY_W-1:0] KEY_INDEX = key;
      assign valid_clear[key] = zero_req[key>>SLOT_W] || (load_clear && load_clear_key == KEY_INDEX);
      assign valid_set[key] = load_done && live_key_reg == KEY_INDEX;
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {KEY_N{1'b0}};
    end else begin
      valid_reg <= (valid_reg | valid_set) & ~valid_clear;
    end
  end

  assign key_valid = valid_reg;

  // --------------------------------------------------------------------------
  // Counter start
  // --------------------------------------------------------------------------
  reg             ctr_set_valid_reg;
  reg [KEY_W-1:0] ctr_set_key_reg;
  reg [CTR_W-1:0] ctr_set_value_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctr_set_valid_reg <= 1'b0;
    end else begin
      ctr_set_valid_reg <= load_done;
    end
  end

  // Value taken at the grant, because the load engine may accept the next key
  // as soon as the last row is written
  always @(posedge clk) begin
    if (load_grant) begin
      ctr_set_value_reg <= load_ctr;
    end
    if (load_done) begin
      ctr_set_key_reg <= live_key_reg;
    end
  end

  assign ctr_set_valid = ctr_set_valid_reg;
  assign ctr_set_key   = ctr_set_key_reg;
  assign ctr_set_value = ctr_set_value_reg;

  // --------------------------------------------------------------------------
  // Round-key SRAMs
  // --------------------------------------------------------------------------
  genvar rk_index;
  generate
    for (rk_index = 0; rk_index < STAGE_N; rk_index = rk_index + 1) begin : g_rk
      wire             write;
      wire             zero;
      wire [KEY_W-1:0] write_key;
      wire [KEY_W-1:0] read_key = rk_rd_key[KEY_W*rk_index+:KEY_W];

      if (rk_index == 0) begin : g_first
        assign write     = wave_start;
        assign zero      = zero_start;
        assign write_key = wave_key;
      end else begin : g_later
        assign write     = pipe_valid_reg[rk_index];
        assign zero      = pipe_zero_reg[rk_index];
        assign write_key = pipe_key_reg[rk_index];
      end

      spk_ram_sp #(
          .WIDTH(128),
          .DEPTH(KEY_N)
      ) u_ram (
          .clk  (clk),
          .en   (write || rk_rd_en[rk_index]),
          .we   (write),
          .addr (write ? write_key : read_key),
          .wdata(zero ? 128'd0 : load_rk[128*rk_index+:128]),
          .rdata(rk_rd_data[128*rk_index+:128])
      );

      assign rk_wr_en[rk_index]               = write;
      assign rk_wr_zero[rk_index]             = zero;
      assign rk_wr_key[KEY_W*rk_index+:KEY_W] = write_key;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // H-power bank
  // --------------------------------------------------------------------------
  // One SRAM per power, all written at the wave start and read together
  genvar power;
  generate
    for (power = 0; power < POWER_N; power = power + 1) begin : g_h
      spk_ram_sp #(
          .WIDTH(128),
          .DEPTH(KEY_N)
      ) u_ram (
          .clk  (clk),
          .en   (wave_start || h_rd_en),
          .we   (wave_start),
          .addr (wave_start ? wave_key : h_rd_key),
          .wdata(zero_start ? 128'd0 : load_h[128*power+:128]),
          .rdata(h_rd_data[128*power+:128])
      );
    end
  endgenerate

  assign h_wr_en   = wave_start;
  assign h_wr_key  = wave_key;
  assign h_wr_zero = zero_start;

endmodule
