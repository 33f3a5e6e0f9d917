module ram_sp_check #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 10000
) (
    input  logic clk,
    output int   errors,
    output int   checks,
    output logic done
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORDS = (WIDTH + 31) / 32;

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  bk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  bit               expect_valid;
  logic [WIDTH-1:0] expect_data;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) word[i*32+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  // a narrow address window half of the time gives reads after writes
  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned base;
    base = (DEPTH > 16) ? DEPTH - 16 : 0;
    if ($urandom_range(1, 0) == 0) return ADDR_W'($urandom_range(DEPTH - 1, base));
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    done = 1'b0;
    expect_valid = 1'b0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // output of the previous edge, held until the next read
      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          $error("bk_ram_sp %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                 expect_data);
        end
      end

      // next access
      ce = ($urandom_range(9, 0) < 7);
      we = ($urandom_range(1, 0) == 1);
      addr = random_addr();
      wdata = random_word();
      if (ce && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (ce) begin
        expect_valid = written[addr];
        expect_data  = model[addr];
      end
    end

    @(negedge clk);
    ce   = 1'b0;
    done = 1'b1;
  end

endmodule
