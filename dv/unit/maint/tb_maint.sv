module tb_maint;
  import bk_pkg::*;

  localparam bk_cfg_t CFG = BK_CFG_SMALL;
  localparam int unsigned VICTIMS = CFG.victims;
  localparam int unsigned ENTRIES = CFG.victims + CFG.trackers;
  localparam int unsigned SETS = CFG.sets;
  localparam int unsigned SET_W = bk_clog2(CFG.sets);
  localparam int unsigned LINES = 5;
  localparam int unsigned LATENCY = 3;
  localparam int unsigned WALKS = 8;
  localparam int unsigned WALK_LIMIT = 20000;
  localparam int unsigned CONTROL_CYCLES = 4000;

  typedef struct {
    bit                   present;
    bit                   active;
    int unsigned          retire;
    logic [BK_LINE_W-1:0] line;
  } line_t;

  logic clk;
  // the bench drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int errors = 0;
  int unsigned cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  logic                                 cmd_valid;
  bk_maint_op_e                         cmd_op;
  logic                                 busy;
  logic                                 done;
  logic          [      BK_PIPES-1:0]   mnt_valid;
  bk_pipe_op_t                          mnt_op          [BK_PIPES];
  logic          [      BK_PIPES-1:0]   mnt_grant;
  logic          [      BK_PIPES-1:0]   probe_res_valid;
  bk_probe_res_t                        probe_res       [BK_PIPES];
  logic          [      BK_PIPES-1:0]   probe_hold;
  logic          [      BK_PIPES-1:0]   hold_valid;
  logic          [         SET_W-1:0]   hold_set        [BK_PIPES];
  logic                                 hold_wait;
  logic          [       ENTRIES-1:0]   evict_entries;
  logic          [       ENTRIES-1:0]   entries_model;

  bk_maint #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cmd_valid      (cmd_valid),
      .cmd_op         (cmd_op),
      .busy           (busy),
      .done           (done),
      .mnt_valid      (mnt_valid),
      .mnt_op         (mnt_op),
      .mnt_grant      (mnt_grant),
      .probe_res_valid(probe_res_valid),
      .probe_res      (probe_res),
      .probe_hold     (probe_hold),
      .hold_valid     (hold_valid),
      .hold_set       (hold_set),
      .hold_wait      (hold_wait),
      .evict_entries  (evict_entries)
  );

  function automatic void fail(input string text);
    errors++;
    if (errors < 20) $error("[cycle %0d] %s", cycle, text);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // model of the cached lines in the range, and of the probes in the pipes
  line_t                     lines             [SETS][LINES];
  bk_maint_op_e              walk_op;
  bit                        parking;
  int unsigned               next_index        [BK_PIPES];
  bit                        pipe_finished     [BK_PIPES];
  int unsigned               countdown         [BK_PIPES];
  logic        [SET_W-1:0]   probe_set         [BK_PIPES];
  int unsigned               entry_timer       [ENTRIES];
  bit                        snapshot_taken;
  // entries that must be freed before done: those in use at the end of the walk and the tracker
  // entries that their victim entries hand their lines to
  logic        [ENTRIES-1:0] unfinished;
  int unsigned               handovers;
  int unsigned               done_count;
  int unsigned               hold_answers;
  int unsigned               held_requests;
  int unsigned               blocked_answers;
  int unsigned               arrivals;
  int unsigned               held_arrivals;
  logic        [BK_PIPES-1:0] hold_valid_prev;
  logic        [SET_W-1:0]   hold_set_prev   [BK_PIPES];
  // the hold that the answers given so far call for
  bit                        hold_model      [BK_PIPES];
  logic        [SET_W-1:0]   hold_model_set  [BK_PIPES];

  function automatic logic [SET_W-1:0] pipe_set(input int pipe, input int unsigned index);
    return SET_W'(index * BK_PIPES + pipe);
  endfunction

  function automatic bit set_passed(input int set);
    int pipe;
    pipe = set % BK_PIPES;
    return pipe_finished[pipe] || set / BK_PIPES < next_index[pipe];
  endfunction

  // every line of the bench lies in the range, so a hold parks the whole set
  function automatic bit set_held(input int set);
    int pipe;
    pipe = set % BK_PIPES;
    return hold_valid[pipe] && hold_set[pipe] == SET_W'(set);
  endfunction

  task automatic populate();
    for (int set = 0; set < SETS; set++) begin
      for (int slot = 0; slot < LINES; slot++) begin
        lines[set][slot].present = chance(70);
        lines[set][slot].active = lines[set][slot].present && chance(40);
        lines[set][slot].retire = 10 + $urandom % 40;
        lines[set][slot].line = {BK_LINE_W'(32 * slot + $urandom % 16 + 1), SET_W'(set)};
      end
    end
  endtask

  // the probe of a set, answered as the tag pipe would at T3
  task automatic answer(input int pipe);
    int set;
    int evict;
    int held;
    bit blocked;
    bit remaining;
    set = int'(probe_set[pipe]);
    evict = -1;
    held = -1;
    remaining = 1'b0;
    for (int slot = LINES - 1; slot >= 0; slot--) begin
      if (lines[set][slot].present && !lines[set][slot].active) evict = slot;
      if (lines[set][slot].present && lines[set][slot].active) held = slot;
    end
    blocked = evict >= 0 && chance(15);
    if (blocked) blocked_answers++;
    if (evict >= 0 && !blocked) begin
      lines[set][evict].present = 1'b0;
      if (chance(50)) begin
        for (int entry = 0; entry < VICTIMS; entry++) begin
          if (!entries_model[entry]) begin
            entries_model[entry] = 1'b1;
            entry_timer[entry] = 5 + $urandom % 60;
            break;
          end
        end
      end
    end
    for (int slot = 0; slot < LINES; slot++) if (lines[set][slot].present) remaining = 1'b1;
    probe_res_valid[pipe] <= 1'b1;
    probe_res[pipe] <= '{op: walk_op, set: BK_SET_W'(set), line: BK_LINE_W'(set), more: remaining,
                         busy: held >= 0 || blocked};
    probe_hold[pipe] <= held >= 0;
    if (held >= 0) hold_answers++;
    if (!(held >= 0 || blocked) && !remaining) begin
      next_index[pipe]++;
      if (next_index[pipe] == SETS / BK_PIPES) pipe_finished[pipe] = 1'b1;
    end
  endtask

  // lines that are not parked keep missing, and their requests re-arm the retirement more often than
  // it can come. absent lines of a set that is not parked are brought in by new misses, as a port
  // streaming over more lines of the range than the set has ways would. only the parking of the whole
  // held set lets its entries retire.
  task automatic age_lines();
    for (int set = 0; set < SETS; set++) begin
      for (int slot = 0; slot < LINES; slot++) begin
        if (!lines[set][slot].present) begin
          if (parking && set_held(set)) begin
            held_arrivals++;
          end else if (!set_passed(set) && chance(2)) begin
            lines[set][slot].present = 1'b1;
            lines[set][slot].active = 1'b1;
            lines[set][slot].retire = 40;
            arrivals++;
          end
          continue;
        end
        if (!lines[set][slot].active) continue;
        if (parking && set_held(set)) begin
          held_requests++;
        end else if (chance(20)) begin
          lines[set][slot].retire = 40;
        end
        if (lines[set][slot].retire > 0) lines[set][slot].retire--;
        if (lines[set][slot].retire == 0) lines[set][slot].active = 1'b0;
      end
    end
  endtask

  task automatic reset_bench();
    rst_n <= 1'b0;
    cmd_valid <= 1'b0;
    mnt_grant <= '0;
    probe_res_valid <= '0;
    probe_hold <= '0;
    entries_model = '0;
    evict_entries <= '0;
    for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
      probe_res[pipe] <= '0;
      countdown[pipe] = 0;
      next_index[pipe] = 0;
      pipe_finished[pipe] = 1'b0;
    end
    for (int entry = 0; entry < ENTRIES; entry++) entry_timer[entry] = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // pipes, arbiter, entries and the checks of every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
        if (probe_res_valid[pipe] && probe_res[pipe].op == BK_MAINT_FLIP) probe_res_valid[pipe] <= 1'b0;
        if (probe_res_valid[pipe] && probe_res[pipe].op != BK_MAINT_FLIP) begin
          probe_res_valid[pipe] <= 1'b0;
          probe_hold[pipe] <= 1'b0;
        end
        if (countdown[pipe] > 0) begin
          countdown[pipe]--;
          if (countdown[pipe] == 0) answer(pipe);
        end else if (chance(5)) begin
          // a flip probe's answer on the same bus
          probe_res_valid[pipe] <= 1'b1;
          probe_res[pipe] <= '{op: BK_MAINT_FLIP, set: BK_SET_W'($urandom), line: BK_LINE_W'($urandom),
                               more: 1'b1, busy: 1'b1};
          probe_hold[pipe] <= 1'b0;
        end

        if (mnt_valid[pipe] && mnt_grant[pipe]) begin
          if (countdown[pipe] != 0) fail($sformatf("pipe %0d probes again before its answer", pipe));
          if (mnt_op[pipe].kind != BK_KIND_MAINT || mnt_op[pipe].maint_op != walk_op)
            fail($sformatf("pipe %0d probe %p", pipe, mnt_op[pipe]));
          if (mnt_op[pipe].line != BK_LINE_W'(pipe_set(pipe, next_index[pipe])))
            fail($sformatf("pipe %0d probes line %h, set %0d expected", pipe, mnt_op[pipe].line,
                           pipe_set(pipe, next_index[pipe])));
          if (pipe_finished[pipe]) fail($sformatf("pipe %0d probes after its last set", pipe));
          probe_set[pipe] = SET_W'(mnt_op[pipe].line);
          countdown[pipe] = LATENCY;
        end
        mnt_grant[pipe] <= chance(60);
      end

      age_lines();

      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (entries_model[entry]) begin
          // a victim entry takes a tracker entry when its write-back starts and is freed a few cycles later
          if (entry < VICTIMS && entry_timer[entry] == 4) begin
            for (int tracker = VICTIMS; tracker < ENTRIES; tracker++) begin
              if (!entries_model[tracker]) begin
                entries_model[tracker] = 1'b1;
                entry_timer[tracker] = 20 + $urandom % 60;
                if (unfinished[entry]) begin
                  unfinished[tracker] = 1'b1;
                  handovers++;
                end
                break;
              end
            end
          end
          entry_timer[entry]--;
          if (entry_timer[entry] == 0) entries_model[entry] = 1'b0;
        end else if (entry >= VICTIMS && chance(2)) begin
          entries_model[entry] = 1'b1;
          entry_timer[entry] = 1 + $urandom % 60;
        end
      end
      evict_entries <= entries_model;
    end
  end

  // checks after the edge
  always @(negedge clk) begin
    if (rst_n) begin
      bit dropped;
      dropped = 1'b0;
      for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
        if (hold_valid_prev[pipe] && (!hold_valid[pipe] || hold_set[pipe] != hold_set_prev[pipe])) dropped = 1'b1;
        // a hold starts with the first answer holding a line and ends only with an answer that finds
        // nothing busy and nothing more of the range in the set
        if (hold_valid[pipe] != hold_model[pipe])
          fail($sformatf("pipe %0d hold %b, the answers call for %b", pipe, hold_valid[pipe], hold_model[pipe]));
        else if (hold_valid[pipe] && hold_set[pipe] != hold_model_set[pipe])
          fail($sformatf("pipe %0d holds set %0d, the answers call for set %0d", pipe, hold_set[pipe],
                         hold_model_set[pipe]));
        if (probe_res_valid[pipe] && probe_res[pipe].op == walk_op && busy) begin
          if (!hold_model[pipe] && probe_hold[pipe]) begin
            hold_model[pipe] = 1'b1;
            hold_model_set[pipe] = probe_set[pipe];
          end else if (!probe_res[pipe].busy && !probe_res[pipe].more) begin
            hold_model[pipe] = 1'b0;
          end
        end
      end
      if (dropped && hold_wait) fail("wait level high in the cycle after a held line was released");
      if (!dropped && hold_wait != (hold_valid != '0)) fail($sformatf("wait level %b with holds %b", hold_wait, hold_valid));
      hold_valid_prev = hold_valid;
      hold_set_prev = hold_set;

      // the walker's snapshot of the entries in use is taken in the cycle after the last answer
      if (busy && !snapshot_taken && pipe_finished[0] && pipe_finished[1] && countdown[0] == 0 &&
          countdown[1] == 0 && !probe_res_valid[0] && !probe_res_valid[1]) begin
        snapshot_taken = 1'b1;
        unfinished = evict_entries;
      end else if (snapshot_taken) begin
        unfinished = unfinished & evict_entries;
      end

      if (done) begin
        done_count++;
        if (!snapshot_taken) fail("done before the walk ended");
        else if (unfinished != '0)
          fail($sformatf("done while entries %b of the walk are still held", unfinished));
        for (int set = 0; set < SETS; set++) begin
          for (int slot = 0; slot < LINES; slot++) begin
            if (lines[set][slot].present) fail($sformatf("done with line %h still cached", lines[set][slot].line));
          end
        end
      end
    end else begin
      hold_valid_prev = '0;
      hold_model = '{default: 1'b0};
    end
  end

  task automatic walk(input bk_maint_op_e op, input int unsigned limit, output bit finished);
    int unsigned waited;
    populate();
    snapshot_taken = 1'b0;
    unfinished = '0;
    done_count = 0;
    for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
      next_index[pipe] = 0;
      pipe_finished[pipe] = 1'b0;
    end
    @(negedge clk);
    walk_op = op;
    cmd_op <= op;
    cmd_valid <= 1'b1;
    @(negedge clk);
    cmd_valid <= 1'b0;
    if (!busy) fail("not busy after the command");
    waited = 0;
    while (busy && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    finished = !busy;
    if (finished) begin
      @(negedge clk);
      if (done_count != 1) fail($sformatf("%0d done pulses", done_count));
      if (hold_valid != '0) fail("a line is still held after the walk");
    end
  endtask

  initial begin
    bit finished;
    int unsigned holds_seen;

    hold_answers = 0;
    arrivals = 0;
    held_arrivals = 0;
    handovers = 0;
    held_requests = 0;
    blocked_answers = 0;
    cmd_op = BK_MAINT_FLUSH;
    walk_op = BK_MAINT_FLUSH;

    // without parking a line that keeps missing stalls the walk, which shows the bench's lines are hostile
    parking = 1'b0;
    reset_bench();
    walk(BK_MAINT_FLUSH, CONTROL_CYCLES, finished);
    if (finished) fail("walk ended although nothing parked the missing lines");
    reset_bench();

    parking = 1'b1;
    for (int round = 0; round < WALKS; round++) begin
      holds_seen = hold_answers;
      walk(chance(50) ? BK_MAINT_FLUSH : BK_MAINT_INVAL, WALK_LIMIT, finished);
      if (!finished) fail($sformatf("walk %0d did not end in %0d cycles", round, WALK_LIMIT));
      if (!finished) break;
      repeat ($urandom % 20) @(negedge clk);
    end

    $display("answers holding a line %0d, blocked %0d, cycles a held line took no request %0d", hold_answers,
             blocked_answers, held_requests);
    $display("lines brought in by new misses %0d, cycles an absent line of a held set stayed out %0d", arrivals,
             held_arrivals);
    $display("write-backs handed from a waited victim entry to a tracker entry %0d", handovers);
    if (hold_answers == 0 || held_requests == 0 || blocked_answers == 0) fail("no line was held or blocked");
    if (arrivals == 0 || held_arrivals == 0) fail("no line arrived during a walk, or none was kept out by a hold");
    if (handovers == 0) fail("no waited victim entry handed its line over");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
