# the common_fifo cases through the synthesis path of the RAM wrappers, on models of the macros
COMMON_FIFO_MACROS_TOP    := common_fifo_tb
COMMON_FIFO_MACROS_FILES  := -f rtl/common.f rtl/common/mft_ram_tiles_asap7.sv rtl/common/mft_ram_1r1w_asap7.sv \
  rtl/common/mft_ram_sp_asap7.sv -f dv/models/asap7.f \
  dv/unit/common_fifo/common_fifo_check.sv dv/unit/common_fifo/common_fifo_tb.sv
COMMON_FIFO_MACROS_ARGS   := +seed=1
COMMON_FIFO_MACROS_MODE   := binary
COMMON_FIFO_MACROS_VFLAGS := +define+MFT_ASAP7_MACROS
