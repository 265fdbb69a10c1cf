[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top ram_queue_fv ram_queue_dut.sv ram_queue_fv.sv
delete =ram_queue_dut
read_slang --ignore-assertions --top mft_ram_queue_sp -G WIDTH=5 -G DEPTH=16 mft_ram_sp.sv mft_ram_queue_sp.sv
rename mft_ram_queue_sp ram_queue_dut
prep -top ram_queue_fv

[files]
rtl/common/mft_ram_sp.sv
rtl/common/mft_ram_queue_sp.sv
dv/formal/ram_queue/ram_queue_dut.sv
dv/formal/ram_queue/ram_queue_fv.sv
