module bk_home_dir_flip
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic pt_init,

    // operation in D1, whose record state is read a cycle ahead
    input logic                   next_load,
    input logic [BKH_AGENT_W-1:0] next_agent,
    input logic [ BKH_PAGE_W-1:0] next_page,
    input logic [            3:0] next_page_line,

    // operation in D2 and its page entry
    input logic [BKH_AGENT_W-1:0] agent,
    input logic [ BKH_PAGE_W-1:0] page,
    input logic [            3:0] page_line,
    input logic                   page_device,
    input logic [BKH_AGENT_W-1:0] page_owner,

    // line state for the decision
    output logic owned,
    output logic self_owned,
    output logic flip_free,
    output logic release_owner,
    output logic refused_before,

    // record updates decided in D2
    input logic flip_take,
    input logic flip_new,
    input logic flip_refuse,
    input logic release_take,

    // page entry write, carried out in D3
    output logic                   page_set,
    output logic                   page_set_device,
    output logic [BKH_AGENT_W-1:0] page_set_owner
);

  localparam int unsigned AGENTS = CFG.agents;

  typedef enum logic {
    TO_DEVICE = 1'b0,
    TO_HOST   = 1'b1
  } direction_e;

  // the refused marks belong to the record's page, busy or not
  typedef struct packed {
    logic                      busy;
    direction_e                direction;
    logic [BKH_PAGE_W-1:0]     page;
    logic [BKH_PAGE_LINES-1:0] lines;
    logic [BKH_PAGE_LINES-1:0] refused;
  } record_t;

  typedef enum logic [1:0] {
    KEEP_OWN     = 2'd0,
    KEEP_ABORT   = 2'd1,
    KEEP_TO_HOST = 2'd2
  } keep_e;

  record_t                         records               [AGENTS];
  record_t                         records_next          [AGENTS];
  logic       [BKH_PAGE_LINES-1:0] next_line_bit;
  record_t                         next_own;
  logic       [        AGENTS-1:0] next_device_line;
  logic       [        AGENTS-1:0] next_host_line;

  // record state of the operation in D2, read in D1 from the records as they are written then
  record_t                         own_stored;
  logic                            own_stored_page;
  logic                            own_stored_line;
  logic                            own_stored_refused;
  logic       [        AGENTS-1:0] stored_device_line;
  logic       [        AGENTS-1:0] stored_host_line;
  logic                            pending_any;

  // the record written in D3 is that of the agent in D2, registered apart from the one-hot write
  logic                            own_pending;
  logic                            own_pending_claim;
  logic                            own_busy;
  direction_e                      own_direction;
  logic                            pending_page_match;
  logic                            pending_line_match;
  logic                            pending_refused_match;
  logic                            pending_device_line;
  logic                            pending_host_line;
  record_t                         own;
  logic                            own_line;
  logic                            own_refused;
  logic       [        AGENTS-1:0] host_line;
  record_t                         taken;
  record_t                         aborted;
  record_t                         to_host;
  logic       [BKH_PAGE_LINES-1:0] line_bit;
  logic       [        AGENTS-1:0] granted_here;
  logic                            released_here;
  logic                            own_to_device;
  logic                            own_to_host;
  logic                            own_aborting;
  logic                            own_page;
  logic                            late_sector;
  logic                            mark_open;
  logic       [BKH_PAGE_LINES-1:0] take_lines;
  logic       [BKH_PAGE_LINES-1:0] abort_lines;
  logic       [BKH_PAGE_LINES-1:0] host_lines;
  logic       [BKH_PAGE_LINES-1:0] marks_base;
  keep_e                           keep;
  logic                            update;

  // update of D2, written in D3 by the outcome of the decision
  logic       [        AGENTS-1:0] pending_hit;
  logic                            pending_take;
  logic                            pending_refuse;
  logic                            pending_late;
  keep_e                           pending_keep;
  record_t                         pending_own;
  record_t                         pending_taken;
  record_t                         pending_aborted;
  record_t                         pending_to_host;
  logic       [    BKH_PAGE_W-1:0] pending_page;
  logic                            pending_mark_new;
  logic                            pending_mark_open;
  logic       [BKH_PAGE_LINES-1:0] pending_marks;
  logic       [BKH_PAGE_LINES-1:0] pending_line_bit;
  record_t                         pending_base;
  record_t                         pending_record;

  // the candidates' claims on the line of the operation then in D1, chosen like the record
  logic                            next_same_page;
  logic                            next_same_line;
  logic                            pending_own_page;
  logic                            pending_same_page;
  logic                            pending_same_line;
  logic                            pending_own_line;
  logic                            pending_take_line;
  logic                            pending_abort_line;
  logic                            pending_host_line_bit;
  logic                            pending_own_refused;
  logic                            pending_kept_refused;
  logic                            pending_marks_line;
  logic                            pending_override;
  logic                            base_page_match;
  logic                            base_line_match;
  logic                            base_refused_match;

  assign line_bit = BKH_PAGE_LINES'(1) << page_line;

  // records at the end of this cycle
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      if (pt_init) begin
        records_next[a] = '0;
      end else if (pending_hit[a]) begin
        records_next[a] = pending_record;
      end else begin
        records_next[a] = records[a];
      end
    end
  end

  // D1: the agent's record and every record's claim on the line, taken off the D2 path
  assign next_line_bit = BKH_PAGE_LINES'(1) << next_page_line;

  always_comb begin
    next_own = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == next_agent) begin
        next_own = records_next[a];
      end
      next_device_line[a] = records_next[a].busy && records_next[a].direction == TO_DEVICE &&
          records_next[a].page == next_page && (records_next[a].lines & next_line_bit) != '0;
      next_host_line[a] = records_next[a].busy && records_next[a].direction == TO_HOST &&
          records_next[a].page == next_page && (records_next[a].lines & next_line_bit) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      own_stored <= next_own;
      own_stored_page <= next_own.page == next_page;
      own_stored_line <= (next_own.lines & next_line_bit) != '0;
      own_stored_refused <= (next_own.refused & next_line_bit) != '0;
      stored_device_line <= next_device_line;
      stored_host_line <= next_host_line;
    end
  end

  // D2: the record written in D3 replaces the one read in D1
  assign own = own_pending ? pending_record : own_stored;

  assign pending_device_line = pending_record.busy && pending_record.direction == TO_DEVICE &&
      pending_page_match && pending_line_match;
  assign pending_host_line = pending_record.busy && pending_record.direction == TO_HOST &&
      pending_page_match && pending_line_match;

  // the decision reads the record through its own copy of the select, to keep the record's load off it
  assign own_busy = own_pending_claim ? pending_record.busy : own_stored.busy;
  assign own_direction = own_pending_claim ? pending_record.direction : own_stored.direction;
  assign own_page = own_pending_claim ? pending_page_match : own_stored_page;
  assign own_line = own_pending_claim ? pending_line_match : own_stored_line;
  assign own_refused = own_pending_claim ? pending_refused_match : own_stored_refused;

  // lines held by a flip to device, the agent's own included
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      granted_here[a] = pending_hit[a] ? pending_device_line : stored_device_line[a];
      host_line[a] = pending_hit[a] ? pending_host_line : stored_host_line[a];
    end
  end

  // lines already handed back by the owner of a device page
  always_comb begin
    released_here = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == page_owner) begin
        released_here = host_line[a];
      end
    end
  end

  assign owned = (|granted_here) || (page_device && !released_here);

  assign own_to_device = own_busy && own_direction == TO_DEVICE && own_page;
  assign own_to_host = own_busy && own_direction == TO_HOST && own_page;
  assign own_aborting = own_to_device && own_line;
  assign flip_free = !own_busy || own_to_device;
  assign self_owned = own_aborting || (page_device && page_owner == agent);
  assign release_owner = (page_device && page_owner == agent && (!own_busy || own_to_host)) ||
      own_aborting;

  // a line stays with the agent that took it first, so the later sectors of a refused
  // no-data upgrade are refused even after the owner has released the line
  assign refused_before = own_page && own_refused;
  assign late_sector = page_device && page_owner == agent;
  assign mark_open = !own_busy || own_page;
  assign marks_base = (own_page ? own.refused : '0) & ~(flip_new ? line_bit : '0);

  // records after a served sector of a no-data upgrade, an undone line and a line
  // released by the owner, each with the refused marks of a moved record cleared
  assign take_lines = (own_to_device ? own.lines : '0) | line_bit;
  assign abort_lines = own.lines & ~line_bit;
  assign host_lines = (own_to_host ? own.lines : '0) | line_bit;

  always_comb begin
    taken = own;
    taken.busy = !(&take_lines);
    taken.direction = TO_DEVICE;
    taken.page = page;
    taken.lines = take_lines;
    taken.refused = own_page ? own.refused : '0;

    aborted = own;
    aborted.busy = |abort_lines;
    aborted.lines = abort_lines;

    to_host = own;
    to_host.busy = !(&host_lines);
    to_host.direction = TO_HOST;
    to_host.page = page;
    to_host.lines = host_lines;
    to_host.refused = own_page ? own.refused : '0;
  end

  always_comb begin
    keep = KEEP_OWN;
    if (release_take && own_aborting) begin
      keep = KEEP_ABORT;
    end else if (release_take && release_owner) begin
      keep = KEEP_TO_HOST;
    end
  end

  assign update = flip_take || ((flip_new || flip_refuse) && mark_open) || release_take;

  // page entry write
  assign page_set = flip_take ? !late_sector && (&take_lines)
                              : keep == KEEP_TO_HOST && (&host_lines);
  assign page_set_device = flip_take && !late_sector;
  assign page_set_owner = agent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_hit <= '0;
      pending_any <= 1'b0;
      own_pending <= 1'b0;
      own_pending_claim <= 1'b0;
      pending_take <= 1'b0;
      pending_refuse <= 1'b0;
      pending_late <= 1'b0;
      pending_keep <= KEEP_OWN;
      pending_mark_new <= 1'b0;
      pending_mark_open <= 1'b0;
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        pending_hit[a] <= update && !pt_init && BKH_AGENT_W'(a) == agent;
      end
      pending_any <= update && !pt_init;
      own_pending <= update && !pt_init && next_agent == agent;
      own_pending_claim <= update && !pt_init && next_agent == agent;
      pending_take <= flip_take;
      pending_refuse <= flip_refuse;
      pending_late <= late_sector;
      pending_keep <= keep;
      pending_mark_new <= flip_new;
      pending_mark_open <= mark_open;
    end
  end

  always_ff @(posedge clk) begin
    pending_own <= own;
    pending_taken <= taken;
    pending_aborted <= aborted;
    pending_to_host <= to_host;
    pending_page <= page;
    pending_marks <= marks_base;
    pending_line_bit <= line_bit;
    pending_own_page <= own.page == next_page;
    pending_same_page <= next_same_page;
    pending_same_line <= next_same_line;
    pending_own_line <= (own.lines & next_line_bit) != '0;
    pending_take_line <= (take_lines & next_line_bit) != '0;
    pending_abort_line <= (abort_lines & next_line_bit) != '0;
    pending_host_line_bit <= (host_lines & next_line_bit) != '0;
    pending_own_refused <= (own.refused & next_line_bit) != '0;
    pending_kept_refused <= own_page && (own.refused & next_line_bit) != '0;
    pending_marks_line <= (marks_base & next_line_bit) != '0;
  end

  assign next_same_page = page == next_page;
  assign next_same_line = page_line == next_page_line;

  // D3: the record the decision chose, with the refused marks of a new or refused no-data
  // upgrade
  always_comb begin
    if (pending_take) begin
      pending_base = pending_late ? pending_own : pending_taken;
    end else begin
      unique case (pending_keep)
        KEEP_ABORT: pending_base = pending_aborted;
        KEEP_TO_HOST: pending_base = pending_to_host;
        default: pending_base = pending_own;
      endcase
    end
    pending_record = pending_base;
    if ((pending_mark_new || pending_refuse) && pending_mark_open) begin
      pending_record.page = pending_page;
      pending_record.refused = pending_refuse ? pending_marks | pending_line_bit : pending_marks;
    end
  end

  // the same choice over the claims compared a cycle earlier
  always_comb begin
    if (pending_take && !pending_late) begin
      base_page_match = pending_same_page;
      base_line_match = pending_take_line;
      base_refused_match = pending_kept_refused;
    end else if (!pending_take && pending_keep == KEEP_ABORT) begin
      base_page_match = pending_own_page;
      base_line_match = pending_abort_line;
      base_refused_match = pending_own_refused;
    end else if (!pending_take && pending_keep == KEEP_TO_HOST) begin
      base_page_match = pending_same_page;
      base_line_match = pending_host_line_bit;
      base_refused_match = pending_kept_refused;
    end else begin
      base_page_match = pending_own_page;
      base_line_match = pending_own_line;
      base_refused_match = pending_own_refused;
    end
  end

  assign pending_override = (pending_mark_new || pending_refuse) && pending_mark_open;
  assign pending_page_match = pending_override ? pending_same_page : base_page_match;
  assign pending_line_match = base_line_match;
  assign pending_refused_match = pending_override ?
      pending_marks_line || (pending_refuse && pending_same_line) : base_refused_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else begin
      records <= records_next;
    end
  end

`ifndef SYNTHESIS
  logic pending;
  assign pending = |pending_hit;

  a_one_update :
  assert property (@(posedge clk) disable iff (!rst_n) !(flip_take && release_take));
  a_flip_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) flip_take |-> flip_free);
  a_served_or_refused :
  assert property (@(posedge clk) disable iff (!rst_n) !(flip_take && flip_refuse));
  a_refused_line_not_taken :
  assert property (@(posedge clk) disable iff (!rst_n) flip_take && !flip_new |-> !refused_before);
  a_agent_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      flip_take || flip_new || flip_refuse || release_take |-> 32'(agent) < AGENTS);
  a_pending_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> !(pending_take && pending_refuse));
  a_pending_keep_known :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> pending_keep != 2'd3);
  // the claims compared in D1 are those of the record that D3 writes
  a_pending_claims :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      next_load
  ) && pending_any |-> pending_page_match == (pending_record.page == page) &&
      pending_line_match == ((pending_record.lines & line_bit) != '0) &&
      pending_refused_match == ((pending_record.refused & line_bit) != '0));
  a_pending_any :
  assert property (@(posedge clk) disable iff (!rst_n) pending_any == (|pending_hit));
  a_own_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(agent) < AGENTS |-> own_pending == pending_hit[agent] && own_pending_claim == own_pending);
  a_pending_one_agent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pending_hit));

  // a line is granted to at most one flip to device
  for (genvar a = 0; a < AGENTS; a++) begin : g_exclusive
    for (genvar b = a + 1; b < AGENTS; b++) begin : g_pairs
      a_lines_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          records[a].busy && records[b].busy && records[a].direction == TO_DEVICE &&
          records[b].direction == TO_DEVICE && records[a].page == records[b].page
          |-> (records[a].lines & records[b].lines) == '0);
    end
  end
`endif

endmodule
