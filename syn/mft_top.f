-f rtl/mft.f
rtl/common/mft_ram_tiles_asap7.sv
rtl/common/mft_ram_1r1w_asap7.sv
rtl/common/mft_ram_sp_asap7.sv
