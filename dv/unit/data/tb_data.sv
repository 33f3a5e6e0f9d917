module tb_data;
  import bk_pkg::*;

  import "DPI-C" function int bk_ref_fp32_init();
  import "DPI-C" function int unsigned bk_ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bk_ref_int32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bk_ref_fp32_mode_faults();

  localparam bk_cfg_t CFG = BK_CFG_SMALL;
  localparam int unsigned Sets = CFG.sets;
  localparam int unsigned Ways = CFG.ways;
  localparam int unsigned Rows = Sets * Ways;
  localparam int unsigned Slots = CFG.sdb_slots;
  localparam int unsigned Window = 64;
  localparam int unsigned RandomCycles = 40_000;
  localparam int unsigned MaxReports = 10;

  typedef enum int {
    KIND_READ,
    KIND_RMW,
    KIND_SNOOP,
    KIND_CAPTURE,
    KIND_FILL
  } kind_e;

  typedef logic [BK_SECTOR_BITS-1:0] sector_t;

  typedef struct {
    int unsigned cycle;
    kind_e       kind;
    int          bank;
    int          row;
    int          port;
    logic [5:0]  eng_id;
    bk_eng_op_e  op;
    int          slot;
    logic [7:0]  tag;
    bk_st_data_t store;
    int unsigned write_cycle;
  } read_event_t;

  typedef struct {
    int unsigned cycle;
    int          bank;
    int          row;
    sector_t     data;
  } write_event_t;

  // design under test
  logic                             clk;
  logic                             rst_n;
  logic            [  BK_PIPES-1:0] bank_cmd_valid;
  bk_bank_cmd_t                     bank_cmd       [  BK_PIPES];
  logic            [BK_SECTORS-1:0] st_valid;
  bk_st_data_t                      st_data        [BK_SECTORS];
  logic                             fill_valid;
  bk_fill_cmd_t                     fill_cmd;
  logic                             fill_st_valid;
  bk_st_data_t                      fill_st_data;
  logic            [  BK_PORTS-1:0] ret_valid;
  bk_ret_t                          ret            [  BK_PORTS];
  logic            [  BK_PORTS-1:0] sdb_free;
  logic            [  BK_SDB_W-1:0] sdb_free_slot  [  BK_PORTS];
  logic            [BK_SECTORS-1:0] snp_data_valid;
  bk_sector_data_t                  snp_data       [BK_SECTORS];
  logic            [BK_SECTORS-1:0] cap_data_valid;
  bk_sector_data_t                  cap_data       [BK_SECTORS];

  bk_data #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .bank_cmd_valid(bank_cmd_valid),
      .bank_cmd      (bank_cmd),
      .st_valid      (st_valid),
      .st_data       (st_data),
      .fill_valid    (fill_valid),
      .fill_cmd      (fill_cmd),
      .fill_st_valid (fill_st_valid),
      .fill_st_data  (fill_st_data),
      .ret_valid     (ret_valid),
      .ret           (ret),
      .sdb_free      (sdb_free),
      .sdb_free_slot (sdb_free_slot),
      .snp_data_valid(snp_data_valid),
      .snp_data      (snp_data),
      .cap_data_valid(cap_data_valid),
      .cap_data      (cap_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // xorshift64*, fixed seed
  longint unsigned random_state = 64'h9e37_79b9_7f4a_7c15;

  function automatic int unsigned random32();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return int'((random_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic sector_t random_sector();
    sector_t value;
    for (int i = 0; i < BK_SECTOR_BITS / 32; i++) value[32*i+:32] = random32();
    return value;
  endfunction

  // moderate binary32 values so that sums stay finite for a while
  function automatic sector_t random_floats();
    sector_t value;
    for (int i = 0; i < BK_SECTOR_BITS / 32; i++) begin
      value[32*i+:32] = {1'(random32()), 8'(110 + random_below(30)), 23'(random32())};
    end
    return value;
  endfunction

  function automatic bk_st_data_t random_store(bk_eng_op_e op);
    bk_st_data_t store;
    store.data = (op == BK_OP_ADD_FP32) ? random_floats() : random_sector();
    if (op == BK_OP_WRITE) begin
      store.strb = {random32(), random32()};
    end else begin
      for (int lane = 0; lane < BK_SECTOR_BITS / 32; lane++) begin
        store.strb[4*lane+:4] = (random_below(8) == 0) ? 4'h0 : 4'hf;
      end
    end
    return store;
  endfunction

  function automatic bk_eng_op_e random_store_op();
    case (random_below(
        3
    ))
      0: return BK_OP_WRITE;
      1: return BK_OP_ADD_INT32;
      default: return BK_OP_ADD_FP32;
    endcase
  endfunction

  // reference merge
  function automatic sector_t merge(sector_t old_data, bk_st_data_t store, bk_eng_op_e op);
    sector_t result;
    result = old_data;
    for (int lane = 0; lane < BK_SECTOR_BITS / 32; lane++) begin
      int unsigned a;
      int unsigned b;
      a = old_data[32*lane+:32];
      b = store.data[32*lane+:32];
      case (op)
        BK_OP_ADD_FP32: begin
          if (store.strb[4*lane+:4] == 4'hf) result[32*lane+:32] = bk_ref_fp32_add(a, b);
        end
        BK_OP_ADD_INT32: begin
          if (store.strb[4*lane+:4] == 4'hf) result[32*lane+:32] = bk_ref_int32_add(a, b);
        end
        default: begin
          for (int i = 0; i < 4; i++) begin
            if (store.strb[4*lane+i]) result[32*lane+8*i+:8] = store.data[32*lane+8*i+:8];
          end
        end
      endcase
    end
    return result;
  endfunction

  // reference array and schedule
  sector_t         model                [BK_SECTORS] [      Rows];
  read_event_t     read_events          [         $];
  write_event_t    write_events         [         $];

  // slot table
  bit              bank_busy            [    Window] [BK_SECTORS];
  bit              ret_busy             [    Window] [  BK_PORTS];
  bit              sdb_busy             [    Window] [  BK_PORTS];
  bit              fill_write_busy      [    Window] [BK_SECTORS];

  // expected outputs and store data to drive, per cycle
  bit              exp_ret_valid        [    Window] [  BK_PORTS];
  bk_ret_t         exp_ret              [    Window] [  BK_PORTS];
  bit              exp_free_valid       [    Window] [  BK_PORTS];
  int              exp_free_slot        [    Window] [  BK_PORTS];
  bit              exp_snp_valid        [    Window] [BK_SECTORS];
  bk_sector_data_t exp_snp              [    Window] [BK_SECTORS];
  bit              exp_cap_valid        [    Window] [BK_SECTORS];
  bk_sector_data_t exp_cap              [    Window] [BK_SECTORS];
  bit              drive_st_valid       [    Window] [BK_SECTORS];
  bk_st_data_t     drive_st             [    Window] [BK_SECTORS];
  bit              drive_fill_valid     [    Window];
  bk_st_data_t     drive_fill_st        [    Window];

  int unsigned     now = 0;
  int unsigned     errors = 0;
  int unsigned     count_ret = 0;
  int unsigned     count_snp = 0;
  int unsigned     count_cap = 0;
  int unsigned     count_free = 0;
  int unsigned     count_rmw = 0;
  int unsigned     count_fill = 0;
  int unsigned     count_fill_merge = 0;
  int unsigned     count_cmd = 0;
  int unsigned     count_probe = 0;

  function automatic int at(int unsigned cycle);
    return int'(cycle % Window);
  endfunction

  function automatic void report(string text);
    errors++;
    if (errors <= MaxReports) $error("cycle %0d: %s", now, text);
  endfunction

  // output check
  function automatic void check_outputs();
    int slot;
    slot = at(now);
    for (int q = 0; q < BK_PORTS; q++) begin
      if (ret_valid[q] !== exp_ret_valid[slot][q]) begin
        report($sformatf("port %0d ret_valid %b, expected %b", q, ret_valid[q], exp_ret_valid[slot][q]));
      end else if (exp_ret_valid[slot][q]) begin
        bk_ret_t want;
        want = exp_ret[slot][q];
        count_ret++;
        if (ret[q].eng_id !== want.eng_id || ret[q].sector !== want.sector ||
            ret[q].status !== want.status || ret[q].is_read !== want.is_read) begin
          report($sformatf(
                 "port %0d ret id %0d sector %0d status %0d read %b, expected %0d %0d %0d %b",
                 q,
                 ret[q].eng_id,
                 ret[q].sector,
                 ret[q].status,
                 ret[q].is_read,
                 want.eng_id,
                 want.sector,
                 want.status,
                 want.is_read
                 ));
        end else if (want.status == BK_STATUS_OK && ret[q].data !== want.data) begin
          report($sformatf("port %0d ret data of id %0d sector %0d differs", q, want.eng_id, want.sector));
        end
      end
      if (sdb_free[q] !== exp_free_valid[slot][q]) begin
        report($sformatf("port %0d sdb_free %b, expected %b", q, sdb_free[q], exp_free_valid[slot][q]));
      end else if (exp_free_valid[slot][q]) begin
        count_free++;
        if (int'(sdb_free_slot[q]) != exp_free_slot[slot][q]) begin
          report($sformatf(
                 "port %0d freed slot %0d, expected %0d", q, sdb_free_slot[q], exp_free_slot[slot][q]));
        end
      end
    end
    for (int b = 0; b < BK_SECTORS; b++) begin
      if (snp_data_valid[b] !== exp_snp_valid[slot][b]) begin
        report($sformatf(
               "bank %0d snp_data_valid %b, expected %b", b, snp_data_valid[b], exp_snp_valid[slot][b]));
      end else if (exp_snp_valid[slot][b]) begin
        count_snp++;
        if (snp_data[b] !== exp_snp[slot][b]) report($sformatf("bank %0d snoop data differs", b));
      end
      if (cap_data_valid[b] !== exp_cap_valid[slot][b]) begin
        report($sformatf(
               "bank %0d cap_data_valid %b, expected %b", b, cap_data_valid[b], exp_cap_valid[slot][b]));
      end else if (exp_cap_valid[slot][b]) begin
        count_cap++;
        if (cap_data[b] !== exp_cap[slot][b]) report($sformatf("bank %0d capture data differs", b));
      end
    end
  endfunction

  function automatic void clear_cycle(int unsigned cycle);
    int slot;
    slot = at(cycle);
    for (int i = 0; i < BK_SECTORS; i++) begin
      bank_busy[slot][i] = 1'b0;
      ret_busy[slot][i] = 1'b0;
      sdb_busy[slot][i] = 1'b0;
      fill_write_busy[slot][i] = 1'b0;
      exp_ret_valid[slot][i] = 1'b0;
      exp_free_valid[slot][i] = 1'b0;
      exp_snp_valid[slot][i] = 1'b0;
      exp_cap_valid[slot][i] = 1'b0;
      drive_st_valid[slot][i] = 1'b0;
    end
    drive_fill_valid[slot] = 1'b0;
  endfunction

  function automatic void forget_all();
    read_events.delete();
    write_events.delete();
    for (int i = 0; i < Window; i++) clear_cycle(i);
  endfunction

  // model writes take effect for reads from the next cycle on
  function automatic void apply_writes(int unsigned cycle);
    for (int i = write_events.size() - 1; i >= 0; i--) begin
      if (write_events[i].cycle == cycle) begin
        model[write_events[i].bank][write_events[i].row] = write_events[i].data;
        write_events.delete(i);
      end
    end
  endfunction

  function automatic void schedule_write(int unsigned cycle, int bank, int row, sector_t data);
    write_event_t item;
    item.cycle = cycle;
    item.bank  = bank;
    item.row   = row;
    item.data  = data;
    write_events.push_back(item);
  endfunction

  function automatic void do_reads(int unsigned cycle);
    for (int i = read_events.size() - 1; i >= 0; i--) begin
      if (read_events[i].cycle == cycle) begin
        read_event_t item;
        sector_t     value;
        int          next;
        item = read_events[i];
        read_events.delete(i);
        value = model[item.bank][item.row];
        next  = at(cycle + 1);
        case (item.kind)
          KIND_READ: begin
            exp_ret_valid[next][item.port] = 1'b1;
            exp_ret[next][item.port] = '{item.eng_id, 2'(item.bank), BK_STATUS_OK, 1'b1, value};
          end
          KIND_RMW: begin
            exp_ret_valid[next][item.port] = 1'b1;
            exp_ret[next][item.port] = '{item.eng_id, 2'(item.bank), BK_STATUS_OK, 1'b0, '0};
            exp_free_valid[next][item.port] = 1'b1;
            exp_free_slot[next][item.port] = item.slot;
            schedule_write(item.write_cycle, item.bank, item.row, merge(value, item.store, item.op));
          end
          KIND_SNOOP: begin
            exp_snp_valid[next][item.bank] = 1'b1;
            exp_snp[next][item.bank] = '{item.tag, 2'(item.bank), value};
          end
          KIND_CAPTURE: begin
            exp_cap_valid[next][item.bank] = 1'b1;
            exp_cap[next][item.bank] = '{item.tag, 2'(item.bank), value};
          end
          default: begin
            schedule_write(item.write_cycle, item.bank, item.row, merge(value, item.store, item.op));
          end
        endcase
      end
    end
  endfunction

  function automatic void add_read(read_event_t item);
    read_events.push_back(item);
  endfunction

  // bank commands
  function automatic bit try_command(int pipe, bit sweep, int sweep_row);
    bk_bank_cmd_t cmd;
    kind_e        kind;
    int           k;
    int           set;
    int           way;
    bk_st_data_t  stores[BK_SECTORS];

    cmd = '0;
    if (sweep) begin
      kind = KIND_READ;
      cmd.op = BK_BANK_READ;
      cmd.booked = '1;
      cmd.hit = '1;
      set = sweep_row / Ways;
      way = sweep_row % Ways;
    end else begin
      case (random_below(
          20
      ))
        0, 1, 2, 3, 4, 5, 6: kind = KIND_READ;
        7, 8, 9, 10, 11, 12, 13: kind = KIND_RMW;
        14, 15, 16: kind = KIND_SNOOP;
        default: kind = KIND_CAPTURE;
      endcase
      set = int'(random_below(Sets));
      way = int'(random_below(Ways));
      case (kind)
        KIND_READ: cmd.op = BK_BANK_READ;
        KIND_RMW: cmd.op = BK_BANK_RMW;
        KIND_SNOOP: cmd.op = BK_BANK_SNOOP;
        default: cmd.op = BK_BANK_CAPTURE;
      endcase
      cmd.booked = 4'(random_below(15) + 1);
      for (int s = 0; s < BK_SECTORS; s++) cmd.hit[s] = cmd.booked[s] && (random_below(5) != 0);
      if (kind == KIND_SNOOP) begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          cmd.alt_mask[s] = cmd.booked[s] && !cmd.hit[s] && (random_below(2) == 0);
        end
        cmd.alt_way = BK_WAY_W'(random_below(Ways));
      end
      if (random_below(40) == 0) begin
        cmd.op = BK_BANK_NONE;
        cmd.alt_mask = '0;
      end
    end
    cmd.set = BK_SET_W'(set);
    cmd.way = BK_WAY_W'(way);
    cmd.port = 2'(random_below(BK_PORTS));
    cmd.eng_id = 6'(random32());
    cmd.eng_op = (kind == KIND_RMW) ? random_store_op() : BK_OP_READ;
    cmd.sdb_slot = BK_SDB_W'(random_below(Slots));
    cmd.snp_id = 8'(random32());
    cmd.victim = BK_VICTIM_W'(random32());
    // the tag pipe names the first booked sector of a bank operation and the way it reads
    cmd.first_bank = '0;
    cmd.first_way = BK_WAY_W'(random32());
    for (int s = BK_SECTORS - 1; s >= 0; s--) begin
      if (cmd.booked[s] && cmd.op != BK_BANK_NONE) begin
        cmd.first_bank = BK_SECTORS'(1) << s;
        cmd.first_way  = cmd.alt_mask[s] ? cmd.alt_way : cmd.way;
      end
    end

    // slot check, every booked sector as the scheduler would
    k = 0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (cmd.booked[s]) begin
        if (bank_busy[at(now+k)][s]) return 1'b0;
        if ((kind == KIND_READ || kind == KIND_RMW) && ret_busy[at(now+1+k)][cmd.port]) return 1'b0;
        if (kind == KIND_RMW && (bank_busy[at(now+BK_RMW_LAT+k)][s] || sdb_busy[at(now+k)][cmd.port])) return 1'b0;
        k++;
      end
    end

    // book and schedule
    k = 0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (cmd.booked[s]) begin
        bank_busy[at(now+k)][s] = 1'b1;
        if (kind == KIND_READ || kind == KIND_RMW) ret_busy[at(now+1+k)][cmd.port] = 1'b1;
        if (kind == KIND_RMW) begin
          bank_busy[at(now+BK_RMW_LAT+k)][s] = 1'b1;
          sdb_busy[at(now+k)][cmd.port] = 1'b1;
          stores[s] = random_store(cmd.eng_op);
          drive_st_valid[at(now+1+k)][s] = 1'b1;
          drive_st[at(now+1+k)][s] = stores[s];
        end
        if (cmd.op != BK_BANK_NONE && (cmd.hit[s] || cmd.alt_mask[s])) begin
          read_event_t item;
          item.cycle = now + k;
          item.kind = kind;
          item.bank = s;
          item.row = set * Ways + (cmd.alt_mask[s] ? int'(cmd.alt_way) : way);
          item.port = int'(cmd.port);
          item.eng_id = cmd.eng_id;
          item.op = cmd.eng_op;
          item.slot = (int'(cmd.sdb_slot) + k) % Slots;
          item.tag = (kind == KIND_CAPTURE) ? 8'(cmd.victim) : cmd.snp_id;
          item.store = stores[s];
          item.write_cycle = now + BK_RMW_LAT + k;
          add_read(item);
          if (kind == KIND_RMW) count_rmw++;
        end
        k++;
      end
    end
    bank_cmd_valid[pipe] = 1'b1;
    bank_cmd[pipe] = cmd;
    count_cmd++;
    return 1'b1;
  endfunction

  // Flip and maintenance probes reach the data unit with a mask but without a bank operation, and they book
  // no slot, so they may share a cycle with any bank access.
  function automatic void put_probe(int pipe, int row, logic [BK_SECTORS-1:0] mask);
    bk_bank_cmd_t cmd;
    cmd = bk_bank_cmd_t'($bits(bk_bank_cmd_t)'({random32(), random32()}));
    cmd.op = BK_BANK_NONE;
    cmd.set = BK_SET_W'(row / Ways);
    cmd.way = BK_WAY_W'(row % Ways);
    cmd.booked = mask;
    cmd.hit = '0;
    cmd.fail = '0;
    cmd.alt_mask = '0;
    cmd.first_bank = '0;
    bank_cmd_valid[pipe] = 1'b1;
    bank_cmd[pipe] = cmd;
    count_probe++;
  endfunction

  // fill passes
  function automatic bit try_fill(bit init, int init_bank, int init_row);
    bk_fill_cmd_t cmd;
    bit           is_store;
    bit           take_store;
    bit           need_read;
    bit           write;
    int           row;
    bk_st_data_t  store;

    cmd = '0;
    if (init) begin
      row = init_row;
      cmd.sector = 2'(init_bank);
      cmd.has_data = 1'b1;
      cmd.status = BK_STATUS_OK;
      cmd.target.eng_op = BK_OP_READ;
    end else begin
      row = int'(random_below(Rows));
      cmd.sector = 2'(random_below(BK_SECTORS));
      cmd.status = (random_below(10) == 0) ? BK_STATUS_ERR : BK_STATUS_OK;
      cmd.complete = random_below(5) != 0;
      cmd.ret = cmd.complete;
      cmd.target.eng_op = (random_below(5) < 2) ? BK_OP_READ : random_store_op();
      cmd.has_data = (random_below(3) != 0) ||
          (cmd.target.eng_op == BK_OP_READ && cmd.complete && cmd.status == BK_STATUS_OK);
    end
    cmd.set = BK_SET_W'(row / Ways);
    cmd.way = BK_WAY_W'(row % Ways);
    cmd.target.port = 2'(random_below(BK_PORTS));
    cmd.target.eng_id = 6'(random32());
    cmd.target.sdb_slot = BK_SDB_W'(random_below(Slots));
    cmd.data = (random_below(2) == 0) ? random_floats() : random_sector();

    is_store = cmd.target.eng_op != BK_OP_READ;
    take_store = cmd.complete && is_store;
    need_read = !cmd.has_data && take_store && cmd.status == BK_STATUS_OK;
    write = cmd.status == BK_STATUS_OK && (cmd.has_data || take_store);

    // slot check
    if (bank_busy[at(now+BK_FILL_WR_OFS)][cmd.sector]) return 1'b0;
    if (need_read && bank_busy[at(now+BK_FILL_RD_OFS)][cmd.sector]) return 1'b0;
    if (take_store && sdb_busy[at(now+BK_FILL_RD_OFS)][cmd.target.port]) return 1'b0;
    if (cmd.ret && ret_busy[at(now+BK_FILL_RET_OFS)][cmd.target.port]) return 1'b0;

    // book and schedule
    bank_busy[at(now+BK_FILL_WR_OFS)][cmd.sector] = 1'b1;
    if (need_read) bank_busy[at(now+BK_FILL_RD_OFS)][cmd.sector] = 1'b1;
    if (take_store) begin
      sdb_busy[at(now+BK_FILL_RD_OFS)][cmd.target.port] = 1'b1;
      store = random_store(cmd.target.eng_op);
      drive_fill_valid[at(now+BK_FILL_RD_OFS+1)] = 1'b1;
      drive_fill_st[at(now+BK_FILL_RD_OFS+1)] = store;
      exp_free_valid[at(now+BK_FILL_RD_OFS+1)][cmd.target.port] = 1'b1;
      exp_free_slot[at(now+BK_FILL_RD_OFS+1)][cmd.target.port] = int'(cmd.target.sdb_slot);
    end
    if (cmd.ret) begin
      ret_busy[at(now+BK_FILL_RET_OFS)][cmd.target.port] = 1'b1;
      exp_ret_valid[at(now+BK_FILL_RET_OFS)][cmd.target.port] = 1'b1;
      exp_ret[at(now+BK_FILL_RET_OFS)][cmd.target.port] = '{cmd.target.eng_id, cmd.sector, cmd.status,
                                                            !is_store, is_store ? '0 : cmd.data};
    end
    if (need_read) begin
      read_event_t item;
      item.cycle = now + BK_FILL_RD_OFS;
      item.kind = KIND_FILL;
      item.bank = int'(cmd.sector);
      item.row = row;
      item.op = cmd.target.eng_op;
      item.store = store;
      item.write_cycle = now + BK_FILL_WR_OFS;
      add_read(item);
    end else if (write) begin
      schedule_write(now + BK_FILL_WR_OFS, int'(cmd.sector), row, take_store ? merge(
                     cmd.data, store, cmd.target.eng_op) : cmd.data);
    end
    if (take_store && cmd.status == BK_STATUS_OK) count_fill_merge++;
    fill_valid = 1'b1;
    fill_cmd   = cmd;
    count_fill++;
    return 1'b1;
  endfunction

  // inputs not in use carry random values so that stale fields show up
  task automatic idle_inputs();
    bank_cmd_valid = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      bank_cmd[p] = bk_bank_cmd_t'($bits(bk_bank_cmd_t)'({random32(), random32()}));
    end
    fill_valid = 1'b0;
    fill_cmd   = bk_fill_cmd_t'($bits(bk_fill_cmd_t)'({random_sector(), random32()}));
    for (int b = 0; b < BK_SECTORS; b++) begin
      st_valid[b] = 1'b0;
      st_data[b]  = '{random_sector(), {random32(), random32()}};
    end
    fill_st_valid = 1'b0;
    fill_st_data  = '{random_sector(), {random32(), random32()}};
  endtask

  task automatic drive_store_data();
    for (int b = 0; b < BK_SECTORS; b++) begin
      if (drive_st_valid[at(now)][b]) begin
        st_valid[b] = 1'b1;
        st_data[b]  = drive_st[at(now)][b];
      end
    end
    if (drive_fill_valid[at(now)]) begin
      fill_st_valid = 1'b1;
      fill_st_data  = drive_fill_st[at(now)];
    end
  endtask

  // one cycle: check, then drive what is sampled at the next rising edge
  typedef enum int {
    PHASE_INIT,
    PHASE_RANDOM,
    PHASE_DRAIN,
    PHASE_SWEEP,
    PHASE_PROBE
  } phase_e;

  task automatic cycle(phase_e phase, ref int progress);
    @(negedge clk);
    now++;
    check_outputs();
    apply_writes(now - 1);
    idle_inputs();
    case (phase)
      PHASE_INIT: begin
        if (progress < BK_SECTORS * Rows) begin
          if (try_fill(1'b1, progress / Rows, progress % Rows)) progress++;
        end
      end
      PHASE_RANDOM: begin
        if (random_below(10) < 3) void'(try_fill(1'b0, 0, 0));
        for (int p = 0; p < BK_PIPES; p++) begin
          bit placed;
          placed = 1'b0;
          if (random_below(10) < 7) placed = try_command(p, 1'b0, 0);
          if (!placed && random_below(4) == 0) begin
            put_probe(p, int'(random_below(Rows)), 4'(random_below(15) + 1));
          end
        end
      end
      PHASE_SWEEP: begin
        if (progress < Rows) begin
          if (try_command(0, 1'b1, progress)) progress++;
        end
      end
      // read every row from pipe 1 beside a full-mask probe of another row on pipe 0
      PHASE_PROBE: begin
        if (progress < Rows) begin
          if (try_command(1, 1'b1, progress)) begin
            put_probe(0, (progress + 1) % Rows, '1);
            progress++;
          end
        end
      end
      default: ;
    endcase
    do_reads(now);
    drive_store_data();
    clear_cycle(now);
  endtask

  // the calls below go through one class method, because Verilator inlines a task at every call
  class steps;
    static task run(input phase_e phase, ref int progress);
      cycle(phase, progress);
    endtask
  endclass

  initial begin
    int progress;
    if (bk_ref_fp32_init() != 0) $fatal(1, "the host cannot serve as an IEEE 754 reference");
    for (int i = 0; i < Window; i++) clear_cycle(i);
    idle_inputs();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    progress = 0;
    while (progress < BK_SECTORS * Rows) steps::run(PHASE_INIT, progress);
    repeat (20) steps::run(PHASE_DRAIN, progress);
    for (int i = 0; i < RandomCycles / 2; i++) steps::run(PHASE_RANDOM, progress);

    // reset in mid-traffic drops everything in flight, so the array is written again afterwards
    rst_n = 1'b0;
    forget_all();
    repeat (3) steps::run(PHASE_DRAIN, progress);
    rst_n = 1'b1;
    progress = 0;
    while (progress < BK_SECTORS * Rows) steps::run(PHASE_INIT, progress);
    repeat (20) steps::run(PHASE_DRAIN, progress);
    for (int i = 0; i < RandomCycles / 2; i++) steps::run(PHASE_RANDOM, progress);
    repeat (20) steps::run(PHASE_DRAIN, progress);
    progress = 0;
    while (progress < Rows) steps::run(PHASE_PROBE, progress);
    repeat (20) steps::run(PHASE_DRAIN, progress);
    progress = 0;
    while (progress < Rows) steps::run(PHASE_SWEEP, progress);
    repeat (20) steps::run(PHASE_DRAIN, progress);

    if (read_events.size() != 0 || write_events.size() != 0) begin
      report($sformatf("%0d reads and %0d writes left over", read_events.size(), write_events.size()));
    end
    if (bk_ref_fp32_mode_faults() != 0) report("the reference left round to nearest or saw FTZ/DAZ");
    $display(
        "data: %0d commands (%0d rmw sectors), %0d probes, %0d fills (%0d merged), %0d rets, %0d snoop, %0d capture, %0d sdb_free checked in %0d cycles",
        count_cmd, count_rmw, count_probe, count_fill, count_fill_merge, count_ret, count_snp, count_cap,
        count_free, now);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
