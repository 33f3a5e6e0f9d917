module bk_data_fill
  import bk_pkg::*;
#(
    parameter int unsigned SET_W = 7,
    parameter int unsigned WAY_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic         fill_valid,
    input bk_fill_cmd_t fill_cmd,
    input logic         fill_st_valid,
    input bk_st_data_t  fill_st_data,

    input logic [BK_SECTOR_BITS-1:0] bank_rdata[BK_SECTORS],
    input logic [BK_SECTOR_BITS-1:0] write_data[BK_SECTORS],

    // bank read in f+7
    output logic                   read_valid,
    output logic [            1:0] read_bank,
    output logic [SET_W+WAY_W-1:0] read_row,

    // merge input in f+9, bank write in f+13
    output logic        [    BK_SECTORS-1:0] merge_banks,
    output bk_eng_op_e                       merge_op,
    output logic        [   SET_W+WAY_W-1:0] merge_row,
    output logic        [BK_SECTOR_BITS-1:0] merge_old,
    output bk_st_data_t                      merge_store,

    // store-data slot release in f+8
    output logic                free_valid,
    output logic [         1:0] free_port,
    output logic [BK_SDB_W-1:0] free_slot,

    // return in f+14
    output logic          ret_valid,
    output logic    [1:0] ret_port,
    output bk_ret_t       ret
);

  localparam int unsigned ReadOfs = BK_FILL_RD_OFS;
  localparam int unsigned StoreOfs = BK_FILL_RD_OFS + 1;
  localparam int unsigned MergeOfs = BK_FILL_WR_OFS - (BK_RMW_LAT - 1);
  localparam int unsigned WriteOfs = BK_FILL_WR_OFS;
  localparam int unsigned RetOfs = BK_FILL_RET_OFS;
  localparam int unsigned RingDepth = 16;
  localparam int unsigned RingW = $clog2(RingDepth);

  if (MergeOfs <= StoreOfs || RetOfs != WriteOfs + 1) begin : g_offset_check
    $error(
        "the fill merge must start after the store data is registered, and return after the write"
    );
  end

  typedef struct packed {
    logic [SET_W+WAY_W-1:0] row;
    logic [1:0]             sector;
    logic                   read_bank;
    logic                   take_store;
    logic                   write;
    logic                   has_data;
    logic                   ret;
    bk_status_e             status;
    bk_target_t             target;
  } stage_t;

  logic   [RetOfs:1] valid;
  stage_t            stage    [1:RetOfs];
  stage_t            incoming;
  logic              is_store;

  // pass decode
  assign is_store = fill_cmd.target.eng_op != BK_OP_READ;
  always_comb begin
    incoming.row = {SET_W'(fill_cmd.set), WAY_W'(fill_cmd.way)};
    incoming.sector = fill_cmd.sector;
    incoming.take_store = fill_cmd.complete && is_store;
    incoming.read_bank = !fill_cmd.has_data && incoming.take_store && (fill_cmd.status == BK_STATUS_OK);
    incoming.write = (fill_cmd.status == BK_STATUS_OK) && (fill_cmd.has_data || incoming.take_store);
    incoming.has_data = fill_cmd.has_data;
    incoming.ret = fill_cmd.ret;
    incoming.status = fill_cmd.status;
    incoming.target = fill_cmd.target;
  end

  // delay pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[RetOfs-1:1], fill_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (fill_valid) stage[1] <= incoming;
    for (int i = 2; i <= RetOfs; i++) begin
      if (valid[i-1]) stage[i] <= stage[i-1];
    end
  end

  // the ring slot is the booking cycle modulo the depth, so a pass finds its data without a stored pointer;
  // this relies on at most one booking per cycle and on the read coming less than RingDepth cycles later
  logic [         RingW-1:0] ring_count;
  logic [BK_SECTOR_BITS-1:0] ring_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_count <= '0;
    end else begin
      ring_count <= ring_count + RingW'(1);
    end
  end

  bk_ram_2p #(
      .DEPTH(RingDepth),
      .WIDTH(BK_SECTOR_BITS)
  ) u_ring (
      .clk  (clk),
      .re   (valid[MergeOfs-1] && stage[MergeOfs-1].write && stage[MergeOfs-1].has_data),
      .raddr(ring_count - RingW'(MergeOfs - 1)),
      .rdata(ring_rdata),
      .we   (fill_valid && fill_cmd.has_data),
      .waddr(ring_count),
      .wdata(fill_cmd.data)
  );

  // bank read
  assign read_valid = valid[ReadOfs] && stage[ReadOfs].read_bank;
  assign read_bank  = stage[ReadOfs].sector;
  assign read_row   = stage[ReadOfs].row;

  // store data and bank data
  logic        [BK_SECTOR_BITS-1:0] bank_q;
  bk_st_data_t                      store_q;

  always_ff @(posedge clk) begin
    if (valid[StoreOfs] && stage[StoreOfs].read_bank) begin
      bank_q <= bank_rdata[stage[StoreOfs].sector];
    end
    if (valid[StoreOfs] && stage[StoreOfs].take_store) begin
      store_q <= fill_st_data;
    end
  end

  assign free_valid = valid[StoreOfs] && stage[StoreOfs].take_store;
  assign free_port  = stage[StoreOfs].target.port;
  assign free_slot  = stage[StoreOfs].target.sdb_slot;

  // merge input
  // the bank select is registered, because it steers every bit of the merge inputs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_banks <= '0;
    end else if (valid[MergeOfs-1] && stage[MergeOfs-1].write) begin
      merge_banks <= BK_SECTORS'(1) << stage[MergeOfs-1].sector;
    end else begin
      merge_banks <= '0;
    end
  end
  assign merge_row = stage[MergeOfs].row;
  assign merge_old = stage[MergeOfs].has_data ? ring_rdata : bank_q;
  assign merge_op = stage[MergeOfs].take_store ? stage[MergeOfs].target.eng_op : BK_OP_WRITE;
  assign merge_store = stage[MergeOfs].take_store ? store_q : '0;

  // return data taken from the bank write
  logic [BK_SECTOR_BITS-1:0] ret_data_q;

  always_ff @(posedge clk) begin
    if (valid[WriteOfs] && stage[WriteOfs].ret && (stage[WriteOfs].target.eng_op == BK_OP_READ)) begin
      ret_data_q <= stage[WriteOfs].write ? write_data[stage[WriteOfs].sector] : '0;
    end
  end

  assign ret_valid = valid[RetOfs] && stage[RetOfs].ret;
  assign ret_port  = stage[RetOfs].target.port;
  always_comb begin
    ret.eng_id = stage[RetOfs].target.eng_id;
    ret.sector = stage[RetOfs].sector;
    ret.status = stage[RetOfs].status;
    ret.is_read = stage[RetOfs].target.eng_op == BK_OP_READ;
    ret.data = ret.is_read ? ret_data_q : '0;
  end

`ifndef SYNTHESIS
  a_store_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid[StoreOfs] && stage[StoreOfs].take_store && (stage[StoreOfs].status == BK_STATUS_OK)
      |-> fill_st_valid);
  a_ret_complete :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && fill_cmd.ret |-> fill_cmd.complete);
  a_fill_known :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !$isunknown(
      {
        fill_cmd.sector,
        fill_cmd.has_data,
        fill_cmd.complete,
        fill_cmd.ret,
        fill_cmd.status,
        fill_cmd.target,
        incoming.row
      }
  ));
`endif

endmodule
