AXI_TOP     := axi_tb
AXI_FILES   := dv/unit/sched/waivers.vlt rtl/mft_pkg.sv -f rtl/common.f -f rtl/axi.f dv/unit/axi/axi_tb.sv
AXI_ARGS    := +seed=1
AXI_MODE    := binary
AXI_TIMEOUT := 120
