rtl/mft_pkg.sv
rtl/mft_place_pkg.sv
rtl/mft_gc_pkg.sv
-f rtl/common.f
rtl/mft_gc_pool.sv
rtl/mft_gc_reloc.sv
dv/formal/reloc/reloc_harness.sv
dv/formal/reloc/reloc_tb.sv
