module bk_mem_bias
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    localparam int unsigned ROW_BITS = 256,
    localparam int unsigned PAGE_W = bk_clog2(CFG.bias_pages)
) (
    input logic clk,
    input logic rst_n,

    // line in the arbitration cycle, the same line again in T1
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [BK_LINE_W-1:0]  bias_line  [BK_PIPES],
    input  logic [BK_LINE_W-1:0]  bias_t1_line[BK_PIPES],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [BK_PIPES-1:0]   bias_device,
    input  logic [BK_ADDR_W-1:28] window_base,
    input  logic                  window_en,
    output logic                  init_done,

    // row of each copy in the cycle after its lookup
    output logic [ROW_BITS-1:0] row_data [BK_PIPES],

    // flip writes, in a cycle the arbiter gave to the flip sequencer
    input logic [BK_PIPES-1:0] table_write,
    // the column bits are already applied to table_data by the sequencer
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [PAGE_W-1:0]   table_page,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ROW_BITS-1:0] table_data
);

  localparam int unsigned ROWS = (CFG.bias_pages > ROW_BITS) ? CFG.bias_pages / ROW_BITS : 1;
  localparam int unsigned DEPTH = (ROWS > 1) ? ROWS : 2;
  localparam int unsigned ROW_W = bk_clog2(DEPTH);
  localparam int unsigned COL_W = bk_clog2(ROW_BITS);
  localparam int unsigned INIT_CYCLES = (CFG.init_cycles > ROWS) ? CFG.init_cycles : ROWS;
  localparam int unsigned INIT_W = bk_clog2(INIT_CYCLES + 1);

  logic [INIT_W-1:0] init_count;
  logic              init_active;

  assign init_active = !init_done;

  // initialization clears every row to host bias
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= '0;
      init_done <= 1'b0;
    end else if (init_active) begin
      init_count <= init_count + INIT_W'(1);
      if (init_count == INIT_W'(INIT_CYCLES - 1)) init_done <= 1'b1;
    end
  end

  // window of the lookup cycle
  logic [BK_ADDR_W-1:28] window_base_q;
  logic                  window_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_base_q <= '0;
      window_en_q <= 1'b0;
    end else begin
      window_base_q <= window_base;
      window_en_q <= window_en;
    end
  end

  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_copy
    logic [ROW_W-1:0]      row;
    logic [ROW_W-1:0]      write_row;
    logic [ROW_W-1:0]      other_row;
    logic [COL_W-1:0]      column;
    logic [BK_LINE_W-1:20] window_bits;
    logic                  in_window;
    logic                  write;
    logic                  write_q;
    logic [ROW_BITS-1:0]   rdata;

    if (ROWS > 1) begin : g_rows
      assign row = bias_line[pipe][4+COL_W+:ROW_W];
      assign write_row = table_page[PAGE_W-1:COL_W];
    end else begin : g_one_row
      assign row = '0;
      assign write_row = '0;
    end

    assign write = init_active || table_write[pipe];

    // the lookup row passes a single select on its way to the macro
    assign other_row = init_active ? ROW_W'(init_count) : write_row;

    bk_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(ROW_BITS)
    ) u_table (
        .clk  (clk),
        .ce   (1'b1),
        .we   (write),
        .addr (write ? other_row : row),
        .wdata(init_active ? '0 : table_data),
        .rdata(rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= 1'b1;
      end else begin
        write_q <= write;
      end
    end

    // Column and window bits are registered here straight from the lookup line rather than taken from
    // the T1 line, so the answer is formed from registers and the macro alone. The T1 line is the same
    // line a cycle later. A reduced table aliases the pages of the window.
    always_ff @(posedge clk) begin
      column <= bias_line[pipe][4+:COL_W];
      window_bits <= bias_line[pipe][BK_LINE_W-1:20];
    end

    assign in_window = window_en_q && (window_bits == window_base_q);

    assign bias_device[pipe] = in_window && !write_q && rdata[column];
    assign row_data[pipe] = rdata;
  end

`ifndef SYNTHESIS
  no_write_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_active |-> table_write == '0);
`endif

endmodule
