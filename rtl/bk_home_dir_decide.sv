module bk_home_dir_decide
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG   = BKH_CFG_DEFAULT,
    parameter int unsigned  ROW_W = 399
) (
    input logic clk,
    input logic rst_n,

    // operation in D2 with its forwarded filter row and line match
    input logic                                   valid,
    input bkh_op_t                                op,
    input logic       [BKH_LINE_W-1:0]            line,
    input logic       [CFG.agents-1:0]            me,
    input logic       [     ROW_W-1:0]            row,
    // the rows it was chosen from (D3, D4, read), compared apart to keep the choice off the hit
    input logic       [           2:0][ROW_W-1:0] row_choices,
    input logic       [           1:0]            row_select,
    input bkh_match_t                             match,
    input logic       [BKH_BASE_W-1:0]            window_base,

    // entries left for this operation
    input logic txn_free,
    input logic evict_free,
    input logic wb_free,
    input logic entry_waiting,

    // page bias and flip records
    input  logic owned,
    input  logic self_owned,
    input  logic flip_free,
    input  logic release_owner,
    input  logic refused_before,
    output logic flip_take,
    output logic flip_new,
    output logic flip_refuse,
    output logic release_take,

    // decision, registered into D3 by the pipe
    output bkh_dir_cmd_t             cmd,
    output logic                     row_write,
    output logic         [ROW_W-1:0] row_next,
    output logic                     err_valid,
    output bkh_err_t                 err,
    output bkh_evt_t                 evt
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned WAYS = CFG.sf_ways;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned SET_W = $clog2(CFG.sf_sets);
  localparam int unsigned TAG_W = BKH_WLINE_W - SET_W;
  localparam int unsigned SECTORS = BKH_SECTORS;

  typedef logic [SECTORS-1:0][AGENTS-1:0] sharers_t;

  typedef struct packed {
    logic               valid;
    logic [TAG_W-1:0]   tag;
    sharers_t           sharers;
    logic [SECTORS-1:0] excl;
  } sf_way_t;

  typedef struct packed {
    sf_way_t [WAYS-1:0] way;
    logic [WAYS-2:0]    plru;
  } sf_row_t;

  sf_row_t                             row_in;
  sf_row_t                             choice          [3];
  logic     [          2:0][ WAYS-1:0] choice_hit_ways;
  logic     [          2:0]            choice_hit;
  logic     [          2:0][WAY_W-1:0] choice_hit_way;
  sharers_t                            choice_current  [3];
  logic     [          2:0][ WAYS-1:0] choice_valid;
  logic     [          2:0][ WAYS-1:0] choice_empty;
  logic     [  SECTORS-1:0]            choice_excl     [3];
  logic     [          1:0]            chosen;
  sf_row_t                             row_out;
  logic     [BKH_REC_W-1:0]            rec;
  logic     [    SET_W-1:0]            set;
  logic     [    TAG_W-1:0]            tag;
  logic     [     WAYS-1:0]            way_valid;
  logic     [     WAYS-1:0]            way_empty;
  logic                                hit;
  logic     [     WAYS-1:0]            hit_ways;
  logic     [    WAY_W-1:0]            hit_way;
  sharers_t                            current;
  logic     [  SECTORS-1:0]            current_excl;
  logic                                victim_found;
  logic                                victim_replace;
  logic     [    WAY_W-1:0]            victim_way;
  logic     [    TAG_W-1:0]            victim_tag;
  sharers_t                            victim_sharers;
  logic     [  SECTORS-1:0]            victim_excl;
  logic     [    WAY_W-1:0]            used_way;
  logic     [     WAYS-2:0]            plru_touched;

  // operation kinds
  logic                                is_req;
  logic                                is_wb;
  logic                                is_snpres;
  logic                                is_bad;
  logic                                is_release;
  logic                                is_flip;
  logic                                is_shared;
  logic                                is_own;

  // per-sector outcome of a request
  logic     [  SECTORS-1:0]            considered;
  logic     [  SECTORS-1:0]            blocked;
  logic     [  SECTORS-1:0]            waiting;
  logic     [  SECTORS-1:0]            open_sectors;
  logic     [  SECTORS-1:0]            refused;
  logic     [  SECTORS-1:0]            served;
  sharers_t                            others;
  logic     [  SECTORS-1:0]            listed;
  logic     [  SECTORS-1:0]            excl_other;
  logic                                need_way;
  logic                                way_found;
  logic                                evict;
  logic                                new_entry;
  logic                                hold_way;
  logic                                hold_entry;
  logic                                hold;

  // per-sector outcome of a write-back
  logic     [  SECTORS-1:0]            wb_to_entry;
  logic     [  SECTORS-1:0]            wb_owner;
  logic     [  SECTORS-1:0]            wb_new;
  logic     [  SECTORS-1:0]            wb_refused;
  logic                                wb_taken;

  assign row_in = sf_row_t'(row);

  assign is_req = valid && op.kind == BKH_OP_REQ;
  assign is_wb = valid && op.kind == BKH_OP_WB;
  assign is_snpres = valid && op.kind == BKH_OP_SNPRES;
  assign is_bad = (is_req && op.req.bad) || (is_wb && op.wb.bad);
  assign is_release = is_req && op.req.op == BKH_REQ_RELEASE;
  assign is_flip = is_req && op.req.op == BKH_REQ_UPGRADE && op.req.nodata;
  assign is_shared = op.req.op == BKH_REQ_RD_SHARED;
  assign is_own = op.req.op == BKH_REQ_RD_OWN;

  assign rec = {op.req.agent, op.req.txn};
  assign set = line[SET_W-1:0];
  assign tag = line[BKH_WLINE_W-1:SET_W];

  // tag compare and way state on each candidate row, then the choice
  for (genvar c = 0; c < 3; c++) begin : g_choices
    logic [WAYS-1:0][TAG_W-1:0] choice_tags;

    assign choice[c] = sf_row_t'(row_choices[c]);

    always_comb begin
      for (int w = 0; w < WAYS; w++) begin
        choice_valid[c][w] = choice[c].way[w].valid;
        choice_empty[c][w] = choice[c].way[w].sharers == '0;
        choice_tags[w] = choice[c].way[w].tag;
      end
    end

    bk_home_sf_tags #(
        .WAYS (WAYS),
        .TAG_W(TAG_W)
    ) u_tags (
        .valid   (choice_valid[c]),
        .tags    (choice_tags),
        .tag     (tag),
        .hit     (choice_hit[c]),
        .hit_ways(choice_hit_ways[c]),
        .hit_way (choice_hit_way[c])
    );

    // sharers of the hit way, selected by the one-hot hit
    always_comb begin
      choice_current[c] = '0;
      choice_excl[c] = '0;
      for (int w = 0; w < WAYS; w++) begin
        if (choice_hit_ways[c][w]) begin
          choice_current[c] = choice_current[c] | choice[c].way[w].sharers;
          choice_excl[c] = choice_excl[c] | choice[c].way[w].excl;
        end
      end
    end
  end

  assign chosen = row_select[0] ? 2'd0 : (row_select[1] ? 2'd1 : 2'd2);
  assign hit = choice_hit[chosen];
  assign hit_ways = choice_hit_ways[chosen];
  assign hit_way = choice_hit_way[chosen];
  assign current = choice_current[chosen];
  assign current_excl = choice_excl[chosen];
  assign way_valid = choice_valid[chosen];
  assign way_empty = choice_empty[chosen];

  // victim among ways with no open entry
  bk_home_sf_victim #(
      .WAYS(WAYS)
  ) u_victim (
      .valid  (way_valid),
      .empty  (way_empty),
      .open   (match.way_open[WAYS-1:0]),
      .plru   (row_in.plru),
      .found  (victim_found),
      .replace(victim_replace),
      .way    (victim_way)
  );

  assign victim_tag = row_in.way[victim_way].tag;
  assign victim_sharers = row_in.way[victim_way].sharers;
  assign victim_excl = row_in.way[victim_way].excl;
  assign used_way = hit ? hit_way : victim_way;

  bk_home_sf_touch #(
      .WAYS(WAYS)
  ) u_touch (
      .bits     (row_in.plru),
      .way      (used_way),
      .bits_next(plru_touched)
  );

  // request: wait, refuse or serve each sector
  always_comb begin
    considered = op.woken ? (op.req.mask & op.wake_mask) : op.req.mask;
    for (int s = 0; s < SECTORS; s++) begin
      blocked[s] = match.busy[s] || (match.handed[s] && match.handed_rec[s] != rec);
      others[s] = current[s] & ~me;
      listed[s] = (current[s] & me) != '0;
      excl_other[s] = current_excl[s] && (others[s] != '0);
    end
    waiting = considered & blocked;
    open_sectors = considered & ~blocked;
    // a woken no-data upgrade goes on with the line that its first sectors took, and gets
    // error grants again where its first sectors got them
    refused = ((owned && !(is_flip && op.woken && self_owned)) || (is_flip && !flip_free) ||
               (is_flip && op.woken && refused_before)) ? open_sectors : '0;
    served = open_sectors & ~refused;
  end

  // way and entries
  assign need_way = !hit && (|served) && !is_flip;
  assign way_found = !need_way || victim_found;
  assign evict = need_way && victim_replace && !way_empty[victim_way];
  assign new_entry = (|(served | refused)) && !match.txn_hit;
  // a new request waits behind the set's way waiters
  assign hold_way = !way_found || (!op.woken && match.way_waiting);
  assign hold_entry = way_found && ((new_entry && !(txn_free && (op.woken || !entry_waiting))) ||
      (evict && !evict_free));
  assign hold = is_req && !is_bad && !is_release && (hold_way || hold_entry);

  // write-back: to the entry that takes it, into a write-back entry, or refused
  always_comb begin
    for (int s = 0; s < SECTORS; s++) begin
      wb_owner[s] = current_excl[s] && current[s] == me;
      // a busy sector whose exclusive holder writes back is held by that agent's own transaction
      wb_to_entry[s] = op.wb.mask[s] && match.busy[s] && (match.wb_from[s][op.wb.agent] || wb_owner[s]);
      wb_new[s] = op.wb.mask[s] && !match.busy[s] && wb_owner[s];
    end
    wb_refused = op.wb.mask & ~wb_to_entry & ~wb_new;
    wb_taken   = wb_refused == '0;
  end

  // command
  always_comb begin
    cmd = '0;
    cmd.op = op;
    cmd.set = BKH_SET_W'(set);
    cmd.way = BKH_WAY_W'(used_way);
    cmd.use_existing = match.txn_hit;
    cmd.entry = match.txn_entry;
    cmd.snoop_op = is_shared ? BKH_SNP_SHARED : BKH_SNP_INV;
    for (int s = 0; s < SECTORS; s++) begin
      cmd.wait_on[s] = match.holder[s];
    end
    if (!valid) begin
      cmd.action = BKH_DO_NONE;
    end else if (is_bad && !is_release) begin
      cmd.action = BKH_DO_BAD;
    end else if (is_snpres) begin
      cmd.action = BKH_DO_SNPRES;
    end else if (is_wb) begin
      // one refused sector drops the whole write-back
      if (!wb_taken) begin
        cmd.action = BKH_DO_WB_ERROR;
        cmd.error_grant = op.wb.mask;
      end else begin
        cmd.action = (|wb_new) ? BKH_DO_WB_ENTRY : BKH_DO_WB_TO;
        cmd.serve = wb_new;
        cmd.wait_sector = wb_to_entry;
      end
    end else if (is_release) begin
      cmd.action = BKH_DO_RELEASE;
    end else begin
      cmd.action = BKH_DO_REQ;
      cmd.wait_way = hold_way;
      cmd.wait_entry = hold_entry;
      if (!hold) begin
        cmd.serve = served;
        cmd.wait_sector = waiting;
        cmd.error_grant = refused;
        cmd.flip = is_flip && (|served);
        cmd.evict = evict;
        cmd.evict_line = {window_base, victim_tag, set};
        for (int s = 0; s < SECTORS; s++) begin
          cmd.evict_holders[s] = evict ? BKH_AGENTS_MAX'(victim_sharers[s]) : '0;
          cmd.evict_excl[s] = evict && victim_excl[s];
          if (served[s]) begin
            if (is_flip) begin
              cmd.snoop_agents[s] = BKH_AGENTS_MAX'(others[s]);
              cmd.excl[s] = 1'b1;
            end else if (is_shared) begin
              cmd.snoop_agents[s] = excl_other[s] ? BKH_AGENTS_MAX'(others[s]) : '0;
              cmd.mem_read[s] = !excl_other[s];
              cmd.mem_if_clean[s] = excl_other[s];
              cmd.excl[s] = others[s] == '0;
              cmd.need_data[s] = 1'b1;
            end else begin
              cmd.snoop_agents[s] = BKH_AGENTS_MAX'(others[s]);
              cmd.need_data[s] = is_own || !listed[s] || excl_other[s];
              cmd.mem_read[s] = cmd.need_data[s] && !excl_other[s];
              cmd.mem_if_clean[s] = excl_other[s];
              cmd.excl[s] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign flip_take = is_flip && !is_bad && !hold && (|served);
  assign flip_new = is_flip && !is_bad && !op.woken;
  assign flip_refuse = is_flip && !is_bad && !hold && (|refused);
  assign release_take = is_release && !is_bad;

  // filter row
  always_comb begin
    row_out   = row_in;
    row_write = valid && !is_bad && !is_release;
    if (is_req && !hold && (|served)) begin
      if (!hit && !is_flip) begin
        row_out.way[used_way].valid = 1'b1;
        row_out.way[used_way].tag = tag;
        row_out.way[used_way].sharers = '0;
        row_out.way[used_way].excl = '0;
      end
      for (int s = 0; s < SECTORS; s++) begin
        if (served[s] && (hit || !is_flip)) begin
          if (is_flip) begin
            row_out.way[used_way].sharers[s] = '0;
            row_out.way[used_way].excl[s] = 1'b0;
          end else if (is_shared) begin
            row_out.way[used_way].sharers[s] = others[s] | me;
            row_out.way[used_way].excl[s] = others[s] == '0;
          end else begin
            row_out.way[used_way].sharers[s] = me;
            row_out.way[used_way].excl[s] = 1'b1;
          end
        end
      end
      if (!is_flip) begin
        row_out.plru = plru_touched;
      end
    end
    // a refused requester is not left in the filter, so that no snoop reaches it before its acknowledge
    if (is_req && !hold && hit && (|refused)) begin
      for (int s = 0; s < SECTORS; s++) begin
        if (refused[s]) begin
          row_out.way[hit_way].sharers[s] = current[s] & ~me;
          row_out.way[hit_way].excl[s] = current_excl[s] && ((current[s] & ~me) != '0);
        end
      end
    end else if (((is_wb && wb_taken) || is_snpres) && !is_bad && hit) begin
      for (int s = 0; s < SECTORS; s++) begin
        // an agent that answered wbpend stays listed until its write-back arrives
        if (is_wb ? (wb_new[s] || wb_to_entry[s]) :
            (op.snp.mask[s] && !op.snp.kept_s[s] && !op.snp.wbpend[s])) begin
          row_out.way[hit_way].sharers[s] = current[s] & ~me;
          row_out.way[hit_way].excl[s] = current_excl[s] && ((current[s] & ~me) != '0);
        end else if (is_snpres && op.snp.kept_s[s] && current[s] == me) begin
          row_out.way[hit_way].excl[s] = 1'b0;
        end
      end
    end
  end

  assign row_next = ROW_W'(row_out);

  // errors and counts
  always_comb begin
    err_valid = 1'b0;
    err = '0;
    err.agent = op.req.agent;
    err.addr = {line, 8'h00};
    if (is_wb && !is_bad && !wb_taken) begin
      err_valid = 1'b1;
      err.code  = BKH_ERR_WB_OWNER;
      err.agent = op.wb.agent;
    end else if (is_release && !is_bad && !release_owner) begin
      err_valid = 1'b1;
      err.code  = BKH_ERR_RELEASE;
    end
  end

  always_comb begin
    evt = '0;
    if (is_req && !op.woken && !is_bad) begin
      evt.rd_shared = 4'(is_shared);
      evt.rd_own = 4'(is_own);
      evt.upgrades = 4'(op.req.op == BKH_REQ_UPGRADE);
    end
    evt.writebacks = 4'(is_wb && !is_bad);
  end

`ifndef SYNTHESIS
  a_release_acknowledged :
  assert property (@(posedge clk) disable iff (!rst_n) is_release |-> cmd.action == BKH_DO_RELEASE);
  a_row_width :
  assert property (@(posedge clk) disable iff (!rst_n) ROW_W == $bits(sf_row_t));
  a_one_hit :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> $onehot0(hit_ways));
  a_row_chosen :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> row == row_choices[chosen]);
  a_sectors_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_req && !hold |-> (cmd.serve & cmd.wait_sector) == '0 && (cmd.serve & cmd.error_grant) == '0);
  a_device_response_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_snpres && op.snp.error |-> op.snp.recorded && (op.snp.kept_s | op.snp.datamask | op.snp.wbpend) == '0);
  a_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) is_wb && (|wb_new) |-> wb_free);
  a_evict_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd.evict |-> !match.way_open[victim_way] && !hold);
  a_requester_not_snooped :
  assert property (@(posedge clk) disable iff (!rst_n)
      is_req |-> ((cmd.snoop_agents[0] | cmd.snoop_agents[1] | cmd.snoop_agents[2] |
      cmd.snoop_agents[3]) & BKH_AGENTS_MAX'(me)) == '0);

  // a written row lists at most one agent for an exclusive sector
  for (genvar w = 0; w < WAYS; w++) begin : g_row_check
    for (genvar s = 0; s < SECTORS; s++) begin : g_sectors
      a_exclusive_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
          row_write && row_out.way[w].valid && row_out.way[w].excl[s] |->
          $onehot(
          row_out.way[w].sharers[s]
      ));
    end
  end
`endif

endmodule
