module bk_home_sf_banks #(
    parameter int unsigned SETS  = 4096,
    parameter int unsigned WIDTH = 399
) (
    input logic clk,
    input logic rst_n,

    // every row is cleared once after reset
    output logic ready,

    // read in D0, row out in D1
    input  logic                    read_enable,
    input  logic [$clog2(SETS)-1:0] read_set,
    output logic [       WIDTH-1:0] read_row,

    // write in D3
    input logic                    write_enable,
    input logic [$clog2(SETS)-1:0] write_set,
    input logic [       WIDTH-1:0] write_row
);

  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned DEPTH = SETS / BANKS;
  localparam int unsigned ADDR_W = SET_W - BANK_W;

  logic              clearing;
  logic [ADDR_W-1:0] clear_addr;
  logic [BANK_W-1:0] read_bank;
  logic [BANK_W-1:0] write_bank;
  logic [BANK_W-1:0] out_bank;
  logic [ WIDTH-1:0] bank_rdata [BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing   <= 1'b1;
      clear_addr <= '0;
    end else if (clearing) begin
      clearing   <= clear_addr != ADDR_W'(DEPTH - 1);
      clear_addr <= clear_addr + ADDR_W'(1);
    end
  end

  assign ready = !clearing;

  assign read_bank = read_set[BANK_W-1:0];
  assign write_bank = write_set[BANK_W-1:0];

  for (genvar b = 0; b < BANKS; b++) begin : g_banks
    logic bank_read;
    logic bank_write;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_read = read_enable && (read_bank == BANK_W'(b));
    assign bank_write = clearing || (write_enable && (write_bank == BANK_W'(b)));
    assign bank_addr  = clearing ? clear_addr :
        (bank_write ? write_set[SET_W-1:BANK_W] : read_set[SET_W-1:BANK_W]);

    bk_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .ce   (bank_read || bank_write),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(clearing ? '0 : write_row),
        .rdata(bank_rdata[b])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_bank <= '0;
    end else if (read_enable) begin
      out_bank <= read_bank;
    end
  end

  assign read_row = bank_rdata[out_bank];

`ifndef SYNTHESIS
  a_no_access_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !read_enable && !write_enable);
  a_no_read_of_written_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable && write_enable |-> read_bank != write_bank);
  a_sets_fill_banks :
  assert property (@(posedge clk) disable iff (!rst_n) SETS % BANKS == 0 && SETS >= BANKS);
`endif

endmodule
