module tag_state_formal
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // op in T2 and the views that the pipe gathers for it
    input logic                          op_valid,
    input bk_pipe_op_t                   op,
    input logic        [            3:0] way_in_range,
    input logic                          bias_device,
    input logic        [ BK_SECTORS-1:0] held,
    input logic        [ BK_SECTORS-1:0] captured,
    input logic        [BK_VICTIM_W-1:0] held_victim,
    input logic        [   BK_WAY_W-1:0] held_way,
    input logic        [ BK_SECTORS-1:0] tracked,
    input logic                          order_conflict,
    input logic        [ BK_SECTORS-1:0] failed,
    input logic                          flip_match,
    input logic                          hold_match,
    input logic                          ways_queued,
    input logic                          line_filling,
    input logic                          mshr_avail_new,
    input logic                          mshr_avail_replay,
    input logic                          vb_avail,
    input logic        [BK_VICTIM_W-1:0] vb_alloc_idx,

    // fills and line releases from the MSHR file
    input logic        install_valid,
    input bk_install_t install,

    // set whose T2 view is brought up to date
    input logic [0:0] probe_set
);

  localparam bk_cfg_t CFG = '{
      sets: 4,
      ways: 4,
      mshrs: 8,
      victims: 2,
      trackers: 4,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };
  localparam int unsigned PIPE = 0;
  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned LOCAL_SET_W = SET_BITS - 1;
  localparam int unsigned PIPE_SETS = CFG.sets / 2;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned WAY_BITS = bk_clog2(CFG.ways);
  localparam int unsigned TAG_W = BK_LINE_W - SET_BITS;
  // lines are drawn from a few tags, so that lines of one set meet often
  localparam int unsigned USED_TAG_W = 2;

  typedef logic [BK_SECTORS-1:0][1:0] sector_states_t;

  // reset once at the start
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb assume (rst_n == started);

  // state flops and decision
  logic [LOCAL_SET_W-1:0] op_set;
  logic [TAG_W-1:0] op_tag;
  sector_states_t [WAYS-1:0] read_state;
  logic [WAYS-1:0][BK_SECTORS-1:0] read_pending;
  logic [WAYS-1:0] read_active;
  logic [WAYS-1:0] read_device;
  logic [WAYS-2:0] read_plru;
  sector_states_t [WAYS-1:0] fix_state;
  logic [WAYS-1:0][BK_SECTORS-1:0] fix_pending;
  logic [WAYS-1:0] fix_active;
  logic [WAYS-1:0] fix_device;
  logic [WAYS-2:0] fix_plru;

  logic t3_write_valid;
  logic [LOCAL_SET_W-1:0] t3_set;
  logic [TAG_W-1:0] t3_tag;
  logic [WAYS-1:0] t3_ways;
  logic [BK_SECTORS-1:0] t3_state_enable;
  sector_states_t t3_state;
  logic [BK_SECTORS-1:0] t3_pending_set;
  logic [BK_SECTORS-1:0] t3_pending_clear;
  logic t3_active_set;
  logic t3_device_enable;
  logic t3_device;
  logic t3_tag_write_valid;
  logic [WAY_BITS-1:0] t3_tag_way;
  logic t3_plru_write;
  logic [WAYS-2:0] t3_plru;

  assign op_set = op.line[SET_BITS-1:1];

  // the T1 read of a set is the state at the start of the next cycle
  sector_states_t [WAYS-1:0] probe_state;
  logic [WAYS-1:0][BK_SECTORS-1:0] probe_pending;
  logic [WAYS-1:0] probe_active;
  logic [WAYS-1:0] probe_device;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      probe_state[w]   = u_state.state_q[probe_set][w];
      probe_pending[w] = u_state.pending_q[probe_set][w];
      probe_active[w]  = u_state.active_q[probe_set][w];
      probe_device[w]  = u_state.device_q[probe_set][w];
    end
  end
  assign op_tag = op.line[BK_LINE_W-1:SET_BITS];

  bk_tag_state #(
      .CFG (CFG),
      .PIPE(PIPE)
  ) u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_set           (op_set),
      .read_state         (read_state),
      .read_pending       (read_pending),
      .read_active        (read_active),
      .read_device        (read_device),
      .read_plru          (read_plru),
      .fix_set            (probe_set),
      .fix_write_set      (t3_set == probe_set),
      .fix_write_valid    (t3_write_valid),
      .fix_write_ways     (t3_ways),
      .fix_state_in       (probe_state),
      .fix_pending_in     (probe_pending),
      .fix_active_in      (probe_active),
      .fix_device_in      (probe_device),
      .fix_plru_in        (u_state.plru_q[probe_set]),
      .fix_state          (fix_state),
      .fix_pending        (fix_pending),
      .fix_active         (fix_active),
      .fix_device         (fix_device),
      .fix_plru           (fix_plru),
      .write_valid        (t3_write_valid),
      .write_set          (t3_set),
      .write_ways         (t3_ways),
      .write_state_enable (t3_state_enable),
      .write_state        (t3_state),
      .write_pending_set  (t3_pending_set),
      .write_pending_clear(t3_pending_clear),
      .write_active_set   (t3_active_set),
      .write_device_enable(t3_device_enable),
      .write_device       (t3_device),
      .plru_write         (t3_plru_write),
      .plru_set           (t3_set),
      .plru_bits          (t3_plru),
      .install_valid      (install_valid),
      .install            (install),
      .fix_install_valid  (install_valid),
      .fix_install        (install)
  );

  // tags, with the tag write of T3 forwarded as the pipe does
  logic [TAG_W-1:0] tag_q[PIPE_SETS][WAYS];
  logic [WAYS-1:0][TAG_W-1:0] way_tags;
  logic [WAYS-1:0] way_tag_equal;

  always_ff @(posedge clk) begin
    if (t3_tag_write_valid) tag_q[t3_set][t3_tag_way] <= t3_tag;
  end

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      way_tags[w] = tag_q[op_set][w];
      if (t3_tag_write_valid && t3_set == op_set && t3_tag_way == WAY_BITS'(w))
        way_tags[w] = t3_tag;
      way_tag_equal[w] = way_tags[w] == op_tag;
    end
  end

  logic d_bank_cmd_valid;
  bk_bank_cmd_t d_bank_cmd;
  logic d_miss_valid;
  bk_miss_t d_miss;
  logic d_park_valid;
  bk_park_t d_park;
  logic d_victim_alloc_valid;
  bk_victim_alloc_t d_victim_alloc;
  logic d_victim_take_valid;
  bk_victim_take_t d_victim_take;
  logic d_snp_res_valid;
  bk_snp_res_t d_snp_res;
  logic d_probe_res_valid;
  bk_probe_res_t d_probe_res;
  logic d_write_valid;
  logic [WAYS-1:0] d_write_ways;
  logic [BK_SECTORS-1:0] d_state_enable;
  sector_states_t d_state;
  logic [BK_SECTORS-1:0] d_pending_set;
  logic [BK_SECTORS-1:0] d_pending_clear;
  logic d_active_set;
  logic d_device_enable;
  logic d_device;
  logic d_tag_write_valid;
  logic [WAY_BITS-1:0] d_tag_way;
  logic d_plru_write;
  logic [WAYS-2:0] d_plru;
  logic [BK_SECTORS-1:0] event_hits;
  logic [BK_SECTORS-1:0] event_misses;
  logic [BK_SECTORS-1:0] event_upgrades;
  logic event_snoop;
  logic [BK_SECTORS-1:0] event_snoop_data;
  logic [BK_SECTORS-1:0] event_victim_hits;

  bk_tag_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_valid           (op_valid),
      .op                 (op),
      .way_tag_equal      (way_tag_equal),
      .way_in_range       (way_in_range),
      .way_tags           (way_tags),
      .way_state          (read_state),
      .way_pending        (read_pending),
      .way_active         (read_active),
      .way_device         (read_device),
      .plru               (read_plru),
      .bias_device        (bias_device),
      .held               (held),
      .captured           (captured),
      .held_victim        (held_victim),
      .held_way           (held_way),
      .tracked            (tracked),
      .order_conflict     (order_conflict),
      .failed             (failed),
      .flip_match         (flip_match),
      .hold_match         (hold_match),
      .ways_queued        (ways_queued),
      .line_filling       (line_filling),
      .mshr_avail_new     (mshr_avail_new),
      .mshr_avail_replay  (mshr_avail_replay),
      .vb_avail           (vb_avail),
      .vb_alloc_idx       (vb_alloc_idx),
      .bank_cmd_valid     (d_bank_cmd_valid),
      .bank_cmd           (d_bank_cmd),
      .miss_valid         (d_miss_valid),
      .miss               (d_miss),
      .park_valid         (d_park_valid),
      .park               (d_park),
      .victim_alloc_valid (d_victim_alloc_valid),
      .victim_alloc       (d_victim_alloc),
      .victim_take_valid  (d_victim_take_valid),
      .victim_take        (d_victim_take),
      .snp_res_valid      (d_snp_res_valid),
      .snp_res            (d_snp_res),
      .probe_res_valid    (d_probe_res_valid),
      .probe_res          (d_probe_res),
      .write_valid        (d_write_valid),
      .write_ways         (d_write_ways),
      .write_state_enable (d_state_enable),
      .write_state        (d_state),
      .write_pending_set  (d_pending_set),
      .write_pending_clear(d_pending_clear),
      .write_active_set   (d_active_set),
      .write_device_enable(d_device_enable),
      .write_device       (d_device),
      .tag_write_valid    (d_tag_write_valid),
      .tag_write_way      (d_tag_way),
      .plru_write         (d_plru_write),
      .plru_next          (d_plru),
      .event_hits         (event_hits),
      .event_misses       (event_misses),
      .event_upgrades     (event_upgrades),
      .event_snoop        (event_snoop),
      .event_snoop_data   (event_snoop_data),
      .event_victim_hits  (event_victim_hits)
  );

  // T3 registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t3_write_valid <= 1'b0;
      t3_tag_write_valid <= 1'b0;
      t3_plru_write <= 1'b0;
    end else begin
      t3_write_valid <= d_write_valid;
      t3_tag_write_valid <= d_tag_write_valid;
      t3_plru_write <= d_plru_write;
    end
    t3_set <= op_set;
    t3_tag <= op_tag;
    t3_ways <= d_write_ways;
    t3_state_enable <= d_state_enable;
    t3_state <= d_state;
    t3_pending_set <= d_pending_set;
    t3_pending_clear <= d_pending_clear;
    t3_active_set <= d_active_set;
    t3_device_enable <= d_device_enable;
    t3_device <= d_device;
    t3_tag_way <= d_tag_way;
    t3_plru <= d_plru;
  end

  // the looked-up line as stored, independent of the decision
  logic [WAYS-1:0] line_ways;
  logic line_present;
  logic [BK_SECTORS-1:0] line_pending;
  logic [BK_SECTORS-1:0] line_valid;
  logic [BK_SECTORS-1:0] line_owned;

  always_comb begin
    line_pending = '0;
    line_valid   = '0;
    line_owned   = '0;
    for (int w = 0; w < WAYS; w++) begin
      line_ways[w] = way_tag_equal[w] && (read_active[w] || read_state[w] != '0);
      if (line_ways[w]) begin
        line_pending |= read_pending[w];
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (read_state[w][s] != BK_I) line_valid[s] = 1'b1;
          if (read_state[w][s] == BK_E || read_state[w][s] == BK_M) line_owned[s] = 1'b1;
        end
      end
    end
    line_present = line_ways != '0;
  end

  // sectors that an install left pending for a deferred primary, and whether it was exclusive
  logic [BK_SECTORS-1:0] kept_q[PIPE_SETS][WAYS];

  always_ff @(posedge clk) begin
    for (int set = 0; set < PIPE_SETS; set++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (!rst_n) kept_q[set][w] <= '0;
        else begin
          if (t3_write_valid && t3_set == LOCAL_SET_W'(set) && t3_ways[w])
            kept_q[set][w] <= kept_q[set][w] & ~t3_pending_clear;
          if (install_valid && install.set[SET_BITS-1:1] == LOCAL_SET_W'(set) && install.way == BK_WAY_W'(w)
              && install.hold_pending)
            kept_q[set][w] <= kept_q[set][w] | install.mask;
        end
      end
    end
  end

  logic [BK_SECTORS-1:0] line_kept;

  always_comb begin
    line_kept = '0;
    for (int w = 0; w < WAYS; w++) if (line_ways[w]) line_kept |= kept_q[op_set][w];
  end

  // neighbours
  logic [LOCAL_SET_W-1:0] install_set;
  logic [WAY_BITS-1:0] install_way;
  logic install_on_write;

  assign install_set = install.set[SET_BITS-1:1];
  assign install_way = install.way[WAY_BITS-1:0];
  assign install_on_write = t3_write_valid && t3_set == install_set && t3_ways[install_way];

  always_comb begin
    if (rst_n) begin
      // ops of this pipe on a few tags
      assume (op.line[0] == 1'(PIPE));
      assume (op.line[BK_LINE_W-1:SET_BITS+USED_TAG_W] == '0);
      assume (op.kind inside {BK_KIND_REQ, BK_KIND_SNOOP, BK_KIND_CAPTURE, BK_KIND_MAINT, BK_KIND_FLIP,
                              BK_KIND_PRIMARY});
      // a request op carries its served sectors inside its mask, and failed sectors only on a replay
      assume (!(op_valid && op.kind == BK_KIND_REQ) || ((op.served & ~op.mask) == '0 &&
          (op.mask & ~op.served) != '0 && ((failed & op.mask & ~op.served) == '0 || op.replay)));
      // a deferred primary replays sectors that its fill installed and left pending, exclusive for
      // a store
      assume (!(op_valid && op.kind == BK_KIND_PRIMARY) || (line_present && op.mask != '0 &&
          (op.mask & ~(line_kept & line_valid)) == '0 &&
          (op.eng_op == BK_OP_READ || (op.mask & ~line_owned) == '0)));
      // installs of requested sectors of this pipe, an error installing I, a store completed
      // by the fill installing M with no hold; a release only of a way with nothing else
      // pending, never in the cycle of a merge into it
      assume (!install_valid || (install.set[0] == 1'(PIPE) && 32'(install.way) < WAYS &&
          install.line[SET_BITS-1:0] == install.set[SET_BITS-1:0] &&
          (install.mask & ~u_state.pending_q[install_set][install_way]) == '0 &&
          (!install.error || install.state == BK_I) &&
          (install.state != BK_M || !install.hold_pending) &&
          (!install.release_line || (!install.hold_pending &&
              (u_state.pending_q[install_set][install_way] & ~install.mask) == '0)) &&
          (!install_on_write || ((install.mask & (t3_state_enable | t3_pending_set)) == '0 &&
              !(install.release_line && (t3_active_set || t3_pending_set != '0))))));
    end
  end

  // the T2 view after this cycle's writes, against the flops a cycle later
  logic fix_seen;
  logic [LOCAL_SET_W-1:0] fix_set_q;
  sector_states_t [WAYS-1:0] fix_state_q;
  logic [WAYS-1:0][BK_SECTORS-1:0] fix_pending_q;
  logic [WAYS-1:0] fix_active_q;
  logic [WAYS-1:0] fix_device_q;
  logic [WAYS-2:0] fix_plru_q;

  always_ff @(posedge clk) begin
    fix_seen <= rst_n;
    fix_set_q <= probe_set;
    fix_state_q <= fix_state;
    fix_pending_q <= fix_pending;
    fix_active_q <= fix_active;
    fix_device_q <= fix_device;
    fix_plru_q <= fix_plru;
  end

  // properties
  always_comb begin
    if (rst_n) begin
      // stored state: a pending sector belongs to an active line and is never M, and it is E only
      // while held for a deferred primary
      for (int set = 0; set < PIPE_SETS; set++) begin
        for (int w = 0; w < WAYS; w++) begin
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (u_state.pending_q[set][w][s]) begin
              assert (u_state.active_q[set][w]);
              assert (u_state.state_q[set][w][s] != BK_M);
              assert (u_state.state_q[set][w][s] != BK_E || kept_q[set][w][s]);
            end
          end
        end
      end

      // the T2 view forwards every write and install of its cycle
      if (fix_seen) begin
        assert (fix_plru_q == u_state.plru_q[fix_set_q]);
        for (int w = 0; w < WAYS; w++) begin
          assert (fix_state_q[w] == u_state.state_q[fix_set_q][w]);
          assert (fix_pending_q[w] == u_state.pending_q[fix_set_q][w]);
          assert (fix_active_q[w] == u_state.active_q[fix_set_q][w]);
          assert (fix_device_q[w] == u_state.device_q[fix_set_q][w]);
        end
      end

      // a line sits in one way of its set at most
      for (int set = 0; set < PIPE_SETS; set++) begin
        for (int w = 0; w < WAYS; w++) begin
          for (int v = w + 1; v < WAYS; v++) begin
            assert (!(tag_q[set][w] == tag_q[set][v] &&
                (u_state.active_q[set][w] || u_state.state_q[set][w] != '0) &&
                (u_state.active_q[set][v] || u_state.state_q[set][v] != '0)));
          end
        end
      end

      // a line write names one way, and each sector it writes goes to I, from E or M to S, or from
      // E or M to M
      if (t3_write_valid) begin
        assert (t3_ways != '0 && (t3_ways & (t3_ways - WAYS'(1))) == '0);
        for (int w = 0; w < WAYS; w++) begin
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (t3_ways[w] && t3_state_enable[s]) begin
              assert (t3_state[s] == BK_I ||
                  (t3_state[s] inside {BK_S, BK_M} && u_state.state_q[t3_set][w][s] inside {BK_E, BK_M}));
            end
          end
        end
      end

      // a sector pending in the MSHR file is never a hit of a request or a snoop
      if (op_valid && op.kind inside {BK_KIND_REQ, BK_KIND_SNOOP}) begin
        assert ((d_bank_cmd.hit & line_pending) == '0);
        assert ((event_hits & line_pending) == '0);
      end
    end
  end

endmodule
