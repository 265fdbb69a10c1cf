module mft_hazard_table
  import mft_pkg::*;
#(
    parameter  int UNITS       = HZ_UNITS,
    parameter  int BUCKETS     = 2048,
    parameter  int CAM_ENTRIES = 16,
    parameter  int QUEUE_DEPTH = 4,
    parameter  int NEW_DEPTH   = 4,
    localparam int IDX_W       = $clog2(UNITS),
    localparam int BKT_W       = (BUCKETS > 1) ? $clog2(BUCKETS) : 1,
    localparam int CAM_W       = (CAM_ENTRIES > 1) ? $clog2(CAM_ENTRIES) : 1,
    localparam int WAY_LOC_W   = 1 + BKT_W + 2,
    localparam int LOC_W       = 1 + ((WAY_LOC_W > CAM_W) ? WAY_LOC_W : CAM_W),
    localparam int STATIC_W    = 1 + 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W,
    localparam int INIT_W      = $clog2(((UNITS + 1 > BUCKETS) ? UNITS + 1 : BUCKETS) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_init_valid,
    input logic [INIT_W-1:0] i_init_index,

    input  logic       i_unit_valid,
    output logic       o_unit_ready,
    input  host_unit_t i_unit,

    // units leaving the chains
    input  logic             i_release_valid,
    output logic             o_release_ready,
    input  logic             i_release_check,
    input  logic             i_release_write,
    input  logic [IDX_W-1:0] i_release_idx,
    input  logic             i_release_gen,
    input  logic [LOC_W-1:0] i_release_loc,
    output logic [      2:0] o_release_count,

    // accepted units towards the chains
    output logic                o_new_valid,
    input  logic                i_new_ready,
    output logic [   IDX_W-1:0] o_new_idx,
    output logic [   IDX_W-1:0] o_new_prev,
    output logic                o_new_linked,
    output logic [STATIC_W-1:0] o_new_static,

    input  logic                i_static_rd_en,
    input  logic [   IDX_W-1:0] i_static_rd_addr,
    output logic [STATIC_W-1:0] o_static_rd_data,

    output logic o_blocked
);

  localparam int WAYS = 4;
  localparam int NEW_W = STATIC_W + 2 * IDX_W + 1;
  localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1);
  localparam int FREE_COUNT_W = $clog2(UNITS + 1);
  localparam int RELEASE_DEPTH = 4;
  localparam int RELEASE_W = 3 + IDX_W + LOC_W;

  typedef struct packed {
    logic             valid;
    logic [IDX_W:0]   writes;
    lba_t             lba;
    logic [IDX_W-1:0] tail;
  } entry_t;

  typedef entry_t [WAYS-1:0] bucket_t;

  typedef enum logic [1:0] {
    EV_NONE    = 2'd0,
    EV_ARRIVE  = 2'd1,
    EV_RELEASE = 2'd2
  } table_ev_e;

  typedef struct packed {
    table_ev_e        kind;
    host_unit_t       unit;
    logic [IDX_W-1:0] idx;
    logic             gen;
    logic [LOC_W-1:0] loc;
    logic             check;
    logic             write_done;
    logic [BKT_W-1:0] bucket0;
    logic [BKT_W-1:0] bucket1;
  } table_ev_t;

  // location encoding
  function automatic logic [LOC_W-1:0] loc_way(input logic bank, input logic [BKT_W-1:0] bucket,
                                               input logic [1:0] way);
    logic [LOC_W-1:0] loc;
    loc = '0;
    loc[WAY_LOC_W-1:0] = {bank, bucket, way};
    return loc;
  endfunction

  function automatic logic [LOC_W-1:0] loc_cam(input logic [CAM_W-1:0] index);
    logic [LOC_W-1:0] loc;
    loc = '0;
    loc[LOC_W-1] = 1'b1;
    loc[CAM_W-1:0] = index;
    return loc;
  endfunction

  logic                                     ev_arrive_ok;
  logic                                     ev_release_ok;
  table_ev_t                                ev_a;
  table_ev_t                                ev_t1_r;
  table_ev_t                                ev_t2_r;
  bucket_t    [             1:0]            bank_t2;
  logic       [             1:0]            bank_wr_en;
  logic       [             1:0][BKT_W-1:0] bank_wr_addr;
  bucket_t    [             1:0]            bank_wr_data;
  logic       [             1:0][BKT_W-1:0] bank_rd_addr;
  logic       [             1:0][BKT_W-1:0] bank_t1_addr;
  logic       [             1:0][BKT_W-1:0] bank_t2_addr;
  logic       [             1:0][BKT_W-1:0] hash_bucket;

  logic                                     cam_wr_en;
  logic       [       CAM_W-1:0]            cam_wr_index;
  entry_t                                   cam_wr_data;

  // unit queue with replay
  logic                                     q_pending;
  host_unit_t                               q_issue_unit;
  logic                                     q_commit;
  logic                                     q_empty;
  logic                                     blocked_r;
  logic                                     blocked_nxt;

  // free list
  logic                                     free_push;
  logic       [       IDX_W-1:0]            free_push_idx;
  logic                                     free_push_gen;
  logic                                     free_pop;
  logic                                     free_valid;
  logic       [       IDX_W-1:0]            free_head;
  logic                                     free_gen;
  logic       [FREE_COUNT_W-1:0]            free_count;

  // new unit queue
  logic                                     new_push;
  logic       [       NEW_W-1:0]            new_push_data;
  logic                                     new_fifo_ready;
  logic       [       NEW_W-1:0]            new_fifo_data;
  logic       [ NEW_COUNT_W-1:0]            new_count;

  // release queue
  logic                                     rel_valid;
  logic                                     rel_pop;
  logic       [   RELEASE_W-1:0]            rel_data;
  logic                                     rel_check;
  logic                                     rel_write;
  logic       [       IDX_W-1:0]            rel_idx;
  logic                                     rel_gen;
  logic       [       LOC_W-1:0]            rel_loc;

  logic                                     static_wr_en;
  logic       [    STATIC_W-1:0]            static_wr_data;

  logic                                     arrive_fail;
  logic                                     bank_hold;
  logic                                     static_hold;
  logic                                     ram_hold;
  logic                                     arrive_fail_full;
  logic       [             1:0]            arrivals_in_flight;

  // replay queue
  mft_hazard_table_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_init_valid(i_init_valid),
      .i_unit_valid(i_unit_valid),
      .o_unit_ready(o_unit_ready),
      .i_unit      (i_unit),
      .o_pending   (q_pending),
      .o_issue_unit(q_issue_unit),
      .i_issue     (ev_arrive_ok),
      .i_commit    (q_commit),
      .i_fail      (arrive_fail),
      .o_empty     (q_empty)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blocked_r <= 1'b0;
    end else begin
      blocked_r <= blocked_nxt;
    end
  end

  assign o_blocked = blocked_r;

  // admission
  always_comb begin
    arrivals_in_flight = 2'(ev_t1_r.kind == EV_ARRIVE) + 2'(ev_t2_r.kind == EV_ARRIVE);
  end

  // no event reads the banks while a write buffer is nearly full, so that the buffers drain
  assign ram_hold = bank_hold || static_hold;
  assign ev_release_ok = rel_valid && !i_init_valid && !ram_hold;
  assign ev_arrive_ok = !rel_valid && !i_init_valid && !ram_hold && !blocked_r &&
      q_pending &&
      (32'(new_count) + 32'(arrivals_in_flight) < NEW_DEPTH) &&
      (32'(free_count) > 32'(arrivals_in_flight));
  assign rel_pop = ev_release_ok;

  always_comb begin
    ev_a = '0;
    ev_a.kind = EV_NONE;
    if (ev_release_ok) begin
      ev_a.kind = EV_RELEASE;
      ev_a.check = rel_check;
      ev_a.write_done = rel_write;
      ev_a.idx = rel_idx;
      ev_a.gen = rel_gen;
      ev_a.loc = rel_loc;
      ev_a.bucket0 = rel_loc[2+:BKT_W];
      ev_a.bucket1 = rel_loc[2+:BKT_W];
    end else if (ev_arrive_ok) begin
      ev_a.kind = EV_ARRIVE;
      ev_a.unit = q_issue_unit;
      ev_a.bucket0 = hash_bucket[0];
      ev_a.bucket1 = hash_bucket[1];
    end
  end

  assign bank_rd_addr[0] = ev_a.bucket0;
  assign bank_rd_addr[1] = ev_a.bucket1;
  assign bank_t1_addr[0] = ev_t1_r.bucket0;
  assign bank_t1_addr[1] = ev_t1_r.bucket1;
  assign bank_t2_addr[0] = ev_t2_r.bucket0;
  assign bank_t2_addr[1] = ev_t2_r.bucket1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_t1_r.kind <= EV_NONE;
      ev_t2_r.kind <= EV_NONE;
    end else begin
      ev_t1_r.kind <= ev_a.kind;
      ev_t2_r.kind <= ev_t1_r.kind;
      // a failed arrival sends every later arrival back to the queue
      if (arrive_fail && ev_a.kind == EV_ARRIVE) begin
        ev_t1_r.kind <= EV_NONE;
      end
      if (arrive_fail && ev_t1_r.kind == EV_ARRIVE) begin
        ev_t2_r.kind <= EV_NONE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ev_t1_r.unit       <= ev_a.unit;
    ev_t1_r.idx        <= ev_a.idx;
    ev_t1_r.gen        <= ev_a.gen;
    ev_t1_r.loc        <= ev_a.loc;
    ev_t1_r.check      <= ev_a.check;
    ev_t1_r.write_done <= ev_a.write_done;
    ev_t1_r.bucket0    <= ev_a.bucket0;
    ev_t1_r.bucket1    <= ev_a.bucket1;
    ev_t2_r.unit       <= ev_t1_r.unit;
    ev_t2_r.idx        <= ev_t1_r.idx;
    ev_t2_r.gen        <= ev_t1_r.gen;
    ev_t2_r.loc        <= ev_t1_r.loc;
    ev_t2_r.check      <= ev_t1_r.check;
    ev_t2_r.write_done <= ev_t1_r.write_done;
    ev_t2_r.bucket0    <= ev_t1_r.bucket0;
    ev_t2_r.bucket1    <= ev_t1_r.bucket1;
  end

  // decision
  logic   [       WAYS-1:0] hit0;
  logic   [       WAYS-1:0] hit1;
  logic   [CAM_ENTRIES-1:0] hit_cam;
  logic                     free_cam_any;
  entry_t                   cam_hit_entry;
  entry_t                   cam_rem_entry;
  logic   [            2:0] used0;
  logic   [            2:0] used1;
  logic                     any_hit;
  logic   [            1:0] hit_way;
  logic                     hit_bank;
  logic   [      CAM_W-1:0] hit_cam_index;
  logic   [            1:0] free_way0;
  logic   [            1:0] free_way1;
  logic   [      CAM_W-1:0] free_cam_index;
  logic                     insert_bank0;
  logic                     insert_bank1;
  logic                     insert_cam;
  entry_t                   old_entry;
  entry_t                   new_entry;
  logic                     is_write;
  logic                     rem_match;
  entry_t                   rem_entry;
  entry_t                   rem_new;
  logic                     rem_bank;
  logic   [            1:0] rem_way;
  logic   [      CAM_W-1:0] rem_cam_index;
  logic   [      LOC_W-1:0] arrive_loc;
  logic                     hot;

  // bucket banks, with the writes their reads missed folded in
  mft_hazard_table_bank #(
      .BUCKETS    (BUCKETS),
      .lba_entry_t(entry_t)
  ) u_bank (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_hash_lba (q_issue_unit.lba),
      .o_hash     (hash_bucket),
      .i_rd_en    (ev_a.kind != EV_NONE),
      .i_rd_bucket(bank_rd_addr),
      .i_t1_bucket(bank_t1_addr),
      .i_t2_bucket(bank_t2_addr),
      .i_lba      (ev_t2_r.unit.lba),
      .i_wr_en    (bank_wr_en),
      .i_wr_bucket(bank_wr_addr),
      .i_wr_data  (bank_wr_data),
      .o_bucket   (bank_t2),
      .o_hit0     (hit0),
      .o_hit1     (hit1),
      .o_used0    (used0),
      .o_used1    (used1),
      .o_hit_way  (hit_way),
      .o_hit_bank (hit_bank),
      .o_free_way0(free_way0),
      .o_free_way1(free_way1),
      .o_hold     (bank_hold)
  );

  // overflow entries
  mft_hazard_table_cam #(
      .CAM_ENTRIES(CAM_ENTRIES),
      .lba_entry_t(entry_t)
  ) u_cam (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_lba       (ev_t2_r.unit.lba),
      .o_hit       (hit_cam),
      .o_hit_index (hit_cam_index),
      .o_hit_entry (cam_hit_entry),
      .o_free_any  (free_cam_any),
      .o_free_index(free_cam_index),
      .i_rd_index  (rem_cam_index),
      .o_rd_entry  (cam_rem_entry),
      .i_wr_en     (cam_wr_en),
      .i_wr_index  (cam_wr_index),
      .i_wr_data   (cam_wr_data)
  );

  // insert into the emptier bank, then the overflow entries
  assign any_hit = (hit0 != '0) || (hit1 != '0) || (hit_cam != '0);
  assign insert_bank0 = !any_hit && used0 != 3'd4 && (used1 == 3'd4 || used0 <= used1);
  assign insert_bank1 = !any_hit && !insert_bank0 && used1 != 3'd4;
  assign insert_cam = !any_hit && used0 == 3'd4 && used1 == 3'd4 && free_cam_any;
  assign is_write = ev_t2_r.unit.op == UOP_WRITE;

  assign arrive_fail_full = ev_t2_r.kind == EV_ARRIVE && !any_hit && !insert_bank0 &&
      !insert_bank1 && !insert_cam;
  assign arrive_fail = ev_t2_r.kind == EV_ARRIVE && (arrive_fail_full || !free_valid);

  always_comb begin
    if (hit_cam != '0) begin
      old_entry  = cam_hit_entry;
      arrive_loc = loc_cam(hit_cam_index);
    end else if (hit0 != '0 || hit1 != '0) begin
      old_entry  = bank_t2[hit_bank][hit_way];
      arrive_loc = loc_way(hit_bank, hit_bank ? ev_t2_r.bucket1 : ev_t2_r.bucket0, hit_way);
    end else begin
      old_entry = '0;
      arrive_loc = insert_cam ? loc_cam(free_cam_index) : insert_bank0 ?
          loc_way(1'b0, ev_t2_r.bucket0, free_way0) : loc_way(1'b1, ev_t2_r.bucket1, free_way1);
    end
    new_entry.valid = 1'b1;
    new_entry.writes = old_entry.writes + (IDX_W + 1)'(is_write);
    new_entry.lba = ev_t2_r.unit.lba;
    new_entry.tail = free_head;
    hot = any_hit && old_entry.writes != '0 && is_write;
  end

  // removal check
  always_comb begin
    rem_bank = ev_t2_r.loc[WAY_LOC_W-1];
    rem_way = ev_t2_r.loc[1:0];
    rem_cam_index = ev_t2_r.loc[CAM_W-1:0];
    if (ev_t2_r.loc[LOC_W-1]) begin
      rem_entry = cam_rem_entry;
    end else begin
      rem_entry = bank_t2[rem_bank][rem_way];
    end
    rem_match = ev_t2_r.check && rem_entry.valid && rem_entry.tail == ev_t2_r.idx;
    rem_new = rem_entry;
    rem_new.writes = rem_entry.writes - (IDX_W + 1)'(ev_t2_r.write_done);
    if (rem_match) begin
      rem_new = '0;
    end
  end

  logic unused_entry_bits;

  assign unused_entry_bits = ^{old_entry.valid, old_entry.lba};

  // writes
  always_comb begin
    bank_wr_en = '0;
    bank_wr_addr[0] = ev_t2_r.bucket0;
    bank_wr_addr[1] = ev_t2_r.bucket1;
    bank_wr_data = bank_t2;
    cam_wr_en = 1'b0;
    cam_wr_index = '0;
    cam_wr_data = new_entry;
    q_commit = 1'b0;
    free_pop = 1'b0;
    new_push = 1'b0;
    static_wr_en = 1'b0;
    free_push = 1'b0;
    free_push_idx = ev_t2_r.idx;
    free_push_gen = !ev_t2_r.gen;
    blocked_nxt = blocked_r;

    if (i_init_valid) begin
      bank_wr_en = {2{32'(i_init_index) < BUCKETS}};
      bank_wr_addr[0] = BKT_W'(i_init_index);
      bank_wr_addr[1] = BKT_W'(i_init_index);
      bank_wr_data = '0;
      // the free list takes no push in the first cycle after reset, so it fills one behind
      free_push = i_init_index != '0 && 32'(i_init_index) <= UNITS;
      free_push_idx = IDX_W'(i_init_index - 1'b1);
      free_push_gen = 1'b1;
      blocked_nxt = 1'b0;
    end else if (ev_t2_r.kind == EV_ARRIVE && !arrive_fail) begin
      q_commit = 1'b1;
      free_pop = 1'b1;
      new_push = 1'b1;
      static_wr_en = 1'b1;
      if (arrive_loc[LOC_W-1]) begin
        cam_wr_en = 1'b1;
        cam_wr_index = arrive_loc[CAM_W-1:0];
      end else begin
        bank_wr_en[arrive_loc[WAY_LOC_W-1]] = 1'b1;
        bank_wr_data[arrive_loc[WAY_LOC_W-1]][arrive_loc[1:0]] = new_entry;
      end
    end else if (ev_t2_r.kind == EV_ARRIVE && arrive_fail_full) begin
      blocked_nxt = 1'b1;
    end else if (ev_t2_r.kind == EV_RELEASE) begin
      // a unit that is not the tail is freed by the link that follows it
      free_push = !ev_t2_r.check || rem_match;
      if (rem_match) begin
        blocked_nxt = 1'b0;
      end
      if (rem_match || ev_t2_r.write_done) begin
        cam_wr_data = rem_new;
        if (ev_t2_r.loc[LOC_W-1]) begin
          cam_wr_en = 1'b1;
          cam_wr_index = rem_cam_index;
        end else begin
          bank_wr_en[rem_bank] = 1'b1;
          bank_wr_data[rem_bank][rem_way] = rem_new;
        end
      end
    end
  end

  // free list and static unit records
  assign static_wr_data = {
    free_gen,
    ev_t2_r.unit.op,
    ev_t2_r.unit.fua,
    hot,
    ev_t2_r.unit.lba,
    ev_t2_r.unit.handle,
    ev_t2_r.unit.tag,
    ev_t2_r.unit.offset,
    arrive_loc
  };

  mft_hazard_table_rec #(
      .UNITS   (UNITS),
      .STATIC_W(STATIC_W)
  ) u_rec (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_free_push     (free_push),
      .i_free_push_idx (free_push_idx),
      .i_free_push_gen (free_push_gen),
      .i_free_pop      (free_pop),
      .o_free_valid    (free_valid),
      .o_free_head     (free_head),
      .o_free_gen      (free_gen),
      .o_free_count    (free_count),
      .i_static_wr_en  (static_wr_en),
      .i_static_wr_data(static_wr_data),
      .i_static_rd_en  (i_static_rd_en),
      .i_static_rd_addr(i_static_rd_addr),
      .o_static_rd_data(o_static_rd_data),
      .o_static_hold   (static_hold)
  );

  logic unused_new_empty;
  logic unused_new_full;
  logic unused_release_empty;
  logic unused_release_full;

  // accepted units carry their static record, so the chain engine needs no read of it at arrival
  assign new_push_data = {static_wr_data, free_head, old_entry.tail, any_hit};

  mft_fifo #(
      .WIDTH(NEW_W),
      .DEPTH(NEW_DEPTH)
  ) u_new (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(new_push),
      .o_ready(new_fifo_ready),
      .i_data (new_push_data),
      .o_valid(o_new_valid),
      .i_ready(i_new_ready),
      .o_data (new_fifo_data),
      .o_count(new_count),
      .o_empty(unused_new_empty),
      .o_full (unused_new_full)
  );

  assign {o_new_static, o_new_idx, o_new_prev, o_new_linked} = new_fifo_data;

  // releases from the chains
  mft_fifo #(
      .WIDTH(RELEASE_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_release_valid),
      .o_ready(o_release_ready),
      .i_data ({i_release_check, i_release_write, i_release_idx, i_release_gen, i_release_loc}),
      .o_valid(rel_valid),
      .i_ready(rel_pop),
      .o_data (rel_data),
      .o_count(o_release_count),
      .o_empty(unused_release_empty),
      .o_full (unused_release_full)
  );

  assign {rel_check, rel_write, rel_idx, rel_gen, rel_loc} = rel_data;

  // checks
  initial begin
    assert (UNITS >= 2 && 2 ** IDX_W == UNITS)
    else $error("mft_hazard_table: UNITS must be a power of two");
    assert (BUCKETS >= 1 && (BUCKETS & (BUCKETS - 1)) == 0 && CAM_ENTRIES >= 1)
    else $error("mft_hazard_table: bad sizes");
  end

`ifndef FORMAL
  a_new_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_push |-> new_fifo_ready);
  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> o_release_ready);
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_t2_r.kind == EV_ARRIVE |-> $onehot0(
      {hit0, hit1, hit_cam}
  ));
  a_fail_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_t2_r.kind == EV_ARRIVE |-> !q_empty);
  a_no_arrival_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_valid |-> ev_t2_r.kind == EV_NONE && ev_t1_r.kind == EV_NONE);
  a_release_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_t2_r.kind == EV_RELEASE && ev_t2_r.write_done |-> rem_entry.valid && rem_entry.writes != '0);
  a_blocked_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blocked_r |-> !ev_arrive_ok);
`endif

endmodule
