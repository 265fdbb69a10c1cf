module mft_fork #(
    parameter int N = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_valid,
    output logic o_ready,

    output logic [N-1:0] o_valid,
    input  logic [N-1:0] i_ready
);

  // every receiver takes the transfer once, and it completes when the last one has
  logic [N-1:0] taken_r;

  assign o_valid = {N{i_valid}} & ~taken_r;
  assign o_ready = &(i_ready | taken_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      taken_r <= '0;
    end else if (i_valid && o_ready) begin
      taken_r <= '0;
    end else begin
      taken_r <= taken_r | (o_valid & i_ready);
    end
  end

endmodule
