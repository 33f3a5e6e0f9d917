module bk_mshr_wait
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // park or replay outcome at T3 for this buffer
    input logic     park_valid,
    input bk_park_t park,

    // wake-up events
    input  logic                          install_valid,
    input  logic [         BK_LINE_W-1:0] install_line,
    input  logic [        BK_SECTORS-1:0] install_mask,
    input  logic                          install_error,
    input  logic                          done_valid,
    input  logic [         BK_LINE_W-1:0] done_line,
    input  logic [        BK_SECTORS-1:0] done_mask,
    input  logic                          entry_freed,
    input  logic                          release_valid,
    input  logic [bk_clog2(CFG.sets)-1:0] release_set,
    input  logic                          ways_free,
    input  logic                          ways_wake,
    output logic                          ways_waiting,
    output logic                          ways_pass,
    output logic [bk_clog2(CFG.sets)-1:0] ways_pass_set,
    input  logic                          victim_free,
    input  logic                          flip_active,
    input  logic                          hold_wait,
    input  logic                          mshr_wake,
    output logic                          mshr_waiting,
    output logic [bk_clog2(CFG.wait_depth):0] mshr_count,

    // replay candidate
    output logic                                       cand_valid,
    output bk_pipe_op_t                                cand_op,
    input  logic                                       grant,
    input  logic        [bk_clog2(CFG.wait_depth)-1:0] grant_index,
    output logic        [                 BK_WAIT_W:0] free_count,

    // order lookup at T2
    input  logic [               BK_LINE_W-1:0] look_line,
    input  logic [              BK_SECTORS-1:0] look_mask,
    input  logic                                look_replay,
    input  logic [bk_clog2(CFG.wait_depth)-1:0] look_wait_idx,
    output logic                                look_conflict,
    output logic [              BK_SECTORS-1:0] look_failed,
    output logic                                look_ways,
    output logic                                look_exempt,
    output logic                                look_way_turn,

    // The same lookup matched a cycle ahead: the line of the op in T1, and its other fields registered for
    // T2. The entries that order the op and the way waiters of its set leave out the removal of this cycle,
    // which the replay unit takes from the park.
    input  logic [               BK_LINE_W-1:0] early_line,
    input  logic [              BK_SECTORS-1:0] early_mask,
    input  logic                                early_replay,
    input  logic [bk_clog2(CFG.wait_depth)-1:0] early_wait_idx,
    output logic [          CFG.wait_depth-1:0] early_order,
    output logic [              BK_SECTORS-1:0] early_failed,
    output logic [          CFG.wait_depth-1:0] early_ways,
    output logic                                early_exempt,
    output logic                                early_way_turn
);

  localparam int unsigned DEPTH = CFG.wait_depth;
  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned INDEX_W = bk_clog2(CFG.wait_depth);

  typedef logic [INDEX_W-1:0] index_t;

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0] ready_q;
  logic [DEPTH-1:0] flight_q;
  bk_wait_e reason_q[DEPTH];
  bk_pipe_op_t op_q[DEPTH];
  logic [DEPTH-1:0] seen_sector_q;
  logic [DEPTH-1:0] seen_victim_q;
  logic [DEPTH-1:0] seen_ways_q;
  logic [DEPTH-1:0] seen_freed_q;
  logic [BK_SECTORS-1:0] failed_q[DEPTH];
  // older_q[i][j] is set when entry i is older than entry j, and ahead_q[j][i] when the older entry i
  // holds the same line and an overlapping sector
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [DEPTH-1:0][DEPTH-1:0] ahead_q;

  // events per entry, on the sectors not yet served
  logic [BK_SECTORS-1:0] open_mask[DEPTH];
  logic [BK_SECTORS-1:0] park_open;
  logic [DEPTH-1:0] sector_hit;
  logic [DEPTH-1:0] ways_hit;
  logic [DEPTH-1:0] same_line;
  logic [BK_SECTORS-1:0] error_hit[DEPTH];

  function automatic logic sector_event(input logic [BK_LINE_W-1:0] line, input logic [BK_SECTORS-1:0] mask,
                                        input logic event_valid, input logic [BK_LINE_W-1:0] event_line,
                                        input logic [BK_SECTORS-1:0] event_mask);
    return event_valid && (line == event_line) && ((mask & event_mask) != '0);
  endfunction

  always_comb begin
    park_open = park.op.mask & ~park.op.served;
    for (int i = 0; i < DEPTH; i++) begin
      open_mask[i] = op_q[i].mask & ~op_q[i].served;
      sector_hit[i] = sector_event(op_q[i].line, open_mask[i], install_valid, install_line, install_mask) ||
          sector_event(op_q[i].line, open_mask[i], done_valid, done_line, done_mask);
      ways_hit[i] = release_valid && (op_q[i].line[SET_BITS-1:0] == release_set);
      same_line[i] = (op_q[i].line == park.op.line) && ((open_mask[i] & park_open) != '0);
      error_hit[i] = '0;
      if (install_valid && install_error && valid_q[i] && (reason_q[i] == BK_WAIT_SECTOR) &&
          (op_q[i].line == install_line)) begin
        error_hit[i] = open_mask[i] & install_mask;
      end
    end
  end

  // events of the cycle before, because the pipe may not have seen them when the op parks
  logic last_install_valid;
  logic [BK_LINE_W-1:0] last_install_line;
  logic [BK_SECTORS-1:0] last_install_mask;
  logic last_install_error;
  logic last_done_valid;
  logic [BK_LINE_W-1:0] last_done_line;
  logic [BK_SECTORS-1:0] last_done_mask;
  logic last_release_valid;
  logic [SET_BITS-1:0] last_release_set;
  logic last_ways_free;
  logic last_victim_free;
  logic last_entry_freed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_install_valid <= 1'b0;
      last_install_error <= 1'b0;
      last_done_valid    <= 1'b0;
      last_release_valid <= 1'b0;
      last_ways_free     <= 1'b0;
      last_victim_free   <= 1'b0;
      last_entry_freed   <= 1'b0;
    end else begin
      last_install_valid <= install_valid;
      last_install_error <= install_error;
      last_done_valid    <= done_valid;
      last_release_valid <= release_valid;
      last_ways_free     <= ways_free;
      last_victim_free   <= victim_free;
      last_entry_freed   <= entry_freed;
    end
  end

  always_ff @(posedge clk) begin
    last_install_line <= install_line;
    last_install_mask <= install_mask;
    last_done_line    <= done_line;
    last_done_mask    <= done_mask;
    last_release_set  <= release_set;
  end

  // events that make the parking op ready at once
  logic park_sector;
  logic park_victim;
  logic park_ways;
  logic park_freed;
  logic [BK_SECTORS-1:0] park_failed;

  always_comb begin
    park_sector = sector_event(park.op.line, park_open, install_valid, install_line, install_mask) ||
        sector_event(park.op.line, park_open, done_valid, done_line, done_mask) ||
        sector_event(park.op.line, park_open, last_install_valid, last_install_line, last_install_mask) ||
        sector_event(park.op.line, park_open, last_done_valid, last_done_line, last_done_mask);
    park_victim = victim_free || last_victim_free;
    park_ways = (release_valid && ways_free && (park.op.line[SET_BITS-1:0] == release_set)) ||
        (last_release_valid && last_ways_free && (park.op.line[SET_BITS-1:0] == last_release_set));
    park_freed = entry_freed || last_entry_freed;
    park_failed = '0;
    if (park.reason == BK_WAIT_SECTOR) begin
      if (install_valid && install_error && (install_line == park.op.line)) park_failed = install_mask;
      if (last_install_valid && last_install_error && (last_install_line == park.op.line)) begin
        park_failed = park_failed | last_install_mask;
      end
      park_failed = park_failed & park_open;
    end
  end

  // park decode
  logic insert;
  logic update;
  logic remove;
  index_t insert_index;
  index_t park_index;
  index_t grant_entry;
  index_t look_index;
  index_t cand_index;
  logic insert_room;
  logic [DEPTH-1:0] remove_mask;

  assign park_index = index_t'(park.op.wait_idx);
  assign grant_entry = grant_index;
  assign look_index = look_wait_idx;
  assign insert = park_valid && park.park && !park.op.replay;
  assign update = park_valid && park.park && park.op.replay;
  assign remove = park_valid && park.done && park.op.replay;

  always_comb begin
    insert_index = '0;
    insert_room  = 1'b0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        insert_index = index_t'(i);
        insert_room  = 1'b1;
      end
    end
    remove_mask = '0;
    if (remove) remove_mask[park_index] = 1'b1;
  end

  // ready at park time from the events seen while in flight, in this cycle or in the cycle before
  function automatic logic ready_at_park(input bk_wait_e reason, input logic sector_seen,
                                         input logic victim_seen, input logic ways_seen,
                                         input logic freed_seen);
    unique case (reason)
      BK_WAIT_ORDER:  return 1'b1;
      BK_WAIT_SECTOR: return sector_seen;
      BK_WAIT_VICTIM: return victim_seen;
      BK_WAIT_FLIP:   return !flip_active;
      BK_WAIT_HOLD:   return !hold_wait;
      BK_WAIT_WAYS:   return ways_seen;
      BK_WAIT_MSHR:   return freed_seen;
      default:        return 1'b0;
    endcase
  endfunction

  // oldest parked mshr waiter
  logic [DEPTH-1:0] mshr_parked;
  logic [DEPTH-1:0] mshr_oldest;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      mshr_parked[i] = valid_q[i] && !ready_q[i] && !flight_q[i] && (reason_q[i] == BK_WAIT_MSHR);
    end
    for (int i = 0; i < DEPTH; i++) begin
      mshr_oldest[i] = mshr_parked[i];
      for (int j = 0; j < DEPTH; j++) begin
        if (mshr_parked[j] && older_q[j][i]) mshr_oldest[i] = 1'b0;
      end
    end
    mshr_waiting = |mshr_parked;
    mshr_count   = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i] && (reason_q[i] == BK_WAIT_MSHR)) mshr_count = mshr_count + (INDEX_W + 1)'(1);
    end
  end

  // oldest waiter parked for a way of the event's set
  logic [DEPTH-1:0] ways_parked;
  logic [DEPTH-1:0] ways_oldest;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ways_parked[i] = valid_q[i] && !ready_q[i] && !flight_q[i] && (reason_q[i] == BK_WAIT_WAYS) && ways_hit[i];
    end
    for (int i = 0; i < DEPTH; i++) begin
      ways_oldest[i] = ways_parked[i];
      for (int j = 0; j < DEPTH; j++) begin
        if (ways_parked[j] && older_q[j][i]) ways_oldest[i] = 1'b0;
      end
    end
    ways_waiting = |ways_parked;
  end

  // entry state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q       <= '0;
      for (int i = 0; i < DEPTH; i++) failed_q[i] <= '0;
      older_q       <= '0;
      ahead_q       <= '0;
      for (int i = 0; i < DEPTH; i++) reason_q[i] <= BK_WAIT_SECTOR;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        // a failed fill fails the sectors of every entry parked on them until the entry parks again, so
        // that an entry woken or already replaying still sees the error at T2
        failed_q[i] <= failed_q[i] | error_hit[i];
      end

      // a replay that served some sectors no longer orders the requests that share none of the rest
      if (update) begin
        reason_q[park_index] <= park.reason;
        failed_q[park_index] <= park_failed;
        for (int k = 0; k < DEPTH; k++) begin
          ahead_q[k][park_index] <= ahead_q[k][park_index] && same_line[k];
          ahead_q[park_index][k] <= ahead_q[park_index][k] && same_line[k];
        end
      end

      if (remove) begin
        valid_q[park_index]  <= 1'b0;
      end

      if (insert && insert_room) begin
        valid_q[insert_index] <= 1'b1;
        reason_q[insert_index] <= park.reason;
        failed_q[insert_index] <= park_failed;
        for (int k = 0; k < DEPTH; k++) begin
          older_q[k][insert_index] <= valid_q[k] && !remove_mask[k];
          older_q[insert_index][k] <= 1'b0;
          ahead_q[insert_index][k] <= valid_q[k] && !remove_mask[k] && same_line[k];
          ahead_q[k][insert_index] <= 1'b0;
        end
      end
    end
  end

  // The replay grant comes late from the arbiter, so it sets the flight bit and clears the ready bit of its
  // entry in the last gate, unless a park, removal or insert of the same cycle writes the entry.
  logic [DEPTH-1:0] ready_next;
  logic [DEPTH-1:0] ready_written;
  logic [DEPTH-1:0] grant_hot;

  always_comb begin
    ready_next = ready_q;
    ready_written = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (!flight_q[i] && valid_q[i] && !ready_q[i]) begin
        unique case (reason_q[i])
          BK_WAIT_SECTOR: ready_next[i] = sector_hit[i];
          BK_WAIT_VICTIM: ready_next[i] = victim_free;
          BK_WAIT_FLIP:   ready_next[i] = !flip_active;
          BK_WAIT_HOLD:   ready_next[i] = !hold_wait;
          BK_WAIT_WAYS:   ready_next[i] = ways_wake && ways_oldest[i];
          BK_WAIT_MSHR:   ready_next[i] = mshr_wake && mshr_oldest[i];
          default:        ready_next[i] = 1'b1;
        endcase
      end
    end
    if (update) begin
      ready_next[park_index] = ready_at_park(
          park.reason,
          seen_sector_q[park_index] || park_sector,
          seen_victim_q[park_index] || park_victim,
          seen_ways_q[park_index] || park_ways,
          seen_freed_q[park_index] || park_freed
      );
      ready_written[park_index] = 1'b1;
    end
    if (remove) begin
      ready_next[park_index] = 1'b0;
      ready_written[park_index] = 1'b1;
    end
    if (insert && insert_room) begin
      ready_next[insert_index] = ready_at_park(park.reason, park_sector, park_victim, park_ways, park_freed);
      ready_written[insert_index] = 1'b1;
    end
    grant_hot = '0;
    grant_hot[grant_entry] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q  <= '0;
      flight_q <= '0;
    end else begin
      ready_q  <= ready_next & ~({DEPTH{grant}} & grant_hot & ~ready_written);
      flight_q <= (flight_q & ~ready_written) | ({DEPTH{grant}} & grant_hot & ~ready_written);
    end
  end

  // entries in flight remember the events they pass, from the grant on
  logic [DEPTH-1:0] seen_sector_next;
  logic [DEPTH-1:0] seen_victim_next;
  logic [DEPTH-1:0] seen_ways_next;
  logic [DEPTH-1:0] seen_freed_next;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      seen_sector_next[i] = seen_sector_q[i] || (flight_q[i] && sector_hit[i]);
      seen_victim_next[i] = seen_victim_q[i] || (flight_q[i] && victim_free);
      seen_ways_next[i]   = seen_ways_q[i] || (flight_q[i] && ways_hit[i] && ways_free);
      seen_freed_next[i]  = seen_freed_q[i] || (flight_q[i] && entry_freed);
    end
    if (insert && insert_room) begin
      seen_sector_next[insert_index] = 1'b0;
      seen_victim_next[insert_index] = 1'b0;
      seen_ways_next[insert_index]   = 1'b0;
      seen_freed_next[insert_index]  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_sector_q <= '0;
      seen_victim_q <= '0;
      seen_ways_q   <= '0;
      seen_freed_q  <= '0;
    end else begin
      seen_sector_q <= seen_sector_next & ~({DEPTH{grant}} & grant_hot);
      seen_victim_q <= seen_victim_next & ~({DEPTH{grant}} & grant_hot);
      seen_ways_q   <= seen_ways_next & ~({DEPTH{grant}} & grant_hot);
      seen_freed_q  <= seen_freed_next & ~({DEPTH{grant}} & grant_hot);
    end
  end

  always_ff @(posedge clk) begin
    if (insert && insert_room) op_q[insert_index] <= park.op;
    if (update) op_q[park_index].served <= park.op.served;
  end

  // replay candidate: the oldest ready entry with no older entry of its line and sectors left
  logic [DEPTH-1:0] eligible;
  logic [DEPTH-1:0] oldest;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      eligible[i] = valid_q[i] && ready_q[i] && !flight_q[i] && ((ahead_q[i] & valid_q) == '0);
    end
    cand_valid = 1'b0;
    cand_index = '0;
    for (int i = 0; i < DEPTH; i++) begin
      oldest[i] = eligible[i];
      for (int j = 0; j < DEPTH; j++) begin
        if (eligible[j] && older_q[j][i]) oldest[i] = 1'b0;
      end
      if (oldest[i]) begin
        cand_valid = 1'b1;
        cand_index = cand_index | index_t'(i);
      end
    end
    cand_op = op_q[cand_index];
    cand_op.replay = 1'b1;
    cand_op.wait_idx = BK_WAIT_W'(cand_index);
  end

  // free entries, registered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count <= (BK_WAIT_W + 1)'(DEPTH);
    end else begin
      free_count <= free_count - (BK_WAIT_W + 1)'(insert && insert_room) + (BK_WAIT_W + 1)'(remove);
    end
  end

  // A woken way waiter that ends without taking a way, or parks for another reason, passes the way on to
  // the next waiter of its set, because no other event may come for that set.
  assign ways_pass = (update || remove) && (reason_q[park_index] == BK_WAIT_WAYS) &&
      (remove ? !park.way_taken : (park.reason != BK_WAIT_WAYS));
  assign ways_pass_set = op_q[park_index].line[SET_BITS-1:0];

  // way waiters of the looked-up set, and whether the looked-up replay waited for a way or an entry itself.
  // Only a way waiter has had its turn at a way, so a woken entry waiter still queues behind way waiters.
  always_comb begin
    look_ways = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i] && !remove_mask[i] && (reason_q[i] == BK_WAIT_WAYS) &&
          (op_q[i].line[SET_BITS-1:0] == look_line[SET_BITS-1:0])) begin
        look_ways = 1'b1;
      end
    end
    look_exempt = look_replay && ((reason_q[look_index] == BK_WAIT_WAYS) || (reason_q[look_index] == BK_WAIT_MSHR));
    look_way_turn = look_replay && (reason_q[look_index] == BK_WAIT_WAYS);
  end

  // failed sectors of a replay at T2, with this cycle's error install
  always_comb begin
    look_failed = '0;
    if (look_replay) look_failed = (failed_q[look_index] | error_hit[look_index]) & look_mask;
  end

  // order lookup: same line, overlapping sector, older than the looked-up op, not ending this cycle
  always_comb begin
    look_conflict = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (valid_q[i] && !remove_mask[i] && (op_q[i].line == look_line) &&
          ((open_mask[i] & look_mask) != '0) &&
          (!look_replay || older_q[i][look_index])) begin
        look_conflict = 1'b1;
      end
    end
  end

  // Lines of the entries as they stand after this cycle's insert, against the op in T1. Served sectors,
  // reasons, order and removals are taken in T2 from the state as it stands then.
  logic park_line_match;
  logic park_set_match;
  logic [DEPTH-1:0] line_match_q;
  logic [DEPTH-1:0] set_match_q;

  assign park_line_match = park.op.line == early_line;
  assign park_set_match  = park.op.line[SET_BITS-1:0] == early_line[SET_BITS-1:0];

  always_ff @(posedge clk) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (insert && insert_room && insert_index == index_t'(i)) begin
        line_match_q[i] <= park_line_match;
        set_match_q[i]  <= park_set_match;
      end else begin
        line_match_q[i] <= op_q[i].line == early_line;
        set_match_q[i]  <= op_q[i].line[SET_BITS-1:0] == early_line[SET_BITS-1:0];
      end
    end
  end

  // lookup in T2 from the registered match
  index_t early_index;

  assign early_index = early_wait_idx;

  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      early_order[i] = valid_q[i] && line_match_q[i] && ((open_mask[i] & early_mask) != '0) &&
          (!early_replay || older_q[i][early_index]);
      early_ways[i] = valid_q[i] && (reason_q[i] == BK_WAIT_WAYS) && set_match_q[i];
    end
    early_exempt = early_replay && ((reason_q[early_index] == BK_WAIT_WAYS) || (reason_q[early_index] == BK_WAIT_MSHR));
    early_way_turn = early_replay && (reason_q[early_index] == BK_WAIT_WAYS);
    early_failed = '0;
    if (early_replay) early_failed = (failed_q[early_index] | error_hit[early_index]) & early_mask;
  end

`ifndef SYNTHESIS
  a_insert_room :
  assert property (@(posedge clk) disable iff (!rst_n) insert |-> insert_room);
  a_update_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      update || remove |-> valid_q[park_index] && flight_q[park_index]);
  a_grant_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> valid_q[grant_entry] && !flight_q[grant_entry]);
  a_oldest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(oldest));
  a_served_grows :
  assert property (@(posedge clk) disable iff (!rst_n)
      update |-> (op_q[park_index].served & ~park.op.served) == '0 && park_open != '0);
  a_ways_wake_one :
  assert property (@(posedge clk) disable iff (!rst_n) ways_wake |-> $onehot(ways_oldest));
  a_ways_pass_owner :
  assert property (@(posedge clk) disable iff (!rst_n) ways_pass |-> valid_q[park_index] && flight_q[park_index]);
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == (BK_WAIT_W + 1)'(DEPTH - $countones(
      valid_q
  )));
`endif

`ifndef SYNTHESIS
  // Acceptance order kept as numbers of its own. A request must not replay, and a lookup must not miss,
  // while an older request of the line still needs one of its sectors.
  int unsigned arrivals;
  int unsigned arrival[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals <= 0;
    end else if (insert && insert_room) begin
      arrivals <= arrivals + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (insert && insert_room) arrival[insert_index] <= arrivals;
  end

  function automatic logic behind_older(input index_t i);
    logic result;
    result = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (valid_q[j] && (arrival[j] < arrival[i]) && (op_q[j].line == op_q[i].line) &&
          ((open_mask[j] & open_mask[i]) != '0)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  logic look_known;
  logic look_expected;

  always_comb begin
    look_known = !look_replay || (valid_q[look_index] && flight_q[look_index]);
    look_expected = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (valid_q[j] && !remove_mask[j] && (op_q[j].line == look_line) && ((open_mask[j] & look_mask) != '0) &&
          (!look_replay || (arrival[j] < arrival[look_index]))) begin
        look_expected = 1'b1;
      end
    end
  end

  a_cand_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> !behind_older(cand_index));
  a_grant_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> !behind_older(grant_entry));
  a_lookup_complete :
  assert property (@(posedge clk) disable iff (!rst_n) look_known |-> look_conflict == look_expected);
  a_cand_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |-> valid_q[cand_index] && !flight_q[cand_index]);
`endif

endmodule
