rtl/mft_hazard_pkg.sv
rtl/mft_hazard_ram.sv
rtl/mft_hazard_table_queue.sv
rtl/mft_hazard_table_bank.sv
rtl/mft_hazard_table_cam.sv
rtl/mft_hazard_table_rec.sv
rtl/mft_hazard_table.sv
rtl/mft_hazard_chain_pick.sv
rtl/mft_hazard_chain_rec.sv
rtl/mft_hazard_chain_rule.sv
rtl/mft_hazard_chain_send.sv
rtl/mft_hazard_chain.sv
rtl/mft_hazard.sv
