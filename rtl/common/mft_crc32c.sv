module mft_crc32c #(
    parameter int BYTES = 12
) (
    input  logic [8*BYTES-1:0] i_data,
    output logic [       31:0] o_crc
);

  localparam int DATA_W = 8 * BYTES;
  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [31:0] CRC_PRESET = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  typedef logic [DATA_W-1:0] row_t;

  function automatic logic [31:0] crc_serial(input row_t data);
    logic [31:0] crc;
    crc = CRC_PRESET;
    for (int i = 0; i < DATA_W; i++) begin
      crc = (crc >> 1) ^ ({32{crc[0] ^ data[i]}} & POLY_REFLECTED);
    end
    return crc ^ CRC_XOR_OUT;
  endfunction

  // The CRC is affine in the data, so each output bit is a constant plus the parity of the data
  // bits in its row. The serial form above is evaluated only at elaboration, because synthesis
  // builds it as a chain of XOR gates as deep as the data is wide.
  function automatic row_t [31:0] crc_rows();
    row_t [31:0] rows;
    logic [31:0] column;
    for (int j = 0; j < DATA_W; j++) begin
      column = crc_serial(row_t'(1) << j) ^ crc_serial('0);
      for (int i = 0; i < 32; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  localparam row_t [31:0] ROWS = crc_rows();
  localparam logic [31:0] CRC_ZERO = crc_serial('0);

  always_comb begin
    for (int i = 0; i < 32; i++) begin
      o_crc[i] = CRC_ZERO[i] ^ (^(i_data & ROWS[i]));
    end
  end

  // checks
  initial begin
    assert (BYTES >= 1)
    else $error("mft_crc32c: BYTES must be at least 1");
  end

endmodule
