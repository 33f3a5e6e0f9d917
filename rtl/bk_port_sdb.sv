module bk_port_sdb
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned SLOT_W = bk_clog2(CFG.sdb_slots)
) (
    input logic clk,
    input logic rst_n,

    // writes and merge reads from the ingress
    input  logic                     we,
    input  logic        [SLOT_W-1:0] waddr,
    input  bk_st_data_t              wdata,
    input  logic                     merge_re,
    input  logic        [SLOT_W-1:0] merge_raddr,
    output bk_st_data_t              rdata,
    output logic                     read_busy,

    // reads booked in the previous cycle by picks and fills of this port
    input logic        [BK_PIPES-1:0] picked_store,
    input bk_pipe_op_t                picked_op   [BK_PIPES],
    input logic                       fill_booked,
    input logic        [BK_SDB_W-1:0] fill_slot,

    // store data towards the banks and the fill pass
    output logic        [BK_SECTORS-1:0] st_valid,
    output bk_st_data_t                  st_data,
    output logic                         fill_st_valid
);

  // bookings arrive a cycle late, so their reads are placed one step closer
  localparam int unsigned PICK_FIRST = BK_BANK_OFS - 1;
  localparam int unsigned PICK_LAST = PICK_FIRST + BK_SECTORS - 1;
  localparam int unsigned FILL_AT = BK_FILL_RD_OFS - 1;
  localparam int unsigned PLAN = ((PICK_LAST > FILL_AT) ? PICK_LAST : FILL_AT) + 1;

  typedef struct packed {
    logic              valid;
    logic              fill;
    logic [1:0]        bank;
    logic [SLOT_W-1:0] slot;
  } read_t;

  typedef struct packed {
    logic       valid;
    logic       fill;
    logic [1:0] bank;
  } issued_t;

  read_t plan_q[PLAN];
  issued_t issued_q;
  read_t insert[PLAN];

  // booked reads, placed at their cycle offset
  always_comb begin
    for (int d = 0; d < PLAN; d++) begin
      insert[d] = '0;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (picked_store[p]) begin
        for (int k = 0; k < BK_SECTORS; k++) begin
          if (k < 32'(bk_popcount4(picked_op[p].mask))) begin
            insert[PICK_FIRST+k].valid = 1'b1;
            insert[PICK_FIRST+k].bank  = bk_nth_sector(picked_op[p].mask, 2'(k));
            insert[PICK_FIRST+k].slot  = SLOT_W'(picked_op[p].sdb_slot) + SLOT_W'(k);
          end
        end
      end
    end
    if (fill_booked) begin
      insert[FILL_AT].valid = 1'b1;
      insert[FILL_AT].fill  = 1'b1;
      insert[FILL_AT].slot  = SLOT_W'(fill_slot);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int d = 0; d < PLAN; d++) begin
        plan_q[d] <= '0;
      end
      issued_q <= '0;
    end else begin
      for (int d = 0; d < PLAN - 1; d++) begin
        plan_q[d] <= plan_q[d+1].valid ? plan_q[d+1] : insert[d+1];
      end
      plan_q[PLAN-1] <= '0;
      issued_q.valid <= plan_q[0].valid;
      issued_q.fill  <= plan_q[0].fill;
      issued_q.bank  <= plan_q[0].bank;
    end
  end

  assign read_busy = plan_q[0].valid;

  bk_ram_2p #(
      .DEPTH(CFG.sdb_slots),
      .WIDTH($bits(bk_st_data_t))
  ) u_ram (
      .clk  (clk),
      .re   (plan_q[0].valid || merge_re),
      .raddr(plan_q[0].valid ? plan_q[0].slot : merge_raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  assign st_data = rdata;
  always_comb begin
    st_valid = '0;
    if (issued_q.valid && !issued_q.fill) begin
      st_valid[issued_q.bank] = 1'b1;
    end
  end
  assign fill_st_valid = issued_q.valid && issued_q.fill;

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(plan_q[0].valid && merge_re));
  for (genvar d = 1; d < PLAN; d++) begin : g_plan_check
    a_plan_unique :
    assert property (@(posedge clk) disable iff (!rst_n) !(plan_q[d].valid && insert[d].valid));
  end
  initial begin
    assert (PICK_FIRST >= 1)
    else $fatal(1, "the bank slot offset must leave a cycle for the registered bookings");
  end
  a_picks_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(&picked_store));
`endif

endmodule
