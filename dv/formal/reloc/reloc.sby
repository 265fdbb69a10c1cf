[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang --ignore-assertions -D FORMAL mft_pkg.sv mft_place_pkg.sv mft_gc_pkg.sv mft_fifo.sv mft_fifo_ram.sv mft_ram_1r1w.sv mft_gc_pool.sv mft_gc_reloc.sv reloc_harness.sv --top reloc_harness -G GC_HANDLES=2
read_verilog -formal -sv reloc_formal.sv
prep -top reloc_formal

[files]
rtl/mft_pkg.sv
rtl/mft_place_pkg.sv
rtl/mft_gc_pkg.sv
rtl/common/mft_fifo.sv
rtl/common/mft_fifo_ram.sv
rtl/common/mft_ram_1r1w.sv
rtl/mft_gc_pool.sv
rtl/mft_gc_reloc.sv
dv/formal/reloc/reloc_harness.sv
dv/formal/reloc/reloc_formal.sv
