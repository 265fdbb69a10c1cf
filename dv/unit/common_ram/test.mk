COMMON_RAM_TOP   := common_ram_tb
COMMON_RAM_FILES := -f rtl/common.f dv/unit/common_ram/common_ram_check.sv dv/unit/common_ram/common_ram_tb.sv
COMMON_RAM_ARGS  := +seed=1
COMMON_RAM_MODE  := binary
