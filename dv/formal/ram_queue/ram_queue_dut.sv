// Port shell of mft_ram_queue_sp at the harness size (5 bits by 16 entries). The job replaces it
// with the RTL read without its simulation assertions, which the formal front end does not take.
(* blackbox *)
module ram_queue_dut (
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_rd_en,
    input  logic [3:0] i_rd_addr,
    output logic [4:0] o_rd_data,
    input  logic       i_wr_en,
    input  logic [3:0] i_wr_addr,
    input  logic [4:0] i_wr_data
);
endmodule
