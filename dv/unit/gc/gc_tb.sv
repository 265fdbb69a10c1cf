// The collector against models of the block manager, translation engine, die scheduler with
// NAND contents, DRAM staging, placement's relocation stream, read epochs and journal barriers,
// written from the architecture and interface specifications.
module gc_tb;
  import mft_pkg::*;
  import mft_place_pkg::*;
  import mft_gc_pkg::*;

  localparam int CHANNELS = 2;
  localparam int DIES = 2;
  localparam int PAGES = 72;
  localparam int DATA_PAGES = PAGES - 3;
  localparam int SUM_COUNT = (PAGES + 60) / 64;
  localparam int GC_START = 6;
  localparam int RESERVE = 2;
  localparam int MAINT_SHARE = 64;
  localparam int GC_PAGE = 64;
  localparam int HANDLES = 256;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h10_0000_0000;
  localparam handle_t REGION_HANDLE_BASE = 32'h8000_0000;
  localparam handle_t HAL_BASE = 32'h4000_0000;
  localparam int WATCHDOG = 1_000_000;
  localparam int NUM_VICTIMS = 6;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // configuration
  mft_cfg_t cfg;

  initial begin
    cfg = '0;
    cfg.channels = 5'(CHANNELS);
    cfg.dies = 4'(DIES);
    cfg.superblocks = 11'd64;
    cfg.pages = 11'(PAGES);
    cfg.max_lba = 32'h0010_0000;
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = REGION_HANDLE_BASE;
    cfg.gc_page = 32'(GC_PAGE);
    cfg.gc_start = 11'(GC_START);
    cfg.reserve = 11'(RESERVE);
    cfg.maint_share = 8'(MAINT_SHARE);
  end

  // reference crc-32c, bit by bit, byte 0 first
  function automatic logic [31:0] crc32c_step(input logic [31:0] c, input logic [7:0] b);
    for (int i = 0; i < 8; i++) begin
      c = (c[0] ^ b[i]) ? ((c >> 1) ^ 32'h82F6_3B78) : (c >> 1);
    end
    return c;
  endfunction

  function automatic logic [31:0] crc32c_ref(input logic [95:0] data);
    logic [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < 12; i++) c = crc32c_step(c, data[8*i+:8]);
    return ~c;
  endfunction

  function automatic oob_t make_oob(input lba_t lba, input logic [2:0] kind,
                                    input logic [1:0] stream);
    oob_t o;
    o = '0;
    o.lba = lba;
    o.seq = seq_t'(lba) + 48'd7;
    o.stream = stream;
    o.kind = kind;
    o.crc = crc32c_ref(o[95:0]);
    return o;
  endfunction

  function automatic ppa_t make_ppa(input int die_id, input int plane, input int block,
                                    input int page, input int slot);
    ppa_t p;
    p.channel = 4'(die_id >> 3);
    p.die = 3'(die_id);
    p.plane = 2'(plane);
    p.block = 10'(block);
    p.page = 11'(page);
    p.slot = 2'(slot);
    return p;
  endfunction

  // dut ports
  logic running;
  logic victim_req_valid;
  logic victim_req_ready;
  victim_req_t victim_req;
  logic victim_rsp_valid;
  victim_rsp_t victim_rsp;
  logic sb_cmd_valid;
  logic sb_cmd_ready;
  sb_cmd_t sb_cmd;
  logic sb_cmd_rsp_valid;
  sb_cmd_rsp_t sb_cmd_rsp;
  logic blk_req_valid;
  logic blk_req_ready;
  sb_t blk_req_sb;
  die_id_t blk_req_die;
  logic blk_rsp_valid;
  die_blocks_t blk_rsp;
  logic [SB_W:0] free_count;
  logic recount_busy;
  logic xreq_valid;
  logic xreq_ready;
  xlate_req_t xreq;
  logic xrsp_valid;
  xlate_rsp_t xrsp;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  sched_done_t done;
  logic mem_req_valid;
  logic mem_req_ready;
  mem_rd_req_t mem_req;
  logic mem_rsp_valid;
  mem_rd_rsp_t mem_rsp;
  logic slot_valid;
  logic slot_ready;
  stream_slot_t slot;
  logic copy_valid;
  logic copy_ready;
  stream_done_t copy;
  logic seal_reloc;
  logic reloc_starved;
  logic hal_valid;
  logic hal_ready;
  handle_t hal_handle;
  logic epoch_flip;
  logic epoch_drained;
  logic jbar_valid;
  logic jbar_ready;
  logic jbar_done_valid;
  logic jbar_done_ready;
  seq_t durable_slow;
  logic host_placed;
  logic host_hold;
  logic maint_valid;
  logic maint_ready;
  maint_req_t maint;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;

  mft_gc u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_cfg              (cfg),
      .i_running          (running),
      .o_victim_req_valid (victim_req_valid),
      .i_victim_req_ready (victim_req_ready),
      .o_victim_req       (victim_req),
      .i_victim_rsp_valid (victim_rsp_valid),
      .i_victim_rsp       (victim_rsp),
      .o_sb_cmd_valid     (sb_cmd_valid),
      .i_sb_cmd_ready     (sb_cmd_ready),
      .o_sb_cmd           (sb_cmd),
      .i_sb_cmd_rsp_valid (sb_cmd_rsp_valid),
      .i_sb_cmd_rsp       (sb_cmd_rsp),
      .o_blk_req_valid    (blk_req_valid),
      .i_blk_req_ready    (blk_req_ready),
      .o_blk_req_sb       (blk_req_sb),
      .o_blk_req_die      (blk_req_die),
      .i_blk_rsp_valid    (blk_rsp_valid),
      .i_blk_rsp          (blk_rsp),
      .i_free_count       (free_count),
      .i_recount_busy     (recount_busy),
      .o_xreq_valid       (xreq_valid),
      .i_xreq_ready       (xreq_ready),
      .o_xreq             (xreq),
      .i_xrsp_valid       (xrsp_valid),
      .i_xrsp             (xrsp),
      .o_job_valid        (job_valid),
      .i_job_ready        (job_ready),
      .o_job              (job),
      .i_done_valid       (done_valid),
      .o_done_ready       (done_ready),
      .i_done             (done),
      .o_mem_rd_req_valid (mem_req_valid),
      .i_mem_rd_req_ready (mem_req_ready),
      .o_mem_rd_req       (mem_req),
      .i_mem_rd_rsp_valid (mem_rsp_valid),
      .i_mem_rd_rsp       (mem_rsp),
      .o_stream_slot_valid(slot_valid),
      .i_stream_slot_ready(slot_ready),
      .o_stream_slot      (slot),
      .i_stream_done_valid(copy_valid),
      .o_stream_done_ready(copy_ready),
      .i_stream_done      (copy),
      .o_seal_reloc       (seal_reloc),
      .o_reloc_starved    (reloc_starved),
      .i_hal_valid        (hal_valid),
      .o_hal_ready        (hal_ready),
      .i_hal_handle       (hal_handle),
      .o_epoch_flip       (epoch_flip),
      .i_epoch_drained    (epoch_drained),
      .o_jbar_valid       (jbar_valid),
      .i_jbar_ready       (jbar_ready),
      .i_jbar_done_valid  (jbar_done_valid),
      .o_jbar_done_ready  (jbar_done_ready),
      .i_durable_slow     (durable_slow),
      .i_host_placed      (host_placed),
      .o_host_hold        (host_hold),
      .i_maint_valid      (maint_valid),
      .o_maint_ready      (maint_ready),
      .i_maint            (maint),
      .o_log_valid        (log_valid),
      .i_log_ready        (log_ready),
      .o_log              (log_entry)
  );

  // ------------------------------------------------------------------------------------------
  // NAND contents and the mapping table

  // victims: superblock, stream, close stamp and the faults planted in them
  int victim_sb[NUM_VICTIMS];
  logic [1:0] victim_stream[NUM_VICTIMS];
  longint victim_stamp[NUM_VICTIMS];
  bit victim_maint[NUM_VICTIMS];
  int victim_of_sb[int];

  logic [3:0] die_mask[int];  // key sb * 256 + die_id
  int die_block[int];  // key (sb * 256 + die_id) * 4 + plane

  lba_t slot_lba[int];  // written data slots, key ppa
  bit slot_pad[int];
  entry_t map[lba_t];
  lba_t next_lba;
  ppa_t next_other;

  // expected outcome per lba that was live in a victim when it was made
  int live_victim[lba_t];
  bit host_changed[lba_t];
  bit poison_planted[lba_t];
  bit reloc_fault[int];  // key ppa: 1 uncorrectable, via reloc_wrong a wrong lba
  bit reloc_wrong[int];
  lba_t hidden_lba;

  // faults of summary reads and staging beats
  bit sum_uncorrectable[int];  // key (sb * 256 + die_id) * 32 + k
  bit sum_bad_crc[int];

  // READ_OOB faults planted on live slots as they are first read, key ppa
  int oob_fail_left[int];
  int oob_attempts[int];
  int oob_failed[int];
  lba_t unreadable_lba[int];
  int oob_recovered;
  bit beat_slverr[int];  // key (sb * 256 + die_id) * 32 * 128 + k * 128 + beat
  int erase_fail_key;

  function automatic int die_key(input int sb, input int die_id);
    return sb * 256 + die_id;
  endfunction

  function automatic int ppa_sb(input ppa_t p);
    int die_id;
    die_id = {p.channel, p.die};
    foreach (victim_sb[v]) begin
      if (die_mask.exists(
              die_key(victim_sb[v], die_id)
          ) && die_mask[die_key(
              victim_sb[v], die_id
          )][p.plane] && die_block[die_key(
              victim_sb[v], die_id
          )*4+p.plane] == int'(p.block)) begin
        return victim_sb[v];
      end
    end
    return -1;
  endfunction

  // summary slot k read at the given address: page, rank of the good plane, slot
  function automatic int summary_slot(input int sb, input ppa_t p);
    int d;
    int rank;
    int good;
    d = {p.channel, p.die};
    rank = -1;
    good = 0;
    for (int q = 0; q < 4; q++) begin
      if (die_mask[die_key(sb, d)][q]) begin
        if (q == int'(p.plane)) rank = good;
        good++;
      end
    end
    if (rank < 0 || int'(p.page) < DATA_PAGES) return 31;
    return (int'(p.page) - DATA_PAGES) * good * 4 + rank * 4 + int'(p.slot);
  endfunction

  // dies of a victim with reads of one kind in flight
  function automatic int dies_busy(input int sb, input int out[int]);
    int n;
    n = 0;
    foreach (out[key]) begin
      if (key / 256 == sb && out[key] > 0) n++;
    end
    return n;
  endfunction

  function automatic int mapped_into(input int sb);
    int n;
    n = 0;
    foreach (map[l]) begin
      if (map[l][12:2] != 11'h7FF && ppa_sb(ppa_t'(map[l])) == sb) n++;
    end
    return n;
  endfunction

  function automatic int capacity_of(input int sb);
    int n;
    n = 0;
    for (int d = 0; d < 16 * 8; d++) begin
      if (die_mask.exists(die_key(sb, d))) begin
        for (int p = 0; p < 4; p++) n += die_mask[die_key(sb, d)][p] ? DATA_PAGES * 4 : 0;
      end
    end
    return n;
  endfunction

  task automatic make_victim(input int v, input int sb, input logic [1:0] stream,
                             input longint stamp, input bit maint_victim, input bit dead = 1'b0);
    lba_t recent[$];
    victim_sb[v] = sb;
    victim_stream[v] = stream;
    victim_stamp[v] = stamp;
    victim_maint[v] = maint_victim;
    victim_of_sb[sb] = v;
    for (int ch = 0; ch < CHANNELS; ch++) begin
      for (int dn = 0; dn < DIES; dn++) begin
        int d;
        int k;
        logic [3:0] mask;
        d = ch * 8 + dn;
        k = die_key(sb, d);
        mask = 4'b1111;
        if (v == 0 && d == 1) mask = 4'b1011;
        if (v == 1 && d == 8) mask = 4'b0100;
        if (v == 2 && d == 9) mask = 4'b1100;
        die_mask[k] = mask;
        for (int p = 0; p < 4; p++) begin
          die_block[k*4+p] = sb;
        end
        if (v == 0 && d == 9) die_block[k*4+0] = 1000 + sb;
        for (int p = 0; p < 4; p++) begin
          if (!mask[p]) continue;
          for (int pg = 0; pg < DATA_PAGES; pg++) begin
            for (int s = 0; s < 4; s++) begin
              ppa_t a;
              int   r;
              a = make_ppa(d, p, die_block[k*4+p], pg, s);
              r = $urandom_range(99);
              if (r < 8) begin
                slot_pad[a] = 1'b1;
              end else if (r < 13 && recent.size() > 0 && !dead) begin
                // a later copy of an lba already in this victim takes its mapping
                lba_t l;
                l = recent[$urandom_range(recent.size()-1)];
                slot_lba[a] = l;
                map[l] = entry_t'(a);
              end else begin
                lba_t l;
                l = next_lba++;
                slot_lba[a] = l;
                recent.push_back(l);
                if (recent.size() > 40) void'(recent.pop_front());
                if (r < 60 && !dead) begin
                  map[l] = entry_t'(a);
                end else begin
                  map[l] = entry_t'(next_other);
                  next_other.page = next_other.page + 1'b1;
                end
              end
            end
          end
        end
      end
    end

    // live lbas and planted read faults
    foreach (slot_lba[a]) begin
      lba_t l;
      l = slot_lba[a];
      if (map.exists(l) && map[l] == entry_t'(a) && ppa_sb(ppa_t'(a)) == sb) begin
        live_victim[l] = v;
        if (!maint_victim && $urandom_range(99) < 2) begin
          reloc_fault[a] = 1'b1;
          reloc_wrong[a] = $urandom_range(1);
          poison_planted[l] = 1'b1;
        end
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // traffic and checks

  // block manager model
  int policy_next;
  int state_of[int];  // 0 closed, 1 victim, 2 erasing, 3 free, 4 parked, 5 retired
  int victim_req_wait;
  victim_req_t victim_req_r;
  int cmd_wait;
  sb_cmd_t cmd_r;
  int blk_wait;
  sb_t blk_sb_r;
  die_id_t blk_die_r;
  int policy_active_sb;
  bit host_since_policy;
  bit policy_low_gain;
  int policy_active_index;
  longint zero_read_cycle[int];
  longint last_flip;
  longint last_drained_after_flip;
  longint epoch_flipped[int];
  bit epoch_done[int];
  bit park_logged[int];
  bit recount_seen[int];
  int reads_after_nonzero[int];
  bit first_count_seen[int];
  bit first_count_zero[int];
  bit slot_checked[int];

  // scheduler model
  typedef struct {
    sched_job_t job;
    longint due;
  } pending_job_t;
  pending_job_t jobs[$];
  int erase_seen[int];
  int erase_failed_ppa;
  int stage_src[int];  // staging page to (sb, die, k)
  int summary_out[int];  // reads in flight by die key
  int reloc_out[int];
  int summary_dies[int];  // most dies with reads in flight at once, by victim
  int reloc_dies[int];
  bit stage_pending[int];  // staging page with its summary read not yet done
  bit summary_seen[int];  // key (sb * 256 + die_id) * 32 + k
  bit handle_busy[handle_t];
  lba_t handle_lba[handle_t];
  ppa_t handle_ppa[handle_t];
  handle_t pool_handles[$];

  // translation model
  typedef struct {
    xlate_rsp_t rsp;
    longint due;
    int sb;
  } pending_rsp_t;
  pending_rsp_t xrsps[$];

  // memory model
  typedef struct {
    mem_rd_rsp_t rsp;
    longint due;
    int page;
  } pending_mem_t;
  pending_mem_t mems[$];

  // placement model: open group, sealed copies
  stream_done_t open_group[$];
  typedef struct {
    stream_done_t copy;
    longint due;
  } pending_copy_t;
  pending_copy_t copies[$];
  ppa_t next_copy;
  entry_t copy_of[lba_t];

  // journal barriers
  longint jbar_due[$];
  longint jbar_req_time[$];
  longint answered_req_time;
  longint last_cas_resp[int];

  // pacing model
  longint pace_counter;
  longint pace_delta;
  bit pace_clear;
  longint pace_valid;
  longint pace_capacity;
  bit pace_expect;
  longint pace_room;
  int pace_stable;
  int hold_checks;

  // counts
  int lookups;
  bit looked_up[lba_t];
  bit reloc_read[int];
  bit oob_read[int];
  int cas_count;
  int relocations;
  int oob_reads;
  int summary_reads;
  int host_overwrites;
  int seals;
  int starved_seals;
  int pool_limit;
  int logs_reloc;
  int victims_done;
  int maint_sent;

  task automatic resolve_cas(input xlate_req_t r, output xlate_rsp_t rsp);
    entry_t old;
    old = map.exists(r.lba) ? map[r.lba] : ENTRY_UNMAPPED;
    rsp = '0;
    rsp.cookie = r.cookie;
    rsp.old_entry = old;
    if (r.op == XOP_LOOKUP) begin
      rsp.success = 1'b1;
    end else begin
      rsp.success = old == r.expected;
      if (rsp.success) map[r.lba] = r.new_entry;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_req_wait <= 0;
    end else begin
      cycle++;

      // victim channel
      if (victim_req_valid && victim_req_ready) begin
        victim_req_r = victim_req;
        victim_req_wait = 2 + $urandom_range(3);
      end
      victim_rsp_valid <= 1'b0;
      if (victim_req_wait > 0) begin
        victim_req_wait--;
        if (victim_req_wait == 0) begin
          victim_rsp_t r;
          int v;
          r = '0;
          v = -1;
          if (victim_req_r.kind == VR_POLICY) begin
            while (policy_next < NUM_VICTIMS && victim_maint[policy_next]) policy_next++;
            if (policy_next < NUM_VICTIMS && free_count < 11'(GC_START)) begin
              v = policy_next++;
            end
          end else if (victim_req_r.kind == VR_NAMED && victim_of_sb.exists(
                  int'(victim_req_r.sb)
              )) begin
            v = victim_of_sb[int'(victim_req_r.sb)];
            if (!victim_maint[v] || state_of[victim_sb[v]] != 0) v = -1;
          end else if (victim_req_r.kind != VR_NAMED) begin
            fail("victim request of an unknown kind");
          end
          if (v >= 0) begin
            r.found = 1'b1;
            r.sb = sb_t'(victim_sb[v]);
            r.stream = victim_stream[v];
            r.valid = slots_t'(mapped_into(victim_sb[v]));
            r.capacity = slots_t'(capacity_of(victim_sb[v]));
            r.close_stamp = seq_t'(victim_stamp[v]);
            state_of[victim_sb[v]] = 1;
            first_count_seen[victim_sb[v]] = 1'b0;
            if (victim_req_r.kind == VR_POLICY) begin
              policy_active_sb = victim_sb[v];
              policy_active_index = v;
              policy_low_gain = longint'(r.capacity) - longint'(r.valid) <
                  (longint'(free_count) <= RESERVE ? 1 : host_since_policy ? 48 : 192);
              if (!policy_low_gain) host_since_policy = 1'b0;
              pace_clear = !policy_low_gain;
              pace_valid = r.valid;
              pace_capacity = r.capacity;
            end
          end
          victim_rsp_valid <= 1'b1;
          victim_rsp <= r;
        end
      end
      victim_req_ready <= victim_req_wait == 0 && $urandom_range(3) != 0;

      // superblock commands
      if (sb_cmd_valid && sb_cmd_ready) begin
        cmd_r = sb_cmd;
        cmd_wait = 1 + $urandom_range(3);
      end
      sb_cmd_rsp_valid <= 1'b0;
      if (cmd_wait > 0) begin
        cmd_wait--;
        if (cmd_wait == 0) begin
          int sb;
          int count;
          sb = int'(cmd_r.sb);
          count = mapped_into(sb);
          if (!state_of.exists(sb) || state_of[sb] == 0)
            fail($sformatf("command %0d for sb %0d that is no victim", cmd_r.op, sb));
          case (cmd_r.op)
            SBC_READ: begin
              if (!first_count_seen[sb]) begin
                // the count after the eligibility wait, before any slot of the victim is read
                first_count_seen[sb] = 1'b1;
                first_count_zero[sb] = count == 0;
                if (slot_checked.exists(sb))
                  fail($sformatf("first count of sb %0d read after its slot checks began", sb));
                if (victim_stream[victim_of_sb[sb]] != STREAM_RELOC &&
                    durable_slow < seq_t'(victim_stamp[victim_of_sb[sb]]))
                  fail($sformatf("count of host victim %0d read before its stamp was durable", sb));
              end else if (answered_req_time == 0 || (last_cas_resp.exists(
                      sb
                  ) && answered_req_time < last_cas_resp[sb]))
                fail($sformatf(
                     "count of sb %0d read before a journal barrier after its last CAS", sb));
              else if (count == 0) zero_read_cycle[sb] = cycle;
              else reads_after_nonzero[sb]++;
              if (count != 0 && $test$plusargs("debug")) begin
                int shown;
                shown = 0;
                foreach (map[l]) begin
                  if (shown < 5 && map[l][12:2] != 11'h7FF && ppa_sb(ppa_t'(map[l])) == sb) begin
                    $display(
                        "  sb %0d still mapped: lba %h at %h, live %0d, copy %0d, slot lba %h, looked up %0d, decided %0d live %0d taken %0d, read %0d, oob read %0d, slot checked %0d",
                        sb, l, map[l], live_victim.exists(l), copy_of.exists(l), slot_lba.exists(
                        map[l]) ? slot_lba[map[l]] : 32'hFFFF_FFFF, looked_up.exists(l),
                        decided.exists(l), decided_live.exists(l), taken.exists(l),
                        reloc_read.exists(map[l]), oob_read.exists(map[l]), checked_ppa.exists(
                        map[l]));
                    shown++;
                  end
                end
              end
            end
            SBC_ERASING: begin
              if (count != 0) fail($sformatf("sb %0d erasing with %0d mapped slots", sb, count));
              if (!epoch_done.exists(sb) || !epoch_done[sb])
                fail($sformatf("sb %0d erasing without a drained read epoch after its count", sb));
              state_of[sb] = 2;
            end
            SBC_ERASED, SBC_RETIRE: begin
              int expect_blocks;
              expect_blocks = 0;
              for (int d = 0; d < 128; d++) begin
                if (die_mask.exists(die_key(sb, d))) begin
                  for (int p = 0; p < 4; p++) begin
                    if (die_mask[die_key(sb, d)][p]) begin
                      expect_blocks++;
                      if (!erase_seen.exists(
                              int'(make_ppa(d, p, die_block[die_key(sb, d)*4+p], 0, 0))
                          ))
                        fail($sformatf("sb %0d block of die %0d plane %0d not erased", sb, d, p));
                    end
                  end
                end
              end
              if (state_of[sb] != 2) fail($sformatf("sb %0d finished without erasing", sb));
              if ((cmd_r.op == SBC_RETIRE) != (erase_fail_key == die_key(sb, 0)))
                fail($sformatf("sb %0d finished with command %0d", sb, cmd_r.op));
              state_of[sb] = cmd_r.op == SBC_RETIRE ? 5 : 3;
              victims_done++;
              if (sb == policy_active_sb) policy_active_sb = -1;
            end
            SBC_PARK: begin
              if (count == 0) fail($sformatf("sb %0d parked with no mapped slot", sb));
              if (!recount_seen[sb])
                fail($sformatf("sb %0d parked without waiting for the recount", sb));
              if (reads_after_nonzero[sb] < 2)
                fail($sformatf("sb %0d parked without a second count", sb));
              state_of[sb] = 4;
              victims_done++;
              if (sb == policy_active_sb) policy_active_sb = -1;
            end
            SBC_RELEASE: begin
              if (sb != policy_active_sb || !policy_low_gain)
                fail($sformatf("sb %0d released although it frees enough or is no policy victim", sb));
              state_of[sb] = 0;
              policy_next = policy_active_index;
              policy_active_sb = -1;
            end
            default: fail($sformatf("unexpected command %0d", cmd_r.op));
          endcase
          sb_cmd_rsp_valid <= 1'b1;
          sb_cmd_rsp <= '{sb: cmd_r.sb, valid: slots_t'(count), erases: '0};
        end
      end
      sb_cmd_ready <= cmd_wait == 0 && $urandom_range(3) != 0;

      // recount: busy while the parked victim waits, so the second count is after it ends
      if (recount_busy && $urandom_range(199) == 0) begin
        recount_busy <= 1'b0;
      end
      if (recount_busy) begin
        foreach (reads_after_nonzero[sb]) begin
          if (reads_after_nonzero[sb] > 1)
            fail($sformatf("sb %0d counted again during the recount", sb));
        end
      end
      foreach (reads_after_nonzero[sb]) begin
        if (reads_after_nonzero[sb] == 1 && !recount_seen[sb]) begin
          recount_busy <= 1'b1;
          recount_seen[sb] = 1'b1;
        end
      end

      // block lists, answered in the next cycle
      blk_rsp_valid <= 1'b0;
      if (blk_req_valid && blk_req_ready) begin
        int k;
        die_blocks_t b;
        k = die_key(int'(blk_req_sb), int'(blk_req_die));
        if (!die_mask.exists(k)) fail("block list of an unknown die");
        b.plane_mask = die_mask[k];
        for (int p = 0; p < 4; p++) b.block[p] = BLOCK_W'(die_block[k*4+p]);
        if (blk_req_die[2:0] >= 3'(DIES) || blk_req_die[6:3] >= 4'(CHANNELS))
          fail("block list of a die outside the geometry");
        blk_rsp_valid <= 1'b1;
        blk_rsp <= b;
      end
      blk_req_ready <= $urandom_range(3) != 0;

      // scheduler jobs
      if (job_valid && job_ready) begin
        gc_job_ctx_t c;
        int sb;
        c  = gc_job_ctx_t'(job.ctx);
        sb = ppa_sb(job.ppa);
        if (sb < 0) fail($sformatf("job %0d at ppa %h outside every victim", job.op, job.ppa));
        else if (state_of[sb] == 0 || state_of[sb] >= 3)
          fail($sformatf("job for sb %0d in state %0d", sb, state_of[sb]));
        if (sb >= 0 && job.op == NOP_READ) begin
          slot_checked[sb] = 1'b1;
          if (!first_count_seen.exists(sb) || !first_count_seen[sb])
            fail($sformatf("sb %0d read before its count after the eligibility wait", sb));
          else if (first_count_zero[sb])
            fail($sformatf("sb %0d read although its count after the wait was zero", sb));
        end
        case (job.op)
          NOP_READ: begin
            if (job.cls != CLS_RELOC) fail("read job of another class");
            if (c.kind == JOB_SUMMARY) begin
              int   d;
              int   k;
              int   n;
              int   planes[$];
              int   ring;
              ppa_t want;
              summary_reads++;
              d = {job.ppa.channel, job.ppa.die};
              k = summary_slot(sb, job.ppa);
              planes.delete();
              for (int p = 0; p < 4; p++) if (die_mask[die_key(sb, d)][p]) planes.push_back(p);
              n = planes.size() * 4;
              want = make_ppa(
                d,
                planes[(k%n)/4],
                die_block[die_key(
                  sb, d
                )*4+planes[(k%n)/4]],
                DATA_PAGES + k / n,
                k % 4
              );
              if (job.ppa != want)
                fail($sformatf("summary slot %0d read at %h, not %h", k, job.ppa, want));
              if (k / n >= 3) fail("summary read beyond the last wordline");
              if (k >= SUM_COUNT) fail("summary slot beyond the count");
              ring = int'(job.handle - REGION_HANDLE_BASE) - GC_PAGE - 32 * int'(c.ctx);
              if (ring < 0 || ring >= 32 || int'(c.index) != ring)
                fail($sformatf("summary read into handle %h with index %0d", job.handle, c.index));
              else begin
                int page;
                page = GC_PAGE + 32 * int'(c.ctx) + ring;
                if (stage_pending.exists(page))
                  fail($sformatf("summary read into staging page %0d while one is pending", page));
                foreach (mems[i]) begin
                  if (mems[i].page == page)
                    fail($sformatf("staging page %0d reused with beats in flight", page));
                end
                stage_pending[page] = 1'b1;
              end
              if (summary_seen.exists(die_key(sb, d) * 32 + k))
                fail($sformatf("summary slot %0d of die %0d read twice", k, d));
              summary_seen[die_key(sb, d)*32+k] = 1'b1;
              summary_out[die_key(sb, d)]++;
              if (dies_busy(sb, summary_out) > summary_dies[sb])
                summary_dies[sb] = dies_busy(sb, summary_out);
              if (sb >= 0 && victim_stream[victim_of_sb[sb]] != STREAM_RELOC &&
                  durable_slow < seq_t'(victim_stamp[victim_of_sb[sb]]))
                fail($sformatf("host victim %0d read before its stamp was durable", sb));
            end else if (c.kind == JOB_RELOC) begin
              relocations++;
              reloc_read[job.ppa] = 1'b1;
              reloc_out[die_key(sb, {job.ppa.channel, job.ppa.die})]++;
              if (dies_busy(sb, reloc_out) > reloc_dies[sb])
                reloc_dies[sb] = dies_busy(sb, reloc_out);
              if (!slot_lba.exists(job.ppa))
                fail($sformatf("relocation read of a slot without data %h", job.ppa));
              if (handle_busy.exists(job.handle) && handle_busy[job.handle])
                fail("relocation read into a handle in use");
              if (!pool_handles_has(job.handle))
                fail("relocation read into a handle not of the pool");
              handle_busy[job.handle] = 1'b1;
              handle_lba[job.handle]  = slot_lba[job.ppa];
              handle_ppa[job.handle]  = job.ppa;
            end else begin
              fail("read job of an unknown kind");
            end
          end
          NOP_READ_OOB: begin
            oob_reads++;
            oob_read[job.ppa] = 1'b1;
            if (c.kind != JOB_OOB || job.cls != CLS_RELOC)
              fail("oob read with a wrong kind or class");
            if (int'(job.ppa.page) >= DATA_PAGES) fail("oob read beyond the data pages");

            // retries: the attempt number follows the failed reads of the slot
            if (!oob_attempts.exists(job.ppa)) oob_attempts[job.ppa] = 0;
            if (!oob_failed.exists(job.ppa)) oob_failed[job.ppa] = 0;
            if (int'(c.index) != oob_attempts[job.ppa])
              fail($sformatf("oob read of %h as attempt %0d after %0d reads", job.ppa, c.index,
                             oob_attempts[job.ppa]));
            if (oob_attempts[job.ppa] > oob_failed[job.ppa])
              fail($sformatf("oob read of %h again after a good read", job.ppa));
            if (oob_attempts[job.ppa] > OOB_RETRIES)
              fail($sformatf("oob read of %h more than %0d times", job.ppa, OOB_RETRIES + 1));
            oob_attempts[job.ppa]++;

            // plant faults on the first live slots read: two that recover, one that never does
            if (c.index == 0 && slot_lba.exists(job.ppa) && !reloc_fault.exists(job.ppa) &&
                map[slot_lba[job.ppa]] == entry_t'(job.ppa)) begin
              if (sb == 10 && oob_fail_left.size() < 2) begin
                oob_fail_left[job.ppa] = oob_fail_left.size() + 1;
              end else if (sb == 12 && unreadable_lba.size() == 0) begin
                oob_fail_left[job.ppa] = OOB_RETRIES + 1;
                unreadable_lba[job.ppa] = slot_lba[job.ppa];
              end
            end
          end
          NOP_ERASE: begin
            if (c.kind != JOB_ERASE || job.cls != CLS_ERASE)
              fail("erase with a wrong kind or class");
            if (job.ppa.page != '0 || job.ppa.slot != '0) fail("erase with page or slot set");
            if (erase_seen.exists(int'(job.ppa))) fail("block erased twice");
            erase_seen[int'(job.ppa)] = 1;
            if (state_of[sb] != 2) fail($sformatf("erase of sb %0d before SBC_ERASING", sb));
            if (mapped_into(sb) != 0) fail($sformatf("erase of sb %0d with mapped slots", sb));
          end
          default: fail("unknown job");
        endcase
        jobs.push_back('{job: job, due: cycle + 5 + $urandom_range(60)});
      end
      job_ready <= $urandom_range(4) != 0;

      // completions, any order
      if (done_valid && done_ready) begin
        // taken
      end else if (done_valid) begin
        // held
      end
      if (!done_valid || done_ready) begin
        done_valid <= 1'b0;
        if (jobs.size() > 0 && $urandom_range(2) != 0) begin
          int i;
          i = $urandom_range(jobs.size() - 1);
          if (jobs[i].due <= cycle) begin
            sched_done_t d;
            gc_job_ctx_t c;
            sched_job_t j;
            int sb;
            j = jobs[i].job;
            jobs.delete(i);
            c = gc_job_ctx_t'(j.ctx);
            sb = ppa_sb(j.ppa);
            d = '0;
            d.ppa = j.ppa;
            d.ctx = j.ctx;
            d.status = CST_CLEAN;
            case (j.op)
              NOP_READ: begin
                if (c.kind == JOB_SUMMARY) begin
                  int key;
                  key   = die_key(sb, {j.ppa.channel, j.ppa.die}) * 32 + summary_slot(sb, j.ppa);
                  d.oob = make_oob(32'hFFFF_FFFF, KIND_SUMMARY, victim_stream[victim_of_sb[sb]]);
                  if (sum_uncorrectable.exists(key)) d.status = CST_UNCORRECTABLE;
                  if (sum_bad_crc.exists(key)) d.oob.crc = ~d.oob.crc;
                  stage_src[int'(j.handle-REGION_HANDLE_BASE)] = key;
                  summary_out[die_key(sb, {j.ppa.channel, j.ppa.die})]--;
                  stage_pending.delete(int'(j.handle - REGION_HANDLE_BASE));
                end else begin
                  reloc_out[die_key(sb, {j.ppa.channel, j.ppa.die})]--;
                  d.oob = make_oob(slot_lba[j.ppa], KIND_DATA, victim_stream[victim_of_sb[sb]]);
                  if (reloc_fault.exists(j.ppa)) begin
                    if (reloc_wrong[j.ppa])
                      d.oob = make_oob(slot_lba[j.ppa] ^ 32'h1, KIND_DATA, 2'd0);
                    else d.status = CST_UNCORRECTABLE;
                    handle_busy[j.handle] = 1'b0;
                  end
                end
              end
              NOP_READ_OOB: begin
                if (slot_lba.exists(j.ppa)) d.oob = make_oob(slot_lba[j.ppa], KIND_DATA, 2'd0);
                else if (slot_pad.exists(j.ppa)) d.oob = make_oob(32'hFFFF_FFFF, KIND_PAD, 2'd0);
                else d.oob = '1;
                if (oob_fail_left.exists(j.ppa) && oob_fail_left[j.ppa] > 0) begin
                  // the second read of a slot returns clean with a broken crc
                  if (oob_fail_left[j.ppa] == 2) begin
                    d.oob.crc = d.oob.crc ^ (32'h1 << $urandom_range(31));
                  end else begin
                    d.status = CST_UNCORRECTABLE;
                    d.oob = {$urandom, $urandom, $urandom, $urandom};
                  end
                  oob_fail_left[j.ppa]--;
                  oob_failed[j.ppa]++;
                end else if (oob_failed.exists(j.ppa) && oob_failed[j.ppa] > 0) begin
                  oob_recovered++;
                end
              end
              default: begin
                if (erase_fail_key >= 0 && die_key(
                        sb, {j.ppa.channel, j.ppa.die}
                    ) == erase_fail_key + 9 && erase_failed_ppa < 0) begin
                  d.status = CST_ERASE_FAIL;
                  erase_failed_ppa = int'(j.ppa);
                end
              end
            endcase
            done_valid <= 1'b1;
            done <= d;
          end
        end
      end

      // staging reads
      if (mem_req_valid && mem_req_ready) begin
        mem_rd_rsp_t r;
        int page;
        int beat;
        int src;
        int sb;
        int d;
        int k;
        int pg;
        page = int'((mem_req.addr - REGION_BASE) >> 12);
        beat = int'(mem_req.addr[11:5]);
        r = '0;
        r.tag = mem_req.tag;
        if (mem_req.addr[4:0] != '0) fail("unaligned staging read");
        if (page < GC_PAGE || page >= GC_PAGE + 64)
          fail($sformatf("read outside the staging area, page %0d", page));
        if (!stage_src.exists(page) || stage_pending.exists(page))
          fail("staging page read before its summary");
        src = stage_src[page];
        sb  = src / 32 / 256;
        d   = (src / 32) % 256;
        k   = src % 32;
        pg  = 64 * k + beat / 2;
        if (pg >= DATA_PAGES) fail("staging beat beyond the data pages fetched");
        if (die_mask[die_key(sb, d)][2*(beat%2)+:2] == 2'b00)
          fail("staging beat of absent planes fetched");
        for (int w = 0; w < 8; w++) begin
          int   p;
          ppa_t a;
          p = 2 * (beat % 2) + w / 4;
          a = make_ppa(d, p, die_block[die_key(sb, d)*4+p], pg, w % 4);
          r.data[32*w+:32] = (die_mask[die_key(sb, d)][p] && slot_lba.exists(a)) ? slot_lba[a] :
              32'hFFFF_FFFF;
        end
        if (beat_slverr.exists(src * 128 + beat)) begin
          r.resp = AXI_RESP_SLVERR;
          r.data = {8{32'h0000_0005}};
          beat_slverr.delete(src * 128 + beat);
        end
        mems.push_back('{rsp: r, due: cycle + 20 + $urandom_range(40), page: page});
      end
      mem_req_ready <= $urandom_range(3) != 0;
      mem_rsp_valid <= 1'b0;
      if (mems.size() > 0) begin
        int i;
        i = $urandom_range(mems.size() - 1);
        if (mems[i].due <= cycle) begin
          mem_rsp_valid <= 1'b1;
          mem_rsp <= mems[i].rsp;
          mems.delete(i);
        end
      end

      // translation requests, applied at acceptance, answered in any order
      if (xreq_valid && xreq_ready) begin
        xlate_rsp_t r;
        gc_cookie_t ck;
        ck = gc_cookie_t'(xreq.cookie);
        if (xreq.op == XOP_LOOKUP) begin
          lookups++;
          looked_up[xreq.lba] = 1'b1;
          if (ck.cas) fail("lookup with a CAS cookie");
        end else if (xreq.op == XOP_CAS) begin
          int sb;
          cas_count++;
          sb = ppa_sb(ppa_t'(xreq.expected));
          if (!ck.cas) fail("CAS without a CAS cookie");
          if (sb < 0) fail("CAS expecting an address outside every victim");
          if (!slot_lba.exists(xreq.expected) || slot_lba[xreq.expected] != xreq.lba)
            fail($sformatf(
                 "CAS of lba %h expecting %h, which holds another lba", xreq.lba, xreq.expected));
          if (xreq.new_entry == ENTRY_POISON) begin
            if (!reloc_fault.exists(xreq.expected))
              fail($sformatf("lba %h poisoned without a read fault", xreq.lba));
          end else if (!copy_of.exists(xreq.lba) || copy_of[xreq.lba] != xreq.new_entry) begin
            fail($sformatf("CAS of lba %h to %h, which is not its copy", xreq.lba, xreq.new_entry));
          end
        end else begin
          fail("unexpected translation request");
        end
        resolve_cas(xreq, r);
        xrsps.push_back('{rsp: r, due: cycle + 3 + $urandom_range(80),
                        sb: xreq.op == XOP_CAS ? ppa_sb(ppa_t'(xreq.expected)) : -1});
      end
      xreq_ready <= $urandom_range(3) != 0;
      xrsp_valid <= 1'b0;
      if (xrsps.size() > 0) begin
        int i;
        i = $urandom_range(xrsps.size() - 1);
        if (xrsps[i].due <= cycle) begin
          gc_cookie_t ck;
          ck = gc_cookie_t'(xrsps[i].rsp.cookie);
          xrsp_valid <= 1'b1;
          xrsp <= xrsps[i].rsp;
          if (ck.cas) last_cas_resp[xrsps[i].sb] = cycle;
          xrsps.delete(i);
        end
      end

      // host overwrites of lbas that live in the victim being collected
      if (policy_active_sb >= 0 && $urandom_range(299) == 0) begin
        foreach (live_victim[l]) begin
          if (victim_sb[live_victim[l]] == policy_active_sb && !host_changed.exists(
                  l
              ) && $urandom_range(
                  9
              ) == 0) begin
            map[l] = entry_t'(next_other);
            next_other.page = next_other.page + 1'b1;
            host_changed[l] = 1'b1;
            host_overwrites++;
            break;
          end
        end
      end

      // relocation stream and its copies
      if (slot_valid && slot_ready) begin
        stream_done_t c;
        if (slot.stream != STREAM_RELOC || slot.kind != KIND_DATA)
          fail("slot of another stream or kind");
        if (!handle_busy.exists(slot.handle) || !handle_busy[slot.handle])
          fail("slot with a handle not read into");
        else if (handle_lba[slot.handle] != slot.lba || handle_ppa[slot.handle] != ppa_t'(slot.aux))
          fail("slot lba or aux differs from its read");
        c.stream = slot.stream;
        c.kind = slot.kind;
        c.lba = slot.lba;
        c.handle = slot.handle;
        c.aux = slot.aux;
        c.ppa = next_copy;
        c.failed = 1'b0;
        copy_of[slot.lba] = entry_t'(next_copy);
        next_copy.slot = next_copy.slot + 1'b1;
        if (next_copy.slot == '0) next_copy.page = next_copy.page + 1'b1;
        open_group.push_back(c);
        if (ppa_sb(ppa_t'(slot.aux)) == policy_active_sb) pace_delta -= pace_capacity - pace_valid;
      end
      slot_ready <= $urandom_range(3) != 0;

      // a starved collector has no handle outside the relocation stream
      if (reloc_starved) begin
        foreach (handle_busy[h]) begin
          bit found;
          found = 0;
          foreach (open_group[k]) if (open_group[k].handle == h) found = 1;
          foreach (copies[k]) if (copies[k].copy.handle == h) found = 1;
          if (handle_busy[h] && !found)
            fail($sformatf("starved while handle %h is outside the relocation stream", h));
        end
      end

      // placement seals its open group when the collector is starved and nothing is in flight
      if (open_group.size() == 12 || (seal_reloc && open_group.size() > 0) ||
          (reloc_starved && copies.size() == 0 && open_group.size() > 0)) begin
        longint due;
        if (seal_reloc) seals++;
        else if (open_group.size() < 12) starved_seals++;
        due = cycle + 50 + $urandom_range(200);
        while (open_group.size() > 0) copies.push_back('{copy: open_group.pop_front(), due: due});
      end
      if (copy_valid && copy_ready) begin
        handle_busy[copy.handle] = 1'b0;
        void'(copies.pop_front());
      end
      if (copies.size() > 0 && copies[0].due <= cycle) begin
        copy_valid <= 1'b1;
        copy <= copies[0].copy;
      end else begin
        copy_valid <= 1'b0;
      end

      // handles
      if (hal_valid && hal_ready) begin
        pool_handles.push_back(hal_handle);
        if (!running) fail("handle taken while not running");
      end
      hal_valid  <= pool_handles.size() < pool_limit && $urandom_range(1) != 0;
      hal_handle <= HAL_BASE + handle_t'(pool_handles.size() * 3);

      // read epochs
      if (epoch_flip) begin
        if (!epoch_drained) fail("epoch flipped while the old epoch was not drained");
        last_flip = cycle;
      end
      if (epoch_drained && last_flip != 0 && cycle > last_flip) last_drained_after_flip = cycle;

      // each victim whose count read zero needs a flip after that read, then a drained cycle
      foreach (zero_read_cycle[sb]) begin
        if (epoch_flip && cycle > zero_read_cycle[sb]) epoch_flipped[sb] = cycle;
        if (epoch_flipped.exists(sb) && epoch_drained && cycle > epoch_flipped[sb])
          epoch_done[sb] = 1'b1;
      end
      epoch_drained <= $urandom_range(9) < 6;

      // journal barriers
      if (jbar_valid && jbar_ready) begin
        jbar_due.push_back(cycle + 10 + $urandom_range(100));
        jbar_req_time.push_back(cycle);
      end
      jbar_ready <= $urandom_range(1) != 0;
      jbar_done_valid <= 1'b0;
      if (jbar_due.size() > 0 && jbar_due[0] <= cycle) begin
        if (!jbar_done_ready) fail("barrier answer not taken");
        jbar_done_valid <= 1'b1;
        void'(jbar_due.pop_front());
        answered_req_time = jbar_req_time.pop_front();
      end

      // durable S_low rises after a while
      if (cycle == 4000) durable_slow <= seq_t'(100_000);

      // maintenance requests
      if (maint_valid && maint_ready) begin
        maint_sent++;
        maint_valid <= 1'b0;
      end
      if (cycle == 1500 && !maint_valid) begin
        maint_valid <= 1'b1;
        maint <= '{kind: MV_REFRESH, sb: sb_t'(victim_sb[1])};
      end
      if (cycle == 1000 && !maint_valid) begin
        maint_valid <= 1'b1;
        maint <= '{kind: MV_WEAR, sb: sb_t'(40)};
      end

      // log
      if (log_valid && log_ready) begin
        if (log_entry.source != SRC_GC) fail("log entry of another source");
        case (log_entry.code)
          LOG_RELOC_UNCORRECTABLE: begin
            logs_reloc++;
            if (!reloc_fault.exists(log_entry.ppa) || slot_lba[log_entry.ppa] != log_entry.lba)
              fail($sformatf(
                   "relocation log of lba %h at %h without a fault", log_entry.lba, log_entry.ppa));
          end
          LOG_ERASE_FAIL: begin
            if (int'(log_entry.ppa) != erase_failed_ppa) fail("erase failure log with another ppa");
          end
          LOG_PARKED: begin
            park_logged[int'(log_entry.ppa)] = 1'b1;
            if (!state_of.exists(int'(log_entry.ppa)) || state_of[int'(log_entry.ppa)] != 4)
              fail("parked log of a superblock not parked");
          end
          default: fail("unexpected log code");
        endcase
      end
      log_ready <= $urandom_range(2) != 0;

      // host writes and pacing, the counter cleared in the cycle the collector sees the victim
      if (host_placed) pace_delta += pace_valid;
      if (host_placed) host_since_policy = 1'b1;
      if (victim_rsp_valid && pace_clear) begin
        pace_counter = 0;
        pace_clear   = 1'b0;
      end else begin
        pace_counter = (pace_counter + pace_delta < 0) ? 0 : pace_counter + pace_delta;
      end
      pace_delta = 0;
      host_placed <= $urandom_range(9) == 0;
      begin
        bit want;
        longint room;
        room = (longint'(free_count) > RESERVE) ? longint'(free_count) - RESERVE : 0;
        want = policy_active_sb >= 0 &&
            pace_counter * (GC_START - RESERVE) > pace_valid * pace_capacity * room;
        // The free count reaches the hold two cycles before the counter does, so a change of
        // room restarts the wait even where the window test keeps its value.
        if (want != pace_expect || room != pace_room) begin
          pace_expect = want;
          pace_room   = room;
          pace_stable = 0;
        end else if (pace_stable < 1000) begin
          pace_stable++;
        end
        // the hold may lag a few cycles, and eight more after a victim is taken
        if (pace_stable >= 20) begin
          hold_checks++;
          if (host_hold != pace_expect)
            fail($sformatf(
                 "host hold %0d, expected %0d (counter %0d, valid %0d, capacity %0d, free %0d, design counter %0d active %0d)",
                 host_hold,
                 pace_expect,
                 pace_counter,
                 pace_valid,
                 pace_capacity,
                 free_count,
                 u_dut.u_pace.counter_late,
                 u_dut.u_pace.i_active
                 ));
        end
      end

      // free count: low while the policy victims run, then above GC_START
      if (policy_next >= NUM_VICTIMS && policy_active_sb < 0) free_count <= 11'(GC_START + 2);
      else if (cycle % 3000 == 0)
        free_count <= 11'(RESERVE + $urandom_range(GC_START - RESERVE - 1));
    end
  end

  // debug monitor of the live decision
  bit decided[lba_t];
  bit decided_live[lba_t];
  bit taken[lba_t];
  bit checked_ppa[int];
  always @(posedge clk) begin
    if (rst_n && u_dut.u_check.second_done) begin
      decided[u_dut.u_check.second_rec_r.lba] = 1'b1;
      if (u_dut.u_check.second_live) decided_live[u_dut.u_check.second_rec_r.lba] = 1'b1;
    end
    if (rst_n && u_dut.u_reloc.take) taken[u_dut.u_reloc.i_live.lba] = 1'b1;
    if (rst_n && u_dut.u_check.lookup_go)
      checked_ppa[u_dut.u_check.i_cand[u_dut.u_check.lookup_ctx].ppa] = 1'b1;
    if (rst_n && u_dut.g_ctx[1].u_scan.beat_push && $test$plusargs(
            "debug"
        ) && u_dut.g_ctx[1].u_scan.beat_in.die_id == 8)
      $display(
          "cycle %0d: ctx1 die 8 beat page %0d half %0d mask %b data %h",
          cycle,
          u_dut.g_ctx[1].u_scan.beat_in.page,
          u_dut.g_ctx[1].u_scan.beat_in.half,
          u_dut.g_ctx[1].u_scan.beat_in.mask,
          u_dut.g_ctx[1].u_scan.beat_in.data
      );
    if (rst_n && $test$plusargs(
            "debug"
        ) && u_dut.u_check.second_valid_r && !u_dut.u_check.second_live && map.exists(
            u_dut.u_check.second_rec_r.lba
        ) && map[u_dut.u_check.second_rec_r.lba] == entry_t'(u_dut.u_check.second_rec_r.ppa)) begin
      $display("cycle %0d: dead decision for lba %h at %h, old entry %h, tag %0d, success %0d",
               cycle, u_dut.u_check.second_rec_r.lba, u_dut.u_check.second_rec_r.ppa,
               u_dut.u_check.second_r.old_entry, u_dut.u_check.second_r.tag,
               u_dut.u_check.second_r.success);
    end
  end

  function automatic bit pool_handles_has(input handle_t h);
    foreach (pool_handles[i]) if (pool_handles[i] == h) return 1'b1;
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // sequence

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // the front end may offer fewer handles than a group has slots
    if (!$value$plusargs("pool=%d", pool_limit)) pool_limit = HANDLES + 4;
    starved_seals = 0;
    void'($urandom(seed));
    begin
      logic [31:0] c;
      string check;
      check = "123456789";
      c = 32'hFFFF_FFFF;
      for (int i = 0; i < 9; i++) c = crc32c_step(c, check[i]);
      if (~c != 32'hE306_9283) $fatal(1, "reference crc check value wrong: %h", ~c);
    end
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    running = 1'b0;
    free_count = 11'(RESERVE + 1);
    recount_busy = 1'b0;
    durable_slow = '0;
    victim_req_ready = 1'b0;
    victim_rsp_valid = 1'b0;
    victim_rsp = '0;
    sb_cmd_ready = 1'b0;
    sb_cmd_rsp_valid = 1'b0;
    sb_cmd_rsp = '0;
    blk_req_ready = 1'b0;
    blk_rsp_valid = 1'b0;
    blk_rsp = '0;
    xreq_ready = 1'b0;
    xrsp_valid = 1'b0;
    xrsp = '0;
    job_ready = 1'b0;
    done_valid = 1'b0;
    done = '0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    slot_ready = 1'b0;
    copy_valid = 1'b0;
    copy = '0;
    hal_valid = 1'b0;
    hal_handle = '0;
    epoch_drained = 1'b1;
    jbar_ready = 1'b0;
    jbar_done_valid = 1'b0;
    host_placed = 1'b0;
    maint_valid = 1'b0;
    maint = '0;
    log_ready = 1'b0;
    policy_next = 0;
    policy_active_sb = -1;
    policy_active_index = 0;
    host_since_policy = 1'b0;
    policy_low_gain = 1'b0;
    answered_req_time = 0;
    last_flip = 0;
    last_drained_after_flip = 0;
    erase_failed_ppa = -1;
    next_lba = 32'h100;
    next_other = make_ppa(3, 0, 700, 0, 0);
    next_copy = make_ppa(4, 0, 800, 0, 0);
    pace_counter = 0;
    pace_delta = 0;
    pace_clear = 1'b0;
    pace_valid = 0;
    pace_capacity = 1;

    // victims: a host victim with faults, a relocation victim with a failed staging beat, a
    // victim with a hidden mapping that parks, a cold victim whose erase fails, a cold victim
    // with no live slot, and one maintenance victim collected beside them
    make_victim(0, 10, STREAM_HOT, 3000, 1'b0);
    make_victim(1, 20, STREAM_HOT, 10, 1'b1);
    make_victim(2, 11, STREAM_RELOC, 0, 1'b0);
    make_victim(3, 12, STREAM_HOT, 50, 1'b0);
    make_victim(4, 13, STREAM_COLD, 60, 1'b0);
    make_victim(5, 14, STREAM_COLD, 70, 1'b0, 1'b1);
    for (int v = 0; v < NUM_VICTIMS; v++) state_of[victim_sb[v]] = 0;
    sum_uncorrectable[die_key(10, 8)*32+1] = 1'b1;
    sum_bad_crc[die_key(10, 1)*32+0] = 1'b1;
    sum_uncorrectable[die_key(20, 0)*32+0] = 1'b1;
    sum_uncorrectable[die_key(12, 0)*32+0] = 1'b1;
    beat_slverr[die_key(11, 0)*32*128+10] = 1'b1;
    beat_slverr[die_key(11, 9)*32*128+128+3] = 1'b1;
    erase_fail_key = die_key(13, 0);
    hidden_lba = 32'h0009_0000;
    map[hidden_lba] = entry_t'(make_ppa(8, 1, 12, 5, 2));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);
    running <= 1'b1;

    while (victims_done < NUM_VICTIMS && cycle < WATCHDOG) begin
      @(posedge clk);
      if (cycle % 100000 == 0)
        $display(
            "cycle %0d: victims %0d, lookups %0d, relocations %0d, CAS %0d, oob reads %0d, summary reads %0d, states %0d %0d, scans %0d %0d",
            cycle,
            victims_done,
            lookups,
            relocations,
            cas_count,
            oob_reads,
            summary_reads,
            u_dut.g_ctx[0].u_victim.state_r,
            u_dut.g_ctx[1].u_victim.state_r,
            u_dut.g_ctx[0].u_scan.state_r,
            u_dut.g_ctx[1].u_scan.state_r
        );
      if (cycle % 100000 == 0 && $test$plusargs("debug")) begin
        $display(
            "  scan0 read %0d fetch %0d used %b done %b ok %b out %0d item %0d oob %0d credit %0d busy %0d",
            u_dut.g_ctx[0].u_scan.read_slot_r, u_dut.g_ctx[0].u_scan.fetch_ptr_r,
            u_dut.g_ctx[0].u_scan.page_used_r, u_dut.g_ctx[0].u_scan.page_done_r,
            u_dut.g_ctx[0].u_scan.page_ok_r, u_dut.g_ctx[0].u_scan.beats_out_r,
            u_dut.g_ctx[0].u_scan.item_valid, u_dut.g_ctx[0].u_scan.oob_active_r,
            u_dut.g_ctx[0].u_scan.oob_credit_r, u_dut.g_ctx[0].u_scan.o_busy);
        $display(
            "  scan1 read %0d fetch %0d used %b done %b ok %b out %0d item %0d oob %0d credit %0d busy %0d",
            u_dut.g_ctx[1].u_scan.read_slot_r, u_dut.g_ctx[1].u_scan.fetch_ptr_r,
            u_dut.g_ctx[1].u_scan.page_used_r, u_dut.g_ctx[1].u_scan.page_done_r,
            u_dut.g_ctx[1].u_scan.page_ok_r, u_dut.g_ctx[1].u_scan.beats_out_r,
            u_dut.g_ctx[1].u_scan.item_valid, u_dut.g_ctx[1].u_scan.oob_active_r,
            u_dut.g_ctx[1].u_scan.oob_credit_r, u_dut.g_ctx[1].u_scan.o_busy);
        $display(
            "  jobs %0d xrsps %0d mems %0d copies %0d open %0d pool %0d job_valid %0d mem_valid %0d xreq_valid %0d slot_valid %0d",
            jobs.size(), xrsps.size(), mems.size(), copies.size(), open_group.size(),
            pool_handles.size(), job_valid, mem_req_valid, xreq_valid, slot_valid);
      end
    end
    repeat (2000) @(posedge clk);
    if (cycle >= WATCHDOG)
      fail($sformatf("watchdog: %0d of %0d victims done", victims_done, NUM_VICTIMS));

    // outcome of every lba that was live in a victim
    foreach (live_victim[l]) begin
      int v;
      entry_t want;
      v = live_victim[l];
      if (host_changed.exists(l)) continue;
      if (unreadable_lba.exists(map[l]) && unreadable_lba[map[l]] == l) continue;
      want = poison_planted.exists(l) ? ENTRY_POISON : copy_of[l];
      if (!copy_of.exists(l) && !poison_planted.exists(l))
        fail($sformatf("lba %h never relocated", l));
      else if (map[l] != want) fail($sformatf("lba %h maps to %h, expected %h", l, map[l], want));
    end
    foreach (poison_planted[l]) begin
      if (!host_changed.exists(l) && map[l] != ENTRY_POISON)
        fail($sformatf("lba %h not poisoned", l));
    end
    if (!park_logged.exists(12)) fail("parked victim not logged");
    if (oob_recovered != 2) fail($sformatf("%0d slots read after failed oob reads, expected 2", oob_recovered));
    if (unreadable_lba.size() != 1) fail("unreadable slot not planted");
    foreach (unreadable_lba[a]) begin
      if (oob_failed[a] != OOB_RETRIES + 1)
        fail($sformatf("unreadable slot %h read %0d times, expected %0d", a, oob_failed[a], OOB_RETRIES + 1));
    end
    foreach (unreadable_lba[a]) begin
      if (!host_changed.exists(unreadable_lba[a]) && map[unreadable_lba[a]] != entry_t'(a))
        fail($sformatf("lba %h of an unreadable slot moved", unreadable_lba[a]));
    end
    if (erase_failed_ppa < 0) fail("erase failure never planted");
    if (state_of[13] != 5) fail("victim with a failed erase not retired");
    if (state_of[20] != 3) fail("maintenance victim not erased");
    if (state_of[14] != 3) fail("victim with no live slot not erased");
    if (slot_checked.exists(14)) fail("victim with no live slot read");
    if (maint_sent != 2) fail("maintenance requests not both taken");
    if (jobs.size() != 0 || xrsps.size() != 0 || copies.size() != 0) fail("work left at the end");
    if (hold_checks < 1000) fail("pacing hold hardly checked");
    if (seals == 0) fail("relocation group never sealed by the collector");
    if (pool_limit < 12 && starved_seals == 0) fail("no group sealed while the collector starved");
    if (oob_reads == 0 || logs_reloc == 0) fail("fallback or relocation faults not exercised");

    // dies of a victim read side by side
    begin
      int most;
      most = 0;
      for (int v = 0; v < NUM_VICTIMS; v++) begin
        int sb;
        sb = victim_sb[v];
        if (sb == 14) continue;
        if (!summary_dies.exists(sb) || summary_dies[sb] < 2)
          fail($sformatf("summary reads of sb %0d never on two dies at once", sb));
        if (!victim_maint[v] && (!reloc_dies.exists(sb) || reloc_dies[sb] < 2))
          fail($sformatf("relocation reads of sb %0d never on two dies at once", sb));
        if (reloc_dies.exists(sb) && reloc_dies[sb] > most) most = reloc_dies[sb];
        $display("gc_tb: sb %0d read on up to %0d dies (summary) and %0d dies (relocation)", sb,
                 summary_dies[sb], reloc_dies[sb]);
      end
      // a pool smaller than the die count cannot read on every die at once
      if (most != CHANNELS * DIES && pool_limit >= CHANNELS * DIES)
        fail("relocation reads never on every die at once");
    end

    $display(
        "gc_tb: %0d lookups, %0d relocations, %0d CAS, %0d oob reads, %0d summary reads, %0d host overwrites, %0d seals, %0d starved seals, %0d hold checks",
        lookups, relocations, cas_count, oob_reads, summary_reads, host_overwrites, seals, starved_seals,
        hold_checks);
    if (errors == 0) $display("gc_tb: PASS");
    else $fatal(1, "gc_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
