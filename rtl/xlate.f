rtl/mft_xlate_pkg.sv
rtl/mft_xlate_apply.sv
rtl/mft_xlate_cache.sv
rtl/mft_xlate_front.sv
rtl/mft_xlate_decide.sv
rtl/mft_xlate_slots.sv
rtl/mft_xlate_exec.sv
rtl/mft_xlate_result.sv
rtl/mft_xlate.sv
