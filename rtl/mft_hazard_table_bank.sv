module mft_hazard_table_bank
  import mft_pkg::*;
#(
    parameter  int  BUCKETS     = 2048,
    parameter  type lba_entry_t = logic,
    localparam int  WAYS        = 4,
    localparam int  BKT_W       = (BUCKETS > 1) ? $clog2(BUCKETS) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // candidate buckets of an LBA
    input  lba_t                  i_hash_lba,
    output logic [1:0][BKT_W-1:0] o_hash,

    // candidate buckets of the three stages
    input logic                  i_rd_en,
    input logic [1:0][BKT_W-1:0] i_rd_bucket,
    input logic [1:0][BKT_W-1:0] i_t1_bucket,
    input logic [1:0][BKT_W-1:0] i_t2_bucket,
    input lba_t                  i_lba,

    input logic       [1:0]            i_wr_en,
    input logic       [1:0][BKT_W-1:0] i_wr_bucket,
    input lba_entry_t [1:0][ WAYS-1:0] i_wr_data,

    // third stage buckets and their compare
    output lba_entry_t [     1:0][WAYS-1:0] o_bucket,
    output logic       [WAYS-1:0]           o_hit0,
    output logic       [WAYS-1:0]           o_hit1,
    output logic       [     2:0]           o_used0,
    output logic       [     2:0]           o_used1,
    output logic       [     1:0]           o_hit_way,
    output logic                            o_hit_bank,
    output logic       [     1:0]           o_free_way0,
    output logic       [     1:0]           o_free_way1,

    output logic o_hold
);

  typedef lba_entry_t [WAYS-1:0] bucket_t;

  localparam int BUCKET_W = $bits(bucket_t);

  function automatic logic [2:0] ways_used(input bucket_t bucket);
    logic [2:0] n;
    n = '0;
    for (int w = 0; w < WAYS; w++) begin
      n = n + 3'(bucket[w].valid);
    end
    return n;
  endfunction

  // hashes
  function automatic logic [BKT_W-1:0] hash_first(input lba_t lba);
    logic [BKT_W-1:0] h;
    h = '0;
    for (int i = 0; i < LBA_W; i++) begin
      h[i%BKT_W] = h[i%BKT_W] ^ lba[i];
    end
    return h & BKT_W'(BUCKETS - 1);
  endfunction

  function automatic logic [BKT_W-1:0] hash_second(input lba_t lba);
    lba_t mixed;
    logic [BKT_W-1:0] h;
    mixed = lba ^ {lba[18:0], lba[31:19]} ^ (lba >> 7) ^ {lba[4:0], lba[31:5]};
    h = '0;
    for (int i = 0; i < LBA_W; i++) begin
      h[(LBA_W-1-i)%BKT_W] = h[(LBA_W-1-i)%BKT_W] ^ mixed[i];
    end
    return h & BKT_W'(BUCKETS - 1);
  endfunction

  assign o_hash[0] = hash_first(i_hash_lba);
  assign o_hash[1] = hash_second(i_hash_lba);

  bucket_t [1:0] bank_rdata;
  bucket_t [1:0] bank_t1;
  bucket_t [1:0] bank_t2_r;
  bucket_t [1:0] bank_t2;
  logic    [1:0] last_wr_valid_r;
  logic    [1:0][BKT_W-1:0] last_wr_addr_r;
  bucket_t [1:0] last_wr_data_r;
  logic    [1:0] bank_hold;

  // bucket banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    mft_hazard_ram #(
        .WIDTH  (BUCKET_W),
        .DEPTH  (BUCKETS),
        .BANKS  (8),
        .SLOTS  (8),
        .LATENCY(2)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_rd_en  (i_rd_en),
        .i_rd_addr(i_rd_bucket[b]),
        .o_rd_data(bank_rdata[b]),
        .i_wr_en  (i_wr_en[b]),
        .i_wr_addr(i_wr_bucket[b]),
        .i_wr_data(i_wr_data[b]),
        .o_hold   (bank_hold[b])
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_wr_valid_r[b] <= 1'b0;
      end else begin
        last_wr_valid_r[b] <= i_wr_en[b];
      end
    end

    always_ff @(posedge i_clk) begin
      last_wr_addr_r[b] <= i_wr_bucket[b];
      last_wr_data_r[b] <= i_wr_data[b];
    end

    // each stage folds in the write that its read missed
    always_comb begin
      bank_t1[b] = bank_rdata[b];
      if (last_wr_valid_r[b] && last_wr_addr_r[b] == i_t1_bucket[b]) begin
        bank_t1[b] = last_wr_data_r[b];
      end
      bank_t2[b] = bank_t2_r[b];
      if (last_wr_valid_r[b] && last_wr_addr_r[b] == i_t2_bucket[b]) begin
        bank_t2[b] = last_wr_data_r[b];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bank_t2_r <= bank_t1;
  end

  assign o_bucket = bank_t2;
  assign o_hold   = bank_hold != '0;

  // way compare
  logic [WAYS-1:0] free0;
  logic [WAYS-1:0] free1;

  always_comb begin
    o_hit0 = '0;
    o_hit1 = '0;
    free0  = '0;
    free1  = '0;
    for (int w = 0; w < WAYS; w++) begin
      o_hit0[w] = bank_t2[0][w].valid && bank_t2[0][w].lba == i_lba;
      o_hit1[w] = bank_t2[1][w].valid && bank_t2[1][w].lba == i_lba;
      free0[w]  = !bank_t2[0][w].valid;
      free1[w]  = !bank_t2[1][w].valid;
    end
    o_used0 = ways_used(bank_t2[0]);
    o_used1 = ways_used(bank_t2[1]);
  end

  always_comb begin
    o_hit_way   = '0;
    o_hit_bank  = 1'b0;
    o_free_way0 = '0;
    o_free_way1 = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (o_hit0[w]) begin
        o_hit_way  = 2'(w);
        o_hit_bank = 1'b0;
      end
      if (free0[w]) begin
        o_free_way0 = 2'(w);
      end
      if (free1[w]) begin
        o_free_way1 = 2'(w);
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (o_hit1[w]) begin
        o_hit_way  = 2'(w);
        o_hit_bank = 1'b1;
      end
    end
  end

endmodule
