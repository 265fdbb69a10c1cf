rtl/mft_place_pkg.sv
rtl/mft_place_walk.sv
rtl/mft_place_classify.sv
rtl/mft_place_pool.sv
rtl/mft_place_super.sv
rtl/mft_place_blocks.sv
rtl/mft_place_core.sv
rtl/mft_place_ring.sv
rtl/mft_place_flush.sv
rtl/mft_place_report.sv
rtl/mft_place_stage.sv
rtl/mft_place_issue.sv
rtl/mft_place_done.sv
rtl/mft_place.sv
