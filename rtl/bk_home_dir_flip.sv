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

    // record updates at the end of D2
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

  record_t                      records       [AGENTS];
  record_t                      own;
  record_t                      own_next;
  logic    [BKH_PAGE_LINES-1:0] line_bit;
  logic    [        AGENTS-1:0] granted_here;
  logic                         released_here;
  logic                         own_to_device;
  logic                         own_to_host;
  logic                         own_aborting;
  logic                         own_page;
  logic                         late_sector;
  logic                         mark_write;
  logic    [BKH_PAGE_LINES-1:0] lines_next;
  logic    [BKH_PAGE_LINES-1:0] marks_next;

  assign line_bit = BKH_PAGE_LINES'(1) << page_line;
  always_comb begin
    own = '0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == agent) begin
        own = records[a];
      end
    end
  end

  // lines held by a flip to device, the agent's own included
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      granted_here[a] = records[a].busy && records[a].direction == TO_DEVICE &&
          records[a].page == page && (records[a].lines & line_bit) != '0;
    end
  end

  // lines already handed back by the owner of a device page
  always_comb begin
    released_here = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == page_owner && records[a].busy && records[a].direction == TO_HOST &&
          records[a].page == page && (records[a].lines & line_bit) != '0) begin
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
  assign mark_write = (flip_new || flip_refuse) && (!own.busy || own_page);

  always_comb begin
    marks_next = own_page ? own.refused : '0;
    if (flip_new) begin
      marks_next = marks_next & ~line_bit;
    end
    if (flip_refuse) begin
      marks_next = marks_next | line_bit;
    end
  end

  // next state of the operation's own record
  always_comb begin
    own_next = own;
    lines_next = '0;
    page_set = 1'b0;
    page_set_device = 1'b0;
    page_set_owner = agent;
    if (flip_take && late_sector) begin
      // a late sector of a flip that has already given the page to its agent
    end else if (flip_take) begin
      lines_next = (own_to_device ? own.lines : '0) | line_bit;
      own_next.busy = !(&lines_next);
      own_next.direction = TO_DEVICE;
      own_next.page = page;
      own_next.lines = lines_next;
      page_set = &lines_next;
      page_set_device = 1'b1;
    end else if (release_take && own_aborting) begin
      lines_next = own.lines & ~line_bit;
      own_next.busy = |lines_next;
      own_next.lines = lines_next;
    end else if (release_take && release_owner) begin
      lines_next = (own_to_host ? own.lines : '0) | line_bit;
      own_next.busy = !(&lines_next);
      own_next.direction = TO_HOST;
      own_next.page = page;
      own_next.lines = lines_next;
      page_set = &lines_next;
    end

    if (own_next.page != own.page) begin
      own_next.refused = '0;
    end
    if (mark_write) begin
      own_next.page = page;
      own_next.refused = marks_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else if (pt_init) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else if (flip_take || mark_write || release_take) begin
      for (int a = 0; a < AGENTS; a++) begin
        if (BKH_AGENT_W'(a) == agent) begin
          records[a] <= own_next;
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
