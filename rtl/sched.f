rtl/mft_sched_queue.sv
rtl/mft_sched_issue.sv
rtl/mft_sched_cpl.sv
rtl/mft_sched.sv
