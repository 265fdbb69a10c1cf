// Every cover module has exactly one instance, because Verilator merges the cover points of
// several instances of one module into one point unless coverage is kept per instance.

bind mft_hazard_table mft_cover_hazard cp_hazard (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_overflow(ev_t2_r.kind == EV_ARRIVE && !arrive_fail && insert_cam)
);

bind mft_xlate_decide mft_cover_xlate_decide cp_xlate_decide (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_attach  (o_sel_q && o_q_action == QA_ATTACH),
    .i_displace(o_q_displace)
);

bind mft_xlate_exec mft_cover_xlate_exec cp_xlate_exec (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_dirty_evict   (w_valid_r && w_kind_r == W_FILL && w_evict_r),
    .i_slverr_waiters(w_valid_r && x_read_poison && !w_first_r)
);

bind mft_place_flush mft_cover_place_flush cp_place_flush (
    .i_clk             (i_clk),
    .i_rst_n           (i_rst_n),
    .i_flush_empty_ring(o_seal_host && i_slow == i_seq_head)
);

bind mft_place_core mft_cover_place_core cp_place_core (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_pad_idle((grp_valid_r[0] && !(slot_en && slot_s == 0) && idle_r[0] >= i_cfg.pad_idle)
        || (grp_valid_r[1] && !(slot_en && slot_s == 1) && idle_r[1] >= i_cfg.pad_idle))
);

bind mft_place_super mft_cover_place_super cp_place_super (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_switch_hot     (i_switch_valid && i_switch_stream == STREAM_HOT),
    .i_switch_cold    (i_switch_valid && i_switch_stream == STREAM_COLD),
    .i_host_at_reserve(i_free_count <= i_cfg.reserve
        && ((!cur_valid_r[STREAM_HOT] && i_demand[STREAM_HOT])
        || (cur_valid_r[STREAM_HOT] && !next_valid_r[STREAM_HOT] && near_end[STREAM_HOT])
        || (!cur_valid_r[STREAM_COLD] && i_demand[STREAM_COLD])
        || (cur_valid_r[STREAM_COLD] && !next_valid_r[STREAM_COLD] && near_end[STREAM_COLD]))),
    .i_replace_at_reserve(alloc_load && replace_full[alloc_pick] && i_free_count <= i_cfg.reserve)
);

// Class 0 is first in priority order anyway, so only an aged head of a later class counts.
bind mft_sched_queue mft_cover_sched_queue cp_sched_queue (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_aged_promoted(aged_set && w3_list_r.cls != 0)
);

bind mft_sched_cpl mft_cover_cpl cp_sched_cpl (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_active(i_active),
    .i_epoch (i_epoch),
    .i_accept(cpl_accept),
    .i_drop  (cpl_drop),
    .i_cpl   (cpl_r)
);

bind mft_intake_done mft_cover_intake_done cp_intake_done (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_retire_epoch0(o_read_retire_valid && !o_read_retire),
    .i_retire_epoch1(o_read_retire_valid && o_read_retire)
);

bind mft_regs mft_cover_regs cp_regs (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_locked_write(write && locked && write_error && !start_request)
);
