module bk_data
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // bank commands from the tag pipes, valid in T3
    input logic         [BK_PIPES-1:0] bank_cmd_valid,
    input bk_bank_cmd_t                bank_cmd      [BK_PIPES],

    // store data per bank, one cycle after the bank read
    input logic        [BK_SECTORS-1:0] st_valid,
    input bk_st_data_t                  st_data [BK_SECTORS],

    // fill pass
    input logic         fill_valid,
    input bk_fill_cmd_t fill_cmd,
    input logic         fill_st_valid,
    input bk_st_data_t  fill_st_data,

    // completions towards the ports and store-data slot release
    output logic    [BK_PORTS-1:0] ret_valid,
    output bk_ret_t                ret          [BK_PORTS],
    output logic    [BK_PORTS-1:0] sdb_free,
    output logic    [BK_SDB_W-1:0] sdb_free_slot[BK_PORTS],

    // bank data for snoop responses and victim captures
    output logic            [BK_SECTORS-1:0] snp_data_valid,
    output bk_sector_data_t                  snp_data      [BK_SECTORS],
    output logic            [BK_SECTORS-1:0] cap_data_valid,
    output bk_sector_data_t                  cap_data      [BK_SECTORS]
);

  localparam int unsigned SetW = bk_clog2(CFG.sets);
  localparam int unsigned WayW = bk_clog2(CFG.ways);
  localparam int unsigned RowW = SetW + WayW;
  localparam int unsigned Rows = CFG.sets * CFG.ways;
  localparam int unsigned Stages = BK_SECTORS;
  localparam int unsigned Requesters = BK_PIPES * Stages + 2;

  typedef struct packed {
    logic [RowW-1:0]        row;
    bk_bank_op_e            op;
    logic [1:0]             port;
    logic [BK_ENG_ID_W-1:0] eng_id;
    bk_eng_op_e             eng_op;
    logic [BK_SDB_W-1:0]    sdb_slot;
    logic [BK_SNP_ID_W-1:0] tag;
    logic                   fail;
  } access_t;

  function automatic logic [BK_SDB_W-1:0] slot_after(input logic [BK_SDB_W-1:0] slot, input logic [1:0] k);
    logic [BK_SDB_W:0] next;
    next = {1'b0, slot} + (BK_SDB_W + 1)'(k);
    if (next >= (BK_SDB_W + 1)'(CFG.sdb_slots)) next = next - (BK_SDB_W + 1)'(CFG.sdb_slots);
    return next[BK_SDB_W-1:0];
  endfunction

  // command delay line, stage k serves access k
  logic         [    Stages-1:0] stage_valid    [BK_PIPES];
  bk_bank_cmd_t                  stage_cmd      [BK_PIPES] [    Stages];
  logic         [BK_SECTORS-1:0] stage_left     [BK_PIPES] [    Stages];
  logic         [    Stages-1:1] held_valid     [BK_PIPES];
  bk_bank_cmd_t                  held_cmd       [BK_PIPES] [1:Stages-1];
  logic         [BK_SECTORS-1:0] held_left      [BK_PIPES] [1:Stages-1];
  logic         [    Stages-1:1] held_valid_next[BK_PIPES];
  logic         [BK_SECTORS-1:0] held_left_next [BK_PIPES] [1:Stages-1];
  logic         [BK_SECTORS-1:0] held_first_next[BK_PIPES] [1:Stages-1];
  logic         [BK_SECTORS-1:0] stage_first    [BK_PIPES] [    Stages];
  logic         [    Stages-1:0] access_valid   [BK_PIPES];
  logic         [           1:0] access_bank    [BK_PIPES] [    Stages];
  access_t                       access         [BK_PIPES] [    Stages];

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_pipes
    always_comb begin
      stage_valid[p][0] = bank_cmd_valid[p] && (bank_cmd[p].op != BK_BANK_NONE);
      stage_cmd[p][0]   = bank_cmd[p];
      stage_left[p][0]  = bank_cmd[p].booked;
      for (int k = 1; k < Stages; k++) begin
        stage_valid[p][k] = held_valid[p][k];
        stage_cmd[p][k]   = held_cmd[p][k];
        stage_left[p][k]  = held_left[p][k];
      end
    end

    // what each held stage will hold in the next cycle
    always_comb begin
      for (int k = 1; k < Stages; k++) begin
        held_left_next[p][k]  = stage_left[p][k-1] & ~stage_first[p][k-1];
        held_valid_next[p][k] = stage_valid[p][k-1] && (held_left_next[p][k] != '0);
        held_first_next[p][k] = held_left_next[p][k] & (~held_left_next[p][k] + BK_SECTORS'(1));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_valid[p] <= '0;
      end else begin
        held_valid[p] <= held_valid_next[p];
      end
    end

    // Stage 1 loads on every command, so the bank operation decode of a new command drives no load enables.
    always_ff @(posedge clk) begin
      for (int k = 1; k < Stages; k++) begin
        if ((k == 1) ? bank_cmd_valid[p] : stage_valid[p][k-1]) begin
          held_cmd[p][k]  <= stage_cmd[p][k-1];
          held_left[p][k] <= held_left_next[p][k];
        end
      end
    end

    for (genvar k = 0; k < Stages; k++) begin : g_stages
      logic alternate;
      assign stage_first[p][k] = stage_left[p][k] & (~stage_left[p][k] + BK_SECTORS'(1));
      always_comb begin
        access_bank[p][k] = '0;
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (stage_first[p][k][s]) access_bank[p][k] = 2'(s);
        end
      end
      assign alternate = (stage_cmd[p][k].op == BK_BANK_SNOOP) && stage_cmd[p][k].alt_mask[access_bank[p][k]];
      assign access_valid[p][k] = stage_valid[p][k] &&
          (stage_cmd[p][k].hit[access_bank[p][k]] || stage_cmd[p][k].fail[access_bank[p][k]] || alternate);
      always_comb begin
        access[p][k].row = {
          SetW'(stage_cmd[p][k].set), WayW'(alternate ? stage_cmd[p][k].alt_way : stage_cmd[p][k].way)
        };
        access[p][k].op = stage_cmd[p][k].op;
        access[p][k].port = stage_cmd[p][k].port;
        access[p][k].eng_id = stage_cmd[p][k].eng_id;
        access[p][k].eng_op = stage_cmd[p][k].eng_op;
        access[p][k].sdb_slot = slot_after(stage_cmd[p][k].sdb_slot, 2'(k));
        access[p][k].tag = (stage_cmd[p][k].op == BK_BANK_CAPTURE) ?
            BK_SNP_ID_W'(stage_cmd[p][k].victim) : stage_cmd[p][k].snp_id;
        access[p][k].fail = stage_cmd[p][k].fail[access_bank[p][k]];
      end
    end
  end

  // fill pass
  logic                             fill_read_valid;
  logic        [               1:0] fill_read_bank;
  logic        [          RowW-1:0] fill_read_row;
  logic        [    BK_SECTORS-1:0] fill_merge_banks;
  bk_eng_op_e                       fill_merge_op;
  logic        [          RowW-1:0] fill_merge_row;
  logic        [BK_SECTOR_BITS-1:0] fill_merge_old;
  bk_st_data_t                      fill_merge_store;
  logic                             fill_free_valid;
  logic        [               1:0] fill_free_port;
  logic        [      BK_SDB_W-1:0] fill_free_slot;
  logic                             fill_ret_valid;
  logic        [               1:0] fill_ret_port;
  bk_ret_t                          fill_ret;
  logic        [BK_SECTOR_BITS-1:0] bank_rdata       [BK_SECTORS];
  logic        [BK_SECTOR_BITS-1:0] write_data       [BK_SECTORS];
  logic        [          RowW-1:0] write_row        [BK_SECTORS];
  logic        [    BK_SECTORS-1:0] write_valid;

  bk_data_fill #(
      .SET_W(SetW),
      .WAY_W(WayW)
  ) u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .fill_valid   (fill_valid),
      .fill_cmd     (fill_cmd),
      .fill_st_valid(fill_st_valid),
      .fill_st_data (fill_st_data),
      .bank_rdata   (bank_rdata),
      .write_data   (write_data),
      .read_valid   (fill_read_valid),
      .read_bank    (fill_read_bank),
      .read_row     (fill_read_row),
      .merge_banks  (fill_merge_banks),
      .merge_op     (fill_merge_op),
      .merge_row    (fill_merge_row),
      .merge_old    (fill_merge_old),
      .merge_store  (fill_merge_store),
      .free_valid   (fill_free_valid),
      .free_port    (fill_free_port),
      .free_slot    (fill_free_slot),
      .ret_valid    (fill_ret_valid),
      .ret_port     (fill_ret_port),
      .ret          (fill_ret)
  );

  // banks
  logic    [Requesters-1:0] bank_requests   [BK_SECTORS];
  logic    [BK_SECTORS-1:0] read_tag_valid;
  access_t                  read_tag        [BK_SECTORS];
  // The read data of a bank goes to its port behind a select of its own, registered with the read tag in
  // copies that synthesis keeps apart, one per quarter of the sector, so that the select reaches the
  // response pins without the tag decode and its fan-out.
  localparam int unsigned ReturnCopies = 4;
  localparam int unsigned ReturnSlice = BK_SECTOR_BITS / ReturnCopies;
  logic [ReturnCopies-1:0] return_read[BK_PORTS][BK_SECTORS];
  logic    [BK_SECTORS-1:0] rmw_valid;
  logic    [BK_SECTORS-1:0] fill_merge_here;

  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_banks
    logic    read_enable;
    logic    fill_read_here;
    access_t read_access;
    access_t booked_access;
    logic address_enable;
    logic [RowW-1:0] address_row;

    // one access per bank per cycle, so the requesters are or-ed together
    assign fill_read_here = fill_read_valid && (fill_read_bank == 2'(b));
    always_comb begin
      read_access = '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 0; k < Stages; k++) begin
          bank_requests[b][p*Stages+k] = access_valid[p][k] && (access_bank[p][k] == 2'(b));
          if (bank_requests[b][p*Stages+k]) read_access = read_access | access[p][k];
        end
      end
      bank_requests[b][Requesters-2] = fill_read_here;
      bank_requests[b][Requesters-1] = write_valid[b];
    end
    assign read_enable = |bank_requests[b][Requesters-2:0];

    // The read tag follows the bookings instead of the access decode, which keeps the hit checks off its
    // wide load. Only the operation that booked a bank slot can use it. The latest commands are picked last.
    always_comb begin
      booked_access = '0;
      for (int k = Stages - 1; k >= 0; k--) begin
        for (int p = BK_PIPES - 1; p >= 0; p--) begin
          if (stage_valid[p][k] && stage_first[p][k][b]) begin
            booked_access = access[p][k];
            booked_access.row = {
              SetW'(stage_cmd[p][k].set),
              WayW'(((stage_cmd[p][k].op == BK_BANK_SNOOP) && stage_cmd[p][k].alt_mask[b]) ?
                  stage_cmd[p][k].alt_way : stage_cmd[p][k].way)
            };
          end
        end
      end
    end

    // The macro enable and address take the bookings without the hit and snoop decode, so a booked sector that
    // missed merely reads the bank in vain. The held stages are decoded a cycle ahead into a register, so the
    // macros see that register, the fill read and the new commands. Bookings are exclusive per bank and cycle
    // (a_booking_once), so the candidates are or-ed without priority. A new command counts only with a bank
    // operation, because flip probes carry a full mask but book no slot. Only snoops carry an alternate mask.
    logic                held_address_enable;
    logic [    RowW-1:0] held_address_row;
    logic                held_enable_next;
    logic [    RowW-1:0] held_row_next;
    logic [BK_PIPES-1:0] new_select;
    logic [    RowW-1:0] new_row             [BK_PIPES];

    always_comb begin
      held_enable_next = 1'b0;
      held_row_next = '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 1; k < Stages; k++) begin
          if (held_valid_next[p][k] && held_first_next[p][k][b]) begin
            held_enable_next = 1'b1;
            held_row_next = held_row_next | {
              SetW'(stage_cmd[p][k-1].set),
              WayW'(stage_cmd[p][k-1].alt_mask[b] ? stage_cmd[p][k-1].alt_way : stage_cmd[p][k-1].way)
            };
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_address_enable <= 1'b0;
      end else begin
        held_address_enable <= held_enable_next;
      end
    end

    always_ff @(posedge clk) begin
      held_address_row <= held_row_next;
    end

    // first access of a new command, decoded by the tag pipe
    for (genvar p = 0; p < BK_PIPES; p++) begin : g_new
      assign new_select[p] = bank_cmd_valid[p] && bank_cmd[p].first_bank[b];
      assign new_row[p] = {SetW'(bank_cmd[p].set), WayW'(bank_cmd[p].first_way)};
    end

    always_comb begin
      address_enable = fill_read_here || held_address_enable || (new_select != '0);
      address_row = (fill_read_here ? fill_read_row : '0) | (held_address_enable ? held_address_row : '0);
      for (int p = 0; p < BK_PIPES; p++) begin
        if (new_select[p]) address_row = address_row | new_row[p];
      end
    end

    bk_ram_sp #(
        .DEPTH(Rows),
        .WIDTH(BK_SECTOR_BITS)
    ) u_bank (
        .clk  (clk),
        .ce   (address_enable || write_valid[b]),
        .we   (write_valid[b]),
        .addr (write_valid[b] ? write_row[b] : address_row),
        .wdata(write_data[b]),
        .rdata(bank_rdata[b])
    );

    // read tag for the data leaving the bank next cycle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_tag_valid[b] <= 1'b0;
      end else begin
        read_tag_valid[b] <= read_enable && !fill_read_here;
      end
    end

    // loaded in every cycle, and only read_tag_valid tells that it holds a read
    always_ff @(posedge clk) begin
      read_tag[b] <= booked_access;
    end

    (* keep *) logic [BK_PORTS-1:0][ReturnCopies-1:0] return_read_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        return_read_q <= '0;
      end else begin
        for (int q = 0; q < BK_PORTS; q++) begin
          return_read_q[q] <= {ReturnCopies{read_enable && !fill_read_here && (booked_access.port == 2'(q)) &&
                                            (booked_access.op == BK_BANK_READ)}};
        end
      end
    end

    for (genvar q = 0; q < BK_PORTS; q++) begin : g_return
      assign return_read[q][b] = return_read_q[q];
    end

    // merge with store data
    logic                             merge_valid;
    bk_eng_op_e                       merge_op;
    logic        [          RowW-1:0] merge_row;
    logic        [BK_SECTOR_BITS-1:0] merge_old;
    bk_st_data_t                      merge_store;

    assign rmw_valid[b] = read_tag_valid[b] && (read_tag[b].op == BK_BANK_RMW);
    assign fill_merge_here[b] = fill_merge_banks[b];
    // a failed store sector frees its store-data slot and leaves the bank as it is
    assign merge_valid = (rmw_valid[b] && !read_tag[b].fail) || fill_merge_here[b];
    assign merge_op = fill_merge_here[b] ? fill_merge_op : read_tag[b].eng_op;
    assign merge_row = fill_merge_here[b] ? fill_merge_row : read_tag[b].row;
    assign merge_old = fill_merge_here[b] ? fill_merge_old : bank_rdata[b];
    assign merge_store = fill_merge_here[b] ? fill_merge_store : st_data[b];

    bk_data_merge #(
        .ROW_W(RowW)
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (merge_valid),
        .in_op    (merge_op),
        .in_row   (merge_row),
        .in_old   (merge_old),
        .in_store (merge_store),
        .out_valid(write_valid[b]),
        .out_row  (write_row[b]),
        .out_data (write_data[b])
    );

    // snoop and capture data
    assign snp_data_valid[b] = read_tag_valid[b] && (read_tag[b].op == BK_BANK_SNOOP);
    assign snp_data[b].tag = read_tag[b].tag;
    assign snp_data[b].sector = 2'(b);
    assign snp_data[b].data = bank_rdata[b];
    assign cap_data_valid[b] = read_tag_valid[b] && (read_tag[b].op == BK_BANK_CAPTURE);
    assign cap_data[b].tag = read_tag[b].tag;
    assign cap_data[b].sector = 2'(b);
    assign cap_data[b].data = bank_rdata[b];
  end

  // returns and slot release per port
  logic [BK_SECTORS:0] ret_sources [BK_PORTS];
  logic [BK_SECTORS:0] free_sources[BK_PORTS];

  always_comb begin
    for (int q = 0; q < BK_PORTS; q++) begin
      ret_valid[q] = 1'b0;
      ret[q] = '0;
      sdb_free[q] = 1'b0;
      sdb_free_slot[q] = '0;
      for (int b = 0; b < BK_SECTORS; b++) begin
        ret_sources[q][b] = read_tag_valid[b] && (read_tag[b].port == 2'(q)) &&
            ((read_tag[b].op == BK_BANK_READ) || (read_tag[b].op == BK_BANK_RMW));
        free_sources[q][b] = rmw_valid[b] && (read_tag[b].port == 2'(q));
        if (ret_sources[q][b]) begin
          ret_valid[q]   = 1'b1;
          ret[q].eng_id  = ret[q].eng_id | read_tag[b].eng_id;
          ret[q].sector  = ret[q].sector | 2'(b);
          ret[q].is_read = ret[q].is_read | (read_tag[b].op == BK_BANK_READ);
          if (read_tag[b].fail) ret[q].status = BK_STATUS_ERR;
        end
        for (int s = 0; s < ReturnCopies; s++) begin
          if (return_read[q][b][s]) begin
            ret[q].data[s*ReturnSlice+:ReturnSlice] =
                ret[q].data[s*ReturnSlice+:ReturnSlice] | bank_rdata[b][s*ReturnSlice+:ReturnSlice];
          end
        end
        if (free_sources[q][b]) begin
          sdb_free[q] = 1'b1;
          sdb_free_slot[q] = sdb_free_slot[q] | read_tag[b].sdb_slot;
        end
      end
      ret_sources[q][BK_SECTORS]  = fill_ret_valid && (fill_ret_port == 2'(q));
      free_sources[q][BK_SECTORS] = fill_free_valid && (fill_free_port == 2'(q));
      if (ret_sources[q][BK_SECTORS]) begin
        ret_valid[q] = 1'b1;
        ret[q] = ret[q] | fill_ret;
      end
      if (free_sources[q][BK_SECTORS]) begin
        sdb_free[q] = 1'b1;
        sdb_free_slot[q] = sdb_free_slot[q] | fill_free_slot;
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar q = 0; q < BK_PORTS; q++) begin : g_return_checks
    for (genvar b = 0; b < BK_SECTORS; b++) begin : g_bank
      a_return_select :
      assert property (@(posedge clk) disable iff (!rst_n)
          return_read[q][b] == {ReturnCopies{read_tag_valid[b] && (read_tag[b].port == 2'(q)) &&
                                             (read_tag[b].op == BK_BANK_READ)}});
    end
  end
  for (genvar b = 0; b < BK_SECTORS; b++) begin : g_bank_checks
    a_bank_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bank_requests[b]));
    a_store_data :
    assert property (@(posedge clk) disable iff (!rst_n) rmw_valid[b] |-> st_valid[b]);
    a_merge_once :
    assert property (@(posedge clk) disable iff (!rst_n) !(rmw_valid[b] && fill_merge_here[b]));
    a_booked_access :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_banks[b].read_enable && !g_banks[b].fill_read_here |->
        g_banks[b].booked_access == g_banks[b].read_access && g_banks[b].address_enable &&
        g_banks[b].address_row == g_banks[b].read_access.row);
    a_fill_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_banks[b].fill_read_here |-> g_banks[b].address_row == fill_read_row);

    // bookings that may drive the bank address
    logic [BK_PIPES*Stages:0] bookings;
    always_comb begin
      bookings[BK_PIPES*Stages] = g_banks[b].fill_read_here;
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 0; k < Stages; k++) begin
          bookings[p*Stages+k] = stage_valid[p][k] && stage_first[p][k][b];
        end
      end
    end
    a_booking_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bookings));

    // the registered address of the held stages against the stages themselves
    logic            held_booked;
    logic [RowW-1:0] held_booked_row;
    always_comb begin
      held_booked = 1'b0;
      held_booked_row = '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 1; k < Stages; k++) begin
          if (stage_valid[p][k] && stage_first[p][k][b]) begin
            held_booked = 1'b1;
            held_booked_row = {
              SetW'(stage_cmd[p][k].set),
              WayW'(stage_cmd[p][k].alt_mask[b] ? stage_cmd[p][k].alt_way : stage_cmd[p][k].way)
            };
          end
        end
      end
    end
    a_held_address :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_banks[b].held_address_enable == held_booked &&
        (!held_booked || g_banks[b].held_address_row == held_booked_row));
  end

  for (genvar q = 0; q < BK_PORTS; q++) begin : g_port_checks
    a_ret_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ret_sources[q]));
    a_free_once :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(free_sources[q]));
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_cmd_checks
    a_cmd_known :
    assert property (@(posedge clk) disable iff (!rst_n) bank_cmd_valid[p] |-> !$isunknown(
        {bank_cmd[p].op, bank_cmd[p].booked, bank_cmd[p].hit, bank_cmd[p].alt_mask}
    ));
    a_cmd_booked :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_cmd_valid[p] |-> ((bank_cmd[p].hit | bank_cmd[p].fail | bank_cmd[p].alt_mask) & ~bank_cmd[p].booked) == '0);
    a_fail_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_cmd_valid[p] |-> (bank_cmd[p].fail & (bank_cmd[p].hit | bank_cmd[p].alt_mask)) == '0);
    a_alt_snoop :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_cmd_valid[p] && (bank_cmd[p].alt_mask != '0) |-> bank_cmd[p].op == BK_BANK_SNOOP);

    // the first access as the tag pipe decodes it
    logic [BK_WAY_W-1:0] first_way;
    always_comb begin
      first_way = '0;
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (stage_first[p][0][s]) first_way = bank_cmd[p].alt_mask[s] ? bank_cmd[p].alt_way : bank_cmd[p].way;
      end
    end
    a_cmd_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_cmd_valid[p] |-> bank_cmd[p].first_bank == (stage_valid[p][0] ? stage_first[p][0] : '0) &&
        (bank_cmd[p].first_bank == '0 || bank_cmd[p].first_way == first_way));
  end
`endif

endmodule
