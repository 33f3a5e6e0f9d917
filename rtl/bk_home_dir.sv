module bk_home_dir
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // new requests and write-backs per agent
    input  logic     [CFG.agents-1:0] new_valid,
    output logic     [CFG.agents-1:0] new_ready,
    input  bkh_req_t                  new_req  [CFG.agents],
    input  logic     [CFG.agents-1:0] wb_valid,
    output logic     [CFG.agents-1:0] wb_ready,
    input  bkh_wb_t                   wb       [CFG.agents],

    // woken requests and snoop outcomes from the tables
    input  logic    wake_valid,
    output logic    wake_ready,
    input  bkh_op_t wake,
    input  logic    snpres_valid,
    output logic    snpres_ready,
    input  bkh_op_t snpres,

    // line match, answered one cycle later
    output logic       [BKH_LINE_W-1:0] match_line,
    input  bkh_match_t                  match,

    // free entries of the tables
    input logic [BKH_ENTRY_W-1:0] free_txns,
    input logic [BKH_ENTRY_W-1:0] free_evicts,
    input logic [BKH_ENTRY_W-1:0] free_wbs,
    input logic [BKH_ENTRY_W-1:0] free_txn_entry,
    input logic [BKH_ENTRY_W-1:0] free_evict_entry,
    input logic [BKH_ENTRY_W-1:0] free_wb_entry,
    input logic                   entry_waiting,

    // decision in D3
    output logic         cmd_valid,
    output bkh_dir_cmd_t cmd,

    // registers
    input logic [BKH_BASE_W-1:0] window_base,
    input logic                  pt_init,
    input logic                  init_done,

    output bkh_evt_t evt,
    output logic     err_valid,
    output bkh_err_t err
);

  localparam int unsigned AGENTS = CFG.agents;
  localparam int unsigned SETS = CFG.sf_sets;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned ROW_W = CFG.sf_ways * (1 + BKH_WLINE_W - SET_W +
      BKH_SECTORS * (AGENTS + 1)) + CFG.sf_ways - 1;
  localparam int unsigned PAGES_PER_WORD = 32;
  localparam int unsigned PT_ENTRY_W = 1 + BKH_AGENT_W;
  localparam int unsigned WORD_W = PAGES_PER_WORD * PT_ENTRY_W;
  localparam int unsigned SLOT_W = $clog2(PAGES_PER_WORD);
  localparam int unsigned PAGE_INDEX_W = $clog2(CFG.pages);
  localparam int unsigned WORD_ADDR_W = PAGE_INDEX_W - SLOT_W;

  typedef struct packed {
    logic                   device;
    logic [BKH_AGENT_W-1:0] owner;
  } pt_entry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BKH_LINE_W-1:0] op_line(input bkh_op_t op);
    unique case (op.kind)
      BKH_OP_WB: return op.wb.line;
      BKH_OP_SNPRES: return op.snp.line;
      default: return op.req.line;
    endcase
  endfunction

  function automatic logic [AGENTS-1:0] op_agent(input bkh_op_t op);
    unique case (op.kind)
      BKH_OP_WB: return AGENTS'(1) << op.wb.agent;
      BKH_OP_SNPRES: return AGENTS'(1) << op.snp.agent;
      default: return AGENTS'(1) << op.req.agent;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PAGE_INDEX_W-1:0] page_index(input logic [BKH_LINE_W-1:0] line);
    return PAGE_INDEX_W'(bkh_page(line));
  endfunction

  function automatic pt_entry_t slot_entry(input logic [WORD_W-1:0] word,
                                           input logic [PAGES_PER_WORD-1:0] slot_select);
    pt_entry_t entry;
    entry = '0;
    for (int k = 0; k < PAGES_PER_WORD; k++) begin
      if (slot_select[k]) begin
        entry = entry | pt_entry_t'(word[k*PT_ENTRY_W+:PT_ENTRY_W]);
      end
    end
    return entry;
  endfunction

  // D0
  logic                              pick_valid;
  bkh_op_t                           pick_op;
  logic         [    BKH_LINE_W-1:0] pick_line;
  logic         [   WORD_ADDR_W-1:0] pick_word_addr;
  logic                              pick_enable;
  logic                              filter_ready;
  logic                              new_enable;
  logic                              wb_enable;
  logic         [               1:0] reqs_ahead;
  logic         [               1:0] wbs_ahead;

  // D1
  logic                              d1_valid;
  bkh_op_t                           d1_op;
  logic         [    BKH_LINE_W-1:0] d1_line;
  logic         [   WORD_ADDR_W-1:0] d1_word_addr;
  logic         [        SLOT_W-1:0] d1_slot;
  logic         [         ROW_W-1:0] ram_row;
  logic         [        WORD_W-1:0] ram_word;

  // D2
  logic                              d2_valid;
  bkh_op_t                           d2_op;
  logic         [    BKH_LINE_W-1:0] d2_line;
  logic         [        AGENTS-1:0] d2_me;
  logic         [PAGES_PER_WORD-1:0] d2_slot_select;
  pt_entry_t                         d2_page_read;
  logic         [         ROW_W-1:0] d2_row_read;
  logic         [        WORD_W-1:0] d2_word_read;
  bkh_match_t                        d2_match_read;
  logic         [         ROW_W-1:0] d2_row;
  logic         [        WORD_W-1:0] d2_word;
  bkh_match_t                        d2_match;
  logic         [               1:0] d2_row_forwarded;
  logic         [               1:0] d2_row_select;
  logic         [               1:0] d2_same_line;
  logic         [               1:0] d2_same_set;
  logic         [               1:0] d2_same_word;
  logic         [  PAGE_INDEX_W-1:0] d2_page_index;
  logic         [   WORD_ADDR_W-1:0] d2_word_addr;
  logic         [        SLOT_W-1:0] d2_slot;
  pt_entry_t                         d2_page;
  logic                              owned;
  logic                              self_owned;
  logic                              flip_free;
  logic                              release_owner;
  logic                              refused_before;
  logic                              flip_take;
  logic                              flip_new;
  logic                              flip_refuse;
  logic                              release_take;
  logic                              page_set;
  logic                              page_set_device;
  logic         [   BKH_AGENT_W-1:0] page_set_owner;
  logic         [        WORD_W-1:0] word_next;
  logic                              txn_free;
  logic                              evict_free;
  logic                              wb_free;
  bkh_dir_cmd_t                      decided;
  logic                              row_write_next;
  logic         [         ROW_W-1:0] row_next;
  logic                              err_valid_next;
  bkh_err_t                          err_next;
  bkh_evt_t                          evt_next;

  // D3
  logic                              d3_valid;
  bkh_dir_cmd_t                      d3_cmd;
  logic         [   BKH_WLINE_W-1:0] d3_line;
  logic                              d3_row_write;
  logic         [         ROW_W-1:0] d3_row;
  logic                              d3_word_write;
  logic         [   WORD_ADDR_W-1:0] d3_word_addr;
  logic         [        WORD_W-1:0] d3_word;
  logic                              d3_new_txn;
  logic                              d3_new_wb;
  logic         [   BKH_ENTRY_W-1:0] d3_txn_entry;

  // D4, kept for forwarding only
  logic                              d4_valid;
  bkh_dir_cmd_t                      d4_cmd;
  logic         [         ROW_W-1:0] d4_row;
  logic                              d4_word_write;
  logic         [        WORD_W-1:0] d4_word;
  logic         [   BKH_ENTRY_W-1:0] d4_txn_entry;
  logic         [   BKH_ENTRY_W-1:0] d4_evict_entry;
  logic         [   BKH_ENTRY_W-1:0] d4_wb_entry;

  // requests and write-backs already in the pipe, against the free entries
  always_comb begin
    reqs_ahead = '0;
    wbs_ahead  = '0;
    if (d1_valid && d1_op.kind == BKH_OP_REQ) reqs_ahead = reqs_ahead + 2'd1;
    if (d2_valid && d2_op.kind == BKH_OP_REQ) reqs_ahead = reqs_ahead + 2'd1;
    if (d3_valid && d3_cmd.op.kind == BKH_OP_REQ) reqs_ahead = reqs_ahead + 2'd1;
    if (d1_valid && d1_op.kind == BKH_OP_WB) wbs_ahead = wbs_ahead + 2'd1;
    if (d2_valid && d2_op.kind == BKH_OP_WB) wbs_ahead = wbs_ahead + 2'd1;
    if (d3_valid && d3_cmd.op.kind == BKH_OP_WB) wbs_ahead = wbs_ahead + 2'd1;
  end

  // new requests hold back while an older one waits for an entry, so they never need to wait for one
  assign pick_enable = init_done && filter_ready && !pt_init && !d3_word_write;
  assign new_enable = !entry_waiting && free_txns > BKH_ENTRY_W'(reqs_ahead) &&
      free_evicts > BKH_ENTRY_W'(reqs_ahead);
  assign wb_enable = free_wbs > BKH_ENTRY_W'(wbs_ahead);

  // D0: pick
  bk_home_dir_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .snpres_valid(snpres_valid),
      .snpres_ready(snpres_ready),
      .snpres      (snpres),
      .wake_valid  (wake_valid),
      .wake_ready  (wake_ready),
      .wake        (wake),
      .wb_valid    (wb_valid),
      .wb_ready    (wb_ready),
      .wb          (wb),
      .new_valid   (new_valid),
      .new_ready   (new_ready),
      .new_req     (new_req),
      .enable      (pick_enable),
      .enable_wb   (wb_enable),
      .enable_new  (new_enable),
      .bank_busy   (d3_valid),
      .busy_bank   (d3_cmd.set[1:0]),
      .pick_valid  (pick_valid),
      .pick_op     (pick_op)
  );

  assign pick_line = op_line(pick_op);
  assign match_line = pick_line;
  assign pick_word_addr = WORD_ADDR_W'(page_index(pick_line) >> SLOT_W);

  // filter and page reads
  bk_home_sf_banks #(
      .SETS (SETS),
      .WIDTH(ROW_W)
  ) u_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (filter_ready),
      .read_enable (pick_valid),
      .read_set    (pick_line[SET_W-1:0]),
      .read_row    (ram_row),
      .write_enable(d3_valid && d3_row_write),
      .write_set   (d3_cmd.set[SET_W-1:0]),
      .write_row   (d3_row)
  );

  bk_home_dir_page #(
      .CFG           (CFG),
      .PAGES_PER_WORD(PAGES_PER_WORD),
      .WORD_W        (WORD_W)
  ) u_page (
      .clk         (clk),
      .rst_n       (rst_n),
      .pt_init     (pt_init),
      .read_enable (pick_valid),
      .read_addr   (pick_word_addr),
      .read_word   (ram_word),
      .write_enable(d3_valid && d3_word_write && !pt_init),
      .write_addr  (d3_word_addr),
      .write_word  (d3_word)
  );

  // D1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
    end else begin
      d1_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      d1_op <= pick_op;
    end
  end

  assign d1_line = op_line(d1_op);
  assign d1_word_addr = WORD_ADDR_W'(page_index(d1_line) >> SLOT_W);
  assign d1_slot = SLOT_W'(page_index(d1_line));

  // D2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid <= 1'b0;
    end else begin
      d2_valid <= d1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (d1_valid) begin
      d2_op <= d1_op;
      d2_row_read <= ram_row;
      d2_word_read <= ram_word;
      d2_match_read <= match;
      d2_line <= d1_line;
      d2_me <= op_agent(d1_op);
      d2_slot_select <= PAGES_PER_WORD'(1) << d1_slot;
      d2_page_read <= pt_entry_t'(ram_word[d1_slot*PT_ENTRY_W+:PT_ENTRY_W]);
      // the operations now in D2 and D3 are in D3 and D4 when this one is decided
      d2_same_line <= {
        d3_line == d1_line[BKH_WLINE_W-1:0], d2_line[BKH_WLINE_W-1:0] == d1_line[BKH_WLINE_W-1:0]
      };
      d2_same_set <= {
        d3_cmd.set[SET_W-1:0] == d1_line[SET_W-1:0], d2_line[SET_W-1:0] == d1_line[SET_W-1:0]
      };
      d2_same_word <= {d3_word_addr == d1_word_addr, d2_word_addr == d1_word_addr};
      d2_row_select <= {
        d3_valid && d3_row_write && d3_cmd.set[SET_W-1:0] == d1_line[SET_W-1:0],
        d2_valid && row_write_next && d2_line[SET_W-1:0] == d1_line[SET_W-1:0]
      };
    end
  end

  assign d2_page_index = page_index(d2_line);
  assign d2_word_addr = d2_page_index[PAGE_INDEX_W-1:SLOT_W];
  assign d2_slot = d2_page_index[SLOT_W-1:0];

  bk_home_dir_fwd #(
      .ROW_W (ROW_W),
      .WORD_W(WORD_W)
  ) u_fwd (
      .line             (d2_line[BKH_WLINE_W-1:0]),
      .row_read         (d2_row_read),
      .word_read        (d2_word_read),
      .match_read       (d2_match_read),
      .older_valid      ({d4_valid, d3_valid}),
      .older_same_line  (d2_same_line),
      .older_same_set   (d2_same_set),
      .older_same_word  (d2_same_word),
      .older_cmd        ('{d3_cmd, d4_cmd}),
      .older_row_select (d2_row_select),
      .older_row        ({d4_row, d3_row}),
      .older_word_write ({d4_word_write, d3_word_write}),
      .older_word       ({d4_word, d3_word}),
      .older_txn_entry  ({d4_txn_entry, d3_txn_entry}),
      .older_evict_entry({d4_evict_entry, free_evict_entry}),
      .older_wb_entry   ({d4_wb_entry, free_wb_entry}),
      .row              (d2_row),
      .word             (d2_word),
      .match            (d2_match),
      .row_hit          (d2_row_forwarded)
  );

  // page entry taken from each word by the slot decoded in D1, then forwarded like the word
  always_comb begin
    if (d3_word_write && d2_same_word[0]) begin
      d2_page = slot_entry(d3_word, d2_slot_select);
    end else if (d4_word_write && d2_same_word[1]) begin
      d2_page = slot_entry(d4_word, d2_slot_select);
    end else begin
      d2_page = d2_page_read;
    end
  end

  // flip records
  bk_home_dir_flip #(
      .CFG(CFG)
  ) u_flip (
      .clk            (clk),
      .rst_n          (rst_n),
      .pt_init        (pt_init),
      .next_load      (d1_valid),
      .next_agent     (d1_op.req.agent),
      .next_page      (bkh_page(d1_line)),
      .next_page_line (d1_line[3:0]),
      .agent          (d2_op.req.agent),
      .page           (bkh_page(d2_line)),
      .page_line      (d2_line[3:0]),
      .page_device    (d2_page.device),
      .page_owner     (d2_page.owner),
      .owned          (owned),
      .self_owned     (self_owned),
      .flip_free      (flip_free),
      .release_owner  (release_owner),
      .refused_before (refused_before),
      .flip_take      (flip_take),
      .flip_new       (flip_new),
      .flip_refuse    (flip_refuse),
      .release_take   (release_take),
      .page_set       (page_set),
      .page_set_device(page_set_device),
      .page_set_owner (page_set_owner)
  );

  always_comb begin
    word_next = d2_word;
    word_next[d2_slot*PT_ENTRY_W+:PT_ENTRY_W] = {page_set_device, page_set_owner};
  end

  // entries left once the command in D3 has taken its own
  assign txn_free = free_txns > BKH_ENTRY_W'(d3_new_txn);
  assign evict_free = free_evicts > BKH_ENTRY_W'(d3_valid && d3_cmd.evict);
  assign wb_free = free_wbs > BKH_ENTRY_W'(d3_new_wb);

  // D2: decision
  bk_home_dir_decide #(
      .CFG  (CFG),
      .ROW_W(ROW_W)
  ) u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid         (d2_valid),
      .op            (d2_op),
      .line          (d2_line),
      .me            (d2_me),
      .row           (d2_row),
      .row_choices   ({d2_row_read, d4_row, d3_row}),
      .row_select    (d2_row_select),
      .match         (d2_match),
      .window_base   (window_base),
      .txn_free      (txn_free),
      .evict_free    (evict_free),
      .wb_free       (wb_free),
      .entry_waiting (entry_waiting),
      .owned         (owned),
      .self_owned    (self_owned),
      .flip_free     (flip_free),
      .release_owner (release_owner),
      .refused_before(refused_before),
      .flip_take     (flip_take),
      .flip_new      (flip_new),
      .flip_refuse   (flip_refuse),
      .release_take  (release_take),
      .cmd           (decided),
      .row_write     (row_write_next),
      .row_next      (row_next),
      .err_valid     (err_valid_next),
      .err           (err_next),
      .evt           (evt_next)
  );

  // D3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid <= 1'b0;
      d3_row_write <= 1'b0;
      d3_word_write <= 1'b0;
      err_valid <= 1'b0;
      evt <= '0;
    end else begin
      d3_valid <= d2_valid;
      d3_row_write <= d2_valid && row_write_next;
      d3_word_write <= d2_valid && page_set;
      err_valid <= d2_valid && err_valid_next;
      evt <= d2_valid ? evt_next : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (d2_valid) begin
      d3_cmd <= decided;
      d3_row <= row_next;
      d3_word_addr <= d2_word_addr;
      d3_word <= word_next;
      err <= err_next;
    end
  end

  assign d3_line = BKH_WLINE_W'(op_line(d3_cmd.op));

  assign cmd_valid = d3_valid;
  assign cmd = d3_cmd;

  // entries that the command in D3 takes
  assign d3_new_txn = d3_valid && d3_cmd.action == BKH_DO_REQ && !d3_cmd.use_existing &&
      (|(d3_cmd.serve | d3_cmd.error_grant));
  assign d3_new_wb = d3_valid && d3_cmd.action == BKH_DO_WB_ENTRY;
  assign d3_txn_entry = d3_cmd.use_existing ? d3_cmd.entry : free_txn_entry;

  // D4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d4_valid <= 1'b0;
      d4_word_write <= 1'b0;
    end else begin
      d4_valid <= d3_valid;
      d4_word_write <= d3_valid && d3_word_write && !pt_init;
    end
  end

  always_ff @(posedge clk) begin
    if (d3_valid) begin
      d4_cmd <= d3_cmd;
      d4_row <= d3_row;
      d4_word <= d3_word;
      d4_txn_entry <= d3_txn_entry;
      d4_evict_entry <= free_evict_entry;
      d4_wb_entry <= free_wb_entry;
    end
  end

