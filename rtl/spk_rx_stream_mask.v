// ============================================================================
// spk_rx_stream_mask.v : GCM byte masks of a stage 1 beat
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_mask #(
    parameter DATA_W = `SPK_DATA_W
) (
    // phase of the beat and its contexts
    input wire                 ph_c0,
    input wire                 ph_c1,
    input wire [DATA_W/32-1:0] aad0,
    input wire [DATA_W/32-1:0] aad1,
    input wire [DATA_W/32-1:0] text0,
    input wire [DATA_W/32-1:0] text1,

    // pad beat after a frame cut short
    input wire                       pad,
    input wire                       pad_last,
    input wire [$clog2(DATA_W/32):0] pad_rem,

    output wire [DATA_W/8-1:0] aad_mask,
    output wire [DATA_W/8-1:0] text_mask
);

  localparam DW_N = DATA_W / 32;
  localparam LANE_W = $clog2(DW_N) + 1;
  localparam [LANE_W-1:0] BEAT_LANES = DW_N[LANE_W-1:0];

  // --------------------------------------------------------------------------
  // Lane mask
  // --------------------------------------------------------------------------
  // lanes from up to, not including, to
  function [DW_N-1:0] lane_run;
    input [LANE_W-1:0] from;
    input [LANE_W-1:0] to;
    begin
      lane_run = ({DW_N{1'b1}} << from) & ~({DW_N{1'b1}} << to);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Byte masks
  // --------------------------------------------------------------------------
  // pad beats carry zero text up to the length in the message's header
  wire [LANE_W-1:0] pad_lanes = pad_last ? pad_rem : BEAT_LANES;
  wire [  DW_N-1:0] pad_text = lane_run({LANE_W{1'b0}}, pad_lanes);
  wire [  DW_N-1:0] phase_aad = (ph_c0 ? aad0 : {DW_N{1'b0}}) | (ph_c1 ? aad1 : {DW_N{1'b0}});
  wire [  DW_N-1:0] phase_text = (ph_c0 ? text0 : {DW_N{1'b0}}) | (ph_c1 ? text1 : {DW_N{1'b0}});
  wire [  DW_N-1:0] beat_aad = pad ? {DW_N{1'b0}} : phase_aad;
  wire [  DW_N-1:0] beat_text = pad ? pad_text : phase_text;

  genvar g;
  generate
    for (g = 0; g < DW_N; g = g + 1) begin : g_mask
      assign aad_mask[4*g+:4]  = {4{beat_aad[g]}};
      assign text_mask[4*g+:4] = {4{beat_text[g]}};
    end
  endgenerate

endmodule
