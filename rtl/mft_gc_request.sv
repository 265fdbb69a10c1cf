module mft_gc_request
  import mft_gc_pkg::*;
#(
    parameter int unsigned WIDTH = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests of both contexts, the policy context first
    input  logic [NUM_CTX-1:0]            i_valid,
    output logic [NUM_CTX-1:0]            o_ready,
    input  logic [NUM_CTX-1:0][WIDTH-1:0] i_data,
    output logic [NUM_CTX-1:0]            o_rsp_valid,

    // shared channel, one request outstanding
    output logic             o_req_valid,
    input  logic             i_req_ready,
    output logic [WIDTH-1:0] o_req,
    input  logic             i_rsp_valid
);

  logic busy_r;
  logic valid_r;
  logic owner_r;
  logic [WIDTH-1:0] data_r;
  logic pick;
  logic load;

  assign pick = !i_valid[CTX_POLICY];
  assign load = !busy_r && i_valid != '0;
  assign o_ready[CTX_POLICY] = !busy_r && i_valid[CTX_POLICY];
  assign o_ready[CTX_MAINT] = !busy_r && !i_valid[CTX_POLICY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      valid_r <= 1'b0;
      owner_r <= 1'b0;
    end else begin
      if (load) begin
        busy_r  <= 1'b1;
        valid_r <= 1'b1;
        owner_r <= pick;
      end else begin
        if (i_req_ready) begin
          valid_r <= 1'b0;
        end
        if (i_rsp_valid) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      data_r <= i_data[pick];
    end
  end

  assign o_req_valid = valid_r;
  assign o_req = data_r;
  assign o_rsp_valid[CTX_POLICY] = i_rsp_valid && owner_r == 1'(CTX_POLICY);
  assign o_rsp_valid[CTX_MAINT] = i_rsp_valid && owner_r == 1'(CTX_MAINT);

  // checks
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rsp_valid |-> busy_r);
  a_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_valid && !i_req_ready |=> o_req_valid && $stable(
      o_req
  ));

endmodule
