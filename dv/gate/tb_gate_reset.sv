module tb_gate_reset;
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned IDLE_CYCLES = 200;
  localparam time HALF_PERIOD = 1562ps;

  logic clk;
  logic rst_n;

  logic cmd_ready;
  logic cpl_valid;
  logic hal_ready;
  logic hfree_valid;
  logic axi_arvalid;
  logic axi_rready;
  logic axi_awvalid;
  logic axi_wvalid;
  logic axi_bready;
  logic [NUM_CHANNELS-1:0] ch_op_valid;
  logic [NUM_CHANNELS-1:0] ch_cpl_ready;
  logic axil_awready;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_arready;
  logic axil_rvalid;
  logic irq;

  // Every input is idle and known, so any unknown control output comes from the netlist itself.
  mft_top dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_axi_rst_n   (rst_n),
      .i_cmd_valid   (1'b0),
      .o_cmd_ready   (cmd_ready),
      .i_cmd         ('0),
      .o_cpl_valid   (cpl_valid),
      .i_cpl_ready   (1'b1),
      .o_cpl         (),
      .i_hal_valid   (1'b0),
      .o_hal_ready   (hal_ready),
      .i_hal_handle  ('0),
      .o_hfree_valid (hfree_valid),
      .i_hfree_ready (1'b1),
      .o_hfree_handle(),
      .o_axi_arvalid (axi_arvalid),
      .i_axi_arready (1'b1),
      .o_axi_araddr  (),
      .o_axi_arid    (),
      .o_axi_arlen   (),
      .o_axi_arsize  (),
      .o_axi_arburst (),
      .i_axi_rvalid  (1'b0),
      .o_axi_rready  (axi_rready),
      .i_axi_rdata   ('0),
      .i_axi_rid     ('0),
      .i_axi_rresp   ('0),
      .i_axi_rlast   (1'b0),
      .o_axi_awvalid (axi_awvalid),
      .i_axi_awready (1'b1),
      .o_axi_awaddr  (),
      .o_axi_awid    (),
      .o_axi_awlen   (),
      .o_axi_awsize  (),
      .o_axi_awburst (),
      .o_axi_wvalid  (axi_wvalid),
      .i_axi_wready  (1'b1),
      .o_axi_wdata   (),
      .o_axi_wstrb   (),
      .o_axi_wlast   (),
      .i_axi_bvalid  (1'b0),
      .o_axi_bready  (axi_bready),
      .i_axi_bid     ('0),
      .i_axi_bresp   ('0),
      .o_ch_op_valid (ch_op_valid),
      .i_ch_op_ready ('1),
      .o_ch_op       (),
      .i_ch_cpl_valid('0),
      .o_ch_cpl_ready(ch_cpl_ready),
      .i_ch_cpl      ('0),
      .i_axil_awvalid(1'b0),
      .o_axil_awready(axil_awready),
      .i_axil_awaddr ('0),
      .i_axil_wvalid (1'b0),
      .o_axil_wready (axil_wready),
      .i_axil_wdata  ('0),
      .i_axil_wstrb  ('0),
      .o_axil_bvalid (axil_bvalid),
      .i_axil_bready (1'b1),
      .o_axil_bresp  (),
      .i_axil_arvalid(1'b0),
      .o_axil_arready(axil_arready),
      .i_axil_araddr ('0),
      .o_axil_rvalid (axil_rvalid),
      .i_axil_rready (1'b1),
      .o_axil_rdata  (),
      .o_axil_rresp  (),
      .o_irq         (irq)
  );

  wire [NUM_CHANNELS*2+17-1:0] control = {
    cmd_ready,
    cpl_valid,
    hal_ready,
    hfree_valid,
    axi_arvalid,
    axi_rready,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    ch_op_valid,
    ch_cpl_ready,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    irq
  };

  // valid and ready outputs, without the interrupt
  wire [NUM_CHANNELS*2+16-1:0] handshakes = control[$bits(control)-1:1];

  int unsigned errors;

  task automatic show(input string when);
    $display("%s: cmd_ready %b cpl_valid %b hal_ready %b hfree_valid %b", when, cmd_ready, cpl_valid,
             hal_ready, hfree_valid);
    $display("%s: axi arvalid %b rready %b awvalid %b wvalid %b bready %b", when, axi_arvalid,
             axi_rready, axi_awvalid, axi_wvalid, axi_bready);
    $display("%s: ch_op_valid %b ch_cpl_ready %b", when, ch_op_valid, ch_cpl_ready);
    $display("%s: axil awready %b wready %b bvalid %b arready %b rvalid %b irq %b", when,
             axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq);
  endtask

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  initial begin
    errors = 0;
    rst_n  = 1'b0;

    // in reset
    // The first edge clears the registers, so checks start after it.
    @(posedge clk);
    for (int cycle = 1; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (handshakes !== '0) begin
        errors++;
        show($sformatf("reset cycle %0d", cycle));
        $error("a valid or ready output is not low in reset");
      end
      @(posedge clk);
    end

    // after reset
    @(negedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < IDLE_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        errors++;
        show($sformatf("cycle %0d after reset", cycle));
        $error("a control output is unknown after reset");
      end
      if (cycle > 0 && (axi_rready !== 1'b1 || axi_bready !== 1'b1 || ch_cpl_ready !== '1)) begin
        errors++;
        show($sformatf("cycle %0d after reset", cycle));
        $error("a response ready is not high after reset");
      end
      if (errors > 10) break;
    end

    if (errors == 0) begin
      $display("gate: every control output known in reset and for %0d cycles after it", IDLE_CYCLES);
    end
    $finish;
  end
endmodule
