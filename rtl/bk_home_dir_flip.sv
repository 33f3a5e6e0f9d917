module bk_home_dir_flip
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    input logic pt_init,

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
    KEEP   = 2'd0,
    TAKE   = 2'd1,
    REFUSE = 2'd2
  } outcome_e;

  localparam int unsigned OUTCOMES = 3;

  record_t                      records        [  AGENTS];
  record_t                      current        [  AGENTS];
  record_t                      own;
  record_t                      taken;
  record_t                      kept;
  logic    [BKH_PAGE_LINES-1:0] line_bit;
  logic    [        AGENTS-1:0] granted_here;
  logic                         released_here;
  logic                         own_to_device;
  logic                         own_to_host;
  logic                         own_aborting;
  logic                         own_page;
  logic                         late_sector;
  logic                         mark_open;
  logic    [BKH_PAGE_LINES-1:0] take_lines;
  logic    [BKH_PAGE_LINES-1:0] lines_next;
  logic    [BKH_PAGE_LINES-1:0] marks_base;
  logic                         take_page_set;
  logic                         keep_page_set;
  record_t                      choice         [OUTCOMES];
  logic    [      OUTCOMES-1:0] choice_mark;
  logic    [BKH_PAGE_LINES-1:0] choice_marks   [OUTCOMES];
  logic    [      OUTCOMES-1:0] choice_write;
  logic                         update;

  // update of D2, written in D3
  logic                         pending;
  logic                         pending_take;
  logic                         pending_refuse;
  logic    [   BKH_AGENT_W-1:0] pending_agent;
  record_t                      pending_choice [OUTCOMES];
  record_t                      pending_record;

  // records as the update in D3 leaves them
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      current[a] = (pending && BKH_AGENT_W'(a) == pending_agent) ? pending_record : records[a];
    end
  end

  assign line_bit = BKH_PAGE_LINES'(1) << page_line;
  always_comb begin
    own = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == agent) begin
        own = current[a];
      end
    end
  end

  // lines held by a flip to device, the agent's own included
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      granted_here[a] = current[a].busy && current[a].direction == TO_DEVICE &&
          current[a].page == page && (current[a].lines & line_bit) != '0;
    end
  end

  // lines already handed back by the owner of a device page
  always_comb begin
    released_here = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == page_owner && current[a].busy && current[a].direction == TO_HOST &&
          current[a].page == page && (current[a].lines & line_bit) != '0) begin
        released_here = 1'b1;
      end
    end
  end

  assign owned = (|granted_here) || (page_device && !released_here);

  assign own_to_device = own.busy && own.direction == TO_DEVICE && own.page == page;
  assign own_to_host = own.busy && own.direction == TO_HOST && own.page == page;
  assign own_aborting = own_to_device && (own.lines & line_bit) != '0;
  assign flip_free = !own.busy || own_to_device;
  assign self_owned = own_aborting || (page_device && page_owner == agent);
  assign release_owner = (page_device && page_owner == agent && (!own.busy || own_to_host)) ||
      own_aborting;

  // a line stays with the agent that took it first, so the later sectors of a refused
  // no-data upgrade are refused even after the owner has released the line
  assign own_page = own.page == page;
  assign refused_before = own_page && (own.refused & line_bit) != '0;
  assign late_sector = page_device && page_owner == agent;
  assign mark_open = !own.busy || own_page;
  assign marks_base = (own_page ? own.refused : '0) & ~(flip_new ? line_bit : '0);

  // record after a served sector of a no-data upgrade
  always_comb begin
    taken = own;
    take_lines = (own_to_device ? own.lines : '0) | line_bit;
    take_page_set = 1'b0;
    if (!late_sector) begin
      taken.busy = !(&take_lines);
      taken.direction = TO_DEVICE;
      taken.page = page;
      taken.lines = take_lines;
      take_page_set = &take_lines;
    end
  end

  // record after anything else
  always_comb begin
    kept = own;
    lines_next = '0;
    keep_page_set = 1'b0;
    if (release_take && own_aborting) begin
      lines_next = own.lines & ~line_bit;
      kept.busy  = |lines_next;
      kept.lines = lines_next;
    end else if (release_take && release_owner) begin
      lines_next = (own_to_host ? own.lines : '0) | line_bit;
      kept.busy = !(&lines_next);
      kept.direction = TO_HOST;
      kept.page = page;
      kept.lines = lines_next;
      keep_page_set = &lines_next;
    end
  end

  // one record per outcome of the decision, so that the decision only picks one in D3
  assign choice_mark[TAKE] = flip_new && mark_open;
  assign choice_mark[KEEP] = flip_new && mark_open;
  assign choice_mark[REFUSE] = mark_open;
  assign choice_marks[TAKE] = marks_base;
  assign choice_marks[KEEP] = marks_base;
  assign choice_marks[REFUSE] = marks_base | line_bit;

  always_comb begin
    for (int o = 0; o < OUTCOMES; o++) begin
      choice[o] = (o == int'(TAKE)) ? taken : kept;
      if (choice[o].page != own.page) begin
        choice[o].refused = '0;
      end
      if (choice_mark[o]) begin
        choice[o].page = page;
        choice[o].refused = choice_marks[o];
      end
    end
  end

  assign choice_write[TAKE] = 1'b1;
  assign choice_write[KEEP] = (flip_new && mark_open) || release_take;
  assign choice_write[REFUSE] = mark_open || release_take;

  assign update = flip_take ? choice_write[TAKE]
                            : (flip_refuse ? choice_write[REFUSE] : choice_write[KEEP]);

  // page entry write
  assign page_set = flip_take ? take_page_set : keep_page_set;
  assign page_set_device = flip_take && !late_sector;
  assign page_set_owner = agent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= 1'b0;
      pending_take <= 1'b0;
      pending_refuse <= 1'b0;
      pending_agent <= '0;
    end else begin
      pending <= update && !pt_init;
      pending_take <= flip_take;
      pending_refuse <= flip_refuse;
      pending_agent <= agent;
    end
  end

  always_ff @(posedge clk) begin
    for (int o = 0; o < OUTCOMES; o++) begin
      pending_choice[o] <= choice[o];
    end
  end

  assign pending_record = pending_take ? pending_choice[TAKE]
                                       : (pending_refuse ? pending_choice[REFUSE] : pending_choice[KEEP]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else if (pt_init) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else if (pending) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (BKH_AGENT_W'(a) == pending_agent) begin
          records[a] <= pending_record;
        end
      end
    end
  end

`ifndef SYNTHESIS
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
  a_pending_agent_range :
  assert property (@(posedge clk) disable iff (!rst_n) pending |-> 32'(pending_agent) < AGENTS);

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
