module mft_blkmgr_locate
  import mft_pkg::*;
#(
    parameter  int unsigned SPARE_SLOTS = 32,
    localparam int unsigned SPARE_W     = $clog2(SPARE_SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // clearing sweep
    input logic                                      i_sweep,
    input logic                                      i_sweep_table,
    input logic [$clog2(NUM_PLANES*SPARE_SLOTS)-1:0] i_sweep_addr,

    // translation results
    input  logic          i_result_valid,
    output logic          o_result_ready,
    input  xlate_result_t i_result,
    input  logic          i_hold,

    // decoded results towards the valid counts
    output logic o_count_valid,
    output lba_t o_count_lba,
    output logic o_count_walk,
    output logic o_count_poisoned,
    output logic o_count_old_mapped,
    output sb_t  o_count_old_sb,
    output logic o_count_new_mapped,
    output sb_t  o_count_new_sb,

    // superblock of a physical address
    input  logic     i_sbinfo_req_valid,
    output logic     o_sbinfo_req_ready,
    input  ppa_t     i_sbinfo_req,
    output logic     o_sbinfo_rsp_valid,
    output sb_info_t o_sbinfo_rsp,

    // open stamps
    input logic i_open_valid,
    input sb_t  i_open_sb,
    input seq_t i_open_stamp,

    // reverse spare table writes
    input logic                        i_spare_wr_valid,
    input logic [DIE_ID_W+PLANE_W-1:0] i_spare_wr_plane,
    input logic [         SPARE_W-1:0] i_spare_wr_index,
    input logic                        i_spare_wr_used,
    input sb_t                         i_spare_wr_sb,

    // snapshot reads of the open stamps, only in cycles without an info read
    input  logic i_snap_rd,
    input  sb_t  i_snap_sb,
    output logic o_snap_free,
    output seq_t o_snap_open_stamp
);

  localparam int unsigned REVERSE_DEPTH = NUM_PLANES * SPARE_SLOTS;
  localparam int unsigned REVERSE_ADDR_W = $clog2(REVERSE_DEPTH);

  typedef struct packed {
    logic used;
    sb_t  sb;
  } spare_entry_t;

  // address decode result of one ppa
  typedef struct packed {
    logic                      mapped;
    logic                      direct;
    logic                      spare;
    sb_t                       sb;
    logic [REVERSE_ADDR_W-1:0] reverse_addr;
  } decode_t;

  function automatic decode_t decode(input logic [ENTRY_W-1:SLOT_W] slot_page,
                                     input logic [SB_W:0] superblocks);
    decode_t d;
    logic [CHANNEL_W-1:0] channel;
    logic [DIE_W-1:0] die;
    logic [PLANE_W-1:0] plane;
    logic [BLOCK_W-1:0] block;
    logic [PAGE_W-1:0] page;
    logic [BLOCK_W-1:0] spare_index;
    {channel, die, plane, block, page} = slot_page;
    spare_index = BLOCK_W'(BLOCKS_PER_PLANE - 1) - block;
    d.mapped = page != PAGE_MARKER;
    d.direct = {1'b0, block} < superblocks;
    d.spare = !d.direct && (spare_index < BLOCK_W'(SPARE_SLOTS));
    d.sb = block;
    d.reverse_addr = {channel, die, plane, spare_index[SPARE_W-1:0]};
    return d;
  endfunction

  // reverse spare table, one read a cycle shared by results and info requests
  logic reverse_rd_en;
  logic [REVERSE_ADDR_W-1:0] reverse_rd_addr;
  spare_entry_t reverse_rd_data;
  logic reverse_wr_en;
  logic [REVERSE_ADDR_W-1:0] reverse_wr_addr;
  spare_entry_t reverse_wr_data;

  assign reverse_wr_en   = i_sweep || i_spare_wr_valid;
  assign reverse_wr_addr = i_sweep ? i_sweep_addr : {i_spare_wr_plane, i_spare_wr_index};
  assign reverse_wr_data = i_sweep ? '0 : {i_spare_wr_used, i_spare_wr_sb};

  mft_ram_1r1w #(
      .WIDTH($bits(spare_entry_t)),
      .DEPTH(REVERSE_DEPTH)
  ) u_reverse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (reverse_rd_en),
      .i_rd_addr(reverse_rd_addr),
      .o_rd_data(reverse_rd_data),
      .i_wr_en  (reverse_wr_en),
      .i_wr_addr(reverse_wr_addr),
      .i_wr_data(reverse_wr_data)
  );

  // result stream: decode stage with spare lookups
  logic res_valid_r;
  lba_t res_lba_r;
  logic res_walk_r;
  logic res_rebuild_r;
  logic res_poisoned_r;
  decode_t res_old_r;
  decode_t res_new_r;
  logic res_old_wait_r;
  logic res_new_wait_r;
  logic res_lookup_r;
  logic res_lookup_new_r;
  logic res_done;
  logic res_advance;
  decode_t res_old_in;
  decode_t res_new_in;
  logic res_grant;

  // info requests: decode stage
  logic info_valid_r;
  decode_t info_r;
  logic info_wait_r;
  logic info_lookup_r;
  logic info_done;
  logic info_advance;
  logic info_grant;
  decode_t info_in;

  assign info_in = decode(i_sbinfo_req[ENTRY_W-1:SLOT_W], i_cfg.superblocks);

  assign res_old_in = decode(i_result.old_entry[ENTRY_W-1:SLOT_W], i_cfg.superblocks);
  assign res_new_in = decode(i_result.new_entry[ENTRY_W-1:SLOT_W], i_cfg.superblocks);
  assign res_done = res_valid_r && !res_old_wait_r && !res_new_wait_r && !res_lookup_r;
  assign res_advance = res_done && !i_hold;
  assign o_result_ready = !i_sweep && (!res_valid_r || res_advance);

  assign info_done = info_valid_r && !info_wait_r && !info_lookup_r;
  assign info_advance = info_done;
  assign o_sbinfo_req_ready = !i_sweep && (!info_valid_r || info_advance);

  // a lookup is granted only when no earlier read is being returned to the same stage
  assign res_grant = res_valid_r && !res_lookup_r && (res_old_wait_r || res_new_wait_r);
  assign info_grant = !res_grant && info_valid_r && !info_lookup_r && info_wait_r;
  assign reverse_rd_en = res_grant || info_grant;
  assign reverse_rd_addr = res_grant ? (res_old_wait_r ? res_old_r.reverse_addr : res_new_r.reverse_addr) :
      info_r.reverse_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
      res_old_wait_r <= 1'b0;
      res_new_wait_r <= 1'b0;
      res_lookup_r <= 1'b0;
      res_lookup_new_r <= 1'b0;
    end else begin
      res_lookup_r <= res_grant;
      if (res_grant) begin
        res_lookup_new_r <= !res_old_wait_r;
        if (res_old_wait_r) begin
          res_old_wait_r <= 1'b0;
        end else begin
          res_new_wait_r <= 1'b0;
        end
      end
      if (i_result_valid && o_result_ready) begin
        res_valid_r <= 1'b1;
        res_old_wait_r <= res_old_in.mapped && res_old_in.spare;
        res_new_wait_r <= res_new_in.mapped && res_new_in.spare;
      end else if (res_advance) begin
        res_valid_r <= 1'b0;
      end
    end
  end

  // The UPDATEs of a power-loss rebuild change no count. They meet counts that were never set
  // for the loaded table, and the recount that ends the rebuild sets every count.
  always_ff @(posedge i_clk) begin
    if (i_result_valid && o_result_ready) begin
      res_lba_r <= i_result.lba;
      res_walk_r <= i_result.walk;
      res_rebuild_r <= i_result.client == 3'(XC_REBUILD) && !i_result.walk;
      res_poisoned_r <= i_result.poisoned;
      res_old_r <= res_old_in;
      res_new_r <= res_new_in;
      res_old_r.mapped <= res_old_in.mapped && (res_old_in.direct || res_old_in.spare);
      res_new_r.mapped <= res_new_in.mapped && (res_new_in.direct || res_new_in.spare);
    end else if (res_lookup_r) begin
      if (res_lookup_new_r) begin
        res_new_r.sb <= reverse_rd_data.sb;
        res_new_r.mapped <= reverse_rd_data.used;
      end else begin
        res_old_r.sb <= reverse_rd_data.sb;
        res_old_r.mapped <= reverse_rd_data.used;
      end
    end
  end

  assign o_count_valid = res_advance;
  assign o_count_lba = res_lba_r;
  assign o_count_walk = res_valid_r && res_walk_r;
  assign o_count_poisoned = res_poisoned_r;
  assign o_count_old_mapped = res_old_r.mapped && !res_rebuild_r;
  assign o_count_old_sb = res_old_r.sb;
  assign o_count_new_mapped = res_new_r.mapped && !res_rebuild_r;
  assign o_count_new_sb = res_new_r.sb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_valid_r  <= 1'b0;
      info_wait_r   <= 1'b0;
      info_lookup_r <= 1'b0;
    end else begin
      info_lookup_r <= info_grant;
      if (info_grant) begin
        info_wait_r <= 1'b0;
      end
      if (i_sbinfo_req_valid && o_sbinfo_req_ready) begin
        info_valid_r <= 1'b1;
        info_wait_r  <= info_in.mapped && info_in.spare;
      end else if (info_advance) begin
        info_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sbinfo_req_valid && o_sbinfo_req_ready) begin
      info_r <= info_in;
      info_r.mapped <= info_in.mapped && (info_in.direct || info_in.spare);
    end else if (info_lookup_r) begin
      info_r.sb <= reverse_rd_data.sb;
      info_r.mapped <= reverse_rd_data.used;
    end
  end

  // open stamps
  logic stamp_wr_en;
  sb_t  stamp_wr_addr;
  seq_t stamp_wr_data;
  seq_t stamp_rd_data;
  logic info_out_valid_r;
  sb_t  info_out_sb_r;
  logic info_out_mapped_r;
  logic stamp_forward_r;
  seq_t stamp_forward_data_r;

  assign stamp_wr_en   = i_sweep_table || i_open_valid;
  assign stamp_wr_addr = i_sweep_table ? i_sweep_addr[SB_W-1:0] : i_open_sb;
  assign stamp_wr_data = i_sweep_table ? '0 : i_open_stamp;

  mft_ram_1r1w #(
      .WIDTH(SEQ_W),
      .DEPTH(NUM_SUPERBLOCKS)
  ) u_stamps (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (info_advance || i_snap_rd),
      .i_rd_addr(info_advance ? info_r.sb : i_snap_sb),
      .o_rd_data(stamp_rd_data),
      .i_wr_en  (stamp_wr_en),
      .i_wr_addr(stamp_wr_addr),
      .i_wr_data(stamp_wr_data)
  );

  // a stamp written in the cycle of its read is taken from the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_out_valid_r <= 1'b0;
    end else begin
      info_out_valid_r <= info_advance;
    end
  end

  always_ff @(posedge i_clk) begin
    if (info_advance) begin
      info_out_sb_r <= info_r.sb;
      info_out_mapped_r <= info_r.mapped;
      stamp_forward_r <= stamp_wr_en && stamp_wr_addr == info_r.sb;
      stamp_forward_data_r <= stamp_wr_data;
    end
  end

  assign o_sbinfo_rsp_valid = info_out_valid_r;
  assign o_sbinfo_rsp.sb = info_out_sb_r;
  assign o_sbinfo_rsp.open_stamp = stamp_forward_r ? stamp_forward_data_r : stamp_rd_data;
  assign o_sbinfo_rsp.mapped = info_out_mapped_r;
  assign o_snap_free = !i_sweep && !info_advance;
  assign o_snap_open_stamp = stamp_rd_data;

  logic unused_fields;
  assign unused_fields = ^{i_cfg, res_old_r.direct, res_old_r.spare, res_new_r.direct,
                           res_new_r.spare, info_r.direct, info_r.spare};

  // checks
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && !o_result_ready |=> i_result_valid && $stable(
      i_result
  ));
  a_info_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sbinfo_req_valid && !o_sbinfo_req_ready |=> i_sbinfo_req_valid && $stable(
      i_sbinfo_req
  ));
  a_walk_is_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_valid && i_result.walk |-> i_result.client == 3'(XC_REBUILD) &&
      i_result.old_entry == i_result.new_entry);
  a_one_lookup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(res_grant && info_grant));

endmodule
