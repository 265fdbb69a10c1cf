module mft_place_walk
  import mft_pkg::*;
  import mft_place_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_start,
    input  logic  [PLANES_PER_DIE-1:0] i_mask,
    input  fill_t                      i_slots,
    input  logic                       i_step,
    output fill_t                      o_index,
    output logic  [               1:0] o_page,
    output logic  [       PLANE_W-1:0] o_plane,
    output logic  [        SLOT_W-1:0] o_slot,
    output logic                       o_last
);

  logic [PLANES_PER_DIE-1:0] mask_r;
  fill_t slots_r;
  fill_t index_r;
  logic [1:0] page_r;
  logic [PLANE_W-1:0] plane_r;
  logic [SLOT_W-1:0] slot_r;
  logic [PLANE_W:0] plane_next;

  assign plane_next = next_plane(mask_r, plane_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r  <= '0;
      slots_r <= '0;
      index_r <= '0;
      page_r  <= '0;
      plane_r <= '0;
      slot_r  <= '0;
    end else if (i_start) begin
      mask_r  <= i_mask;
      slots_r <= i_slots;
      index_r <= '0;
      page_r  <= '0;
      plane_r <= first_plane(i_mask);
      slot_r  <= '0;
    end else if (i_step) begin
      index_r <= index_r + 1'b1;
      slot_r  <= slot_r + 1'b1;
      if (slot_r == SLOT_W'(SLOTS_PER_PAGE - 1)) begin
        plane_r <= plane_next[PLANE_W-1:0];
        if (plane_next[PLANE_W]) begin
          page_r <= page_r + 1'b1;
        end
      end
    end
  end

  assign o_index = index_r;
  assign o_page  = page_r;
  assign o_plane = plane_r;
  assign o_slot  = slot_r;
  assign o_last  = index_r == slots_r - 1'b1;

  // checks
  a_step_in_group :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_step && !i_start |-> index_r < slots_r);
  a_page_in_wordline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      index_r < slots_r |-> page_r < 2'(PAGES_PER_WORDLINE));

endmodule
