rtl/mft_blkmgr_table.sv
rtl/mft_blkmgr_lists.sv
rtl/mft_blkmgr_locate.sv
rtl/mft_blkmgr_spares.sv
rtl/mft_blkmgr_recount.sv
rtl/mft_blkmgr_count_set.sv
rtl/mft_blkmgr_counts.sv
rtl/mft_blkmgr_readout.sv
rtl/mft_blkmgr_select_log.sv
rtl/mft_blkmgr_select_score.sv
rtl/mft_blkmgr_select_tree.sv
rtl/mft_blkmgr_select.sv
rtl/mft_blkmgr.sv
