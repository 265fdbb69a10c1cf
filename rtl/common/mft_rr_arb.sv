module mft_rr_arb #(
    parameter int N = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [    N-1:0] i_req,
    input  logic             i_advance,
    output logic [    N-1:0] o_gnt,
    output logic [IDX_W-1:0] o_gnt_idx
);

  // mask_r marks the requesters at or after the search start
  logic [N-1:0] mask_r;
  logic [N-1:0] mask_nxt;
  logic [N-1:0] masked_req;
  logic [N-1:0] gnt_masked;
  logic [N-1:0] gnt_unmasked;
  logic [N-1:0] gnt;
  logic [IDX_W-1:0] gnt_idx;

  assign masked_req = i_req & mask_r;

  // lowest set bit of each half
  always_comb begin
    gnt_masked   = '0;
    gnt_unmasked = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        gnt_masked = '0;
        gnt_masked[i] = 1'b1;
      end
      if (i_req[i]) begin
        gnt_unmasked = '0;
        gnt_unmasked[i] = 1'b1;
      end
    end
    gnt = (masked_req != '0) ? gnt_masked : gnt_unmasked;
  end

  always_comb begin
    gnt_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | IDX_W'(unsigned'(i));
      end
    end
  end

  // requesters above the granted one lead the next search
  always_comb begin
    mask_nxt = mask_r;
    if (i_advance && gnt != '0) begin
      mask_nxt = ~(gnt | (gnt - 1'b1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_r <= '1;
    end else begin
      mask_r <= mask_nxt;
    end
  end

  assign o_gnt = gnt;
  assign o_gnt_idx = gnt_idx;

  // The grant checks form one property, because the simulator pays for every assertion of every
  // arbiter on every cycle.
  a_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_gnt
  ) && (o_gnt & ~i_req) == '0 && (i_req != '0) == (o_gnt != '0) &&
      (o_gnt == '0 || o_gnt[o_gnt_idx]));

  // a held request is granted within N accepted grants
  localparam logic [IDX_W:0] WAIT_LIMIT = (IDX_W + 1)'(N);

  logic [N-1:0][IDX_W:0] wait_count_r;
  logic [N-1:0] overdue;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < N; r++) begin
      if (!i_rst_n || !i_req[r] || (i_advance && o_gnt[r])) begin
        wait_count_r[r] <= '0;
      end else if (i_advance && o_gnt != '0) begin
        wait_count_r[r] <= wait_count_r[r] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int r = 0; r < N; r++) begin
      overdue[r] = wait_count_r[r] >= WAIT_LIMIT;
    end
  end

  a_fair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) overdue == '0)
  else $error("requests %b waited %0d or more accepted grants", overdue, N);

endmodule
