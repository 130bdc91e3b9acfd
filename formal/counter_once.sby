# =============================================================================
# counter_once.sby : no key and counter pair transmits twice
# =============================================================================

[tasks]
prove
bmc
cover

[options]
# No VCD is written, because building it from the witness takes longer than
# the proof. A failure is read by replaying engine_0/trace_tb.v in a simulator.
timeout 900
vcd off
prove: mode prove
# Induction of length 3 closes with the invariants of the harness.
prove: depth 3
bmc: mode bmc
cover: mode cover
cover: depth 30
# Depth 15 took about four minutes on a loaded machine, and each further
# step takes three to four times the one before, so depth 18 ran past the
# time limit.
bmc: depth 15

[engines]
# k-induction closes in about a fifth of the time that abc pdr takes here.
prove: smtbmc bitwuzla
# The SMT engine stalled early on the bounded run of this property.
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D SPK_PROOF -D SPK_TX_PROPERTY=spk_prove_counter_once -D SPK_COUNTER_ONCE_INVARIANTS -I rtl --top spk_prove_tx_env spk_prove_tx_env.sv spk_prove_counter_once.sv spk_gcm_free.sv spk_ram_sp_free.v rtl/spk_tx_stream.v rtl/spk_tx_arbiter.v rtl/spk_tx_busy.v rtl/spk_tx_desc_queue.v rtl/spk_tx_fifo.v rtl/spk_tx_np_queue.v rtl/spk_tx_output.v rtl/spk_tx_packer.v rtl/spk_tx_queue.v rtl/spk_tx_queues.v rtl/spk_tx_stage.v rtl/spk_ram_1r1w.v
prep -top spk_prove_tx_env
bmc: flatten
bmc: memory_map
bmc: opt -full
bmc: techmap
bmc: opt -fast
bmc: setundef -anyseq
bmc: opt_clean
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
spk_prove_counter_once.sv formal/spk_prove_counter_once.sv
spk_prove_counter_once_inv.svh formal/spk_prove_counter_once_inv.svh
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
