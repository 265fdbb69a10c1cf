rtl/mft_intake.sv
