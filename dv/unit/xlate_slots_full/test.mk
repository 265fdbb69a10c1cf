XLATE_SLOTS_FULL_REUSE   := xlate
XLATE_SLOTS_FULL_TOP     := xlate_tb
XLATE_SLOTS_FULL_FILES   := dv/unit/xlate/xlate_waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/axi.f -f rtl/xlate.f dv/unit/xlate/xlate_tb.sv
XLATE_SLOTS_FULL_MODE    := binary
XLATE_SLOTS_FULL_ARGS    := +seed=3 +slots_full
XLATE_SLOTS_FULL_TIMEOUT := 120
