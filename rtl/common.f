rtl/common/mft_ram_sp.sv
rtl/common/mft_ram_1r1w.sv
rtl/common/mft_ram_queue_sp.sv
rtl/common/mft_fifo.sv
rtl/common/mft_fifo_ram.sv
rtl/common/mft_rr_arb.sv
rtl/common/mft_prio_mux.sv
rtl/common/mft_fork.sv
rtl/common/mft_crc32c.sv
