module evict_check
  import bk_pkg::*;
#(
    parameter bk_cfg_t     CFG    = BK_CFG_DEFAULT,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SALT   = 0
) (
    input  logic clk,
    output int   errors,
    output int   sectors_sent,
    output logic done
);

  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned HALF = CFG.trackers / 2;
  localparam int unsigned POOL = 6;
  localparam int unsigned DR4_ROUNDS = 12;
  localparam int unsigned DRAIN_LIMIT = 4000;
  localparam int unsigned REPLAY_GAP = 6;
  localparam int unsigned PROBE_TRIES = 8;
  localparam int unsigned BURST_WRITES = 4;
  localparam int unsigned OFFER_HOLD = 16;
  localparam int unsigned OFFER_BOUND = 20;
  localparam int unsigned HANDOVER_SPAN = 16;
  localparam int unsigned HANDOVER_LIMIT = 400;

  logic                                  rst_n;

  // dut ports
  logic             [      BK_PIPES-1:0] victim_alloc_valid;
  bk_victim_alloc_t                      victim_alloc       [  BK_PIPES];
  logic             [      BK_PIPES-1:0] vb_avail;
  logic                                  vb_spare;
  logic             [   BK_VICTIM_W-1:0] vb_alloc_idx       [  BK_PIPES];
  logic             [     BK_LINE_W-1:0] vb_look_t1_line    [  BK_PIPES];
  logic             [     BK_LINE_W-1:0] vb_look_line       [  BK_PIPES];
  bk_vb_look_t                           vb_look            [  BK_PIPES];
  logic             [      BK_PIPES-1:0] victim_take_valid;
  bk_victim_take_t                       victim_take        [  BK_PIPES];
  logic             [      BK_PIPES-1:0] cap_valid;
  bk_pipe_op_t                           cap_op             [  BK_PIPES];
  logic             [      BK_PIPES-1:0] cap_grant;
  logic             [    BK_SECTORS-1:0] cap_data_valid;
  bk_sector_data_t                       cap_data           [BK_SECTORS];
  logic                                  cap_done_valid;
  logic             [   BK_VICTIM_W-1:0] cap_done_victim;
  logic                                  wbf_valid;
  bk_hreq_flit_t                         wbf;
  logic                                  wbf_ready;
  logic                                  mwb_valid;
  bk_mem_wb_t                            mwb;
  logic                                  mwb_ready;
  logic                                  wback_valid;
  bk_wb_done_t                           wback;
  logic                                  mwb_done_valid;
  bk_wb_done_t                           mwb_done;
  logic                                  vsnp_data_valid;
  bk_sector_data_t                       vsnp_data;
  logic                                  vsnp_data_ready;
  logic                                  flip_active;
  logic                                  flip_was_active;
  logic             [BK_PAGE_LINE_W-1:0] flip_page;
  logic                                  flip_page_busy;
  logic             [      BK_PIPES-1:0] vb_free;
  bk_evt_t                               evt;
  logic                                  err_valid;
  bk_err_t                               err;

  bk_evict #(
      .CFG(CFG)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .victim_alloc_valid(victim_alloc_valid),
      .victim_alloc      (victim_alloc),
      .vb_avail          (vb_avail),
      .vb_spare          (vb_spare),
      .vb_alloc_idx      (vb_alloc_idx),
      .vb_look_t1_line   (vb_look_t1_line),
      .vb_look_line      (vb_look_line),
      .vb_look           (vb_look),
      .victim_take_valid (victim_take_valid),
      .victim_take       (victim_take),
      .cap_valid         (cap_valid),
      .cap_op            (cap_op),
      .cap_grant         (cap_grant),
      .cap_data_valid    (cap_data_valid),
      .cap_data          (cap_data),
      .cap_done_valid    (cap_done_valid),
      .cap_done_victim   (cap_done_victim),
      .wbf_valid         (wbf_valid),
      .wbf               (wbf),
      .wbf_ready         (wbf_ready),
      .mwb_valid         (mwb_valid),
      .mwb               (mwb),
      .mwb_ready         (mwb_ready),
      .wback_valid       (wback_valid),
      .wback             (wback),
      .mwb_done_valid    (mwb_done_valid),
      .mwb_done          (mwb_done),
      .vsnp_data_valid   (vsnp_data_valid),
      .vsnp_data         (vsnp_data),
      .vsnp_data_ready   (vsnp_data_ready),
      .flip_active       (flip_active),
      .flip_page         (flip_page),
      .flip_page_busy    (flip_page_busy),
      .vb_free           (vb_free),
      .evt               (evt),
      .err_valid         (err_valid),
      .err               (err)
  );

  // model of the victim entries, indexed as the dut offered them
  bit                        m_alive     [     VICTIMS];
  int                        m_gen       [     VICTIMS];
  int                        m_dead_at   [     VICTIMS];
  logic [     BK_LINE_W-1:0] m_line      [     VICTIMS];
  logic [      BK_SET_W-1:0] m_set       [     VICTIMS];
  logic [      BK_WAY_W-1:0] m_way       [     VICTIMS];
  bit                        m_device    [     VICTIMS];
  logic [    BK_SECTORS-1:0] m_dirty     [     VICTIMS];
  logic [    BK_SECTORS-1:0] m_held      [     VICTIMS];
  logic [    BK_SECTORS-1:0] m_captured  [     VICTIMS];
  logic [    BK_SECTORS-1:0] m_inflight  [     VICTIMS];
  bit                        m_done_seen [     VICTIMS];
  bit                        m_started   [     VICTIMS];
  bit                        m_completed [     VICTIMS];
  int                        m_alloc_at  [     VICTIMS];
  logic [BK_SECTOR_BITS-1:0] m_data      [     VICTIMS] [BK_SECTORS];

  // model of the write-backs in flight, by transaction
  bit                        t_busy      [CFG.trackers];
  bit                        t_acked_ok  [CFG.trackers];
  logic [     BK_LINE_W-1:0] t_line      [CFG.trackers];
  int                        t_dead_at   [CFG.trackers];
  logic [    BK_SECTORS-1:0] t_mask      [CFG.trackers];
  bit                        t_device    [CFG.trackers];
  bit                        t_complete  [CFG.trackers];
  int                        ack_queue   [           $];

  // snoop data expected from the victim array, by snoop id
  logic [    BK_SECTORS-1:0] s_left      [         256];
  logic [BK_SECTOR_BITS-1:0] s_data      [         256] [BK_SECTORS];
  int                        next_snp_id;

  // capture returns scheduled by cycle and bank
  typedef struct {
    int cycle;
    int victim;
    int gen;
    int sector;
  } cap_ret_t;
  cap_ret_t                         cap_returns       [       $];

  int                               cycle;
  int                               drain_start;
  int                               probe_start;
  bit                               probe_seen        [BK_PIPES] [REPLAY_GAP];
  int                               phase;
  logic             [BK_LINE_W-1:0] pool              [BK_PIPES] [      POOL];

  // pending decisions made one cycle ahead
  bit                               next_alloc_valid  [BK_PIPES];
  bk_victim_alloc_t                 next_alloc        [BK_PIPES];
  int                               next_alloc_idx    [BK_PIPES];
  bit                               next_take_valid   [BK_PIPES];
  bk_victim_take_t                  next_take         [BK_PIPES];
  bit                               snoop_block       [BK_PIPES];

  // message in progress on each output
  bit                               host_active;
  int                               host_victim;
  int                               host_pos;
  bk_hreq_flit_t                    host_first;
  bit                               mem_active;
  int                               mem_victim;
  int                               mem_pos;
  bk_mem_wb_t                       mem_first;

  // previous cycle for stability checks
  bit                               wbf_stall;
  bk_hreq_flit_t                    wbf_prev;
  bit                               mwb_stall;
  bk_mem_wb_t                       mwb_prev;
  bit                               vsnp_stall;
  bk_sector_data_t                  vsnp_prev;

  // expected errors and wake-ups
  bk_err_e                          err_code_q        [       $];
  logic             [BK_ADDR_W-1:0] err_addr_q        [       $];
  int                               err_due_q         [       $];
  logic             [ BK_PIPES-1:0] free_due;

  int                               dr4_done;
  int                               handover_done;
  int                               handover_state;
  int                               handover_holder;
  int                               handover_entry;
  int                               handover_start;
  int                               handover_lines;
  bit                               handover_offered;
  logic             [          1:0] handover_hold;
  int                               reset_hold;
  int                               resets;
  int                               dr4_state;
  int                               dr4_pipe;
  int                               dr4_entry;
  int                               dr4_since;
  int                               wb_host_count;
  int                               wb_mem_count;
  int                               host_sectors;
  int                               mem_sectors;
  int                               vsnp_beats;
  int                               takes_array;
  int                               takes_bank;
  int                               snoops_tracked;
  int                               unexpected_acks;
  int                               axi_errors;
  bit                               burst_hold;
  int                               burst_writes_left;
  int                               burst_acks_left;
  int                               burst_acks_delay;
  int                               bursts;
  int                               shared_lines;
  int                               shared_open;

  function automatic int rand_below(int limit);
    return (limit <= 1) ? 0 : int'($urandom % limit);
  endfunction

  function automatic logic [BK_SECTOR_BITS-1:0] rand_sector();
    logic [BK_SECTOR_BITS-1:0] value;
    for (int w = 0; w < BK_SECTOR_BITS / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int lowest(logic [BK_SECTORS-1:0] mask);
    for (int s = 0; s < BK_SECTORS; s++) if (mask[s]) return s;
    return -1;
  endfunction

  task automatic fail(string what);
    errors++;
    $error("[victims=%0d] cycle %0d: %s", VICTIMS, cycle, what);
  endtask

  // sectors of a line not yet sent, and the entry that holds each
  function automatic logic [BK_SECTORS-1:0] unsent(logic [BK_LINE_W-1:0] line);
    logic [BK_SECTORS-1:0] mask = '0;
    for (int e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && !m_started[e] && m_line[e] == line) mask |= m_held[e];
    end
    return mask;
  endfunction

  function automatic int owner(logic [BK_LINE_W-1:0] line, int sector);
    for (int e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && !m_started[e] && m_line[e] == line && m_held[e][sector]) return e;
    end
    return -1;
  endfunction

  function automatic logic [BK_SECTORS-1:0] tracked_of(logic [BK_LINE_W-1:0] line);
    logic [BK_SECTORS-1:0] mask = '0;
    for (int t = 0; t < CFG.trackers; t++) begin
      if (t_busy[t] && t_line[t] == line) mask |= t_mask[t];
    end
    return mask;
  endfunction

  function automatic bit line_uncaptured(logic [BK_LINE_W-1:0] line);
    for (int e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && !m_started[e] && m_line[e] == line && (m_held[e] & ~m_captured[e]) != '0) return 1;
    end
    return 0;
  endfunction

  function automatic bit entry_finished(int e);
    return m_held[e] == '0 && m_inflight[e] == '0 && m_done_seen[e] && (!m_started[e] || m_completed[e]);
  endfunction

  // pages that must, and pages that may, show as busy for a flip
  function automatic bit page_must(logic [BK_PAGE_LINE_W-1:0] page);
    for (int e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && m_line[e][BK_LINE_W-1:4] == page &&
          ((!m_started[e] && m_held[e] != '0) || (m_started[e] && !m_completed[e])))
        return 1;
    end
    for (int t = 0; t < CFG.trackers; t++) if (t_busy[t] && t_line[t][BK_LINE_W-1:4] == page) return 1;
    return 0;
  endfunction

  // the busy flag is formed a cycle ahead, so it may outlast an entry by one more cycle
  function automatic bit page_may(logic [BK_PAGE_LINE_W-1:0] page);
    for (int e = 0; e < VICTIMS; e++) begin
      if ((m_alive[e] || cycle - m_dead_at[e] <= 4) && m_line[e][BK_LINE_W-1:4] == page) return 1;
    end
    for (int t = 0; t < CFG.trackers; t++) begin
      if ((t_busy[t] || cycle - t_dead_at[t] <= 1) && t_line[t][BK_LINE_W-1:4] == page) return 1;
    end
    return 0;
  endfunction

  // reset and line pool
  initial begin
    logic [BK_PAGE_LINE_W-1:0] page;
    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    phase = 0;
    next_snp_id = 0;
    for (int e = 0; e < VICTIMS; e++) begin
      m_alive[e] = 0;
      m_gen[e] = 0;
      m_dead_at[e] = -100;
      m_line[e] = '0;
      m_held[e] = '0;
      m_inflight[e] = '0;
      m_done_seen[e] = 1;
      m_started[e] = 0;
      m_completed[e] = 0;
    end
    for (int t = 0; t < CFG.trackers; t++) begin
      t_busy[t] = 0;
      t_dead_at[t] = -100;
    end
    for (int i = 0; i < 256; i++) s_left[i] = '0;
    // two pages, each line of a pool shares one of them
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int i = 0; i < POOL; i++) begin
        page = {$urandom, $urandom} ^ BK_PAGE_LINE_W'(SALT);
        if (i >= 2) page = pool[p][i%2][BK_LINE_W-1:4];
        pool[p][i] = {page, 3'(rand_below(8)), 1'(p)};
      end
    end
    victim_alloc_valid = '0;
    victim_take_valid = '0;
    cap_grant = '0;
    cap_data_valid = '0;
    wbf_ready = 1'b0;
    mwb_ready = 1'b0;
    vsnp_data_ready = 1'b0;
    wback_valid = 1'b0;
    mwb_done_valid = 1'b0;
    wback = '0;
    mwb_done = '0;
    flip_active = 1'b0;
    flip_was_active = 1'b0;
    flip_page = '0;
    free_due = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      victim_alloc[p] = '0;
      victim_take[p] = '0;
      vb_look_t1_line[p] = pool[p][0];
      vb_look_line[p] = pool[p][0];
      next_alloc_valid[p] = 0;
      next_take_valid[p] = 0;
      snoop_block[p] = 0;
    end
    for (int b = 0; b < BK_SECTORS; b++) cap_data[b] = '0;
    host_active = 0;
    mem_active = 0;
    wbf_stall = 0;
    mwb_stall = 0;
    vsnp_stall = 0;
    dr4_done = 0;
    handover_done = 0;
    handover_state = 0;
    handover_holder = 0;
    handover_entry = 0;
    handover_start = 0;
    handover_lines = 0;
    handover_offered = 0;
    handover_hold = '0;
    reset_hold = 0;
    resets = 0;
    dr4_state = 0;
    dr4_pipe = 0;
    dr4_entry = 0;
    dr4_since = 0;
    drain_start = 0;
    probe_start = 0;
    wb_host_count = 0;
    wb_mem_count = 0;
    host_sectors = 0;
    mem_sectors = 0;
    vsnp_beats = 0;
    takes_array = 0;
    takes_bank = 0;
    snoops_tracked = 0;
    unexpected_acks = 0;
    axi_errors = 0;
    burst_hold = 0;
    burst_writes_left = 0;
    burst_acks_left = 0;
    burst_acks_delay = 0;
    bursts = 0;
    shared_lines = 0;
    shared_open = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  end

  // one cycle of stimulus and checks, from the falling edge
  always @(negedge clk) begin
    if (reset_hold > 0) begin
      #1;
      check_reset_outputs();
      reset_hold--;
      if (reset_hold == 0) rst_n = 1'b1;
    end else if (rst_n) begin
      #1;
      if (phase == 0 && cycle == CYCLES / 2 + 1 + int'(SALT)) reset_midway();
      else step();
      cycle++;
    end
  end

  // reset in the middle of traffic: everything in flight is lost on both sides
  task automatic reset_midway();
    rst_n = 1'b0;
    reset_hold = 3;
    resets++;
    for (int p = 0; p < BK_PIPES; p++) begin
      next_alloc_valid[p] = 0;
      next_take_valid[p] = 0;
      snoop_block[p] = 0;
    end
    victim_alloc_valid = '0;
    victim_take_valid = '0;
    cap_grant = '0;
    cap_data_valid = '0;
    wback_valid = 1'b0;
    mwb_done_valid = 1'b0;
    for (int e = 0; e < VICTIMS; e++) begin
      m_alive[e] = 0;
      m_held[e] = '0;
      m_inflight[e] = '0;
      m_done_seen[e] = 1;
      m_started[e] = 0;
      m_dead_at[e] = -100;
    end
    for (int t = 0; t < CFG.trackers; t++) begin
      t_busy[t] = 0;
      t_dead_at[t] = -100;
    end
    for (int i = 0; i < 256; i++) s_left[i] = '0;
    flip_active = 1'b0;
    // the tag pipe moves its T1 line on through reset
    for (int p = 0; p < BK_PIPES; p++) vb_look_line[p] = vb_look_t1_line[p];
    ack_queue.delete();
    cap_returns.delete();
    burst_hold = 0;
    burst_writes_left = 0;
    burst_acks_left = 0;
    err_code_q.delete();
    err_addr_q.delete();
    err_due_q.delete();
    free_due = '0;
    host_active = 0;
    mem_active = 0;
    wbf_stall = 0;
    mwb_stall = 0;
    vsnp_stall = 0;
  endtask

  task automatic check_reset_outputs();
    if (vb_avail != '0 || cap_valid != '0 || cap_done_valid || wbf_valid || mwb_valid || vsnp_data_valid ||
        err_valid || vb_free != '0 || flip_page_busy)
      fail("an output is active during reset");
  endtask

  task automatic step();
    bit busy_run;
    bit allow_alloc;
    bit allow_snoop;
    int grant_rate;
    int ready_rate;

    // phases: random traffic, the DR4 rounds, a drain with everything accepted, then offer probes
    allow_alloc = (phase == 0);
    allow_snoop = (phase == 0);
    grant_rate  = (phase == 0) ? ((cycle / 700) % 3 == 0 ? 15 : 60) : 100;
    ready_rate  = (phase >= 2) ? 100 : ((cycle / 500) % 4 == 1 ? 5 : 70);

    drive_inputs(grant_rate, ready_rate);
    if (handover_hold[0]) wbf_ready = 1'b0;
    if (handover_hold[1]) mwb_ready = 1'b0;
    #1;
    check_outputs();
    observe_handshakes();
    update_model();
    if (phase == 1) dr4_step();
    else if (phase == 4) handover_step();
    else plan_next(allow_alloc, allow_snoop);

    if (phase == 3) probe_offers();
    if (phase == 0 && cycle >= CYCLES) phase = 1;
    if (phase == 1 && dr4_done >= DR4_ROUNDS) begin
      phase = 2;
      drain_start = cycle;
    end
    if (phase == 2) begin
      busy_run = !drained();
      if (!busy_run && cycle - drain_start > 20) begin
        phase = 3;
        probe_start = cycle + 1;
        for (int p = 0; p < BK_PIPES; p++) for (int k = 0; k < REPLAY_GAP; k++) probe_seen[p][k] = 0;
      end else if (cycle - drain_start > DRAIN_LIMIT) begin
        fail("drain did not finish");
        conclude();
      end
    end
  endtask

  function automatic bit drained();
    for (int e = 0; e < VICTIMS; e++) if (m_alive[e]) return 0;
    for (int t = 0; t < CFG.trackers; t++) if (t_busy[t]) return 0;
    for (int i = 0; i < 256; i++) if (s_left[i] != '0) return 0;
    return err_code_q.size() == 0;
  endfunction

  task automatic conclude();
    if (done) return;
    if (vb_avail != '1 && VICTIMS >= 4) fail("victim buffer not offered after drain");
    if (cap_valid != '0) fail("capture candidate left after drain");
    if (evt.wb_host != 0 || evt.wb_mem != 0) fail("events after drain");
    if (wb_host_count != host_sectors)
      fail($sformatf("wb_host events %0d for %0d sectors", wb_host_count, host_sectors));
    if (wb_mem_count != mem_sectors)
      fail($sformatf("wb_mem events %0d for %0d sectors", wb_mem_count, mem_sectors));
    if (host_sectors == 0 || mem_sectors == 0 || vsnp_beats == 0 || takes_bank == 0 || takes_array == 0 ||
        unexpected_acks == 0 || axi_errors == 0 || snoops_tracked == 0 || shared_lines == 0 || resets != 1 ||
        bursts == 0)
      fail("a traffic class was never exercised");
    $display(
        "[victims=%0d] host sectors %0d, memory sectors %0d, snoop beats %0d, takes %0d/%0d, tracked %0d",
        VICTIMS, host_sectors, mem_sectors, vsnp_beats, takes_array, takes_bank, snoops_tracked);
    $display(
        "[victims=%0d] unexpected acks %0d, write errors %0d, error bursts %0d, shared lines %0d (%0d looked up capturing), DR4 rounds %0d",
        VICTIMS, unexpected_acks, axi_errors, bursts, shared_lines, shared_open, dr4_done);
    if (VICTIMS == 2) $display("[victims=%0d] hand-over rounds %0d", VICTIMS, handover_done);
    sectors_sent = host_sectors + mem_sectors;
    done = 1'b1;
  endtask

  // inputs of this cycle
  task automatic drive_inputs(int grant_rate, int ready_rate);
    int slot_cycle;
    bit clash;
    logic [BK_SECTORS-1:0] booked;
    int k;

    for (int p = 0; p < BK_PIPES; p++) begin
      victim_alloc_valid[p] = next_alloc_valid[p];
      victim_alloc[p] = next_alloc[p];
      victim_take_valid[p] = next_take_valid[p];
      victim_take[p] = next_take[p];
    end

    // captures, granted only when their bank slots are free
    cap_grant = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_valid[p] && rand_below(100) < grant_rate) begin
        clash = 0;
        k = 0;
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (cap_op[p].mask[s]) begin
            slot_cycle = cycle + 4 + k;
            foreach (cap_returns[i]) begin
              if (cap_returns[i].cycle == slot_cycle && cap_returns[i].sector == s) clash = 1;
            end
            k++;
          end
        end
        if (!clash) begin
          cap_grant[p] = 1'b1;
          k = 0;
          for (int s = 0; s < BK_SECTORS; s++) begin
            if (cap_op[p].mask[s]) begin
              cap_returns.push_back('{cycle + 4 + k, int'(cap_op[p].victim), m_gen[cap_op[p].victim], s});
              k++;
            end
          end
        end
      end
    end

    // capture data due now
    cap_data_valid = '0;
    booked = '0;
    for (int i = cap_returns.size() - 1; i >= 0; i--) begin
      if (cap_returns[i].cycle == cycle) begin
        int e;
        int s;
        e = cap_returns[i].victim;
        s = cap_returns[i].sector;
        if (booked[s]) fail("testbench booked a bank twice");
        booked[s] = 1'b1;
        if (m_gen[e] != cap_returns[i].gen)
          fail($sformatf("capture of victim %0d lands in a reused entry", e));
        cap_data_valid[s] = 1'b1;
        cap_data[s].tag = BK_SNP_ID_W'(e);
        cap_data[s].sector = 2'(s);
        cap_data[s].data = m_held[e][s] ? m_data[e][s] : rand_sector();
        cap_returns.delete(i);
      end
    end

    wbf_ready = rand_below(100) < ready_rate;
    mwb_ready = rand_below(100) < ready_rate;
    vsnp_data_ready = rand_below(100) < ready_rate;

    // acknowledges in random order, a few unexpected ones
    wback_valid = 1'b0;
    mwb_done_valid = 1'b0;
    drive_burst();
    if (!mwb_done_valid && !wback_valid && ack_queue.size() != 0 && rand_below(100) < 30) begin
      int i;
      int t;
      i = rand_below(ack_queue.size());
      t = ack_queue[i];
      // write responses wait while a burst gathers
      if (t_device[t] && !burst_hold) begin
        mwb_done_valid = 1'b1;
        mwb_done.txn = BK_TRACKER_W'(t);
        mwb_done.status = (rand_below(100) < 10) ? BK_STATUS_ERR : BK_STATUS_OK;
        ack_queue.delete(i);
      end else if (!t_device[t]) begin
        wback_valid = 1'b1;
        wback.txn = BK_TXN_W'(t);
        wback.status = BK_STATUS_OK;
        ack_queue.delete(i);
      end
    end
    if (!wback_valid && phase == 0 && rand_below(1000) < 3) begin
      int t;
      t = rand_below(1 << BK_TRACKER_W);
      if (t >= CFG.trackers || !t_busy[t]) begin
        wback_valid = 1'b1;
        wback.txn = BK_TXN_W'(t);
        wback.status = BK_STATUS_OK;
      end
    end

    // a flip keeps its page from its first cycle to its last, as the flip sequencer does
    flip_was_active = flip_active;
    flip_active = flip_active ? rand_below(100) < 85 : rand_below(100) < 60;
    if (!flip_was_active) begin
      flip_page = pool[rand_below(BK_PIPES)][rand_below(POOL)][BK_LINE_W-1:4];
      if (rand_below(100) < 10) flip_page = {$urandom, $urandom};
    end

    // the T1 line of a cycle is the T2 line of the next
    for (int p = 0; p < BK_PIPES; p++) begin
      vb_look_line[p] = vb_look_t1_line[p];
      vb_look_t1_line[p] = (rand_below(100) < 90) ?
          pool[p][rand_below(POOL)] : {$urandom, 7'(rand_below(128)), 1'(p)};
    end
    if (phase == 1 && dr4_state == 1) vb_look_t1_line[dr4_pipe] = victim_alloc[dr4_pipe].line;
    if (phase == 1 && dr4_state == 2) vb_look_t1_line[dr4_pipe] = m_line[dr4_entry];
  endtask

  // failed write responses in consecutive cycles, met by two or three acknowledges for free
  // tracker entries in consecutive cycles from a random offset, so that both error kinds arrive
  // together
  task automatic drive_burst();
    int device_waiting;
    int t;
    if (phase != 0) burst_hold = 0;
    if (reset_hold == 0 && phase == 0 && !burst_hold && burst_writes_left == 0 && burst_acks_left == 0 &&
        cycle % 1500 == 700)
      burst_hold = 1;
    device_waiting = 0;
    foreach (ack_queue[i]) if (t_device[ack_queue[i]]) device_waiting++;
    if (burst_hold && device_waiting >= BURST_WRITES) begin
      burst_hold = 0;
      burst_writes_left = BURST_WRITES;
      burst_acks_left = 2 + rand_below(2);
      burst_acks_delay = rand_below(4);
      bursts++;
    end
    if (burst_writes_left > 0) begin
      foreach (ack_queue[i]) begin
        if (!mwb_done_valid && t_device[ack_queue[i]]) begin
          t = ack_queue[i];
          mwb_done_valid = 1'b1;
          mwb_done.txn = BK_TRACKER_W'(t);
          mwb_done.status = BK_STATUS_ERR;
          ack_queue.delete(i);
        end
      end
      burst_writes_left--;
    end
    if (burst_acks_left > 0 && burst_writes_left + burst_acks_delay < BURST_WRITES) begin
      t = rand_below(1 << BK_TRACKER_W);
      while (t < CFG.trackers && t_busy[t]) t = rand_below(1 << BK_TRACKER_W);
      wback_valid = 1'b1;
      wback.txn = BK_TXN_W'(t);
      wback.status = BK_STATUS_OK;
      burst_acks_left--;
    end
  endtask

  // outputs of this cycle against the model state at its start
  task automatic check_outputs();
    logic [BK_SECTORS-1:0] held_model;
    logic [BK_SECTORS-1:0] track_model;
    logic [BK_SECTORS-1:0] seen;
    int e;
    int single;
    int open_entry;
    bit must;
    bit may;

    for (int p = 0; p < BK_PIPES; p++) begin
      held_model = unsent(vb_look_line[p]);
      track_model = tracked_of(vb_look_line[p]);
      seen = vb_look[p].held | vb_look[p].tracked;
      if (seen != (held_model | track_model))
        fail($sformatf(
             "pipe %0d lookup held %b tracked %b, model unsent %b tracked %b",
             p,
             vb_look[p].held,
             vb_look[p].tracked,
             held_model,
             track_model
             ));
      if ((vb_look[p].held & ~held_model) != '0) fail("lookup reports a sent sector as held");
      if ((track_model & ~vb_look[p].tracked) != '0) fail("lookup misses a tracked sector");
      single = -1;
      open_entry = -1;
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (vb_look[p].held[s]) begin
          e = owner(vb_look_line[p], s);
          if (e >= 0 && vb_look[p].captured[s] != m_captured[e][s])
            fail($sformatf("lookup captured bit of sector %0d wrong", s));
          if (e >= 0 && !m_captured[e][s]) open_entry = e;
          if (single == -1) single = e;
          else if (single != e) single = -2;
        end
      end
      // with two entries of one line, the one still capturing is named, since a snoop reads its way
      if (single == -2 && open_entry >= 0) begin
        if (int'(vb_look[p].victim) != open_entry) fail("lookup names the captured entry of a shared line");
        if (vb_look[p].set != m_set[open_entry] || vb_look[p].way != m_way[open_entry])
          fail("lookup reports the wrong set or way for a shared line");
        shared_open++;
      end
      if (single >= 0) begin
        if (int'(vb_look[p].victim) != single) fail("lookup reports the wrong victim entry");
        if (vb_look[p].set != m_set[single] || vb_look[p].way != m_way[single])
          fail("lookup reports the wrong set or way");
      end
    end

    // flip drain
    must = page_must(flip_page);
    may  = page_may(flip_page);
    if (flip_active && must && !flip_page_busy) fail("flip page busy missing");
    if (flip_page_busy && !(flip_active && (may || !flip_was_active)))
      fail("flip page busy without an entry of the page");

    // captures on offer
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_valid[p]) begin
        e = int'(cap_op[p].victim);
        if (e >= VICTIMS) fail("capture names no entry");
        else begin
          if (cap_op[p].kind != BK_KIND_CAPTURE) fail("capture kind");
          if (cap_grant[p]) begin
            if (cap_op[p].line != m_line[e] || cap_op[p].way != m_way[e]) fail("capture line or way");
            if (cap_op[p].mask == '0) fail("empty capture");
            if ((cap_op[p].mask & ~m_dirty[e]) != '0) fail("capture of a clean sector");
            if ((cap_op[p].mask & (m_captured[e] | m_inflight[e])) != '0)
              fail("capture of a captured sector or one already in flight");
            if (cap_op[p].line[0] != 1'(p)) fail("capture on the wrong pipe");
          end
        end
      end
    end

    // wake-ups owed for freed trackers
    for (int p = 0; p < BK_PIPES; p++) begin
      if (free_due[p] && !vb_free[p]) fail($sformatf("vb_free[%0d] missing after an acknowledge", p));
    end
    free_due = '0;

    // errors
    if (err_valid) begin
      int found;
      found = -1;
      foreach (err_code_q[i]) begin
        if (found < 0 && err_code_q[i] == err.code &&
            (err.code != BK_ERR_AXI_WRITE || err_addr_q[i] == err.addr))
          found = i;
      end
      if (found < 0) fail($sformatf("unexpected error code %0d address %h", err.code, err.addr));
      else begin
        err_code_q.delete(found);
        err_addr_q.delete(found);
        err_due_q.delete(found);
      end
    end
    foreach (err_due_q[i]) if (err_due_q[i] < cycle) fail("expected error not reported");
    for (int i = err_due_q.size() - 1; i >= 0; i--) begin
      if (err_due_q[i] < cycle) begin
        err_code_q.delete(i);
        err_addr_q.delete(i);
        err_due_q.delete(i);
      end
    end

    // stability under backpressure
    if (wbf_stall && !(wbf_valid && wbf == wbf_prev)) fail("write-back flit changed while stalled");
    if (mwb_stall && !(mwb_valid && mwb == mwb_prev)) fail("memory beat changed while stalled");
    if (vsnp_stall && !(vsnp_data_valid && vsnp_data == vsnp_prev)) fail("snoop beat changed while stalled");
    wbf_stall  = wbf_valid && !wbf_ready;
    wbf_prev   = wbf;
    mwb_stall  = mwb_valid && !mwb_ready;
    mwb_prev   = mwb;
    vsnp_stall = vsnp_data_valid && !vsnp_data_ready;
    vsnp_prev  = vsnp_data;

    if (evt.wb_host != 3'(wbf_valid && wbf_ready && wbf.half)) fail("wb_host event");
    if (evt.wb_mem != 3'(mwb_valid && mwb_ready)) fail("wb_mem event");
    wb_host_count += int'(evt.wb_host);
    wb_mem_count += int'(evt.wb_mem);
  endtask

  // find the entry a new message belongs to
  function automatic int message_entry(logic [BK_LINE_W-1:0] line, logic [BK_SECTORS-1:0] mask, bit device);
    for (int e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && !m_started[e] && m_line[e] == line && m_held[e] == mask && m_device[e] == device &&
          (m_held[e] & ~m_captured[e]) == '0)
        return e;
    end
    return -1;
  endfunction

  task automatic start_message(int e, int txn, logic [BK_LINE_W-1:0] line, logic [BK_SECTORS-1:0] mask,
                               bit device);
    int pipe;
    pipe = int'(line[0]);
    if (txn < pipe * HALF || txn >= (pipe + 1) * HALF)
      fail($sformatf("tracker %0d outside pipe %0d", txn, pipe));
    else if (t_busy[txn]) fail($sformatf("tracker %0d reused before its acknowledge", txn));
    else begin
      t_busy[txn] = 1;
      t_line[txn] = line;
      t_mask[txn] = mask;
      t_device[txn] = device;
      t_complete[txn] = 0;
    end
    m_started[e]   = 1;
    m_completed[e] = 0;
  endtask

  task automatic observe_handshakes();
    int s;
    int e;

    // host flits
    if (wbf_valid && wbf_ready) begin
      if (!host_active) begin
        e = message_entry(wbf.line, wbf.mask, 0);
        if (e < 0)
          fail($sformatf("write-back of line %h mask %b matches no captured host entry", wbf.line, wbf.mask));
        else begin
          start_message(e, int'(wbf.txn), wbf.line, wbf.mask, 0);
          host_active = 1;
          host_victim = e;
          host_pos = 0;
          host_first = wbf;
        end
      end
      if (host_active) begin
        e = host_victim;
        s = -1;
        for (int i = 0; i < BK_SECTORS; i++) begin
          if (host_first.mask[i] && $countones(host_first.mask & ((4'd1 << i) - 4'd1)) == host_pos / 2) s = i;
        end
        if (wbf.op != BK_HREQ_WRITEBACK || wbf.nodata || wbf.txn != host_first.txn || wbf.line != host_first.line ||
            wbf.mask != host_first.mask)
          fail("write-back header changed inside a message");
        if (int'(wbf.sector) != s || wbf.half != 1'(host_pos % 2)) fail("write-back flit order");
        if (wbf.data != m_data[e][s][(host_pos%2)*BK_FLIT_BITS+:BK_FLIT_BITS]) fail("write-back data");
        host_pos++;
        if (wbf.last != (host_pos == 2 * $countones(host_first.mask))) fail("write-back last flag");
        if (wbf.half) host_sectors++;
        if (wbf.last) begin
          host_active = 0;
          m_completed[e] = 1;
          m_held[e] = '0;
          t_complete[int'(wbf.txn)] = 1;
          ack_queue.push_back(int'(wbf.txn));
        end
      end
    end

    // memory beats
    if (mwb_valid && mwb_ready) begin
      if (!mem_active) begin
        e = message_entry(mwb.line, mwb.mask, 1);
        if (e < 0)
          fail($sformatf(
               "memory write of line %h mask %b matches no captured device entry", mwb.line, mwb.mask));
        else begin
          start_message(e, int'(mwb.txn), mwb.line, mwb.mask, 1);
          mem_active = 1;
          mem_victim = e;
          mem_pos = 0;
          mem_first = mwb;
        end
      end
      if (mem_active) begin
        e = mem_victim;
        s = -1;
        for (int i = 0; i < BK_SECTORS; i++) begin
          if (mem_first.mask[i] && $countones(mem_first.mask & ((4'd1 << i) - 4'd1)) == mem_pos) s = i;
        end
        if (mwb.txn != mem_first.txn || mwb.line != mem_first.line || mwb.mask != mem_first.mask)
          fail("memory header changed inside a message");
        if (int'(mwb.sector) != s) fail("memory beat order");
        if (mwb.data != m_data[e][s]) fail("memory beat data");
        mem_pos++;
        mem_sectors++;
        if (mwb.last != (mem_pos == $countones(mem_first.mask))) fail("memory last flag");
        if (mwb.last) begin
          mem_active = 0;
          m_completed[e] = 1;
          m_held[e] = '0;
          t_complete[int'(mwb.txn)] = 1;
          ack_queue.push_back(int'(mwb.txn));
        end
      end
    end

    // snoop data from the victim array
    if (vsnp_data_valid && vsnp_data_ready) begin
      int id;
      id = int'(vsnp_data.tag);
      s  = lowest(s_left[id]);
      if (s < 0) fail($sformatf("snoop beat for snoop %0d that expects none", id));
      else begin
        if (int'(vsnp_data.sector) != s) fail("snoop beats not ascending");
        else if (vsnp_data.data != s_data[id][s]) fail("snoop beat data");
        s_left[id][s] = 1'b0;
        vsnp_beats++;
      end
    end

    // capture done
    if (cap_done_valid) begin
      e = int'(cap_done_victim);
      if (e >= VICTIMS || !m_alive[e]) fail("capture done for an idle entry");
      else if (m_done_seen[e]) fail($sformatf("second capture done for entry %0d", e));
      else if ((m_held[e] & ~m_captured[e]) != '0) fail("capture done before every held sector was captured");
      else m_done_seen[e] = 1;
    end
  endtask

  // state changes that the clock edge ending this cycle makes
  task automatic update_model();
    int e;

    // capture grants and data
    for (int p = 0; p < BK_PIPES; p++) begin
      if (cap_grant[p]) m_inflight[cap_op[p].victim] |= cap_op[p].mask;
    end
    for (int b = 0; b < BK_SECTORS; b++) begin
      if (cap_data_valid[b]) begin
        e = int'(cap_data[b].tag);
        m_inflight[e][b] = 1'b0;
        if (m_held[e][b]) m_captured[e][b] = 1'b1;
      end
    end

    // snoop takes
    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_take_valid[p]) begin
        int id;
        id = int'(victim_take[p].snp_id);
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (victim_take[p].take[s]) begin
            e = owner(m_line[victim_take[p].victim], s);
            if (e < 0) fail("take of a sector no entry holds");
            else begin
              m_held[e][s] = 1'b0;
              if (!victim_take[p].from_array[s]) begin
                if (!m_captured[e][s]) fail("testbench took an uncaptured sector from the array");
                s_left[id][s] = 1'b1;
                s_data[id][s] = m_data[e][s];
                takes_array++;
              end else begin
                takes_bank++;
              end
            end
          end
        end
      end
    end

    // acknowledges
    if (wback_valid) begin
      int t;
      t = int'(wback.txn);
      if (t < CFG.trackers && t_busy[t] && t_complete[t] && !t_device[t]) begin
        t_busy[t] = 0;
        t_dead_at[t] = cycle;
        free_due[t/HALF] = 1'b1;
      end else begin
        err_code_q.push_back(BK_ERR_WB_ACK);
        err_addr_q.push_back('0);
        err_due_q.push_back(cycle + 4);
        unexpected_acks++;
      end
    end
    if (mwb_done_valid) begin
      int t;
      t = int'(mwb_done.txn);
      t_busy[t] = 0;
      t_dead_at[t] = cycle;
      free_due[t/HALF] = 1'b1;
      if (mwb_done.status == BK_STATUS_ERR) begin
        // a write error leaves first, so it can hold back each acknowledge error by a cycle
        foreach (err_code_q[i]) if (err_code_q[i] == BK_ERR_WB_ACK) err_due_q[i]++;
        err_code_q.push_back(BK_ERR_AXI_WRITE);
        err_addr_q.push_back({t_line[t], 8'h00});
        err_due_q.push_back(cycle + 4);
        axi_errors++;
      end
    end

    // allocations
    for (int p = 0; p < BK_PIPES; p++) begin
      if (victim_alloc_valid[p]) begin
        e = next_alloc_idx[p];
        m_alive[e] = 1;
        m_gen[e]++;
        m_line[e] = victim_alloc[p].line;
        m_set[e] = victim_alloc[p].set;
        m_way[e] = victim_alloc[p].way;
        m_device[e] = victim_alloc[p].device;
        m_dirty[e] = victim_alloc[p].dirty;
        m_held[e] = victim_alloc[p].dirty;
        m_captured[e] = '0;
        m_done_seen[e] = 0;
        m_started[e] = 0;
        m_completed[e] = 0;
        m_alloc_at[e] = cycle;
        for (int s = 0; s < BK_SECTORS; s++) m_data[e][s] = rand_sector();
      end
    end

    // retirement, and a bound on how long an entry may live once its data has gone
    for (e = 0; e < VICTIMS; e++) begin
      if (m_alive[e] && entry_finished(e)) begin
        m_alive[e]   = 0;
        m_dead_at[e] = cycle;
      end
      if (m_alive[e] && m_held[e] == '0 && !m_started[e] && !m_done_seen[e] && m_inflight[e] == '0 &&
          cycle - m_alloc_at[e] > 200)
        fail($sformatf("entry %0d emptied by snoops never reported capture done", e));
    end
  endtask

  // an op replaying every REPLAY_GAP cycles into an idle buffer, from each phase, must meet an offer
  task automatic probe_offers();
    int since;
    since = cycle - probe_start;
    for (int p = 0; p < BK_PIPES; p++) if (vb_avail[p]) probe_seen[p][since%REPLAY_GAP] = 1;
    if (since == REPLAY_GAP * PROBE_TRIES - 1) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 0; k < REPLAY_GAP; k++) begin
          if (!probe_seen[p][k])
            fail($sformatf(
                 "pipe %0d, sampled every %0d cycles at phase %0d, met no offer in %0d tries",
                 p,
                 REPLAY_GAP,
                 k,
                 PROBE_TRIES
                 ));
        end
      end
      if (VICTIMS == 2) phase = 4;
      else conclude();
    end
  endtask

  // decide the allocations and snoops of the next cycle from this cycle's outputs
  task automatic plan_next(bit allow_alloc, bit allow_snoop);
    logic [BK_LINE_W-1:0] line;
    logic [BK_SECTORS-1:0] owned;
    logic [BK_SECTORS-1:0] dirty;
    int e;

    for (int p = 0; p < BK_PIPES; p++) begin
      next_alloc_valid[p] = 0;
      next_take_valid[p]  = 0;

      // a snoop in T2 now acts on this lookup in T3
      if (allow_snoop && !snoop_block[p] && rand_below(100) < 25) begin
        logic [BK_SECTORS-1:0] want;
        want = 4'($urandom);
        if ((vb_look[p].tracked & want) != '0) snoops_tracked++;
        if ((vb_look[p].held & want) != '0) begin
          next_take_valid[p] = 1;
          next_take[p].victim = vb_look[p].victim;
          next_take[p].take = vb_look[p].held & want;
          next_take[p].from_array = vb_look[p].held & want & ~vb_look[p].captured;
          while (s_left[next_snp_id%256] != '0) next_snp_id++;
          next_take[p].snp_id = BK_SNP_ID_W'(next_snp_id % 256);
          next_snp_id++;
        end
      end
      // the host never snoops a sector again before the last snoop of it is done
      snoop_block[p] = next_take_valid[p];

      // a miss in T2 now allocates in T3 if an entry was offered
      if (allow_alloc && vb_avail[p] && rand_below(100) < 20) begin
        line  = pool[p][rand_below(POOL)];
        owned = unsent(line) | tracked_of(line);
        for (int q = 0; q < BK_PIPES; q++) begin
          if (next_alloc_valid[q] && next_alloc[q].line == line) owned = '1;
        end
        dirty = 4'($urandom) & ~owned;
        if (!line_uncaptured(line) && dirty != '0) begin
          e = int'(vb_alloc_idx[p]);
          if (e >= VICTIMS) fail("offer names no entry");
          else if (m_alive[e]) fail($sformatf("entry %0d offered while still in use", e));
          else begin
            if (unsent(line) != '0) shared_lines++;
            next_alloc_valid[p] = 1;
            next_alloc_idx[p] = e;
            next_alloc[p].line = line;
            next_alloc[p].set = line[BK_SET_W-1:0];
            next_alloc[p].way = 4'($urandom);
            next_alloc[p].dirty = dirty;
            next_alloc[p].device = rand_below(100) < 35;
          end
        end
      end
    end
    if (next_alloc_valid[0] && next_alloc_valid[1] && next_alloc_idx[0] == next_alloc_idx[1])
      fail("both pipes offered the same entry");
  endtask

  // a take of the offered entry by pipe p, on a line of its own
  task automatic handover_take(int p, bit device);
    int e;
    e = int'(vb_alloc_idx[p]);
    if (e >= VICTIMS || m_alive[e]) begin
      fail($sformatf("hand-over round offered entry %0d to pipe %0d while in use", e, p));
      return;
    end
    handover_lines++;
    next_alloc_valid[p] = 1;
    next_alloc_idx[p] = e;
    next_alloc[p].line = pool[p][0] ^ (BK_LINE_W'(handover_lines) << 16);
    next_alloc[p].set = '0;
    next_alloc[p].way = 4'(handover_lines);
    next_alloc[p].dirty = 4'b0001;
    next_alloc[p].device = device;
  endtask

  // The pipe holding the second entry takes it just as the first entry comes back from its
  // write-back, so that the returning entry is offered fresh to the other pipe while this one
  // waits. The holder takes it in the last cycle before the hand-over, and the second entry is
  // released at a different cycle in each round, so that in some round it frees just as the
  // first one is allocated. The waiting pipe must then get the second entry.
  task automatic handover_step();
    int since;
    int delay;
    int release_at;
    for (int p = 0; p < BK_PIPES; p++) begin
      next_alloc_valid[p] = 0;
      next_take_valid[p]  = 0;
    end
    since = cycle - handover_start;
    delay = int'(handover_done % 3);
    release_at = OFFER_HOLD / 2 + int'(handover_done / 3);
    case (handover_state)
      0: begin
        if (handover_done == 3 * HANDOVER_SPAN) begin
          conclude();
        end else if (drained() && vb_avail == '1) begin
          handover_hold  = '1;
          handover_entry = int'(vb_alloc_idx[0]);
          handover_take(0, 1'b0);
          handover_start = cycle;
          handover_state = 1;
        end
      end
      1: begin
        if (wbf_valid) begin
          handover_hold[0] = 1'b0;
          handover_state   = 2;
        end else if (since > HANDOVER_LIMIT) begin
          fail("hand-over round never filled the host sender");
          handover_hold  = '0;
          handover_state = 5;
        end
      end
      2: begin
        if (!m_alive[handover_entry] && cycle - m_dead_at[handover_entry] == delay) begin
          if (vb_avail[0]) handover_take(0, 1'b1);
          else if (vb_avail[1]) handover_take(1, 1'b1);
          handover_state = 3;
        end else if (since > HANDOVER_LIMIT) begin
          fail("hand-over round never freed the entry of pipe 0");
          handover_hold  = '0;
          handover_state = 5;
        end
      end
      3: begin
        if (vb_avail != '0) begin
          handover_holder  = vb_avail[0] ? 0 : 1;
          handover_offered = 0;
          handover_start   = cycle;
          handover_state   = 4;
        end else if (since > HANDOVER_LIMIT) begin
          fail("hand-over round never offered the returning entry");
          handover_hold  = '0;
          handover_state = 5;
        end
      end
      4: begin
        if (since == OFFER_HOLD && vb_avail[handover_holder]) handover_take(handover_holder, 1'b0);
        if (since >= release_at) handover_hold[1] = 1'b0;
        if (vb_avail[1-handover_holder]) handover_offered = 1;
        // the second entry frees a few cycles after its release, and the waiting pipe must
        // have it within the offer bound of the design notes
        if (handover_offered && handover_hold == '0) begin
          handover_state = 5;
        end else if (!handover_offered && since > release_at + OFFER_BOUND) begin
          fail($sformatf(
               "pipe %0d got no victim entry in hand-over round %0d",
               1 - handover_holder,
               handover_done
               ));
          handover_hold  = '0;
          handover_state = 5;
        end
      end
      5: begin
        if (drained()) begin
          handover_done++;
          handover_state = 0;
        end
      end
      default: handover_state = 0;
    endcase
  endtask

  // entries emptied by snoops before any capture, one after another (review case DR4)
  task automatic dr4_step();
    for (int p = 0; p < BK_PIPES; p++) begin
      next_alloc_valid[p] = 0;
      next_take_valid[p]  = 0;
    end
    case (dr4_state)
      0: begin
        dr4_pipe = rand_below(BK_PIPES);
        if (vb_avail[dr4_pipe]) begin
          dr4_entry = int'(vb_alloc_idx[dr4_pipe]);
          if (m_alive[dr4_entry]) fail("DR4 round offered a busy entry");
          next_alloc_valid[dr4_pipe] = 1;
          next_alloc_idx[dr4_pipe] = dr4_entry;
          next_alloc[dr4_pipe].line = pool[dr4_pipe][dr4_done%POOL] ^ (BK_LINE_W'(dr4_done + 1) << 12);
          next_alloc[dr4_pipe].set = '0;
          next_alloc[dr4_pipe].way = 4'(dr4_done);
          next_alloc[dr4_pipe].dirty = 4'(1 << (dr4_done % 4));
          next_alloc[dr4_pipe].device = dr4_done % 2;
          dr4_state = 1;
          dr4_since = cycle;
        end
      end
      1: dr4_state = 2;
      2: begin
        // the snoop finds the sector uncaptured and reads it from the bank
        if (vb_look_line[dr4_pipe] == m_line[dr4_entry] && vb_look[dr4_pipe].held != '0) begin
          next_take_valid[dr4_pipe] = 1;
          next_take[dr4_pipe].victim = vb_look[dr4_pipe].victim;
          next_take[dr4_pipe].take = vb_look[dr4_pipe].held;
          next_take[dr4_pipe].from_array = vb_look[dr4_pipe].held & ~vb_look[dr4_pipe].captured;
          next_take[dr4_pipe].snp_id = BK_SNP_ID_W'(next_snp_id % 256);
          next_snp_id++;
          dr4_state = 3;
        end
      end
      3: begin
        if (!m_alive[dr4_entry]) begin
          dr4_done++;
          dr4_state = 0;
        end else if (cycle - dr4_since > 60) begin
          fail("DR4 round did not free its entry");
          dr4_done++;
          dr4_state = 0;
        end
      end
      default: dr4_state = 0;
    endcase
  endtask

endmodule
