// ============================================================================
// spk_rx_stream_early.v : receive GCM descriptors from the parser beat
// ============================================================================
`include "spk_defs.vh"

module spk_rx_stream_early #(
    parameter DATA_W   = `SPK_DATA_W,
    parameter SEG_N    = `SPK_SEG_N,
    parameter FUNC_W   = `SPK_FUNC_W,
    parameter STREAM_N = `SPK_STREAM_N,
    parameter STREAM_W = `SPK_STREAM_W,
    parameter KEY_W    = `SPK_KEY_W(`SPK_STREAM_W),
    parameter ROW_W    = `SPK_TAG_W + 3,
    parameter REC_W    = 8
) (
    input wire clk,
    input wire rst,

    // parser beats as the router takes them, of which only the prefix DWs
    // of each segment are read
    input wire                        rxp_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [          DATA_W-1:0] rxp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [           SEG_N-1:0] rxp_sop,
    input wire [           SEG_N-1:0] rxp_eop,
    input wire [SEG_N*`SPK_HDR_W-1:0] rxp_hdr,

    // GCM descriptors
    output wire             gcm_msg_valid,
    input  wire             gcm_msg_ready,
    output wire [KEY_W-1:0] gcm_msg_key,
    output wire [     95:0] gcm_msg_iv,
    output wire [      5:0] gcm_msg_aad_bytes,
    output wire [     12:0] gcm_msg_text_bytes,
    output wire             gcm_msg_discard
);

  // --------------------------------------------------------------------------
  // Sizes and record fields
  // --------------------------------------------------------------------------
  localparam SEG_DW = `SPK_SEG_DW;
  localparam HW = `SPK_HDR_W;

  localparam R_MSG = 0;
  localparam R_H4 = 2;
  localparam R_DATA = 3;
  localparam R_DISC = 4;
  localparam R_LEN = 21;
  localparam R_FUNC = 102;
  localparam R_STREAM = R_FUNC + FUNC_W;
  localparam R_KEY = R_STREAM + STREAM_W;

  // discard flag of prefix DW0
  localparam [31:0] PFX_DISC_CLEAR = 32'hFFEF_FFFF;

  // --------------------------------------------------------------------------
  // Descriptors
  // --------------------------------------------------------------------------
  // Every stream TLP leaves the router in the order the parser gives it, and
  // the prefix that names the key and forms the IV is in its first beat. Its
  // descriptor therefore goes to the GCM as the router takes that beat, so
  // the round-key reads overlap routing. The lookup checks are made as the
  // first beat enters the GCM, and a TLP that fails them is decrypted and
  // verified but never released.
  localparam D_KEY = 0;
  localparam D_IV = D_KEY + KEY_W;
  localparam D_AAD = D_IV + 96;
  localparam D_TEXT = D_AAD + 6;
  localparam D_DISC = D_TEXT + 13;
  localparam D_W = D_DISC + 1;
  localparam EARLY_N = 8;

  // fields of the record that the descriptor does not take
  /* verilator lint_off UNUSEDSIGNAL */
  function [D_W-1:0] descriptor;
    input [REC_W-1:0] rec;
    /* verilator lint_on UNUSEDSIGNAL */
    input [95:0] prefix;
    begin
      descriptor = {D_W{1'b0}};
      descriptor[D_KEY+:KEY_W] = rec[R_KEY+:KEY_W];
      descriptor[D_IV+:96] = {prefix[95:32], prefix[31:0] & PFX_DISC_CLEAR};
      descriptor[D_AAD+:6] = rec[R_H4] ? 6'd20 : 6'd16;
      descriptor[D_TEXT+:13] = rec[R_DATA] ? {rec[R_LEN+:11], 2'b00} : 13'd0;
      descriptor[D_DISC] = rec[R_DISC];
    end
  endfunction

  wire [REC_W-1:0] early_rec[0:1];
  wire [95:0] early_prefix[0:1];
  wire early_start[0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_early
      if (g < SEG_N) begin : g_seg
        spk_rx_stream_rec #(
            .DATA_W  (DATA_W),
            .FUNC_W  (FUNC_W),
            .STREAM_N(STREAM_N),
            .STREAM_W(STREAM_W),
            .KEY_W   (KEY_W),
            .ROW_W   (ROW_W),
            .REC_W   (REC_W)
        ) u_rec (
            .hdr   (rxp_hdr[g*HW+:HW]),
            .disp  (2'd0),
            .dest  (2'd0),
            .func  ({FUNC_W{1'b0}}),
            .row   ({ROW_W{1'b0}}),
            .record(early_rec[g])
        );

        // a frame that ends in its first segment is never a message
        assign early_prefix[g] = rxp_data[g*32*SEG_DW+:96];
        assign early_start[g] = rxp_sop[g] && !rxp_eop[g] && early_rec[g][R_MSG];
      end else begin : g_none
        assign early_rec[g] = {REC_W{1'b0}};
        assign early_prefix[g] = 96'd0;
        assign early_start[g] = 1'b0;
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Descriptor queue
  // --------------------------------------------------------------------------
  // At most one message starts in a beat, as in the beat decode. A
  // descriptor goes straight to the GCM when the queue is empty.
  wire early_new = rxp_take && (early_start[0] || early_start[1]);
  wire [D_W-1:0] early_data = early_start[1] ? descriptor(early_rec[1], early_prefix[1]) :
      descriptor(early_rec[0], early_prefix[0]);
  wire [D_W-1:0] early_head;
  wire early_empty;
  wire [D_W-1:0] msg_desc = early_empty ? early_data : early_head;
  wire early_push = early_new && !(early_empty && gcm_msg_ready);
  wire early_pop = !early_empty && gcm_msg_ready;
  // The queue holds the messages between the parser and this stage, which
  // the bound FIFO checker watches.
  /* verilator lint_off UNUSEDSIGNAL */
  wire early_full;
  /* verilator lint_on UNUSEDSIGNAL */

  spk_rx_stream_fifo #(
      .WIDTH(D_W),
      .DEPTH(EARLY_N)
  ) u_early (
      .clk      (clk),
      .rst      (rst),
      .push     (early_push),
      .push_data(early_data),
      .pop      (early_pop),
      .head     (early_head),
      .empty    (early_empty),
      .full     (early_full)
  );

  assign gcm_msg_valid = !early_empty || early_new;
  assign gcm_msg_key = msg_desc[D_KEY+:KEY_W];
  assign gcm_msg_iv = msg_desc[D_IV+:96];
  assign gcm_msg_aad_bytes = msg_desc[D_AAD+:6];
  assign gcm_msg_text_bytes = msg_desc[D_TEXT+:13];
  assign gcm_msg_discard = msg_desc[D_DISC];

endmodule
