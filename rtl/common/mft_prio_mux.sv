module mft_prio_mux #(
    parameter int N = 2,
    parameter int WIDTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [    N-1:0] i_valid,
    output logic [    N-1:0] o_ready,
    input  logic [WIDTH-1:0] i_data [N],

    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // lowest requester wins, grant held while its request waits
  logic [N-1:0] grant;
  logic [N-1:0] hold_r;

  assign grant = hold_r != '0 ? hold_r : i_valid & (~i_valid + 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
    end else begin
      hold_r <= o_valid && !i_ready ? grant : '0;
    end
  end

  always_comb begin
    o_data = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        o_data = i_data[i];
      end
    end
  end

  assign o_valid = i_valid != '0;
  assign o_ready = grant & {N{i_ready}};

  // checks
  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

endmodule
