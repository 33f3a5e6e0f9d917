module bk_tag_pipe
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    // pick from the arbiter, in the arbitration cycle
    input logic        pick_valid,
    input bk_pipe_op_t pick_op,
    // tag RAM read of the pick, set bit 0 selects the pipe
    input logic                lookup_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set,
    /* verilator lint_on UNUSEDSIGNAL */

    // bias table, line presented in the arbitration cycle, answer in T1
    output logic [BK_LINE_W-1:0] bias_t1_line,
    input  logic                 bias_device,

    // page being flipped and the maintenance range
    input logic                      flip_active,
    input logic [BK_PAGE_LINE_W-1:0] flip_page,
    input logic [     BK_LINE_W-1:0] maint_lo,
    input logic [     BK_LINE_W-1:0] maint_hi,
    input logic                      hold_valid,
    input logic [bk_clog2(CFG.sets)-1:0] hold_set,

    // op in T1, for the wait buffer lookup a cycle ahead
    output logic        wo_t1_valid,
    output bk_pipe_op_t wo_t1_op,

    // lookups at T2
    output logic        [BK_LINE_W-1:0] vb_look_line,
    output logic        [BK_LINE_W-1:0] vb_look_t1_line,
    input  bk_vb_look_t                 vb_look,
    output logic                        wo_look_valid,
    output bk_pipe_op_t                 wo_look_op,
    input  logic                        wo_conflict,
    input  logic       [BK_SECTORS-1:0] wo_failed,
    input  logic                        wo_ways,
    input  logic                        wo_entries,

    // resources for T3
    input logic mshr_avail_new,
    input logic mshr_avail_replay,
    input logic vb_avail,
    input logic vb_spare,
    input logic [BK_VICTIM_W-1:0] vb_alloc_idx,

    // T3 outputs
    output logic             bank_cmd_valid,
    output bk_bank_cmd_t     bank_cmd,
    output logic             miss_valid,
    output bk_miss_t         miss,
    output logic             park_valid,
    output bk_park_t         park,
    output logic             victim_alloc_valid,
    output bk_victim_alloc_t victim_alloc,
    output logic             victim_take_valid,
    output bk_victim_take_t  victim_take,
    output logic             snp_res_valid,
    output bk_snp_res_t      snp_res,
    output logic             probe_res_valid,
    output bk_probe_res_t    probe_res,
    output logic                 probe_hold,

    // fill installs and line release from the MSHR file
    input logic        install_valid,
    input bk_install_t install,
    input logic        fix_install_valid,
    input bk_install_t fix_install,
    // device fills in flight
    input logic                 fit_valid[BK_FILL_FLIGHT],
    input logic [BK_LINE_W-1:0] fit_line [BK_FILL_FLIGHT],

    output bk_evt_t evt
);

  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned LOCAL_SET_W = SET_BITS - 1;
  localparam int unsigned PIPE_SETS = CFG.sets / 2;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned WAY_BITS = bk_clog2(CFG.ways);
  localparam int unsigned TAG_W = BK_LINE_W - SET_BITS;

  typedef logic [BK_SECTORS-1:0][1:0] sector_states_t;
  typedef logic [LOCAL_SET_W-1:0] local_set_t;
  typedef logic [WAY_BITS-1:0] way_t;
  typedef logic [TAG_W-1:0] tag_t;

  typedef struct packed {
    local_set_t set;
    way_t       way;
    tag_t       tag;
    logic       in_range;
  } tag_write_t;

  typedef struct packed {
    local_set_t            set;
    logic [WAYS-1:0]       ways;
    logic [BK_SECTORS-1:0] state_enable;
    sector_states_t        state;
    logic [BK_SECTORS-1:0] pending_set;
    logic [BK_SECTORS-1:0] pending_clear;
    logic                  active_set;
    logic                  device_enable;
    logic                  device;
  } line_write_t;

  typedef struct packed {
    logic [BK_SECTORS-1:0] hits;
    logic [BK_SECTORS-1:0] misses;
    logic [BK_SECTORS-1:0] upgrades;
    logic                  snoop;
    logic [BK_SECTORS-1:0] snoop_data;
    logic [BK_SECTORS-1:0] victim_hits;
  } event_masks_t;

  function automatic logic in_maint_range(input logic [BK_LINE_W-1:0] line, input logic [BK_LINE_W-1:0] low,
                                          input logic [BK_LINE_W-1:0] high);
    return (line >= low) && (line <= high);
  endfunction

  // maintenance range, a cycle late
  // Software writes the range only while maintenance is idle, and probes and held sets read it only during
  // a walk, so the copy is current wherever it is read. It keeps the range compares off the unit's inputs.
  logic [BK_LINE_W-1:0] range_lo;
  logic [BK_LINE_W-1:0] range_hi;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_lo <= '0;
      range_hi <= '0;
    end else begin
      range_lo <= maint_lo;
      range_hi <= maint_hi;
    end
  end

  // arbitration cycle
  logic [WAYS*TAG_W-1:0] tag_row;
  logic tag_write_valid;
  tag_write_t tag_write;
  logic tag_write_prev_valid;
  tag_write_t tag_write_prev;
  logic [WAYS-1:0][TAG_W-1:0] tag_row_write;

  logic [BK_TAG_READ_COPIES-1:0][LOCAL_SET_W-1:0] lookup_local_set;

  for (genvar copy = 0; copy < BK_TAG_READ_COPIES; copy++) begin : g_lookup
    assign lookup_local_set[copy] = lookup_set[copy][SET_BITS-1:1];
  end

  bk_ram_2p #(
      .DEPTH      (PIPE_SETS),
      .WIDTH      (WAYS * TAG_W),
      .READ_COPIES(BK_TAG_READ_COPIES)
  ) u_tags (
      .clk  (clk),
      .re   (lookup_enable),
      .raddr(lookup_local_set),
      .rdata(tag_row),
      .we   (tag_write_valid),
      .waddr(tag_write.set),
      .wdata(tag_row_write)
  );

  // T1
  logic t1_valid;
  bk_pipe_op_t t1_op;
  local_set_t t1_set;
  tag_t t1_tag;
  logic [WAYS-1:0][TAG_W-1:0] t1_tags;
  logic [WAYS-1:0] t1_tag_equal;
  logic [WAYS-1:0] t1_in_range;
  sector_states_t [WAYS-1:0] t1_state;
  logic [WAYS-1:0][BK_SECTORS-1:0] t1_pending;
  logic [WAYS-1:0] t1_active;
  logic [WAYS-1:0] t1_device;
  logic [WAYS-2:0] t1_plru;
  // The lookups a cycle ahead take the T1 operation from copies of their own, because the pipe's T1
  // register has hundreds of readers and these outputs must leave the unit early.
  (* keep *) logic t1_look_valid;
  (* keep *) bk_pipe_op_t t1_look_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t1_look_valid <= 1'b0;
    end else begin
      t1_valid <= pick_valid;
      t1_look_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    t1_op <= pick_op;
    t1_look_op <= pick_op;
  end

  assign wo_t1_valid = t1_look_valid;
  assign wo_t1_op = t1_look_op;
  assign t1_set = t1_op.line[SET_BITS-1:1];
  assign bias_t1_line = t1_op.line;
  assign t1_tag = t1_op.line[BK_LINE_W-1:SET_BITS];

  // the read missed the tag writes of the last two cycles, so those ways are patched after the compare
  always_comb begin
    t1_tags = tag_row;
    for (int w = 0; w < WAYS; w++) begin
      t1_tag_equal[w] = (t1_tags[w] == t1_tag);
      t1_in_range[w]  = in_maint_range({t1_tags[w], t1_op.line[SET_BITS-1:0]}, range_lo, range_hi);
    end
    if (tag_write_prev_valid && tag_write_prev.set == t1_set) begin
      t1_tags[tag_write_prev.way]      = tag_write_prev.tag;
      t1_tag_equal[tag_write_prev.way] = (tag_write_prev.tag == t1_tag);
      t1_in_range[tag_write_prev.way]  = tag_write_prev.in_range;
    end
    if (tag_write_valid && tag_write.set == t1_set) begin
      t1_tags[tag_write.way]      = tag_write.tag;
      t1_tag_equal[tag_write.way] = (tag_write.tag == t1_tag);
      t1_in_range[tag_write.way]  = tag_write.in_range;
    end
  end

  // T2
  logic t2_valid;
  bk_pipe_op_t t2_op;
  local_set_t t2_set;
  tag_t t2_tag;
  logic [SET_BITS-1:0] t2_full_set;
  logic [WAYS-1:0][TAG_W-1:0] t2_tags_q;
  logic [WAYS-1:0] t2_tag_equal_q;
  logic [WAYS-1:0] t2_in_range_q;
  sector_states_t [WAYS-1:0] t2_state_q;
  logic [WAYS-1:0][BK_SECTORS-1:0] t2_pending_q;
  logic [WAYS-1:0] t2_active_q;
  logic [WAYS-1:0] t2_device_q;
  logic [WAYS-2:0] t2_plru_q;
  logic t2_bias_device;
  logic t2_follows_set;

  logic [WAYS-1:0][TAG_W-1:0] t2_tags;
  logic [WAYS-1:0] t2_tag_equal;
  logic [WAYS-1:0] t2_in_range;
  sector_states_t [WAYS-1:0] t2_state;
  logic [WAYS-1:0][BK_SECTORS-1:0] t2_pending;
  logic [WAYS-1:0] t2_active;
  logic [WAYS-1:0] t2_device;
  logic [WAYS-2:0] t2_plru;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always_ff @(posedge clk) begin
    t2_op          <= t1_op;
    t2_tags_q      <= t1_tags;
    t2_tag_equal_q <= t1_tag_equal;
    t2_in_range_q  <= t1_in_range;
    t2_state_q     <= t1_state;
    t2_pending_q   <= t1_pending;
    t2_active_q    <= t1_active;
    t2_device_q    <= t1_device;
    t2_plru_q      <= t1_plru;
    t2_bias_device <= bias_device;
    t2_follows_set <= (t1_set == t2_set);
  end

  assign t2_set = t2_op.line[SET_BITS-1:1];
  assign t2_tag = t2_op.line[BK_LINE_W-1:SET_BITS];
  assign t2_full_set = t2_op.line[SET_BITS-1:0];

  always_comb begin
    t2_tags = t2_tags_q;
    t2_tag_equal = t2_tag_equal_q;
    t2_in_range = t2_in_range_q;
    if (tag_write_valid && t2_follows_set) begin
      t2_tags[tag_write.way]      = tag_write.tag;
      t2_tag_equal[tag_write.way] = (tag_write.tag == t2_tag);
      t2_in_range[tag_write.way]  = tag_write.in_range;
    end
  end

  // state flops
  logic line_write_valid;
  line_write_t line_write;
  // The way enables of the line write reach every set of the state flops. The T2 forwarding takes its own
  // copy, so that the decision does not wait for that fan-out.
  (* keep *) logic fix_write_valid;
  (* keep *) logic [WAYS-1:0] fix_write_ways;
  logic plru_write;
  local_set_t plru_write_set;
  logic [WAYS-2:0] plru_write_bits;

  bk_tag_state #(
      .CFG (CFG),
      .PIPE(PIPE)
  ) u_state (
      .clk                (clk),
      .rst_n              (rst_n),
      .read_set           (t1_set),
      .read_state         (t1_state),
      .read_pending       (t1_pending),
      .read_active        (t1_active),
      .read_device        (t1_device),
      .read_plru          (t1_plru),
      .fix_set            (t2_set),
      .fix_write_set      (t2_follows_set),
      .fix_write_valid    (fix_write_valid),
      .fix_write_ways     (fix_write_ways),
      .fix_state_in       (t2_state_q),
      .fix_pending_in     (t2_pending_q),
      .fix_active_in      (t2_active_q),
      .fix_device_in      (t2_device_q),
      .fix_plru_in        (t2_plru_q),
      .fix_state          (t2_state),
      .fix_pending        (t2_pending),
      .fix_active         (t2_active),
      .fix_device         (t2_device),
      .fix_plru           (t2_plru),
      .write_valid        (line_write_valid),
      .write_set          (line_write.set),
      .write_ways         (line_write.ways),
      .write_state_enable (line_write.state_enable),
      .write_state        (line_write.state),
      .write_pending_set  (line_write.pending_set),
      .write_pending_clear(line_write.pending_clear),
      .write_active_set   (line_write.active_set),
      .write_device_enable(line_write.device_enable),
      .write_device       (line_write.device),
      .plru_write         (plru_write),
      .plru_set           (plru_write_set),
      .plru_bits          (plru_write_bits),
      .install_valid      (install_valid),
      .install            (install),
      .fix_install_valid  (fix_install_valid),
      .fix_install        (fix_install)
  );

  // victim buffer and wait buffer views, with the op in T3 forwarded
  logic [BK_LINE_W-1:0] t3_line;
  logic t3_victim_alloc_valid;
  bk_victim_alloc_t t3_victim_alloc;
  logic [BK_VICTIM_W-1:0] t3_victim_index;
  logic t3_victim_take_valid;
  bk_victim_take_t t3_victim_take;
  logic t3_park_valid;
  bk_park_t t3_park;

  logic [BK_SECTORS-1:0] held;
  logic [BK_SECTORS-1:0] captured;
  logic [BK_VICTIM_W-1:0] held_victim;
  logic [BK_WAY_W-1:0] held_way;
  logic order_conflict;
  logic flip_match;

  assign vb_look_line = t2_op.line;
  assign vb_look_t1_line = t1_look_op.line;
  assign wo_look_valid = t2_valid && (t2_op.kind == BK_KIND_REQ);
  assign wo_look_op = t2_op;

  always_comb begin
    held = vb_look.held;
    captured = vb_look.captured;
    held_victim = vb_look.victim;
    held_way = vb_look.way;
    if (t3_victim_take_valid && t3_line == t2_op.line) begin
      held = held & ~t3_victim_take.take;
    end
    if (t3_victim_alloc_valid && t3_victim_alloc.line == t2_op.line) begin
      held = held | t3_victim_alloc.dirty;
      captured = captured & ~t3_victim_alloc.dirty;
      held_victim = t3_victim_index;
      held_way = t3_victim_alloc.way;
    end
  end

  // a new park in T3 is older than a new request behind it; replays keep their place in the buffer
  assign order_conflict = wo_conflict || (t3_park_valid && t3_park.park && !t3_park.op.replay
      && !t2_op.replay && t3_park.op.port == t2_op.port && t3_park.op.line == t2_op.line
      && (t3_park.op.mask & ~t3_park.op.served & t2_op.mask & ~t2_op.served) != '0);

  // every line of the range in a held set waits, present or not, also behind a probe in T3 that
  // starts the hold a cycle before the walker does
  logic t2_line_in_range;
  logic t3_probe_hold;
  logic hold_match;

  always_ff @(posedge clk) begin
    t2_line_in_range <= in_maint_range(t1_op.line, range_lo, range_hi);
  end

  // fills in flight of the op's line, compared in T1
  logic t2_line_filling;

  always_ff @(posedge clk) begin
    t2_line_filling <= 1'b0;
    for (int k = 0; k < BK_FILL_FLIGHT; k++) begin
      if (fit_valid[k] && fit_line[k] == t1_op.line) t2_line_filling <= 1'b1;
    end
  end

  assign flip_match = flip_active && (t2_op.line[BK_LINE_W-1:4] == flip_page);
  assign hold_match = t2_line_in_range
      && ((hold_valid && (hold_set == t2_full_set)) || (t3_probe_hold && (t3_line[SET_BITS-1:0] == t2_full_set)));

  // decision
  logic [WAYS-2:0] plru_next;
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
  logic d_probe_evict;
  logic [BK_LINE_W-1:0] d_probe_evict_line;
  logic d_line_write_valid;
  line_write_t d_line_write;
  logic d_tag_write_valid;
  tag_write_t d_tag_write;
  logic d_plru_write;
  event_masks_t d_events;


  bk_tag_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .op_valid           (t2_valid),
      .op                 (t2_op),
      .way_tag_equal      (t2_tag_equal),
      .way_in_range       (t2_in_range),
      .way_tags           (t2_tags),
      .way_state          (t2_state),
      .way_pending        (t2_pending),
      .way_active         (t2_active),
      .way_device         (t2_device),
      .plru               (t2_plru),
      .bias_device        (t2_bias_device),
      .held               (held),
      .captured           (captured),
      .held_victim        (held_victim),
      .held_way           (held_way),
      .tracked            (vb_look.tracked),
      .order_conflict     (order_conflict),
      .failed             (wo_failed),
      .flip_match         (flip_match),
      .hold_match         (hold_match),
      .ways_queued        (wo_ways),
      .entries_queued     (wo_entries),
      .line_filling       (t2_line_filling),
      .mshr_avail_new     (mshr_avail_new),
      .mshr_avail_replay  (mshr_avail_replay),
      .vb_avail           (vb_avail),
      .vb_spare           (vb_spare),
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
      .probe_evict        (d_probe_evict),
      .probe_evict_line   (d_probe_evict_line),
      .write_valid        (d_line_write_valid),
      .write_ways         (d_line_write.ways),
      .write_state_enable (d_line_write.state_enable),
      .write_state        (d_line_write.state),
      .write_pending_set  (d_line_write.pending_set),
      .write_pending_clear(d_line_write.pending_clear),
      .write_active_set   (d_line_write.active_set),
      .write_device_enable(d_line_write.device_enable),
      .write_device       (d_line_write.device),
      .tag_write_valid    (d_tag_write_valid),
      .tag_write_way      (d_tag_write.way),
      .plru_write         (d_plru_write),
      .plru_next          (plru_next),
      .event_hits         (d_events.hits),
      .event_misses       (d_events.misses),
      .event_upgrades     (d_events.upgrades),
      .event_snoop        (d_events.snoop),
      .event_snoop_data   (d_events.snoop_data),
      .event_victim_hits  (d_events.victim_hits)
  );

  assign d_line_write.set = t2_set;
  assign d_tag_write.set = t2_set;
  assign d_tag_write.tag = t2_tag;
  assign d_tag_write.in_range = in_maint_range(t2_op.line, range_lo, range_hi);

  // T3
  // The bank command and the miss leave the unit straight from registers of their own, not joined with the
  // equal set and line fields of the other outputs.
  (* keep *) logic t3_bank_cmd_valid;
  (* keep *) bk_bank_cmd_t t3_bank_cmd;
  (* keep *) logic t3_miss_valid;
  (* keep *) bk_miss_t t3_miss;
  logic t3_snp_res_valid;
  bk_snp_res_t t3_snp_res;
  logic t3_probe_res_valid;
  bk_probe_res_t t3_probe_res;
  logic t3_probe_evict;
  logic [BK_LINE_W-1:0] t3_probe_evict_line;
  logic [WAYS-1:0][TAG_W-1:0] t3_tags;
  event_masks_t t3_events;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_bank_cmd_valid     <= 1'b0;
      t3_miss_valid         <= 1'b0;
      t3_park_valid         <= 1'b0;
      t3_victim_alloc_valid <= 1'b0;
      t3_victim_take_valid  <= 1'b0;
      t3_snp_res_valid      <= 1'b0;
      t3_probe_res_valid    <= 1'b0;
      t3_probe_hold         <= 1'b0;
      line_write_valid      <= 1'b0;
      fix_write_valid       <= 1'b0;
      tag_write_valid       <= 1'b0;
      tag_write_prev_valid  <= 1'b0;
      plru_write            <= 1'b0;
      t3_events             <= '0;
    end else begin
      t3_bank_cmd_valid     <= d_bank_cmd_valid;
      t3_miss_valid         <= d_miss_valid;
      t3_park_valid         <= d_park_valid;
      t3_victim_alloc_valid <= d_victim_alloc_valid;
      t3_victim_take_valid  <= d_victim_take_valid;
      t3_snp_res_valid      <= d_snp_res_valid;
      t3_probe_res_valid    <= d_probe_res_valid;
      t3_probe_hold         <= t2_valid && (t2_op.kind == BK_KIND_MAINT) && ((t2_in_range & t2_active) != '0);
      line_write_valid      <= d_line_write_valid;
      fix_write_valid       <= d_line_write_valid;
      tag_write_valid       <= d_tag_write_valid;
      tag_write_prev_valid  <= tag_write_valid;
      plru_write            <= d_plru_write;
      t3_events             <= d_events;
    end
  end

  always_ff @(posedge clk) begin
    t3_line         <= t2_op.line;
    t3_bank_cmd     <= d_bank_cmd;
    t3_miss         <= d_miss;
    t3_park         <= d_park;
    t3_victim_alloc <= d_victim_alloc;
    t3_victim_index <= vb_alloc_idx;
    t3_victim_take  <= d_victim_take;
    t3_snp_res      <= d_snp_res;
    t3_probe_res    <= d_probe_res;
    t3_probe_evict  <= d_probe_evict;
    t3_probe_evict_line <= d_probe_evict_line;
    t3_tags         <= t2_tags;
    plru_write_set  <= t2_set;
    plru_write_bits <= plru_next;
    line_write      <= d_line_write;
    fix_write_ways  <= d_line_write.ways;
    tag_write       <= d_tag_write;
    tag_write_prev  <= tag_write;
  end

  always_comb begin
    tag_row_write = t3_tags;
    tag_row_write[tag_write.way] = tag_write.tag;
  end

  assign bank_cmd_valid = t3_bank_cmd_valid;
  assign bank_cmd = t3_bank_cmd;
  assign miss_valid = t3_miss_valid;
  assign miss = t3_miss;
  assign park_valid = t3_park_valid;
  assign park = t3_park;
  assign victim_alloc_valid = t3_victim_alloc_valid;
  assign victim_alloc = t3_victim_alloc;
  assign victim_take_valid = t3_victim_take_valid;
  assign victim_take = t3_victim_take;
  assign snp_res_valid = t3_snp_res_valid;
  assign snp_res = t3_snp_res;
  assign probe_res_valid = t3_probe_res_valid;
  // the line of a probe's eviction is selected after the register, off the T2 decision
  always_comb begin
    probe_res = t3_probe_res;
    if (t3_probe_evict) probe_res.line = t3_probe_evict_line;
  end
  assign probe_hold = t3_probe_hold;
  // counts of the op in T3
  always_comb begin
    evt = '0;
    evt.hits = 4'(bk_popcount4(t3_events.hits));
    evt.misses = 4'(bk_popcount4(t3_events.misses));
    evt.upgrades = bk_popcount4(t3_events.upgrades);
    evt.snoops = 2'(t3_events.snoop);
    evt.snoop_data = bk_popcount4(t3_events.snoop_data);
    evt.victim_hits = bk_popcount4(t3_events.victim_hits);
  end

`ifndef SYNTHESIS
  a_fix_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      fix_write_valid == line_write_valid && (!line_write_valid || fix_write_ways == line_write.ways));
  a_look_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_look_valid == t1_valid && (!t1_valid || t1_look_op == t1_op));
  a_pick_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_op.line[0] == 1'(PIPE));
  a_park_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid && park.park |-> !(miss_valid && miss.alloc) && !victim_alloc_valid &&
      (bank_cmd.hit & ~park.op.served) == '0 && (miss_valid ? miss.target_mask & ~park.op.served : '0) == '0);
  a_range_probe :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_valid && t1_op.kind == BK_KIND_MAINT |-> range_lo == maint_lo && range_hi == maint_hi);
  a_range_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      t2_valid && (hold_valid || t3_probe_hold) |-> $past(range_lo == maint_lo && range_hi == maint_hi));
  a_range_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n)
      t1_valid && t1_op.kind == BK_KIND_MAINT && (tag_write_valid || tag_write_prev_valid) |->
      $stable(range_lo) && $stable(range_hi) && $past(range_lo, 2) == range_lo &&
      $past(range_hi, 2) == range_hi);
  a_held_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      t2_valid && vb_look.held != '0 |-> vb_look.set == BK_SET_W'(t2_full_set));
`endif

endmodule
