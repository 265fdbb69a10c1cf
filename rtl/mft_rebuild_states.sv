module mft_rebuild_states
  import mft_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic i_start,
    output logic o_cleared,
    input  logic i_count,
    input  logic i_finish,
    output logic o_busy,
    output logic o_error,

    // snapshot entries of step 3
    input  logic         i_snap_valid,
    output logic         o_snap_ready,
    input  sb_t          i_snap_sb,
    input  logic [127:0] i_snap,

    // superblock records of replay, with the sequence base of their page
    input  logic        i_event_valid,
    output logic        o_event_ready,
    input  logic [63:0] i_event,
    input  seq_t        i_event_base,
    input  logic        i_event_chain,

    // block remap reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // restored entries towards the block manager
    output logic        o_restore_valid,
    input  logic        i_restore_ready,
    output sb_restore_t o_restore
);

  localparam int unsigned REMAP_BEATS = 32;
  localparam int unsigned BEAT_INDEX_W = $clog2(REMAP_BEATS);
  localparam int unsigned PLANE_COUNT_W = 10;
  localparam int unsigned SLOTS = 2;
  localparam logic [1:0] TAG_STATES = 2'b01;

  typedef struct packed {
    logic                known;
    logic                chain;
    logic [2:0]          state;
    logic [1:0]          stream;
    logic                no_summary;
    logic [ERASES_W-1:0] erases;
    seq_t                close_stamp;
  } state_entry_t;

  typedef enum logic [2:0] {
    STATES_IDLE,
    STATES_CLEAR,
    STATES_COLLECT,
    STATES_COUNT,
    STATES_COUNTED,
    STATES_READ,
    STATES_LOAD,
    STATES_PUSH
  } states_state_e;

  states_state_e state_r;
  sb_t index_r;
  logic error_r;

  // entry ram
  logic rd_en;
  sb_t rd_addr;
  state_entry_t rd_data;
  logic wr_en;
  sb_t wr_addr;
  state_entry_t wr_data;

  // record changes, a read in one cycle and the write in the next
  logic event_take;
  logic event_w_r;
  logic [63:0] event_r;
  seq_t event_base_r;
  logic event_chain_r;
  sb_t event_sb;
  logic [3:0] event_type;
  state_entry_t event_entry;
  logic snap_take;

  // plane count
  logic [AXI_ADDR_W-1:0] remap_base_r;
  logic [CHANNEL_W:0] channels_r;
  logic two_halves_r;
  logic [BEAT_INDEX_W:0] beats_needed_r;
  logic finish_r;
  logic [SB_W:0] count_sb_r;
  logic [CHANNEL_W-1:0] count_channel_r;
  logic count_half_r;
  logic count_first;
  logic count_last_beat;
  logic count_take;
  logic [SLOTS-1:0] slot_busy_r;
  sb_t slot_sb_r[SLOTS];
  logic [BEAT_INDEX_W:0] slot_arrived_r[SLOTS];
  logic [PLANE_COUNT_W-1:0] slot_planes_r[SLOTS];
  logic [4:0] beat_planes;
  logic beat_valid_r;
  logic beat_slot_r;
  logic [4:0] beat_planes_r;
  logic slot_end;
  logic count_end;
  logic planes_wr_en;
  sb_t planes_wr_addr;
  logic [PLANE_COUNT_W-1:0] planes_wr_data;
  logic [PLANE_COUNT_W-1:0] planes_rd_data;
  sb_restore_t restore_r;
  logic [10:0] last_sb;
  logic [PAGE_W-1:0] block_pages;
  logic unused_bits;

  always_ff @(posedge i_clk) begin
    remap_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'd0};
    channels_r <= i_cfg.channels == '0 ? (CHANNEL_W + 1)'(1) : i_cfg.channels;
    two_halves_r <= i_cfg.dies > 4'(DIES_PER_CHANNEL / 2);
    beats_needed_r <= two_halves_r ? {channels_r, 1'b0} : {1'b0, channels_r};
  end

  assign last_sb = i_cfg.superblocks - 1'b1;
  assign block_pages = i_cfg.pages - PAGE_W'(3);

  // phases
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STATES_IDLE;
      index_r <= '0;
    end else begin
      case (state_r)
        STATES_IDLE: begin
          if (i_start) begin
            state_r <= STATES_CLEAR;
            index_r <= '0;
          end
        end
        STATES_CLEAR: begin
          index_r <= index_r + 1'b1;
          if (index_r == '1) begin
            state_r <= STATES_COLLECT;
          end
        end
        STATES_COLLECT: begin
          if (i_count || i_finish) begin
            state_r <= STATES_COUNT;
          end
        end
        STATES_COUNT: begin
          if (count_end) begin
            state_r <= STATES_COUNTED;
          end
        end
        STATES_COUNTED: begin
          if (finish_r) begin
            state_r <= STATES_READ;
            index_r <= SB_W'(1);
          end
        end
        STATES_READ: begin
          if ({1'b0, index_r} > last_sb) begin
            state_r <= STATES_IDLE;
          end else begin
            state_r <= STATES_LOAD;
          end
        end
        STATES_LOAD: begin
          state_r <= STATES_PUSH;
        end
        STATES_PUSH: begin
          if (i_restore_ready) begin
            state_r <= STATES_READ;
            index_r <= index_r + 1'b1;
          end
        end
        default: state_r <= STATES_IDLE;
      endcase
    end
  end

  assign o_cleared = state_r == STATES_COLLECT;
  assign o_busy = state_r != STATES_IDLE && state_r != STATES_COLLECT;

  // snapshot entries are written whole, records change the entry they name
  assign event_type = i_event[63:60] == JREC_ESCAPE ? i_event[59:56] : 4'hF;
  assign o_event_ready = state_r == STATES_COLLECT && !event_w_r;
  assign event_take = i_event_valid && o_event_ready;
  assign o_snap_ready = state_r == STATES_COLLECT && !event_w_r && !i_event_valid;
  assign snap_take = i_snap_valid && o_snap_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_w_r <= 1'b0;
    end else begin
      event_w_r <= event_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_take) begin
      event_r <= i_event;
      event_base_r <= i_event_base;
      event_chain_r <= i_event_chain;
    end
  end

  always_comb begin
    event_sb = event_r[SB_W-1:0];
    case (event_r[59:56])
      JREC_OPEN: event_sb = event_r[55:46];
      JREC_ERASE, JREC_GROWN_BAD, JREC_RETIRED: event_sb = event_r[29:20];
      default: ;
    endcase
  end

  always_comb begin
    event_entry = rd_data;
    event_entry.known = 1'b1;
    case (event_r[59:56])
      JREC_OPEN: begin
        event_entry.state = SBS_OPEN;
        event_entry.stream = event_r[45:44];
        event_entry.no_summary = 1'b0;
      end
      JREC_CLOSE: begin
        event_entry.state = SBS_CLOSED;
        event_entry.close_stamp = event_base_r;
      end
      JREC_ERASE: begin
        event_entry.state  = SBS_FREE;
        event_entry.erases = event_r[ERASES_W-1:0];
      end
      JREC_PARKED: event_entry.state = SBS_PARKED;
      JREC_RETIRED: begin
        if (event_r[18:10] == JREC_PLANE_WHOLE) begin
          event_entry.state = SBS_RESERVED;
        end else begin
          event_entry = rd_data;
        end
      end
      default: event_entry = rd_data;
    endcase
    event_entry.chain = rd_data.chain || event_chain_r;
  end

  always_comb begin
    rd_en   = 1'b0;
    rd_addr = index_r;
    if (event_take) begin
      rd_en = 1'b1;
      case (event_type)
        JREC_OPEN: rd_addr = i_event[55:46];
        JREC_ERASE, JREC_GROWN_BAD, JREC_RETIRED: rd_addr = i_event[29:20];
        default: rd_addr = i_event[SB_W-1:0];
      endcase
    end else if (state_r == STATES_READ) begin
      rd_en = 1'b1;
    end
  end

  always_comb begin
    wr_en   = 1'b0;
    wr_addr = event_sb;
    wr_data = event_entry;
    if (state_r == STATES_CLEAR) begin
      wr_en   = 1'b1;
      wr_addr = index_r;
      wr_data = '0;
    end else if (event_w_r) begin
      wr_en = 1'b1;
    end else if (snap_take) begin
      wr_en = 1'b1;
      wr_addr = i_snap_sb;
      wr_data = '{
          known: 1'b1,
          chain: 1'b0,
          state: i_snap[2:0],
          stream: i_snap[4:3],
          no_summary: i_snap[5],
          erases: i_snap[25:6],
          close_stamp: i_snap[127:80]
      };
    end
  end

  mft_ram_1r1w #(
      .WIDTH($bits(state_entry_t)),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_entries (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      finish_r <= 1'b0;
    end else if (i_start) begin
      finish_r <= 1'b0;
    end else if (i_finish) begin
      finish_r <= 1'b1;
    end
  end

  // The present planes are counted as soon as replay has ended, while the scan runs, and kept
  // per superblock until the restores. Two superblocks are read at a time, each in its own slot,
  // and only the beats of the channels and dies in use are read.
  assign count_first = count_channel_r == '0 && !count_half_r;
  assign count_last_beat = (CHANNEL_W + 1)'(count_channel_r) + 1'b1 == channels_r &&
      (count_half_r || !two_halves_r);
  assign o_mem_rd_req_valid = state_r == STATES_COUNT && {1'b0, count_sb_r} <= {1'b0, last_sb} &&
      !(count_first && slot_busy_r[count_sb_r[0]]);
  assign o_mem_rd_req = '{
          addr:
          remap_base_r
          +
          AXI_ADDR_W
          '(
          {count_sb_r[SB_W-1:0], count_channel_r, count_half_r, 5'd0}
          ),
          tag: {TAG_STATES, count_sb_r[0], count_channel_r, count_half_r}
      };
  assign count_take = o_mem_rd_req_valid && i_mem_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (state_r != STATES_COUNT) begin
      count_sb_r <= (SB_W + 1)'(1);
      count_channel_r <= '0;
      count_half_r <= 1'b0;
    end else if (count_take) begin
      if (count_last_beat) begin
        count_sb_r <= count_sb_r + 1'b1;
        count_channel_r <= '0;
        count_half_r <= 1'b0;
      end else if (two_halves_r && !count_half_r) begin
        count_half_r <= 1'b1;
      end else begin
        count_channel_r <= count_channel_r + 1'b1;
        count_half_r <= 1'b0;
      end
    end
  end

  always_comb begin
    beat_planes = '0;
    for (int i = 0; i < 16; i++) begin
      if (i_mem_rd_rsp.resp == AXI_RESP_OKAY && i_mem_rd_rsp.data[16*i+10+:6] == '0
          && {1'b0, i_mem_rd_rsp.tag[BEAT_INDEX_W-1:1]} < i_cfg.channels
          && {1'b0, i_mem_rd_rsp.tag[0], i[3:2]} < i_cfg.dies) begin
        beat_planes = beat_planes + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= i_mem_rd_rsp_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rd_rsp_valid) begin
      beat_slot_r   <= i_mem_rd_rsp.tag[BEAT_INDEX_W];
      beat_planes_r <= beat_planes;
    end
  end

  assign slot_end = beat_valid_r && slot_arrived_r[beat_slot_r] + 1'b1 == beats_needed_r;
  assign count_end = {1'b0, count_sb_r} > {1'b0, last_sb} && slot_busy_r == '0 &&
      !beat_valid_r && !i_mem_rd_rsp_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_busy_r <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (count_take && count_first && count_sb_r[0] == i[0]) begin
          slot_busy_r[i] <= 1'b1;
        end else if (slot_end && beat_slot_r == i[0]) begin
          slot_busy_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (count_take && count_first && count_sb_r[0] == i[0]) begin
        slot_sb_r[i] <= count_sb_r[SB_W-1:0];
        slot_arrived_r[i] <= '0;
        slot_planes_r[i] <= '0;
      end else if (beat_valid_r && beat_slot_r == i[0]) begin
        slot_arrived_r[i] <= slot_arrived_r[i] + 1'b1;
        slot_planes_r[i]  <= slot_planes_r[i] + PLANE_COUNT_W'(beat_planes_r);
      end
    end
  end

  assign planes_wr_en   = slot_end;
  assign planes_wr_addr = slot_sb_r[beat_slot_r];
  assign planes_wr_data = slot_planes_r[beat_slot_r] + PLANE_COUNT_W'(beat_planes_r);

  mft_ram_1r1w #(
      .WIDTH(PLANE_COUNT_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_planes (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (state_r == STATES_READ),
      .i_rd_addr(index_r),
      .o_rd_data(planes_rd_data),
      .i_wr_en  (planes_wr_en),
      .i_wr_addr(planes_wr_addr),
      .i_wr_data(planes_wr_data)
  );

  // An open or erasing superblock comes back closed without summary and a victim closed as it
  // was, so the collector takes it again. A retired superblock with a plane comes back closed
  // without summary too, because its failed blocks may not have been replaced before the cut, and
  // the collector's erase either finds them replaced or retires it once more. An unknown
  // superblock is one that FORMAT left free and nothing touched since, so it comes back free with
  // the one erase of FORMAT, or retired with none when it has no plane. A chain superblock stays
  // metadata over any later record, because replay can hold the erase of its previous life while
  // the open record of its current one was never durable. Any other superblock without a plane
  // comes back retired, so that no erase of the collector returns it to the pool. A metadata
  // superblock outside the chain was dropped by truncation, whose erase may not have run, so it
  // comes back closed without summary in the relocation stream and the collector erases it.
  always_ff @(posedge i_clk) begin
    if (state_r == STATES_LOAD) begin
      restore_r.sb <= index_r;
      restore_r.stream <= rd_data.stream;
      restore_r.erases <= rd_data.erases;
      restore_r.close_stamp <= rd_data.close_stamp;
      restore_r.no_summary <= rd_data.no_summary;
      restore_r.capacity <= slots_t'(planes_rd_data * block_pages) << 2;
      restore_r.state <= rd_data.state;
      if (!rd_data.known) begin
        restore_r.state <= (planes_rd_data == '0) ? SBS_RESERVED : SBS_FREE;
        restore_r.erases <= (planes_rd_data == '0) ? '0 : ERASES_W'(1);
        restore_r.stream <= '0;
        restore_r.no_summary <= 1'b0;
      end else if (rd_data.chain) begin
        restore_r.state <= SBS_CLOSED_NO_SUM;
        restore_r.stream <= STREAM_META;
        restore_r.no_summary <= 1'b1;
      end else if (planes_rd_data == '0) begin
        restore_r.state <= SBS_RESERVED;
      end else if (rd_data.stream == STREAM_META && rd_data.state != SBS_FREE) begin
        restore_r.state <= SBS_CLOSED_NO_SUM;
        restore_r.stream <= STREAM_RELOC;
        restore_r.no_summary <= 1'b1;
      end else begin
        case (rd_data.state)
          SBS_OPEN, SBS_ERASING: begin
            restore_r.state <= SBS_CLOSED_NO_SUM;
            restore_r.no_summary <= 1'b1;
          end
          SBS_VICTIM: begin
            restore_r.state <= rd_data.no_summary ? SBS_CLOSED_NO_SUM : SBS_CLOSED;
          end
          SBS_RESERVED: begin
            if (planes_rd_data != '0) begin
              restore_r.state <= SBS_CLOSED_NO_SUM;
              restore_r.no_summary <= 1'b1;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign o_restore_valid = state_r == STATES_PUSH;
  assign o_restore = restore_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else if (i_start) begin
      error_r <= 1'b0;
    end else if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
      error_r <= 1'b1;
    end
  end

  assign o_error = error_r;

  assign unused_bits = ^{
    event_r[63:60],
    event_r[43:30],i_snap[31:26], i_snap[79:32], i_mem_rd_rsp.tag[MEM_TAG_W-1:BEAT_INDEX_W+1],
                         i_cfg};

  // checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_restore_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_restore_valid && !i_restore_ready |=> o_restore_valid && $stable(
      o_restore
  ));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_rd_rsp_valid |-> state_r == STATES_COUNT && slot_busy_r[i_mem_rd_rsp.tag[BEAT_INDEX_W]]);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == STATES_IDLE);
  a_chain_event_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_valid && i_event_chain |-> i_event[59:56] == JREC_OPEN && i_event[45:44] == STREAM_META);


endmodule
