XLATE_TOP   := xlate_tb
XLATE_FILES := dv/unit/xlate/xlate_waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/axi.f -f rtl/xlate.f dv/unit/xlate/xlate_tb.sv
XLATE_ARGS  := +seed=1
XLATE_MODE  := binary
XLATE_TIMEOUT := 120
