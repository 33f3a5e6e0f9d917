module replay_order_formal
  import bk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // MSHR entries
    input logic       [1:0]                            entry_valid,
    input logic       [1:0]                            entry_pipe,
    input logic       [1:0][ BK_LINE_W-1:0]            entry_line,
    input logic       [1:0][  BK_WAY_W-1:0]            entry_way,
    input logic       [1:0][BK_SECTORS-1:0]            entry_deferred,
    input logic       [1:0][BK_SECTORS-1:0]            entry_issued,
    input bk_target_t [1:0][BK_SECTORS-1:0]            entry_target,

    // tag pipes and wake-up events
    input logic        [BK_PIPES-1:0]                park_valid,
    input bk_park_t    [BK_PIPES-1:0]                park,
    input logic        [BK_PIPES-1:0]                install_valid,
    input bk_install_t [BK_PIPES-1:0]                install,
    input logic        [BK_PIPES-1:0]                release_sent,
    input logic        [BK_PIPES-1:0]                vb_free,
    input logic                                      flip_active,
    input logic                                      hold_wait,
    input logic        [BK_PIPES-1:0]                avail,
    input logic        [                1:0]         entries_next,
    input logic        [BK_PIPES-1:0]                wo_t1_valid,
    input bk_pipe_op_t [BK_PIPES-1:0]                wo_t1_op,
    input logic        [BK_PIPES-1:0][BK_PORTS-1:0]  rep_grant
);

  localparam bk_cfg_t CFG = '{
      sets: 8,
      ways: 4,
      mshrs: 2,
      victims: 2,
      trackers: 8,
      sdb_slots: 8,
      wait_depth: 4,
      rsp_depth: 8,
      queue_depth: 2,
      bias_pages: 256,
      init_cycles: 16
  };

  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  // the op in T1 reaches T2 unchanged a cycle later, and is looked up there if it is a request
  logic [BK_PIPES-1:0] wo_look_valid;
  bk_pipe_op_t [BK_PIPES-1:0] wo_look_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wo_look_valid <= '0;
    end else begin
      for (int p = 0; p < BK_PIPES; p++) wo_look_valid[p] <= wo_t1_valid[p] && (wo_t1_op[p].kind == BK_KIND_REQ);
    end
  end

  always_ff @(posedge clk) wo_look_op <= wo_t1_op;

  // unpacked views
  logic [BK_LINE_W-1:0] entry_line_u[2];
  logic [BK_WAY_W-1:0] entry_way_u[2];
  logic [BK_SECTORS-1:0] entry_deferred_u[2];
  logic [BK_SECTORS-1:0] entry_issued_u[2];
  bk_target_t entry_target_u[2][BK_SECTORS];
  bk_park_t park_u[BK_PIPES];
  bk_install_t install_u[BK_PIPES];
  bk_pipe_op_t wo_t1_op_u[BK_PIPES];
  bk_pipe_op_t wo_look_op_u[BK_PIPES];
  logic [BK_PORTS-1:0] rep_grant_u[BK_PIPES];

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      entry_line_u[i] = entry_line[i];
      entry_way_u[i] = entry_way[i];
      entry_deferred_u[i] = entry_deferred[i];
      entry_issued_u[i] = entry_issued[i];
      for (int s = 0; s < BK_SECTORS; s++) entry_target_u[i][s] = entry_target[i][s];
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      park_u[p] = park[p];
      install_u[p] = install[p];
      wo_t1_op_u[p] = wo_t1_op[p];
      wo_look_op_u[p] = wo_look_op[p];
      rep_grant_u[p] = rep_grant[p];
    end
  end

  logic [BK_PIPES-1:0] mshr_avail_new;
  logic [BK_PIPES-1:0] mshr_avail_replay;
  logic [BK_PIPES-1:0] wo_conflict;
  logic [BK_SECTORS-1:0] wo_failed[BK_PIPES];
  logic [BK_PIPES-1:0] wo_ways;
  logic [BK_PIPES-1:0] wo_entries;
  logic [BK_WAIT_W:0] wait_free[BK_PIPES][BK_PORTS];
  logic [BK_PORTS-1:0] rep_valid[BK_PIPES];
  bk_pipe_op_t rep_op[BK_PIPES][BK_PORTS];
  logic primary_load;
  logic primary_index;
  logic [1:0] primary_sector;
  logic [BK_PIPES-1:0] primary_done;
  logic primary_done_index[BK_PIPES];
  logic [1:0] primary_done_sector[BK_PIPES];

  bk_mshr_replay #(
      .CFG    (CFG),
      .N      (2),
      .INDEX_W(1)
  ) u_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_valid        (entry_valid),
      .entry_pipe         (entry_pipe),
      .entry_line         (entry_line_u),
      .entry_way          (entry_way_u),
      .entry_deferred     (entry_deferred_u),
      .entry_issued       (entry_issued_u),
      .entry_target       (entry_target_u),
      .park_valid         (park_valid),
      .park               (park_u),
      .install_valid      (install_valid),
      .install            (install_u),
      .release_sent       (release_sent),
      .vb_free            (vb_free),
      .flip_active        (flip_active),
      .hold_wait          (hold_wait),
      .avail              (avail),
      .entries_next       (entries_next),
      .mshr_avail_new     (mshr_avail_new),
      .mshr_avail_replay  (mshr_avail_replay),
      .wo_t1_valid        (wo_t1_valid),
      .wo_t1_op           (wo_t1_op_u),
      .wo_look_valid      (wo_look_valid),
      .wo_look_op         (wo_look_op_u),
      .wo_conflict        (wo_conflict),
      .wo_failed          (wo_failed),
      .wo_ways            (wo_ways),
      .wo_entries         (wo_entries),
      .wait_free          (wait_free),
      .rep_valid          (rep_valid),
      .rep_op             (rep_op),
      .rep_grant          (rep_grant_u),
      .primary_load       (primary_load),
      .primary_index      (primary_index),
      .primary_sector     (primary_sector),
      .primary_done       (primary_done),
      .primary_done_index (primary_done_index),
      .primary_done_sector(primary_done_sector)
  );

  // two of the eight buffers, one on each pipe, against a reference each
  replay_reference #(
      .PIPE(0),
      .PORT(0)
  ) u_ref0 (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (park_valid[0]),
      .park         (park[0]),
      .look_valid   (wo_look_valid[0]),
      .look_op      (wo_look_op[0]),
      .look_conflict(wo_conflict[0]),
      .slot_valid   (rep_valid[0][0]),
      .slot_primary (u_replay.slot_primary[0][0]),
      .slot_op      (rep_op[0][0]),
      .slot_grant   (rep_grant[0][0]),
      .free_count   (wait_free[0][0]),
      .rtl_valid    (u_replay.g_pipe[0].g_port[0].u_wait.valid_q),
      .rtl_flight   (u_replay.g_pipe[0].g_port[0].u_wait.flight_q),
      .rtl_older    (u_replay.g_pipe[0].g_port[0].u_wait.older_q),
      .rtl_ahead    (u_replay.g_pipe[0].g_port[0].u_wait.ahead_q),
      .rtl_op0      (u_replay.g_pipe[0].g_port[0].u_wait.op_q[0]),
      .rtl_op1      (u_replay.g_pipe[0].g_port[0].u_wait.op_q[1]),
      .rtl_op2      (u_replay.g_pipe[0].g_port[0].u_wait.op_q[2]),
      .rtl_op3      (u_replay.g_pipe[0].g_port[0].u_wait.op_q[3])
  );

  replay_reference #(
      .PIPE(1),
      .PORT(2)
  ) u_ref1 (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_valid   (park_valid[1]),
      .park         (park[1]),
      .look_valid   (wo_look_valid[1]),
      .look_op      (wo_look_op[1]),
      .look_conflict(wo_conflict[1]),
      .slot_valid   (rep_valid[1][2]),
      .slot_primary (u_replay.slot_primary[1][2]),
      .slot_op      (rep_op[1][2]),
      .slot_grant   (rep_grant[1][2]),
      .free_count   (wait_free[1][2]),
      .rtl_valid    (u_replay.g_pipe[1].g_port[2].u_wait.valid_q),
      .rtl_flight   (u_replay.g_pipe[1].g_port[2].u_wait.flight_q),
      .rtl_older    (u_replay.g_pipe[1].g_port[2].u_wait.older_q),
      .rtl_ahead    (u_replay.g_pipe[1].g_port[2].u_wait.ahead_q),
      .rtl_op0      (u_replay.g_pipe[1].g_port[2].u_wait.op_q[0]),
      .rtl_op1      (u_replay.g_pipe[1].g_port[2].u_wait.op_q[1]),
      .rtl_op2      (u_replay.g_pipe[1].g_port[2].u_wait.op_q[2]),
      .rtl_op3      (u_replay.g_pipe[1].g_port[2].u_wait.op_q[3])
  );

