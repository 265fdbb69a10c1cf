rtl/mft_blkmgr_table.sv
rtl/mft_blkmgr_locate.sv
rtl/mft_blkmgr_counts.sv
rtl/mft_blkmgr_readout.sv
rtl/mft_blkmgr.sv
