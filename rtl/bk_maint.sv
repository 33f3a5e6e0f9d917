module bk_maint
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    localparam int unsigned ENTRIES = CFG.victims + CFG.trackers
) (
    input logic clk,
    input logic rst_n,

    // command from the register file
    input  logic         cmd_valid,
    input  bk_maint_op_e cmd_op,
    output logic         busy,
    output logic         done,

    // probes through the arbiter, one set at a time per pipe
    output logic          [BK_PIPES-1:0] mnt_valid,
    output bk_pipe_op_t                  mnt_op         [BK_PIPES],
    input  logic          [BK_PIPES-1:0] mnt_grant,
    input  logic          [BK_PIPES-1:0] probe_res_valid,
    input  bk_probe_res_t                probe_res      [BK_PIPES],
    input  logic          [BK_PIPES-1:0] probe_hold,

    // set whose lines of the range wait, per pipe
    output logic [          BK_PIPES-1:0] hold_valid,
    output logic [bk_clog2(CFG.sets)-1:0] hold_set  [BK_PIPES],
    output logic                          hold_wait,

    // victim and tracker entries in use
    input logic [ENTRIES-1:0] evict_entries
);

  localparam int unsigned SET_W = bk_clog2(CFG.sets);
  localparam int unsigned PIPE_SETS = CFG.sets / BK_PIPES;
  localparam int unsigned INDEX_W = bk_clog2(PIPE_SETS);
  localparam int unsigned RETRY_CYCLES = 8;
  localparam logic [ENTRIES-1:0] TRACKER_ENTRIES = {{CFG.trackers{1'b1}}, {CFG.victims{1'b0}}};

  typedef enum logic [1:0] {
    MAINT_IDLE,
    MAINT_WALK,
    MAINT_DRAIN
  } maint_state_e;

  maint_state_e                           state;
  bk_maint_op_e                           op;
  logic         [ INDEX_W-1:0]            index        [BK_PIPES];
  logic         [BK_PIPES-1:0]            outstanding;
  logic         [BK_PIPES-1:0]            finished;
  logic         [         3:0]            backoff      [BK_PIPES];
  logic         [ ENTRIES-1:0]            waiting;
  logic         [ ENTRIES-1:0]            waiting_next;
  logic         [ ENTRIES-1:0]            entries_q;
  logic         [ ENTRIES-1:0]            handed_over;
  logic         [BK_PIPES-1:0]            answered;
  logic                                   hold_dropped;
  logic         [BK_PIPES-1:0][SET_W-1:0] set;
  logic         [BK_PIPES-1:0]            hold_drop;

  assign busy = (state != MAINT_IDLE);

  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_pipe
    if (SET_W > 1) begin : g_set
      assign set[pipe] = {index[pipe], 1'(pipe)};
    end else begin : g_one_set
      assign set[pipe] = 1'(pipe);
    end

    assign answered[pipe] = outstanding[pipe] && probe_res_valid[pipe]
                            && (probe_res[pipe].op == op) && (probe_res[pipe].set == BK_SET_W'(set[pipe]));

    always_comb begin
      mnt_op[pipe] = '0;
      mnt_op[pipe].kind = BK_KIND_MAINT;
      mnt_op[pipe].maint_op = op;
      mnt_op[pipe].line = BK_LINE_W'(set[pipe]);
    end

    assign mnt_valid[pipe] = (state == MAINT_WALK) && !finished[pipe] && !outstanding[pipe]
                             && (backoff[pipe] == '0);

    // one probe a set until it reports nothing left in range
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        index[pipe] <= '0;
        outstanding[pipe] <= 1'b0;
        finished[pipe] <= 1'b0;
        backoff[pipe] <= '0;
      end else begin
        if (backoff[pipe] != '0) backoff[pipe] <= backoff[pipe] - 4'd1;
        if (state == MAINT_IDLE && cmd_valid) begin
          index[pipe] <= '0;
          outstanding[pipe] <= 1'b0;
          finished[pipe] <= 1'b0;
          backoff[pipe] <= '0;
        end else if (mnt_valid[pipe] && mnt_grant[pipe]) begin
          outstanding[pipe] <= 1'b1;
        end else if (answered[pipe]) begin
          outstanding[pipe] <= 1'b0;
          if (probe_res[pipe].busy) begin
            backoff[pipe] <= 4'(RETRY_CYCLES);
          end else if (!probe_res[pipe].more) begin
            index[pipe] <= index[pipe] + INDEX_W'(1);
            if (index[pipe] == INDEX_W'(PIPE_SETS - 1)) finished[pipe] <= 1'b1;
          end
        end
      end
    end

    // the hold starts at the first busy probe of a set and covers every line of the range in that set
    // until a probe finds none left, so no new miss can keep the set busy
    assign hold_drop[pipe] = hold_valid[pipe] && answered[pipe] && !probe_res[pipe].busy && !probe_res[pipe].more;

    assign hold_set[pipe] = set[pipe];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_valid[pipe] <= 1'b0;
      end else if (answered[pipe]) begin
        if (probe_hold[pipe]) hold_valid[pipe] <= 1'b1;
        else if (hold_drop[pipe]) hold_valid[pipe] <= 1'b0;
      end
    end
  end

  // the wait level drops for one cycle on every release, or a hold in the other pipe would keep the
  // released set's requests parked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold_dropped <= 1'b0;
    else hold_dropped <= |hold_drop;
  end

  assign hold_wait = (hold_valid != '0) && !hold_dropped;

  // a victim entry hands its line to a tracker entry before it is freed, so while a waited victim
  // entry is in use every newly taken tracker entry is waited for as well
  assign handed_over = (waiting & ~TRACKER_ENTRIES) != '0 ? (evict_entries & ~entries_q & TRACKER_ENTRIES) : '0;
  assign waiting_next = (waiting & evict_entries) | handed_over;

  // done once every victim and tracker entry in use at the end of the walk has been freed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= MAINT_IDLE;
      op <= BK_MAINT_FLUSH;
      waiting <= '0;
      entries_q <= '0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      entries_q <= evict_entries;
      case (state)
        MAINT_IDLE: begin
          if (cmd_valid) begin
            state <= MAINT_WALK;
            op <= cmd_op;
          end
        end

        MAINT_WALK: begin
          if (finished == '1) begin
            state   <= MAINT_DRAIN;
            waiting <= evict_entries;
          end
        end

        MAINT_DRAIN: begin
          waiting <= waiting_next;
          if (waiting_next == '0) begin
            state <= MAINT_IDLE;
            done  <= 1'b1;
          end
        end

        default: state <= MAINT_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  command_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !busy);
  flush_or_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> op == BK_MAINT_FLUSH || op == BK_MAINT_INVAL);
  no_hold_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state != MAINT_WALK |-> hold_valid == '0);

  for (genvar pipe = 0; pipe < BK_PIPES; pipe++) begin : g_check
    probe_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        mnt_valid[pipe] && !mnt_grant[pipe] |=> mnt_valid[pipe] && $stable(
        set[pipe]
    ));
    set_kept_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) hold_valid[pipe] && !hold_drop[pipe] |=> $stable(
        set[pipe]
    ));
    hold_only_on_answer :
    assert property (@(posedge clk) disable iff (!rst_n) probe_hold[pipe] |-> probe_res_valid[pipe]);
  end
`endif

endmodule