`ifndef SYNTHESIS
  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid |-> !$isunknown(cmd.action));
  a_no_pick_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> init_done && !pt_init);
  a_new_txn_room :
  assert property (@(posedge clk) disable iff (!rst_n) d3_new_txn |-> free_txns != '0);
  a_new_evict_room :
  assert property (@(posedge clk) disable iff (!rst_n) d3_valid && d3_cmd.evict |-> free_evicts != '0);
  a_new_wb_room :
  assert property (@(posedge clk) disable iff (!rst_n) d3_new_wb |-> free_wbs != '0);
  a_no_page_pick_while_written :
  assert property (@(posedge clk) disable iff (!rst_n) d3_word_write |-> !pick_valid);

  // forwarding takes the newest row: one that D3 and D4 both wrote comes from D3
  a_forward_newest :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_valid && d2_row_forwarded[0] |-> d2_row == d3_row);
  a_forward_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_valid && (d2_row_forwarded != '0) |->
      (d2_row_forwarded[0] ? d3_cmd.set : d4_cmd.set) == BKH_SET_W'(d2_line[SET_W-1:0]));
  // an operation three ahead never wrote the set that a younger one read in the same cycle
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      d3_valid && d3_row_write && pick_valid |-> d3_cmd.set[1:0] != pick_line[1:0]);
  // one operation per stage
  a_line_registered :
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid |-> d2_line == op_line(
      d2_op
  ) && d2_me == op_agent(
      d2_op
  ));
  a_page_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_valid |-> d2_page == pt_entry_t'(d2_word[d2_slot*PT_ENTRY_W+:PT_ENTRY_W]));
  a_stage_order :
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid |-> $past(d1_valid));
  a_stage_order_d3 :
  assert property (@(posedge clk) disable iff (!rst_n) d3_valid |-> $past(d2_valid));
`endif

endmodule
