module bk_mem_axi_rd
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic err_room,

    input  logic       mrd_valid,
    input  bk_mem_rd_t mrd,
    output logic       mrd_ready,

    output logic       axi_ar_valid,
    output bk_axi_ax_t axi_ar,
    input  logic       axi_ar_ready,
    input  logic       axi_r_valid,
    input  bk_axi_r_t  axi_r,
    output logic       axi_r_ready,

    output logic     mfill_valid,
    output bk_fill_t mfill,
    input  logic     mfill_ready,

    output logic    err_valid,
    output bk_err_t err,
    output logic    fill_event
);

  localparam int unsigned IDS = CFG.mshrs;
  localparam int unsigned ID_W = bk_clog2(IDS);
  localparam int unsigned BURSTS = 4;

  logic [1:0]            first_sector;
  logic [1:0]            last_sector;
  logic                  skid_valid;
  bk_mem_rd_t            skid;
  logic                  skid_load;
  logic                  source_valid;
  bk_mem_rd_t            source;
  logic                  ar_load;
  logic [IDS-1:0]        push;
  logic                  r_take;
  logic                  hold_valid;
  logic                  hold_wanted;

  logic [1:0]            burst_first [IDS][BURSTS];
  logic [BK_SECTORS-1:0] burst_mask  [IDS][BURSTS];
  logic [1:0]            queue_head  [IDS];
  logic [1:0]            queue_tail  [IDS];
  logic [BURSTS-1:0]     queue_used  [IDS];
  logic [IDS-1:0]        queue_full;
  logic [1:0]            beat        [IDS];
  logic [BK_LINE_W-1:0]  id_line     [IDS];

  logic [ID_W-1:0]       r_id;
  logic [ID_W-1:0]       ar_id;
  logic                  r_known;
  logic [1:0]            r_sector;
  logic                  r_wanted;

  // The MSHR file's request register drives AR directly, to keep a cycle off every miss. A request
  // that AR does not take at once waits in the skid place, which keeps mrd_ready a register output.
  // Only this id's own push can take the room away, so AR stays valid until its handshake.
  assign mrd_ready = enable && !skid_valid;
  assign skid_load = mrd_valid && mrd_ready && !ar_load;
  assign source_valid = skid_valid || mrd_valid;
  assign source = skid_valid ? skid : mrd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (skid_load) begin
      skid_valid <= 1'b1;
    end else if (ar_load) begin
      skid_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_load) skid <= mrd;
  end

  // one burst from the lowest to the highest requested sector
  always_comb begin
    first_sector = 2'd0;
    last_sector = 2'd0;
    for (int sector = BK_SECTORS - 1; sector >= 0; sector--) begin
      if (source.mask[sector]) first_sector = 2'(sector);
    end
    for (int sector = 0; sector < BK_SECTORS; sector++) begin
      if (source.mask[sector]) last_sector = 2'(sector);
    end
  end

  assign ar_id = ID_W'(source.txn);
  assign axi_ar_valid = enable && source_valid && !queue_full[ar_id];
  assign ar_load = axi_ar_valid && axi_ar_ready;

  // each id checks its own full flag, which keeps the id select of AR valid off the push
  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      push[id] = enable && source_valid && axi_ar_ready && (ar_id == ID_W'(id)) && !queue_full[id];
    end
  end

  always_comb begin
    axi_ar.id = BK_AXI_ID_W'(source.txn);
    axi_ar.addr = {source.line, first_sector, 6'd0};
    axi_ar.len = 8'(last_sector - first_sector);
    axi_ar.size = BK_AXI_SIZE_64B;
    axi_ar.burst = BK_AXI_BURST_INCR;
  end

  // read data, beats of unrequested sectors inside a burst are dropped
  assign r_id = ID_W'(axi_r.id);
  assign r_known = (32'(axi_r.id) < IDS) && queue_used[r_id][0];
  assign r_sector = burst_first[r_id][queue_head[r_id]] + beat[r_id];
  assign r_wanted = r_known && burst_mask[r_id][queue_head[r_id]][r_sector];
  assign axi_r_ready = enable && err_room && (!hold_valid || mfill_ready);
  assign r_take = axi_r_valid && axi_r_ready;

  // Burst bookkeeping per id. The open bursts of an id are counted as a thermometer code, so that
  // its top bit is the full flag and no adder follows the late push, and each id decodes its own tail.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        queue_head[id] <= '0;
        queue_tail[id] <= '0;
        queue_used[id] <= '0;
        beat[id] <= '0;
      end
    end else begin
      for (int id = 0; id < IDS; id++) begin
        logic pop;
        pop = r_take && r_known && (r_id == ID_W'(id)) && axi_r.last;
        if (push[id]) queue_tail[id] <= queue_tail[id] + 2'd1;
        if (pop) queue_head[id] <= queue_head[id] + 2'd1;
        if (push[id] && !pop) queue_used[id] <= {queue_used[id][BURSTS-2:0], 1'b1};
        else if (pop && !push[id]) queue_used[id] <= {1'b0, queue_used[id][BURSTS-1:1]};
        if (r_take && r_known && (r_id == ID_W'(id))) beat[id] <= axi_r.last ? 2'd0 : beat[id] + 2'd1;
      end
    end
  end

  always_comb begin
    for (int id = 0; id < IDS; id++) begin
      queue_full[id] = queue_used[id][BURSTS-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < IDS; id++) begin
      if (push[id]) begin
        burst_first[id][queue_tail[id]] <= first_sector;
        burst_mask[id][queue_tail[id]] <= source.mask;
        id_line[id] <= source.line;
      end
    end
  end

  // fill output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
      hold_wanted <= 1'b0;
      err_valid <= 1'b0;
    end else begin
      if (r_take) hold_valid <= r_wanted;
      else if (mfill_ready) hold_valid <= 1'b0;
      if (r_take) hold_wanted <= r_wanted && !axi_r.resp[1];
      err_valid <= r_take && (!r_known || (r_wanted && axi_r.resp[1]));
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      mfill.txn <= BK_MSHR_W'(axi_r.id);
      mfill.sector <= r_sector;
      mfill.has_data <= 1'b1;
      mfill.excl <= 1'b1;
      mfill.status <= axi_r.resp[1] ? BK_STATUS_ERR : BK_STATUS_OK;
      mfill.last <= axi_r.last;
      mfill.data <= axi_r.data;
      err.code <= r_known ? BK_ERR_AXI_READ : BK_ERR_AXI_ID;
      err.addr <= r_known ? {id_line[r_id], 8'd0} : '0;
    end
  end

  assign mfill_valid = hold_valid;
  assign fill_event = mfill_valid && mfill_ready && hold_wanted;

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) axi_ar_valid && !axi_ar_ready |=> axi_ar_valid && $stable(
      axi_ar
  ));
  fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mfill_valid && !mfill_ready |=> mfill_valid && $stable(
      mfill
  ));
  burst_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n) axi_ar_valid |-> 32'(axi_ar.addr[7:6]) + 32'(axi_ar.len)
                   < BK_SECTORS);
  request_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) mrd_valid |-> mrd.mask != '0);
  skid_stable :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid && !ar_load |=> skid_valid && $stable(
      skid
  ));
  for (genvar id = 0; id < IDS; id++) begin : g_queue
    queue_thermometer :
    assert property (@(posedge clk) disable iff (!rst_n) (queue_used[id] & (queue_used[id] + 1'b1)) == '0);
  end
  push_matches_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) push == (ar_load ? (IDS'(1) << ar_id) : '0));
  closed_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !axi_r_ready && !mrd_ready);
`endif

endmodule
