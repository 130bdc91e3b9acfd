# =============================================================================
# tag_retire.sby : every read tag retires exactly once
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
# Depth 42 spans a completion timeout of one to 1.25 periods of CPL_TIMEOUT
# (16 cycles) and the orphan period of the same length that follows it.
bmc: depth 42

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SPK_PROOF -I rtl --top spk_prove_tag_retire spk_prove_tag_retire.sv spk_ram_sp_free.v rtl/spk_dma.v rtl/spk_dma_cpl_buf.v rtl/spk_dma_hdr.v rtl/spk_dma_order.v rtl/spk_dma_rd_req.v rtl/spk_dma_rel.v rtl/spk_dma_tag_pick.v rtl/spk_dma_tags.v rtl/spk_dma_wr.v rtl/spk_ram_1r1w.v
prep -top spk_prove_tag_retire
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
spk_prove_tag_retire.sv formal/spk_prove_tag_retire.sv
spk_ram_sp_free.v formal/spk_ram_sp_free.v
rtl/spk_dma.v rtl/spk_dma.v
rtl/spk_dma_cpl_buf.v rtl/spk_dma_cpl_buf.v
rtl/spk_dma_hdr.v rtl/spk_dma_hdr.v
rtl/spk_dma_order.v rtl/spk_dma_order.v
rtl/spk_dma_rd_req.v rtl/spk_dma_rd_req.v
rtl/spk_dma_rel.v rtl/spk_dma_rel.v
rtl/spk_dma_tag_pick.v rtl/spk_dma_tag_pick.v
rtl/spk_dma_tags.v rtl/spk_dma_tags.v
rtl/spk_dma_wr.v rtl/spk_dma_wr.v
rtl/spk_ram_1r1w.v rtl/spk_ram_1r1w.v
