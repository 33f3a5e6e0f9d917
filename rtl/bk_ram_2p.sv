module bk_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // equal copies of the read address, spread over the macro columns to share their pin load
    parameter int unsigned READ_COPIES = 1
) (
    input  logic                                        clk,
    input  logic                                        re,
    input  logic [  READ_COPIES-1:0][$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0]                    rdata,
    input  logic                                        we,
    input  logic [$clog2(DEPTH)-1:0]                    waddr,
    input  logic [        WIDTH-1:0]                    wdata
);

  // arrays above 4096 bits go to fakeregfile macros when synthesis asks for them
`ifdef BK_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_raddr [COLUMNS];
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [      ROW_W-1:0] rrow;
    logic [      ROW_W-1:0] wrow;
    logic [       WIDE-1:0] wdata_wide;
    logic [       WIDE-1:0] rdata_wide [   ROWS];

    for (genvar c = 0; c < COLUMNS; c++) begin : g_raddr
      assign tile_raddr[c] = TILE_ADDR_W'(raddr[c*READ_COPIES/COLUMNS]);
    end
    assign tile_waddr = TILE_ADDR_W'(waddr);
    assign wdata_wide = WIDE'(wdata);
    if (ROWS > 1) begin : g_row
      assign rrow = ROW_W'(raddr[0] >> TILE_ADDR_W);
      assign wrow = ROW_W'(waddr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rrow = '0;
      assign wrow = '0;
    end

    // tiles, both clocks tied to clk
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_re;
      logic row_we;
      assign row_re = re && (rrow == ROW_W'(r));
      assign row_we = we && (wrow == ROW_W'(r));
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr[c]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr[c]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_re),
              .raddr_in (tile_raddr[c]),
              .rdata_out(rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // output row select
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk) begin
        if (re) begin
          read_row <= rrow;
        end
      end

      assign rdata = WIDTH'(rdata_wide[read_row]);
    end else begin : g_single_row
      assign rdata = WIDTH'(rdata_wide[0]);
    end

    if (WIDE > WIDTH) begin : g_pad
      logic unused_pad;
      assign unused_pad = ^wdata_wide[WIDE-1:WIDTH];
    end
  end else begin : g_array
    logic [WIDTH-1:0] words[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        words[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= words[raddr[0]];
      end
    end
  end

`ifndef SYNTHESIS
  a_read_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr[0]) && 32'(raddr[0]) < DEPTH);
  for (genvar copy = 1; copy < READ_COPIES; copy++) begin : g_copies
    a_read_copy :
    assert property (@(posedge clk) re |-> raddr[copy] == raddr[0]);
  end
  a_write_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr) && 32'(waddr) < DEPTH);
`endif

endmodule
