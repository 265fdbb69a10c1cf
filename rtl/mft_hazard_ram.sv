module mft_hazard_ram #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 1024,
    parameter  int BANKS   = 8,
    parameter  int SLOTS   = 8,
    parameter  int LATENCY = 2,
    localparam int ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,

    input logic              i_wr_en,
    input logic [ADDR_W-1:0] i_wr_addr,
    input logic [ WIDTH-1:0] i_wr_data,

    output logic o_hold
);

  localparam int USED_BANKS = (BANKS < DEPTH) ? BANKS : DEPTH;
  localparam int BANK_W = (USED_BANKS > 1) ? $clog2(USED_BANKS) : 1;
  localparam int BANK_SHIFT = (USED_BANKS > 1) ? BANK_W : 0;
  localparam int BANK_DEPTH = DEPTH / USED_BANKS;
  localparam int BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam bit CAN_FILL = DEPTH + LATENCY >= SLOTS;
  localparam int USED_SLOTS = CAN_FILL ? SLOTS : DEPTH;
  localparam int SLOT_W = (USED_SLOTS > 1) ? $clog2(USED_SLOTS) : 1;
  localparam int COUNT_W = $clog2(USED_SLOTS + 1);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // The bank is the whole address folded onto the bank bits, so that strided indices (such as
  // buckets of LBAs eight apart) still spread over the banks. The row is the address above the
  // bank bits, which keeps the mapping one to one.
  function automatic bank_t bank_of(input logic [ADDR_W-1:0] addr);
    bank_t bank;
    bank = '0;
    for (int i = 0; i < ADDR_W; i++) begin
      bank[i%BANK_W] = bank[i%BANK_W] ^ addr[i];
    end
    return (USED_BANKS > 1) ? bank : '0;
  endfunction

  // write buffer
  logic [USED_SLOTS-1:0] slot_valid_r;
  logic [ADDR_W-1:0] slot_addr_r[USED_SLOTS];
  logic [WIDTH-1:0] slot_data_r[USED_SLOTS];
  logic [COUNT_W-1:0] slot_count;

  always_comb begin
    slot_count = '0;
    for (int s = 0; s < USED_SLOTS; s++) begin
      slot_count = slot_count + COUNT_W'(slot_valid_r[s]);
    end
  end

  // The writer may still have LATENCY writes in flight when it sees the hold, and each of them
  // can take a slot. A small RAM gets one slot per address and never holds, since an address is
  // buffered at most once.
  assign o_hold = CAN_FILL && 32'(slot_count) + LATENCY >= SLOTS;

  // slot lookups
  bank_t rd_bank;
  bank_t wr_bank;
  logic [USED_SLOTS-1:0] rd_match;
  logic [USED_SLOTS-1:0] wr_match;
  logic [USED_SLOTS-1:0] slot_free;
  logic [SLOT_W-1:0] wr_slot;
  logic [SLOT_W-1:0] free_slot;
  logic wr_hit;
  logic free_any;

  assign rd_bank = bank_of(i_rd_addr);
  assign wr_bank = bank_of(i_wr_addr);

  bank_t slot_bank[USED_SLOTS];

  for (genvar s = 0; s < USED_SLOTS; s++) begin : g_slot_bank
    assign slot_bank[s] = bank_of(slot_addr_r[s]);
  end

  always_comb begin
    rd_match  = '0;
    wr_match  = '0;
    wr_slot   = '0;
    free_slot = '0;
    for (int s = USED_SLOTS - 1; s >= 0; s--) begin
      rd_match[s]  = slot_valid_r[s] && slot_addr_r[s] == i_rd_addr;
      wr_match[s]  = slot_valid_r[s] && slot_addr_r[s] == i_wr_addr;
      slot_free[s] = !slot_valid_r[s];
      if (wr_match[s]) begin
        wr_slot = SLOT_W'(s);
      end
      if (slot_free[s]) begin
        free_slot = SLOT_W'(s);
      end
    end
    wr_hit   = wr_match != '0;
    free_any = slot_free != '0;
  end

  // bank access
  logic [USED_BANKS-1:0] bank_read;
  logic [USED_BANKS-1:0] bank_drain;
  logic [USED_BANKS-1:0][SLOT_W-1:0] bank_drain_slot;
  logic [USED_BANKS-1:0] bank_direct;
  logic [USED_SLOTS-1:0] slot_drain;
  logic wr_direct;
  logic wr_buffer;

  always_comb begin
    slot_drain = '0;
    wr_direct  = 1'b0;
    for (int b = 0; b < USED_BANKS; b++) begin
      bank_read[b] = i_rd_en && rd_bank == bank_t'(b);
      bank_drain[b] = 1'b0;
      bank_drain_slot[b] = '0;
      for (int s = USED_SLOTS - 1; s >= 0; s--) begin
        if (slot_valid_r[s] && slot_bank[s] == bank_t'(b)) begin
          bank_drain[b] = !bank_read[b];
          bank_drain_slot[b] = SLOT_W'(s);
        end
      end
      if (bank_drain[b]) begin
        slot_drain[bank_drain_slot[b]] = 1'b1;
      end

      // a direct write is safe only while the bank holds nothing older in the buffer
      bank_direct[b] = i_wr_en && !wr_hit && wr_bank == bank_t'(b) && !bank_read[b] &&
          !bank_drain[b];
      if (bank_direct[b]) begin
        wr_direct = 1'b1;
      end
    end
    wr_buffer = i_wr_en && !wr_direct;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= '0;
    end else begin
      slot_valid_r <= slot_valid_r & ~slot_drain;
      if (wr_buffer) begin
        slot_valid_r[wr_hit?wr_slot : free_slot] <= 1'b1;
      end
    end
  end

  // A write that finds its address buffered overwrites that slot, even while the slot drains,
  // so the buffer never holds two values of one address.
  always_ff @(posedge i_clk) begin
    if (wr_buffer) begin
      slot_addr_r[wr_hit?wr_slot : free_slot] <= i_wr_addr;
      slot_data_r[wr_hit?wr_slot : free_slot] <= i_wr_data;
    end
  end

  // banks
  logic [WIDTH-1:0] bank_rdata[USED_BANKS];

  for (genvar b = 0; b < USED_BANKS; b++) begin : g_bank
    logic                   write;
    bank_addr_t             addr;
    logic       [WIDTH-1:0] wdata;

    assign write = bank_drain[b] || bank_direct[b];
    logic [ADDR_W-1:0] full_addr;

    assign full_addr = bank_read[b] ? i_rd_addr :
        bank_drain[b] ? slot_addr_r[bank_drain_slot[b]] : i_wr_addr;
    assign addr = bank_addr_t'(32'(full_addr) >> BANK_SHIFT);
    assign wdata = bank_drain[b] ? slot_data_r[bank_drain_slot[b]] : i_wr_data;

    mft_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(BANK_DEPTH)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_read[b] || write),
        .i_we   (!bank_read[b]),
        .i_addr (addr),
        .i_wdata(wdata),
        .o_rdata(bank_rdata[b])
    );
  end

  // read data
  bank_t rd_bank_r;
  logic [USED_SLOTS-1:0] rd_match_r;
  logic [WIDTH-1:0] rd_slot_data;

  // A buffered slot that matched the read cannot drain in that cycle, because its bank is being
  // read, so it still holds the address one cycle later. A write of that cycle may have updated
  // it, which every caller forwards anyway.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_bank_r  <= rd_bank;
      rd_match_r <= rd_match;
    end
  end

  always_comb begin
    rd_slot_data = '0;
    for (int s = 0; s < USED_SLOTS; s++) begin
      rd_slot_data = rd_slot_data | ({WIDTH{rd_match_r[s]}} & slot_data_r[s]);
    end
  end

  assign o_rd_data = (rd_match_r != '0) ? rd_slot_data : bank_rdata[rd_bank_r];

  // checks
  initial begin
    assert (DEPTH % USED_BANKS == 0 && (USED_BANKS & (USED_BANKS - 1)) == 0)
    else $error("mft_hazard_ram: DEPTH must split evenly into a power of two of banks");
    assert (SLOTS > LATENCY)
    else $error("mft_hazard_ram: SLOTS must exceed LATENCY");
  end

`ifndef FORMAL
  a_slot_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_buffer && !wr_hit |-> free_any);
  a_one_buffered_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      wr_match
  ) && $onehot0(
      rd_match
  ));
`endif

endmodule
