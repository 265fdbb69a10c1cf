module journal_tb;
  import mft_pkg::*;
  import mft_place_pkg::*;

  localparam logic [AXI_ADDR_W-1:0] REGION_BASE = 40'h20_0000_0000;
  localparam handle_t REGION_HANDLE_BASE = 32'h8000_0000;
  localparam int JOURNAL_PAGE = 300;
  localparam int NUM_SB = 48;
  localparam int WATCHDOG = 2_000_000;
  localparam int MAX_SEQ_GAP = 1 << 20;

  typedef enum int {
    REC_EXACT,
    REC_DEALLOC,
    REC_OPEN
  } rec_check_e;

  typedef struct {
    logic [63:0] word;
    rec_check_e  check;
    seq_t        number;
    longint      taken;
  } rec_t;

  typedef struct {
    int     page;
    int     count;
    seq_t   base;
    seq_t   slow;
    seq_t   head;
    int     scan[$];
    longint durable_at;
  } page_t;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int unsigned seed;
  int phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic int rnd(input int range);
    return int'($urandom % unsigned'(range));
  endfunction

  function automatic bit chance(input int percent);
    return rnd(100) < percent;
  endfunction

  mft_cfg_t cfg;

  initial begin
    cfg = '0;
    cfg.region_base = REGION_BASE;
    cfg.region_handle_base = REGION_HANDLE_BASE;
    cfg.journal_page = 32'(JOURNAL_PAGE);
  end

  // device under test
  logic result_valid;
  logic result_ready;
  xlate_result_t result;
  logic sb_event_valid;
  logic sb_event_ready;
  logic sb_event_close;
  sb_t sb_event_sb;
  stream_e sb_event_stream;
  seq_t sb_event_stamp;
  logic jevent_valid;
  logic jevent_ready;
  jevent_t jevent;
  logic name_req_valid;
  logic name_req_ready;
  sb_t name_req;
  logic named_valid;
  logic named_ready;
  sb_t named;
  logic named_meta;
  logic jbar_valid;
  logic jbar_ready;
  logic jbar_done_valid;
  logic jbar_done_ready;
  logic jforce_valid;
  logic jforce_ready;
  seq_t slow;
  seq_t seq_head;
  seq_t durable_slow;
  seq_t dealloc_floor;
  logic meta_slot_valid;
  logic meta_slot_ready;
  stream_slot_t meta_slot;
  logic meta_done_valid;
  logic meta_done_ready;
  stream_done_t meta_done;
  logic seal_meta;
  logic gen_valid;
  logic gen_ready;
  jgen_t gen;
  logic hold_end_valid;
  logic hold_end_ready;
  logic wr_valid;
  logic wr_ready;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  logic ckpt_rec_ready;
  logic ckpt_slot_ready;
  logic ckpt_done_valid;
  jmeta_done_t ckpt_done;
  logic anchor_slot_ready;
  logic anchor_done_valid;
  stream_done_t anchor_done;
  logic meta_open_valid;
  sb_t meta_open_sb;
  logic sub_wr_ready;
  logic sub_wr_rsp_valid;
  logic log_valid;
  logic log_ready;
  log_entry_t log_entry;

  mft_journal_core u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_cfg               (cfg),
      .i_result_valid      (result_valid),
      .o_result_ready      (result_ready),
      .i_result            (result),
      .i_sb_event_valid    (sb_event_valid),
      .o_sb_event_ready    (sb_event_ready),
      .i_sb_event_close    (sb_event_close),
      .i_sb_event_sb       (sb_event_sb),
      .i_sb_event_stream   (sb_event_stream),
      .i_sb_event_stamp    (sb_event_stamp),
      .i_jevent_valid      (jevent_valid),
      .o_jevent_ready      (jevent_ready),
      .i_jevent            (jevent),
      .i_name_req_valid    (name_req_valid),
      .o_name_req_ready    (name_req_ready),
      .i_name_req          (name_req),
      .o_named_valid       (named_valid),
      .i_named_ready       (named_ready),
      .o_named             (named),
      .o_named_meta        (named_meta),
      .i_jbar_valid        (jbar_valid),
      .o_jbar_ready        (jbar_ready),
      .o_jbar_done_valid   (jbar_done_valid),
      .i_jbar_done_ready   (jbar_done_ready),
      .i_jforce_valid      (jforce_valid),
      .o_jforce_ready      (jforce_ready),
      .i_jforce_seq        (seq_head),
      .i_slow              (slow),
      .i_seq_head          (seq_head),
      .o_durable_slow      (durable_slow),
      .o_dealloc_floor     (dealloc_floor),
      .o_meta_slot_valid   (meta_slot_valid),
      .i_meta_slot_ready   (meta_slot_ready),
      .o_meta_slot         (meta_slot),
      .i_meta_done_valid   (meta_done_valid),
      .o_meta_done_ready   (meta_done_ready),
      .i_meta_done         (meta_done),
      .o_seal_meta         (seal_meta),
      .i_gen_valid         (gen_valid),
      .o_gen_ready         (gen_ready),
      .i_gen               (gen),
      .i_hold_end_valid    (hold_end_valid),
      .i_ckpt_rec_valid    (ckpt_rec_offered),
      .o_ckpt_rec_ready    (ckpt_rec_ready),
      .i_ckpt_rec          (ckpt_rec_value),
      .i_ckpt_slot_valid   (ckpt_slot_offered),
      .o_ckpt_slot_ready   (ckpt_slot_ready),
      .i_ckpt_slot         (ckpt_slot_value),
      .i_ckpt_want_valid   (1'b0),
      .i_ckpt_want_page    ('0),
      .o_ckpt_done_valid   (ckpt_done_valid),
      .o_ckpt_done         (ckpt_done),
      .i_anchor_slot_valid (anchor_offered),
      .o_anchor_slot_ready (anchor_slot_ready),
      .i_anchor_slot       (anchor_value),
      .o_anchor_done_valid (anchor_done_valid),
      .o_anchor_done       (anchor_done),
      .i_anchor_named_valid(anchor_name_pulse),
      .i_anchor_named      (anchor_name_sb),
      .o_meta_open_valid   (meta_open_valid),
      .o_meta_open_sb      (meta_open_sb),
      .o_page_durable_valid(),
      .o_page_durable      (),
      .o_meta_tap_valid    (),
      .o_meta_tap          (),
      .o_page_sealed       (),
      .o_page_open         (),
      .o_durable_pages     (),
      .o_generation        (),
      .i_sub_wr_valid      (ckpt_wr_offered),
      .o_sub_wr_ready      (sub_wr_ready),
      .i_sub_wr            (ckpt_wr_value),
      .o_sub_wr_rsp_valid  (sub_wr_rsp_valid),
      .o_sub_wr_rsp        (),
      .o_hold_end_ready    (hold_end_ready),
      .o_mem_wr_req_valid  (wr_valid),
      .i_mem_wr_req_ready  (wr_ready),
      .o_mem_wr_req        (wr_req),
      .i_mem_wr_rsp_valid  (wr_rsp_valid),
      .i_mem_wr_rsp        (wr_rsp),
      .o_log_valid         (log_valid),
      .i_log_ready         (log_ready),
      .o_log               (log_entry)
  );

  // traffic knobs of the running phase
  int p_result;
  int p_dealloc;
  int p_event;
  int p_barrier;
  int p_force;
  int p_ready;
  int slot_latency;
  bit traffic_on;
  bit draining;
  bit slow_frozen;
  int held_for_place;
  bit gen_request;
  bit hold_request;

  // model state, cleared at every reset
  rec_t expected[$];
  longint rec_taken;
  longint rec_checked;
  page_t pages[int];
  int next_check_page;
  int first_page;
  int generation;
  bit hold_active;
  seq_t held_slow;
  longint floor_model;
  longint floor_seen[3];
  int floor_raises;
  int held_scan[$];
  int durable_records;
  longint flagged_taken[$];
  longint barrier_marks[$];
  longint force_mark;
  bit force_open;
  longint hold_mark;
  bit hold_open;
  int pages_checked;
  int barriers_done;
  int forces_done;
  int names_done;
  int groups_done;

  // superblocks
  typedef enum int {
    SB_FREE,
    SB_OPEN,
    SB_CLOSED
  } sb_state_e;
  sb_state_e sb_state[NUM_SB];
  stream_e sb_stream[NUM_SB];
  seq_t sb_stamp[NUM_SB];
  seq_t sb_close[NUM_SB];
  seq_t sb_close_prev[NUM_SB];
  bit sb_named[NUM_SB];
  int sb_open_record[NUM_SB];
  int event_queue[$];
  bit event_close_queue[$];
  int name_queue[$];
  int name_wait[$];
  int open_count[4];

  // dram and placement models
  logic [63:0] dram[longint];
  mem_wr_req_t write_pending[$];
  int failed_writes[logic [AXI_ADDR_W-1:0]];
  int rewrites_failed;
  int write_due[$];
  stream_slot_t open_group[$];
  int group_capacity;
  bit group_in_flight;
  stream_slot_t program_slots[$];
  int program_due[$];
  logic [63:0] image_store[$];
  logic [63:0] page_image[512];
  int log_errors_expected;
  int log_errors_seen;
  log_entry_t log_stage_want[$];
  int ppa_next;

  // checkpoint and anchor sub-modules, played by the testbench through the core's internal
  // signals, which the unit ties off until those sub-modules exist
  bit ckpt_on;
  bit ckpt_rec_offered;
  jckpt_rec_t ckpt_rec_value;
  bit ckpt_slot_offered;
  jmeta_slot_t ckpt_slot_value;
  bit anchor_offered;
  stream_slot_t anchor_value;
  int meta_opens[$];
  int anchor_named_out[$];
  int meta_open_due[$];
  bit anchor_name_pulse;
  sb_t anchor_name_sb;
  bit ckpt_wr_offered;
  mem_wr_req_t ckpt_wr_value;
  int ckpt_writes_taken;
  int ckpt_writes_seen;
  int ckpt_responses;
  bit expect_seal;
  logic [31:0] ckpt_done_want[$];
  logic [31:0] anchor_done_want[$];
  stream_slot_t anchor_slots[$];
  jmeta_slot_t ckpt_slot_taken[$];
  stream_slot_t anchor_taken[$];
  int anchor_due[$];
  int ckpt_pairs;
  int ckpt_slots_done;
  int anchors_done;

  // dealloc currently offered, which holds S_low below its number
  bit dealloc_offered;
  seq_t dealloc_number;

  // a staging write to the ring page not yet answered
  function automatic bit ring_write_pending(input int ring);
    longint first;
    first = longint'(REGION_BASE) + 64'(4096 * (JOURNAL_PAGE + ring));
    foreach (write_pending[k]) begin
      if (longint'(write_pending[k].addr) >= first && longint'(write_pending[k].addr) < first + 4096)
        return 1;
    end
    return 0;
  endfunction

  function automatic logic [63:0] dram_word(input int ring, input int word);
    longint address;
    address = longint'(REGION_BASE) + 64'(4096 * (JOURNAL_PAGE + ring) + 8 * word);
    if (dram.exists(address)) return dram[address];
    return 64'hDEAD_DEAD_DEAD_DEAD;
  endfunction

  task automatic model_reset();
    expected.delete();
    rec_taken   = 0;
    rec_checked = 0;
    pages.delete();
    next_check_page = 0;
    first_page = 0;
    generation = 0;
    hold_active = 0;
    floor_model = 0;
    floor_seen = '{0, 0, 0};
    durable_records = 0;
    flagged_taken.delete();
    barrier_marks.delete();
    force_open = 0;
    hold_open  = 0;
    for (int s = 0; s < NUM_SB; s++) begin
      sb_state[s] = SB_FREE;
      sb_named[s] = 0;
      sb_close[s] = '1;
      sb_close_prev[s] = '1;
    end
    event_queue.delete();
    event_close_queue.delete();
    name_queue.delete();
    name_wait.delete();
    for (int s = 0; s < 4; s++) open_count[s] = 0;
    write_pending.delete();
    failed_writes.delete();
    write_due.delete();
    open_group.delete();
    group_in_flight = 0;
    program_slots.delete();
    program_due.delete();
    image_store.delete();
    dealloc_offered = 0;
    ckpt_rec_offered = 0;
    ckpt_slot_offered = 0;
    anchor_offered = 0;
    ckpt_wr_offered = 0;
    expect_seal = 0;
    ckpt_done_want.delete();
    anchor_done_want.delete();
    anchor_slots.delete();
    anchor_due.delete();
    ckpt_slot_taken.delete();
    anchor_taken.delete();
    meta_opens.delete();
    anchor_named_out.delete();
    meta_open_due.delete();
    ckpt_writes_taken = 0;
    ckpt_writes_seen  = 0;
  endtask

  // expected word of an escape record
  function automatic logic [63:0] escape(input int rec_type, input logic [55:0] payload);
    return {4'hF, 4'(rec_type), payload};
  endfunction

  // a page as programmed: header, record count and every record against the expected stream
  task automatic check_page(input int page_number);
    page_t p;
    int count;
    p.page = page_number;
    if (page_image[0] != 64'h4D46_544A_4E4C_0001)
      fail($sformatf("page %0d has no magic", page_number));
    if (page_image[1][31:0] != 32'(page_number))
      fail($sformatf("page %0d header names page %0d", page_number, page_image[1][31:0]));
    if (page_image[1][63:32] != 32'(generation))
      fail($sformatf("page %0d has generation %0d", page_number, page_image[1][63:32]));
    p.base  = page_image[2][SEQ_W-1:0];
    p.slow  = page_image[3][SEQ_W-1:0];
    p.head  = page_image[4][SEQ_W-1:0];
    count   = int'(page_image[5]);
    p.count = count;
    if (count > 504) fail($sformatf("page %0d counts %0d records", page_number, count));
    if (p.slow < p.base && !hold_active)
      fail($sformatf("page %0d S_low %0h below its base %0h", page_number, p.slow, p.base));
    if (p.slow > slow) fail($sformatf("page %0d S_low %0h above S_low", page_number, p.slow));
    if (hold_active && p.slow != held_slow)
      fail($sformatf("page %0d S_low %0h during the hold", page_number, p.slow));
    for (int k = 0; k < SCAN_SET_SIZE; k++) begin
      logic [15:0] place;
      place = page_image[6+k/4][16*(k%4)+:16];
      if (place[15]) p.scan.push_back(int'(place[9:0]));
    end
    if (hold_active && p.scan != held_scan)
      fail($sformatf("page %0d scan set differs from the held one", page_number));
    // the held scan set is replaced by the live one when the hold ends
    if (pages.exists(
            page_number - 1
        ) && !hold_active && !(generation != 0 && pages[page_number-1].slow == held_slow)) begin
      page_t prev;
      prev = pages[page_number-1];
      if (p.slow < prev.slow) fail($sformatf("page %0d S_low goes back", page_number));
      foreach (prev.scan[k]) begin
        bit kept;
        int s;
        s = prev.scan[k];
        kept = 0;
        foreach (p.scan[j]) if (p.scan[j] == s) kept = 1;
        if (!kept && sb_close[s] > p.slow && sb_close_prev[s] > p.slow)
          fail($sformatf(
               "page %0d drops superblock %0d (state %0d close %0h) at S_low %0h early",
               page_number,
               s,
               sb_state[s],
               sb_close[s],
               p.slow
               ));
      end
    end
    for (int i = 0; i < count; i++) begin
      logic [63:0] word;
      rec_t want;
      word = page_image[8+i];
      if (expected.size() == 0) begin
        fail($sformatf("page %0d record %0d was never taken", page_number, i));
        break;
      end
      want = expected.pop_front();
      rec_checked++;
      case (want.check)
        REC_EXACT: begin
          if (word != want.word)
            fail($sformatf(
                 "page %0d record %0d is %016h, expected %016h", page_number, i, word, want.word));
          if (word[63:56] == 8'hF1) sb_open_record[word[55:46]] = page_number;
        end
        REC_DEALLOC: begin
          if (word[63:56] != want.word[63:56] || word[31:0] != want.word[31:0] ||
              p.base + seq_t'(word[55:32]) != want.number)
            fail($sformatf(
                 "page %0d deallocate %016h, expected number %0h base %0h",
                 page_number,
                 word,
                 want.number,
                 p.base
                 ));
        end
        REC_OPEN: begin
          seq_t offset;
          offset = want.number >= p.base ? want.number - p.base : '0;
          if (word[63:24] != want.word[63:24] || seq_t'(word[23:0]) != offset)
            fail($sformatf(
                 "page %0d open record %016h, expected stamp %0h base %0h",
                 page_number,
                 word,
                 want.number,
                 p.base
                 ));
          sb_open_record[word[55:46]] = page_number;
        end
        default: ;
      endcase
    end
    if (count > 0 && page_image[8+count-1][63:56] == 8'hF7)
      fail($sformatf("page %0d ends between a checkpoint done and its location", page_number));
    pages[page_number] = p;
    pages_checked++;
  endtask

  // durability as the model sees it: a page is durable when its completion has been taken
  function automatic int durable_count();
    int n;
    n = first_page;
    while (pages.exists(n) && pages[n].durable_at >= 0) n++;
    return n;
  endfunction

  function automatic longint durable_record_total();
    longint total;
    total = 0;
    for (int n = first_page; pages.exists(n) && pages[n].durable_at >= 0; n++)
    total += pages[n].count;
    return total;
  endfunction

  // host superblocks named by a durable page that holds the open record and lists them
  function automatic bit named_durably(input int s);
    int last;
    bit listed;
    if (sb_stream[s] == STREAM_META) return 1;
    last = durable_count() - 1;
    if (!pages.exists(sb_open_record[s]) || sb_open_record[s] > last) return 0;
    if (!is_host(sb_stream[s])) return 1;
    listed = sb_state[s] == SB_CLOSED && sb_close[s] <= pages[last].slow;
    for (int n = sb_open_record[s]; n <= last; n++) begin
      foreach (pages[n].scan[k]) if (pages[n].scan[k] == s) listed = 1;
    end
    return listed;
  endfunction

  // stimulus and checks, one cycle at a time
  int pick;
  int stalled;
  int answer;
  longint last_progress;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: the test did not finish");
    if (!rst_n) begin
      slow <= seq_t'(1) << 30;
      seq_head <= (seq_t'(1) << 30) + 100;
      gen_valid <= 1'b0;
      hold_end_valid <= 1'b0;
      // a record is offered already in the first cycle after reset
      result_valid <= traffic_on;
      result <= '{lba: 32'h5, old_entry: 32'h6, new_entry: 32'h7, default: '0};
      sb_event_valid <= 1'b0;
      jevent_valid <= 1'b0;
      name_req_valid <= 1'b0;
      jbar_valid <= 1'b0;
      jforce_valid <= 1'b0;
      gen_valid <= 1'b0;
      hold_end_valid <= 1'b0;
      wr_rsp_valid <= 1'b0;
      meta_done_valid <= 1'b0;
    end else begin
      // records taken this cycle
      if (result_valid && result_ready) begin
        rec_t r;
        r.taken = cycle;
        if (result.new_entry != result.old_entry &&
            !(result.client == 3'(XC_REBUILD) && result.cookie == XL_COOKIE_REPLAY)) begin
          if (result.new_entry == ENTRY_UNMAPPED) begin
            r.word   = escape(0, {24'h0, result.lba});
            r.check  = REC_DEALLOC;
            r.number = dealloc_number;
            if (longint'(dealloc_number) >= floor_model) begin
              floor_model = longint'(dealloc_number) + 1;
              floor_raises++;
            end
            flagged_taken.push_back(rec_taken);
          end else begin
            r.word  = {result.lba, result.new_entry};
            r.check = REC_EXACT;
            if (result.new_entry == ENTRY_POISON) flagged_taken.push_back(rec_taken);
          end
          expected.push_back(r);
          rec_taken++;
        end
        dealloc_offered = 0;
      end
      if (sb_event_valid && sb_event_ready) begin
        rec_t r;
        int   s;
        s = int'(sb_event_sb);
        r.taken = cycle;
        if (sb_event_close) begin
          r.word  = escape(2, 56'(s));
          r.check = REC_EXACT;
        end else begin
          r.word   = escape(1, {10'(s), 2'(sb_event_stream), 44'h0});
          r.check  = REC_OPEN;
          r.number = sb_event_stamp;
        end
        expected.push_back(r);
        rec_taken++;
      end
      if (jevent_valid && jevent_ready) begin
        rec_t r;
        r.taken = cycle;
        r.check = REC_EXACT;
        case (jevent.rec_type)
          4'd3: r.word = escape(3, {26'h0, jevent.sb, jevent.erases});
          4'd6: r.word = escape(6, 56'(jevent.sb));
          default:
          r.word = escape(int'(jevent.rec_type), {
                          26'h0, jevent.sb, jevent.absent, jevent.plane, jevent.block});
        endcase
        expected.push_back(r);
        rec_taken++;
      end
      if (ckpt_rec_offered && ckpt_rec_ready) begin
        rec_t r;
        r.taken = cycle;
        r.check = REC_EXACT;
        r.word  = escape(7, {8'h0, ckpt_rec_value.segment, ckpt_rec_value.start_page});
        expected.push_back(r);
        r.word = escape(8, {24'h0, 32'(ckpt_rec_value.ppa)});
        expected.push_back(r);
        rec_taken += 2;
        ckpt_rec_offered = 0;
        ckpt_pairs++;
      end
      if (ckpt_slot_offered && ckpt_slot_ready) begin
        ckpt_slot_taken.push_back(ckpt_slot_value);
        ckpt_slot_offered = 0;
      end
      if (anchor_offered && anchor_slot_ready) begin
        anchor_taken.push_back(anchor_value);
        anchor_offered = 0;
      end
      if (ckpt_wr_offered && sub_wr_ready) begin
        ckpt_wr_offered = 0;
        ckpt_writes_taken++;
      end
      if (wr_valid && wr_ready && wr_req.tag[7]) ckpt_writes_seen++;
      if (wr_rsp_valid && (sub_wr_rsp_valid != wr_rsp.tag[7] ||
                           u_dut.stage_wr_rsp_valid == wr_rsp.tag[7]))
        fail("write response routed to the wrong writer");
      if (ckpt_done_valid) begin
        if (ckpt_done_want.size() == 0 || ckpt_done.aux != ckpt_done_want.pop_front())
          fail("checkpoint completion not routed to the checkpoint sub-module");
        ckpt_slots_done++;
      end
      if (anchor_done_valid) begin
        if (anchor_done_want.size() == 0 || anchor_done.aux != anchor_done_want.pop_front())
          fail("anchor completion not routed to the anchor sub-module");
        anchors_done++;
      end
      if (jbar_valid && jbar_ready) barrier_marks.push_back(rec_taken);

      // answers
      if (jbar_done_valid && jbar_done_ready) begin
        if (barrier_marks.size() == 0) fail("barrier answered without a request");
        else if (durable_record_total() < barrier_marks.pop_front())
          fail("barrier answered before its records were durable");
        barriers_done++;
      end
      if (jforce_valid && jforce_ready) begin
        longint total;
        total = durable_record_total();
        foreach (flagged_taken[k]) begin
          if (flagged_taken[k] < force_mark && flagged_taken[k] >= total)
            fail("forced page answered before a deallocate was durable");
        end
        forces_done++;
      end
      if (hold_end_valid && hold_end_ready) begin
        if (durable_record_total() < hold_mark) fail("hold ended before its records were durable");
        hold_active = 0;
        if (longint'(slow) > floor_model) floor_model = longint'(slow);
      end
      if (named_valid && named_ready) begin
        int s;
        s = int'(named);
        // a metadata superblock is named unasked, once its anchor is programmed
        if (sb_stream[s] == STREAM_META && sb_state[s] != SB_FREE && !sb_named[s] &&
            anchor_named_out.size() != 0 && anchor_named_out[0] == s) begin
          void'(anchor_named_out.pop_front());
          if (!named_meta) fail($sformatf("metadata superblock %0d named as a host one", s));
        end else if (name_wait.size() == 0 || name_wait[0] != s)
          fail($sformatf("superblock %0d named out of request order", s));
        else begin
          void'(name_wait.pop_front());
          if (named_meta) fail($sformatf("superblock %0d named as a metadata one", s));
        end
        if (!named_durably(s))
          fail($sformatf("superblock %0d named before a durable page holds and lists it", s));
        sb_named[s] = 1;
        names_done++;
      end
      if (name_req_valid && name_req_ready) begin
        name_wait.push_back(int'(name_req));
        void'(name_queue.pop_front());
      end
      if (sb_event_valid && sb_event_ready) begin
        void'(event_queue.pop_front());
        void'(event_close_queue.pop_front());
      end
      if (log_valid && log_ready) begin
        log_errors_seen++;
        if (log_entry.code != LOG_AXI_ERROR || log_entry.source != SRC_JOURNAL)
          fail("unexpected log entry");
        // staging write errors come in response order, and one that found the log full is lost
        while (log_stage_want.size() != 0 && log_stage_want[0] != log_entry)
          void'(log_stage_want.pop_front());
        if (log_stage_want.size() == 0)
          fail($sformatf("log entry %p matches no failed staging write", log_entry));
        else void'(log_stage_want.pop_front());
      end

      // dram: a write becomes visible with its response
      // Each write has its own random delay, and a few are held much longer, so responses
      // return out of issue order across IDs as the interface allows.
      if (wr_valid && wr_ready) begin
        write_pending.push_back(wr_req);
        write_due.push_back(int'(cycle) + 5 + rnd(40) + (chance(5) ? 100 + rnd(200) : 0));
      end
      wr_rsp_valid <= 1'b0;
      answer = -1;
      foreach (write_due[k]) begin
        if (write_due[k] <= int'(cycle) && (answer < 0 || write_due[k] < write_due[answer]))
          answer = k;
      end
      if (answer >= 0) begin
        mem_wr_req_t w;
        logic [1:0] resp;
        w = write_pending[answer];
        write_pending.delete(answer);
        write_due.delete(answer);
        // A failed beat fails again on some of its rewrites, never on a fourth write in a row.
        if (failed_writes.exists(w.addr))
          resp = failed_writes[w.addr] < 3 && chance(30) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        else resp = chance(1) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (resp != AXI_RESP_OKAY) begin
          failed_writes[w.addr] = failed_writes.exists(w.addr) ? failed_writes[w.addr] + 1 : 1;
          if (failed_writes[w.addr] > 1) rewrites_failed++;
        end else begin
          failed_writes.delete(w.addr);
        end
        if (resp != AXI_RESP_OKAY) log_errors_expected++;
        if (resp != AXI_RESP_OKAY && !w.tag[7]) begin
          log_entry_t e;
          e = '0;
          e.code = LOG_AXI_ERROR;
          e.source = SRC_JOURNAL;
          e.info = 20'(((w.addr - REGION_BASE) >> 12) - JOURNAL_PAGE) & 20'h7F;
          e.ppa = w.addr[31:0];
          log_stage_want.push_back(e);
        end
        // a write answered with an error leaves memory as it was
        for (int l = 0; l < 4; l++) begin
          longint address;
          address = longint'(w.addr) + 64'(8 * l);
          if (w.strb[8*l+:8] == 8'hFF) begin
            if (resp == AXI_RESP_OKAY) dram[address] = w.data[64*l+:64];
          end
          else if (w.strb[8*l+:8] != 8'h00) fail("partial lane strobe");
        end
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: resp, tag: w.tag};
      end

      // placement: groups of the metadata stream
      if (meta_slot_valid && meta_slot_ready) begin
        if (meta_slot.stream != STREAM_META) fail("metadata slot of another stream");
        if (meta_slot.kind == 3'(KIND_ANCHOR)) begin
          if (anchor_taken.size() == 0 || meta_slot != anchor_taken.pop_front())
            fail("anchor slot fields");
          anchor_slots.push_back(meta_slot);
          anchor_due.push_back(int'(cycle) + 20 + rnd(100));
        end else begin
          if (group_in_flight) fail("metadata slot sent while a group is in flight");
          if (expect_seal && !group_in_flight)
            fail("slot sent into a group that a checkpoint slot asked to seal");
          if (meta_slot.kind == 3'(KIND_CHECKPOINT)) begin
            jmeta_slot_t want;
            want = ckpt_slot_taken.size() != 0 ? ckpt_slot_taken.pop_front() : '0;
            if (meta_slot.lba != meta_slot.aux || meta_slot.handle != want.handle ||
                meta_slot.aux != want.aux)
              fail("checkpoint slot fields");
            expect_seal = want.last;
          end else if (meta_slot.kind != 3'(KIND_JOURNAL) || meta_slot.lba != LBA_NONE) begin
            fail("metadata slot fields");
          end else if (meta_slot.handle != REGION_HANDLE_BASE + handle_t'(JOURNAL_PAGE) +
                       handle_t'(meta_slot.aux % 256)) begin
            fail($sformatf("page %0d sent with handle %08h", meta_slot.aux, meta_slot.handle));
          end else if (ring_write_pending(int'(meta_slot.aux % 256))) begin
            fail($sformatf(
                 "page %0d sent to placement before every staging write of it was answered",
                 meta_slot.aux
                 ));
          end
          open_group.push_back(meta_slot);
        end
      end
      if ((seal_meta || open_group.size() == group_capacity) && open_group.size() != 0) begin
        foreach (open_group[k]) begin
          int ring;
          ring = int'(open_group[k].aux % 256);
          if (open_group[k].kind == 3'(KIND_JOURNAL) && ring_write_pending(ring))
            fail($sformatf(
                 "page %0d programmed before every staging write of it was answered",
                 open_group[k].aux
                 ));
          for (int w = 0; w < 512; w++) image_store.push_back(dram_word(ring, w));
          program_slots.push_back(open_group[k]);
          program_due.push_back(int'(cycle) + slot_latency + rnd(slot_latency + 1));
        end
        open_group.delete();
        group_in_flight = 1;
        expect_seal = 0;
        group_capacity = 12 * (1 + rnd(4));
      end
      if (meta_done_valid && meta_done_ready) begin
        stream_slot_t s;
        int page_number;
        if (meta_done.kind == 3'(KIND_ANCHOR)) begin
          s = anchor_slots.pop_front();
          void'(anchor_due.pop_front());
          anchor_done_want.push_back(s.aux);
        end else begin
          s = program_slots.pop_front();
          for (int w = 0; w < 512; w++) page_image[w] = image_store.pop_front();
          void'(program_due.pop_front());
        end
        page_number = int'(s.aux);
        if (meta_done.aux != s.aux) fail("completion aux differs");
        if (s.kind == 3'(KIND_CHECKPOINT)) begin
          ckpt_done_want.push_back(s.aux);
        end else if (s.kind == 3'(KIND_JOURNAL)) begin
          if (page_number != next_check_page)
            fail($sformatf("page %0d programmed, expected page %0d", page_number, next_check_page));
          check_page(page_number);
          pages[page_number].durable_at = cycle;
          next_check_page = page_number + 1;
        end
        if (s.kind != 3'(KIND_ANCHOR) && program_slots.size() == 0) begin
          group_in_flight = 0;
          groups_done++;
        end
        last_progress = cycle;
      end
      if (!meta_done_valid || meta_done_ready) begin
        meta_done_valid <= 1'b0;
        if (anchor_slots.size() != 0 && anchor_due[0] <= int'(cycle)) begin
          meta_done_valid <= 1'b1;
          meta_done <= '{
              stream: STREAM_META,
              kind: anchor_slots[0].kind,
              lba: anchor_slots[0].lba,
              handle: anchor_slots[0].handle,
              aux: anchor_slots[0].aux,
              ppa: ppa_t'(ppa_next),
              failed: 1'b0
          };
          ppa_next++;
        end else if (program_slots.size() != 0 && program_due[0] <= int'(cycle)) begin
          meta_done_valid <= 1'b1;
          meta_done <= '{
              stream: STREAM_META,
              kind: program_slots[0].kind,
              lba: program_slots[0].lba,
              handle: program_slots[0].handle,
              aux: program_slots[0].aux,
              ppa: ppa_t'(ppa_next),
              failed: 1'b0
          };
          ppa_next++;
        end
      end

      // offered records
      if (!result_valid || result_ready) begin
        result_valid <= 1'b0;
        if (traffic_on && chance(p_result)) begin
          xlate_result_t r;
          r = '0;
          r.lba = lba_t'($urandom % 32'hF000_0000);
          r.old_entry = $urandom & 32'h7FFF_FFFF;
          r.new_entry = chance(5) ? r.old_entry : $urandom & 32'h7FFF_FFFF;
          r.cookie = 16'($urandom);
          r.client = 3'($urandom);
          if (chance(p_dealloc)) begin
            dealloc_number = slow + seq_t'(rnd(MAX_SEQ_GAP));
            if (dealloc_number > seq_head) dealloc_number = seq_head;
            r.new_entry = ENTRY_UNMAPPED;
            r.old_entry = 32'h1234;
            r.seq_low = dealloc_number[23:0];
            dealloc_offered = 1;
          end else if (chance(3)) begin
            r.new_entry = ENTRY_POISON;
          end else if (chance(4)) begin
            r.client = 3'(XC_REBUILD);
            r.cookie = XL_COOKIE_REPLAY;
          end
          result_valid <= 1'b1;
          result <= r;
        end
      end
      if (!jevent_valid || jevent_ready) begin
        jevent_valid <= 1'b0;
        if (traffic_on && chance(p_event / 2)) begin
          jevent_t e;
          e = '0;
          case (rnd(
              4
          ))
            0: e.rec_type = 4'd3;
            1: e.rec_type = 4'd4;
            2: e.rec_type = 4'd5;
            default: e.rec_type = 4'd6;
          endcase
          e.sb = sb_t'($urandom);
          e.erases = 20'($urandom);
          e.plane = 9'($urandom);
          e.block = 10'($urandom);
          e.absent = 1'($urandom);
          jevent_valid <= 1'b1;
          jevent <= e;
        end
      end

      // S_low and the sequence head
      begin
        seq_t step;
        seq_t limit;
        seq_head <= seq_head + seq_t'(rnd(4));
        step  = seq_t'(rnd(5));
        limit = dealloc_offered ? dealloc_number : seq_head;
        if (slow + step <= limit && !slow_frozen) slow <= slow + step;
      end

      // superblock events: a stream keeps at most two superblocks open, and a host superblock
      // is reopened only after S_low passed its close
      if (traffic_on && chance(p_event) && event_queue.size() < 4) begin
        int s;
        int st;
        s  = rnd(NUM_SB - 1) + 1;
        st = rnd(4);
        if (sb_state[s] == SB_FREE && open_count[st] < 2 && name_queue.size() < 4) begin
          sb_state[s] = SB_OPEN;
          sb_stream[s] = stream_e'(st);
          sb_stamp[s] = seq_head;
          sb_named[s] = 0;
          sb_open_record[s] = -1;
          open_count[st]++;
          event_queue.push_back(s);
          event_close_queue.push_back(0);
          if (st != int'(STREAM_META)) name_queue.push_back(s);
        end else if (sb_state[s] == SB_OPEN && (sb_named[s] || sb_stream[s] == STREAM_META ||
                     chance(
                20
            ))) begin
          sb_state[s] = SB_CLOSED;
          sb_close_prev[s] = sb_close[s];
          sb_close[s] = seq_head;
          open_count[int'(sb_stream[s])]--;
          event_queue.push_back(s);
          event_close_queue.push_back(1);
        end else if (sb_state[s] == SB_CLOSED && sb_close[s] < slow && sb_named[s]) begin
          sb_state[s] = SB_FREE;
        end
      end
      if (!sb_event_valid || sb_event_ready) begin
        sb_event_valid <= 1'b0;
        if (event_queue.size() != 0) begin
          int at;
          int s;
          at = 0;
          s  = event_queue[at];
          sb_event_valid <= 1'b1;
          sb_event_close <= event_close_queue[at];
          sb_event_sb <= sb_t'(s);
          sb_event_stream <= sb_stream[s];
          sb_event_stamp <= event_close_queue[at] ? sb_close[s] : sb_stamp[s];
        end
      end
      if (!name_req_valid || name_req_ready) begin
        int at;
        at = 0;
        name_req_valid <= 1'b0;
        if (name_queue.size() > at) begin
          name_req_valid <= 1'b1;
          name_req <= sb_t'(name_queue[at]);
        end
      end

      // barriers, forced pages and the hold
      // while draining, a barrier now and then makes the open page durable
      if (!jbar_valid || jbar_ready)
        jbar_valid <= (traffic_on && chance(
            p_barrier
        )) || (draining && !jbar_valid && barrier_marks.size() == 0 && rec_checked != rec_taken &&
               chance(
            2
        ));
      if (jforce_valid && jforce_ready) begin
        jforce_valid <= 1'b0;
        force_open = 0;
      end else if (!jforce_valid && traffic_on && chance(p_force)) begin
        jforce_valid <= 1'b1;
        force_mark = rec_taken;
        force_open = 1;
      end
      if (hold_end_valid && hold_end_ready) hold_end_valid <= 1'b0;
      else if (hold_request) begin
        hold_end_valid <= 1'b1;
        hold_mark = rec_taken;
        hold_request = 0;
      end

      jbar_done_ready <= chance(p_ready);
      named_ready <= chance(p_ready);
      wr_ready <= chance(p_ready);
      meta_slot_ready <= chance(p_ready);
      log_ready <= chance(p_ready);

      if (u_dut.u_name.state_r == 3'd1 && !u_dut.u_name.place_free) held_for_place++;

      if (gen_valid && gen_ready) floor_model = 0;
      if (gen_valid && gen_ready) gen_valid <= 1'b0;
      else if (gen_request) begin
        gen_valid <= 1'b1;
        gen_request = 0;
      end
    end
  end

  // deallocate floor, two edges behind the take, all ones while the hold lasts
  always @(negedge clk) begin
    floor_seen[2] = floor_seen[1];
    floor_seen[1] = floor_seen[0];
    floor_seen[0] = floor_model;
    if (rst_n && hold_active && dealloc_floor != '1) begin
      fail($sformatf("deallocate floor %0h during the hold", dealloc_floor));
    end
    if (rst_n && !hold_active && (longint'(dealloc_floor) < floor_seen[2] ||
                                  longint'(dealloc_floor) > floor_seen[0])) begin
      fail($sformatf(
           "deallocate floor %0h, expected %0h to %0h", dealloc_floor, floor_seen[2], floor_seen[0]
           ));
    end
  end

  // checkpoint and anchor stand-ins, driven between clock edges
  always @(negedge clk) begin
    if (rst_n && ckpt_on && traffic_on) begin
      if (!ckpt_rec_offered && chance(1)) begin
        ckpt_rec_value   = '{segment: 16'($urandom), start_page: $urandom, ppa: ppa_t'($urandom)};
        ckpt_rec_offered = 1;
      end
      if (!ckpt_slot_offered && chance(2)) begin
        ckpt_slot_value = '{
            last: chance(30),
            kind: 3'(KIND_CHECKPOINT),
            handle: $urandom,
            aux: {1'b1, 31'($urandom)}
        };
        ckpt_slot_offered = 1;
      end
      if (!anchor_offered && chance(1)) begin
        anchor_value = '{
            stream: STREAM_META,
            kind: 3'(KIND_ANCHOR),
            lba: $urandom,
            handle: $urandom,
            aux: $urandom
        };
        anchor_offered = 1;
      end
      if (!ckpt_wr_offered && chance(3)) begin
        ckpt_wr_value = '0;
        ckpt_wr_value.addr = REGION_BASE + AXI_ADDR_W'(4096 * (JOURNAL_PAGE + 257) + 32 * rnd(128));
        ckpt_wr_value.data = {8{$urandom}};
        ckpt_wr_value.strb = '1;
        ckpt_wr_value.tag = 8'h80 | 8'(rnd(128));
        ckpt_wr_offered = 1;
      end
    end
  end

  // the anchor names each metadata superblock, in open order, some time after its open record
  always @(negedge clk) begin
    anchor_name_pulse = 0;
    if (rst_n && meta_open_due.size() != 0 && meta_open_due[0] <= int'(cycle)) begin
      anchor_name_pulse = 1;
      anchor_name_sb = sb_t'(meta_opens.pop_front());
      anchor_named_out.push_back(int'(anchor_name_sb));
      void'(meta_open_due.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && meta_open_valid) begin
      meta_opens.push_back(int'(meta_open_sb));
      meta_open_due.push_back(int'(cycle) + 10 + rnd(300));
    end
  end

  // every port is quiet from the second cycle of a reset on
  logic rst_n_d;

  always @(posedge clk) begin
    rst_n_d <= rst_n;
    if (!rst_n && !rst_n_d && cycle > 1 && (wr_valid || meta_slot_valid || named_valid || jbar_done_valid || log_valid ||
        seal_meta))
      fail("output valid during reset");
  end

  task automatic reset_dut(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    model_reset();
    rst_n <= 1'b1;
  endtask

  task automatic run(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // stop the traffic and wait until every record taken is durable and every answer given
  task automatic drain(input string what);
    longint start;
    traffic_on = 0;
    start = cycle;
    draining = 1;
    while (1) begin
      @(posedge clk);
      if (rec_checked == rec_taken && event_queue.size() == 0 && name_queue.size() == 0 &&
          name_wait.size() == 0 && barrier_marks.size() == 0 && !jforce_valid &&
          program_slots.size() == 0 && write_pending.size() == 0 && !jbar_valid &&
          !ckpt_rec_offered && !ckpt_slot_offered && !anchor_offered && !ckpt_wr_offered &&
          anchor_slots.size() == 0 && ckpt_done_want.size() == 0 &&
          anchor_done_want.size() == 0 && !expect_seal &&
          !result_valid && !sb_event_valid && !jevent_valid)
        break;
      if (cycle - start > 400000) begin
        fail($sformatf(
             "%s: drain stuck, %0d of %0d records checked, %0d names waiting",
             what,
             rec_checked,
             rec_taken,
             name_wait.size()
             ));
        break;
      end
    end
    // with no records left, the idle timer makes durable the S_low that passed the close stamp
    // of a named host superblock
    begin
      seq_t target;
      target = '0;
      for (int k = 0; k < NUM_SB; k++) begin
        if (sb_state[k] == SB_CLOSED && is_host(
                sb_stream[k]
            ) && sb_named[k] && sb_close[k] <= slow && sb_close[k] > target)
          target = sb_close[k];
      end
      start = cycle;
      while (durable_slow < target && cycle - start < 20000) @(posedge clk);
      if (durable_slow < target)
        fail($sformatf("%s: durable S_low %0h stays below %0h", what, durable_slow, target));
    end
    draining = 0;
    $display("journal_tb: %s done at cycle %0d, %0d records, %0d pages, %0d groups", what, cycle,
             rec_checked, pages_checked, groups_done);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rewrites_failed = 0;
    floor_raises = 0;
    cycle = 0;
    traffic_on = 0;
    group_capacity = 12;
    slot_latency = 200;
    p_result = 60;
    p_dealloc = 10;
    p_event = 5;
    p_barrier = 1;
    p_force = 1;
    p_ready = 80;
    result_valid = 1'b0;
    sb_event_valid = 1'b0;
    jevent_valid = 1'b0;
    name_req_valid = 1'b0;
    jbar_valid = 1'b0;
    jforce_valid = 1'b0;
    wr_rsp_valid = 1'b0;
    meta_done_valid = 1'b0;
    model_reset();
    rst_n = 1'b0;
    reset_dut(4);

    ckpt_on = 1;

    // full rate with light back-pressure
    traffic_on = 1;
    run(30000);
    drain("full rate");

    // heavy back-pressure and slow programs
    p_ready = 30;
    slot_latency = 2000;
    traffic_on = 1;
    run(30000);
    drain("back-pressure");

    // sparse traffic with many waiters, so pages are sealed on demand
    p_ready = 90;
    slot_latency = 50;
    p_result = 3;
    p_barrier = 5;
    p_force = 5;
    p_event = 10;
    traffic_on = 1;
    run(30000);
    drain("sealing on demand");

    // S_low held while host superblocks open and close, so all eight scan-set places fill and a
    // host superblock waits for its name until S_low passes a close stamp
    p_result = 20;
    p_event = 30;
    p_barrier = 2;
    slow_frozen = 1;
    traffic_on = 1;
    run(20000);
    slow_frozen = 0;
    drain("scan set full");
    if (held_for_place == 0) fail("no naming waited for a scan-set place");

    // reset in mid-traffic, with traffic offered in the first cycle after it
    p_result = 60;
    p_barrier = 1;
    p_event = 5;
    traffic_on = 1;
    run(5000 + rnd(3000));
    reset_dut(3);
    traffic_on = 1;
    run(20000);
    drain("after reset");

    // rebuild generation with a held S_low and scan set
    traffic_on = 0;
    draining   = 0;
    reset_dut(3);
    gen_request = 1;
    gen.generation <= 32'd7;
    gen.page <= 32'd1000;
    gen.slow <= seq_t'(1) << 29;
    gen.hold <= 1'b1;
    for (int k = 0; k < SCAN_SET_SIZE; k++) begin
      gen.scan[k] <= '{valid: k < 3, reserved: '0, sb: sb_t'(40 + k)};
    end
    @(posedge clk);
    while (!(gen_valid && gen_ready)) @(posedge clk);
    generation = 7;
    first_page = 1000;
    next_check_page = 1000;
    hold_active = 1;
    held_slow = seq_t'(1) << 29;
    held_scan = {40, 41, 42};
    p_dealloc = 0;
    p_event = 0;
    traffic_on = 1;
    run(10000);
    hold_request = 1;
    while (hold_active) @(posedge clk);
    run(10000);
    drain("generation");

    if (log_errors_seen == 0 || log_errors_seen > log_errors_expected)
      fail($sformatf(
           "%0d error log entries for %0d error responses", log_errors_seen, log_errors_expected));
    if (rewrites_failed == 0) fail("no rewrite of a failed staging write failed again");
    if (barriers_done == 0 || forces_done == 0 || names_done == 0)
      fail("a waiter kind was never answered");
    if (ckpt_pairs == 0 || ckpt_slots_done == 0 || anchors_done == 0 || ckpt_writes_taken == 0)
      fail("a checkpoint or anchor path was never used");
    if (ckpt_writes_seen != ckpt_writes_taken)
      fail($sformatf(
           "%0d checkpoint writes reached memory, %0d were taken",
           ckpt_writes_seen,
           ckpt_writes_taken
           ));
    if (floor_raises == 0) fail("no deallocate raised the deallocate floor");
    $display("journal_tb: %0d pages, %0d barriers, %0d forced, %0d names", pages_checked,
             barriers_done, forces_done, names_done);
    $display("journal_tb: %0d error responses, %0d of them to rewrites", log_errors_expected,
             rewrites_failed);
    if (errors == 0) $display("journal_tb: PASS");
    else $fatal(1, "journal_tb: FAIL with %0d errors", errors);
    $finish;
  end

endmodule
