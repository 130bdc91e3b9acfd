# =============================================================================
# tag_fail.sby : no byte of a TLP that failed its tag reaches AXI
# =============================================================================

[tasks]
prove
bmc
cover

[options]
timeout 900
vcd_sim on
prove: mode prove
bmc: mode bmc
cover: mode cover
cover: depth 30
# Depth 12 is what finishes within the time limit with the array model of
# the verdict RAM. The first counterexample found before the fix of the
# proof environment appeared at step 9.
bmc: depth 12

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# The verdict queue keeps its records in a RAM and the property depends on
# them, so the RAM is the array model and never the free-data one.
read_slang -D SPK_PROOF -I rtl --top spk_prove_tag_fail spk_prove_tag_fail.sv spk_gcm_free.sv rtl/spk_rx_stream.v rtl/spk_rx_stream_buf.v rtl/spk_rx_stream_busy.v rtl/spk_rx_stream_dec.v rtl/spk_rx_stream_early.v rtl/spk_rx_stream_fail.v rtl/spk_rx_stream_fifo.v rtl/spk_rx_stream_fifo2.v rtl/spk_rx_stream_cvq.v rtl/spk_rx_stream_in.v rtl/spk_rx_stream_lookup.v rtl/spk_rx_stream_mask.v rtl/spk_rx_stream_out.v rtl/spk_rx_stream_rec.v rtl/spk_rx_stream_side.v rtl/spk_rx_stream_skid.v rtl/spk_rx_stream_verdict.v rtl/spk_ram_1r1w.v
prep -top spk_prove_tag_fail
bmc: setundef -undriven -anyseq
cover: setundef -undriven -anyseq
prove: flatten
prove: memory_map
prove: opt -full
prove: techmap
prove: opt -fast
prove: setundef -anyseq
prove: opt_clean

[files]
rtl/spk_defs.vh rtl/spk_defs.vh
spk_prove_tag_fail.sv formal/spk_prove_tag_fail.sv
spk_gcm_free.sv formal/spk_gcm_free.sv
rtl/spk_rx_stream.v rtl/spk_rx_stream.v
rtl/spk_rx_stream_buf.v rtl/spk_rx_stream_buf.v
rtl/spk_rx_stream_busy.v rtl/spk_rx_stream_busy.v
rtl/spk_rx_stream_dec.v rtl/spk_rx_stream_dec.v
rtl/spk_rx_stream_early.v rtl/spk_rx_stream_early.v
rtl/spk_rx_stream_fail.v rtl/spk_rx_stream_fail.v
rtl/spk_rx_stream_fifo.v rtl/spk_rx_stream_fifo.v
rtl/spk_rx_stream_fifo2.v rtl/spk_rx_stream_fifo2.v
rtl/spk_rx_stream_cvq.v rtl/spk_rx_stream_cvq.v
rtl/spk_rx_stream_in.v rtl/spk_rx_stream_in.v
rtl/spk_rx_stream_lookup.v rtl/spk_rx_stream_lookup.v
rtl/spk_rx_stream_mask.v rtl/spk_rx_stream_mask.v
rtl/spk_rx_stream_out.v rtl/spk_rx_stream_out.v
rtl/spk_rx_stream_rec.v rtl/spk_rx_stream_rec.v
rtl/spk_rx_stream_side.v rtl/spk_rx_stream_side.v
rtl/spk_rx_stream_skid.v rtl/spk_rx_stream_skid.v
rtl/spk_rx_stream_verdict.v rtl/spk_rx_stream_verdict.v
rtl/spk_ram_1r1w.v rtl/spk_ram_1r1w.v
