REGS_TOP     := regs_tb
REGS_FILES   := dv/unit/sched/waivers.vlt rtl/mft_pkg.sv -f rtl/regs.f dv/unit/regs/regs_tb.sv
REGS_ARGS    := +seed=1
REGS_MODE    := binary
REGS_VFLAGS  := -Wno-PINCONNECTEMPTY
REGS_TIMEOUT := 60
