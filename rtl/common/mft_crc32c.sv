module mft_crc32c #(
    parameter int BYTES = 12
) (
    input  logic [8*BYTES-1:0] i_data,
    output logic [       31:0] o_crc
);

  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [31:0] CRC_PRESET = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  function automatic logic [31:0] crc32c(input logic [8*BYTES-1:0] data);
    logic [31:0] crc;
    crc = CRC_PRESET;
    for (int i = 0; i < 8 * BYTES; i++) begin
      crc = (crc >> 1) ^ ({32{crc[0] ^ data[i]}} & POLY_REFLECTED);
    end
    return crc ^ CRC_XOR_OUT;
  endfunction

  assign o_crc = crc32c(i_data);

  // checks
  initial begin
    assert (BYTES >= 1)
    else $error("mft_crc32c: BYTES must be at least 1");
  end

endmodule
