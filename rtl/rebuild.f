rtl/mft_rebuild_remap.sv
rtl/mft_rebuild_walk.sv
rtl/mft_rebuild.sv
