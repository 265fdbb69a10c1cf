rtl/mft_blkmgr.sv
