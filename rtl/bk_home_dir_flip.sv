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
    KEEP_OWN     = 2'd0,
    KEEP_ABORT   = 2'd1,
    KEEP_TO_HOST = 2'd2
  } keep_e;

  record_t                      records             [AGENTS];
  record_t                      own_stored;
  logic                         own_pending;
  logic                         pending_device_line;
  logic                         pending_host_line;
  record_t                      own;
  record_t                      taken;
  record_t                      aborted;
  record_t                      to_host;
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
  logic    [BKH_PAGE_LINES-1:0] abort_lines;
  logic    [BKH_PAGE_LINES-1:0] host_lines;
  logic    [BKH_PAGE_LINES-1:0] marks_base;
  keep_e                        keep;
  logic                         update;

  // update of D2, written in D3 by the outcome of the decision
  logic    [        AGENTS-1:0] pending_hit;
  logic                         pending_take;
  logic                         pending_refuse;
  logic                         pending_late;
  keep_e                        pending_keep;
  record_t                      pending_own;
  record_t                      pending_taken;
  record_t                      pending_aborted;
  record_t                      pending_to_host;
  logic    [    BKH_PAGE_W-1:0] pending_page;
  logic                         pending_mark_new;
  logic                         pending_mark_open;
  logic    [BKH_PAGE_LINES-1:0] pending_marks;
  logic    [BKH_PAGE_LINES-1:0] pending_line_bit;
  record_t                      pending_base;
  record_t                      pending_record;

  assign line_bit = BKH_PAGE_LINES'(1) << page_line;

  // The records are read as the write in D3 leaves them. The written record is checked on its
  // own and chosen per agent by a registered select, to keep the write's decode off D2.
  always_comb begin
    own_stored  = '0;
    own_pending = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == agent) begin
        own_stored  = records[a];
        own_pending = pending_hit[a];
      end
    end
  end

  assign own = own_pending ? pending_record : own_stored;

  assign pending_device_line = pending_record.busy && pending_record.direction == TO_DEVICE &&
      pending_record.page == page && (pending_record.lines & line_bit) != '0;
  assign pending_host_line = pending_record.busy && pending_record.direction == TO_HOST &&
      pending_record.page == page && (pending_record.lines & line_bit) != '0;

  // lines held by a flip to device, the agent's own included
  always_comb begin
    for (int a = 0; a < AGENTS; a++) begin
      granted_here[a] = pending_hit[a] ? pending_device_line
          : records[a].busy && records[a].direction == TO_DEVICE && records[a].page == page &&
            (records[a].lines & line_bit) != '0;
    end
  end

  // lines already handed back by the owner of a device page
  always_comb begin
    released_here = 1'b0;
    for (int a = 0; a < AGENTS; a++) begin
      if (BKH_AGENT_W'(a) == page_owner) begin
        released_here = pending_hit[a] ? pending_host_line
            : records[a].busy && records[a].direction == TO_HOST && records[a].page == page &&
              (records[a].lines & line_bit) != '0;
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
  end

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else if (pt_init) begin
      for (int a = 0; a < AGENTS; a++) begin
        records[a] <= '0;
      end
    end else begin
      for (int a = 0; a < AGENTS; a++) begin
        if (pending_hit[a]) begin
          records[a] <= pending_record;
        end
      end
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
