HAZARD_RAM_TOP     := hazard_ram_tb
HAZARD_RAM_FILES   := -f rtl/common.f rtl/mft_hazard_ram.sv dv/unit/hazard_ram/hazard_ram_tb.sv
HAZARD_RAM_ARGS    := +seed=1
HAZARD_RAM_MODE    := binary
HAZARD_RAM_TIMEOUT := 120
