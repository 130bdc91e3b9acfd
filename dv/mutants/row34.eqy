# ============================================================================
# row34.eqy : equivalence of mutant row 34 and the router
# ============================================================================
# Run from the repository root after `scripts/mutants_run.py 34` has left the
# mutated copy in build/mutants/34/rtl: eqy -f dv/mutants/row34.eqy -d build/eqy34

[gold]
read_verilog -sv -Irtl rtl/spk_rx_router.v rtl/spk_rx_router_cpl.v rtl/spk_rx_router_disp.v rtl/spk_rx_router_queue.v
prep -top spk_rx_router

[gate]
read_verilog -sv -Ibuild/mutants/34/rtl build/mutants/34/rtl/spk_rx_router.v build/mutants/34/rtl/spk_rx_router_cpl.v build/mutants/34/rtl/spk_rx_router_disp.v build/mutants/34/rtl/spk_rx_router_queue.v
prep -top spk_rx_router

[collect *]
group *

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
