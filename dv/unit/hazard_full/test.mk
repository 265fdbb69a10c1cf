HAZARD_FULL_TOP     := hazard_tb
HAZARD_FULL_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/hazard.f dv/unit/hazard/hazard_tb.sv
HAZARD_FULL_VFLAGS  := -GUNITS=16384 -GBUCKETS=2048 -GCAM_ENTRIES=16
HAZARD_FULL_ARGS    := +seed=2
HAZARD_FULL_MODE    := binary
HAZARD_FULL_TIMEOUT := 120
