COMMON_FIFO_TOP   := common_fifo_tb
COMMON_FIFO_FILES := -f rtl/common.f dv/unit/common_fifo/common_fifo_check.sv dv/unit/common_fifo/common_fifo_tb.sv
COMMON_FIFO_ARGS  := +seed=1
COMMON_FIFO_MODE  := binary
