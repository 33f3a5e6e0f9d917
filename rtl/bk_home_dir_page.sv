module bk_home_dir_page
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned PAGES_PER_WORD = 32,
    parameter int unsigned WORD_W = 160
) (
    input logic clk,
    input logic rst_n,

    input logic pt_init,

    // read in D0, word out in D1
    input  logic                                        read_enable,
    input  logic [$clog2(CFG.pages/PAGES_PER_WORD)-1:0] read_addr,
    output logic [                          WORD_W-1:0] read_word,

    // read-modify-write of one word in D3
    input logic                                        write_enable,
    input logic [$clog2(CFG.pages/PAGES_PER_WORD)-1:0] write_addr,
    input logic [                          WORD_W-1:0] write_word
);

  localparam int unsigned WORDS = CFG.pages / PAGES_PER_WORD;
  localparam int unsigned ADDR_W = $clog2(WORDS);

  logic [ADDR_W-1:0] clear_addr;
  logic              ram_write;
  logic [ADDR_W-1:0] ram_addr;

  // one word cleared per cycle while the initialization runs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_addr <= '0;
    end else if (pt_init) begin
      clear_addr <= clear_addr + ADDR_W'(1);
    end else begin
      clear_addr <= '0;
    end
  end

  assign ram_write = pt_init || write_enable;
  assign ram_addr  = pt_init ? clear_addr : (write_enable ? write_addr : read_addr);

  bk_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_write || read_enable),
      .we   (ram_write),
      .addr (ram_addr),
      .wdata(pt_init ? '0 : write_word),
      .rdata(read_word)
  );

`ifndef SYNTHESIS
  a_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> !ram_write);
  a_words_whole :
  assert property (@(posedge clk) disable iff (!rst_n) CFG.pages % PAGES_PER_WORD == 0);
`endif

endmodule
