module common_crc32c_tb (
    input  logic [ 8*1-1:0] i_data_1,
    input  logic [ 8*9-1:0] i_data_9,
    input  logic [8*12-1:0] i_data_12,
    input  logic [8*32-1:0] i_data_32,
    output logic [    31:0] o_crc_1,
    output logic [    31:0] o_crc_9,
    output logic [    31:0] o_crc_12,
    output logic [    31:0] o_crc_32
);

  mft_crc32c #(
      .BYTES(1)
  ) u_crc_1 (
      .i_data(i_data_1),
      .o_crc (o_crc_1)
  );

  mft_crc32c #(
      .BYTES(9)
  ) u_crc_9 (
      .i_data(i_data_9),
      .o_crc (o_crc_9)
  );

  mft_crc32c u_crc_12 (
      .i_data(i_data_12),
      .o_crc (o_crc_12)
  );

  mft_crc32c #(
      .BYTES(32)
  ) u_crc_32 (
      .i_data(i_data_32),
      .o_crc (o_crc_32)
  );

endmodule
