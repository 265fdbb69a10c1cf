module mft_sched_queue
  import mft_pkg::*;
#(
    parameter int DESCRIPTORS = SCHED_DESCRIPTORS,
    parameter int CLASS_RESERVE = 128,
    parameter int SIDE_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [31:0] i_age_limit,

    // client jobs
    input  logic       [NUM_SC-1:0] i_job_valid,
    output logic       [NUM_SC-1:0] o_job_ready,
    input  sched_job_t [NUM_SC-1:0] i_job,

    // list state seen by the picker
    output logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      o_nonempty,
    output logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      o_busy,
    output logic [NUM_DIES-1:0][NUM_CLASSES-1:0]      o_aged,
    output logic [NUM_DIES-1:0][NUM_CLASSES-1:0][1:0] o_head_op,

    // dequeue request
    input  logic                 i_deq_valid,
    output logic                 o_deq_ready,
    input  die_id_t              i_deq_die,
    input  logic    [       2:0] i_deq_cls,
    input  logic    [SIDE_W-1:0] i_deq_side,

    // dequeued job
    output logic                    o_out_valid,
    output sched_job_t              o_out_job,
    output logic       [  SC_W-1:0] o_out_client,
    output logic       [SIDE_W-1:0] o_out_side
);

  localparam int DESC_W = $clog2(DESCRIPTORS);
  localparam int FILL_W = DESC_W + 1;
  localparam int LIST_W = DIE_ID_W + 3;
  localparam int LISTS = 2 ** LIST_W;
  localparam int SHARED = DESCRIPTORS - NUM_CLASSES * CLASS_RESERVE;
  localparam logic [FILL_W-1:0] RESERVE = FILL_W'(CLASS_RESERVE);
  localparam logic [FILL_W-1:0] SHARED_LIMIT = FILL_W'(SHARED);
  localparam logic [FILL_W-1:0] ALL_DESCRIPTORS = FILL_W'(DESCRIPTORS);

  typedef logic [DESC_W-1:0] desc_t;

  typedef struct packed {
    logic [SC_W-1:0] client;
    sched_job_t job;
  } desc_entry_t;

  typedef struct packed {
    desc_t       next;
    logic [31:0] stamp;
    logic [1:0]  op;
  } link_t;

  typedef struct packed {
    desc_t head;
    desc_t tail;
  } meta_t;

  typedef struct packed {
    die_id_t    die;
    logic [2:0] cls;
  } list_t;

  typedef struct packed {
    desc_entry_t entry;
    desc_t       index;
    logic [31:0] stamp;
    list_t       list;
  } enq_t;

  function automatic logic [2:0] class_of(input logic [2:0] cls);
    return (cls < 3'(NUM_CLASSES)) ? cls : 3'(CLS_ERASE);
  endfunction

  logic [31:0] now_r;

  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] nonempty_r;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] busy_r;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] busy_b;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] busy;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0] aged_r;
  logic [NUM_DIES-1:0][NUM_CLASSES-1:0][1:0] head_op_r;

  // descriptor accounting
  logic [NUM_CLASSES-1:0][FILL_W-1:0] count_r;
  logic [FILL_W-1:0] shared_r;
  logic [FILL_W-1:0] fresh_r;
  logic [NUM_CLASSES-1:0] class_room;
  logic [NUM_SC-1:0] job_ok;
  logic [NUM_SC-1:0] client_gnt;
  logic [SC_W-1:0] client_idx;
  logic can_accept;
  logic accept;
  logic [2:0] accept_cls;
  logic alloc_fresh;
  logic alloc_avail;
  desc_t alloc_index;
  logic recycle_valid;
  logic recycle_ready;
  desc_t recycle_head;
  logic recycle_push;
  logic [$clog2(DESCRIPTORS+1)-1:0] unused_recycle_count;
  logic unused_recycle_empty;
  logic unused_recycle_full;
  logic [1:0] unused_enq_count;
  logic unused_enq_empty;
  logic unused_enq_full;
  logic recycle_pop;
  logic free_valid;
  logic [2:0] free_cls;
  logic free_shared;
  logic accept_shared;

  // enqueue buffer
  enq_t enq_in;
  enq_t enq_head;
  logic enq_fifo_ready;
  logic enq_valid;
  logic enq_wants;
  logic enq_go;
  logic deq_go;
  logic prefer_deq_r;

  // list pipeline
  logic a_valid;
  list_t a_list;
  logic b_valid_r;
  logic b_enq_r;
  list_t b_list_r;
  desc_t b_index_r;
  logic [1:0] b_op_r;
  logic [31:0] b_stamp_r;
  logic [SIDE_W-1:0] b_side_r;
  logic b_nonempty;
  link_t link_wdata;
  list_t sweep_list;
  list_t deq_list;
  meta_t meta_rd;
  logic c_valid_r;
  logic c_enq_r;
  list_t c_list_r;
  logic c_was_empty_r;
  logic c_single_r;
  desc_t c_head_r;
  desc_t c_tail_r;
  desc_t c_index_r;
  logic [1:0] c_op_r;
  logic [31:0] c_stamp_r;
  logic [SIDE_W-1:0] c_side_r;
  desc_entry_t desc_rd;
  link_t link_rd;
  logic meta_we;
  meta_t meta_wdata;
  logic stamp_we;
  logic [31:0] stamp_wdata;
  logic head_event;
  logic [1:0] new_head_op;

  // age sweep
  die_id_t sweep_die_r;
  logic [2:0] sweep_cls_r;
  logic w2_valid_r;
  list_t w2_list_r;
  logic w2_dirty_r;
  logic w3_valid_r;
  list_t w3_list_r;
  logic w3_dirty_r;
  logic [31:0] w3_age_r;
  logic [31:0] stamp_rd;
  logic aged_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  // admission
  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      class_room[k] = (count_r[k] < RESERVE) || (shared_r < SHARED_LIMIT);
    end
    for (int k = 0; k < NUM_SC; k++) begin
      job_ok[k] = i_job_valid[k] && class_room[class_of(i_job[k].cls)] && can_accept;
    end
  end

  assign alloc_fresh = fresh_r != ALL_DESCRIPTORS;
  assign alloc_avail = alloc_fresh || recycle_valid;
  assign alloc_index = alloc_fresh ? fresh_r[DESC_W-1:0] : recycle_head;
  assign can_accept  = enq_fifo_ready && alloc_avail;

  mft_rr_arb #(
      .N(NUM_SC)
  ) u_client_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (job_ok),
      .i_advance(accept),
      .o_gnt    (client_gnt),
      .o_gnt_idx(client_idx)
  );

  assign accept = |client_gnt;
  assign o_job_ready = client_gnt;
  assign accept_cls = class_of(i_job[client_idx].cls);
  assign recycle_pop = accept && !alloc_fresh;

  assign free_valid = c_valid_r && !c_enq_r;
  assign free_cls = c_list_r.cls;

  // The reserve compares and the counts one up and one down are taken from the registers, so
  // the accept only selects among them.
  logic [NUM_CLASSES-1:0] count_above;
  logic [NUM_CLASSES-1:0] count_at_least;
  logic [NUM_CLASSES-1:0][FILL_W-1:0] count_up;
  logic [NUM_CLASSES-1:0][FILL_W-1:0] count_down;
  logic [FILL_W-1:0] shared_up;
  logic [FILL_W-1:0] shared_down;

  always_comb begin
    for (int k = 0; k < NUM_CLASSES; k++) begin
      count_above[k] = count_r[k] > RESERVE;
      count_at_least[k] = count_r[k] >= RESERVE;
      count_up[k] = count_r[k] + 1'b1;
      count_down[k] = count_r[k] - 1'b1;
    end
    shared_up = shared_r + 1'b1;
    shared_down = shared_r - 1'b1;
  end

  // a freed descriptor leaves the shared part before the accepted one is counted
  assign free_shared = free_valid && count_above[free_cls];
  assign accept_shared = accept && ((free_valid && (free_cls == accept_cls)) ?
      count_above[accept_cls] : count_at_least[accept_cls]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      shared_r <= '0;
      fresh_r  <= '0;
    end else begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        logic up;
        logic down;
        up = accept && (accept_cls == 3'(k));
        down = free_valid && (free_cls == 3'(k));
        if (up && !down) begin
          count_r[k] <= count_up[k];
        end else if (down && !up) begin
          count_r[k] <= count_down[k];
        end
      end
      if (accept_shared && !free_shared) begin
        shared_r <= shared_up;
      end else if (free_shared && !accept_shared) begin
        shared_r <= shared_down;
      end
      if (accept && alloc_fresh) begin
        fresh_r <= fresh_r + 1'b1;
      end
    end
  end

  mft_fifo_ram #(
      .WIDTH(DESC_W),
      .DEPTH(DESCRIPTORS)
  ) u_recycle (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(recycle_push),
      .o_ready(recycle_ready),
      .i_data (c_head_r),
      .o_valid(recycle_valid),
      .i_ready(recycle_pop),
      .o_data (recycle_head),
      .o_count(unused_recycle_count),
      .o_empty(unused_recycle_empty),
      .o_full (unused_recycle_full)
  );

  assign recycle_push = free_valid;

  // enqueue buffer
  always_comb begin
    enq_in.entry.client = client_idx;
    enq_in.entry.job = i_job[client_idx];
    enq_in.index = alloc_index;
    enq_in.stamp = now_r;
    enq_in.list.die = {i_job[client_idx].ppa.channel, i_job[client_idx].ppa.die};
    enq_in.list.cls = accept_cls;
  end

  mft_fifo #(
      .WIDTH($bits(enq_t)),
      .DEPTH(2)
  ) u_enq_fifo (
      .i_clk  (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid(accept),
      .o_ready(enq_fifo_ready),
      .i_data (enq_in),
      .o_valid(enq_valid),
      .i_ready(enq_go),
      .o_data (enq_head),
      .o_count(unused_enq_count),
      .o_empty(unused_enq_empty),
      .o_full (unused_enq_full)
  );

  // A list is busy from the cycle its operation enters the pipeline until stage c. The flag is
  // set from the stage b register rather than from the entry choice, which keeps the flag decode
  // off the path through the picker, so stage b is added in from its own register.
  always_comb begin
    busy_b = '0;
    if (b_valid_r) begin
      busy_b[b_list_r.die][b_list_r.cls] = 1'b1;
    end
  end

  assign busy = busy_r | busy_b;

  // one list operation enters the pipeline per cycle, enqueue and dequeue taking turns
  assign enq_wants = enq_valid && !busy[enq_head.list.die][enq_head.list.cls];
  assign o_deq_ready = !enq_wants || prefer_deq_r;
  assign deq_go = i_deq_valid && o_deq_ready;
  assign enq_go = enq_wants && !deq_go;
  assign a_valid = deq_go || enq_go;
  assign deq_list = '{die: i_deq_die, cls: i_deq_cls};
  assign a_list = enq_go ? enq_head.list : deq_list;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_deq_r <= 1'b0;
    end else if (deq_go) begin
      prefer_deq_r <= 1'b0;
    end else if (enq_go) begin
      prefer_deq_r <= 1'b1;
    end
  end

  mft_ram_1r1w #(
      .WIDTH($bits(meta_t)),
      .DEPTH(LISTS)
  ) u_meta_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (a_valid),
      .i_rd_addr(a_list),
      .o_rd_data(meta_rd),
      .i_wr_en  (meta_we),
      .i_wr_addr(c_list_r),
      .i_wr_data(meta_wdata)
  );

  mft_ram_1r1w #(
      .WIDTH($bits(desc_entry_t)),
      .DEPTH(DESCRIPTORS)
  ) u_desc_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (b_valid_r && !b_enq_r),
      .i_rd_addr(meta_rd.head),
      .o_rd_data(desc_rd),
      .i_wr_en  (enq_go),
      .i_wr_addr(enq_head.index),
      .i_wr_data(enq_head.entry)
  );

  // stage b: head and tail known
  assign b_nonempty = nonempty_r[b_list_r.die][b_list_r.cls];
  assign link_wdata = '{next: b_index_r, stamp: b_stamp_r, op: b_op_r};

  mft_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(DESCRIPTORS)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (b_valid_r && !b_enq_r),
      .i_rd_addr(meta_rd.head),
      .o_rd_data(link_rd),
      .i_wr_en  (b_valid_r && b_enq_r && b_nonempty),
      .i_wr_addr(meta_rd.tail),
      .i_wr_data(link_wdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid;
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_enq_r <= enq_go;
    b_list_r <= a_list;
    b_index_r <= enq_head.index;
    b_op_r <= enq_head.entry.job.op;
    b_stamp_r <= enq_head.stamp;
    b_side_r <= i_deq_side;
    c_enq_r <= b_enq_r;
    c_list_r <= b_list_r;
    c_was_empty_r <= !b_nonempty;
    c_single_r <= meta_rd.head == meta_rd.tail;
    c_head_r <= meta_rd.head;
    c_tail_r <= meta_rd.tail;
    c_index_r <= b_index_r;
    c_op_r <= b_op_r;
    c_stamp_r <= b_stamp_r;
    c_side_r <= b_side_r;
  end

  // stage c: list update
  always_comb begin
    meta_we = 1'b0;
    meta_wdata = '{head: c_head_r, tail: c_index_r};
    stamp_we = 1'b0;
    stamp_wdata = c_stamp_r;
    head_event = 1'b0;
    new_head_op = c_op_r;
    if (c_valid_r) begin
      if (c_enq_r) begin
        meta_we = 1'b1;
        if (c_was_empty_r) begin
          meta_wdata.head = c_index_r;
          stamp_we = 1'b1;
          head_event = 1'b1;
        end
      end else begin
        head_event = 1'b1;
        if (!c_single_r) begin
          meta_we = 1'b1;
          meta_wdata = '{head: link_rd.next, tail: c_tail_r};
          stamp_we = 1'b1;
          stamp_wdata = link_rd.stamp;
          new_head_op = link_rd.op;
        end
      end
    end
  end

  mft_ram_1r1w #(
      .WIDTH(32),
      .DEPTH(LISTS)
  ) u_stamp_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (1'b1),
      .i_rd_addr(sweep_list),
      .o_rd_data(stamp_rd),
      .i_wr_en  (stamp_we),
      .i_wr_addr(c_list_r),
      .i_wr_data(stamp_wdata)
  );

  // age sweep, one list per cycle
  assign sweep_list = '{die: sweep_die_r, cls: sweep_cls_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_die_r <= '0;
      sweep_cls_r <= '0;
      w2_valid_r  <= 1'b0;
      w3_valid_r  <= 1'b0;
    end else begin
      if (sweep_cls_r == 3'(NUM_CLASSES - 1)) begin
        sweep_cls_r <= '0;
        sweep_die_r <= sweep_die_r + 1'b1;
      end else begin
        sweep_cls_r <= sweep_cls_r + 1'b1;
      end
      w2_valid_r <= 1'b1;
      w3_valid_r <= w2_valid_r;
    end
  end

  // a head change while the stamp is in flight voids the result
  always_ff @(posedge i_clk) begin
    w2_list_r  <= sweep_list;
    w2_dirty_r <= head_event && (c_list_r == sweep_list);
    w3_list_r  <= w2_list_r;
    w3_dirty_r <= w2_dirty_r || (head_event && (c_list_r == w2_list_r));
    w3_age_r   <= now_r - stamp_rd;
  end

  assign aged_set = w3_valid_r && !w3_dirty_r && !(head_event && (c_list_r == w3_list_r))
      && nonempty_r[w3_list_r.die][w3_list_r.cls] && (w3_age_r >= i_age_limit);

  // list flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nonempty_r <= '0;
      busy_r     <= '0;
      aged_r     <= '0;
      head_op_r  <= '0;
    end else begin
      if (b_valid_r) begin
        busy_r[b_list_r.die][b_list_r.cls] <= 1'b1;
      end
      if (c_valid_r) begin
        busy_r[c_list_r.die][c_list_r.cls] <= 1'b0;
      end
      if (head_event) begin
        nonempty_r[c_list_r.die][c_list_r.cls] <= c_enq_r || !c_single_r;
        aged_r[c_list_r.die][c_list_r.cls] <= 1'b0;
        head_op_r[c_list_r.die][c_list_r.cls] <= new_head_op;
      end
      if (aged_set) begin
        aged_r[w3_list_r.die][w3_list_r.cls] <= 1'b1;
      end
    end
  end

  assign o_nonempty = nonempty_r;
  assign o_busy = busy;
  assign o_aged = aged_r;
  assign o_head_op = head_op_r;

  assign o_out_valid = c_valid_r && !c_enq_r;
  assign o_out_job = desc_rd.job;
  assign o_out_client = desc_rd.client;
  assign o_out_side = c_side_r;

  // checks
  initial begin
    assert (SHARED > 0)
    else $error("mft_sched_queue: class reserves exceed the descriptor RAM");
  end

  for (genvar k = 0; k < NUM_SC; k++) begin : g_job_checks
    a_job_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_valid[k] && !o_job_ready[k] |=> i_job_valid[k] && $stable(
        i_job[k]
    ));
    a_job_class :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_job_valid[k] |-> i_job[k].cls < 3'(NUM_CLASSES));
  end

  a_deq_list_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      deq_go |-> !busy[i_deq_die][i_deq_cls] && nonempty_r[i_deq_die][i_deq_cls]);
  a_deq_class :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> i_deq_cls < 3'(NUM_CLASSES));
  a_one_list_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(deq_go && enq_go));
  a_recycle_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recycle_push |-> recycle_ready);
  a_recycle_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) recycle_pop |-> recycle_valid);
  a_flag_update_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      a_valid && c_valid_r |-> a_list != c_list_r);
  a_flag_set_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      b_valid_r && c_valid_r |-> b_list_r != c_list_r);
  a_descriptors_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (count_r[0] + count_r[1] + count_r[2] + count_r[3] + count_r[4]) <= ALL_DESCRIPTORS);
  a_shared_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) shared_r <= SHARED_LIMIT);
  a_empty_not_aged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (aged_r & ~nonempty_r) == '0);

endmodule
