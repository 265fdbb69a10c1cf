// the testbench watches only the outputs it checks
/* verilator lint_off UNUSEDSIGNAL */
module regs_tb;
  import mft_pkg::*;

  localparam int CYCLE_LIMIT = 200000;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
    bit          locked;
  } reg_spec_t;

  logic clk;
  logic rst_n;
  logic awvalid;
  logic awready;
  logic [11:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [11:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;
  mft_cfg_t cfg;
  blk_state_e state;
  logic running;
  logic format_start;
  logic format_done;
  logic rebuild_start;
  logic rebuild_done;
  logic fatal;
  logic recount_busy;
  mft_events_t events;
  sb_t sb_select;
  logic [NUM_LOG_SOURCES-1:0] log_valid;
  logic [NUM_LOG_SOURCES-1:0] log_ready;
  log_entry_t [NUM_LOG_SOURCES-1:0] log_in;

  mft_regs u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (awvalid),
      .o_axil_awready (awready),
      .i_axil_awaddr  (awaddr),
      .i_axil_wvalid  (wvalid),
      .o_axil_wready  (wready),
      .i_axil_wdata   (wdata),
      .i_axil_wstrb   (wstrb),
      .o_axil_bvalid  (bvalid),
      .i_axil_bready  (bready),
      .o_axil_bresp   (bresp),
      .i_axil_arvalid (arvalid),
      .o_axil_arready (arready),
      .i_axil_araddr  (araddr),
      .o_axil_rvalid  (rvalid),
      .i_axil_rready  (rready),
      .o_axil_rdata   (rdata),
      .o_axil_rresp   (rresp),
      .o_irq          (irq),
      .o_cfg          (cfg),
      .o_state        (state),
      .o_running      (running),
      .o_format_start (format_start),
      .i_format_done  (format_done),
      .o_rebuild_start(rebuild_start),
      .i_rebuild_done (rebuild_done),
      .i_fatal        (fatal),
      .i_recount_busy (recount_busy),
      .o_sb_select    (sb_select),
      .i_sb_valid     (17'(sb_select) + 17'd5),
      .i_sb_erases    (20'(sb_select) + 20'd9),
      .i_sb_state     (3'(sb_select)),
      .i_sb_stream    (2'(sb_select)),
      .i_events       (events),
      .i_log_valid    (log_valid),
      .o_log_ready    (log_ready),
      .i_log          (log_in)
  );

  // the left-out features in a second instance
  logic lean_arready;
  logic lean_rvalid;
  logic [31:0] lean_rdata;
  logic lean_awready;
  logic lean_bvalid;

  mft_regs #(
      .HOT_COLD    (1'b0),
      .READ_DISTURB(1'b0)
  ) u_lean (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_axil_awvalid (awvalid),
      .o_axil_awready (lean_awready),
      .i_axil_awaddr  (awaddr),
      .i_axil_wvalid  (wvalid),
      .o_axil_wready  (),
      .i_axil_wdata   (wdata),
      .i_axil_wstrb   (wstrb),
      .o_axil_bvalid  (lean_bvalid),
      .i_axil_bready  (bready),
      .o_axil_bresp   (),
      .i_axil_arvalid (arvalid),
      .o_axil_arready (lean_arready),
      .i_axil_araddr  (araddr),
      .o_axil_rvalid  (lean_rvalid),
      .i_axil_rready  (rready),
      .o_axil_rdata   (lean_rdata),
      .o_axil_rresp   (),
      .o_irq          (),
      .o_cfg          (),
      .o_state        (),
      .o_running      (),
      .o_format_start (),
      .i_format_done  (1'b0),
      .o_rebuild_start(),
      .i_rebuild_done (1'b0),
      .i_fatal        (1'b0),
      .i_recount_busy (1'b0),
      .o_sb_select    (),
      .i_sb_valid     ('0),
      .i_sb_erases    ('0),
      .i_sb_state     ('0),
      .i_sb_stream    ('0),
      .i_events       ('0),
      .i_log_valid    ('0),
      .o_log_ready    (),
      .i_log          ('0)
  );

  reg_spec_t spec[$];
  logic [31:0] held[logic [11:0]];
  int errors;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(CYCLE_LIMIT)) $fatal(1, "cycle limit reached");
  end

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // the register table of the specification
  task automatic add_spec(input logic [11:0] addr, input logic [31:0] reset,
                          input logic [31:0] mask, input bit locked);
    spec.push_back('{addr: addr, reset: reset, mask: mask, locked: locked});
  endtask

  initial begin
    add_spec(12'h010, 32'd0, 32'h0000_000F, 1);
    add_spec(12'h018, 32'd0, 32'h0000_000F, 0);
    add_spec(12'h020, 32'd16, 32'h0000_001F, 1);
    add_spec(12'h024, 32'd8, 32'h0000_000F, 1);
    add_spec(12'h028, 32'd1000, 32'h0000_07FF, 1);
    add_spec(12'h02C, 32'd24, 32'h0000_03FF, 1);
    add_spec(12'h030, 32'd1536, 32'h0000_07FF, 1);
    add_spec(12'h034, 32'd0, 32'hFFFF_FFFF, 1);
    add_spec(12'h040, 32'd0, 32'hFFFF_F000, 1);
    add_spec(12'h044, 32'd0, 32'h0000_00FF, 1);
    for (int a = 'h048; a <= 'h05C; a += 4) add_spec(12'(a), 32'd0, 32'hFFFF_FFFF, 1);
    add_spec(12'h060, 32'd0, 32'h0000_03FF, 0);
    add_spec(12'h070, 32'd0, 32'hFFFF_FFFF, 1);
    add_spec(12'h074, 32'd0, 32'hFFFF_FFFF, 1);
    add_spec(12'h080, 32'd0, 32'h0000_0001, 0);
    add_spec(12'h084, 32'd8, 32'h0000_07FF, 0);
    add_spec(12'h088, 32'd4, 32'h0000_07FF, 0);
    add_spec(12'h08C, 32'd4096, 32'hFFFF_FFFF, 0);
    add_spec(12'h090, 32'h0001_0000, 32'hFFFF_FFFF, 0);
    add_spec(12'h094, 32'd0, 32'h0000_FFFF, 0);
    add_spec(12'h098, 32'd1000, 32'h0000_FFFF, 0);
    add_spec(12'h09C, 32'd6, 32'h0000_0007, 0);
    add_spec(12'h0A0, 32'd100000, 32'hFFFF_FFFF, 0);
    add_spec(12'h0A4, 32'd64, 32'h0000_FFFF, 0);
    add_spec(12'h0A8, 32'd65536, 32'hFFFF_FFFF, 0);
    add_spec(12'h0AC, 32'd64, 32'h0000_00FF, 0);
  end

  // every register reaches the configuration of the units
  task automatic check_cfg();
    mft_cfg_t want;
    want = '0;
    want.epoch = held[12'h010][3:0];
    want.channels = held[12'h020][4:0];
    want.dies = held[12'h024][3:0];
    want.superblocks = held[12'h028][10:0];
    want.spares = held[12'h02C][9:0];
    want.pages = held[12'h030][10:0];
    want.max_lba = held[12'h034];
    want.region_base = {held[12'h044][7:0], held[12'h040]};
    want.region_handle_base = held[12'h048];
    want.table_page = held[12'h04C];
    want.summary_page = held[12'h050];
    want.journal_page = held[12'h054];
    want.rebuild_page = held[12'h058];
    want.remap_page = held[12'h05C];
    want.gc_page = held[12'h070];
    want.gc_policy = held[12'h080][0];
    want.gc_start = held[12'h084][10:0];
    want.reserve = held[12'h088][10:0];
    want.pad_idle = held[12'h08C];
    want.hot_window = {held[12'h094][15:0], held[12'h090]};
    want.wl_spread = held[12'h098][15:0];
    want.refresh_bucket = held[12'h09C][2:0];
    want.rd_limit = held[12'h0A0];
    want.ckpt_interval = held[12'h0A4][15:0];
    want.age_limit = held[12'h0A8];
    want.maint_share = held[12'h0AC][7:0];
    want.wear_page = held[12'h074];
    if (cfg != want) fail($sformatf("configuration output %h, expected %h", cfg, want));
    if (sb_select != sb_t'(held[12'h060])) fail("superblock select output");
  endtask

  // bus tasks, driving between edges
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       input logic [1:0] resp);
    int waited;
    @(negedge clk);
    awvalid = 1'b1;
    awaddr  = addr;
    wvalid  = 1'b1;
    wdata   = data;
    wstrb   = strb;
    waited  = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!(awready && wready) && waited < 50);
    if (waited >= 50) fail($sformatf("write of %h not taken", addr));
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    while (!bvalid) @(negedge clk);
    if (bresp != resp) fail($sformatf("write of %h answered %0d, expected %0d", addr, bresp, resp));
    @(posedge clk);
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    while (!rvalid) @(negedge clk);
    data = rdata;
    if (rresp != 2'b00) fail($sformatf("read of %h answered %0d", addr, rresp));
    @(posedge clk);
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic check_read(input logic [11:0] addr, input logic [31:0] wanted);
    logic [31:0] data;
    read(addr, data);
    if (data != wanted) fail($sformatf("register %h reads %h, expected %h", addr, data, wanted));
  endtask

  task automatic reset_block();
    @(negedge clk);
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    format_done = 1'b0;
    rebuild_done = 1'b0;
    fatal = 1'b0;
    recount_busy = 1'b0;
    events = '0;
    log_valid = '0;
    repeat (3) @(negedge clk);
    // a read and a write offered in the first cycle after reset
    rst_n   = 1'b1;
    arvalid = 1'b1;
    araddr  = 12'h000;
    awvalid = 1'b1;
    awaddr  = 12'h018;
    wvalid  = 1'b1;
    wdata   = 32'h5;
    wstrb   = 4'hF;
    @(posedge clk);
    if (!arready || !awready || !wready) fail("access in the first cycle after reset not taken");
    @(negedge clk);
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    rready  = 1'b1;
    bready  = 1'b1;
    if (!rvalid || rdata != 32'h4D46_544C || !bvalid || bresp != 2'b00) begin
      fail("first access after reset answered wrongly");
    end
    @(negedge clk);
    rready = 1'b0;
    bready = 1'b0;
    check_read(12'h018, 32'h5);
    write(12'h018, 32'h0, 4'hF, 2'b00);
  endtask

  task automatic pulse_format_done();
    @(negedge clk);
    format_done = 1'b1;
    @(negedge clk);
    format_done = 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    logic [11:0] lean_regs[4];
    lean_regs = '{12'h090, 12'h094, 12'h0A0, 12'h074};
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    reset_block();

    // reset values
    $display("phase: reset values");
    check_read(12'h000, 32'h4D46_544C);
    check_read(12'h004, 32'h0001_0000);
    check_read(12'h008, 32'd0);
    check_read(12'h00C, 32'd0);
    check_read(12'h014, 32'd0);
    foreach (spec[i]) check_read(spec[i].addr, spec[i].reset);
    for (int a = 'h100; a < 'h150; a += 4) check_read(12'(a), 32'd0);
    check_read(12'h200, 32'd0);

    // superblock readout follows the select register
    write(12'h060, 32'd7, 4'hF, 2'b00);
    check_read(12'h064, 32'd12);
    check_read(12'h068, 32'd16);
    check_read(12'h06C, 32'h37);
    write(12'h060, 32'd0, 4'hF, 2'b00);
    check_read(12'h3FC, 32'd0);
    write(12'h3FC, 32'hFFFF_FFFF, 4'hF, 2'b00);
    write(12'h000, 32'h0, 4'hF, 2'b00);
    check_read(12'h000, 32'h4D46_544C);

    // every field written and read back, with byte strobes
    $display("phase: read and write");
    foreach (spec[i]) begin
      value = $urandom;
      write(spec[i].addr, value, 4'hF, 2'b00);
      check_read(spec[i].addr, value & spec[i].mask);
      write(spec[i].addr, ~value, 4'b0101, 2'b00);
      value = ((~value & 32'h00FF_00FF) | (value & 32'hFF00_FF00)) & spec[i].mask;
      check_read(spec[i].addr, value);
      held[spec[i].addr] = value;
    end
    check_cfg();

    // the lean build reads 0 from the hot window, the read-disturb limit and the counter area
    foreach (lean_regs[r]) begin
      write(lean_regs[r], 32'h1234_5678, 4'hF, 2'b00);
      @(negedge clk);
      arvalid = 1'b1;
      araddr  = lean_regs[r];
      do @(posedge clk); while (!lean_arready);
      @(negedge clk);
      arvalid = 1'b0;
      rready  = 1'b1;
      while (!lean_rvalid) @(negedge clk);
      if (lean_rdata != 32'd0)
        fail($sformatf("left-out register %h reads %h", lean_regs[r], lean_rdata));
      @(negedge clk);
      rready = 1'b0;
      @(negedge clk);
    end

    // locks
    $display("phase: locks and state");
    reset_block();
    write(12'h008, 32'h1, 4'hF, 2'b00);
    check_read(12'h008, 32'h1);
    foreach (spec[i]) begin
      write(spec[i].addr, 32'hA5A5_A5A5, 4'hF, spec[i].locked ? 2'b10 : 2'b00);
      check_read(spec[i].addr, spec[i].locked ? spec[i].reset : 32'hA5A5_A5A5 & spec[i].mask);
    end
    write(12'h008, 32'h0, 4'hF, 2'b00);
    write(12'h020, 32'd4, 4'hF, 2'b00);
    check_read(12'h020, 32'd4);

    // format, enable, disable
    write(12'h018, 32'hF, 4'hF, 2'b00);
    fork
      write(12'h008, 32'h2, 4'hF, 2'b00);
      begin
        @(posedge format_start);
      end
    join
    check_read(12'h00C, 32'd1);
    write(12'h020, 32'd2, 4'hF, 2'b10);
    write(12'h008, 32'h2, 4'hF, 2'b10);
    write(12'h008, 32'h4, 4'hF, 2'b10);
    pulse_format_done();
    check_read(12'h00C, 32'h0000_000B);
    check_read(12'h014, 32'h2);
    @(negedge clk);
    if (!irq) fail("format done raised no interrupt");
    write(12'h014, 32'h2, 4'hF, 2'b00);
    check_read(12'h014, 32'h0);
    write(12'h008, 32'h1, 4'hF, 2'b00);
    check_read(12'h00C, 32'h0000_000C);
    if (!running) fail("not running after ENABLE");

    // the recount bit follows the block manager's level
    @(negedge clk);
    recount_busy = 1'b1;
    check_read(12'h00C, 32'h0000_004C);
    @(negedge clk);
    recount_busy = 1'b0;
    check_read(12'h00C, 32'h0000_000C);
    write(12'h008, 32'h0, 4'hF, 2'b00);
    check_read(12'h00C, 32'h0000_000B);

    // counters and the high-word latch
    $display("phase: counters and log");
    for (int i = 0; i < 37; i++) begin
      @(negedge clk);
      events = mft_events_t'(8'(i));
    end
    @(negedge clk);
    events = '0;
    for (int b = 0; b < NUM_EVENTS; b++) begin
      int n;
      n = 0;
      for (int i = 0; i < 37; i++) n += (i >> (NUM_EVENTS - 1 - b)) & 1;
      check_read(12'(12'h100 + 8 * b), 32'(n));
      check_read(12'(12'h104 + 8 * b), 32'd0);
    end

    // three full rounds of log pushes: 36 offered, 32 kept
    for (int r = 0; r < 3; r++) begin
      @(negedge clk);
      log_valid = '1;
      for (int s = 0; s < NUM_LOG_SOURCES; s++) begin
        log_in[s] = '{
            code: 8'(r + 1),
            source: 4'(s),
            info: 20'(r * 16 + s),
            lba: 32'(s),
            ppa: 32'(r)
        };
      end
      if (log_ready != '1) fail("log port not ready");
    end
    @(negedge clk);
    log_valid = '0;
    repeat (2) @(negedge clk);
    check_read(12'h200, 32'd32);
    check_read(12'h140, 32'd36);
    check_read(12'h148, 32'd4);
    check_read(12'h014, 32'h1);
    for (int e = 0; e < 32; e++) begin
      int r;
      int s;
      r = e / NUM_LOG_SOURCES;
      s = e % NUM_LOG_SOURCES;
      check_read(12'h204, {20'(r * 16 + s), 4'(s), 8'(r + 1)});
      check_read(12'h208, 32'(s));
      check_read(12'h20C, 32'(r));
      write(12'h210, 32'h0, 4'h0, 2'b00);
    end
    check_read(12'h200, 32'd0);
    check_read(12'h204, 32'd0);
    write(12'h210, 32'h0, 4'hF, 2'b00);
    check_read(12'h200, 32'd0);

    // rebuild ends in the failed state through the fatal input
    reset_block();
    fork
      write(12'h008, 32'h4, 4'hF, 2'b00);
      @(posedge rebuild_start);
    join
    check_read(12'h00C, 32'd2);
    @(negedge clk);
    fatal = 1'b1;
    @(negedge clk);
    fatal = 1'b0;
    check_read(12'h00C, 32'h0000_0025);
    check_read(12'h014, 32'h8);
    write(12'h008, 32'h2, 4'hF, 2'b10);

    // rebuild ends in the ready state with its interrupt
    reset_block();
    write(12'h018, 32'hF, 4'hF, 2'b00);
    fork
      write(12'h008, 32'h4, 4'hF, 2'b00);
      @(posedge rebuild_start);
    join
    check_read(12'h00C, 32'd2);
    write(12'h010, 32'd3, 4'hF, 2'b10);
    write(12'h008, 32'h4, 4'hF, 2'b10);
    check_read(12'h010, 32'd0);
    @(negedge clk);
    rebuild_done = 1'b1;
    @(negedge clk);
    rebuild_done = 1'b0;
    check_read(12'h00C, 32'h0000_0013);
    check_read(12'h014, 32'h4);
    @(negedge clk);
    if (!irq) fail("rebuild done raised no interrupt");
    write(12'h014, 32'h4, 4'hF, 2'b00);
    check_read(12'h014, 32'h0);
    write(12'h008, 32'h1, 4'hF, 2'b00);
    check_read(12'h00C, 32'h0000_0014);

    // reset in the middle of a read
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = 12'h00C;
    @(negedge clk);
    reset_block();
    check_read(12'h00C, 32'd0);
    check_read(12'h014, 32'd0);

    if (errors != 0) $fatal(1, "regs: FAILED with %0d errors", errors);
    $display("regs: PASSED");
    $finish;
  end

endmodule
