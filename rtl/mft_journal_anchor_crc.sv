module mft_journal_anchor_crc
  import mft_pkg::*;
(
    input  logic [          31:0] i_crc,
    input  logic [AXI_DATA_W-1:0] i_data,
    output logic [          31:0] o_crc
);

  localparam int unsigned IN_W = 32 + AXI_DATA_W;
  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;

  typedef logic [IN_W-1:0] row_t;

  // one CRC-32C register step over the beat, byte 0 first, without preset or final inversion
  function automatic logic [31:0] crc_serial(input row_t value);
    logic [31:0] crc;
    crc = value[31:0];
    for (int i = 0; i < AXI_DATA_W; i++) begin
      crc = (crc >> 1) ^ ({32{crc[0] ^ value[32+i]}} & POLY_REFLECTED);
    end
    return crc;
  endfunction

  // The step is linear in the register and the data, so each output bit is the parity of the
  // input bits in its row. The serial form runs only at elaboration.
  function automatic row_t [31:0] crc_rows();
    row_t [31:0] rows;
    logic [31:0] column;
    for (int j = 0; j < IN_W; j++) begin
      column = crc_serial(row_t'(1) << j);
      for (int i = 0; i < 32; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam row_t [31:0] ROWS = crc_rows();

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      o_crc[i] = ^({i_data, i_crc} & ROWS[i]);
    end
  end

endmodule
