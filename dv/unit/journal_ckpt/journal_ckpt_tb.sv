// The model follows the checkpoint rounds from the specification and the sampled handshakes
// only. The walk, placement, block manager and DRAM models answer in random order and with
// random delays, and every expected slot, record and snapshot beat is computed here.
module journal_ckpt_tb;
  import mft_pkg::*;
  import mft_journal_ckpt_pkg::*;

  localparam int CYCLE_LIMIT = 600000;
  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h31_2000_0000;
  localparam int HANDLE_BASE = 32'h7000_0000;
  localparam int TABLE_PAGE = 1000;
  localparam int JOURNAL_PAGE = 300;
  localparam int REMAP_PAGE = 40;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;
  logic restart_valid;
  logic restart_rebuild;
  jpage_t restart_oldest;
  jpage_t restart_raise;
  seq_t restart_floor;
  logic run;
  logic page_sealed;
  jpage_t open_page;
  jpage_t durable_pages;
  seq_t durable_slow;
  seq_t dealloc_floor;
  jpage_t oldest_live;
  logic busy;
  logic pool_low;
  logic seal_want_valid;
  jpage_t seal_want_page;
  logic rec_valid;
  logic rec_ready;
  jckpt_rec_t rec;
  logic xreq_valid;
  logic xreq_ready;
  xlate_req_t xreq;
  logic xrsp_valid;
  xlate_rsp_t xrsp;
  logic slot_valid;
  logic slot_ready;
  jmeta_slot_t slot;
  logic slot_done_valid;
  jmeta_done_t slot_done;
  logic sbt_req_valid;
  logic sbt_req_ready;
  sb_t sbt_req_sb;
  logic sbt_rsp_valid;
  sb_snapshot_t sbt_rsp;
  logic wr_valid;
  logic wr_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;

  mft_journal_ckpt u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_restart_valid   (restart_valid),
      .i_restart_rebuild (restart_rebuild),
      .i_restart_oldest  (restart_oldest),
      .i_restart_raise   (restart_raise),
      .i_restart_floor   (restart_floor),
      .i_run             (run),
      .i_pool_low        (pool_low),
      .i_open_page       (open_page),
      .i_durable_pages   (durable_pages),
      .i_durable_slow    (durable_slow),
      .i_dealloc_floor   (dealloc_floor),
      .o_oldest_live     (oldest_live),
      .o_busy            (busy),
      .o_seal_want_valid (seal_want_valid),
      .o_seal_want_page  (seal_want_page),
      .o_rec_valid       (rec_valid),
      .i_rec_ready       (rec_ready),
      .o_rec             (rec),
      .o_xreq_valid      (xreq_valid),
      .i_xreq_ready      (xreq_ready),
      .o_xreq            (xreq),
      .i_xrsp_valid      (xrsp_valid),
      .i_xrsp            (xrsp),
      .o_slot_valid      (slot_valid),
      .i_slot_ready      (slot_ready),
      .o_slot            (slot),
      .i_slot_done_valid (slot_done_valid),
      .i_slot_done       (slot_done),
      .o_sbt_req_valid   (sbt_req_valid),
      .i_sbt_req_ready   (sbt_req_ready),
      .o_sbt_req_sb      (sbt_req_sb),
      .i_sbt_rsp_valid   (sbt_rsp_valid),
      .i_sbt_rsp         (sbt_rsp),
      .o_mem_wr_req_valid(wr_valid),
      .i_mem_wr_req_ready(wr_ready),
      .o_mem_wr_req      (wr_req),
      .i_mem_wr_rsp_valid(wr_rsp_valid),
      .i_mem_wr_rsp      (wr_rsp)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;
  bit restarting;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // environment knobs
  int seal_pct;
  int ready_pct;
  int delay_max;
  int error_writes;
  int durable_pct;
  bit durable_hold;
  int floor_pct;
  bit floor_hold;
  bit slow_hold;
  longint floor_value;
  int floor_free_cycles;
  longint slow_seen[3];

  // round model
  int segments;
  int last_pages;
  int sbt_pages;
  int remap_pages;
  int round_kind;
  int round_segment;
  longint round_first_j;
  bit round_first;
  longint model_oldest;
  longint raise_j;
  longint raise_floor;
  bit raise_pending;
  int raise_cycles;
  int raises_seen;
  longint prev_j;
  bit model_rebuilt;
  bit model_seal_round;
  int unpaced_copies;
  int seal_wants;

  // journal pages
  int keep_open;
  bit oldest_waiting;
  longint waiting_j;
  longint waiting_page;
  int durable_cycles;
  int floor_cycles;
  longint round_floor_low;
  longint waiting_floor_low;
  int floor_waits;

  // copy in progress
  bit copy_open;
  int copy_kind;
  int copy_segment;
  int copy_pages;
  longint copy_open_page;
  int walks_seen;
  int slots_seen;
  int dones_seen;
  longint first_ppa;
  bit walk_answered[int];
  sb_snapshot_t sbt_expected[int];
  int sbt_reads;
  int beats_written;
  int writes_out;
  bit copy_write_error;

  // outstanding work in the environment models
  int walk_cookie_q[$];
  longint walk_due_q[$];
  longint done_ppa_q[$];
  jmeta_slot_t done_slot_q[$];
  longint done_due_q[$];
  longint ppa_next;
  sb_t sbt_q[$];
  longint sbt_due_q[$];
  longint wr_due_q[$];
  bit wr_error_q[$];
  logic [AXI_DATA_W-1:0] dram[longint];
  sb_snapshot_t sb_table[1024];

  // counts for the coverage summary
  int records_seen;
  int rounds_seen;
  int table_copies;
  int sbt_copies;
  int remap_copies;
  int failed_snapshots;

  function automatic int pages_of(input int kind, input int segment);
    if (kind == COPY_TABLE) begin
      return (segment == segments - 1 && last_pages != 0) ? last_pages : SEGMENT_PAGES;
    end
    return kind == COPY_SB_TABLE ? sbt_pages : remap_pages;
  endfunction

  function automatic int handle_of(input int kind, input int segment, input int k);
    if (kind == COPY_TABLE) return HANDLE_BASE + TABLE_PAGE + SEGMENT_PAGES * segment + k;
    if (kind == COPY_SB_TABLE) return HANDLE_BASE + JOURNAL_PAGE + SNAPSHOT_PAGE + k;
    return HANDLE_BASE + REMAP_PAGE + k;
  endfunction

  function automatic logic [31:0] tag_of(input int kind, input int segment, input int k);
    if (kind == COPY_TABLE) return 32'(SEGMENT_PAGES * segment + k);
    if (kind == COPY_SB_TABLE) return {4'd1, 28'(k)};
    return {4'd2, 28'(k)};
  endfunction

  function automatic int segment_field(input int kind, input int segment);
    if (kind == COPY_TABLE) return segment;
    return kind == COPY_SB_TABLE ? 16'hFFFF : 16'hFFFE;
  endfunction

  task automatic set_geometry(input int max_lba, input int superblocks, input int interval);
    cfg = '0;
    cfg.max_lba = max_lba;
    cfg.superblocks = 11'(superblocks);
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = HANDLE_BASE;
    cfg.table_page = TABLE_PAGE;
    cfg.journal_page = JOURNAL_PAGE;
    cfg.remap_page = REMAP_PAGE;
    cfg.ckpt_interval = 16'(interval);
    segments = (max_lba + 65535) / 65536;
    last_pages = ((max_lba + 1023) / 1024) % SEGMENT_PAGES;
    sbt_pages = (superblocks + 255) / 256;
    remap_pages = (superblocks + 3) / 4;
  endtask

  task automatic model_restart(input longint oldest);
    round_kind = COPY_TABLE;
    round_segment = 0;
    round_first = 1'b1;
    round_floor_low = floor_hold ? -1 : floor_value;
    model_oldest = oldest;
    oldest_waiting = 1'b0;
    prev_j = -1;
    copy_open = 1'b0;
    model_seal_round = 1'b0;
  endtask

  task automatic clear_environment();
    walk_cookie_q.delete();
    walk_due_q.delete();
    done_ppa_q.delete();
    done_slot_q.delete();
    done_due_q.delete();
    sbt_q.delete();
    sbt_due_q.delete();
    wr_due_q.delete();
    wr_error_q.delete();
    writes_out = 0;
  endtask

  // a copy becomes visible with its first walk, superblock read or slot
  task automatic open_copy();
    if (round_kind == COPY_TABLE && round_segment >= segments) begin
      round_kind = COPY_SB_TABLE;
    end
    copy_open = 1'b1;
    copy_kind = round_kind;
    copy_segment = round_segment;
    copy_pages = pages_of(copy_kind, copy_segment);
    copy_open_page = longint'(open_page);
    walks_seen = 0;
    slots_seen = 0;
    dones_seen = 0;
    sbt_reads = 0;
    beats_written = 0;
    copy_write_error = 1'b0;
    walk_answered.delete();
    sbt_expected.delete();
    if (copy_kind == COPY_SB_TABLE) begin
      for (int b = 0; b < 4 * 128; b++) begin
        dram.delete(longint'(REGION_BASE) + 4096 * (JOURNAL_PAGE + SNAPSHOT_PAGE) + 32 * b);
      end
    end
  endtask

  task automatic check_snapshot_pages();
    for (int b = 0; b < sbt_pages * 128; b++) begin
      longint addr;
      logic [AXI_DATA_W-1:0] want;
      addr = longint'(REGION_BASE) + 4096 * (JOURNAL_PAGE + SNAPSHOT_PAGE) + 32 * b;
      want = {sbt_expected[2*b+1], sbt_expected[2*b]};
      if (!dram.exists(addr) || dram[addr] !== want) begin
        fail($sformatf("snapshot beat %0d differs from the table read", b));
      end
    end
  endtask

  // environment outputs, driven after each rising edge
  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      page_sealed <= 1'b0;
      rec_ready <= 1'b0;
      xreq_ready <= 1'b0;
      xrsp_valid <= 1'b0;
      slot_ready <= 1'b0;
      slot_done_valid <= 1'b0;
      sbt_req_ready <= 1'b0;
      sbt_rsp_valid <= 1'b0;
      wr_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
    end else begin
      page_sealed <= chance(seal_pct);
      rec_ready <= chance(ready_pct);
      xreq_ready <= chance(ready_pct);
      slot_ready <= chance(ready_pct);
      sbt_req_ready <= chance(ready_pct);
      wr_ready <= chance(ready_pct);

      // walks answer in any order once due
      xrsp_valid <= 1'b0;
      pick = -1;
      foreach (walk_due_q[i]) if (pick < 0 && walk_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        xrsp_valid <= 1'b1;
        xrsp <= '{
            old_entry: '0,
            success: 1'b1,
            poisoned: 1'b0,
            cookie: XL_COOKIE_W'(walk_cookie_q[pick])
        };
        walk_answered[walk_cookie_q[pick]] = 1'b1;
        walk_cookie_q.delete(pick);
        walk_due_q.delete(pick);
      end

      // programs complete in any order once due
      slot_done_valid <= 1'b0;
      pick = -1;
      foreach (done_due_q[i]) if (pick < 0 && done_due_q[i] <= cycle && chance(50)) pick = i;
      if (pick >= 0) begin
        slot_done_valid <= 1'b1;
        slot_done <= '{aux: done_slot_q[pick].aux, ppa: ppa_t'(done_ppa_q[pick])};
        if (dones_seen == 0) first_ppa = done_ppa_q[pick];
        dones_seen++;
        done_ppa_q.delete(pick);
        done_slot_q.delete(pick);
        done_due_q.delete(pick);
      end

      // superblock table reads answer in order
      sbt_rsp_valid <= 1'b0;
      if (sbt_q.size() > 0 && sbt_due_q[0] <= cycle) begin
        sbt_rsp_valid <= 1'b1;
        sbt_rsp <= sbt_expected[int'(sbt_q[0])];
        void'(sbt_q.pop_front());
        void'(sbt_due_q.pop_front());
      end

      // write responses in order
      wr_rsp_valid <= 1'b0;
      if (wr_due_q.size() > 0 && wr_due_q[0] <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: wr_error_q[0] ? AXI_RESP_SLVERR : AXI_RESP_OKAY, tag: '0};
        void'(wr_due_q.pop_front());
        void'(wr_error_q.pop_front());
        writes_out--;
      end

      // the superblock table keeps changing
      if (chance(20)) begin
        sb_table[$urandom%1024] = {$urandom, $urandom, $urandom, $urandom};
      end
    end
  end

  // handshakes sampled at the rising edge
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      // A page that takes a record pair stays open for three more edges, as in the journal core,
      // so the pair lies in the page open at the take.
      // the core seals the open page that the checkpoint unit asks for
      if ((page_sealed || (seal_want_valid && seal_want_page == open_page + 1'b1)) &&
          keep_open == 0 && !(rec_valid && rec_ready)) begin
        open_page <= open_page + 1'b1;
      end
      if (seal_want_valid) begin
        seal_wants++;
        if (!model_seal_round || !oldest_waiting || longint'(seal_want_page) != waiting_page + 1)
        begin
          fail($sformatf(
               "page seal asked for up to page %0d outside the first round after a rebuild",
               seal_want_page
               ));
        end
      end
      if (rec_valid && rec_ready) begin
        keep_open <= 3;
      end else if (keep_open != 0) begin
        keep_open <= keep_open - 1;
      end
      // up to four pages at once, so that durability catches up after a hold
      if (!durable_hold && durable_pages != open_page && chance(durable_pct)) begin
        durable_pages <= open_page - durable_pages > 4 ? durable_pages + 3'($urandom_range(4, 1)) :
            open_page;
      end

      // deallocates raise the floor, and the durable S_low follows it at its own pace
      if (chance(floor_pct)) begin
        floor_value = floor_value + $urandom_range(3, 1);
      end
      dealloc_floor <= floor_hold ? '1 : seq_t'(floor_value);
      if (!slow_hold && chance(durable_pct / 4)) begin
        durable_slow <= seq_t'(floor_value + $urandom_range(2, 0));
      end

      if (xreq_valid && xreq_ready) begin
        if (!copy_open) open_copy();
        if (copy_kind != COPY_TABLE) fail("walk outside a table copy");
        if (xreq.op != XOP_WALK) fail("walk request is not a WALK");
        if (int'(xreq.lba) != SEGMENT_PAGES * copy_segment + walks_seen) begin
          fail($sformatf(
               "walk of page %0d, expected %0d", xreq.lba, SEGMENT_PAGES * copy_segment + walks_seen
               ));
        end
        if (walks_seen >= copy_pages) fail("walk beyond the segment");
        walk_cookie_q.push_back(int'(xreq.cookie));
        walk_due_q.push_back(cycle + longint'($urandom % delay_max));
        walks_seen++;
      end

      if (sbt_req_valid && sbt_req_ready) begin
        if (!copy_open) open_copy();
        if (copy_kind != COPY_SB_TABLE) fail("superblock read outside a snapshot");
        if (int'(sbt_req_sb) != sbt_reads) fail("superblock reads out of order");
        sbt_expected[int'(sbt_req_sb)] = sb_table[int'(sbt_req_sb)];
        sbt_q.push_back(sbt_req_sb);
        sbt_due_q.push_back(cycle + 1 + longint'($urandom % 4));
        sbt_reads++;
      end

      if (wr_valid && wr_ready) begin
        longint addr;
        addr = longint'(wr_req.addr);
        if (!copy_open || copy_kind != COPY_SB_TABLE) fail("DRAM write outside a snapshot");
        if (wr_req.strb != '1) fail("snapshot write without full strobes");
        if (addr < longint'(REGION_BASE) + 4096 * (JOURNAL_PAGE + SNAPSHOT_PAGE) ||
            addr >= longint'(REGION_BASE) + 4096 * (JOURNAL_PAGE + SNAPSHOT_PAGE + sbt_pages)) begin
          fail($sformatf("snapshot write outside its pages at %0h", addr));
        end
        dram[addr] = wr_req.data;
        beats_written++;
        writes_out++;
        wr_due_q.push_back(cycle + 2 + longint'($urandom % delay_max));
        wr_error_q.push_back(error_writes > 0 && chance(10));
        if (wr_error_q[$]) begin
          error_writes--;
          copy_write_error = 1'b1;
        end
      end

      if (slot_valid && slot_ready) begin
        int k;
        if (!copy_open) open_copy();
        k = slots_seen;
        if (k >= copy_pages) fail("slot beyond the copy");
        if (copy_kind == COPY_SB_TABLE && copy_write_error) begin
          fail("snapshot programmed after a failed write");
        end
        if (slot.kind != KIND_CHECKPOINT) fail("slot kind");
        if (slot.last != (k == copy_pages - 1)) fail("last marks the wrong slot");
        if (slot.aux != tag_of(copy_kind, copy_segment, k)) begin
          fail($sformatf("slot tag %0h, expected %0h", slot.aux, tag_of(copy_kind, copy_segment, k)
               ));
        end
        if (int'(slot.handle) != handle_of(copy_kind, copy_segment, k)) fail("slot handle");
        if (copy_kind == COPY_TABLE && !walk_answered.exists(k)) begin
          fail($sformatf("table page %0d programmed before its walk answered", k));
        end
        if (copy_kind == COPY_SB_TABLE && k == 0) begin
          if (beats_written != sbt_pages * 128 || writes_out != 0) begin
            fail("snapshot programmed before its writes completed");
          end
          check_snapshot_pages();
        end
        ppa_next = ppa_next + 1 + $urandom % 7;
        done_ppa_q.push_back(ppa_next);
        done_slot_q.push_back(slot);
        done_due_q.push_back(cycle + 1 + longint'($urandom % delay_max));
        slots_seen++;
      end

      // a failed snapshot ends without record, the round stays at the snapshot
      if (copy_open && copy_kind == COPY_SB_TABLE && copy_write_error && !busy &&
          sbt_reads == sbt_pages * 256 && writes_out == 0 && sbt_q.size() == 0) begin
        copy_open = 1'b0;
        failed_snapshots++;
      end

      if (rec_valid && rec_ready) begin
        longint j;
        j = longint'(rec.start_page);
        if (!copy_open) open_copy();
        if (dones_seen != copy_pages || slots_seen != copy_pages) begin
          fail("record before every page of the copy completed");
        end
        if (int'(rec.segment) != segment_field(copy_kind, copy_segment)) begin
          fail($sformatf(
               "record names segment %0h, expected %0h",
               rec.segment,
               segment_field(
                   copy_kind, copy_segment
               )
               ));
        end
        if (longint'(rec.ppa) != (first_ppa & 64'hFFFF_FFFF)) begin
          fail("location is not the first completed page");
        end
        if (j > copy_open_page) fail("J is above the page open at the copy's first request");
        // one sealed page apart at a low pool, none in the first round after a rebuild
        if (prev_j >= 0 && j < prev_j + (!pool_low ? cfg.ckpt_interval : model_rebuilt ? 0 : 1))
        begin
          fail("copies closer than the interval");
        end
        if (prev_j >= 0 && j == prev_j) unpaced_copies++;
        prev_j = j;
        if (round_first) begin
          round_first_j = j;
          round_first   = 1'b0;
        end
        records_seen++;
        case (copy_kind)
          COPY_TABLE: begin
            table_copies++;
            round_segment++;
            if (round_segment >= segments) round_kind = COPY_SB_TABLE;
          end
          COPY_SB_TABLE: begin
            sbt_copies++;
            round_kind = COPY_REMAP;
          end
          default: begin
            remap_copies++;
            rounds_seen++;
            round_kind = COPY_TABLE;
            round_segment = 0;
            round_first = 1'b1;
            oldest_waiting = 1'b1;
            model_seal_round = model_rebuilt;
            model_rebuilt = 1'b0;
            waiting_j = round_first_j;
            waiting_page = longint'(open_page);
            waiting_floor_low = round_floor_low;
            round_floor_low = floor_hold ? -1 : floor_value;
            durable_cycles = 0;
            floor_cycles = 0;
          end
        endcase
        copy_open = 1'b0;
      end
    end
  end

  // oldest live J, checked a cycle after each edge's updates
  // It moves to the round's first J once the page holding the round's last pair is durable and
  // the durable S_low has reached the deallocate floor of the round's first copy, and may take a
  // few cycles to follow. That floor was sampled between the previous round's end (or the first
  // cycle after a hold) and the first request of the copy, so the floor at the earlier time
  // bounds it from below and the current floor from above.
  always @(negedge clk) begin
    slow_seen[2] = slow_seen[1];
    slow_seen[1] = slow_seen[0];
    slow_seen[0] = longint'(durable_slow);
    floor_free_cycles = floor_hold ? 0 : floor_free_cycles + 1;
    if (round_floor_low < 0 && !floor_hold) round_floor_low = floor_value;
    if (oldest_waiting && waiting_floor_low < 0 && !floor_hold) waiting_floor_low = floor_value;
    if (rst_n && !restarting) begin
      if (oldest_waiting && longint'(oldest_live) == waiting_j && waiting_j != model_oldest &&
          (waiting_floor_low < 0 || slow_seen[2] < waiting_floor_low)) begin
        fail($sformatf(
             "oldest live J moved to %0d with durable S_low %0d below the deallocate floor %0d",
             waiting_j,
             slow_seen[2],
             waiting_floor_low
             ));
      end
      if (oldest_waiting && longint'(durable_pages) > waiting_page) begin
        if (longint'(oldest_live) == waiting_j) begin
          model_oldest   = waiting_j;
          oldest_waiting = 1'b0;
          if (floor_cycles > 0) floor_waits++;
        end else if (floor_free_cycles < 3 || slow_seen[2] < floor_value) begin
          floor_cycles++;
        end else if (++durable_cycles > 6) begin
          fail($sformatf(
               "oldest live J %0d did not move to %0d once page %0d was durable",
               oldest_live,
               waiting_j,
               waiting_page
               ));
          model_oldest   = waiting_j;
          oldest_waiting = 1'b0;
        end
      end
      // the J raised by a rebuild, once the durable S_low has passed the rebuild's floor
      if (raise_pending) begin
        if (model_oldest >= raise_j) begin
          raise_pending = 1'b0;
        end else if (longint'(oldest_live) == raise_j) begin
          if (floor_free_cycles < 2) fail("oldest live J raised during a rebuild hold");
          if (slow_seen[1] < raise_floor) begin
            fail($sformatf(
                 "oldest live J raised to %0d with durable S_low %0d below the floor %0d",
                 raise_j,
                 slow_seen[1],
                 raise_floor
                 ));
          end
          model_oldest  = raise_j;
          raise_pending = 1'b0;
          raises_seen++;
        end else if (floor_free_cycles >= 3 && slow_seen[2] >= raise_floor &&
            ++raise_cycles
            > 4) begin
          fail($sformatf(
               "oldest live J %0d was not raised to %0d past the floor", oldest_live, raise_j));
          model_oldest  = raise_j;
          raise_pending = 1'b0;
        end
      end
      if (longint'(oldest_live) != model_oldest) begin
        fail($sformatf("oldest live J %0d, expected %0d", oldest_live, model_oldest));
      end
    end
  end

  task automatic do_reset(input longint oldest, input longint raise = -1, input longint floor = 0,
                          input bit rebuild = 1'b0);
    restarting = 1'b1;
    rst_n = 1'b0;
    restart_valid = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    clear_environment();
    @(negedge clk);
    restart_valid   = 1'b1;
    restart_rebuild = rebuild;
    restart_oldest  = jpage_t'(oldest);
    restart_raise  = jpage_t'(raise < 0 ? oldest : raise);
    restart_floor  = seq_t'(floor);
    durable_pages  = open_page;
    model_restart(oldest);
    model_rebuilt = rebuild;
    raise_j       = raise;
    raise_floor   = floor;
    raise_pending = raise > oldest;
    raise_cycles  = 0;
    @(negedge clk);
    restart_valid = 1'b0;
    @(negedge clk);
    restarting = 1'b0;
  endtask

  task automatic run_rounds(input int rounds);
    int target;
    target = rounds_seen + rounds;
    while (rounds_seen < target && cycle < CYCLE_LIMIT) @(posedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    run = 1'b0;
    restart_valid = 1'b0;
    restart_rebuild = 1'b0;
    pool_low = 1'b0;
    model_rebuilt = 1'b0;
    unpaced_copies = 0;
    seal_wants = 0;
    restart_oldest = '0;
    restart_raise = '0;
    restart_floor = '0;
    raise_pending = 1'b0;
    raises_seen = 0;
    open_page = '0;
    durable_pages = '0;
    keep_open = 0;
    durable_pct = 50;
    durable_hold = 1'b0;
    floor_pct = 5;
    floor_hold = 1'b0;
    slow_hold = 1'b0;
    floor_value = 0;
    floor_free_cycles = 0;
    floor_waits = 0;
    durable_slow = '0;
    dealloc_floor = '0;
    slow_seen = '{0, 0, 0};
    ppa_next = 64'h1000;
    for (int i = 0; i < 1024; i++) sb_table[i] = {$urandom, $urandom, $urandom, $urandom};
    seal_pct = 30;
    ready_pct = 80;
    delay_max = 20;
    error_writes = 0;
    rounds_seen = 0;
    set_geometry(150000, 40, 2);
    do_reset(0);
    run = 1'b1;

    // two rounds at full readiness, then with backpressure and slow answers
    run_rounds(2);
    ready_pct = 30;
    delay_max = 200;
    seal_pct  = 60;
    run_rounds(1);

    // snapshot writes that fail
    ready_pct = 70;
    delay_max = 30;
    error_writes = 3;
    run_rounds(2);

    // reset in the middle of a table copy, then a restart after a rebuild
    while (!(copy_open && copy_kind == COPY_TABLE && slots_seen > 10) && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
    end
    #1 do_reset(12345, -1, 0, 1'b1);
    open_page = 12400;
    durable_pages = open_page;
    run_rounds(1);

    // a rebuild whose record pass saw a newer round, raised once the durable S_low passes its floor
    while (!(copy_open && copy_kind == COPY_TABLE && slots_seen > 10) && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
    end
    floor_hold = 1'b1;
    #1 do_reset(12390, 12420, floor_value + 8, 1'b1);
    open_page = 12460;
    durable_pages = open_page;
    repeat (400) @(posedge clk);
    if (!raise_pending || raises_seen != 0) fail("oldest live J raised before the hold ended");
    floor_hold = 1'b0;
    while (raise_pending && cycle < CYCLE_LIMIT) @(posedge clk);
    if (raises_seen != 1) fail("oldest live J was not raised after the restart");
    run_rounds(1);

    // the round's last pair taken while its page is not durable
    durable_hold = 1'b1;
    run_rounds(1);
    if (!oldest_waiting || waiting_j == model_oldest) fail("no round waits on a durable page");
    repeat (500) @(posedge clk);
    durable_hold = 1'b0;
    while (oldest_waiting && cycle < CYCLE_LIMIT) @(posedge clk);

    // a round whose pair is durable while the durable S_low is below its deallocate floor
    slow_hold   = 1'b1;
    floor_value = floor_value + 10;
    run_rounds(2);
    repeat (500) @(posedge clk);
    if (!oldest_waiting || waiting_j == model_oldest)
      fail("no round waits on the deallocate floor");
    slow_hold = 1'b0;
    while (oldest_waiting && cycle < CYCLE_LIMIT) @(posedge clk);

    // a round started during a rebuild hold waits until the hold has ended
    floor_hold = 1'b1;
    run_rounds(2);
    repeat (500) @(posedge clk);
    if (!oldest_waiting || waiting_j == model_oldest) fail("no round waits on a rebuild hold");
    floor_hold = 1'b0;
    while (oldest_waiting && cycle < CYCLE_LIMIT) @(posedge clk);
    if (floor_waits < 2)
      fail($sformatf("only %0d rounds waited on the deallocate floor", floor_waits));

    // a rebuild at a low pool with no page sealed: the copies of its first round start without a
    // sealed page, and the page of the round's last pair is sealed at once
    seal_pct = 0;
    pool_low = 1'b1;
    while (busy && cycle < CYCLE_LIMIT) @(posedge clk);
    #1 do_reset(model_oldest, -1, 0, 1'b1);
    unpaced_copies = 0;
    seal_wants = 0;
    run_rounds(1);
    while (oldest_waiting && cycle < CYCLE_LIMIT) @(posedge clk);
    if (unpaced_copies < 2)
      fail($sformatf("only %0d copies ran without a sealed page", unpaced_copies));
    if (seal_wants == 0) fail("the page of the round's last pair was not sealed");

    // the next round waits for sealed pages again, one apart while the pool is low
    begin
      int records_before;
      records_before = records_seen;
      repeat (3000) @(posedge clk);
      if (records_seen > records_before + 1) begin
        fail($sformatf(
             "%0d copies ran after the first round of a rebuild with one page sealed",
             records_seen - records_before
             ));
      end
    end
    seal_pct = 30;
    run_rounds(1);
    pool_low = 1'b0;
    prev_j   = -1;
    run_rounds(1);

    // checkpoints stopped, then a namespace with no table segment
    cfg.ckpt_interval = '0;
    repeat (2000) @(posedge clk);
    if (busy) fail("a copy ran with CKPT_INTERVAL 0");
    run = 1'b0;
    set_geometry(0, 1000, 1);
    #1 do_reset(7);
    run = 1'b1;
    run_rounds(2);

    // one segment at a page boundary, and the largest superblock table
    run = 1'b0;
    set_geometry(65536, 1020, 3);
    #1 do_reset(0);
    run = 1'b1;
    run_rounds(2);

    if (cycle >= CYCLE_LIMIT) fail("cycle limit reached, the rounds did not finish");
    if (failed_snapshots == 0) fail("no snapshot write failure was injected");
    $display(
        "records %0d, rounds %0d, table copies %0d, snapshots %0d, remap copies %0d, failed snapshots %0d, floor waits %0d, copies without a sealed page %0d",
        records_seen, rounds_seen, table_copies, sbt_copies, remap_copies, failed_snapshots,
        floor_waits, unpaced_copies);
    if (errors != 0) $fatal(1, "journal_ckpt: %0d errors", errors);
    $display("journal_ckpt: passed");
    $finish;
  end

endmodule
