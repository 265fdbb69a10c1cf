module mft_rebuild_remap
  import mft_pkg::*;
#(
    parameter int unsigned SPARE_SLOTS = 32,
    parameter int unsigned JOB_DEPTH = 4,
    localparam int unsigned SPARE_W = $clog2(SPARE_SLOTS),
    localparam int unsigned BLOCKS_W = CHANNEL_W + DIE_W + PLANE_W + 1
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // control
    input  logic i_start,
    input  logic i_hold,
    output logic o_active,
    output logic o_read_error,

    // block remap reads
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,

    // erase jobs
    output logic       o_job_valid,
    input  logic       i_job_ready,
    output sched_job_t o_job,

    // present blocks of each superblock, once its last plane is visited
    output logic                o_post_valid,
    input  logic                i_post_ready,
    output sb_t                 o_post_sb,
    output logic [BLOCKS_W-1:0] o_post_blocks,

    // reverse spare table
    output logic                        o_spare_wr_valid,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_wr_plane,
    output logic [         SPARE_W-1:0] o_spare_wr_index,
    output logic                        o_spare_wr_used,
    output sb_t                         o_spare_wr_sb
);

  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned ENTRIES_PER_BEAT = AXI_DATA_W / ENTRY_BITS;
  localparam int unsigned ENTRY_IDX_W = $clog2(ENTRIES_PER_BEAT);
  localparam int unsigned HALF_W = DIE_W - (ENTRY_IDX_W - PLANE_W);
  localparam int unsigned BUF_ADDR_W = 1 + CHANNEL_W + HALF_W;
  localparam int unsigned BUFFER_BEATS = 2 ** BUF_ADDR_W;
  localparam int unsigned SB_COUNT_W = SB_W + 1;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned POST_DEPTH = 2;
  localparam int unsigned POST_COUNT_W = $clog2(POST_DEPTH + 1);
  localparam logic [BLOCK_W-1:0] FIRST_SPARE = BLOCK_W'(BLOCKS_PER_PLANE - SPARE_SLOTS);

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;

  typedef struct packed {
    sb_t                 sb;
    logic [BLOCKS_W-1:0] blocks;
  } post_t;

  typedef struct packed {
    sb_t  sb;
    ppa_t ppa;
  } erase_t;

  // geometry of the run
  logic [SB_COUNT_W-1:0] sb_end_r;
  logic [CHANNEL_W:0] channels_r;
  logic [DIE_W:0] dies_r;
  logic two_halves_r;
  logic [BUF_ADDR_W-1:0] beats_needed_r;
  logic [AXI_ADDR_W-1:0] remap_base_r;
  logic read_error_r;
  logic spare_rows_r;
  logic rows_present;
  logic [SB_W-1:0] spare_first_r;

  // remap reader
  logic rd_active_r;
  logic [SB_W-1:0] rd_sb_r;
  logic [CHANNEL_W-1:0] rd_channel_r;
  logic [HALF_W-1:0] rd_half_r;
  logic [1:0] sb_ahead_r;
  logic rd_last_half;
  logic rd_last_channel;
  logic rd_last_sb;
  logic rd_buf_r;
  logic [SB_W-1:0] rd_next_sb;
  logic rd_take;
  logic [AXI_ADDR_W-1:0] rd_offset;

  // beat buffer, two superblocks
  logic [1:0][BUF_ADDR_W:0] arrived_r;
  buf_addr_t rsp_addr;
  logic buf_wr_en;
  logic [AXI_DATA_W-1:0] buf_wr_data;
  logic [AXI_DATA_W-1:0] buf_rd_data;

  // plane walk
  logic gen_active_r;
  logic [SB_W-1:0] gen_sb_r;
  logic [CHANNEL_W-1:0] gen_channel_r;
  logic [DIE_W-1:0] gen_die_r;
  logic [PLANE_W-1:0] gen_plane_r;
  logic gen_last_channel;
  logic gen_last_die;
  logic gen_last_plane;
  logic gen_last_pos;
  logic gen_last_sb;
  logic gen_buf_r;
  logic gen_spare_row;
  logic [SB_W-1:0] gen_next_sb;
  logic gen_filled;
  logic gen_room;
  logic gen_go;
  buf_addr_t gen_addr;

  // read stage and decode stage
  logic s1_valid_r;
  logic s1_last_r;
  logic s1_spare_row_r;
  sb_t s1_sb_r;
  ppa_t s1_ppa_r;
  logic s2_valid_r;
  logic s2_last_r;
  logic s2_spare_row_r;
  sb_t s2_sb_r;
  ppa_t s2_ppa_r;
  logic [ENTRY_BITS-1:0] s2_entry_r;
  logic [ENTRY_IDX_W-1:0] s1_entry_idx;
  logic s2_good;
  logic s2_spare;
  logic s2_present;
  logic s2_bad_spare;
  ppa_t s2_job_ppa;
  logic [BLOCKS_W-1:0] sb_blocks_r;

  // output queues
  logic job_push_ready;
  erase_t job_push;
  erase_t job_out;
  logic [JOB_COUNT_W-1:0] job_count;
  logic post_push_ready;
  logic [POST_COUNT_W-1:0] post_count;
  post_t post_data;
  post_t post_out;

  logic unused_queue_flags;
  logic unused_inputs;

  // run setup
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      sb_end_r <= i_cfg.superblocks;
      channels_r <= i_cfg.channels;
      dies_r <= i_cfg.dies;
      two_halves_r <= i_cfg.dies > 4'(DIES_PER_CHANNEL / 2);
      beats_needed_r <= (i_cfg.dies > 4'(DIES_PER_CHANNEL / 2)) ?
          {i_cfg.channels, 1'b0} : BUF_ADDR_W'(i_cfg.channels);
      remap_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'd0};
      spare_rows_r <= i_cfg.spares != '0;
      spare_first_r <= SB_W'(BLOCKS_PER_PLANE) - i_cfg.spares;
    end
  end

  // Rows 1 to superblocks - 1, then the rows of the spare blocks, whose row number is the block
  // number. Two rows in a row can have the same parity, so each side keeps its own buffer half.
  function automatic logic [SB_W-1:0] next_row(
      input logic [SB_W-1:0] row, input logic [SB_COUNT_W-1:0] row_end, input logic spares_follow,
      input logic [SB_W-1:0] spare_first);
    if (SB_COUNT_W'(row) + 1'b1 == row_end && spares_follow) begin
      return spare_first;
    end
    return row + 1'b1;
  endfunction

  function automatic logic last_row(
      input logic [SB_W-1:0] row, input logic [SB_COUNT_W-1:0] row_end, input logic spares_follow);
    return spares_follow ? row == '1 : SB_COUNT_W'(row) + 1'b1 >= row_end;
  endfunction

  assign rows_present = (i_cfg.superblocks > 11'd1) && (i_cfg.channels != '0) && (i_cfg.dies != '0);

  // remap reads, one beat per cycle for the dies in use of each channel
  assign rd_last_half = !two_halves_r || rd_half_r == '1;
  assign rd_last_channel = 5'(rd_channel_r) + 5'd1 >= channels_r;
  assign rd_last_sb = last_row(rd_sb_r, sb_end_r, spare_rows_r);
  assign rd_next_sb = next_row(rd_sb_r, sb_end_r, spare_rows_r, spare_first_r);
  assign rd_offset = AXI_ADDR_W'({rd_sb_r, rd_channel_r, rd_half_r, 5'd0});

  assign o_mem_rd_req_valid = rd_active_r && (sb_ahead_r != 2'd2);
  assign o_mem_rd_req = '{
          addr: remap_base_r + rd_offset,
          tag: MEM_TAG_W'({rd_buf_r, rd_channel_r, rd_half_r})
      };
  assign rd_take = o_mem_rd_req_valid && i_mem_rd_req_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_sb_r <= '0;
      rd_buf_r <= 1'b0;
      rd_channel_r <= '0;
      rd_half_r <= '0;
    end else if (i_start) begin
      rd_active_r <= rows_present;
      rd_sb_r <= SB_W'(1);
      rd_buf_r <= 1'b0;
      rd_channel_r <= '0;
      rd_half_r <= '0;
    end else if (rd_take) begin
      rd_half_r <= rd_half_r + 1'b1;
      if (rd_last_half) begin
        rd_half_r <= '0;
        rd_channel_r <= rd_channel_r + 1'b1;
        if (rd_last_channel) begin
          rd_channel_r <= '0;
          rd_sb_r <= rd_next_sb;
          rd_buf_r <= !rd_buf_r;
          if (rd_last_sb) begin
            rd_active_r <= 1'b0;
          end
        end
      end
    end
  end

  // superblocks read ahead of the plane walk, at most the two that the buffer holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sb_ahead_r <= '0;
    end else begin
      sb_ahead_r <= sb_ahead_r + 2'(rd_take && rd_last_half && rd_last_channel)
          - 2'(gen_go && gen_last_pos);
    end
  end

  // A beat answered with an error names no block, so it is stored as all absent and the format
  // ends with a fatal error.
  assign rsp_addr = i_mem_rd_rsp.tag[BUF_ADDR_W-1:0];
  assign buf_wr_en = i_mem_rd_rsp_valid;
  assign buf_wr_data = (i_mem_rd_rsp.resp == AXI_RESP_OKAY) ? i_mem_rd_rsp.data : '1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      read_error_r <= 1'b0;
    end else if (i_mem_rd_rsp_valid && i_mem_rd_rsp.resp != AXI_RESP_OKAY) begin
      read_error_r <= 1'b1;
    end
  end

  mft_ram_1r1w #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(BUFFER_BEATS)
  ) u_beat_ram (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (gen_go),
      .i_rd_addr(gen_addr),
      .o_rd_data(buf_rd_data),
      .i_wr_en  (buf_wr_en),
      .i_wr_addr(rsp_addr),
      .i_wr_data(buf_wr_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      arrived_r <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (gen_go && gen_last_pos && gen_buf_r == b[0]) begin
          arrived_r[b] <= '0;
        end else if (buf_wr_en && rsp_addr[BUF_ADDR_W-1] == b[0]) begin
          arrived_r[b] <= arrived_r[b] + 1'b1;
        end
      end
    end
  end

  // plane walk, channel first so that consecutive erases go to different dies
  assign gen_last_channel = 5'(gen_channel_r) + 5'd1 >= channels_r;
  assign gen_last_die = 4'(gen_die_r) + 4'd1 >= dies_r;
  assign gen_last_plane = gen_plane_r == PLANE_W'(PLANES_PER_DIE - 1);
  assign gen_last_pos = gen_last_channel && gen_last_die && gen_last_plane;
  assign gen_last_sb = last_row(gen_sb_r, sb_end_r, spare_rows_r);
  assign gen_next_sb = next_row(gen_sb_r, sb_end_r, spare_rows_r, spare_first_r);
  assign gen_spare_row = spare_rows_r && gen_sb_r >= spare_first_r;
  assign gen_filled = arrived_r[gen_buf_r] == {1'b0, beats_needed_r};
  assign gen_addr = {gen_buf_r, gen_channel_r, gen_die_r[DIE_W-1-:HALF_W]};

  // every entry in the two stages may still become a job or a post
  assign gen_room = (32'(job_count) + 32'(s1_valid_r) + 32'(s2_valid_r) < JOB_DEPTH)
      && (!gen_last_pos || (32'(post_count) + 32'(s1_last_r) + 32'(s2_last_r) < POST_DEPTH));
  assign gen_go = gen_active_r && !i_hold && gen_filled && gen_room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_sb_r <= '0;
      gen_buf_r <= 1'b0;
      gen_channel_r <= '0;
      gen_die_r <= '0;
      gen_plane_r <= '0;
    end else if (i_start) begin
      gen_active_r <= rows_present;
      gen_sb_r <= SB_W'(1);
      gen_buf_r <= 1'b0;
      gen_channel_r <= '0;
      gen_die_r <= '0;
      gen_plane_r <= '0;
    end else if (gen_go) begin
      gen_channel_r <= gen_channel_r + 1'b1;
      if (gen_last_channel) begin
        gen_channel_r <= '0;
        gen_die_r <= gen_die_r + 1'b1;
        if (gen_last_die) begin
          gen_die_r   <= '0;
          gen_plane_r <= gen_plane_r + 1'b1;
          if (gen_last_plane) begin
            gen_plane_r <= '0;
            gen_sb_r <= gen_next_sb;
            gen_buf_r <= !gen_buf_r;
            if (gen_last_sb) begin
              gen_active_r <= 1'b0;
            end
          end
        end
      end
    end
  end

  // read stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s1_valid_r <= 1'b0;
      s1_last_r  <= 1'b0;
    end else begin
      s1_valid_r <= gen_go;
      s1_last_r  <= gen_go && gen_last_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (gen_go) begin
      s1_sb_r <= gen_sb_r;
      s1_spare_row_r <= gen_spare_row;
      s1_ppa_r <= '{
          channel: gen_channel_r,
          die: gen_die_r,
          plane: gen_plane_r,
          block: '0,
          page: '0,
          slot: '0
      };
    end
  end

  assign s1_entry_idx = {s1_ppa_r.die[ENTRY_IDX_W-PLANE_W-1:0], s1_ppa_r.plane};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      s2_valid_r <= 1'b0;
      s2_last_r  <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_last_r  <= s1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_sb_r <= s1_sb_r;
      s2_spare_row_r <= s1_spare_row_r;
      s2_ppa_r <= s1_ppa_r;
      s2_entry_r <= buf_rd_data[ENTRY_BITS*s1_entry_idx+:ENTRY_BITS];
    end
  end

  // Decode stage: the superblock's own block, a spare, or absent. A spare row erases nothing, and
  // 0xFFFF there marks its spare factory bad, which is then written as used so that it is never
  // claimed.
  assign s2_good = s2_entry_r == ENTRY_BITS'(s2_sb_r);
  assign s2_spare = !s2_good && s2_entry_r[ENTRY_BITS-1:BLOCK_W] == '0
      && s2_entry_r[BLOCK_W-1:0] >= FIRST_SPARE;
  assign s2_present = s2_valid_r && !s2_spare_row_r && (s2_good || s2_spare);
  assign s2_bad_spare = s2_spare_row_r && s2_entry_r == 16'hFFFF;

  always_comb begin
    s2_job_ppa = s2_ppa_r;
    s2_job_ppa.block = s2_entry_r[BLOCK_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sb_blocks_r <= '0;
    end else if (s2_valid_r) begin
      sb_blocks_r <= s2_last_r ? '0 : sb_blocks_r + BLOCKS_W'(s2_present);
    end
  end

  assign job_push = '{sb: s2_sb_r, ppa: s2_job_ppa};

  mft_fifo #(
      .WIDTH($bits(erase_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_present),
      .o_ready(job_push_ready),
      .i_data (job_push),
      .o_valid(o_job_valid),
      .i_ready(i_job_ready),
      .o_data (job_out),
      .o_count(job_count),
      .o_empty(),
      .o_full ()
  );

  assign o_job = '{
          cls: CLS_ERASE,
          op: NOP_ERASE,
          ppa: job_out.ppa,
          handle: '0,
          group: '0,
          ctx: SCHED_CTX_W'(job_out.sb)
      };

  assign post_data = '{sb: s2_sb_r, blocks: sb_blocks_r + BLOCKS_W'(s2_present)};

  mft_fifo #(
      .WIDTH($bits(post_t)),
      .DEPTH(POST_DEPTH)
  ) u_post_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r && s2_last_r && !s2_spare_row_r),
      .o_ready(post_push_ready),
      .i_data (post_data),
      .o_valid(o_post_valid),
      .i_ready(i_post_ready),
      .o_data (post_out),
      .o_count(post_count),
      .o_empty(),
      .o_full ()
  );

  assign o_post_sb = post_out.sb;
  assign o_post_blocks = post_out.blocks;

  // reverse spare table entry at (plane, 1,023 - block)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_spare_wr_valid <= 1'b0;
    end else begin
      o_spare_wr_valid <= s2_valid_r && (s2_spare_row_r ? s2_bad_spare : s2_spare);
    end
  end

  always_ff @(posedge i_clk) begin
    o_spare_wr_plane <= {s2_ppa_r.channel, s2_ppa_r.die, s2_ppa_r.plane};
    o_spare_wr_index <= s2_spare_row_r ? SPARE_W'(~s2_sb_r) : SPARE_W'(~s2_entry_r[BLOCK_W-1:0]);
    o_spare_wr_used  <= 1'b1;
    o_spare_wr_sb    <= s2_spare_row_r ? '0 : s2_sb_r;
  end

  assign o_active = rd_active_r || gen_active_r || s1_valid_r || s2_valid_r || o_job_valid
      || o_post_valid;
  assign o_read_error = read_error_r;

  assign unused_queue_flags = ^{job_push_ready, post_push_ready};
  assign unused_inputs = ^{i_mem_rd_rsp.tag[MEM_TAG_W-1:BUF_ADDR_W], i_cfg};

  // checks
  a_job_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_present |-> job_push_ready);
  a_post_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r && s2_last_r |-> post_push_ready);
  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd_req_valid && !i_mem_rd_req_ready |=> o_mem_rd_req_valid && $stable(
      o_mem_rd_req
  ));
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_job_valid && !i_job_ready |=> o_job_valid && $stable(
      o_job
  ));
  a_post_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_post_valid && !i_post_ready |=> o_post_valid && $stable(
      o_post_sb
  ) && $stable(
      o_post_blocks
  ));
  a_no_extra_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      buf_wr_en |-> arrived_r[rsp_addr[BUF_ADDR_W-1]] < {1'b0, beats_needed_r});
  a_read_ahead_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sb_ahead_r <= 2'd2);
  a_walk_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gen_go |-> sb_ahead_r != '0);

endmodule
