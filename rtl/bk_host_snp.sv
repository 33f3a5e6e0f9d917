module bk_host_snp
  import bk_pkg::*;
#(
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0,
    parameter int unsigned SLOTS = BK_SNOOPS_OUT
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic    snp_valid,
    input  bk_snp_t snp,
    output logic    snp_ready,

    // snoops through the tag pipes
    output logic            [  BK_PIPES-1:0] snp_cand_valid,
    output bk_pipe_op_t                      snp_cand       [  BK_PIPES],
    input  logic            [  BK_PIPES-1:0] snp_grant,
    output logic            [BK_SECTORS-1:0] snp_hold,
    input  logic            [  BK_PIPES-1:0] snp_res_valid,
    input  bk_snp_res_t                      snp_res        [  BK_PIPES],
    input  logic            [BK_SECTORS-1:0] snp_data_valid,
    input  bk_sector_data_t                  snp_data       [BK_SECTORS],
    input  logic                             vsnp_data_valid,
    input  bk_sector_data_t                  vsnp_data,
    output logic                             vsnp_data_ready,

    // completion acknowledges from the MSHR file and for flip grants
    input  logic    ack_valid,
    input  bk_ack_t ack,
    output logic    ack_ready,
    input  logic    fack_valid,
    input  bk_ack_t fack,
    output logic    fack_ready,

    output logic          srsp_valid,
    output bk_srsp_flit_t srsp,
    input  logic          srsp_ready,

    output logic    err_valid,
    output bk_err_t err,
    input  logic    err_taken
);

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned LEVEL_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    bk_snp_op_e             op;
    logic [BK_SNP_ID_W-1:0] id;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SECTORS-1:0]  mask;
  } snoop_t;

  function automatic logic [1:0] lowest(input logic [BK_SECTORS-1:0] mask);
    logic [1:0] result;
    result = '0;
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (mask[s]) result = 2'(s);
    end
    return result;
  endfunction

  function automatic logic [SLOT_W-1:0] encode(input logic [SLOTS-1:0] onehot);
    logic [SLOT_W-1:0] result;
    result = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (onehot[i]) result = result | SLOT_W'(i);
    end
    return result;
  endfunction

  // snoop slots
  logic          [         SLOTS-1:0] slot_busy;
  logic          [         SLOTS-1:0] slot_res;
  snoop_t                             slot_snoop    [     SLOTS];
  logic          [    BK_SECTORS-1:0] slot_kept     [     SLOTS];
  logic          [    BK_SECTORS-1:0] slot_datamask [     SLOTS];
  logic          [    BK_SECTORS-1:0] slot_wbpend   [     SLOTS];
  logic          [         SLOTS-1:0] slot_error;
  logic          [    BK_SECTORS-1:0] slot_got      [     SLOTS];
  logic          [         SLOTS-1:0] slot_ready;

  logic          [         SLOTS-1:0] free;
  logic          [         SLOTS-1:0] alloc;
  logic                               accept;
  snoop_t                             incoming;

  logic          [         SLOTS-1:0] res_hit       [  BK_PIPES];
  logic          [         SLOTS-1:0] data_hit      [BK_SECTORS];
  logic          [         SLOTS-1:0] vsnp_hit;
  logic                               vsnp_fire;

  // sender
  logic                               send_active;
  logic          [        SLOT_W-1:0] send_slot;
  logic          [    BK_SECTORS-1:0] send_left;
  logic                               send_half;
  logic          [         SLOTS-1:0] pick;
  logic          [        SLOT_W-1:0] pick_slot;
  logic                               err_free;
  logic                               space;
  logic                               pop;
  logic          [       LEVEL_W-1:0] out_level;
  logic                               ack_turn;

  logic                               issue;
  logic                               issue_snoop;
  logic                               issue_start;
  logic                               issue_data;
  logic                               offer_data;
  logic          [        SLOT_W-1:0] issue_slot;
  logic          [               1:0] issue_sector;
  logic                               issue_half;
  logic                               issue_last;
  bk_srsp_flit_t                      issue_flit;
  logic                               raise;

  logic                               s1_valid;
  bk_srsp_flit_t                      s1_flit;
  logic                               s1_data;
  logic                               out_ready_in;
  bk_srsp_flit_t                      out_flit;
  logic          [BK_SECTOR_BITS-1:0] bank_rdata    [BK_SECTORS];

  // the agent field is not checked, and acknowledges carry no status on the channel
  logic                               unused_fields;
  assign unused_fields = ^{snp.agent, ack.status, fack.status};

  // slot allocation
  assign free = ~slot_busy;
  assign alloc = free & (~free + SLOTS'(1));
  assign snp_ready = enable && (free != '0);
  assign accept = snp_valid && snp_ready;
  assign incoming = '{op: snp.op, id: snp.id, line: snp.line, mask: snp.mask};

  // one candidate queue per pipe, in arrival order
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipes
    snoop_t head;
    logic   push_ready;

    bk_fifo #(
        .T    (snoop_t),
        .DEPTH(SLOTS)
    ) u_cand (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (accept && snp.line[0] == 1'(p)),
        .in_ready (push_ready),
        .in_data  (incoming),
        .out_valid(snp_cand_valid[p]),
        .out_ready(snp_grant[p]),
        .out_data (head),
        /* verilator lint_off PINCONNECTEMPTY */
        .level    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_comb begin
      snp_cand[p] = '0;
      snp_cand[p].kind = BK_KIND_SNOOP;
      snp_cand[p].snp_op = head.op;
      snp_cand[p].snp_id = head.id;
      snp_cand[p].line = head.line;
      snp_cand[p].mask = head.mask;
    end

    always_comb begin
      for (int i = 0; i < SLOTS; i++) begin
        res_hit[p][i] = snp_res_valid[p] && slot_busy[i] && !slot_res[i] && slot_snoop[i].id == snp_res[p].id;
      end
    end
  end

  // A pipe with two or more snoops waiting holds the banks of every waiting snoop from other operations and
  // fills, so that a burst is picked back to back once the bookings made before it have passed. A single
  // snoop claims its own slots.
  logic [SLOTS-1:0] waiting[BK_PIPES];
  logic [BK_SECTORS-1:0] waiting_banks;
  logic burst;

  always_comb begin
    waiting_banks = '0;
    burst = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < SLOTS; i++) begin
        waiting[p][i] = slot_busy[i] && !slot_res[i] && (slot_snoop[i].line[0] == 1'(p));
        if (waiting[p][i]) waiting_banks = waiting_banks | slot_snoop[i].mask;
      end
      if ((waiting[p] & (waiting[p] - SLOTS'(1))) != '0) burst = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snp_hold <= '0;
    else snp_hold <= burst ? waiting_banks : '0;
  end

  // snoop data into the per-bank buffers
  assign vsnp_data_ready = !vsnp_data_valid || !snp_data_valid[vsnp_data.sector];
  assign vsnp_fire = vsnp_data_valid && vsnp_data_ready;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      vsnp_hit[i] = vsnp_fire && slot_busy[i] && slot_snoop[i].id == vsnp_data.tag;
      for (int b = 0; b < BK_SECTORS; b++) begin
        data_hit[b][i] = snp_data_valid[b] && slot_busy[i] && slot_snoop[i].id == snp_data[b].tag;
      end
    end
  end

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_banks
    logic                      write;
    logic [        SLOT_W-1:0] write_slot;
    logic [BK_SECTOR_BITS-1:0] write_data;
    logic                      vsnp_here;

    assign vsnp_here = vsnp_fire && vsnp_data.sector == 2'(b);
    assign write = snp_data_valid[b] || vsnp_here;
    assign write_slot = snp_data_valid[b] ? encode(data_hit[b]) : encode(vsnp_hit);
    assign write_data = snp_data_valid[b] ? snp_data[b].data : vsnp_data.data;

    bk_ram_2p #(
        .DEPTH(SLOTS),
        .WIDTH(BK_SECTOR_BITS)
    ) u_buffer (
        .clk  (clk),
        .re   (offer_data && issue_sector == 2'(b)),
        .raddr(issue_slot),
        .rdata(bank_rdata[b]),
        .we   (write),
        .waddr(write_slot),
        .wdata(write_data)
    );
  end

  // slot state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy <= '0;
      slot_res  <= '0;
      for (int i = 0; i < SLOTS; i++) slot_got[i] <= '0;
    end else begin
      for (int i = 0; i < SLOTS; i++) begin
        if (accept && alloc[i]) begin
          slot_busy[i] <= 1'b1;
          slot_res[i]  <= 1'b0;
          slot_got[i]  <= '0;
        end else begin
          if (res_hit[0][i] || res_hit[1][i]) slot_res[i] <= 1'b1;
          for (int b = 0; b < BK_SECTORS; b++) begin
            if (data_hit[b][i] || (vsnp_hit[i] && vsnp_data.sector == 2'(b))) slot_got[i][b] <= 1'b1;
          end
        end
      end
      if (issue_snoop && issue_last) slot_busy[issue_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < SLOTS; i++) begin
      if (accept && alloc[i]) slot_snoop[i] <= incoming;
      for (int p = 0; p < BK_PIPES; p++) begin
        if (res_hit[p][i]) begin
          slot_kept[i] <= snp_res[p].kept_s;
          slot_datamask[i] <= snp_res[p].bank_data | snp_res[p].victim_data;
          slot_wbpend[i] <= snp_res[p].wbpend;
          slot_error[i] <= snp_res[p].error;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      slot_ready[i] = slot_busy[i] && slot_res[i] && slot_got[i] == slot_datamask[i] &&
          !(send_active && send_slot == SLOT_W'(i));
    end
  end

  // response order among finished snoops
  bk_rr_arb #(
      .N(SLOTS)
  ) u_pick (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (slot_ready),
      .grant(pick),
      .take (issue_start)
  );

  assign pick_slot = encode(pick);

  // The buffer is read for the flit on offer whether or not it issues, which keeps the output space out of the
  // read enable. A flit that does not issue leaves no trace, because its data is only used from s1.
  assign offer_data = issue_data && (send_active || slot_ready != '0);

  // flit issue, snoop responses ahead of acknowledges
  assign err_free = !err_valid || err_taken;
  assign pop = srsp_valid && srsp_ready;
  assign space = 32'(out_level) + 32'(s1_valid) - 32'(pop) < OUT_DEPTH;

  always_comb begin
    issue = 1'b0;
    issue_snoop = 1'b0;
    issue_start = 1'b0;
    issue_slot = send_active ? send_slot : pick_slot;
    issue_sector = send_active ? lowest(send_left) : lowest(slot_datamask[pick_slot]);
    issue_half = send_active && send_half;
    issue_data = send_active || slot_datamask[pick_slot] != '0;
    issue_last = send_active ? send_half && $onehot(send_left) : slot_datamask[pick_slot] == '0;
    ack_ready = 1'b0;
    fack_ready = 1'b0;
    raise = 1'b0;

    if (space) begin
      if (send_active) begin
        issue = 1'b1;
        issue_snoop = 1'b1;
      end else if (slot_ready != '0) begin
        if (!slot_error[pick_slot] || err_free) begin
          issue = 1'b1;
          issue_snoop = 1'b1;
          issue_start = 1'b1;
          raise = slot_error[pick_slot];
        end
      end else if (fack_valid && (ack_turn || !ack_valid)) begin
        issue = 1'b1;
        fack_ready = 1'b1;
      end else if (ack_valid) begin
        issue = 1'b1;
        ack_ready = 1'b1;
      end
    end

    issue_flit = '0;
    issue_flit.agent = AGENT_ID;
    if (issue_snoop) begin
      issue_flit.op = BK_SRSP_SNOOP;
      issue_flit.id = slot_snoop[issue_slot].id;
      issue_flit.mask = slot_snoop[issue_slot].mask;
      issue_flit.kept_s = slot_kept[issue_slot];
      issue_flit.datamask = slot_datamask[issue_slot];
      issue_flit.wbpend = slot_wbpend[issue_slot];
      issue_flit.error = slot_error[issue_slot];
      issue_flit.sector = issue_data ? issue_sector : 2'd0;
      issue_flit.half = issue_half;
      issue_flit.last = issue_last;
    end else begin
      issue_flit.op   = BK_SRSP_COMPACK;
      issue_flit.id   = fack_ready ? fack.txn : ack.txn;
      issue_flit.mask = fack_ready ? fack.mask : ack.mask;
      issue_flit.last = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_active <= 1'b0;
      send_left <= '0;
      send_half <= 1'b0;
      ack_turn <= 1'b0;
      s1_valid <= 1'b0;
      s1_data <= 1'b0;
    end else begin
      if (issue_start) begin
        send_active <= slot_datamask[pick_slot] != '0;
        send_left   <= slot_datamask[pick_slot];
        send_half   <= 1'b1;
      end else if (issue_snoop) begin
        send_half <= !send_half;
        if (send_half) send_left[issue_sector] <= 1'b0;
        if (issue_last) send_active <= 1'b0;
      end
      if (ack_ready || fack_ready) ack_turn <= !ack_turn;
      s1_valid <= issue;
      s1_data  <= issue && issue_snoop && issue_data;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_start) send_slot <= pick_slot;
    if (issue) s1_flit <= issue_flit;
  end

  // data joins its flit a cycle after the buffer read
  always_comb begin
    out_flit = s1_flit;
    if (s1_data) begin
      out_flit.data = s1_flit.half ? bank_rdata[s1_flit.sector][BK_SECTOR_BITS-1:BK_FLIT_BITS] :
          bank_rdata[s1_flit.sector][BK_FLIT_BITS-1:0];
    end
  end

  bk_fifo #(
      .T    (bk_srsp_flit_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s1_valid),
      .in_ready (out_ready_in),
      .in_data  (out_flit),
      .out_valid(srsp_valid),
      .out_ready(srsp_ready),
      .out_data (srsp),
      .level    (out_level)
  );

  // device-bias snoop error, raised with its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_valid <= 1'b0;
    else if (raise) err_valid <= 1'b1;
    else if (err_taken) err_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (raise) err <= '{code: BK_ERR_SNP_DEVICE, addr: {slot_snoop[pick_slot].line, 8'h00}};
  end

`ifndef SYNTHESIS
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid |-> out_ready_in);
  a_vsnp_owner :
  assert property (@(posedge clk) disable iff (!rst_n) vsnp_fire |-> $onehot(vsnp_hit));
  a_mask_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> snp.mask != '0);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({issue_snoop, ack_ready, fack_ready}));
  a_idle_without_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !snp_ready);

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipe_check
    a_cand_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && snp.line[0] == 1'(p) |-> g_pipes[p].push_ready);
    logic [BK_SECTORS-1:0] head_mask;
    assign head_mask = snp_cand[p].mask;
    a_hold_covers_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      burst && snp_cand_valid[p] |=> (snp_hold & $past(head_mask)) == $past(head_mask));
    a_res_known :
    assert property (@(posedge clk) disable iff (!rst_n) snp_res_valid[p] |-> $onehot(res_hit[p]));
    a_res_data_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_res_valid[p] |-> (snp_res[p].bank_data & snp_res[p].victim_data) == '0);
  end

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_bank_check
    a_data_owner :
    assert property (@(posedge clk) disable iff (!rst_n) snp_data_valid[b] |-> $onehot(data_hit[b]));
  end

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot_check
    a_snoop_id_unique :
    assert property (@(posedge clk) disable iff (!rst_n) accept |-> !(slot_busy[i] && slot_snoop[i].id == snp.id));
    a_got_expected :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_busy[i] && slot_res[i] |-> (slot_got[i] & ~slot_datamask[i]) == '0);
  end
`endif

endmodule
