HAZARD_FILL_TOP     := hazard_fill_tb
HAZARD_FILL_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/hazard.f dv/unit/hazard_fill/hazard_fill_tb.sv
HAZARD_FILL_ARGS    := +seed=1
HAZARD_FILL_MODE    := binary
HAZARD_FILL_TIMEOUT := 120
