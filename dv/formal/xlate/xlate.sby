[options]
mode bmc
depth 15

[engines]
smtbmc bitwuzla

[script]
read_slang --top xlate_fv mft_pkg.sv xlate_dut.sv xlate_fv.sv
delete =xlate_dut
read_slang --ignore-assertions --top mft_xlate -G MAP_CACHE=0 -G MISSES=2 -G HOLD_BEATS=2 -G POOL=4 mft_pkg.sv mft_xlate_pkg.sv mft_ram_1r1w.sv mft_fifo.sv mft_rr_arb.sv mft_xlate_apply.sv mft_xlate_cache.sv mft_xlate_front.sv mft_xlate_decide.sv mft_xlate_slots.sv mft_xlate_exec.sv mft_xlate_result.sv mft_xlate.sv
rename mft_xlate xlate_dut
prep -top xlate_fv

[files]
rtl/mft_pkg.sv
rtl/mft_xlate_pkg.sv
rtl/common/mft_ram_1r1w.sv
rtl/common/mft_fifo.sv
rtl/common/mft_rr_arb.sv
rtl/mft_xlate_apply.sv
rtl/mft_xlate_cache.sv
rtl/mft_xlate_front.sv
rtl/mft_xlate_decide.sv
rtl/mft_xlate_slots.sv
rtl/mft_xlate_exec.sv
rtl/mft_xlate_result.sv
rtl/mft_xlate.sv
dv/formal/xlate/xlate_dut.sv
dv/formal/xlate/xlate_fv.sv
