# The request register follows the free slot search while no request is pending, so its tag field
# differs while the valid bit is low and no slot is free, where the search keeps its default. The
# register, the search result and the output are left unmatched, and the hint matches the request
# only while it is valid, which is all that the memory port takes. A request becomes valid only on
# an allocation, which needs a free slot, so the search has overwritten its default by then.

read_slang --ignore-assertions --top mft_wear_count @GOLD@/mft_pkg.sv @GOLD@/common/mft_rr_arb.sv @GOLD@/common/mft_fifo.sv @GOLD@/mft_wear_count.sv @PROOFS@/m055_hint.sv
prep -flatten -top mft_wear_count
rename mft_wear_count gold
design -stash gold

read_slang --ignore-assertions --top mft_wear_count @GATE@/mft_pkg.sv @GATE@/common/mft_rr_arb.sv @GATE@/common/mft_fifo.sv @GATE@/mft_wear_count.sv @PROOFS@/m055_hint.sv
prep -flatten -top mft_wear_count
rename mft_wear_count gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
memory_map
opt_clean
async2sync

write_file unmatched <<END
wr_req_r
wb_free_slot
o_mem_wr_req
u_hint.i_request
END
equiv_make -blacklist unmatched gold gate equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
