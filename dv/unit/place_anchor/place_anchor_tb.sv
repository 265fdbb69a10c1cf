// Anchor groups and journal slots share placement's metadata stream. The testbench stands in for
// the block manager, the journal's naming answers and the die scheduler, holds the naming of each
// new metadata superblock for a while, and checks every program job and slot operation.
module place_anchor_tb;
  import mft_pkg::*;
  import mft_place_pkg::*;

  localparam int CYCLE_LIMIT = 300000;
  localparam int GROUPS = 16;
  localparam int ANCHORS = 300;
  localparam int JOURNAL_SLOTS = 400;
  localparam int HANDLE_BASE = 32'h1000;

  logic clk;
  logic rst_n;
  mft_cfg_t cfg;

  logic slot_in_valid;
  logic slot_in_ready;
  stream_slot_t slot_in;
  logic sdone_valid;
  stream_done_t sdone;
  logic [NUM_STREAMS-1:0] seal_req;
  logic alloc_req_valid;
  logic alloc_req_ready;
  stream_e alloc_req;
  logic alloc_replace;
  logic alloc_rsp_valid;
  logic alloc_rsp_ready;
  sb_t alloc_rsp;
  logic event_valid;
  logic event_close;
  sb_t event_sb;
  stream_e event_stream;
  seq_t event_stamp;
  logic blk_req_valid;
  sb_t blk_req_sb;
  die_id_t blk_req_die;
  logic blk_rsp_valid;
  die_blocks_t blk_rsp;
  logic name_req_valid;
  sb_t name_req;
  logic named_valid;
  sb_t named;
  logic job_valid;
  logic job_ready;
  sched_job_t job;
  logic done_valid;
  logic done_ready;
  bit done_taken;
  sched_done_t done;
  logic grp_req_valid;
  logic grp_req_ready;
  group_t grp_req;
  logic op_valid;
  logic op_ready;
  slot_op_t op;
  logic wr_valid;
  mem_wr_req_t wr_req;
  logic wr_rsp_valid;
  mem_wr_rsp_t wr_rsp;
  seq_t seq_head;

  mft_place #(
      .GROUPS(GROUPS)
  ) u_place (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_cfg                 (cfg),
      .i_punit_valid         (1'b0),
      .o_punit_ready         (),
      .i_punit               ('0),
      .i_host_hold           (1'b0),
      .i_seq_wait            (1'b0),
      .o_host_placed         (),
      .i_reloc_slot_valid    (1'b0),
      .o_reloc_slot_ready    (),
      .i_reloc_slot          ('0),
      .i_meta_slot_valid     (slot_in_valid),
      .o_meta_slot_ready     (slot_in_ready),
      .i_meta_slot           (slot_in),
      .o_stream_done_valid   (sdone_valid),
      .i_stream_done_ready   (1'b1),
      .o_stream_done         (sdone),
      .i_seal_req            (seal_req),
      .i_reloc_starved       (1'b0),
      .i_flush_valid         (1'b0),
      .o_flush_ready         (),
      .i_flush               ('0),
      .o_flush_done_valid    (),
      .i_flush_done_ready    (1'b1),
      .o_flush_done          (),
      .o_jforce_valid        (),
      .i_jforce_ready        (1'b1),
      .o_jforce_seq          (),
      .o_ack_valid           (),
      .i_ack_ready           (1'b1),
      .o_ack                 (),
      .o_seq_report_valid    (),
      .i_seq_report_ready    (1'b1),
      .o_seq_report          (),
      .o_prog_report_valid   (),
      .i_prog_report_ready   (1'b1),
      .o_prog_report         (),
      .i_holder_release_valid(1'b0),
      .o_holder_release_ready(),
      .i_holder_release      ('0),
      .o_drop_query_valid    (),
      .i_drop_query_ready    (1'b1),
      .o_drop_query_idx      (),
      .i_drop_rsp_valid      (1'b0),
      .i_drop_rsp_drop       (1'b0),
      .i_drop_free_valid     (1'b0),
      .o_drop_free_ready     (),
      .i_drop_free_handle    ('0),
      .o_hfree_valid         (),
      .i_hfree_ready         (1'b1),
      .o_hfree_handle        (),
      .o_xreq_valid          (),
      .i_xreq_ready          (1'b1),
      .o_xreq                (),
      .i_xrsp_valid          (1'b0),
      .i_xrsp                ('0),
      .o_sb_alloc_req_valid  (alloc_req_valid),
      .i_sb_alloc_req_ready  (alloc_req_ready),
      .o_sb_alloc_req        (alloc_req),
      .o_sb_alloc_replace    (alloc_replace),
      .i_sb_alloc_rsp_valid  (alloc_rsp_valid),
      .o_sb_alloc_rsp_ready  (alloc_rsp_ready),
      .i_sb_alloc_rsp        (alloc_rsp),
      .o_sb_event_valid      (event_valid),
      .i_sb_event_ready      (1'b1),
      .o_sb_event_close      (event_close),
      .o_sb_event_sb         (event_sb),
      .o_sb_event_stream     (event_stream),
      .o_sb_event_stamp      (event_stamp),
      .o_blk_req_valid       (blk_req_valid),
      .i_blk_req_ready       (1'b1),
      .o_blk_req_sb          (blk_req_sb),
      .o_blk_req_die         (blk_req_die),
      .i_blk_rsp_valid       (blk_rsp_valid),
      .i_blk_rsp             (blk_rsp),
      .o_sbinfo_req_valid    (),
      .i_sbinfo_req_ready    (1'b1),
      .o_sbinfo_req          (),
      .i_sbinfo_rsp_valid    (1'b0),
      .i_sbinfo_rsp          ('0),
      .i_free_count          (11'd100),
      .o_sb_name_req_valid   (name_req_valid),
      .i_sb_name_req_ready   (1'b1),
      .o_sb_name_req         (name_req),
      .i_sb_named_valid      (named_valid),
      .o_sb_named_ready      (),
      .i_sb_named            (named),
      .i_sb_named_meta       (1'b1),
      .o_prog_job_valid      (job_valid),
      .i_prog_job_ready      (job_ready),
      .o_prog_job            (job),
      .i_prog_done_valid     (done_valid),
      .o_prog_done_ready     (done_ready),
      .i_prog_done           (done),
      .i_grp_req_valid       (grp_req_valid),
      .o_grp_req_ready       (grp_req_ready),
      .i_grp_req             (grp_req),
      .o_slot_valid          (op_valid),
      .i_slot_ready          (op_ready),
      .o_slot                (op),
      .o_mem_wr_req_valid    (wr_valid),
      .i_mem_wr_req_ready    (1'b1),
      .o_mem_wr_req          (wr_req),
      .i_mem_wr_rsp_valid    (wr_rsp_valid),
      .i_mem_wr_rsp          (wr_rsp),
      .i_seq_set_valid       (1'b0),
      .i_seq_set             ('0),
      .o_seq_head            (seq_head),
      .o_slow                (),
      .o_log_valid           (),
      .i_log_ready           (1'b1),
      .o_log                 (),
      .o_ev_host_slot        (),
      .o_ev_reloc_slot       (),
      .o_ev_pad_slot         (),
      .o_ev_meta_slot        (),
      .o_prog_fail_valid      (),
      .i_prog_fail_ready      (1'b1),
      .o_prog_fail            ()
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int errors;
  longint cycle;

  task automatic fail(input string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic logic [31:0] crc32c(input logic [95:0] data);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 96; i++) crc = (crc >> 1) ^ ({32{crc[0] ^ data[i]}} & 32'h82F6_3B78);
    return ~crc;
  endfunction

  // offered slots, anchors at PPAs of their own and journal slots of the metadata stream
  stream_slot_t offer_q[$];
  bit slot_taken;
  int anchors_sent;
  int journal_sent;
  int anchors_done;
  int journal_done;
  stream_slot_t anchor_out[longint];

  // superblocks of the metadata stream and their names
  int next_sb;
  bit named_sb[int];
  sb_t name_hold_q[$];
  longint name_due_q[$];
  sb_t alloc_q[$];
  longint blk_due_q[$];
  sb_t blk_sb_q[$];

  // scheduler
  sched_job_t job_q[$];
  sched_job_t streaming;
  bit busy_stream;
  slot_op_t ops[$];
  sched_done_t done_q[$];
  longint done_due_q[$];
  longint wr_due_q[$];
  logic [MEM_TAG_W-1:0] wr_tag_q[$];

  function automatic ppa_t anchor_ppa(input int n);
    ppa_t p;
    p = '0;
    p.plane = 2'(n % 2);
    p.block = 10'(n % 2 == 0 ? 1000 : 0);
    p.page = 11'(3 * ((n / 2) % 8));
    return p;
  endfunction

  task automatic check_group(input sched_job_t j, input slot_op_t o[$]);
    if (j.cls == CLS_META && o.size() == 12 && o[0].oob.kind == KIND_ANCHOR) begin
      ppa_t p;
      p = ppa_t'(o[0].oob.lba == 0 ? 32'h0 : anchor_out[longint'(o[0].oob.lba)].aux);
      if (!anchor_out.exists(longint'(o[0].oob.lba))) begin
        fail("anchor group for a slot never offered");
        return;
      end
      if (j.ppa != p) fail("anchor job PPA");
      for (int k = 0; k < 12; k++) begin
        ppa_t want;
        want = p;
        want.page = p.page + 11'(k / 4);
        want.slot = 2'(k % 4);
        if (o[k].ppa != want)
          fail($sformatf("anchor op %0d at %h, expected %h", k, o[k].ppa, want));
        if ((k == 0) == o[k].pad) fail("anchor op pad flag");
        if (o[k].last != (k == 11)) fail("anchor op last flag");
        if (o[k].oob.stream != STREAM_META) fail("anchor op stream");
        if (o[k].oob.crc != crc32c(o[k].oob[95:0])) fail("anchor op CRC");
      end
      if (o[0].handle != anchor_out[longint'(o[0].oob.lba)].handle) fail("anchor handle");
    end else if (j.cls == CLS_META) begin
      if (!named_sb[int'(j.ppa.block)])
        fail("metadata group programmed before its superblock was named");
      foreach (o[k]) begin
        if (!o[k].pad && o[k].oob.kind != KIND_JOURNAL && o[k].oob.kind != KIND_SUMMARY) begin
          fail("metadata slot kind");
        end
      end
    end else begin
      fail("program job of another class");
    end
  endtask

  always @(negedge clk) begin
    int pick;
    if (!rst_n) begin
      slot_in_valid <= 1'b0;
      seal_req <= '0;
      alloc_req_ready <= 1'b0;
      alloc_rsp_valid <= 1'b0;
      blk_rsp_valid <= 1'b0;
      named_valid <= 1'b0;
      job_ready <= 1'b0;
      done_valid <= 1'b0;
      grp_req_valid <= 1'b0;
      op_ready <= 1'b0;
      wr_rsp_valid <= 1'b0;
    end else begin
      // offer slots, holding each until taken
      if (!slot_in_valid || slot_taken) begin
        slot_taken = 1'b0;
        slot_in_valid <= 1'b0;
        if (offer_q.size() > 0 && chance(60)) begin
          slot_in_valid <= 1'b1;
          slot_in <= offer_q.pop_front();
        end
      end
      seal_req <= chance(2) ? 4'b1000 : 4'b0000;

      alloc_req_ready <= 1'b1;
      alloc_rsp_valid <= 1'b0;
      if (alloc_q.size() > 0) begin
        alloc_rsp_valid <= 1'b1;
        alloc_rsp <= alloc_q.pop_front();
      end

      blk_rsp_valid <= 1'b0;
      if (blk_due_q.size() > 0 && blk_due_q[0] <= cycle) begin
        blk_rsp_valid <= 1'b1;
        blk_rsp <= '{plane_mask: 4'hF, block: {4{10'(blk_sb_q.pop_front())}}};
        void'(blk_due_q.pop_front());
      end

      // names come late, so metadata groups of a new superblock wait
      named_valid <= 1'b0;
      if (name_hold_q.size() > 0 && name_due_q[0] <= cycle) begin
        named_valid <= 1'b1;
        named <= name_hold_q[0];
        named_sb[int'(name_hold_q[0])] = 1'b1;
        void'(name_hold_q.pop_front());
        void'(name_due_q.pop_front());
      end

      job_ready <= chance(70);
      grp_req_valid <= 1'b0;
      if (!busy_stream && job_q.size() > 0 && !grp_req_valid) begin
        grp_req_valid <= 1'b1;
        grp_req <= job_q[0].group;
      end
      op_ready <= chance(80);

      if (!done_valid || done_taken) begin
        done_taken = 1'b0;
        done_valid <= 1'b0;
        if (done_q.size() > 0 && done_due_q[0] <= cycle) begin
          done_valid <= 1'b1;
          done <= done_q.pop_front();
          void'(done_due_q.pop_front());
        end
      end

      wr_rsp_valid <= 1'b0;
      if (wr_due_q.size() > 0 && wr_due_q[0] <= cycle) begin
        wr_rsp_valid <= 1'b1;
        wr_rsp <= '{resp: AXI_RESP_OKAY, tag: wr_tag_q.pop_front()};
        void'(wr_due_q.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (slot_in_valid && slot_in_ready) slot_taken = 1'b1;
      if (done_valid && done_ready) done_taken = 1'b1;
      if (alloc_req_valid && alloc_req_ready) begin
        if (alloc_req != STREAM_META || alloc_replace) fail("allocation for another stream");
        alloc_q.push_back(sb_t'(next_sb));
        // a metadata superblock is named unasked, as the journal does once its anchor is written
        name_hold_q.push_back(sb_t'(next_sb));
        name_due_q.push_back(cycle + 200 + $urandom % 400);
        next_sb++;
      end
      if (blk_req_valid) begin
        blk_due_q.push_back(cycle + 3);
        blk_sb_q.push_back(blk_req_sb);
      end
      if (name_req_valid) fail("naming asked for a metadata superblock");
      if (wr_valid) begin
        wr_due_q.push_back(cycle + 5);
        wr_tag_q.push_back(wr_req.tag);
      end
      if (job_valid && job_ready) job_q.push_back(job);
      if (grp_req_valid && grp_req_ready) begin
        streaming   = job_q.pop_front();
        busy_stream = 1'b1;
        ops.delete();
      end
      if (op_valid && op_ready) begin
        ops.push_back(op);
        if (op.last) begin
          check_group(streaming, ops);
          done_q.push_back('{status: CST_CLEAN, bucket: '0, plane_mask: '0, oob: '0,
                           ppa: streaming.ppa, ctx: streaming.ctx});
          done_due_q.push_back(cycle + 5 + $urandom % 50);
          busy_stream = 1'b0;
        end
      end
      if (sdone_valid) begin
        if (sdone.stream != STREAM_META) fail("completion of another stream");
        if (sdone.kind == KIND_ANCHOR) begin
          if (!anchor_out.exists(longint'(sdone.lba))) fail("anchor completion never offered");
          else if (sdone.ppa != ppa_t'(anchor_out[longint'(sdone.lba)].aux)) fail("anchor PPA");
          anchor_out.delete(longint'(sdone.lba));
          anchors_done++;
        end else begin
          journal_done++;
        end
      end
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    cfg = '0;
    cfg.channels = 5'd2;
    cfg.dies = 4'd2;
    cfg.pages = 11'd12;
    cfg.superblocks = 11'd64;
    cfg.pad_idle = 32'd1000;
    next_sb = 5;
    busy_stream = 1'b0;
    anchors_done = 0;
    journal_done = 0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int n = 1; n <= ANCHORS + JOURNAL_SLOTS; n++) begin
      stream_slot_t s;
      if (($urandom % (ANCHORS + JOURNAL_SLOTS)) < ANCHORS && anchors_sent < ANCHORS ||
          journal_sent >= JOURNAL_SLOTS) begin
        anchors_sent++;
        s = '{
            stream: STREAM_META,
            kind: KIND_ANCHOR,
            lba: 32'(anchors_sent),
            handle: HANDLE_BASE + anchors_sent,
            aux: AUX_W'(anchor_ppa(anchors_sent))
        };
        anchor_out[longint'(anchors_sent)] = s;
      end else begin
        journal_sent++;
        s = '{
            stream: STREAM_META,
            kind: KIND_JOURNAL,
            lba: 32'hFFFF_FFFF,
            handle: HANDLE_BASE + 4096 + journal_sent,
            aux: AUX_W'(journal_sent)
        };
      end
      offer_q.push_back(s);
    end

    while ((anchors_done < ANCHORS || journal_done < JOURNAL_SLOTS) && cycle < CYCLE_LIMIT) begin
      @(posedge clk);
    end
    if (cycle >= CYCLE_LIMIT)
      fail($sformatf(
           "anchors %0d of %0d and journal slots %0d of %0d done",
           anchors_done,
           ANCHORS,
           journal_done,
           JOURNAL_SLOTS
           ));
    $display("anchors %0d, journal slots %0d, superblocks %0d", anchors_done, journal_done,
             next_sb - 5);
    if (errors != 0) $fatal(1, "place_anchor: %0d errors", errors);
    $display("place_anchor: passed");
    $finish;
  end

endmodule
