module wait_order_formal
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tag pipe at T3 and T2
    input logic                         park_valid,
    input bk_park_t                     park,
    input logic [        BK_LINE_W-1:0] look_line,
    input logic [       BK_SECTORS-1:0] look_mask,
    input logic                         look_replay,
    input logic [                  1:0] look_wait_idx,

    // wake-up events
    input logic                         install_valid,
    input logic [        BK_LINE_W-1:0] install_line,
    input logic [       BK_SECTORS-1:0] install_mask,
    input logic                         install_error,
    input logic                         done_valid,
    input logic [        BK_LINE_W-1:0] done_line,
    input logic [       BK_SECTORS-1:0] done_mask,
    input logic                         entry_freed,
    input logic                         release_valid,
    input logic [                  2:0] release_set,
    input logic                         victim_free,
    input logic                         flip_active,
    input logic                         hold_wait,
    input logic                         mshr_wake,

    // replay slot: held by a deferred primary, granted by the arbiter
    input logic slot_busy,
    input logic slot_grant
);

  localparam bk_cfg_t CFG = '{
      sets: 8,
      ways: 4,
      mshrs: 8,
      victims: 2,
      trackers: 8,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };
  localparam int unsigned DEPTH = CFG.wait_depth;

  typedef logic [1:0] index_t;

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  logic mshr_waiting;
  logic [2:0] mshr_count;
  logic cand_valid;
  bk_pipe_op_t cand_op;
  logic grant;
  index_t grant_index;
  logic [BK_WAIT_W:0] free_count;
  logic look_conflict;
  logic [BK_SECTORS-1:0] look_failed;

  bk_mshr_wait #(
      .CFG(CFG)
  ) u_wait (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (park_valid),
      .park         (park),
      .install_valid(install_valid),
      .install_line (install_line),
      .install_mask (install_mask),
      .install_error(install_error),
      .done_valid   (done_valid),
      .done_line    (done_line),
      .done_mask    (done_mask),
      .entry_freed  (entry_freed),
      .release_valid(release_valid),
      .release_set  (release_set),
      .victim_free  (victim_free),
      .flip_active  (flip_active),
      .hold_wait    (hold_wait),
      .mshr_wake    (mshr_wake),
      .mshr_waiting (mshr_waiting),
      .mshr_count   (mshr_count),
      .cand_valid   (cand_valid),
      .cand_op      (cand_op),
      .grant        (grant),
      .grant_index  (grant_index),
      .free_count   (free_count),
      .look_line    (look_line),
      .look_mask    (look_mask),
      .look_replay  (look_replay),
      .look_wait_idx(look_wait_idx),
      .look_conflict(look_conflict),
      .look_failed  (look_failed)
  );

  // replay slot as the replay unit keeps it: the candidate is taken while the slot is empty and held until
  // granted
  logic slot_valid_q;
  index_t slot_index_q;

  assign grant = slot_valid_q && slot_grant;
  assign grant_index = slot_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= 1'b0;
      slot_index_q <= '0;
    end else if (slot_valid_q) begin
      if (slot_grant) slot_valid_q <= 1'b0;
    end else if (!slot_busy) begin
      slot_valid_q <= cand_valid;
      slot_index_q <= index_t'(cand_op.wait_idx);
    end
  end

  // reference of the buffer: which requests are held, their line, sectors and acceptance order
  logic [DEPTH-1:0] held_q;
  logic [DEPTH-1:0] flight_q;
  logic [DEPTH-1:0][BK_LINE_W-1:0] line_q;
  logic [DEPTH-1:0][BK_SECTORS-1:0] mask_q;
  logic [DEPTH-1:0][BK_SECTORS-1:0] open_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;

  logic insert;
  logic outcome;
  logic update;
  logic remove;
  index_t park_index;
  logic [BK_SECTORS-1:0] park_open;

  assign park_index = index_t'(park.op.wait_idx);
  assign park_open = park.op.mask & ~park.op.served;
  assign insert = park_valid && park.park && !park.op.replay;
  assign outcome = park_valid && park.op.replay && (park.park || park.done);
  assign update = outcome && park.park;
  assign remove = outcome && park.done;

  // the tag pipe parks new requests only with room, and ends only replays it was granted, carrying
  // their line and sectors
  always_comb begin
    assume (!(park_valid && park.park && park.done));
    assume (!insert || (free_count != '0));
    assume (!outcome || (held_q[park_index] && flight_q[park_index]));
    assume (!outcome || (park.op.line == line_q[park_index] && park.op.mask == mask_q[park_index]));
    assume (!outcome || ((park_open & ~open_q[park_index]) == '0));
    assume (!update || (park_open != '0));
    assume (!look_replay || (held_q[look_wait_idx] && flight_q[look_wait_idx]));
    assume (!look_replay || ((look_mask & ~open_q[look_wait_idx]) == '0));
  end

  index_t insert_index;
  always_comb begin
    insert_index = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (!held_q[i]) insert_index = index_t'(i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q   <= '0;
      flight_q <= '0;
      older_q  <= '0;
    end else begin
      if (grant) flight_q[grant_index] <= 1'b1;
      if (update) flight_q[park_index] <= 1'b0;
      if (remove) begin
        held_q[park_index]   <= 1'b0;
        flight_q[park_index] <= 1'b0;
      end
      if (insert) begin
        held_q[insert_index]   <= 1'b1;
        flight_q[insert_index] <= 1'b0;
        for (int k = 0; k < DEPTH; k++) begin
          older_q[k][insert_index] <= held_q[k] && !(remove && park_index == index_t'(k));
          older_q[insert_index][k] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (insert) begin
      line_q[insert_index] <= park.op.line;
      mask_q[insert_index] <= park.op.mask;
      open_q[insert_index] <= park_open;
    end
    if (update) open_q[park_index] <= park_open;
  end

  // an older request of the line that still needs a sector of entry i
  function automatic logic blocked(input index_t i);
    logic result;
    result = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (held_q[j] && older_q[j][i] && (line_q[j] == line_q[i]) && ((open_q[j] & open_q[i]) != '0)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  logic look_expected;
  always_comb begin
    look_expected = 1'b0;
    for (int j = 0; j < DEPTH; j++) begin
      if (held_q[j] && !(remove && park_index == index_t'(j)) && (line_q[j] == look_line) &&
          ((open_q[j] & look_mask) != '0) && (!look_replay || older_q[j][look_wait_idx])) begin
        look_expected = 1'b1;
      end
    end
  end

  index_t cand_index;
  assign cand_index = index_t'(cand_op.wait_idx);

  // nothing lost: every request parked is held until its replay ends, and a new one takes a free entry
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == 3'(DEPTH - $countones(held_q)));
  a_insert_free :
  assert property (@(posedge clk) disable iff (!rst_n) !insert || !held_q[insert_index]);

  // the candidate is a held request that is not in flight, with its own line and open sectors
  a_cand_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand_valid || (held_q[cand_index] && !flight_q[cand_index]));
  a_cand_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cand_valid || (cand_op.line == line_q[cand_index] &&
      (cand_op.mask & ~cand_op.served) == open_q[cand_index] && cand_op.replay));

  // nothing duplicated: a request is granted only while held and not already replaying
  a_grant_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !grant || (held_q[grant_index] && !flight_q[grant_index]));

  // order: a request replays only when no older request of its line needs one of its sectors, and the
  // lookup holds back any request behind such an older one
  a_cand_order :
  assert property (@(posedge clk) disable iff (!rst_n) !cand_valid || !blocked(cand_index));
  a_grant_order :
  assert property (@(posedge clk) disable iff (!rst_n) !grant || !blocked(grant_index));
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) look_conflict == look_expected);

  // the buffer's own state against the reference, which closes the induction
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    bk_pipe_op_t held_op;
    assign held_op = u_wait.op_q[i];

    a_valid :
    assert property (@(posedge clk) disable iff (!rst_n) u_wait.valid_q[i] == held_q[i]);
    a_flight :
    assert property (@(posedge clk) disable iff (!rst_n) !held_q[i] || u_wait.flight_q[i] == flight_q[i]);
    a_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held_q[i] || (held_op.line == line_q[i] && held_op.mask == mask_q[i] &&
        (held_op.mask & ~held_op.served) == open_q[i] && !held_op.replay));
    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      a_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(held_q[i] && held_q[j]) || u_wait.older_q[i][j] == older_q[i][j]);
      a_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(held_q[i] && held_q[j]) || u_wait.ahead_q[i][j] == (older_q[j][i] && line_q[j] == line_q[i] &&
          (open_q[j] & open_q[i]) != '0));
    end
  end
  // acceptance order is a strict total order on the held requests
  for (genvar i = 0; i < DEPTH; i++) begin : g_order
    a_irreflexive :
    assert property (@(posedge clk) disable iff (!rst_n) !older_q[i][i]);
    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      if (i != j) begin : g_other
        a_total :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(held_q[i] && held_q[j]) || (older_q[i][j] != older_q[j][i]));
      end
      for (genvar k = 0; k < DEPTH; k++) begin : g_third
        a_transitive :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(held_q[i] && held_q[j] && held_q[k] && older_q[i][j] && older_q[j][k]) || older_q[i][k]);
      end
    end
  end

  a_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_valid_q || (held_q[slot_index_q] && !flight_q[slot_index_q] && !blocked(slot_index_q)));

endmodule
