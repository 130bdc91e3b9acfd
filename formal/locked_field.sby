# =============================================================================
# locked_field.sby : locked fields hold while CONFIG_LOCKED or RUN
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
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D SPK_PROOF -I rtl --top spk_prove_locked_field spk_prove_locked_field.sv rtl/spk_cfg.v rtl/spk_cfg_filter.v rtl/spk_cfg_image.v rtl/spk_cfg_regs.v rtl/spk_cfg_engine.v rtl/spk_tdi.v rtl/spk_tdi_cmd.v rtl/spk_tdi_func.v rtl/spk_ram_sp.v
prep -top spk_prove_locked_field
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
spk_prove_locked_field.sv formal/spk_prove_locked_field.sv
rtl/spk_cfg.v rtl/spk_cfg.v
rtl/spk_cfg_filter.v rtl/spk_cfg_filter.v
rtl/spk_cfg_image.v rtl/spk_cfg_image.v
rtl/spk_cfg_regs.v rtl/spk_cfg_regs.v
rtl/spk_cfg_engine.v rtl/spk_cfg_engine.v
rtl/spk_tdi.v rtl/spk_tdi.v
rtl/spk_tdi_cmd.v rtl/spk_tdi_cmd.v
rtl/spk_tdi_func.v rtl/spk_tdi_func.v
rtl/spk_ram_sp.v rtl/spk_ram_sp.v
