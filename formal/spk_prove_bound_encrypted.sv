// ============================================================================
// spk_prove_bound_encrypted.sv : no TLP of a bound function leaves clear
// ============================================================================
// The binding is the one recorded when the header was queued. The transmit
// environment copies it into reserved header DW0 bits 15 (bound) and 11
// (stream), which the engine carries to m_tx untouched, and sets bit 9 in
// the completions of the configuration port.

module spk_prove_bound_encrypted #(
    parameter DATA_W = 256,
    parameter SEG_N  = 1,
    parameter KEY_W  = 4
) (
    input wire              clk,
    input wire              rst,
    input wire [DATA_W-1:0] m_tx_data,
    input wire              m_tx_valid,
    input wire              m_tx_ready,
    input wire [ SEG_N-1:0] m_tx_sop,
    input wire              tx_ctr_set_valid,
    input wire [ KEY_W-1:0] tx_ctr_set_key,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire              commit_valid,
    input wire [ KEY_W-1:0] commit_key,
    input wire [      63:0] commit_ctr,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [ KEY_W-1:0] watch_key,
    input wire [      63:0] watch_ctr
);

  localparam STREAM_W = KEY_W - 3;

  integer         s;
  reg     [255:0] seg;
  reg             prefixed;
  reg     [127:0] hdr;
  reg             config_cpl;

  always @* begin
    for (s = 0; s < SEG_N; s = s + 1) begin
      seg      = m_tx_data[256*s+:256];
      prefixed = (seg[7:0] == 8'h9E);
      hdr      = prefixed ? seg[96+:128] : seg[0+:128];
      config_cpl = hdr[9] && ((hdr[7:0] == 8'h0A) || (hdr[7:0] == 8'h4A));
      if (!rst && m_tx_valid && m_tx_ready && m_tx_sop[s] && hdr[15]) begin
        // Bound when queued: on its stream, a data-free CA completion, or a
        // configuration completion, which leaves in the clear after a change
        // of its binding.
        cover (prefixed);
        cover (!prefixed && config_cpl);
        if (prefixed) begin
          assert (seg[8+:8] == {{(8 - STREAM_W) {1'b0}}, hdr[11+:STREAM_W]});
        end else if (!config_cpl) begin
          assert ((seg[7:0] == 8'h0A) && (seg[55:53] == 3'b100));
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused = ^{clk, tx_ctr_set_valid, tx_ctr_set_key, watch_key, watch_ctr};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
