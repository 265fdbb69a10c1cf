HAZARD_TOP     := hazard_tb
HAZARD_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/hazard.f dv/unit/hazard/hazard_tb.sv
HAZARD_ARGS    := +seed=1
HAZARD_MODE    := binary
HAZARD_TIMEOUT := 120
