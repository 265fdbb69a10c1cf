WEAR_TOP     := wear_tb
WEAR_FILES   := dv/unit/wear/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/wear.f dv/unit/wear/wear_tb.sv
WEAR_ARGS    := +seed=1
WEAR_MODE    := binary
WEAR_TIMEOUT := 300
