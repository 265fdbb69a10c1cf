module mft_gc_reloc
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_gc_pkg::*;
#(
    parameter int unsigned GC_HANDLES = 64
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,
    input logic     i_running,

    // allocate port of the block
    input  logic    i_hal_valid,
    output logic    o_hal_ready,
    input  handle_t i_hal_handle,

    // live slots
    input  logic     i_live_valid,
    output logic     o_live_ready,
    input  gc_live_t i_live,

    // relocation reads
    output logic       o_job_valid,
    input  logic       i_job_ready,
    output sched_job_t o_job,
    input  logic       i_read_done_valid,
    input  index_t     i_read_done_index,
    input  logic       i_read_done_ok,
    input  lba_t       i_read_done_lba,
    input  ppa_t       i_read_done_ppa,

    // relocation stream
    output logic         o_stream_slot_valid,
    input  logic         i_stream_slot_ready,
    output stream_slot_t o_stream_slot,
    output logic         o_policy_offered,
    output logic         o_starved,
    input  logic         i_stream_done_valid,
    output logic         o_stream_done_ready,
    input  stream_done_t i_stream_done,

    // conditional updates
    output logic    o_cas_valid,
    input  logic    i_cas_ready,
    output gc_cas_t o_cas,
    input  logic    i_cas_done_valid,
    output logic    o_cas_done_ready,
    input  index_t  i_cas_done_index,

    // uncorrectable relocation reads
    output logic o_log_valid,
    input  logic i_log_ready,
    output lba_t o_log_lba,
    output ppa_t o_log_ppa,

    // waits of relocation victims
    input  logic [NUM_CTX-1:0] i_gen_req,
    output logic [NUM_CTX-1:0] o_gen_clear,

    // nothing left to offer, nothing unresolved
    output logic [NUM_CTX-1:0] o_offer_idle,
    output logic [NUM_CTX-1:0] o_resolve_idle
);

  localparam int unsigned POOL_W = $clog2(GC_HANDLES);
  localparam int unsigned HELD_W = $clog2(GC_HANDLES + 1);
  localparam int unsigned CREDIT_W = 10;

  typedef struct packed {
    index_t index;
    ppa_t   ppa;
  } read_job_t;

  typedef struct packed {
    logic         ctx;
    stream_slot_t slot;
  } offer_t;

  // pool
  logic free_valid;
  logic take;
  index_t free_index;
  index_t job_index;
  handle_t job_handle;
  index_t offer_index;
  handle_t offer_handle;
  logic find_load;
  handle_t find_handle;
  logic find_hit;
  index_t find_index;

  mft_gc_pool #(
      .GC_HANDLES(GC_HANDLES)
  ) u_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_running     (i_running),
      .i_hal_valid   (i_hal_valid),
      .o_hal_ready   (o_hal_ready),
      .i_hal_handle  (i_hal_handle),
      .o_free_valid  (free_valid),
      .i_take        (take),
      .o_free_index  (free_index),
      .i_return_valid(i_cas_done_valid),
      .i_return_index(i_cas_done_index),
      .i_job_index   (job_index),
      .o_job_handle  (job_handle),
      .i_offer_index (offer_index),
      .o_offer_handle(offer_handle),
      .i_find_load   (find_load),
      .i_find_handle (find_handle),
      .o_find_hit    (find_hit),
      .o_find_index  (find_index)
  );

  assign o_cas_done_ready = 1'b1;

  // owner and generation of each entry
  logic ctx_r[GC_HANDLES];
  logic gen_r[GC_HANDLES];
  logic cur_gen_r;
  logic done_ctx;
  logic done_gen;

  assign done_ctx = ctx_r[i_cas_done_index[POOL_W-1:0]];
  assign done_gen = gen_r[i_cas_done_index[POOL_W-1:0]];

  // live slots take an entry and queue their read
  logic job_room;
  logic job_valid;
  read_job_t job_head;

  assign o_live_ready = free_valid && job_room;
  assign take = i_live_valid && o_live_ready;

  always_ff @(posedge i_clk) begin
    if (take) begin
      ctx_r[free_index[POOL_W-1:0]] <= i_live.ctx;
      gen_r[free_index[POOL_W-1:0]] <= cur_gen_r;
    end
  end

  mft_fifo_ram #(
      .WIDTH($bits(read_job_t)),
      .DEPTH(GC_HANDLES)
  ) u_read_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .o_ready(job_room),
      .i_data (read_job_t'{index: free_index, ppa: i_live.ppa}),
      .o_valid(job_valid),
      .i_ready(i_job_ready),
      .o_data (job_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign job_index   = job_head.index;
  assign o_job_valid = job_valid;

  always_comb begin
    o_job = '0;
    o_job.cls = CLS_RELOC;
    o_job.op = NOP_READ;
    o_job.ppa = job_head.ppa;
    o_job.handle = job_handle;
    o_job.ctx = gc_job_ctx_t'{
        kind: JOB_RELOC,
        ctx: ctx_r[job_head.index[POOL_W-1:0]],
        reserved: '0,
        index: job_head.index
    };
  end

  // expected lba of each entry
  lba_t lba_rd;

  mft_ram_1r1w #(
      .WIDTH(LBA_W),
      .DEPTH(GC_HANDLES)
  ) u_lba_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (i_read_done_valid),
      .i_rd_addr(i_read_done_index[POOL_W-1:0]),
      .o_rd_data(lba_rd),
      .i_wr_en  (take),
      .i_wr_addr(free_index[POOL_W-1:0]),
      .i_wr_data(i_live.lba)
  );

  // read results, one cycle after the record read
  logic check_valid_r;
  index_t check_index_r;
  logic check_ok_r;
  lba_t check_lba_r;
  ppa_t check_ppa_r;
  logic check_good;
  logic check_ctx;
  gc_reloc_t check_rec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_valid_r <= 1'b0;
    end else begin
      check_valid_r <= i_read_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_read_done_valid) begin
      check_index_r <= i_read_done_index;
      check_ok_r <= i_read_done_ok;
      check_lba_r <= i_read_done_lba;
      check_ppa_r <= i_read_done_ppa;
    end
  end

  assign check_good = check_ok_r && check_lba_r == lba_rd;
  assign check_ctx  = ctx_r[check_index_r[POOL_W-1:0]];
  assign check_rec  = gc_reloc_t'{index: check_index_r, lba: lba_rd, ppa: check_ppa_r};

  // good reads wait per context for the relocation stream
  logic [NUM_CTX-1:0] offer_push;
  logic [NUM_CTX-1:0] offer_room;
  logic [NUM_CTX-1:0] offer_valid;
  logic [NUM_CTX-1:0] offer_pop;
  gc_reloc_t offer_head[NUM_CTX];

  for (genvar c = 0; c < NUM_CTX; c++) begin : g_offer
    assign offer_push[c] = check_valid_r && check_good && check_ctx == 1'(c);

    mft_fifo_ram #(
        .WIDTH($bits(gc_reloc_t)),
        .DEPTH(GC_HANDLES)
    ) u_offer_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(offer_push[c]),
        .o_ready(offer_room[c]),
        .i_data (check_rec),
        .o_valid(offer_valid[c]),
        .i_ready(offer_pop[c]),
        .o_data (offer_head[c]),
        .o_count(),
        .o_empty(),
        .o_full ()
    );
  end

  // failed reads are logged and poisoned
  logic fail_push;
  logic fail_room;
  logic fail_valid;
  logic fail_pop;
  gc_reloc_t fail_head;

  assign fail_push = check_valid_r && !check_good;

  mft_fifo_ram #(
      .WIDTH($bits(gc_reloc_t)),
      .DEPTH(GC_HANDLES)
  ) u_fail_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fail_push),
      .o_ready(fail_room),
      .i_data (check_rec),
      .o_valid(fail_valid),
      .i_ready(fail_pop),
      .o_data (fail_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_log_valid = fail_valid;
  assign o_log_lba = fail_head.lba;
  assign o_log_ppa = fail_head.ppa;
  assign fail_pop = fail_valid && i_log_ready;

  // Maintenance slots take at most MAINT_SHARE/256 of the slots while the policy context has one
  // waiting, and go freely otherwise. Holding them back while the policy context has none ready
  // could keep their handles from the pool that the policy context needs.
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] maint_cost;
  logic maint_allowed;
  logic pick_maint;
  logic out_room;
  logic out_push;
  offer_t out_in;
  offer_t out_head;
  logic out_valid;

  assign maint_cost = CREDIT_W'(9'd256 - {1'b0, i_cfg.maint_share});
  assign maint_allowed = !offer_valid[CTX_POLICY] || credit_r >= maint_cost;
  assign pick_maint = offer_valid[CTX_MAINT] && maint_allowed;
  assign out_push = out_room && (offer_valid[CTX_POLICY] || pick_maint);
  assign offer_pop[CTX_MAINT] = out_room && pick_maint;
  assign offer_pop[CTX_POLICY] = out_room && !pick_maint && offer_valid[CTX_POLICY];
  assign offer_index = pick_maint ? offer_head[CTX_MAINT].index : offer_head[CTX_POLICY].index;

  always_comb begin
    out_in.ctx = pick_maint;
    out_in.slot.stream = STREAM_RELOC;
    out_in.slot.kind = KIND_DATA;
    out_in.slot.lba = pick_maint ? offer_head[CTX_MAINT].lba : offer_head[CTX_POLICY].lba;
    out_in.slot.handle = offer_handle;
    out_in.slot.aux = pick_maint ? offer_head[CTX_MAINT].ppa : offer_head[CTX_POLICY].ppa;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= '0;
    end else if (offer_pop[CTX_MAINT] && offer_valid[CTX_POLICY]) begin
      credit_r <= credit_r - maint_cost;
    end else if (offer_pop[CTX_POLICY] && credit_r < CREDIT_W'(512)) begin
      credit_r <= credit_r + CREDIT_W'(i_cfg.maint_share);
    end
  end

  mft_fifo #(
      .WIDTH($bits(offer_t)),
      .DEPTH(2)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(out_push),
      .o_ready(out_room),
      .i_data (out_in),
      .o_valid(out_valid),
      .i_ready(i_stream_slot_ready),
      .o_data (out_head),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  assign o_stream_slot_valid = out_valid;
  assign o_stream_slot = out_head.slot;
  assign o_policy_offered = out_valid && i_stream_slot_ready && out_head.ctx == 1'(CTX_POLICY);

  // programmed copies, found by their handle
  logic done_valid_r;
  stream_done_t done_r;
  logic done_push;
  logic cas_room;
  logic cas_push;
  gc_cas_t cas_in;

  assign find_load = o_stream_done_ready && i_stream_done_valid;
  assign find_handle = i_stream_done.handle;
  assign done_push = done_valid_r && !fail_pop;
  assign o_stream_done_ready = !done_valid_r || done_push;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
    end else if (o_stream_done_ready) begin
      done_valid_r <= i_stream_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_stream_done_ready && i_stream_done_valid) begin
      done_r <= i_stream_done;
    end
  end

  // a poison goes first, a copy waits a cycle
  assign cas_push = fail_pop || done_push;

  always_comb begin
    if (fail_pop) begin
      cas_in = gc_cas_t'{
          index: fail_head.index,
          lba: fail_head.lba,
          expected: entry_t'(fail_head.ppa),
          new_entry: ENTRY_POISON
      };
    end else begin
      cas_in = gc_cas_t'{
          index: find_index,
          lba: done_r.lba,
          expected: entry_t'(done_r.aux),
          new_entry: entry_t'(done_r.ppa)
      };
    end
  end

  mft_fifo_ram #(
      .WIDTH($bits(gc_cas_t)),
      .DEPTH(GC_HANDLES)
  ) u_cas_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cas_push),
      .o_ready(cas_room),
      .i_data (cas_in),
      .o_valid(o_cas_valid),
      .i_ready(i_cas_ready),
      .o_data (o_cas),
      .o_count(),
      .o_empty(),
      .o_full ()
  );

  // per-context counts: entries not yet offered, entries not yet resolved
  logic [HELD_W-1:0] unoffered_r[NUM_CTX];
  logic [HELD_W-1:0] unresolved_r[NUM_CTX];
  logic [HELD_W-1:0] gen_count_r[2];
  logic offered;
  logic offered_ctx;

  assign offered = out_valid && i_stream_slot_ready;
  assign offered_ctx = out_head.ctx;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        unoffered_r[c]  <= '0;
        unresolved_r[c] <= '0;
      end
      gen_count_r[0] <= '0;
      gen_count_r[1] <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        unoffered_r[c] <= unoffered_r[c] + HELD_W'(take && i_live.ctx == 1'(c)) -
            HELD_W'(offered && offered_ctx == 1'(c)) -
            HELD_W'(fail_push && check_ctx == 1'(c));
        unresolved_r[c] <= unresolved_r[c] + HELD_W'(take && i_live.ctx == 1'(c)) -
            HELD_W'(i_cas_done_valid && done_ctx == 1'(c));
      end
      for (int g = 0; g < 2; g++) begin
        gen_count_r[g] <= gen_count_r[g] + HELD_W'(take && cur_gen_r == 1'(g)) -
            HELD_W'(i_cas_done_valid && done_gen == 1'(g));
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_offer_idle[c]   = unoffered_r[c] == '0;
      o_resolve_idle[c] = unresolved_r[c] == '0;
    end
  end

  // starved: a live slot waits for an entry and every taken entry sits in placement
  // The front end may offer fewer handles than a group has slots. Placement then seals its open
  // relocation group on this signal, because nothing else would bring an entry back.
  logic [HELD_W-1:0] in_place_r;
  logic [HELD_W-1:0] unresolved_sum;
  logic starved_r;

  assign unresolved_sum = unresolved_r[CTX_POLICY] + unresolved_r[CTX_MAINT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_place_r <= '0;
      starved_r  <= 1'b0;
    end else begin
      in_place_r <= in_place_r + HELD_W'(offered) - HELD_W'(find_load);
      starved_r  <= i_live_valid && !free_valid && in_place_r == unresolved_sum &&
          in_place_r != '0;
    end
  end

  assign o_starved = starved_r;

  // generation waits: a waiting context flips the generation once the older one has drained,
  // then waits for the generation it closed
  logic [NUM_CTX-1:0] gen_armed_r;
  logic [NUM_CTX-1:0] gen_wait_r;
  logic [NUM_CTX-1:0] flip;
  logic flip_any;

  always_comb begin
    flip = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      if (i_gen_req[c] && !gen_armed_r[c] && gen_count_r[!cur_gen_r] == '0 && flip == '0) begin
        flip[c] = 1'b1;
      end
    end
  end

  assign flip_any = flip != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_gen_r   <= 1'b0;
      gen_armed_r <= '0;
      gen_wait_r  <= '0;
    end else begin
      if (flip_any) begin
        cur_gen_r <= !cur_gen_r;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        if (!i_gen_req[c] || o_gen_clear[c]) begin
          gen_armed_r[c] <= 1'b0;
        end else if (flip[c]) begin
          gen_armed_r[c] <= 1'b1;
          gen_wait_r[c]  <= cur_gen_r;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      o_gen_clear[c] = i_gen_req[c] && gen_armed_r[c] && gen_count_r[gen_wait_r[c]] == '0;
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^i_cfg;

  // the handle is matched as the copy is taken
  logic unused_handle;
  assign unused_handle = ^done_r.handle;

  // checks
  a_offer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (offer_push & ~offer_room) == '0);
  a_fail_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fail_push |-> fail_room);
  a_cas_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cas_push |-> cas_room);
  a_copy_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid_r |-> find_hit);
  a_copy_relocated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid_r |-> done_r.stream == STREAM_RELOC && done_r.kind == KIND_DATA && !done_r.failed);
  a_resolved_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cas_done_valid |-> unresolved_r[done_ctx] != '0);
  a_in_place_resolved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_place_r <= unresolved_sum);
  a_slot_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_stream_slot_valid && !i_stream_slot_ready |=> o_stream_slot_valid && $stable(
      o_stream_slot
  ));

endmodule
