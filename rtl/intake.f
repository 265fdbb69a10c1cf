rtl/mft_intake_pkg.sv
rtl/mft_intake_check.sv
rtl/mft_intake_split.sv
rtl/mft_intake_done.sv
rtl/mft_intake.sv
