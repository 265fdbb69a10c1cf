# The default of the free write-back slot is read only when a slot is free, and then the search
# has overwritten it. The search result and the allocation that guards its use are left unmatched,
# so that they fall inside the partitions of the write-back registers.

[gold]
read_slang --ignore-assertions --top mft_wear_count @GOLD@/mft_pkg.sv @GOLD@/common/mft_rr_arb.sv @GOLD@/common/mft_fifo.sv @GOLD@/mft_wear_count.sv
prep -flatten -top mft_wear_count
memory_map
opt_clean -purge

[gate]
read_slang --ignore-assertions --top mft_wear_count @GATE@/mft_pkg.sv @GATE@/common/mft_rr_arb.sv @GATE@/common/mft_fifo.sv @GATE@/mft_wear_count.sv
prep -flatten -top mft_wear_count
memory_map
opt_clean -purge

[match *]
gold-nomatch wb_free_slot
gold-nomatch wb_free_gnt
gold-nomatch m_alloc

[strategy sat]
use sat
depth 5
