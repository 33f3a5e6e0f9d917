module tb_home_regs;
  import bk_home_pkg::*;

  localparam int unsigned ERR_SOURCES = 3;
  localparam int unsigned EVT_SOURCES = 2;
  localparam bk_home_cfg_t CFG = BKH_CFG_SMALL;

  logic clk;
  // the bench drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int   errors = 0;
  int   checks = 0;

  // the bench updates its own state in order within one edge
  /* verilator lint_off BLKSEQ */
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic     [           11:0] paddr;
  logic     [           31:0] pwdata;
  logic     [           31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       pt_init;
  logic                       init_done;
  bkh_evt_t                   evt         [EVT_SOURCES];
  logic     [ERR_SOURCES-1:0] err_valid;
  bkh_err_t                   err         [ERR_SOURCES];
  logic     [ BKH_BASE_W-1:0] window_base;
  logic                       window_en;
  logic                       irq;

  bk_home_regs #(
      .CFG        (CFG),
      .ERR_SOURCES(ERR_SOURCES),
      .EVT_SOURCES(EVT_SOURCES)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (4'hf),
      .pprot      (3'd0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .pt_init    (pt_init),
      .init_done  (init_done),
      .evt        (evt),
      .err_valid  (err_valid),
      .err        (err),
      .window_base(window_base),
      .window_en  (window_en),
      .irq        (irq)
  );

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // one APB transfer; returns the read data and the error flag
  task automatic access (input bit write, input logic [11:0] address, input logic [31:0] data,
                         output logic [31:0] value, output logic error);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #1;
    waited = 0;
    while (!pready && waited < 100) begin
      @(negedge clk);
      #1;
      waited++;
    end
    check(pready, "APB transfer completes");
    value = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic read_check(input logic [11:0] address, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    logic error;
    access (1'b0, address, '0, value, error);
    check(!error && value === expected, $sformatf("%s: %h, %h expected", what, value, expected));
  endtask

  task automatic write_reg(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] value;
    logic error;
    access (1'b1, address, data, value, error);
    check(!error, $sformatf("write of %h completes without error", address));
  endtask

  task automatic record_error(input int source, input bkh_err_e code, input int agent,
                              input logic [47:0] addr);
    @(negedge clk);
    err_valid[source] = 1'b1;
    err[source].code  = code;
    err[source].agent = 4'(agent);
    err[source].addr  = addr;
    @(negedge clk);
    err_valid[source] = 1'b0;
  endtask

  initial begin
    logic [31:0] value;
    logic error;
    int cycles;

    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    err_valid = '0;
    for (int source = 0; source < ERR_SOURCES; source++) err[source] = '0;
    for (int source = 0; source < EVT_SOURCES; source++) evt[source] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // STATUS answers during initialization, which lasts init_cycles
    access (1'b0, BKH_REG_STATUS, '0, value, error);
    check(value == 32'h2 && !init_done && pt_init, $sformatf(
          "STATUS during initialization %h", value));
    cycles = 0;
    while (!init_done && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    check(init_done && !pt_init, "initialization ends");
    read_check(BKH_REG_STATUS, 32'h1, "STATUS after initialization");
    read_check(BKH_REG_ID, 32'h424b_4801, "ID");
    read_check(BKH_REG_CONFIG, 32'h1040_8423, "CONFIG of the small configuration");
    check(!irq, "no interrupt after reset");

    // window
    write_reg(BKH_REG_WINDOW_LO, 32'h5000_0001);
    write_reg(BKH_REG_WINDOW_HI, 32'h0000_1234);
    read_check(BKH_REG_WINDOW_LO, 32'h5000_0001, "WINDOW_LO");
    read_check(BKH_REG_WINDOW_HI, 32'h0000_1234, "WINDOW_HI");
    check(window_en && window_base == 20'h12345, "window outputs");

    // unmapped address
    access (1'b0, 12'h0f0, '0, value, error);
    check(error && value == '0, "unmapped read");

    // page table clear with its interrupt
    write_reg(BKH_REG_IRQ_ENABLE, 32'h3);
    write_reg(BKH_REG_PT_CMD, 32'h1);
    read_check(BKH_REG_STATUS, 32'h3, "STATUS during a clear");
    cycles = 0;
    while (pt_init && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    @(negedge clk);
    read_check(BKH_REG_IRQ_STATUS, 32'h2, "pt_done");
    check(irq, "interrupt raised");
    write_reg(BKH_REG_IRQ_STATUS, 32'h2);
    check(!irq, "interrupt cleared");

    // errors: the first is captured, each is counted
    record_error(1, BKH_ERR_WINDOW, 2, 48'h1234_5678_9a00);
    record_error(0, BKH_ERR_FLIT, 1, 48'h0);
    @(negedge clk);
    @(negedge clk);
    read_check(BKH_REG_ERR_STATUS, 32'h0022_0044, "ERR_STATUS");
    read_check(BKH_REG_ERR_ADDR_LO, 32'h5678_9a00, "ERR_ADDR_LO");
    read_check(BKH_REG_ERR_ADDR_HI, 32'h0000_1234, "ERR_ADDR_HI");
    read_check(BKH_REG_ERR_COUNT, 32'd2, "ERR_COUNT");
    read_check(BKH_REG_IRQ_STATUS, 32'h1, "error interrupt");
    write_reg(BKH_REG_ERR_STATUS, 32'h0000_0004);
    read_check(BKH_REG_ERR_STATUS, 32'h0022_0040, "one code cleared");
    write_reg(BKH_REG_ERR_STATUS, 32'h0000_0040);
    record_error(2, BKH_ERR_AXI_ID, 0, 48'h0);
    @(negedge clk);
    read_check(BKH_REG_ERR_STATUS, 32'h0009_0200, "next first error");
    read_check(BKH_REG_ERR_COUNT, 32'd3, "ERR_COUNT after three");

    // counters: two sources summed, high half through CNT_HI
    @(negedge clk);
    evt[0].rd_shared  = 4'd3;
    evt[1].rd_shared  = 4'd2;
    evt[1].mem_writes = 2'd1;
    repeat (10) @(negedge clk);
    evt[0] = '0;
    evt[1] = '0;
    repeat (3) @(negedge clk);
    read_check(BKH_REG_COUNTER_BASE, 32'd50, "read-shared counter");
    read_check(BKH_REG_CNT_HI, 32'd0, "read-shared counter high half");
    read_check(BKH_REG_COUNTER_BASE + 12'h1c, 32'd10, "memory-write counter");
    read_check(BKH_REG_COUNTER_BASE + 12'h04, 32'd0, "read-own counter");

    if (checks == 0) $fatal(1, "no checks");
    if (errors != 0) $fatal(1, "%0d errors in %0d checks", errors, checks);
    $display("%0d checks", checks);
    $display("PASS");
    $finish;
  end

  initial begin
    #100000;
    $fatal(1, "timeout");
  end

endmodule
