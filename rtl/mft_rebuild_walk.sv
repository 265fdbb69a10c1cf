module mft_rebuild_walk
  import mft_pkg::*;
#(
    parameter  int unsigned WINDOW   = 64,
    localparam int unsigned WINDOW_W = $clog2(WINDOW),
    localparam int unsigned AHEAD_W  = WINDOW_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // control
    input  logic i_start,
    input  lba_t i_lba_end,
    output logic o_busy,
    output logic o_done,

    // translation client
    output logic       o_xreq_valid,
    input  logic       i_xreq_ready,
    output xlate_req_t o_xreq,
    input  logic       i_xrsp_valid,
    input  xlate_rsp_t i_xrsp
);

  logic busy_r;
  logic done_r;
  lba_t end_r;
  lba_t next_r;
  lba_t low_r;
  logic [AHEAD_W-1:0] ahead_r;
  logic [WINDOW-1:0] seen_r;
  logic [WINDOW_W-1:0] rsp_index;
  logic [WINDOW_W-1:0] rsp_offset;
  logic take;
  logic advance;
  logic finish;
  logic unused_rsp;

  // LBA x goes out only while x - low is below the window, where low is the lowest LBA whose
  // lookup has not responded
  assign o_xreq_valid = busy_r && (next_r != end_r) && (ahead_r < AHEAD_W'(WINDOW));
  assign o_xreq = '{
          op: XOP_LOOKUP,
          lba: next_r,
          new_entry: '0,
          expected: '0,
          cookie: XL_COOKIE_W'(next_r)
      };
  assign take = o_xreq_valid && i_xreq_ready;

  // responses come in any order, so each marks its place above low
  assign rsp_index = i_xrsp.cookie[WINDOW_W-1:0];
  assign rsp_offset = rsp_index - low_r[WINDOW_W-1:0];
  assign advance = (ahead_r != '0) && seen_r[low_r[WINDOW_W-1:0]];
  assign finish = busy_r && (next_r == end_r) && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      next_r  <= '0;
      low_r   <= '0;
      ahead_r <= '0;
      seen_r  <= '0;
    end else if (i_start) begin
      busy_r  <= 1'b1;
      done_r  <= 1'b0;
      next_r  <= '0;
      low_r   <= '0;
      ahead_r <= '0;
      seen_r  <= '0;
    end else begin
      done_r <= finish;
      if (finish) begin
        busy_r <= 1'b0;
      end
      if (take) begin
        next_r <= next_r + 1'b1;
      end
      if (advance) begin
        low_r <= low_r + 1'b1;
      end
      ahead_r <= ahead_r + AHEAD_W'(take) - AHEAD_W'(advance);
      for (int i = 0; i < WINDOW; i++) begin
        if (i_xrsp_valid && rsp_index == WINDOW_W'(i)) begin
          seen_r[i] <= 1'b1;
        end else if (advance && low_r[WINDOW_W-1:0] == WINDOW_W'(i)) begin
          seen_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      end_r <= i_lba_end;
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;

  assign unused_rsp = ^{i_xrsp.old_entry, i_xrsp.success, i_xrsp.poisoned,
                        i_xrsp.cookie[XL_COOKIE_W-1:WINDOW_W]};

  // checks
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_xreq_valid && !i_xreq_ready |=> o_xreq_valid && $stable(
      o_xreq
  ));
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> ahead_r <= AHEAD_W'(WINDOW) && next_r - low_r == 32'(ahead_r));
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_xrsp_valid |-> busy_r && !seen_r[rsp_index]
      && {1'b0, rsp_offset} < ahead_r);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

endmodule
