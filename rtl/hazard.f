rtl/mft_hazard_table.sv
rtl/mft_hazard_chain.sv
rtl/mft_hazard.sv
