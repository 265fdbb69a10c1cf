rtl/mft_gc_pkg.sv
rtl/mft_gc_pool.sv
rtl/mft_gc_split.sv
rtl/mft_gc_scan.sv
rtl/mft_gc_check.sv
rtl/mft_gc_reloc.sv
rtl/mft_gc_pace.sv
rtl/mft_gc_victim.sv
rtl/mft_gc_request.sv
rtl/mft_gc_share.sv
rtl/mft_gc.sv
