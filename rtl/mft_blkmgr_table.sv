module mft_blkmgr_table
  import mft_pkg::*;
#(
    parameter  int unsigned VALID_W      = 24,
    parameter  int unsigned ERASE_W      = 20,
    parameter  int unsigned MARKER_DEPTH = 8,
    parameter  int unsigned LEAF_DEPTH   = 4,
    localparam int unsigned FREE_COUNT_W = SB_W + 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // clearing sweep
    input logic i_sweep,
    input logic i_sweep_table,
    input sb_t  i_sweep_sb,

    // superblock allocate
    input  logic    i_sb_alloc_req_valid,
    output logic    o_sb_alloc_req_ready,
    input  stream_e i_sb_alloc_req,
    input  logic    i_sb_alloc_replace,
    output logic    o_sb_alloc_rsp_valid,
    input  logic    i_sb_alloc_rsp_ready,
    output sb_t     o_sb_alloc_rsp,

    // superblock open and close events
    input  logic    i_sb_event_valid,
    output logic    o_sb_event_ready,
    input  logic    i_sb_event_close,
    input  sb_t     i_sb_event_sb,
    input  stream_e i_sb_event_stream,
    input  seq_t    i_sb_event_stamp,
    output logic    o_open_taken,

    // erased superblocks of format
    input  logic i_free_push_valid,
    output logic o_free_push_ready,
    input  sb_t  i_free_push,

    // superblock states of rebuild
    input  logic        i_restore_valid,
    output logic        o_restore_ready,
    input  sb_restore_t i_restore,

    // superblocks left with no block by the error handler
    input  logic i_lost_valid,
    output logic o_lost_ready,
    input  sb_t  i_lost_sb,

    // victim claims
    input  logic        i_victim_req_valid,
    output logic        o_victim_req_ready,
    input  victim_req_t i_victim_req,
    output logic        o_victim_rsp_valid,
    output victim_rsp_t o_victim_rsp,
    input  logic        i_victim_root_valid,
    input  sb_t         i_victim_root_sb,
    input  logic        i_wear_root_valid,
    input  sb_t         i_wear_root_sb,

    // superblock commands
    input  logic        i_sb_cmd_valid,
    output logic        o_sb_cmd_ready,
    input  sb_cmd_t     i_sb_cmd,
    output logic        o_sb_cmd_rsp_valid,
    output sb_cmd_rsp_t o_sb_cmd_rsp,

    // refresh marks and candidates
    input  logic i_mark_valid,
    output logic o_mark_ready,
    input  sb_t  i_mark_sb,
    output logic o_refresh_valid,
    output sb_t  o_refresh_sb,

    // journal events
    output logic    o_jevent_valid,
    input  logic    i_jevent_ready,
    output jevent_t o_jevent,

    // block list loads and releases
    output logic               o_alloc_load_valid,
    input  logic               i_alloc_load_ready,
    output sb_t                o_alloc_load_sb,
    input  logic               i_alloc_loaded,
    output logic               o_claim_load_valid,
    input  logic               i_claim_load_ready,
    output sb_t                o_claim_load_sb,
    input  logic               i_claim_loaded,
    input  logic [VALID_W-1:0] i_loaded_capacity,
    output logic               o_release_valid,
    output sb_t                o_release_sb,
    input  logic [VALID_W-1:0] i_capacity,

    // valid counts
    output logic               o_count_rd,
    output sb_t                o_count_sb,
    input  logic [VALID_W-1:0] i_count,
    output logic               o_count_hold,
    input  logic               i_old_written,
    input  sb_t                i_old_written_sb,
    input  logic               i_new_written,
    input  sb_t                i_new_written_sb,
    input  logic               i_refresh,

    // selection leaves
    output logic         o_upd_valid,
    input  logic         i_upd_ready,
    output select_leaf_t o_upd,

    output logic [FREE_COUNT_W-1:0] o_free_count,
    output logic [     ERASE_W-1:0] o_erase_max,

    // readout reads
    input  sb_t                i_sb_select,
    input  logic               i_readout_rd,
    input  logic               i_readout_claim,
    output logic               o_update_rd,
    output logic               o_update_wr,
    output logic [ERASE_W-1:0] o_rd_erases,
    output logic [        2:0] o_rd_state,
    output logic [        1:0] o_rd_stream,

    // snapshot reads, only in cycles without a take or a readout read
    input  logic               i_snap_rd,
    input  sb_t                i_snap_sb,
    output logic               o_snap_free,
    output logic [        2:0] o_snap_state,
    output logic [        1:0] o_snap_stream,
    output logic               o_snap_no_summary,
    output logic [ERASE_W-1:0] o_snap_erases,
    output seq_t               o_snap_close_stamp
);

  typedef logic [VALID_W-1:0] count_t;

  typedef struct packed {
    logic               refresh;
    logic [2:0]         state;
    logic [1:0]         stream;
    logic               no_summary;
    logic [ERASE_W-1:0] erase_count;
    count_t             capacity;
    seq_t               close_stamp;
  } sb_entry_t;

  typedef enum logic [3:0] {
    OP_OPEN,
    OP_CLOSE,
    OP_FREE,
    OP_CLAIM,
    OP_CMD,
    OP_REFRESH,
    OP_MARK,
    OP_RESTORE,
    OP_LOST
  } op_e;

  function automatic logic is_member(input logic [2:0] state, input logic [1:0] stream,
                                     input sb_t sb);
    return (state == SBS_CLOSED || state == SBS_CLOSED_NO_SUM) && stream != STREAM_META && sb != '0;
  endfunction

  // free pool
  logic free_in_valid;
  logic free_in_ready;
  logic free_out_valid;
  logic free_out_pop;
  sb_t free_in_sb;
  sb_t free_out_sb;
  logic [FREE_COUNT_W-1:0] free_count;

  mft_fifo_ram #(
      .WIDTH(SB_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_free_pool (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(free_in_valid),
      .o_ready(free_in_ready),
      .i_data (free_in_sb),
      .o_valid(free_out_valid),
      .i_ready(free_out_pop),
      .o_data (free_out_sb),
      .o_count(free_count),
      .o_empty(),
      .o_full ()
  );

  assign o_free_count = free_count;

  // allocation: pop, load the block list, answer
  typedef enum logic [1:0] {
    ALLOC_IDLE,
    ALLOC_LOAD,
    ALLOC_WAIT,
    ALLOC_ANSWER
  } alloc_state_e;

  alloc_state_e alloc_state_r;
  sb_t alloc_sb_r;
  logic alloc_allowed;

  assign alloc_allowed = i_sb_alloc_req == STREAM_RELOC || i_sb_alloc_req == STREAM_META ||
      i_sb_alloc_replace || free_count > i_cfg.reserve;
  assign o_sb_alloc_req_ready = !i_sweep && alloc_state_r == ALLOC_IDLE && free_out_valid &&
      alloc_allowed;
  assign free_out_pop = i_sb_alloc_req_valid && o_sb_alloc_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_state_r <= ALLOC_IDLE;
    end else begin
      case (alloc_state_r)
        ALLOC_IDLE: if (free_out_pop) alloc_state_r <= ALLOC_LOAD;
        ALLOC_LOAD: if (i_alloc_load_ready) alloc_state_r <= ALLOC_WAIT;
        ALLOC_WAIT: if (i_alloc_loaded) alloc_state_r <= ALLOC_ANSWER;
        default:    if (i_sb_alloc_rsp_ready) alloc_state_r <= ALLOC_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (free_out_pop) begin
      alloc_sb_r <= free_out_sb;
    end
  end

  assign o_alloc_load_valid = alloc_state_r == ALLOC_LOAD;
  assign o_alloc_load_sb = alloc_sb_r;
  assign o_sb_alloc_rsp_valid = alloc_state_r == ALLOC_ANSWER;
  assign o_sb_alloc_rsp = alloc_sb_r;

  // leaf queue: superblocks whose count changed, in pairs as the counts write them
  typedef struct packed {
    logic old_valid;
    sb_t  old_sb;
    logic new_valid;
    sb_t  new_sb;
  } marker_t;

  marker_t marker_in;
  marker_t marker_head;
  logic marker_push;
  logic marker_valid;
  logic marker_pop;
  logic marker_old_done_r;
  logic [$clog2(MARKER_DEPTH+1)-1:0] marker_count;
  logic marker_in_ready;

  // a record that moves a slot within one superblock leaves its count as it was
  assign marker_in.old_valid = i_old_written &&
      !(i_new_written && i_new_written_sb == i_old_written_sb);
  assign marker_in.old_sb = i_old_written_sb;
  assign marker_in.new_valid = i_new_written &&
      !(i_old_written && i_new_written_sb == i_old_written_sb);
  assign marker_in.new_sb = i_new_written_sb;
  assign marker_push = marker_in.old_valid || marker_in.new_valid;

  mft_fifo #(
      .WIDTH($bits(marker_t)),
      .DEPTH(MARKER_DEPTH)
  ) u_markers (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(marker_push),
      .o_ready(marker_in_ready),
      .i_data (marker_in),
      .o_valid(marker_valid),
      .i_ready(marker_pop),
      .o_data (marker_head),
      .o_count(marker_count),
      .o_empty(),
      .o_full ()
  );

  // refresh of every leaf after a recount
  logic refresh_r;
  sb_t refresh_sb_r;

  // engine: one table operation a cycle, read in the take cycle and written in the next
  logic eng_w_r;
  op_e eng_op_r;
  sb_t eng_sb_r;
  logic [1:0] eng_stream_r;
  seq_t eng_stamp_r;
  count_t eng_capacity_r;
  sb_cmd_e eng_cmd_r;
  logic eng_root_ok_r;
  logic can_take;
  logic claim_open;
  logic [$clog2(LEAF_DEPTH+1)-1:0] leaf_count;
  logic take_event;
  logic take_cmd;
  logic take_claim;
  logic take_free;
  logic take_mark;
  logic take_restore;
  logic take_lost;
  sb_restore_t eng_restore_r;
  logic take_marker;
  logic take_refresh;
  logic take;
  op_e take_op;
  sb_t take_sb;
  sb_t claim_sb;
  logic claim_root_ok;
  logic claim_busy_r;
  sb_entry_t rd_entry;
  sb_entry_t wr_entry;
  logic changed;
  logic jevent_room;
  logic leaf_send;
  logic pool_push;
  logic release_list;
  logic claim_found;
  logic table_rd_en;
  sb_t table_rd_addr;
  logic table_wr_en;
  sb_t table_wr_addr;
  sb_entry_t table_wr_data;

  always_comb begin
    case (i_victim_req.kind)
      VR_POLICY: begin
        claim_sb = i_victim_root_sb;
        claim_root_ok = i_victim_root_valid;
      end
      VR_WEAR: begin
        claim_sb = i_wear_root_sb;
        claim_root_ok = i_wear_root_valid;
      end
      default: begin
        claim_sb = i_victim_req.sb;
        claim_root_ok = 1'b1;
      end
    endcase
  end

  // the leaf queue must hold the operation in its write cycle and this one
  assign can_take = !i_sweep && !i_readout_claim && 32'(leaf_count) + 32'(eng_w_r) < LEAF_DEPTH;
  assign claim_open = i_victim_req_valid && !claim_busy_r && !(eng_w_r && eng_op_r == OP_CLAIM);
  assign take_event = can_take && i_sb_event_valid;
  assign take_cmd = can_take && !i_sb_event_valid && i_sb_cmd_valid && free_in_ready && jevent_room;
  assign take_claim = can_take && !i_sb_event_valid && !i_sb_cmd_valid && claim_open;
  assign take_free = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      i_free_push_valid && free_in_ready;
  assign take_mark = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      !i_free_push_valid && i_mark_valid;
  assign take_restore = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      !i_free_push_valid && !i_mark_valid && i_restore_valid && free_in_ready;
  assign take_lost = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      !i_free_push_valid && !i_mark_valid && !i_restore_valid && i_lost_valid;
  assign take_marker = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      !i_free_push_valid && !i_mark_valid && !i_restore_valid && !i_lost_valid && marker_valid;
  assign take_refresh = can_take && !i_sb_event_valid && !i_sb_cmd_valid && !claim_open &&
      !i_free_push_valid && !i_mark_valid && !i_restore_valid && !i_lost_valid && !marker_valid &&
      refresh_r;
  assign take = take_event || take_cmd || take_claim || take_free || take_mark || take_restore ||
      take_lost || take_marker || take_refresh;

  always_comb begin
    take_op = OP_REFRESH;
    take_sb = refresh_sb_r;
    if (take_event) begin
      take_op = i_sb_event_close ? OP_CLOSE : OP_OPEN;
      take_sb = i_sb_event_sb;
    end else if (take_cmd) begin
      take_op = OP_CMD;
      take_sb = i_sb_cmd.sb;
    end else if (take_claim) begin
      take_op = OP_CLAIM;
      take_sb = claim_sb;
    end else if (take_free) begin
      take_op = OP_FREE;
      take_sb = i_free_push;
    end else if (take_mark) begin
      take_op = OP_MARK;
      take_sb = i_mark_sb;
    end else if (take_restore) begin
      take_op = OP_RESTORE;
      take_sb = i_restore.sb;
    end else if (take_lost) begin
      take_op = OP_LOST;
      take_sb = i_lost_sb;
    end else if (take_marker) begin
      take_sb = (marker_head.old_valid && !marker_old_done_r) ? marker_head.old_sb :
          marker_head.new_sb;
    end
  end

  assign o_sb_event_ready = take_event;
  assign o_open_taken = take_event && !i_sb_event_close;
  assign o_sb_cmd_ready = take_cmd;
  assign o_victim_req_ready = take_claim;
  assign o_free_push_ready = take_free;
  assign o_mark_ready = take_mark;
  assign o_restore_ready = take_restore;
  assign o_lost_ready = take_lost;
  assign marker_pop = take_marker &&
      (!marker_head.old_valid || !marker_head.new_valid || marker_old_done_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_old_done_r <= 1'b0;
    end else if (marker_pop) begin
      marker_old_done_r <= 1'b0;
    end else if (take_marker) begin
      marker_old_done_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eng_w_r <= 1'b0;
    end else begin
      eng_w_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      eng_op_r <= take_op;
      eng_sb_r <= take_sb;
      eng_stream_r <= i_sb_event_stream;
      eng_stamp_r <= i_sb_event_stamp;
      eng_capacity_r <= i_capacity;
      eng_cmd_r <= sb_cmd_e'(i_sb_cmd.op);
      eng_root_ok_r <= claim_root_ok;
      eng_restore_r <= i_restore;
    end
  end

  // next table entry of the operation in its write cycle; the write of the previous operation
  // is not yet in the read data, so it is taken from the write when both name one superblock
  sb_entry_t table_rd_data_w;
  logic table_wr_en_r;
  sb_t table_wr_addr_r;
  sb_entry_t table_wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_wr_en_r <= 1'b0;
    end else begin
      table_wr_en_r <= table_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    table_wr_addr_r <= table_wr_addr;
    table_wr_data_r <= table_wr_data;
  end

  assign rd_entry = (table_wr_en_r && table_wr_addr_r == eng_sb_r) ? table_wr_data_r :
      table_rd_data_w;

  always_comb begin
    wr_entry = rd_entry;
    changed = 1'b0;
    pool_push = 1'b0;
    release_list = 1'b0;
    claim_found = 1'b0;
    case (eng_op_r)
      OP_OPEN: begin
        wr_entry.state = SBS_OPEN;
        wr_entry.stream = eng_stream_r;
        wr_entry.capacity = eng_capacity_r;
        changed = 1'b1;
      end
      OP_CLOSE: begin
        wr_entry.state = SBS_CLOSED;
        wr_entry.close_stamp = eng_stamp_r;
        changed = 1'b1;
        release_list = 1'b1;
      end
      OP_FREE: begin
        wr_entry.state = SBS_FREE;
        wr_entry.refresh = 1'b0;
        wr_entry.erase_count = rd_entry.erase_count + 1'b1;
        changed = 1'b1;
        pool_push = 1'b1;
      end
      OP_RESTORE: begin
        wr_entry.state = eng_restore_r.state;
        wr_entry.stream = eng_restore_r.stream;
        wr_entry.no_summary = eng_restore_r.no_summary;
        wr_entry.erase_count = eng_restore_r.erases;
        wr_entry.capacity = count_t'(eng_restore_r.capacity);
        wr_entry.close_stamp = eng_restore_r.close_stamp;
        changed = 1'b1;
        pool_push = eng_restore_r.state == SBS_FREE;
      end
      OP_LOST: begin
        wr_entry.state = SBS_RESERVED;
        wr_entry.refresh = 1'b0;
        changed = 1'b1;
      end
      OP_CLAIM: begin
        if (eng_root_ok_r && is_member(rd_entry.state, rd_entry.stream, eng_sb_r)) begin
          wr_entry.state = SBS_VICTIM;
          wr_entry.no_summary = rd_entry.state == SBS_CLOSED_NO_SUM;
          changed = 1'b1;
          claim_found = 1'b1;
        end
      end
      OP_CMD: begin
        case (eng_cmd_r)
          SBC_ERASING: begin
            if (rd_entry.state == SBS_VICTIM) begin
              wr_entry.state = SBS_ERASING;
              changed = 1'b1;
            end
          end
          SBC_ERASED: begin
            if (rd_entry.state == SBS_ERASING) begin
              wr_entry.state = SBS_FREE;
              wr_entry.refresh = 1'b0;
              wr_entry.erase_count = rd_entry.erase_count + 1'b1;
              changed = 1'b1;
              pool_push = 1'b1;
              release_list = 1'b1;
            end
          end
          SBC_PARK: begin
            if (rd_entry.state == SBS_VICTIM) begin
              wr_entry.state = SBS_PARKED;
              changed = 1'b1;
              release_list = 1'b1;
            end
          end
          SBC_RETIRE: begin
            if (rd_entry.state == SBS_VICTIM || rd_entry.state == SBS_ERASING) begin
              wr_entry.state = SBS_RESERVED;
              changed = 1'b1;
              release_list = 1'b1;
            end
          end
          SBC_RELEASE: begin
            if (rd_entry.state == SBS_VICTIM) begin
              wr_entry.state = rd_entry.no_summary ? SBS_CLOSED_NO_SUM : SBS_CLOSED;
              changed = 1'b1;
              release_list = 1'b1;
            end
          end
          default: ;
        endcase
      end
      OP_MARK: begin
        if (!rd_entry.refresh && rd_entry.state != SBS_FREE && rd_entry.state != SBS_RESERVED) begin
          wr_entry.refresh = 1'b1;
          changed = 1'b1;
        end
      end
      default: ;
    endcase
  end

  // a superblock that enters the victim set flagged, or is flagged inside it, is a candidate
  logic refresh_valid_r;
  sb_t  refresh_sb_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_valid_r <= 1'b0;
    end else begin
      refresh_valid_r <= eng_w_r && changed && wr_entry.refresh &&
          is_member(wr_entry.state, wr_entry.stream, eng_sb_r) &&
          !(rd_entry.refresh && is_member(rd_entry.state, rd_entry.stream, eng_sb_r));
    end
  end

  always_ff @(posedge i_clk) begin
    refresh_sb_out_r <= eng_sb_r;
  end

  assign o_refresh_valid = refresh_valid_r;
  assign o_refresh_sb = refresh_sb_out_r;

  assign leaf_send = eng_w_r && ((changed && eng_op_r != OP_MARK) || eng_op_r == OP_REFRESH);

  // table ram
  assign table_rd_en = take || i_readout_rd || i_snap_rd;
  assign table_rd_addr = take ? take_sb : (i_readout_rd ? i_sb_select : i_snap_sb);
  assign o_snap_free = !i_sweep && !take && !i_readout_rd;
  assign o_snap_state = table_rd_data_w.state;
  assign o_snap_stream = table_rd_data_w.stream;
  assign o_snap_no_summary = table_rd_data_w.no_summary;
  assign o_snap_erases = table_rd_data_w.erase_count;
  assign o_snap_close_stamp = table_rd_data_w.close_stamp;
  assign table_wr_en = i_sweep_table || (eng_w_r && changed);
  assign table_wr_addr = i_sweep_table ? i_sweep_sb : eng_sb_r;
  assign table_wr_data = i_sweep_table ? '0 : wr_entry;

  mft_ram_1r1w #(
      .WIDTH($bits(sb_entry_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_table (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (table_rd_en),
      .i_rd_addr(table_rd_addr),
      .o_rd_data(table_rd_data_w),
      .i_wr_en  (table_wr_en),
      .i_wr_addr(table_wr_addr),
      .i_wr_data(table_wr_data)
  );

  // valid counts are read with the table while the result stream waits a cycle
  assign o_count_rd = take;
  assign o_count_sb = take_sb;
  assign o_count_hold = take || marker_count >= ($clog2(MARKER_DEPTH + 1))'(MARKER_DEPTH - 1);

  // free pool pushes and list releases
  assign free_in_valid = eng_w_r && pool_push;
  assign free_in_sb = eng_sb_r;
  assign o_release_valid = eng_w_r && release_list;
  assign o_release_sb = eng_sb_r;

  // leaf updates
  select_leaf_t leaf;
  logic leaf_ready;

  assign leaf.sb = eng_sb_r;
  assign leaf.member = is_member(wr_entry.state, wr_entry.stream, eng_sb_r);
  assign leaf.valid = slots_t'(i_count);
  assign leaf.capacity = slots_t'(wr_entry.capacity);
  assign leaf.close_stamp = wr_entry.close_stamp;
  assign leaf.erases = wr_entry.erase_count;

  mft_fifo #(
      .WIDTH($bits(select_leaf_t)),
      .DEPTH(LEAF_DEPTH)
  ) u_leaves (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(leaf_send),
      .o_ready(leaf_ready),
      .i_data (leaf),
      .o_valid(o_upd_valid),
      .i_ready(i_upd_ready),
      .o_data (o_upd),
      .o_count(leaf_count),
      .o_empty(),
      .o_full ()
  );

  // refresh sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r <= 1'b0;
      refresh_sb_r <= '0;
    end else if (i_refresh) begin
      refresh_r <= 1'b1;
      refresh_sb_r <= '0;
    end else if (take_refresh) begin
      refresh_sb_r <= refresh_sb_r + 1'b1;
      if ({1'b0, refresh_sb_r} + 1'b1 >= i_cfg.superblocks) begin
        refresh_r <= 1'b0;
      end
    end
  end

  // highest erase count, compared a cycle after the write to keep the add and the compare apart
  logic [ERASE_W-1:0] erase_max_r;
  logic erase_written_r;
  logic [ERASE_W-1:0] erase_written_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      erase_max_r <= '0;
      erase_written_r <= 1'b0;
    end else begin
      erase_written_r <= eng_w_r && changed;
      if (erase_written_r && erase_written_count_r > erase_max_r) begin
        erase_max_r <= erase_written_count_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    erase_written_count_r <= wr_entry.erase_count;
  end

  assign o_erase_max = erase_max_r;

  // command answers
  logic cmd_rsp_valid_r;
  sb_cmd_rsp_t cmd_rsp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_rsp_valid_r <= 1'b0;
    end else begin
      cmd_rsp_valid_r <= eng_w_r && eng_op_r == OP_CMD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eng_w_r && eng_op_r == OP_CMD) begin
      cmd_rsp_r.sb <= eng_sb_r;
      cmd_rsp_r.valid <= slots_t'(i_count);
      cmd_rsp_r.erases <= wr_entry.erase_count;
    end
  end

  assign o_sb_cmd_rsp_valid = cmd_rsp_valid_r;
  assign o_sb_cmd_rsp = cmd_rsp_r;

  // journal events
  // A command is taken only into an empty queue, so the event of the command in its write cycle
  // always finds room.
  logic jevent_push;
  jevent_t jevent_data;
  logic [1:0] jevent_count;

  always_comb begin
    jevent_push = 1'b0;
    jevent_data = '0;
    jevent_data.sb = eng_sb_r;
    jevent_data.erases = wr_entry.erase_count;
    jevent_data.block = BLOCK_W'(eng_sb_r);
    if (eng_w_r && eng_op_r == OP_CMD && changed) begin
      case (eng_cmd_r)
        SBC_ERASED: begin
          jevent_push = 1'b1;
          jevent_data.rec_type = 4'(JREC_ERASE);
        end
        SBC_PARK: begin
          jevent_push = 1'b1;
          jevent_data.rec_type = 4'(JREC_PARKED);
        end
        SBC_RETIRE: begin
          jevent_push = 1'b1;
          jevent_data.rec_type = 4'(JREC_RETIRED);
          jevent_data.plane = JREC_PLANE_WHOLE;
        end
        default: ;
      endcase
    end
  end

  mft_fifo #(
      .WIDTH($bits(jevent_t)),
      .DEPTH(2)
  ) u_jevent_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(jevent_push),
      .o_ready(),
      .i_data (jevent_data),
      .o_valid(o_jevent_valid),
      .i_ready(i_jevent_ready),
      .o_data (o_jevent),
      .o_count(jevent_count),
      .o_empty(),
      .o_full ()
  );

  assign jevent_room = jevent_count == '0;

  // victim answers: at once when not found, after the list load when found
  typedef enum logic [1:0] {
    CLAIM_IDLE,
    CLAIM_LOAD,
    CLAIM_WAIT
  } claim_state_e;

  claim_state_e claim_state_r;
  logic victim_rsp_valid_r;
  victim_rsp_t victim_rsp_r;

  assign claim_busy_r = claim_state_r != CLAIM_IDLE;
  assign o_claim_load_valid = claim_state_r == CLAIM_LOAD;
  assign o_claim_load_sb = victim_rsp_r.sb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_state_r <= CLAIM_IDLE;
      victim_rsp_valid_r <= 1'b0;
    end else begin
      victim_rsp_valid_r <= 1'b0;
      case (claim_state_r)
        CLAIM_IDLE: begin
          if (eng_w_r && eng_op_r == OP_CLAIM) begin
            if (claim_found) begin
              claim_state_r <= CLAIM_LOAD;
            end else begin
              victim_rsp_valid_r <= 1'b1;
            end
          end
        end
        CLAIM_LOAD: if (i_claim_load_ready) claim_state_r <= CLAIM_WAIT;
        default: begin
          if (i_claim_loaded) begin
            claim_state_r <= CLAIM_IDLE;
            victim_rsp_valid_r <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (eng_w_r && eng_op_r == OP_CLAIM) begin
      victim_rsp_r.found <= claim_found;
      victim_rsp_r.sb <= eng_sb_r;
      victim_rsp_r.stream <= rd_entry.stream;
      victim_rsp_r.valid <= slots_t'(i_count);
      victim_rsp_r.capacity <= slots_t'(rd_entry.capacity);
      victim_rsp_r.close_stamp <= rd_entry.close_stamp;
    end else if (claim_state_r == CLAIM_WAIT && i_claim_loaded) begin
      victim_rsp_r.capacity <= slots_t'(i_loaded_capacity);
    end
  end

  assign o_victim_rsp_valid = victim_rsp_valid_r;
  assign o_victim_rsp = victim_rsp_r;

  // readout shares the table read port with the take cycle
  assign o_update_rd = take;
  assign o_update_wr = eng_w_r;
  assign o_rd_erases = table_rd_data_w.erase_count;
  assign o_rd_state = table_rd_data_w.state;
  assign o_rd_stream = table_rd_data_w.stream;

  logic unused_cfg;
  assign unused_cfg = ^{i_cfg, marker_in_ready, eng_restore_r.sb};

  // checks
  a_alloc_rsp_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sb_alloc_rsp_valid && !i_sb_alloc_rsp_ready |=> o_sb_alloc_rsp_valid && $stable(
      o_sb_alloc_rsp
  ));
  a_alloc_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_alloc_req_valid && !o_sb_alloc_req_ready |=> i_sb_alloc_req_valid && $stable(
      i_sb_alloc_req
  ));
  a_event_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_event_valid && !o_sb_event_ready |=> i_sb_event_valid && $stable(
      i_sb_event_sb
  ));
  a_free_push_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free_push_valid && !o_free_push_ready |=> i_free_push_valid && $stable(
      i_free_push
  ));
  a_victim_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_victim_req_valid && !o_victim_req_ready |=> i_victim_req_valid && $stable(
      i_victim_req
  ));
  a_cmd_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sb_cmd_valid && !o_sb_cmd_ready |=> i_sb_cmd_valid && $stable(
      i_sb_cmd
  ));
  a_no_alloc_below_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_out_pop && (i_sb_alloc_req == STREAM_HOT || i_sb_alloc_req == STREAM_COLD) &&
      !i_sb_alloc_replace |-> free_count > i_cfg.reserve);
  a_restore_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_valid && !o_restore_ready |=> i_restore_valid && $stable(
      i_restore
  ));
  a_lost_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_lost_valid && !o_lost_ready |=> i_lost_valid && $stable(
      i_lost_sb
  ));
  a_restore_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restore_valid |-> i_restore.sb != '0 && i_restore.state != SBS_OPEN
      && i_restore.state != SBS_VICTIM && i_restore.state != SBS_ERASING);
  a_free_push_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_push_valid |-> i_free_push != '0);
  a_readout_not_on_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_update_rd && i_readout_rd));
  a_marker_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) marker_push |-> marker_in_ready);
  a_pool_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_in_valid |-> free_in_ready);
  a_leaf_not_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leaf_send |-> leaf_ready);
  a_jevent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(jevent_push && jevent_count == 2'd2));
  a_one_alloc_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_loaded |-> alloc_state_r == ALLOC_WAIT);

endmodule
