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
    localparam int STATIC_W    = 2 + 1 + 1 + LBA_W + HANDLE_W + TAG_W + COUNT_W + LOC_W,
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
    input  logic [LOC_W-1:0] i_release_loc,
    output logic [      2:0] o_release_count,

    // accepted units towards the chains
    output logic             o_new_valid,
    input  logic             i_new_ready,
    output logic [IDX_W-1:0] o_new_idx,
    output logic [IDX_W-1:0] o_new_prev,
    output logic             o_new_linked,

    input  logic                i_static_rd_en,
    input  logic [   IDX_W-1:0] i_static_rd_addr,
    output logic [STATIC_W-1:0] o_static_rd_data,

    output logic o_blocked
);

  localparam int WAYS = 4;
  localparam int WAY_W = 1 + (IDX_W + 1) + LBA_W + IDX_W;
  localparam int BUCKET_W = WAYS * WAY_W;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int NEW_W = 2 * IDX_W + 1;
  localparam int NEW_COUNT_W = $clog2(NEW_DEPTH + 1);
  localparam int FREE_COUNT_W = $clog2(UNITS + 1);
  localparam int RELEASE_DEPTH = 4;
  localparam int RELEASE_W = 2 + IDX_W + LOC_W;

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
    logic [LOC_W-1:0] loc;
    logic             check;
    logic             write_done;
    logic [BKT_W-1:0] bucket0;
    logic [BKT_W-1:0] bucket1;
  } table_ev_t;

  // hashes
  function automatic logic [BKT_W-1:0] hash_first(input lba_t lba);
    logic [BKT_W-1:0] h;
    h = '0;
    for (int i = 0; i < LBA_W; i++) begin
      h[i%BKT_W] = h[i%BKT_W] ^ lba[i];
    end
    return h & BKT_W'(BUCKETS - 1);
  endfunction

  function automatic logic [BKT_W-1:0] hash_second(input lba_t lba);
    lba_t mixed;
    logic [BKT_W-1:0] h;
    mixed = lba ^ {lba[18:0], lba[31:19]} ^ (lba >> 7) ^ {lba[4:0], lba[31:5]};
    h = '0;
    for (int i = 0; i < LBA_W; i++) begin
      h[(LBA_W-1-i)%BKT_W] = h[(LBA_W-1-i)%BKT_W] ^ mixed[i];
    end
    return h & BKT_W'(BUCKETS - 1);
  endfunction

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

  function automatic logic [2:0] ways_used(input bucket_t bucket);
    logic [2:0] n;
    n = '0;
    for (int w = 0; w < WAYS; w++) begin
      n = n + 3'(bucket[w].valid);
    end
    return n;
  endfunction

  logic                          ev_arrive_ok;
  logic                          ev_release_ok;
  table_ev_t                     ev_a;
  table_ev_t                     ev_t1_r;
  table_ev_t                     ev_t2_r;
  bucket_t    [             1:0] bank_rdata;
  bucket_t    [             1:0] bank_t1;
  bucket_t    [             1:0] bank_t2_r;
  bucket_t    [             1:0] bank_t2;
  logic       [             1:0] last_wr_valid_r;
  logic       [       BKT_W-1:0] last_wr_addr_r     [          2];
  bucket_t    [             1:0] last_wr_data_r;
  logic       [             1:0] bank_wr_en;
  logic       [       BKT_W-1:0] bank_wr_addr       [          2];
  bucket_t    [             1:0] bank_wr_data;
  logic       [       BKT_W-1:0] bank_rd_addr       [          2];

  entry_t                        cam_r              [CAM_ENTRIES];
  entry_t                        cam_data_r         [CAM_ENTRIES];
  logic       [ CAM_ENTRIES-1:0] cam_valid_r;
  logic                          cam_wr_en;
  logic       [       CAM_W-1:0] cam_wr_index;
  entry_t                        cam_wr_data;

  // unit queue with replay
  host_unit_t                    queue_r            [QUEUE_DEPTH];
  logic       [        QPTR_W:0] q_wr_ptr_r;
  logic       [        QPTR_W:0] q_head_ptr_r;
  logic       [        QPTR_W:0] q_issue_ptr_r;
  logic       [        QPTR_W:0] q_issue_ptr_nxt;
  logic       [        QPTR_W:0] q_count_nxt;
  logic                          q_ready_r;
  logic                          q_push;
  logic                          q_commit;
  logic                          blocked_r;
  logic                          blocked_nxt;

  // free list
  logic                          free_push;
  logic       [       IDX_W-1:0] free_push_idx;
  logic                          free_pop;
  logic                          free_valid;
  logic       [       IDX_W-1:0] free_head;
  logic       [FREE_COUNT_W-1:0] free_count;

  // new unit queue
  logic                          new_push;
  logic       [       NEW_W-1:0] new_push_data;
  logic                          new_fifo_ready;
  logic       [       NEW_W-1:0] new_fifo_data;
  logic       [ NEW_COUNT_W-1:0] new_count;

  // release queue
  logic                          rel_valid;
  logic                          rel_pop;
  logic       [   RELEASE_W-1:0] rel_data;
  logic                          rel_check;
  logic                          rel_write;
  logic       [       IDX_W-1:0] rel_idx;
  logic       [       LOC_W-1:0] rel_loc;

  logic                          static_wr_en;
  logic       [    STATIC_W-1:0] static_wr_data;

  logic                          arrive_fail;
  logic                          arrive_fail_full;
  logic       [             1:0] arrivals_in_flight;

  // replay queue
  assign q_push = i_unit_valid && q_ready_r;

  always_comb begin
    q_count_nxt = q_wr_ptr_r - q_head_ptr_r + (QPTR_W + 1)'(q_push) - (QPTR_W + 1)'(q_commit);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_wr_ptr_r    <= '0;
      q_head_ptr_r  <= '0;
      q_issue_ptr_r <= '0;
      q_ready_r     <= 1'b0;
      blocked_r     <= 1'b0;
    end else begin
      if (q_push) begin
        q_wr_ptr_r <= q_wr_ptr_r + 1'b1;
      end
      if (q_commit) begin
        q_head_ptr_r <= q_head_ptr_r + 1'b1;
      end
      q_issue_ptr_r <= q_issue_ptr_nxt;
      q_ready_r     <= !i_init_valid && (q_count_nxt < (QPTR_W + 1)'(QUEUE_DEPTH));
      blocked_r     <= blocked_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (q_push) begin
      queue_r[q_wr_ptr_r[QPTR_W-1:0]] <= i_unit;
    end
  end

  assign o_unit_ready = q_ready_r;
  assign o_blocked = blocked_r;

  // admission
  always_comb begin
    arrivals_in_flight = 2'(ev_t1_r.kind == EV_ARRIVE) + 2'(ev_t2_r.kind == EV_ARRIVE);
  end

  assign ev_release_ok = rel_valid && !i_init_valid;
  assign ev_arrive_ok = !ev_release_ok && !i_init_valid && !blocked_r &&
      (q_issue_ptr_r != q_wr_ptr_r) &&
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
      ev_a.loc = rel_loc;
      ev_a.bucket0 = rel_loc[2+:BKT_W];
      ev_a.bucket1 = rel_loc[2+:BKT_W];
    end else if (ev_arrive_ok) begin
      ev_a.kind = EV_ARRIVE;
      ev_a.unit = queue_r[q_issue_ptr_r[QPTR_W-1:0]];
      ev_a.bucket0 = hash_first(ev_a.unit.lba);
      ev_a.bucket1 = hash_second(ev_a.unit.lba);
    end
  end

  always_comb begin
    q_issue_ptr_nxt = q_issue_ptr_r;
    if (ev_arrive_ok) begin
      q_issue_ptr_nxt = q_issue_ptr_r + 1'b1;
    end
    if (arrive_fail) begin
      q_issue_ptr_nxt = q_head_ptr_r;
    end
  end

  // bucket banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    mft_ram_1r1w #(
        .WIDTH(BUCKET_W),
        .DEPTH(BUCKETS)
    ) u_ram (
        .clk      (i_clk),
        .rst_n    (i_rst_n),
        .i_rd_en  (ev_a.kind != EV_NONE),
        .i_rd_addr(bank_rd_addr[b]),
        .o_rd_data(bank_rdata[b]),
        .i_wr_en  (bank_wr_en[b]),
        .i_wr_addr(bank_wr_addr[b]),
        .i_wr_data(bank_wr_data[b])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_wr_valid_r[b] <= 1'b0;
      end else begin
        last_wr_valid_r[b] <= bank_wr_en[b];
      end
    end

    always_ff @(posedge i_clk) begin
      last_wr_addr_r[b] <= bank_wr_addr[b];
      last_wr_data_r[b] <= bank_wr_data[b];
    end

    // each stage folds in the write that its read missed
    always_comb begin
      bank_t1[b] = bank_rdata[b];
      if (last_wr_valid_r[b] && last_wr_addr_r[b] == (b == 0 ? ev_t1_r.bucket0 : ev_t1_r.bucket1))
      begin
        bank_t1[b] = last_wr_data_r[b];
      end
      bank_t2[b] = bank_t2_r[b];
      if (last_wr_valid_r[b] && last_wr_addr_r[b] == (b == 0 ? ev_t2_r.bucket0 : ev_t2_r.bucket1))
      begin
        bank_t2[b] = last_wr_data_r[b];
      end
    end
  end

  assign bank_rd_addr[0] = ev_a.bucket0;
  assign bank_rd_addr[1] = ev_a.bucket1;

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
    ev_t1_r.loc        <= ev_a.loc;
    ev_t1_r.check      <= ev_a.check;
    ev_t1_r.write_done <= ev_a.write_done;
    ev_t1_r.bucket0    <= ev_a.bucket0;
    ev_t1_r.bucket1    <= ev_a.bucket1;
    ev_t2_r.unit       <= ev_t1_r.unit;
    ev_t2_r.idx        <= ev_t1_r.idx;
    ev_t2_r.loc        <= ev_t1_r.loc;
    ev_t2_r.check      <= ev_t1_r.check;
    ev_t2_r.write_done <= ev_t1_r.write_done;
    ev_t2_r.bucket0    <= ev_t1_r.bucket0;
    ev_t2_r.bucket1    <= ev_t1_r.bucket1;
    bank_t2_r          <= bank_t1;
  end

  // decision
  logic   [       WAYS-1:0] hit0;
  logic   [       WAYS-1:0] hit1;
  logic   [CAM_ENTRIES-1:0] hit_cam;
  logic   [       WAYS-1:0] free0;
  logic   [       WAYS-1:0] free1;
  logic   [CAM_ENTRIES-1:0] free_cam;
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

  always_comb begin
    hit0  = '0;
    hit1  = '0;
    free0 = '0;
    free1 = '0;
    for (int w = 0; w < WAYS; w++) begin
      hit0[w]  = bank_t2[0][w].valid && bank_t2[0][w].lba == ev_t2_r.unit.lba;
      hit1[w]  = bank_t2[1][w].valid && bank_t2[1][w].lba == ev_t2_r.unit.lba;
      free0[w] = !bank_t2[0][w].valid;
      free1[w] = !bank_t2[1][w].valid;
    end
    hit_cam  = '0;
    free_cam = '0;
    for (int k = 0; k < CAM_ENTRIES; k++) begin
      hit_cam[k]  = cam_r[k].valid && cam_r[k].lba == ev_t2_r.unit.lba;
      free_cam[k] = !cam_r[k].valid;
    end
    used0 = ways_used(bank_t2[0]);
    used1 = ways_used(bank_t2[1]);
  end

  always_comb begin
    hit_way   = '0;
    hit_bank  = 1'b0;
    free_way0 = '0;
    free_way1 = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (hit0[w]) begin
        hit_way  = 2'(w);
        hit_bank = 1'b0;
      end
      if (free0[w]) begin
        free_way0 = 2'(w);
      end
      if (free1[w]) begin
        free_way1 = 2'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (hit1[w]) begin
        hit_way  = 2'(w);
        hit_bank = 1'b1;
      end
    end
    hit_cam_index  = '0;
    free_cam_index = '0;
    for (int k = CAM_ENTRIES - 1; k >= 0; k--) begin
      if (hit_cam[k]) begin
        hit_cam_index = CAM_W'(k);
      end
      if (free_cam[k]) begin
        free_cam_index = CAM_W'(k);
      end
    end
  end

  // insert into the emptier bank, then the overflow entries
  assign any_hit = (hit0 != '0) || (hit1 != '0) || (hit_cam != '0);
  assign insert_bank0 = !any_hit && used0 != 3'd4 && (used1 == 3'd4 || used0 <= used1);
  assign insert_bank1 = !any_hit && !insert_bank0 && used1 != 3'd4;
  assign insert_cam = !any_hit && used0 == 3'd4 && used1 == 3'd4 && free_cam != '0;
  assign is_write = ev_t2_r.unit.op == UOP_WRITE;

  assign arrive_fail_full = ev_t2_r.kind == EV_ARRIVE && !any_hit && !insert_bank0 &&
      !insert_bank1 && !insert_cam;
  assign arrive_fail = ev_t2_r.kind == EV_ARRIVE && (arrive_fail_full || !free_valid);

  always_comb begin
    if (hit_cam != '0) begin
      old_entry  = cam_r[hit_cam_index];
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
      rem_entry = cam_r[rem_cam_index];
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
    blocked_nxt = blocked_r;

    if (i_init_valid) begin
      bank_wr_en = {2{32'(i_init_index) < BUCKETS}};
      bank_wr_addr[0] = BKT_W'(i_init_index);
      bank_wr_addr[1] = BKT_W'(i_init_index);
      bank_wr_data = '0;
      // the free list takes no push in the first cycle after reset, so it fills one behind
      free_push = i_init_index != '0 && 32'(i_init_index) <= UNITS;
      free_push_idx = IDX_W'(i_init_index - 1'b1);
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cam_valid_r <= '0;
    end else if (cam_wr_en) begin
      cam_valid_r[cam_wr_index] <= cam_wr_data.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cam_wr_en) begin
      cam_data_r[cam_wr_index] <= cam_wr_data;
    end
  end

  always_comb begin
    for (int k = 0; k < CAM_ENTRIES; k++) begin
      cam_r[k] = cam_data_r[k];
      cam_r[k].valid = cam_valid_r[k];
    end
  end

  // free unit records
  logic unused_free_ready;
  logic unused_free_empty;
  logic unused_free_full;
  logic unused_new_empty;
  logic unused_new_full;
  logic unused_release_empty;
  logic unused_release_full;

  mft_fifo_ram #(
      .WIDTH(IDX_W),
      .DEPTH(UNITS)
  ) u_free (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(free_push),
      .o_ready(unused_free_ready),
      .i_data (free_push_idx),
      .o_valid(free_valid),
      .i_ready(free_pop),
      .o_data (free_head),
      .o_count(free_count),
      .o_empty(unused_free_empty),
      .o_full (unused_free_full)
  );

  // unit records
  assign static_wr_data = {
    ev_t2_r.unit.op,
    ev_t2_r.unit.fua,
    hot,
    ev_t2_r.unit.lba,
    ev_t2_r.unit.handle,
    ev_t2_r.unit.tag,
    ev_t2_r.unit.offset,
    arrive_loc
  };

  mft_ram_1r1w #(
      .WIDTH(STATIC_W),
      .DEPTH(UNITS)
  ) u_static (
      .clk      (i_clk),
      .rst_n    (i_rst_n),
      .i_rd_en  (i_static_rd_en),
      .i_rd_addr(i_static_rd_addr),
      .o_rd_data(o_static_rd_data),
      .i_wr_en  (static_wr_en),
      .i_wr_addr(free_head),
      .i_wr_data(static_wr_data)
  );

  // accepted units
  assign new_push_data = {free_head, old_entry.tail, any_hit};

  mft_fifo #(
      .WIDTH(NEW_W),
      .DEPTH(NEW_DEPTH)
  ) u_new (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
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

  assign {o_new_idx, o_new_prev, o_new_linked} = new_fifo_data;

  // releases from the chains
  mft_fifo #(
      .WIDTH(RELEASE_W),
      .DEPTH(RELEASE_DEPTH)
  ) u_release (
      .clk    (i_clk),
      .rst_n  (i_rst_n),
      .i_valid(i_release_valid),
      .o_ready(o_release_ready),
      .i_data ({i_release_check, i_release_write, i_release_idx, i_release_loc}),
      .o_valid(rel_valid),
      .i_ready(rel_pop),
      .o_data (rel_data),
      .o_count(o_release_count),
      .o_empty(unused_release_empty),
      .o_full (unused_release_full)
  );

  assign {rel_check, rel_write, rel_idx, rel_loc} = rel_data;

  // checks
  initial begin
    assert (UNITS >= 2 && 2 ** IDX_W == UNITS)
    else $error("mft_hazard_table: UNITS must be a power of two");
    assert (BUCKETS >= 1 && (BUCKETS & (BUCKETS - 1)) == 0 && CAM_ENTRIES >= 1 &&
            QUEUE_DEPTH == 2 ** QPTR_W)
    else $error("mft_hazard_table: bad sizes");
  end

`ifndef FORMAL
  a_unit_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unit_valid && !o_unit_ready |=> i_unit_valid && $stable(
      i_unit
  ));
  a_new_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_push |-> new_fifo_ready);
  a_release_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> o_release_ready);
  a_one_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_t2_r.kind == EV_ARRIVE |-> $onehot0(
      {hit0, hit1, hit_cam}
  ));
  a_fail_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_t2_r.kind == EV_ARRIVE |-> q_head_ptr_r != q_wr_ptr_r);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_wr_ptr_r - q_head_ptr_r) <= (QPTR_W + 1)'(QUEUE_DEPTH));
  a_issue_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (q_issue_ptr_r - q_head_ptr_r) <= (q_wr_ptr_r - q_head_ptr_r));
  a_free_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_push |-> unused_free_ready);
  a_free_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_pop |-> free_valid);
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
