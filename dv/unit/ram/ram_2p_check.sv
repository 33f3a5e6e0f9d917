module ram_2p_check #(
    parameter int unsigned DEPTH  = 64,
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

  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;

  bk_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  bit               expect_valid;
  logic [WIDTH-1:0] expect_data;
  int               collisions;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WORDS*32-1:0] word;
    for (int i = 0; i < WORDS; i++) word[i*32+:32] = $urandom();
    return WIDTH'(word);
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    int unsigned base;
    base = (DEPTH > 8) ? DEPTH - 8 : 0;
    if ($urandom_range(1, 0) == 0) return ADDR_W'($urandom_range(DEPTH - 1, base));
    return ADDR_W'($urandom_range(DEPTH - 1, 0));
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    collisions = 0;
    done = 1'b0;
    expect_valid = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (expect_valid) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          $error("bk_ram_2p %0dx%0d cycle %0d: read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                 expect_data);
        end
      end

      // a read of the address being written returns the old word
      re = ($urandom_range(9, 0) < 6);
      we = ($urandom_range(9, 0) < 6);
      raddr = random_addr();
      waddr = ($urandom_range(3, 0) == 0) ? raddr : random_addr();
      wdata = random_word();
      if (re) begin
        expect_valid = written[raddr];
        expect_data  = model[raddr];
        if (we && waddr == raddr && written[raddr]) collisions++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    @(negedge clk);
    re = 1'b0;
    we = 1'b0;
    if (collisions == 0) begin
      errors++;
      $error("bk_ram_2p %0dx%0d: no read met a write of its address", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
