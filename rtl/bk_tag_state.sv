module bk_tag_state
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned PIPE = 0
) (
    input logic clk,
    input logic rst_n,

    // set read in T1, with this cycle's writes already applied
    input  logic [bk_clog2(CFG.sets)-2:0]                      read_set,
    output logic [          CFG.ways-1:0][BK_SECTORS-1:0][1:0] read_state,
    output logic [          CFG.ways-1:0][BK_SECTORS-1:0]      read_pending,
    output logic [          CFG.ways-1:0]                      read_active,
    output logic [          CFG.ways-1:0]                      read_device,
    output logic [          CFG.ways-2:0]                      read_plru,

    // a set already read, brought up to date with this cycle's writes; fix_write_set tells that the
    // line and plru writes of this cycle are to fix_set
    input  logic [bk_clog2(CFG.sets)-2:0]                      fix_set,
    input  logic                                               fix_write_set,
    input  logic                                               fix_write_valid,
    input  logic [          CFG.ways-1:0]                      fix_write_ways,
    input  logic [          CFG.ways-1:0][BK_SECTORS-1:0][1:0] fix_state_in,
    input  logic [          CFG.ways-1:0][BK_SECTORS-1:0]      fix_pending_in,
    input  logic [          CFG.ways-1:0]                      fix_active_in,
    input  logic [          CFG.ways-1:0]                      fix_device_in,
    input  logic [          CFG.ways-2:0]                      fix_plru_in,
    output logic [          CFG.ways-1:0][BK_SECTORS-1:0][1:0] fix_state,
    output logic [          CFG.ways-1:0][BK_SECTORS-1:0]      fix_pending,
    output logic [          CFG.ways-1:0]                      fix_active,
    output logic [          CFG.ways-1:0]                      fix_device,
    output logic [          CFG.ways-2:0]                      fix_plru,

    // line write from T3
    input logic                               write_valid,
    input logic [bk_clog2(CFG.sets)-2:0]      write_set,
    input logic [          CFG.ways-1:0]      write_ways,
    input logic [        BK_SECTORS-1:0]      write_state_enable,
    input logic [        BK_SECTORS-1:0][1:0] write_state,
    input logic [        BK_SECTORS-1:0]      write_pending_set,
    input logic [        BK_SECTORS-1:0]      write_pending_clear,
    input logic                               write_active_set,
    input logic                               write_device_enable,
    input logic                               write_device,
    input logic                               plru_write,
    input logic [bk_clog2(CFG.sets)-2:0]      plru_set,
    input logic [          CFG.ways-2:0]      plru_bits,

    // fill install and line release, and a copy of both for the T2 forwarding
    input logic        install_valid,
    input bk_install_t install,
    input logic        fix_install_valid,
    input bk_install_t fix_install
);

  localparam int unsigned SET_BITS = bk_clog2(CFG.sets);
  localparam int unsigned LOCAL_SET_W = SET_BITS - 1;
  localparam int unsigned PIPE_SETS = CFG.sets / 2;
  localparam int unsigned WAYS = CFG.ways;
  localparam int unsigned WAY_BITS = bk_clog2(CFG.ways);

  logic [ BK_SECTORS-1:0][1:0] state_q     [PIPE_SETS] [WAYS];
  logic [ BK_SECTORS-1:0]      pending_q   [PIPE_SETS] [WAYS];
  logic                        active_q    [PIPE_SETS] [WAYS];
  logic                        device_q    [PIPE_SETS] [WAYS];
  logic [       WAYS-2:0]      plru_q      [PIPE_SETS];

  logic [LOCAL_SET_W-1:0]      install_set;

  assign install_set = install.set[SET_BITS-1:1];

  // writes of the current cycle, one line at a time; an install wins over the pipe for its sectors
  function automatic logic write_hits(input logic [LOCAL_SET_W-1:0] set, input logic [WAY_BITS-1:0] way);
    return write_valid && (write_set == set) && write_ways[way];
  endfunction

  function automatic logic write_hits_fix(input logic [WAY_BITS-1:0] way);
    return fix_write_valid && fix_write_set && fix_write_ways[way];
  endfunction

  function automatic logic install_hits(input logic [LOCAL_SET_W-1:0] set, input int unsigned way);
    return install_valid && (install_set == set) && (32'(install.way) == way);
  endfunction

  function automatic logic fix_install_hits(input int unsigned way);
    return fix_install_valid && (fix_install.set[SET_BITS-1:1] == fix_set) && (32'(fix_install.way) == way);
  endfunction

  // each update reads only its own fields of the install
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BK_SECTORS-1:0][1:0] next_state(input logic [BK_SECTORS-1:0][1:0] state,
                                                            input logic by_write, input logic by_install,
                                                            input bk_install_t fill);
    logic [BK_SECTORS-1:0][1:0] result;
    result = state;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (by_install && fill.mask[s]) result[s] = fill.state;
      else if (by_write && write_state_enable[s]) result[s] = write_state[s];
    end
    return result;
  endfunction

  function automatic logic [BK_SECTORS-1:0] next_pending(input logic [BK_SECTORS-1:0] pending,
                                                         input logic by_write, input logic by_install,
                                                         input bk_install_t fill);
    logic [BK_SECTORS-1:0] result;
    result = pending;
    if (by_write) result = (result & ~write_pending_clear) | write_pending_set;
    if (by_install && !fill.hold_pending) result = result & ~fill.mask;
    return result;
  endfunction

  // a merge in T3 keeps the line active even if a release arrives in the same cycle
  function automatic logic next_active(input logic active, input logic by_write, input logic by_install,
                                       input bk_install_t fill);
    if (by_write && write_active_set) return 1'b1;
    if (by_install && fill.release_line) return 1'b0;
    return active;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic next_device(input logic device, input logic by_write);
    if (by_write && write_device_enable) return write_device;
    return device;
  endfunction

  function automatic logic [WAYS-2:0] next_plru(input logic [LOCAL_SET_W-1:0] set,
                                                input logic [WAYS-2:0] bits);
    if (plru_write && plru_set == set) return plru_bits;
    return bits;
  endfunction

  // flops
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < PIPE_SETS; set++) begin
        plru_q[set] <= '0;
        for (int way = 0; way < WAYS; way++) begin
          state_q[set][way]   <= '0;
          pending_q[set][way] <= '0;
          active_q[set][way]  <= 1'b0;
          device_q[set][way]  <= 1'b0;
        end
      end
    end else begin
      for (int set = 0; set < PIPE_SETS; set++) begin
        plru_q[set] <= next_plru(LOCAL_SET_W'(set), plru_q[set]);
        for (int way = 0; way < WAYS; way++) begin
          state_q[set][way] <= next_state(
              state_q[set][way],
              write_hits(
                  LOCAL_SET_W'(set), WAY_BITS'(way)
              ),
              install_hits(
                  LOCAL_SET_W'(set), way),
              install
          );
          pending_q[set][way] <= next_pending(
              pending_q[set][way],
              write_hits(
                  LOCAL_SET_W'(set), WAY_BITS'(way)
              ),
              install_hits(
                  LOCAL_SET_W'(set), way),
              install
          );
          active_q[set][way] <= next_active(
              active_q[set][way],
              write_hits(
                  LOCAL_SET_W'(set), WAY_BITS'(way)
              ),
              install_hits(
                  LOCAL_SET_W'(set), way),
              install
          );
          device_q[set][way] <= next_device(
              device_q[set][way], write_hits(LOCAL_SET_W'(set), WAY_BITS'(way))
          );
        end
      end
    end
  end

  // T1 read
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      read_state[way] = next_state(state_q[read_set][way], write_hits(read_set, WAY_BITS'(way)),
                                   install_hits(read_set, way), install);
      read_pending[way] = next_pending(pending_q[read_set][way], write_hits(read_set, WAY_BITS'(way)),
                                       install_hits(read_set, way), install);
      read_active[way] = next_active(active_q[read_set][way], write_hits(read_set, WAY_BITS'(way)),
                                     install_hits(read_set, way), install);
      read_device[way] = next_device(device_q[read_set][way], write_hits(read_set, WAY_BITS'(way)));
    end
    read_plru = next_plru(read_set, plru_q[read_set]);
  end

  // T2 forwarding
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      fix_state[way] = next_state(fix_state_in[way], write_hits_fix(WAY_BITS'(way)), fix_install_hits(way),
                                  fix_install);
      fix_pending[way] = next_pending(fix_pending_in[way], write_hits_fix(WAY_BITS'(way)),
                                      fix_install_hits(way), fix_install);
      fix_active[way] = next_active(fix_active_in[way], write_hits_fix(WAY_BITS'(way)), fix_install_hits(way),
                                    fix_install);
      fix_device[way] = next_device(fix_device_in[way], write_hits_fix(WAY_BITS'(way)));
    end
    fix_plru = (plru_write && fix_write_set) ? plru_bits : fix_plru_in;
  end

`ifndef SYNTHESIS
  a_fix_write_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_valid || plru_write) && fix_write_set |-> write_set == fix_set || plru_set == fix_set);
  a_write_one_way :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> $onehot(write_ways));
  a_install_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid |-> install.set[0] == 1'(PIPE));
  a_error_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) install_valid && install.error |-> install.state == BK_I);
  a_install_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> install.line[SET_BITS-1:0] == install.set[SET_BITS-1:0]);
  a_install_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid |-> (install.mask & ~pending_q[install_set][WAY_BITS'(install.way)]) == '0);
  a_install_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && write_valid && install_set == write_set && write_ways[WAY_BITS'(install.way)]
      |-> (install.mask & (write_state_enable | write_pending_set)) == '0);
  a_release_not_merged :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && write_valid && install_set == write_set && write_ways[WAY_BITS'(install.way)]
      |-> !(install.release_line && write_active_set));

  // per-sector state, also proved on the unit: a written sector goes to I, or from E or M to S or
  // M; a pending sector belongs to an active line, is never M, and is E only while held for a
  // deferred primary. Only the lines written or installed in the last cycle are checked.
  logic [BK_SECTORS-1:0] kept_q     [PIPE_SETS][WAYS];
  logic                  write_illegal;
  logic [           1:0] touched_valid;
  logic [LOCAL_SET_W-1:0] touched_set [2];
  logic [       WAYS-1:0] touched_ways[2];
  logic                  touched_illegal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int set = 0; set < PIPE_SETS; set++) begin
        for (int way = 0; way < WAYS; way++) kept_q[set][way] <= '0;
      end
    end else begin
      for (int set = 0; set < PIPE_SETS; set++) begin
        for (int way = 0; way < WAYS; way++) begin
          if (install_hits(LOCAL_SET_W'(set), way) && install.hold_pending) begin
            kept_q[set][way] <= (kept_q[set][way] & ~(write_hits(LOCAL_SET_W'(set), WAY_BITS'(way)) ?
                write_pending_clear : '0)) | install.mask;
          end else if (write_hits(LOCAL_SET_W'(set), WAY_BITS'(way))) begin
            kept_q[set][way] <= kept_q[set][way] & ~write_pending_clear;
          end
        end
      end
    end
  end

  always_comb begin
    write_illegal = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      for (int s = 0; s < BK_SECTORS; s++) begin
        if (write_valid && write_ways[way] && write_state_enable[s] && write_state[s] != BK_I &&
            !(write_state[s] inside {BK_S, BK_M} && state_q[write_set][way][s] inside {BK_E, BK_M}))
          write_illegal = 1'b1;
      end
    end
  end

  // the write of a cycle and its install may touch two lines
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_valid <= '0;
    end else begin
      touched_valid <= {install_valid, write_valid};
    end
  end

  always_ff @(posedge clk) begin
    touched_set[0]  <= write_set;
    touched_ways[0] <= write_ways;
    touched_set[1]  <= install_set;
    for (int way = 0; way < WAYS; way++) touched_ways[1][way] <= 32'(install.way) == way;
  end

  always_comb begin
    touched_illegal = 1'b0;
    for (int k = 0; k < 2; k++) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (touched_valid[k] && touched_ways[k][way] && pending_q[touched_set[k]][way][s] &&
              (!active_q[touched_set[k]][way] || state_q[touched_set[k]][way][s] == BK_M ||
              (state_q[touched_set[k]][way][s] == BK_E && !kept_q[touched_set[k]][way][s])))
            touched_illegal = 1'b1;
        end
      end
    end
  end

  // the T2 view of a set read from the flops equals the flops after the cycle's writes
  logic                                         fix_current;
  logic                                         fix_current_q;
  logic                                         fix_stale;
  logic [LOCAL_SET_W-1:0]                       fix_set_q;
  logic [       WAYS-1:0][BK_SECTORS-1:0][1:0] fix_state_q;
  logic [       WAYS-1:0][BK_SECTORS-1:0]      fix_pending_q;
  logic [       WAYS-1:0]                       fix_active_q;
  logic [       WAYS-1:0]                       fix_device_q;
  logic [       WAYS-2:0]                       fix_plru_q;

  always_comb begin
    fix_current = fix_plru_in == plru_q[fix_set];
    fix_stale   = fix_plru_q != plru_q[fix_set_q];
    for (int way = 0; way < WAYS; way++) begin
      if (fix_state_in[way] != state_q[fix_set][way] || fix_pending_in[way] != pending_q[fix_set][way] ||
          fix_active_in[way] != active_q[fix_set][way] || fix_device_in[way] != device_q[fix_set][way])
        fix_current = 1'b0;
      if (fix_state_q[way] != state_q[fix_set_q][way] || fix_pending_q[way] != pending_q[fix_set_q][way] ||
          fix_active_q[way] != active_q[fix_set_q][way] || fix_device_q[way] != device_q[fix_set_q][way])
        fix_stale = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fix_current_q <= 1'b0;
    else fix_current_q <= fix_current;
  end

  always_ff @(posedge clk) begin
    fix_set_q     <= fix_set;
    fix_state_q   <= fix_state;
    fix_pending_q <= fix_pending;
    fix_active_q  <= fix_active;
    fix_device_q  <= fix_device;
    fix_plru_q    <= fix_plru;
  end

  a_fix_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) fix_current_q |-> !fix_stale);
  a_write_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !write_illegal);
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !touched_illegal);
  a_merge_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && write_valid && install_set == write_set && write_ways[WAY_BITS'(install.way)]
      |-> !(install.release_line && write_pending_set != '0));
  a_fill_store_unheld :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_valid && install.state == BK_M |-> !install.hold_pending);
`endif

endmodule
