rtl/mft_xlate_apply.sv
rtl/mft_xlate_cache.sv
rtl/mft_xlate.sv
