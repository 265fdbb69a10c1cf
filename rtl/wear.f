rtl/mft_pkg.sv
-f rtl/common.f
rtl/mft_wear_count.sv
rtl/mft_wear.sv