endmodule

// Reference of one wait buffer: which requests of its port it holds, their line, open sectors and
// acceptance order, and which of them replay.
module replay_reference
  import bk_pkg::*;
#(
    parameter int unsigned PIPE = 0,
    parameter int unsigned PORT = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        park_valid,
    input bk_park_t    park,
    input logic        look_valid,
    input bk_pipe_op_t look_op,
    input logic        look_conflict,
    input logic        slot_valid,
    input logic        slot_primary,
    input bk_pipe_op_t slot_op,
    input logic        slot_grant,
    input logic [BK_WAIT_W:0] free_count,

    // the buffer's own state
    input logic [3:0]      rtl_valid,
    input logic [3:0]      rtl_flight,
    input logic [3:0][3:0] rtl_older,
    input logic [3:0][3:0] rtl_ahead,
    input bk_pipe_op_t     rtl_op0,
    input bk_pipe_op_t     rtl_op1,
    input bk_pipe_op_t     rtl_op2,
    input bk_pipe_op_t     rtl_op3
);

  localparam int unsigned DEPTH = 4;

  typedef logic [1:0] index_t;

  logic mine;
  logic insert;
  logic outcome;
  logic update;
  logic remove;
  logic grant;
  index_t park_index;
  index_t grant_index;
  logic [BK_SECTORS-1:0] park_open;

  assign mine = park_valid && (park.op.kind == BK_KIND_REQ) && (park.op.port == 2'(PORT));
  assign park_index = index_t'(park.op.wait_idx);
  assign park_open = park.op.mask & ~park.op.served;
  assign insert = mine && park.park && !park.op.replay;
  assign outcome = mine && park.op.replay && (park.park || park.done);
  assign update = outcome && park.park;
  assign remove = outcome && park.done;
  assign grant = slot_valid && !slot_primary && slot_grant;
  assign grant_index = index_t'(slot_op.wait_idx);

  logic [DEPTH-1:0] held_q;
  logic [DEPTH-1:0] flight_q;
  logic [DEPTH-1:0][BK_LINE_W-1:0] line_q;
  logic [DEPTH-1:0][BK_SECTORS-1:0] mask_q;
  logic [DEPTH-1:0][BK_SECTORS-1:0] open_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;

  logic look;
  logic look_replay;
  index_t look_index;
  logic [BK_SECTORS-1:0] look_mask;

  assign look = look_valid && (look_op.port == 2'(PORT));
  assign look_replay = look_op.replay;
  assign look_index = index_t'(look_op.wait_idx);
  assign look_mask = look_op.mask & ~look_op.served;

  // the tag pipe parks a new request only with room, ends only replays it was granted, with their line
  // and sectors, and looks up a replay only while it is in flight
  always_comb begin
    if (mine) begin
      assume (!(park.park && park.done));
      assume (!insert || (free_count != '0));
      assume (!outcome || (held_q[park_index] && flight_q[park_index]));
      assume (!outcome || (park.op.line == line_q[park_index] && park.op.mask == mask_q[park_index]));
      assume (!outcome || ((park_open & ~open_q[park_index]) == '0));
      assume (!update || (park_open != '0));
    end
    if (look) begin
      assume (!look_replay || (held_q[look_index] && flight_q[look_index]));
      assume (!look_replay || ((look_mask & ~open_q[look_index]) == '0));
    end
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
      if (held_q[j] && !(remove && park_index == index_t'(j)) && (line_q[j] == look_op.line) &&
          ((open_q[j] & look_mask) != '0) && (!look_replay || older_q[j][look_index])) begin
        look_expected = 1'b1;
      end
    end
  end

  // nothing lost or duplicated, and replays in acceptance order per line and sector
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_count == 4'(DEPTH - $countones(held_q)));
  a_slot_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_valid && !slot_primary) ||
      (held_q[grant_index] && !flight_q[grant_index] && slot_op.replay && slot_op.line == line_q[grant_index] &&
      (slot_op.mask & ~slot_op.served) == open_q[grant_index] && slot_op.port == 2'(PORT)));
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_valid && !slot_primary) || !blocked(grant_index));
  a_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) !look || look_conflict == look_expected);

  // the buffer's own state against the reference
  bk_pipe_op_t rtl_op[DEPTH];
  assign rtl_op[0] = rtl_op0;
  assign rtl_op[1] = rtl_op1;
  assign rtl_op[2] = rtl_op2;
  assign rtl_op[3] = rtl_op3;

  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_valid :
    assert property (@(posedge clk) disable iff (!rst_n) rtl_valid[i] == held_q[i]);
    a_flight :
    assert property (@(posedge clk) disable iff (!rst_n) !held_q[i] || rtl_flight[i] == flight_q[i]);
    a_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        !held_q[i] || (rtl_op[i].line == line_q[i] && rtl_op[i].mask == mask_q[i] &&
        (rtl_op[i].mask & ~rtl_op[i].served) == open_q[i] && !rtl_op[i].replay &&
        rtl_op[i].port == 2'(PORT)));
    a_irreflexive :
    assert property (@(posedge clk) disable iff (!rst_n) !older_q[i][i]);
    for (genvar j = 0; j < DEPTH; j++) begin : g_pair
      a_older :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(held_q[i] && held_q[j]) || rtl_older[i][j] == older_q[i][j]);
      a_ahead :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(held_q[i] && held_q[j]) || rtl_ahead[i][j] == (older_q[j][i] && line_q[j] == line_q[i] &&
          (open_q[j] & open_q[i]) != '0));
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

endmodule
