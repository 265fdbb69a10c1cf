INTAKE_TOP     := intake_tb
INTAKE_FILES   := rtl/mft_pkg.sv -f rtl/common.f -f rtl/intake.f dv/unit/intake/intake_tb.sv
INTAKE_ARGS    := +seed=1
INTAKE_MODE    := binary
INTAKE_TIMEOUT := 120
