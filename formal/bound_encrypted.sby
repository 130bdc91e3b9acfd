# =============================================================================
# bound_encrypted.sby : no TLP of a bound function leaves unencrypted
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
bmc: depth 18

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SPK_PROOF -D SPK_TX_PROPERTY=spk_prove_bound_encrypted -I rtl --top spk_prove_tx_env spk_prove_tx_env.sv spk_prove_bound_encrypted.sv spk_gcm_free.sv spk_ram_sp_free.v rtl/spk_tx_stream.v rtl/spk_tx_arbiter.v rtl/spk_tx_busy.v rtl/spk_tx_desc_queue.v rtl/spk_tx_fifo.v rtl/spk_tx_np_queue.v rtl/spk_tx_output.v rtl/spk_tx_packer.v rtl/spk_tx_queue.v rtl/spk_tx_queues.v rtl/spk_tx_stage.v rtl/spk_ram_1r1w.v
prep -top spk_prove_tx_env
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
spk_prove_tx_env.sv formal/spk_prove_tx_env.sv
spk_prove_bound_encrypted.sv formal/spk_prove_bound_encrypted.sv
spk_gcm_free.sv formal/spk_gcm_free.sv
spk_ram_sp_free.v formal/spk_ram_sp_free.v
rtl/spk_tx_stream.v rtl/spk_tx_stream.v
rtl/spk_tx_arbiter.v rtl/spk_tx_arbiter.v
rtl/spk_tx_busy.v rtl/spk_tx_busy.v
rtl/spk_tx_desc_queue.v rtl/spk_tx_desc_queue.v
rtl/spk_tx_fifo.v rtl/spk_tx_fifo.v
rtl/spk_tx_np_queue.v rtl/spk_tx_np_queue.v
rtl/spk_tx_output.v rtl/spk_tx_output.v
rtl/spk_tx_packer.v rtl/spk_tx_packer.v
rtl/spk_tx_queue.v rtl/spk_tx_queue.v
rtl/spk_tx_queues.v rtl/spk_tx_queues.v
rtl/spk_tx_stage.v rtl/spk_tx_stage.v
rtl/spk_ram_1r1w.v rtl/spk_ram_1r1w.v
