module mft_cover_place_super (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_switch_hot,
    input logic i_switch_cold,
    input logic i_host_at_reserve,
    input logic i_replace_at_reserve
);

  c_switch_hot :
  cover property (@(posedge i_clk) i_rst_n && i_switch_hot);
  c_switch_cold :
  cover property (@(posedge i_clk) i_rst_n && i_switch_cold);
  c_host_at_reserve :
  cover property (@(posedge i_clk) i_rst_n && i_host_at_reserve);
  c_replace_at_reserve :
  cover property (@(posedge i_clk) i_rst_n && i_replace_at_reserve);

endmodule
