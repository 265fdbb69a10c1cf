rtl/mft_axi.sv
