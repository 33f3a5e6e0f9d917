module bk_home_dir_fwd
  import bk_home_pkg::*;
#(
    parameter int unsigned ROW_W  = 399,
    parameter int unsigned WORD_W = 160
) (
    // operation in D2 and what it read
    input logic       [BKH_WLINE_W-1:0] line,
    input logic       [      ROW_W-1:0] row_read,
    input logic       [     WORD_W-1:0] word_read,
    input bkh_match_t                   match_read,

    // the two older operations, D3 first, with their line, set and page word compared in D1
    input logic         [1:0]                  older_valid,
    input logic         [1:0]                  older_same_line,
    input logic         [1:0]                  older_same_set,
    input logic         [1:0]                  older_same_word,
    input bkh_dir_cmd_t                        older_cmd        [2],
    input logic         [1:0]                  older_row_select,
    input logic         [1:0][      ROW_W-1:0] older_row,
    input logic         [1:0]                  older_word_write,
    input logic         [1:0][     WORD_W-1:0] older_word,
    input logic         [1:0][BKH_ENTRY_W-1:0] older_txn_entry,
    input logic         [1:0][BKH_ENTRY_W-1:0] older_evict_entry,
    input logic         [1:0][BKH_ENTRY_W-1:0] older_wb_entry,

    output logic       [ ROW_W-1:0] row,
    output logic       [WORD_W-1:0] word,
    output bkh_match_t              match,
    output logic       [       1:0] row_hit
);

  // sectors an older command made busy, as the tables will report them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bkh_match_t apply(
      input bkh_match_t earlier, input logic [BKH_WLINE_W-1:0] own_line, input logic valid,
      input logic same_line, input logic same_set, input bkh_dir_cmd_t command,
      input logic [BKH_ENTRY_W-1:0] txn_entry, input logic [BKH_ENTRY_W-1:0] evict_entry,
      input logic [BKH_ENTRY_W-1:0] wb_entry);
    bkh_match_t later;
    logic [BKH_SECTORS-1:0] used;
    later = earlier;
    used  = command.serve | command.error_grant;
    if (valid && command.action == BKH_DO_REQ && command.wait_way && same_set) begin
      later.way_waiting = 1'b1;
    end
    if (valid && command.action == BKH_DO_REQ && !command.wait_way && !command.wait_entry) begin
      if (same_line && (|used)) begin
        later.txn_hit   = 1'b1;
        later.txn_entry = txn_entry;
        for (int s = 0; s < BKH_SECTORS; s++) begin
          if (used[s]) begin
            later.busy[s] = 1'b1;
            later.holder[s] = txn_entry;
            later.handed[s] = 1'b0;
            later.wb_from[s] = command.snoop_agents[s];
          end
        end
      end
      if (same_set && (|used)) begin
        later.way_open[command.way] = 1'b1;
      end

      if (command.evict && command.evict_line[BKH_WLINE_W-1:0] == own_line) begin
        for (int s = 0; s < BKH_SECTORS; s++) begin
          later.busy[s] = 1'b1;
          later.holder[s] = evict_entry;
          later.handed[s] = 1'b0;
          later.wb_from[s] = command.evict_holders[s];
        end
      end
    end
    // An awaited sector stays busy under wait_on even if that entry has ended, because the tables
    // then give the sector to another entry until the write's B. A request told to wait on an
    // ended entry is woken at once.
    if (valid && (command.action == BKH_DO_WB_ENTRY || command.action == BKH_DO_WB_TO) &&
        same_line) begin
      for (int s = 0; s < BKH_SECTORS; s++) begin
        if (command.serve[s]) begin
          later.busy[s] = 1'b1;
          later.holder[s] = wb_entry;
          later.wb_from[s] = '0;
        end else if (command.wait_sector[s]) begin
          later.busy[s]   = 1'b1;
          later.holder[s] = command.wait_on[s];
        end
      end
    end
    if (valid && command.action == BKH_DO_WB_ENTRY && same_set) begin
      later.way_open[command.way] = 1'b1;
    end
    return later;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic       [BKH_WLINE_W-1:0] own_line;
  bkh_match_t                   later_older;

  assign own_line = line;

  // filter row: the newest write of the set, chosen in D1
  always_comb begin
    row_hit = older_row_select;
    if (row_hit[0]) begin
      row = older_row[0];
    end else if (row_hit[1]) begin
      row = older_row[1];
    end else begin
      row = row_read;
    end
  end

  // page word
  always_comb begin
    if (older_word_write[0] && older_same_word[0]) begin
      word = older_word[0];
    end else if (older_word_write[1] && older_same_word[1]) begin
      word = older_word[1];
    end else begin
      word = word_read;
    end
  end

  // line match: the older command first, then the newer
  always_comb begin
    later_older = apply(
      match_read,
      own_line,
      older_valid[1],
      older_same_line[1],
      older_same_set[1],
      older_cmd[1],
      older_txn_entry[1],
      older_evict_entry[1],
      older_wb_entry[1]
    );
    match = apply(
      later_older,
      own_line,
      older_valid[0],
      older_same_line[0],
      older_same_set[0],
      older_cmd[0],
      older_txn_entry[0],
      older_evict_entry[0],
      older_wb_entry[0]
    );
  end

endmodule
