module mem_env
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_SMALL,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned FLIPS = 20
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  // the models update their own state in order within one edge
  /* verilator lint_off BLKSEQ */
  // index variables are wider than the ids they hold, and the error events of the unit are not counted here
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned INDEX_W = bk_clog2(CFG.bias_pages);
  localparam int unsigned READ_IDS = CFG.mshrs;
  localparam int unsigned WRITE_IDS = CFG.trackers;
  localparam int unsigned PAGE_SET = 4;
  localparam int unsigned FLIP_BOUND = 4000;
  localparam int unsigned DONE_BOUND = 40;

  typedef logic [BK_SECTOR_BITS-1:0] sector_data_t;

  typedef struct {
    int unsigned          id;
    logic [BK_LINE_W-1:0] line;
    int unsigned          low;
    int unsigned          high;
    logic [3:0]           mask;
    int unsigned          next;
    longint unsigned      due;
  } burst_t;

  typedef struct {
    logic [BK_LINE_W-1:0] line;
    logic [3:0]           mask;
    logic [3:0]           left;
    int unsigned          id;
  } read_t;

  typedef struct {
    int unsigned          id;
    logic [BK_LINE_W-1:0] line;
    int unsigned          low;
    int unsigned          high;
  } write_t;

  typedef struct {
    logic [BK_SECTOR_BYTES-1:0] strb;
    sector_data_t               data;
    logic                       last;
  } wbeat_t;

  typedef struct {
    sector_data_t data;
    bk_status_e   status;
  } fill_exp_t;

  typedef struct {
    int unsigned     txn;
    logic [3:0]      mask;
    logic            error;
    logic            release_ack;
    longint unsigned due;
  } grant_t;

  // dut ports
  // the bench drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic                               rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                               axi_ar_valid;
  bk_axi_ax_t                         axi_ar;
  logic                               axi_ar_ready;
  logic                               axi_r_valid;
  bk_axi_r_t                          axi_r;
  logic                               axi_r_ready;
  logic                               axi_aw_valid;
  bk_axi_ax_t                         axi_aw;
  logic                               axi_aw_ready;
  logic                               axi_w_valid;
  bk_axi_w_t                          axi_w;
  logic                               axi_w_ready;
  logic                               axi_b_valid;
  bk_axi_b_t                          axi_b;
  logic                               axi_b_ready;
  logic                               mrd_valid;
  bk_mem_rd_t                         mrd;
  logic                               mrd_ready;
  logic                               mfill_valid;
  bk_fill_t                           mfill;
  logic                               mfill_ready;
  logic                               mwb_valid;
  bk_mem_wb_t                         mwb;
  logic                               mwb_ready;
  logic                               mwb_done_valid;
  bk_wb_done_t                        mwb_done;
  logic          [     BK_LINE_W-1:0] bias_line       [BK_PIPES];
  logic          [     BK_LINE_W-1:0] bias_t1_line    [BK_PIPES];
  logic          [      BK_PIPES-1:0] bias_device;
  logic          [    BK_ADDR_W-1:28] window_base;
  logic                               window_en;
  logic                               init_done;
  logic                               flip_cmd_valid;
  logic          [     BK_PAGE_W-1:0] flip_cmd_page;
  logic                               flip_cmd_device;
  logic                               flip_busy;
  logic                               flip_done;
  logic                               flip_refused;
  logic                               flip_active;
  logic          [BK_PAGE_LINE_W-1:0] flip_page;
  logic                               mshr_page_busy;
  logic                               evict_page_busy;
  logic          [      BK_PIPES-1:0] flp_valid;
  bk_pipe_op_t                        flp_op          [BK_PIPES];
  logic          [      BK_PIPES-1:0] flp_grant;
  logic          [      BK_PIPES-1:0] probe_res_valid;
  bk_probe_res_t                      probe_res       [BK_PIPES];
  logic                               flp_own_valid;
  bk_own_req_t                        flp_own;
  logic                               flp_own_ready;
  logic                               flp_grant_valid;
  bk_ack_t                            flp_grant_ack;
  bk_evt_t                            evt;
  logic                               err_valid;
  bk_err_t                            err;

  bk_mem #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .axi_ar_valid   (axi_ar_valid),
      .axi_ar         (axi_ar),
      .axi_ar_ready   (axi_ar_ready),
      .axi_r_valid    (axi_r_valid),
      .axi_r          (axi_r),
      .axi_r_ready    (axi_r_ready),
      .axi_aw_valid   (axi_aw_valid),
      .axi_aw         (axi_aw),
      .axi_aw_ready   (axi_aw_ready),
      .axi_w_valid    (axi_w_valid),
      .axi_w          (axi_w),
      .axi_w_ready    (axi_w_ready),
      .axi_b_valid    (axi_b_valid),
      .axi_b          (axi_b),
      .axi_b_ready    (axi_b_ready),
      .mrd_valid      (mrd_valid),
      .mrd            (mrd),
      .mrd_ready      (mrd_ready),
      .mfill_valid    (mfill_valid),
      .mfill          (mfill),
      .mfill_ready    (mfill_ready),
      .mwb_valid      (mwb_valid),
      .mwb            (mwb),
      .mwb_ready      (mwb_ready),
      .mwb_done_valid (mwb_done_valid),
      .mwb_done       (mwb_done),
      .bias_line      (bias_line),
      .bias_t1_line   (bias_t1_line),
      .bias_device    (bias_device),
      .window_base    (window_base),
      .window_en      (window_en),
      .init_done      (init_done),
      .flip_cmd_valid (flip_cmd_valid),
      .flip_cmd_page  (flip_cmd_page),
      .flip_cmd_device(flip_cmd_device),
      .flip_busy      (flip_busy),
      .flip_done      (flip_done),
      .flip_refused   (flip_refused),
      .flip_active    (flip_active),
      .flip_page      (flip_page),
      .mshr_page_busy (mshr_page_busy),
      .evict_page_busy(evict_page_busy),
      .flp_valid      (flp_valid),
      .flp_op         (flp_op),
      .flp_grant      (flp_grant),
      .probe_res_valid(probe_res_valid),
      .probe_res      (probe_res),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant_ack  (flp_grant_ack),
      .evt            (evt),
      .err_valid      (err_valid),
      .err            (err)
  );

  longint unsigned cycle;
  bit              traffic_on;

  function automatic void fail(input string text);
    errors++;
    $error("[%0d sets, cycle %0d] %s", CFG.sets, cycle, text);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic sector_data_t random_data();
    sector_data_t value;
    for (int i = 0; i < BK_SECTOR_BITS / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [BK_LINE_W-1:0] random_line();
    return {8'($urandom), $urandom};
  endfunction

  function automatic int unsigned lowest(input logic [3:0] mask);
    for (int s = 0; s < 4; s++) if (mask[s]) return s;
    return 0;
  endfunction

  function automatic int unsigned highest(input logic [3:0] mask);
    for (int s = 3; s >= 0; s--) if (mask[s]) return s;
    return 0;
  endfunction

  function automatic logic [3:0] random_subset(input logic [3:0] from);
    logic [3:0] mask;
    do mask = 4'($urandom) & from; while (mask == 0);
    return mask;
  endfunction

  // expected errors by code and address, the optional ones may or may not come
  int unsigned err_expected         [bk_err_t];
  int unsigned err_optional         [bk_err_t];
  bit          grant_error_optional;

  function automatic void expect_error(input bk_err_e code, input logic [BK_ADDR_W-1:0] addr);
    bk_err_t key;
    key = '{code: code, addr: addr};
    if (err_expected.exists(key)) err_expected[key]++;
    else err_expected[key] = 1;
  endfunction

  function automatic void allow_error(input bk_err_e code, input logic [BK_ADDR_W-1:0] addr);
    bk_err_t key;
    key = '{code: code, addr: addr};
    if (err_optional.exists(key)) err_optional[key]++;
    else err_optional[key] = 1;
  endfunction

  // read side state
  logic            [BK_LINE_W-1:0] read_line      [ READ_IDS];
  logic            [          3:0] read_pending   [ READ_IDS];
  bit                              read_reserved  [ READ_IDS];
  read_t                           read_issued    [        $];
  burst_t                          bursts         [ READ_IDS]    [             $];
  fill_exp_t                       fill_expected  [int unsigned];
  int unsigned                     fills_ok;
  int unsigned                     fills_seen;
  int unsigned                     fills_failed;
  bit                              r_stray;
  logic                            r_valid_s;
  bk_axi_r_t                       r_s;
  logic                            mrd_valid_s;
  bk_mem_rd_t                      mrd_s;
  int unsigned                     stray_reads;
  int unsigned                     ar_mismatches;

  // write side state
  bit                              write_busy     [WRITE_IDS];
  bit                              write_reserved [WRITE_IDS];
  logic            [BK_LINE_W-1:0] write_line     [WRITE_IDS];
  bit                              write_aw_seen  [WRITE_IDS];
  int unsigned                     write_w_left   [WRITE_IDS];
  write_t                          aw_expected    [        $];
  int unsigned                     w_order        [        $];
  wbeat_t                          w_expected     [        $];
  int unsigned                     b_waiting      [        $];
  longint unsigned                 b_due          [WRITE_IDS];
  bit                              b_stray;
  logic                            b_valid_s;
  bk_axi_b_t                       b_s;
  logic                            mwb_valid_s;
  bk_mem_wb_t                      mwb_s;
  int                              done_expected  [WRITE_IDS];
  longint unsigned                 done_deadline  [WRITE_IDS];
  int unsigned                     writes_done;
  int unsigned                     stray_writes;

  // every R beat fails and stray B ids come often, so that the error queue has to hold the R and B
  // channels back
  function automatic bit error_storm();
    return traffic_on && (cycle % 5000) >= 4600;
  endfunction

  // write-back message being sent on mwb
  bit                              wb_active;
  int unsigned                     wb_id;
  logic            [BK_LINE_W-1:0] wb_line;
  logic            [          3:0] wb_mask;
  logic            [          3:0] wb_left;
  bit                              wb_offered;
  sector_data_t                    wb_data        [        4];

  // bias tables as both copies should hold them
  bit                              table_copy     [ BK_PIPES]    [CFG.bias_pages];
  bit                              lookup_check   [ BK_PIPES];
  bit                              lookup_expected[ BK_PIPES];
  logic            [BK_LINE_W-1:0] lookup_line    [ BK_PIPES];
  int unsigned                     window_quiet;
  bit                              lookup_flipping[ BK_PIPES];
  logic            [BK_LINE_W-1:0] lookup_drive   [ BK_PIPES];
  bit                              flip_new_seen  [ BK_PIPES];
  int unsigned                     sweep;

  // flip sequencer environment
  typedef enum int {
    FLIP_IDLE,
    FLIP_SAME,
    FLIP_RUN
  } flip_phase_e;

  flip_phase_e                     flip_phase;
  logic            [BK_PAGE_W-1:0] flip_pages        [PAGE_SET];
  logic            [BK_PAGE_W-1:0] run_page;
  bit                              run_device;
  bit                              run_final;
  bit                              run_error_case;
  int unsigned                     run_error_line;
  bit                              run_error_seen;
  longint unsigned                 run_start;
  logic            [         15:0] probed;
  logic            [         15:0] owned;
  logic            [         15:0] granted_full;
  logic            [         15:0] released;
  bit                              run_old;
  int unsigned                     window_off;
  bit                              flip_hung;
  longint unsigned                 park_until;
  bit                              busy_before;
  bit                              done_before;
  logic            [          3:0] granted           [      16];
  grant_t                          grants_due        [       $];
  int unsigned                     refusals_expected;
  int unsigned                     refusals_seen;
  int unsigned                     flips_changed;
  int unsigned                     flips_counted;
  int unsigned                     flips_started;
  int unsigned                     flips_same;
  int unsigned                     flips_error;
  int unsigned                     probe_retries;
  int unsigned                     mshr_hold;
  int unsigned                     evict_hold;
  int unsigned                     idle_since;
  bit                              probe_stage_valid [BK_PIPES] [3];
  bk_probe_res_t                   probe_stage       [BK_PIPES] [3];
  logic            [ BK_PIPES-1:0] grant_enable;

  function automatic int unsigned page_index(input logic [BK_PAGE_W-1:0] page);
    return int'(page[INDEX_W-1:0]);
  endfunction

  function automatic bit line_in_window(input logic [BK_LINE_W-1:0] line);
    return window_en && (line[BK_LINE_W-1:20] == window_base);
  endfunction

  function automatic logic [BK_LINE_W-1:0] lookup_pick(input int unsigned pipe);
    logic [BK_LINE_W-1:0] line;
    int unsigned pick;
    pick = $urandom % 100;
    line = random_line();
    if (sweep < 512) begin
      // every high and every low index byte once, so a table row left uncleared shows
      line[BK_LINE_W-1:20] = window_base;
      line[19:12] = 8'(sweep / 2);
      line[11:4] = 8'((sweep / 2) * 37 + 11);
    end else if (pick < 40) begin
      line[BK_LINE_W-1:20] = window_base;
      line[19:4] = flip_pages[$urandom%PAGE_SET];
    end else if (pick < 80) begin
      line[BK_LINE_W-1:20] = window_base;
    end else if (pick < 90) begin
      line[BK_LINE_W-1:20] = window_base ^ 20'(1 << ($urandom % 20));
    end
    line[0] = pipe[0];
    return line;
  endfunction

  // reset and start-up
  int unsigned init_count;
  bit          init_seen;

  initial begin
    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    traffic_on = 1'b0;
    window_base = 20'($urandom);
    window_en = 1'b1;
    init_count = 0;
    init_seen = 1'b0;
    // page 0 may lie above the table size of a reduced build, where it aliases a lower page
    flip_pages[0] = 16'($urandom) | 16'h8000;
    for (int i = 1; i < PAGE_SET; i++) flip_pages[i] = 16'($urandom % CFG.bias_pages);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_seen) @(posedge clk);
    traffic_on = 1'b1;
    while (cycle <= 64'(CYCLES)) @(posedge clk);
    traffic_on = 1'b0;
    fork
      while (!quiet()) @(posedge clk);
      begin
        repeat (20000) @(posedge clk);
        fail($sformatf(
             "traffic does not drain: mrd %0d wb %0d issued %0d fills %0d aw %0d w %0d b %0d flip %0d grants %0d busy %0d device %0d",
             mrd_valid,
             wb_active,
             read_issued.size(),
             fill_expected.size(),
             aw_expected.size(),
             w_expected.size(),
             b_waiting.size(),
             flip_phase,
             grants_due.size(),
             flip_busy,
             any_device()
             ));
      end
    join_any
    disable fork;
    repeat (50) @(posedge clk);
    final_checks();
    done = 1'b1;
  end

  function automatic bit quiet();
    bit busy;
    busy = mrd_valid || wb_active || mwb_valid || read_issued.size() != 0 ||
        fill_expected.size() != 0 || aw_expected.size() != 0 || w_expected.size() != 0 ||
        b_waiting.size() != 0 || axi_b_valid || axi_r_valid || flip_phase != FLIP_IDLE ||
        grants_due.size() != 0 || (flip_busy && !flip_hung) || (any_device() && !flip_hung);
    for (int i = 0; i < READ_IDS; i++) busy |= (read_pending[i] != 0) || (bursts[i].size() != 0);
    for (int i = 0; i < WRITE_IDS; i++) busy |= write_busy[i];
    return !busy;
  endfunction

  function automatic void final_checks();
    foreach (err_expected[key]) begin
      if (err_expected[key] != 0) begin
        fail($sformatf(
             "error code %0d address %h expected %0d more times", key.code, key.addr, err_expected[key]));
      end
    end
    if (fills_seen != fills_ok) begin
      fail($sformatf(
           "fills_mem events %0d, OKAY fills %0d, failed fills %0d", fills_seen, fills_ok, fills_failed));
    end
    if (flips_counted != flips_changed) begin
      fail($sformatf("flip events %0d, flips that changed a bias bit %0d", flips_counted, flips_changed));
    end
    if (refusals_seen != refusals_expected) begin
      fail($sformatf("%0d flip refusals, %0d expected", refusals_seen, refusals_expected));
    end
    if (fills_ok < CYCLES / 20 || writes_done < CYCLES / 40) fail("too little AXI traffic");
    if (flips_started < FLIPS / 2) fail("too few flips");
    if (FLIPS >= 10 && (flips_same == 0 || flips_error == 0 || refusals_expected == 0)) begin
      fail("flip corner cases not reached");
    end
    $display(
        "[%0d sets] init %0d cycles, fills %0d, writes %0d, flips %0d (same %0d, error grant %0d), refusals %0d, probe retries %0d, stray ids %0d",
        CFG.sets, init_count, fills_ok, writes_done, flips_started, flips_same, flips_error, refusals_seen,
        probe_retries, stray_reads + stray_writes);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (!init_seen) begin
        init_count = init_count + 1;
        if (init_done) begin
          init_seen = 1'b1;
          if (init_count < CFG.init_cycles - 2 || init_count > CFG.init_cycles + 2) begin
            fail($sformatf("init_done after %0d cycles, %0d expected", init_count, CFG.init_cycles));
          end
        end
      end
    end
    if (!init_seen) begin
      if (axi_ar_valid || axi_aw_valid || axi_w_valid || mfill_valid || mwb_done_valid || flp_valid != 0 ||
          flp_own_valid || err_valid || flip_busy) begin
        fail($sformatf(
             "output valid before initialization ended: ar %b aw %b w %b mfill %b done %b flp %b own %b err %b busy %b",
             axi_ar_valid,
             axi_aw_valid,
             axi_w_valid,
             mfill_valid,
             mwb_done_valid,
             flp_valid,
             flp_own_valid,
             err_valid,
             flip_busy
             ));
      end
      if (rst_n && (axi_r_ready || axi_b_ready)) begin
        fail($sformatf("AXI response ready before initialization ended: r %b b %b", axi_r_ready, axi_b_ready
             ));
      end
    end
  end

  // flop-like stimulus, sampled by the dut after the edge
  initial begin
    mrd_valid = 1'b0;
    mrd = '0;
    mrd_valid_s = 1'b0;
    mrd_s = '0;
    mwb_valid = 1'b0;
    mwb = '0;
    mwb_valid_s = 1'b0;
    mwb_s = '0;
    mfill_ready = 1'b0;
    axi_ar_ready = 1'b0;
    axi_aw_ready = 1'b0;
    axi_w_ready = 1'b0;
    axi_b_valid = 1'b0;
    axi_b = '0;
    b_valid_s = 1'b0;
    b_s = '0;
    window_off = 0;
    flip_hung = 1'b0;
    park_until = 0;
    busy_before = 1'b0;
    done_before = 1'b0;
    grant_error_optional = 1'b0;
    flip_cmd_valid = 1'b0;
    flip_cmd_page = '0;
    flip_cmd_device = 1'b0;
    flp_own_ready = 1'b0;
    flp_grant_valid = 1'b0;
    flp_grant_ack = '0;
    grant_enable = '0;
    wb_active = 1'b0;
    flip_phase = FLIP_IDLE;
    mshr_hold = 0;
    evict_hold = 0;
    idle_since = 0;
    window_quiet = 0;
    sweep = 0;
    for (int i = 0; i < READ_IDS; i++) begin
      read_pending[i] = '0;
      read_reserved[i] = 1'b0;
      read_line[i] = '0;
    end
    for (int i = 0; i < WRITE_IDS; i++) begin
      write_busy[i] = 1'b0;
      write_reserved[i] = 1'b0;
      done_expected[i] = -1;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      lookup_check[p] = 1'b0;
      lookup_drive[p] = '0;
      for (int i = 0; i < CFG.bias_pages; i++) table_copy[p][i] = 1'b0;
      for (int s = 0; s < 3; s++) probe_stage_valid[p][s] = 1'b0;
    end
    // a stray R beat waits from reset on, it must not be taken before initialization ends
    r_stray = 1'b1;
    r_valid_s = 1'b1;
    r_s = '{id: 7'(READ_IDS - 1), data: random_data(), resp: 2'b00, last: 1'b1};
    axi_r_valid = r_valid_s;
    axi_r = r_s;
    read_reserved[READ_IDS-1] = 1'b1;
    expect_error(BK_ERR_AXI_ID, '0);
  end

  assign mshr_page_busy  = flip_active && (mshr_hold != 0);
  assign evict_page_busy = flip_active && (evict_hold != 0);
  assign flp_grant       = flp_valid & grant_enable;

  // a picked flip op carries its own line to the table, as the tag pipe does
  for (genvar p = 0; p < BK_PIPES; p++) begin : g_lookup
    assign bias_line[p] = flp_grant[p] ? flp_op[p].line : lookup_drive[p];
    always_ff @(posedge clk) bias_t1_line[p] <= bias_line[p];
  end

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_probe
    assign probe_res_valid[p] = probe_stage_valid[p][2];
    assign probe_res[p]       = probe_stage[p][2];
  end

  // read path: mrd requests, AR, R and mfill
  always @(posedge clk) begin
    if (rst_n) begin
      // mfill
      if (mfill_valid && mfill_ready) begin
        int unsigned key;
        key = 32'(mfill.txn) * 4 + 32'(mfill.sector);
        if (32'(mfill.txn) >= READ_IDS) fail($sformatf("mfill txn %0d out of range", mfill.txn));
        else if (!fill_expected.exists(key)) begin
          fail($sformatf("mfill txn %0d sector %0d not expected", mfill.txn, mfill.sector));
        end else begin
          fill_exp_t want;
          want = fill_expected[key];
          if (mfill.status != want.status) begin
            fail($sformatf(
                 "mfill txn %0d sector %0d status %0d, %0d expected",
                 mfill.txn,
                 mfill.sector,
                 mfill.status,
                 want.status
                 ));
          end
          if (!mfill.excl) fail("mfill without excl");
          if (want.status == BK_STATUS_OK && (!mfill.has_data || mfill.data !== want.data)) begin
            fail($sformatf("mfill txn %0d sector %0d data differs", mfill.txn, mfill.sector));
          end
          fill_expected.delete(key);
          read_pending[32'(mfill.txn)][mfill.sector] = 1'b0;
        end
      end
      mfill_ready <= chance(70);

      if (mrd_valid && mrd_ready) mrd_valid_s = 1'b0;

      // AR, a model that also follows a read split into several bursts so the data checks go on
      if (axi_ar_valid && axi_ar_ready) begin
        int found;
        int unsigned first;
        int unsigned last;
        logic [3:0] covered;
        found = -1;
        first = 32'(axi_ar.addr[7:6]);
        last = first + 32'(axi_ar.len);
        covered = '0;
        for (int s = 0; s < 4; s++) covered[s] = (s >= first) && (s <= last);
        foreach (read_issued[i]) begin
          if (found < 0 && read_issued[i].id == 32'(axi_ar.id)) found = i;
        end
        if (found < 0) fail($sformatf("AR id %0d without a read request", axi_ar.id));
        else begin
          read_t  request;
          burst_t burst;
          request = read_issued[found];
          if (axi_ar.addr != {request.line, 2'(lowest(
                  request.mask
              )), 6'd0} || axi_ar.len != 8'(highest(
                  request.mask
              ) - lowest(
                  request.mask
              )) || axi_ar.size != BK_AXI_SIZE_64B || axi_ar.burst != BK_AXI_BURST_INCR) begin
            ar_mismatches++;
            if (ar_mismatches <= 5) begin
              fail($sformatf(
                   "AR id %0d addr %h len %0d size %0d burst %0d for line %h mask %b",
                   axi_ar.id,
                   axi_ar.addr,
                   axi_ar.len,
                   axi_ar.size,
                   axi_ar.burst,
                   request.line,
                   request.mask
                   ));
            end else errors++;
          end
          if (axi_ar.addr[BK_ADDR_W-1:8] != request.line || last > 3 || (covered & request.left) == 0 ||
              (covered & request.mask & ~request.left) != 0) begin
            fail($sformatf(
                 "AR id %0d addr %h len %0d covers no outstanding sector of line %h mask %b",
                 axi_ar.id,
                 axi_ar.addr,
                 axi_ar.len,
                 request.line,
                 request.left
                 ));
          end else begin
            burst.id   = request.id;
            burst.line = request.line;
            burst.low  = first;
            burst.high = last;
            burst.mask = covered & request.left;
            burst.next = first;
            burst.due  = cycle + 1 + 64'($urandom % 40);
            bursts[burst.id].push_back(burst);
            read_issued[found].left &= ~covered;
            if (read_issued[found].left == 0) read_issued.delete(found);
          end
        end
      end
      axi_ar_ready <= chance(60);

      // R
      if (axi_r_valid && axi_r_ready) begin
        if (r_stray) r_stray = 1'b0;
        else begin
          burst_t burst;
          int unsigned sector;
          burst  = bursts[32'(axi_r.id)][0];
          sector = burst.next;
          if (burst.mask[sector]) begin
            int unsigned key;
            key = burst.id * 4 + sector;
            if (fill_expected.exists(key)) fail("testbench issued overlapping reads");
            fill_expected[key] = '{
                data: axi_r.data,
                status: (axi_r.resp[1] ? BK_STATUS_ERR : BK_STATUS_OK)
            };
            if (axi_r.resp[1]) begin
              expect_error(BK_ERR_AXI_READ, {burst.line, 8'd0});
              fills_failed++;
            end else fills_ok++;
          end
          if (sector == burst.high) void'(bursts[32'(axi_r.id)].pop_front());
          else bursts[32'(axi_r.id)][0].next = sector + 1;
        end
        r_valid_s = 1'b0;
      end
      if (!r_valid_s) begin
        int unsigned ready_ids[$];
        ready_ids.delete();
        for (int i = 0; i < READ_IDS; i++) begin
          if (bursts[i].size() != 0 && bursts[i][0].due <= cycle) ready_ids.push_back(i);
        end
        if (traffic_on && chance(error_storm() ? 20 : 1)) begin
          int unsigned id;
          id = $urandom % READ_IDS;
          if (read_pending[id] == 0 && !read_reserved[id] && bursts[id].size() == 0) begin
            read_reserved[id] = 1'b1;
            r_stray = 1'b1;
            stray_reads++;
            r_valid_s = 1'b1;
            r_s = '{id: 7'(id), data: random_data(), resp: 2'b00, last: 1'b1};
            expect_error(BK_ERR_AXI_ID, '0);
          end
        end
        if (!r_valid_s && ready_ids.size() != 0 && chance(70)) begin
          burst_t burst;
          burst = bursts[ready_ids[$urandom%ready_ids.size()]][0];
          r_valid_s = 1'b1;
          r_s.id = 7'(burst.id);
          r_s.data = random_data();
          r_s.resp = chance(error_storm() ? 100 : 4) ? (chance(50) ? 2'b10 : 2'b11) : 2'b00;
          r_s.last = (burst.next == burst.high);
        end
      end
      if (!r_stray) begin
        for (int i = 0; i < READ_IDS; i++) begin
          if (read_reserved[i] && !(r_valid_s && r_s.id == 7'(i))) read_reserved[i] = 1'b0;
        end
      end

      // mrd
      if (!mrd_valid_s && traffic_on && chance(50)) begin
        int unsigned id;
        logic [3:0] free;
        id   = $urandom % READ_IDS;
        free = ~read_pending[id];
        if (!read_reserved[id] && free != 0) begin
          if (read_pending[id] == 0) begin
            read_line[id] = random_line();
            mrd_valid_s = 1'b1;
            mrd_s = '{txn: BK_MSHR_W'(id), line: read_line[id], mask: 4'($urandom % 15 + 1)};
          end else if (chance(50)) begin
            mrd_valid_s = 1'b1;
            mrd_s = '{txn: BK_MSHR_W'(id), line: read_line[id], mask: random_subset(free)};
          end
          if (mrd_valid_s) begin
            read_pending[id] |= mrd_s.mask;
            read_issued.push_back('{line: mrd_s.line, mask: mrd_s.mask, left: mrd_s.mask, id: id});
          end
        end
      end
      axi_r_valid <= r_valid_s;
      axi_r <= r_s;
      mrd_valid <= mrd_valid_s;
      mrd <= mrd_s;
    end
  end

  // write path: mwb beats, AW, W, B and mwb_done
  always @(posedge clk) begin
    if (rst_n) begin
      // mwb_done
      if (mwb_done_valid) begin
        int unsigned id;
        id = 32'(mwb_done.txn);
        if (id >= WRITE_IDS || done_expected[id] < 0) fail($sformatf("mwb_done txn %0d not expected", id));
        else begin
          if (mwb_done.status != bk_status_e'(done_expected[id])) begin
            fail($sformatf("mwb_done txn %0d status %0d, %0d expected", id, mwb_done.status, done_expected[id]
                 ));
          end
          done_expected[id] = -1;
          write_busy[id] = 1'b0;
          writes_done++;
        end
      end
      for (int i = 0; i < WRITE_IDS; i++) begin
        if (done_expected[i] >= 0 && cycle > done_deadline[i]) begin
          fail($sformatf("no mwb_done for txn %0d", i));
          done_expected[i] = -1;
        end
      end

      // AW
      if (axi_aw_valid && axi_aw_ready) begin
        if (aw_expected.size() == 0) fail("AW without a write-back");
        else begin
          write_t write;
          write = aw_expected.pop_front();
          if (32'(axi_aw.id) != write.id || axi_aw.addr != {write.line, 2'(write.low), 6'd0} ||
              axi_aw.len != 8'(write.high - write.low) || axi_aw.size != BK_AXI_SIZE_64B ||
              axi_aw.burst != BK_AXI_BURST_INCR) begin
            fail($sformatf(
                 "AW id %0d addr %h len %0d, id %0d line %h sectors %0d..%0d expected",
                 axi_aw.id,
                 axi_aw.addr,
                 axi_aw.len,
                 write.id,
                 write.line,
                 write.low,
                 write.high
                 ));
          end
          write_aw_seen[write.id] = 1'b1;
          if (write_w_left[write.id] == 0) begin
            b_waiting.push_back(write.id);
            b_due[write.id] = cycle + 1 + 64'($urandom % 30);
          end
        end
      end
      axi_aw_ready <= chance(60);

      // W, in AW order
      if (axi_w_valid && axi_w_ready) begin
        if (w_expected.size() == 0) fail("W beat without a write-back");
        else begin
          wbeat_t beat;
          int unsigned id;
          beat = w_expected.pop_front();
          if (axi_w.strb != beat.strb || axi_w.last != beat.last ||
              (beat.strb != 0 && axi_w.data !== beat.data)) begin
            fail($sformatf(
                 "W beat strb %h last %0d, strb %h last %0d expected",
                 axi_w.strb,
                 axi_w.last,
                 beat.strb,
                 beat.last
                 ));
          end
          if (beat.last) begin
            id = w_order.pop_front();
            if (write_aw_seen[id]) begin
              b_waiting.push_back(id);
              b_due[id] = cycle + 1 + 64'($urandom % 30);
            end
            write_w_left[id] = 0;
          end
        end
      end
      axi_w_ready <= chance(60);

      // B, any order
      if (axi_b_valid && axi_b_ready) begin
        if (b_stray) b_stray = 1'b0;
        else begin
          done_expected[32'(axi_b.id)] = axi_b.resp[1] ? int'(BK_STATUS_ERR) : int'(BK_STATUS_OK);
          done_deadline[32'(axi_b.id)] = cycle + 64'(DONE_BOUND);
          if (axi_b.resp[1]) allow_error(BK_ERR_AXI_WRITE, {write_line[32'(axi_b.id)], 8'd0});
        end
        write_reserved[32'(axi_b.id)] = 1'b0;
        b_valid_s = 1'b0;
      end
      if (!b_valid_s) begin
        int unsigned id;
        id = $urandom % WRITE_IDS;
        if (traffic_on && chance(
                error_storm() ? 60 : 1
            ) && !write_busy[id] && !write_reserved[id] && !(wb_active && wb_id == id)) begin
          write_reserved[id] = 1'b1;
          b_stray = 1'b1;
          stray_writes++;
          b_valid_s = 1'b1;
          b_s = '{id: 7'(id), resp: 2'b00};
          expect_error(BK_ERR_AXI_ID, '0);
        end else if (b_waiting.size() != 0 && chance(60)) begin
          int unsigned pick;
          pick = $urandom % b_waiting.size();
          id   = b_waiting[pick];
          if (b_due[id] <= cycle) begin
            b_waiting.delete(pick);
            b_valid_s = 1'b1;
            b_s = '{id: 7'(id), resp: chance(5) ? 2'b10 : 2'b00};
          end
        end
      end

      // a message opens in the first cycle that both AXI write registers are free
      if (init_seen && mwb_valid && wb_left == wb_mask && !axi_aw_valid && !axi_w_valid && !mwb_ready)
        fail("first beat of a write-back not taken with AW and W free");

      // mwb beats
      if (mwb_valid && mwb_ready) begin
        wb_left[mwb.sector] = 1'b0;
        mwb_valid_s = 1'b0;
        if (mwb.last) wb_active = 1'b0;
      end
      if (!wb_active && traffic_on && chance(30)) begin
        int unsigned id;
        id = $urandom % WRITE_IDS;
        if (!write_busy[id] && !write_reserved[id]) begin
          wb_active = 1'b1;
          wb_id = id;
          wb_line = random_line();
          wb_mask = 4'($urandom % 15 + 1);
          wb_left = wb_mask;
          wb_offered = 1'b0;
          for (int s = 0; s < 4; s++) wb_data[s] = random_data();
          write_busy[id] = 1'b1;
          write_line[id] = wb_line;
          write_aw_seen[id] = 1'b0;
          write_w_left[id] = 1;
        end
      end
      if (wb_active && !mwb_valid_s && chance(80)) begin
        int unsigned sector;
        sector = lowest(wb_left);
        mwb_valid_s = 1'b1;
        mwb_s = '{
            txn: BK_TRACKER_W'(wb_id),
            line: wb_line,
            mask: wb_mask,
            sector: 2'(sector),
            last: (wb_left == (4'b1 << sector)),
            data: wb_data[sector]
        };

        // the whole burst is expected once the first beat is offered, holes may go out before later beats
        if (!wb_offered) begin
          wb_offered = 1'b1;
          aw_expected.push_back('{id: wb_id, line: wb_line, low: lowest(wb_mask), high: highest(wb_mask)
                                });
          w_order.push_back(wb_id);
          for (int s = lowest(wb_mask); s <= highest(wb_mask); s++) begin
            w_expected.push_back('{strb: wb_mask[s] ? '1 : '0, data: wb_data[s],
                                 last: s == highest(wb_mask)});
          end
        end
      end
      axi_b_valid <= b_valid_s;
      axi_b <= b_s;
      mwb_valid <= mwb_valid_s;
      mwb <= mwb_s;
    end
  end

  // bias lookups against the reference copies, run first in the flip block so both see one state
  task automatic check_lookups();
    if (init_seen) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        // the page of a running flip may change once, and only after the steps before the table write
        if (lookup_check[p] && window_quiet == 0 && lookup_flipping[p] && bias_device[p] === run_final &&
            lookup_expected[p] !== run_final && !flip_new_seen[p]) begin
          if (probed != 16'hffff || (run_device && granted_full != 16'hffff) || (!run_device && owned != 16'hffff)) begin
            fail($sformatf("pipe %0d sees the new bias of page %h before the host step ended", p, run_page));
          end
          flip_new_seen[p] = 1'b1;
        end else if (lookup_check[p] && window_quiet == 0 && bias_device[p] !== lookup_expected[p]) begin
          fail($sformatf(
               "pipe %0d line %h bias_device %b, %b expected",
               p,
               lookup_line[p],
               bias_device[p],
               lookup_expected[p]
               ));
        end
        lookup_line[p] = bias_line[p];
        lookup_expected[p] = line_in_window(bias_line[p]) && table_copy[p][page_index(bias_line[p][19:4])];
        lookup_flipping[p] = flip_phase == FLIP_RUN && line_in_window(bias_line[p]) &&
            page_index(bias_line[p][19:4]) == page_index(run_page);
        if (lookup_flipping[p] && flip_new_seen[p]) lookup_expected[p] = run_final;
        lookup_check[p] = !(flp_valid[p] && flp_grant[p] && flp_op[p].mask == 0);
      end
      if (window_quiet != 0) window_quiet--;
      for (int p = 0; p < BK_PIPES; p++) lookup_drive[p] <= lookup_pick(p);
      if (sweep < 512) sweep++;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) lookup_drive[p] <= random_line();
    end
  endtask

  // errors of the unit
  always @(posedge clk) begin
    if (err_valid) begin
      if (err_expected.exists(err) && err_expected[err] != 0) err_expected[err]--;
      else if (err_optional.exists(err) && err_optional[err] != 0) err_optional[err]--;
      else if (err.code == BK_ERR_GRANT_STATUS && grant_error_optional) grant_error_optional = 1'b0;
      else fail($sformatf("unexpected error code %0d address %h", err.code, err.addr));
    end
    if (init_seen) begin
      fills_seen += 32'(evt.fills_mem);
      flips_counted += 32'(evt.flips);
      if (evt.hits != 0 || evt.misses != 0 || evt.fills_host != 0 || evt.wb_host != 0 || evt.wb_mem != 0 || evt.upgrades != 0 ||
          evt.snoops != 0 || evt.snoop_data != 0 || evt.victim_hits != 0) begin
        fail("event of another unit raised");
      end
    end
  end

  // flip sequencer, the testbench plays arbiter, tag pipes, MSHR file, eviction unit and host
  always @(posedge clk) begin
    check_lookups();
    if (init_seen) begin
      logic [BK_PAGE_LINE_W-1:0] page_line;
      int unsigned mshr_next;
      int unsigned evict_next;
      page_line  = {window_base, run_page};
      mshr_next  = (flip_active && mshr_hold != 0) ? mshr_hold - 1 : mshr_hold;
      evict_next = (flip_active && evict_hold != 0) ? evict_hold - 1 : evict_hold;

      // an op picked just before a table slot reads the old bias and meets the flip check two
      // cycles later, so the page must still be parked then
      if (flip_phase == FLIP_RUN && ((flp_valid[0] && flp_grant[0] && flp_op[0].mask == 0) ||
                                     (flp_valid[1] && flp_grant[1] && flp_op[1].mask == 0)))
        park_until = cycle + 2;
      if (cycle <= park_until && !flip_active && !flip_hung)
        fail("flip_active low within two cycles of a bias table slot");

      // status reads see busy until done is set
      if (busy_before && !flip_busy && !done_before) fail("flip_busy fell before flip_done");
      busy_before = flip_busy;
      done_before = flip_done;

      // step order seen at the pipes
      for (int p = 0; p < BK_PIPES; p++) begin
        if (flp_valid[p]) begin
          if (flip_phase == FLIP_IDLE) fail($sformatf("pipe %0d flip op while no flip runs", p));
          else if (!flip_active || flip_page != page_line)
            fail("flip op while flip_active or flip_page is wrong");
          if (!flip_busy) fail("flip op while flip_busy is low");
          if (flp_op[p].kind != BK_KIND_FLIP || flp_op[p].maint_op != BK_MAINT_FLIP) begin
            fail($sformatf("pipe %0d flip op kind %0d maint_op %0d", p, flp_op[p].kind, flp_op[p].maint_op));
          end
          if (flp_op[p].mask != 0) begin
            if (mshr_page_busy) fail("line probe while the MSHR file still holds the page");
            if (owned != 0) fail("line probe after the host step started");
            if (flp_op[p].line[BK_LINE_W-1:4] != page_line || flp_op[p].line[0] != p[0]) begin
              fail($sformatf("pipe %0d probe of line %h, page %h", p, flp_op[p].line, page_line));
            end
            if (probed[flp_op[p].line[3:0]]) fail($sformatf("line %0d probed again", flp_op[p].line[3:0]));
          end
        end
      end

      // tag pipe answers in T3
      for (int p = 0; p < BK_PIPES; p++) begin
        probe_stage_valid[p][2] <= probe_stage_valid[p][1];
        probe_stage[p][2] <= probe_stage[p][1];
        probe_stage_valid[p][1] <= probe_stage_valid[p][0];
        probe_stage[p][1] <= probe_stage[p][0];
        probe_stage_valid[p][0] <= flp_valid[p] && flp_grant[p] && flp_op[p].mask != 0;
        probe_stage[p][0] <= '{
            op: BK_MAINT_FLIP,
            set: BK_SET_W'(flp_op[p].line),
            line: flp_op[p].line,
            more: 1'b0,
            busy: chance(20)
        };
        if (probe_res_valid[p]) begin
          if (probe_res[p].busy) probe_retries++;
          else begin
            probed[probe_res[p].line[3:0]] = 1'b1;
            // an evicted dirty line holds a victim entry from the next cycle on
            if (chance(50)) evict_next = $urandom % 20 + 1;
          end
        end
      end
      grant_enable <= 2'($urandom) & 2'($urandom);

      // host side
      if (flp_own_valid) begin
        if (flip_phase != FLIP_RUN) fail("host request while no flip runs");
        if (!flip_busy) fail("host request while flip_busy is low");
        if (probed != 16'hffff) fail("host request before every line was probed");
        if (evict_page_busy) fail("host request while the eviction unit still holds the page");
      end
      if (flp_own_valid && flp_own_ready && flip_phase == FLIP_RUN) begin
        int unsigned index;
        index = 32'(flp_own.line[3:0]);
        if (flp_own.line[BK_LINE_W-1:4] != page_line || flp_own.mask != 4'b1111 ||
            flp_own.txn != BK_TXN_FLIP_BASE + 8'(index)) begin
          fail($sformatf("host request line %h mask %b txn %0d", flp_own.line, flp_own.mask, flp_own.txn));
        end
        if (run_device && flp_own.op == BK_HREQ_UPGRADE && flp_own.nodata && !owned[index]) begin
          owned[index] = 1'b1;
          if (run_error_case && index == run_error_line) begin
            grants_due.push_back('{txn: 32'(flp_own.txn), mask: 4'b1111, error: 1'b1, release_ack: 1'b0,
                                 due: cycle + 2 + 64'($urandom % 30)});
          end else if (chance(30)) begin
            logic [3:0] part;
            part = random_subset(4'b0111);
            grants_due.push_back('{txn: 32'(flp_own.txn), mask: part, error: 1'b0, release_ack: 1'b0,
                                 due: cycle + 2 + 64'($urandom % 30)});
            grants_due.push_back('{txn: 32'(flp_own.txn), mask: ~part, error: 1'b0, release_ack: 1'b0,
                                 due: cycle + 2 + 64'($urandom % 30)});
          end else begin
            grants_due.push_back('{txn: 32'(flp_own.txn), mask: 4'b1111, error: 1'b0, release_ack: 1'b0,
                                 due: cycle + 2 + 64'($urandom % 30)});
          end
        end else if (run_device && run_error_seen && flp_own.op == BK_HREQ_RELEASE) begin
          if (!granted_full[index]) fail($sformatf("line %0d released without its grant", index));
          if (released[index]) fail($sformatf("line %0d released twice", index));
          released[index] = 1'b1;
          grants_due.push_back('{txn: 32'(flp_own.txn), mask: 4'b1111, error: 1'b0, release_ack: 1'b1,
                               due: cycle + 2 + 64'($urandom % 30)});
        end else if (run_device) begin
          fail($sformatf(
               "flip to device bias sent op %0d nodata %0d for line %0d", flp_own.op, flp_own.nodata, index));
        end else begin
          if (flp_own.op != BK_HREQ_RELEASE) fail("flip to host bias without release");
          if (owned[index]) fail($sformatf("line %0d released twice", index));
          owned[index] = 1'b1;
          grants_due.push_back('{txn: 32'(flp_own.txn), mask: 4'b1111, error: 1'b0, release_ack: 1'b1,
                               due: cycle + 2 + 64'($urandom % 30)});
        end
      end
      flp_own_ready   <= chance(60);

      flp_grant_valid <= 1'b0;
      foreach (grants_due[i]) begin
        if (grants_due[i].due <= cycle) begin
          int unsigned index;
          index = grants_due[i].txn - 32'(BK_TXN_FLIP_BASE);
          flp_grant_valid <= 1'b1;
          flp_grant_ack   <= '{
              txn: 8'(grants_due[i].txn),
              mask: grants_due[i].mask,
              status: grants_due[i].error ? BK_STATUS_ERR : BK_STATUS_OK
          };
          if (grants_due[i].error) run_error_seen = 1'b1;
          else if (!grants_due[i].release_ack) begin
            granted[index] |= grants_due[i].mask;
            if (granted[index] == 4'b1111) granted_full[index] = 1'b1;
          end
          grants_due.delete(i);
          break;
        end
      end

      // completion and refusal
      if (flip_refused) begin
        refusals_seen++;
        if (refusals_seen > refusals_expected) begin
          fail($sformatf("flip of page %h refused", run_page));
          refusals_expected++;
          if (flip_phase != FLIP_IDLE && probed == 0) begin
            flips_started--;
            flip_phase = FLIP_IDLE;
            idle_since = 0;
          end
        end
      end
      if (flip_done) begin
        case (flip_phase)
          FLIP_IDLE: fail("flip_done while no flip runs");
          FLIP_SAME: flip_phase = FLIP_IDLE;
          default: begin
            if (probed != 16'hffff) fail("flip done before every line was probed");
            if (run_device && !run_error_case && granted_full != 16'hffff)
              fail("flip done before every grant");
            if (!run_device && owned != 16'hffff) fail("flip done before every release");
            if (run_error_case) begin
              if (!run_error_seen || owned != (granted_full | 16'(1 << run_error_line)) ||
                  released != granted_full) begin
                fail($sformatf(
                     "error grant: upgraded %h granted %h released %h", owned, granted_full, released));
              end
            end
            if (grants_due.size() != 0) fail("flip done with grants still due");
            table_copy[0][page_index(run_page)] = run_final;
            table_copy[1][page_index(run_page)] = run_final;
            if (run_final != run_old) flips_changed++;
            flip_phase = FLIP_IDLE;
          end
        endcase
        idle_since = 0;
      end else if (flip_phase == FLIP_IDLE && idle_since < 1000) begin
        idle_since++;
      end
      if (flip_phase == FLIP_IDLE && idle_since > 3 && flip_active && !flip_hung) begin
        fail("flip_active stays high after the flip");
      end
      // a hung flip is reported once, and later flips are not started
      if (flip_phase == FLIP_RUN && cycle - run_start > 64'(FLIP_BOUND)) begin
        fail($sformatf("flip of page %h does not finish", run_page));
        flip_phase = FLIP_IDLE;
        flip_hung  = 1'b1;
      end
      if (flip_phase == FLIP_SAME && cycle - run_start > 200) begin
        fail("flip to the bias the page already has does not complete");
        flip_phase = FLIP_IDLE;
      end
      if (flip_phase == FLIP_SAME && ((flp_valid[0] && flp_op[0].mask != 0) || (flp_valid[1] && flp_op[1].mask != 0) ||
                                      flp_own_valid)) begin
        fail("flip to the same bias probes lines or asks the host");
      end

      // window switched off for a while to check the refusal
      if (window_off != 0) begin
        window_off--;
        if (window_off == 0) begin
          window_en <= 1'b1;
          window_quiet = 3;
        end
      end

      // commands
      flip_cmd_valid <= 1'b0;
      if (traffic_on && flip_phase == FLIP_IDLE && !flip_busy && idle_since > 5 && window_off == 0 && chance(
              2
          ) && flips_started < FLIPS) begin
        start_flip(mshr_next, evict_next);
      end else if (traffic_on && flip_phase == FLIP_RUN && probed == 0 && chance(
              5
          ) && refusals_expected < 2 * FLIPS) begin
        // only while no line is probed yet, so the running flip cannot end in the same cycle
        flip_cmd_valid  <= 1'b1;
        flip_cmd_page   <= flip_pages[$urandom%PAGE_SET];
        flip_cmd_device <= chance(50);
        refusals_expected++;
        expect_error(BK_ERR_FLIP_BUSY, '0);
      end else if (!traffic_on && flip_phase == FLIP_IDLE && !flip_busy && idle_since > 5 && window_off == 0) begin
        back_to_host(mshr_next, evict_next);
      end
      mshr_hold  <= mshr_next;
      evict_hold <= evict_next;
    end
  end

  function automatic bit any_device();
    for (int i = 0; i < PAGE_SET; i++) if (table_copy[0][page_index(flip_pages[i])]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void begin_flip(input logic [BK_PAGE_W-1:0] page, input bit device);
    flip_cmd_valid  <= 1'b1;
    flip_cmd_page   <= page;
    flip_cmd_device <= device;
    flips_started++;
    run_page = page;
    run_device = device;
    run_start = cycle;
    run_old = table_copy[0][page_index(page)];
    probed = '0;
    owned = '0;
    released = '0;
    granted_full = '0;
    for (int i = 0; i < 16; i++) granted[i] = '0;
    flip_new_seen[0] = 1'b0;
    flip_new_seen[1] = 1'b0;
    run_error_seen = 1'b0;
    run_error_case = 1'b0;
    run_final = device;
    if (run_old == device) begin
      flip_phase = FLIP_SAME;
      flips_same++;
    end else begin
      flip_phase = FLIP_RUN;
    end
  endfunction

  function automatic void start_flip(inout int unsigned mshr_next, inout int unsigned evict_next);
    logic [BK_PAGE_W-1:0] page;
    bit device;
    page   = flip_pages[$urandom%PAGE_SET];
    device = chance(60);
    if (chance(8) && !any_device()) begin
      // the window may only change while every page is in host bias
      window_en <= 1'b0;
      window_quiet = 3;
      window_off   = 30;
      flip_cmd_valid  <= 1'b1;
      flip_cmd_page   <= page;
      flip_cmd_device <= device;
      refusals_expected++;
      expect_error(BK_ERR_FLIP_BUSY, '0);
      return;
    end
    begin_flip(page, device);
    if (flip_phase == FLIP_RUN) begin
      run_error_case = device && chance(25);
      run_error_line = $urandom % 16;
      if (run_error_case) begin
        flips_error++;
        grant_error_optional = 1'b1;
        run_final = 1'b0;
      end
      mshr_next  = chance(50) ? $urandom % 30 + 1 : 0;
      evict_next = chance(50) ? $urandom % 30 + 1 : 0;
    end
  endfunction

  // at the end every page goes back to host bias
  function automatic void back_to_host(inout int unsigned mshr_next, inout int unsigned evict_next);
    for (int i = 0; i < PAGE_SET; i++) begin
      if (table_copy[0][page_index(flip_pages[i])]) begin
        begin_flip(flip_pages[i], 1'b0);
        mshr_next  = $urandom % 10;
        evict_next = $urandom % 10;
        return;
      end
    end
  endfunction

  // handshake rules of the unit outputs
  property stable_until(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_stable :
  assert property (stable_until(axi_ar_valid, axi_ar_ready, 1024'(axi_ar)))
  else fail("AR changed before its handshake");
  a_aw_stable :
  assert property (stable_until(axi_aw_valid, axi_aw_ready, 1024'(axi_aw)))
  else fail("AW changed before its handshake");
  a_w_stable :
  assert property (stable_until(axi_w_valid, axi_w_ready, 1024'(axi_w)))
  else fail("W changed before its handshake");
  a_mfill_stable :
  assert property (stable_until(mfill_valid, mfill_ready, 1024'(mfill)))
  else fail("mfill changed before its handshake");
  a_own_stable :
  assert property (stable_until(flp_own_valid, flp_own_ready, 1024'(flp_own)))
  else fail("flip host request changed before its handshake");
  logic [BK_PIPES-1:0][$bits(bk_pipe_op_t)-1:0] flp_op_flat;

  for (genvar p = 0; p < BK_PIPES; p++) begin : g_flp_stable
    assign flp_op_flat[p] = flp_op[p];

    a_flp_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     flp_valid[p] && !flp_grant[p] |=> flp_valid[p] && $stable(
        flp_op_flat[p]
    ))
    else fail("flip op changed before its grant");
  end

endmodule
