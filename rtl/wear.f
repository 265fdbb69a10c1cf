rtl/mft_wear_count.sv
rtl/mft_wear.sv
