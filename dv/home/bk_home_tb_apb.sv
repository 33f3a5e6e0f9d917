module bk_home_tb_apb (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [3:0]  pstrb,
    output logic [2:0]  pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata, output bit error);
    int waited = 0;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= write ? data : '0;
    pstrb <= write ? 4'hf : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 10000);
    if (!pready) $error("apb: no pready for address %h", addr);
    rdata = prdata;
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    transfer(1'b1, addr, data, unused, error);
    if (error) $error("apb: write of %h to %h answered with pslverr", data, addr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    transfer(1'b0, addr, '0, data, error);
    if (error) $error("apb: read of %h answered with pslverr", addr);
  endtask

endmodule
