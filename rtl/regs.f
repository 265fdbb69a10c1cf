rtl/mft_regs.sv
