// Drives the collector's relocation stage at a small pool from free choice inputs that keep to the
// protocol of its neighbours, follows every pool entry from take to CAS done, and reports each
// ownership rule on o_ok.
module reloc_harness
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter  int GC_HANDLES = 4,
    localparam int POOL_W     = $clog2(GC_HANDLES),
    localparam int FILL_W     = $clog2(GC_HANDLES + 1),
    localparam int NUM_OK     = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               in_running,
    input logic               in_hal_go,
    input logic [        2:0] in_hal_handle,
    input logic               in_live_go,
    input logic               in_live_ctx,
    input logic [        1:0] in_live_lba,
    input logic [        1:0] in_live_ppa,
    input logic               in_job_ready,
    input logic               in_read_go,
    input logic [ POOL_W-1:0] in_read_idx,
    input logic               in_read_ok,
    input logic               in_read_lba_match,
    input logic               in_slot_ready,
    input logic               in_done_go,
    input logic [ POOL_W-1:0] in_done_idx,
    input logic [        1:0] in_done_ppa,
    input logic               in_cas_ready,
    input logic               in_cas_done_go,
    input logic [ POOL_W-1:0] in_cas_done_idx,
    input logic               in_log_ready,
    input logic [NUM_CTX-1:0] in_gen_req,
    input logic [        7:0] in_maint_share,

    output logic [NUM_OK-1:0] o_ok,
    output logic [FILL_W-1:0] o_held,
    output logic [1:0] o_cover
);

  typedef enum logic [2:0] {
    EN_FREE,
    EN_READ,
    EN_CHECK,
    EN_OFFER,
    EN_COPY,
    EN_RESOLVE
  } entry_state_e;

  // entries by pool index
  entry_state_e [GC_HANDLES-1:0] state_r;
  logic [GC_HANDLES-1:0][1:0] lba_of_r;
  logic [GC_HANDLES-1:0][1:0] ppa_of_r;
  logic [GC_HANDLES-1:0][1:0] new_ppa_r;
  logic [GC_HANDLES-1:0] good_r;

  // design under test
  mft_cfg_t cfg;
  logic hal_valid;
  logic hal_ready;
  logic live_valid;
  logic live_ready;
  gc_live_t live;
  logic job_valid;
  sched_job_t job;
  logic read_done_valid;
  lba_t read_done_lba;
  logic slot_valid;
  stream_slot_t slot;
  logic unused_policy_offered;
  logic done_valid;
  logic done_ready;
  stream_done_t done;
  logic cas_valid;
  gc_cas_t cas;
  logic cas_done_valid;
  logic unused_cas_done_ready;
  logic log_valid;
  lba_t unused_log_lba;
  ppa_t unused_log_ppa;
  logic [NUM_CTX-1:0] unused_gen_clear;
  logic [NUM_CTX-1:0] unused_offer_idle;
  logic [NUM_CTX-1:0] unused_resolve_idle;

  always_comb begin
    cfg = '0;
    cfg.maint_share = in_maint_share;
  end

  mft_gc_reloc #(
      .GC_HANDLES(GC_HANDLES)
  ) u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_running          (in_running),
      .i_hal_valid        (hal_valid),
      .o_hal_ready        (hal_ready),
      .i_hal_handle       (handle_t'(in_hal_handle)),
      .i_live_valid       (live_valid),
      .o_live_ready       (live_ready),
      .i_live             (live),
      .o_job_valid        (job_valid),
      .i_job_ready        (in_job_ready),
      .o_job              (job),
      .i_read_done_valid  (read_done_valid),
      .i_read_done_index  (index_t'(in_read_idx)),
      .i_read_done_ok     (in_read_ok),
      .i_read_done_lba    (read_done_lba),
      .i_read_done_ppa    (ppa_t'(ppa_of_r[in_read_idx])),
      .o_stream_slot_valid(slot_valid),
      .i_stream_slot_ready(in_slot_ready),
      .o_stream_slot      (slot),
      .o_policy_offered   (unused_policy_offered),
      .i_stream_done_valid(done_valid),
      .o_stream_done_ready(done_ready),
      .i_stream_done      (done),
      .o_cas_valid        (cas_valid),
      .i_cas_ready        (in_cas_ready),
      .o_cas              (cas),
      .i_cas_done_valid   (cas_done_valid),
      .o_cas_done_ready   (unused_cas_done_ready),
      .i_cas_done_index   (index_t'(in_cas_done_idx)),
      .o_log_valid        (log_valid),
      .i_log_ready        (in_log_ready),
      .o_log_lba          (unused_log_lba),
      .o_log_ppa          (unused_log_ppa),
      .i_gen_req          (in_gen_req),
      .o_gen_clear        (unused_gen_clear),
      .o_offer_idle       (unused_offer_idle),
      .o_resolve_idle     (unused_resolve_idle)
  );

  logic hal_fire;
  logic live_fire;
  logic job_fire;
  logic slot_fire;
  logic done_fire;
  logic cas_fire;

  assign hal_fire  = hal_valid && hal_ready;
  assign live_fire = live_valid && live_ready;
  assign job_fire  = job_valid && in_job_ready;
  assign slot_fire = slot_valid && in_slot_ready;
  assign done_fire = done_valid && done_ready;
  assign cas_fire  = cas_valid && in_cas_ready;

  // handles as loaded, each distinct
  logic [FILL_W-1:0] filled_r;
  logic [GC_HANDLES-1:0][2:0] handle_of_r;
  logic hal_fresh;

  always_comb begin
    hal_fresh = 1'b1;
    for (int i = 0; i < GC_HANDLES; i++) begin
      if (FILL_W'(i) < filled_r && handle_of_r[i] == in_hal_handle) begin
        hal_fresh = 1'b0;
      end
    end
  end

  assign hal_valid = in_hal_go && hal_fresh;

  // live slots, held until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_valid <= 1'b0;
      live <= '0;
    end else if (!live_valid || live_ready) begin
      live_valid <= in_live_go;
      live.ctx   <= in_live_ctx;
      live.lba   <= lba_t'(in_live_lba);
      live.ppa   <= ppa_t'(in_live_ppa);
    end
  end

  // taken slots in take order, which is the order of their read jobs
  logic [GC_HANDLES-1:0][4:0] taken_r;
  logic [FILL_W-1:0] taken_count_r;

  // answers of the neighbours, each for an entry in the right state
  assign read_done_valid = in_read_go && state_r[in_read_idx] == EN_READ;
  assign read_done_lba = lba_t'(in_read_lba_match ? lba_of_r[in_read_idx] : ~lba_of_r[in_read_idx]);
  assign cas_done_valid = in_cas_done_go && state_r[in_cas_done_idx] == EN_RESOLVE;

  logic [POOL_W-1:0] done_idx_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
      done <= '0;
      done_idx_r <= '0;
    end else if (!done_valid || done_ready) begin
      done_valid <= in_done_go && state_r[in_done_idx] == EN_OFFER &&
          !(done_valid && done_idx_r == in_done_idx);
      done_idx_r <= in_done_idx;
      done.stream <= STREAM_RELOC;
      done.kind <= KIND_DATA;
      done.lba <= lba_t'(lba_of_r[in_done_idx]);
      done.handle <= handle_t'(handle_of_r[in_done_idx]);
      done.aux <= AUX_W'(ppa_of_r[in_done_idx]);
      done.ppa <= ppa_t'(in_done_ppa);
      done.failed <= 1'b0;
    end
  end

  // observed outputs
  gc_job_ctx_t job_ctx;
  logic [POOL_W-1:0] job_idx;
  logic [POOL_W-1:0] cas_idx;
  logic [GC_HANDLES-1:0] slot_match;
  logic [POOL_W-1:0] slot_idx;

  assign job_ctx = gc_job_ctx_t'(job.ctx);
  assign job_idx = job_ctx.index[POOL_W-1:0];
  assign cas_idx = cas.index[POOL_W-1:0];

  always_comb begin
    slot_idx = '0;
    for (int i = 0; i < GC_HANDLES; i++) begin
      slot_match[i] = FILL_W'(i) < filled_r && handle_t'(handle_of_r[i]) == slot.handle;
      if (slot_match[i]) begin
        slot_idx = POOL_W'(i);
      end
    end
  end

  // bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled_r <= '0;
      handle_of_r <= '0;
      taken_r <= '0;
      taken_count_r <= '0;
      state_r <= '{default: EN_FREE};
      lba_of_r <= '0;
      ppa_of_r <= '0;
      new_ppa_r <= '0;
      good_r <= '0;
    end else begin
      if (hal_fire) begin
        filled_r <= filled_r + 1'b1;
        handle_of_r[filled_r[POOL_W-1:0]] <= in_hal_handle;
      end

      // take and job are in one order
      if (live_fire && !job_fire) begin
        taken_r[taken_count_r[POOL_W-1:0]] <= {live.ctx, live.lba[1:0], live.ppa[1:0]};
        taken_count_r <= taken_count_r + 1'b1;
      end else if (job_fire) begin
        for (int k = 0; k < GC_HANDLES - 1; k++) begin
          taken_r[k] <= taken_r[k+1];
        end
        if (live_fire) begin
          taken_r[taken_count_r[POOL_W-1:0]-1'b1] <= {live.ctx, live.lba[1:0], live.ppa[1:0]};
        end else begin
          taken_count_r <= taken_count_r - 1'b1;
        end
      end

      if (job_fire) begin
        state_r[job_idx]  <= EN_READ;
        lba_of_r[job_idx] <= taken_r[0][3:2];
        ppa_of_r[job_idx] <= taken_r[0][1:0];
      end
      if (read_done_valid) begin
        state_r[in_read_idx] <= EN_CHECK;
        good_r[in_read_idx]  <= in_read_ok && in_read_lba_match;
      end
      if (slot_fire) begin
        state_r[slot_idx] <= EN_OFFER;
      end
      if (done_fire) begin
        state_r[done_idx_r]   <= EN_COPY;
        new_ppa_r[done_idx_r] <= done.ppa[1:0];
      end
      if (cas_fire) begin
        state_r[cas_idx] <= EN_RESOLVE;
      end
      if (cas_done_valid) begin
        state_r[in_cas_done_idx] <= EN_FREE;
      end
    end
  end

  // entries out of the pool
  logic [FILL_W-1:0] held;

  always_comb begin
    held = taken_count_r;
    for (int i = 0; i < GC_HANDLES; i++) begin
      if (state_r[i] != EN_FREE) begin
        held = held + 1'b1;
      end
    end
  end

  // a free entry shows at the live port once the last return has settled
  logic settled_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_r <= 1'b0;
    end else begin
      settled_r <= !cas_done_valid && !live_fire && !hal_fire;
    end
  end

  // rules
  logic ok_job_owner;
  logic ok_offer_owner;
  logic ok_copy_owner;
  logic ok_poison_owner;
  logic ok_held_room;
  logic ok_free_shown;

  // a read job takes a free entry with that entry's handle and the slot taken first
  assign ok_job_owner = !job_fire || (state_r[job_idx] == EN_FREE && 32'(job_idx) < 32'(filled_r)
      && job.handle == handle_t'(handle_of_r[job_idx]) && job.ppa == ppa_t'(taken_r[0][1:0])
      && job_ctx.ctx == taken_r[0][4] && taken_count_r != '0);
  // an offer names exactly one entry, read good and not yet offered
  assign ok_offer_owner = !slot_fire || (slot_match != '0 && (slot_match & (slot_match - 1'b1)) == '0 && state_r[slot_idx] == EN_CHECK &&
      good_r[slot_idx] && slot.lba == lba_t'(lba_of_r[slot_idx]) &&
      slot.aux == AUX_W'(ppa_of_r[slot_idx]));
  // a CAS resolves one entry once, a copy with its new address and a failed read with poison
  assign ok_copy_owner = !cas_fire || cas.new_entry == ENTRY_POISON ||
      (state_r[cas_idx] == EN_COPY && cas.expected == entry_t'(ppa_of_r[cas_idx]) &&
       cas.new_entry == entry_t'(new_ppa_r[cas_idx]) && cas.lba == lba_t'(lba_of_r[cas_idx]));
  assign ok_poison_owner = !cas_fire || cas.new_entry != ENTRY_POISON ||
      (state_r[cas_idx] == EN_CHECK && !good_r[cas_idx] &&
       cas.expected == entry_t'(ppa_of_r[cas_idx]) && cas.lba == lba_t'(lba_of_r[cas_idx]));
  assign ok_held_room = held <= filled_r;
  // nothing is lost: an entry that is not out is offered again
  assign ok_free_shown = !(settled_r && held < filled_r) || live_ready;

  assign o_ok = {
    ok_free_shown, ok_held_room, ok_poison_owner, ok_copy_owner, ok_offer_owner, ok_job_owner
  };
  assign o_held = held;

  // reachability marks: an entry taken again after its CAS, a poisoned entry
  logic [1:0] cover_r;
  logic [GC_HANDLES-1:0] returned_r;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cover_r <= '0;
      returned_r <= '0;
    end else begin
      if (cas_done_valid) begin
        returned_r[in_cas_done_idx] <= 1'b1;
      end
      if (job_fire && returned_r[job_idx]) begin
        cover_r[0] <= 1'b1;
      end
      if (cas_fire && cas.new_entry == ENTRY_POISON) begin
        cover_r[1] <= 1'b1;
      end
    end
  end

  assign o_cover = cover_r;

  logic unused_bits;

  assign unused_bits = ^{
    unused_policy_offered,
    unused_cas_done_ready,
    log_valid,
    unused_log_lba,
    unused_log_ppa,
    unused_gen_clear,
    unused_offer_idle,
    unused_resolve_idle,
    job,
    slot,
    cas
  };

`ifndef FORMAL
  a_job_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_fire |-> state_r[job_idx] == EN_FREE && job.handle == handle_t'(handle_of_r[job_idx]));
  a_offer_owner :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fire |-> $onehot(
      slot_match
  ) && state_r[slot_idx] == EN_CHECK && good_r[slot_idx]);
  a_copy_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_fire && cas.new_entry != ENTRY_POISON |-> state_r[cas_idx] == EN_COPY &&
      cas.new_entry == entry_t'(new_ppa_r[cas_idx]));
  a_poison_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      cas_fire && cas.new_entry == ENTRY_POISON |-> state_r[cas_idx] == EN_CHECK && !good_r[cas_idx]);
  a_held_room :
  assert property (@(posedge clk) disable iff (!rst_n) held <= filled_r);
  a_free_shown :
  assert property (@(posedge clk) disable iff (!rst_n) ok_free_shown);
`endif

endmodule
