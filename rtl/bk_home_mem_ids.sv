module bk_home_mem_ids #(
    parameter  int unsigned IDS  = 128,
    localparam int unsigned ID_W = (IDS > 1) ? $clog2(IDS) : 1
) (
    input logic clk,
    input logic rst_n,

    output logic            take_valid,
    input  logic            take,
    output logic [ID_W-1:0] take_id,

    input logic            give,
    input logic [ID_W-1:0] give_id
);

  localparam int unsigned RING = 2 ** ID_W;
  localparam int unsigned COUNT_W = $clog2(IDS + 1);

  logic [   ID_W-1:0] ring       [RING];
  logic [   ID_W-1:0] head;
  logic [   ID_W-1:0] tail;
  logic [COUNT_W-1:0] free_count;

  assign take_valid = free_count != '0;
  assign take_id = ring[head];

  // every id starts free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < RING; index++) ring[index] <= ID_W'(index);
      head <= '0;
      tail <= ID_W'(IDS);
      free_count <= COUNT_W'(IDS);
    end else begin
      if (give) ring[tail] <= give_id;
      if (take) head <= head + ID_W'(1);
      if (give) tail <= tail + ID_W'(1);
      free_count <= free_count - COUNT_W'(take) + COUNT_W'(give);
    end
  end

`ifndef SYNTHESIS
  // an id is out at most once, and only an id that is out comes back
  logic [IDS-1:0] id_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_out <= '0;
    end else begin
      if (take) id_out[take_id] <= 1'b1;
      if (give) id_out[give_id] <= 1'b0;
    end
  end

  a_take_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_valid && !id_out[take_id]);
  a_give_when_out :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> id_out[give_id] && 32'(give_id) < IDS);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) give |-> free_count < COUNT_W'(IDS) || take);
`endif

endmodule
