rtl/mft_errh.sv
