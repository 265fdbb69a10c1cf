// Port shell of the engine. The harness is read with its assertions, the engine without its
// concurrent checks, which the formal front end does not take, and the engine replaces this
// shell before the proof.
(* blackbox *)
module xlate_dut
  import mft_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input mft_cfg_t i_cfg,

    // translation requests and responses, indexed by xlate_client_e
    input  logic       [NUM_XC-1:0] i_xreq_valid,
    output logic       [NUM_XC-1:0] o_xreq_ready,
    input  xlate_req_t [NUM_XC-1:0] i_xreq,
    output logic       [NUM_XC-1:0] o_xrsp_valid,
    output xlate_rsp_t [NUM_XC-1:0] o_xrsp,

    // applied changes
    output logic          o_result_valid,
    input  logic          i_result_ready,
    output xlate_result_t o_result,

    // table memory
    output logic        o_mem_rd_req_valid,
    input  logic        i_mem_rd_req_ready,
    output mem_rd_req_t o_mem_rd_req,
    input  logic        i_mem_rd_rsp_valid,
    input  mem_rd_rsp_t i_mem_rd_rsp,
    output logic        o_mem_wr_req_valid,
    input  logic        i_mem_wr_req_ready,
    output mem_wr_req_t o_mem_wr_req,
    input  logic        i_mem_wr_rsp_valid,
    input  mem_wr_rsp_t i_mem_wr_rsp,

    // error log
    output logic       o_log_valid,
    input  logic       i_log_ready,
    output log_entry_t o_log,

    // status
    output logic o_idle
);
endmodule
