module mft_rebuild_remap_replay
  import mft_pkg::*;
#(
    parameter  int unsigned SPARE_SLOTS = 32,
    localparam int unsigned SPARE_W     = $clog2(SPARE_SLOTS)
) (
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    input  logic i_start,
    output logic o_busy,
    output logic o_error,

    // grown bad block and block retired records of replay
    input  logic        i_record_valid,
    output logic        o_record_ready,
    input  logic [63:0] i_record,

    // remap entry writes
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // reverse spare table
    output logic                        o_spare_wr_valid,
    output logic [DIE_ID_W+PLANE_W-1:0] o_spare_wr_plane,
    output logic [         SPARE_W-1:0] o_spare_wr_index,
    output logic                        o_spare_wr_used,
    output sb_t                         o_spare_wr_sb
);

  localparam int unsigned ENTRY_BITS = 16;
  localparam int unsigned BEAT_BYTES_W = $clog2(AXI_STRB_W);
  localparam int unsigned BEAT_ENTRIES = AXI_DATA_W / ENTRY_BITS;
  localparam logic [MEM_TAG_W-1:0] WRITE_TAG = 8'hC0;

  typedef enum logic [1:0] {
    APPLY_IDLE,
    APPLY_SEND,
    APPLY_WAIT,
    APPLY_TAKE
  } apply_state_e;

  apply_state_e state_r;
  logic error_r;
  logic [AXI_ADDR_W-1:0] remap_base_r;

  // record fields
  logic record_grown;
  logic record_no_spare;
  sb_t record_sb;
  logic [DIE_ID_W+PLANE_W-1:0] record_plane;
  logic [BLOCK_W-1:0] record_block;
  logic [ENTRY_BITS-1:0] record_entry;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic record_spare;

  mem_wr_req_t request_r;
  logic spare_due_r;

  always_ff @(posedge i_clk) begin
    remap_base_r <= i_cfg.region_base + {i_cfg.remap_page[AXI_ADDR_W-13:0], 12'd0};
  end

  assign record_grown = i_record[59:56] == 4'(JREC_GROWN_BAD);
  assign record_no_spare = !record_grown && i_record[19];
  assign record_sb = i_record[29:20];
  assign record_plane = i_record[18:10];
  assign record_block = i_record[BLOCK_W-1:0];
  assign record_entry = record_grown ? (REMAP_GROWN | ENTRY_BITS'(record_block)) :
      record_no_spare ? 16'hFFFF : ENTRY_BITS'(record_block);
  assign entry_addr = remap_base_r + AXI_ADDR_W'({record_sb, record_plane, 1'b0});

  // only a block at the top of its plane has a reverse spare table entry
  assign record_spare = !record_grown && !record_no_spare && record_block[BLOCK_W-1:SPARE_W] == '1;

  // One record at a time: the record is taken only once its write is answered, so replay, and
  // with it the scan, cannot end before DRAM holds the entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= APPLY_IDLE;
    end else begin
      case (state_r)
        APPLY_IDLE: begin
          if (i_record_valid) begin
            state_r <= APPLY_SEND;
          end
        end
        APPLY_SEND: begin
          if (i_mem_wr_req_ready) begin
            state_r <= APPLY_WAIT;
          end
        end
        APPLY_WAIT: begin
          if (i_mem_wr_rsp_valid) begin
            state_r <= APPLY_TAKE;
          end
        end
        default: state_r <= APPLY_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == APPLY_IDLE && i_record_valid) begin
      request_r.addr <= {entry_addr[AXI_ADDR_W-1:BEAT_BYTES_W], BEAT_BYTES_W'(0)};
      request_r.data <= {BEAT_ENTRIES{record_entry}};
      request_r.strb <= AXI_STRB_W'(2'b11) << entry_addr[BEAT_BYTES_W-1:0];
      request_r.tag  <= WRITE_TAG;
      spare_due_r    <= record_spare;
    end
  end

  assign o_mem_wr_req_valid = state_r == APPLY_SEND;
  assign o_mem_wr_req = request_r;
  assign o_record_ready = state_r == APPLY_TAKE;
  assign o_busy = state_r != APPLY_IDLE;

  // the spare was claimed before the cut, so it is marked used whatever the write's answer
  assign o_spare_wr_valid = state_r == APPLY_TAKE && spare_due_r;
  assign o_spare_wr_plane = record_plane;
  assign o_spare_wr_index = SPARE_W'(~record_block);
  assign o_spare_wr_used = 1'b1;
  assign o_spare_wr_sb = record_sb;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_r <= 1'b0;
    end else if (i_start) begin
      error_r <= 1'b0;
    end else if (i_mem_wr_rsp_valid && i_mem_wr_rsp.resp != AXI_RESP_OKAY) begin
      error_r <= 1'b1;
    end
  end

  assign o_error = error_r;

  logic unused_bits;
  assign unused_bits = ^{i_record[63:60], i_record[55:30], i_mem_wr_rsp.tag, i_cfg};

  // checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_wr_req_valid && !i_mem_wr_req_ready |=> o_mem_wr_req_valid && $stable(
      o_mem_wr_req
  ));
  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid && !o_record_ready |=> i_record_valid && $stable(
      i_record
  ));
  a_remap_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_record_valid |-> i_record[63:60] == JREC_ESCAPE && (record_grown
      || i_record[59:56] == 4'(JREC_RETIRED) && record_plane != JREC_PLANE_WHOLE));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mem_wr_rsp_valid |-> state_r == APPLY_WAIT);

endmodule
