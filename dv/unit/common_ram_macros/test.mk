# the common_ram cases through the synthesis path of the RAM wrappers, on models of the macros
COMMON_RAM_MACROS_TOP    := common_ram_tb
COMMON_RAM_MACROS_FILES  := -f rtl/common.f rtl/common/mft_ram_tiles_asap7.sv rtl/common/mft_ram_1r1w_asap7.sv \
  rtl/common/mft_ram_sp_asap7.sv -f dv/models/asap7.f \
  dv/unit/common_ram/common_ram_check.sv dv/unit/common_ram/common_ram_tb.sv
COMMON_RAM_MACROS_ARGS   := +seed=1
COMMON_RAM_MACROS_MODE   := binary
COMMON_RAM_MACROS_VFLAGS := +define+MFT_ASAP7_MACROS
