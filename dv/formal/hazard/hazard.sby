[options]
mode bmc
depth 23

[engines]
abc bmc3

[script]
read_slang --ignore-assertions -D FORMAL mft_pkg.sv mft_fifo.sv mft_fifo_ram.sv mft_ram_1r1w.sv mft_ram_sp.sv mft_hazard_pkg.sv mft_hazard_ram.sv mft_hazard_table_queue.sv mft_hazard_table_bank.sv mft_hazard_table_cam.sv mft_hazard_table_rec.sv mft_hazard_table.sv mft_hazard_chain_pick.sv mft_hazard_chain_rec.sv mft_hazard_chain_rule.sv mft_hazard_chain_send.sv mft_hazard_chain.sv mft_hazard.sv hazard_harness.sv --top hazard_harness -G UNITS=2 -G NUM_ORD=3
read_verilog -formal -sv hazard_formal.sv
prep -top hazard_formal

[files]
rtl/mft_pkg.sv
rtl/common/mft_fifo.sv
rtl/common/mft_fifo_ram.sv
rtl/common/mft_ram_1r1w.sv
rtl/common/mft_ram_sp.sv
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
dv/formal/hazard/hazard_harness.sv
dv/formal/hazard/hazard_formal.sv
