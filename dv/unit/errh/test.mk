ERRH_TOP     := errh_tb
ERRH_FILES   := dv/unit/errh/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/blkmgr.f -f rtl/errh.f dv/unit/errh/errh_tb.sv
ERRH_ARGS    := +seed=1
ERRH_MODE    := binary
ERRH_TIMEOUT := 300
