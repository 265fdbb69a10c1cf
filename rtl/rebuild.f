rtl/mft_rebuild.sv
