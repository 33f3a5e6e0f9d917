module bk_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     ce,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  // arrays above 4096 bits go to fakeram macros when synthesis asks for them
`ifdef BK_ASAP7_MACROS
  localparam bit USE_MACROS = (DEPTH * WIDTH) > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
    localparam int unsigned TILE_DEPTH = (DEPTH <= 64) ? 64 : 256;
    localparam int unsigned TILE_WIDTH = 256;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [       WIDE-1:0] wdata_wide;
    logic [       WIDE-1:0] rdata_wide [ROWS];

    assign tile_addr  = TILE_ADDR_W'(addr);
    assign wdata_wide = WIDE'(wdata);
    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // tiles
    for (genvar r = 0; r < ROWS; r++) begin : g_rows
      logic row_ce;
      assign row_ce = ce && (row == ROW_W'(r));
      for (genvar c = 0; c < COLUMNS; c++) begin : g_columns
        if (TILE_DEPTH == 64) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_wide[c*TILE_WIDTH+:TILE_WIDTH]),
              .rd_out (rdata_wide[r][c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    // output row select
    if (ROWS > 1) begin : g_read_row
      logic [ROW_W-1:0] read_row;

      always_ff @(posedge clk) begin
        if (ce && !we) begin
          read_row <= row;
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
      if (ce) begin
        if (we) begin
          words[addr] <= wdata;
        end else begin
          rdata <= words[addr];
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_control_known :
  assert property (@(posedge clk) ce |-> !$isunknown({we, addr}));
  a_addr_range :
  assert property (@(posedge clk) ce |-> 32'(addr) < DEPTH);
`endif

endmodule
