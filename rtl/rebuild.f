rtl/mft_rebuild_remap.sv
rtl/mft_rebuild_walk.sv
rtl/mft_rebuild_states.sv
rtl/mft_rebuild_replay.sv
rtl/mft_rebuild_remap_replay.sv
rtl/mft_rebuild_scan.sv
rtl/mft_rebuild_order.sv
rtl/mft_rebuild_power.sv
rtl/mft_rebuild_load_place.sv
rtl/mft_rebuild_load_slots.sv
rtl/mft_rebuild_load_walk.sv
rtl/mft_rebuild_load.sv
rtl/mft_rebuild_anchor.sv
rtl/mft_rebuild_meta.sv
rtl/mft_rebuild_records.sv
rtl/mft_rebuild_seq.sv
rtl/mft_rebuild.sv
