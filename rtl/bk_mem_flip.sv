module bk_mem_flip
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    localparam int unsigned ROW_BITS = 256,
    localparam int unsigned PAGE_W = bk_clog2(CFG.bias_pages)
) (
    input logic clk,
    input logic rst_n,

    input  logic                      flip_cmd_valid,
    input  logic [BK_PAGE_W-1:0]      flip_cmd_page,
    input  logic                      flip_cmd_device,
    input  logic [BK_ADDR_W-1:28]     window_base,
    input  logic                      window_en,
    input  logic                      init_done,
    output logic                      flip_busy,
    output logic                      flip_done,
    output logic                      flip_changed,
    output logic                      flip_refused,
    output logic                      flip_active,
    output logic [BK_PAGE_LINE_W-1:0] flip_page,
    input  logic                      mshr_page_busy,
    input  logic                      evict_page_busy,

    // probes and table slots through the arbiter
    output logic          [BK_PIPES-1:0] flp_valid,
    output bk_pipe_op_t                  flp_op          [BK_PIPES],
    input  logic          [BK_PIPES-1:0] flp_grant,
    input  logic          [BK_PIPES-1:0] probe_res_valid,
    input  bk_probe_res_t                probe_res       [BK_PIPES],

    // no-data upgrades and releases
    output logic        flp_own_valid,
    output bk_own_req_t flp_own,
    input  logic        flp_own_ready,
    input  logic        flp_grant_valid,
    input  bk_ack_t     flp_grant_ack,

    // bias table
    input  logic [ROW_BITS-1:0] row_data    [BK_PIPES],
    output logic [BK_PIPES-1:0] table_write,
    output logic [PAGE_W-1:0]   table_page,
    output logic [ROW_BITS-1:0] table_data
);

  localparam int unsigned LINES = 16;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned COL_W = bk_clog2(ROW_BITS);

  typedef enum logic [3:0] {
    FLIP_IDLE,
    FLIP_PEEK,
    FLIP_DRAIN,
    FLIP_WALK,
    FLIP_EMPTY,
    FLIP_HOST,
    FLIP_GRANTS,
    FLIP_UNDO,
    FLIP_UNDO_WAIT,
    FLIP_TABLE,
    FLIP_CLOSE
  } flip_state_e;

  flip_state_e           state;
  logic                  to_device;
  logic [BK_PAGE_W-1:0]  page;
  logic [2:0]            settle;
  logic [3:0]            line_index;
  logic                  probe_out;
  logic [4:0]            sent;
  logic [BK_SECTORS-1:0] answered   [LINES];
  logic [LINES-1:0]      all_answered;
  logic [4:0]            acked;
  logic [LINES-1:0]      granted_ok;
  logic                  grant_error;
  logic                  peek_out;
  logic [4:0]            undo_line;
  logic [4:0]            undo_sent;
  logic                  counting;
  logic                  undo_pick;
  logic [ROW_BITS-1:0]   row;
  logic                  row_valid;
  logic [BK_PIPES-1:0]   capture;
  logic [BK_PIPES-1:0]   written;
  logic                  walk_pipe;
  logic [BK_LINE_W-1:0]  walk_line;
  logic                  probe_back;
  logic                  accept;
  logic                  settled;
  logic                  already;

  // busy covers the done cycle, so that a status read never sees the flip neither busy nor done
  assign flip_busy = (state != FLIP_IDLE) || flip_done;
  assign flip_active = (state != FLIP_IDLE);
  assign flip_page = {window_base, page};
  assign accept = flip_cmd_valid && !flip_busy && init_done && window_en;
  assign flip_refused = flip_cmd_valid && !accept;

  for (genvar line = 0; line < LINES; line++) begin : g_answered
    assign all_answered[line] = (answered[line] == '1);
  end

  assign counting = (state == FLIP_HOST) || (state == FLIP_GRANTS) || (state == FLIP_UNDO)
                    || (state == FLIP_UNDO_WAIT);
  assign walk_pipe = line_index[0];
  assign walk_line = {flip_page, line_index};
  assign settled = (settle == 3'd0);
  assign already = row[page[COL_W-1:0]] == to_device;

  assign probe_back = probe_res_valid[walk_pipe] && (probe_res[walk_pipe].op == BK_MAINT_FLIP)
                      && (probe_res[walk_pipe].line == walk_line);

  // probes and table slots
  always_comb begin
    for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
      flp_valid[pipe] = 1'b0;
      flp_op[pipe] = '0;
      flp_op[pipe].kind = BK_KIND_FLIP;
      flp_op[pipe].maint_op = BK_MAINT_FLIP;
      flp_op[pipe].line = {flip_page, 3'd0, 1'(pipe)};
      if (state == FLIP_WALK && !probe_out && walk_pipe == 1'(pipe)) begin
        flp_valid[pipe] = 1'b1;
        flp_op[pipe].line = walk_line;
        flp_op[pipe].mask = '1;
      end
      if (state == FLIP_TABLE && !written[pipe]) flp_valid[pipe] = 1'b1;
      if (state == FLIP_PEEK && !peek_out && pipe == 0) flp_valid[pipe] = 1'b1;
    end
  end

  assign table_write = (state == FLIP_TABLE) ? (flp_grant & ~written) : '0;
  assign table_page = PAGE_W'(page);

  always_comb begin
    table_data = row;
    table_data[page[COL_W-1:0]] = to_device;
  end

  // host messages
  // lines granted before an error grant are handed back
  always_comb begin
    undo_line = 5'd16;
    for (int line = LINES - 1; line >= 0; line--) begin
      if (granted_ok[line]) undo_line = 5'(line);
    end
  end

  assign undo_pick = (state == FLIP_UNDO) && (undo_line != 5'd16);
  assign flp_own_valid = (state == FLIP_HOST) || undo_pick;
  assign flp_own.op = (to_device && state == FLIP_HOST) ? BK_HREQ_UPGRADE : BK_HREQ_RELEASE;
  assign flp_own.txn = BK_TXN_FLIP_BASE + BK_TXN_W'(undo_pick ? undo_line[3:0] : sent[3:0]);
  assign flp_own.line = {flip_page, undo_pick ? undo_line[3:0] : sent[3:0]};
  assign flp_own.mask = '1;
  assign flp_own.nodata = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FLIP_IDLE;
      to_device <= 1'b0;
      page <= '0;
      settle <= '0;
      line_index <= '0;
      probe_out <= 1'b0;
      sent <= '0;
      for (int line = 0; line < LINES; line++) answered[line] <= '0;
      acked <= '0;
      granted_ok <= '0;
      grant_error <= 1'b0;
      peek_out <= 1'b0;
      undo_sent <= '0;
      row_valid <= 1'b0;
      capture <= '0;
      written <= '0;
      flip_done <= 1'b0;
      flip_changed <= 1'b0;
    end else begin
      flip_done <= 1'b0;
      flip_changed <= 1'b0;
      capture <= flp_grant & flp_valid & {BK_PIPES{state == FLIP_PEEK}};
      if (settle != 3'd0) settle <= settle - 3'd1;
      if (|capture && !row_valid) row_valid <= 1'b1;

      case (state)
        FLIP_IDLE: begin
          if (accept) begin
            state <= FLIP_PEEK;
            to_device <= flip_cmd_device;
            page <= flip_cmd_page;
            line_index <= '0;
            probe_out <= 1'b0;
            peek_out <= 1'b0;
            sent <= '0;
            for (int line = 0; line < LINES; line++) answered[line] <= '0;
            acked <= '0;
            granted_ok <= '0;
            grant_error <= 1'b0;
            row_valid <= 1'b0;
            written <= '0;
          end
        end

        // read the page's row through a table slot to learn its bias
        FLIP_PEEK: begin
          if (flp_valid[0] && flp_grant[0]) peek_out <= 1'b1;
          if (row_valid) begin
            if (already) begin
              state <= FLIP_IDLE;
              flip_done <= 1'b1;
            end else begin
              state <= FLIP_DRAIN;
              settle <= 3'(SETTLE_CYCLES);
            end
          end
        end

        // requests to the page now park, so the page's entries only retire
        FLIP_DRAIN: begin
          if (settled && !mshr_page_busy) state <= FLIP_WALK;
        end

        FLIP_WALK: begin
          if (flp_valid[walk_pipe] && flp_grant[walk_pipe]) probe_out <= 1'b1;
          if (probe_out && probe_back) begin
            probe_out <= 1'b0;
            if (!probe_res[walk_pipe].busy) begin
              line_index <= line_index + 4'd1;
              if (line_index == 4'(LINES - 1)) begin
                state <= FLIP_EMPTY;
                settle <= 3'(SETTLE_CYCLES);
              end
            end
          end
        end

        FLIP_EMPTY: begin
          if (settled && !evict_page_busy) state <= FLIP_HOST;
        end

        FLIP_HOST: begin
          if (flp_own_ready) begin
            sent <= sent + 5'd1;
            if (sent == 5'(LINES - 1)) state <= FLIP_GRANTS;
          end
        end

        // every sector of every line granted, or every release acknowledged
        FLIP_GRANTS: begin
          if (to_device ? (all_answered == '1) : (acked == 5'(LINES))) begin
            state <= grant_error ? FLIP_UNDO : FLIP_TABLE;
            acked <= '0;
            undo_sent <= '0;
          end
        end

        FLIP_UNDO: begin
          if (undo_pick && flp_own_ready) begin
            granted_ok[undo_line[3:0]] <= 1'b0;
            undo_sent <= undo_sent + 5'd1;
          end
          if (!undo_pick) state <= FLIP_UNDO_WAIT;
        end

        FLIP_UNDO_WAIT: begin
          if (acked == undo_sent) begin
            state <= FLIP_IDLE;
            flip_done <= 1'b1;
          end
        end

        // an op picked in the cycle before a table write has read the old bias and reaches the
        // flip check in T2 two cycles later, so requests to the page stay parked that long
        FLIP_TABLE: begin
          written <= written | table_write;
          if ((written | table_write) == '1) begin
            state  <= FLIP_CLOSE;
            settle <= 3'd1;
          end
        end

        FLIP_CLOSE: begin
          if (settled) begin
            state <= FLIP_IDLE;
            flip_done <= 1'b1;
            flip_changed <= 1'b1;
          end
        end

        default: state <= FLIP_IDLE;
      endcase

      // grants may come split over several messages per line
      if (flp_grant_valid && (flp_grant_ack.txn >= BK_TXN_FLIP_BASE) && counting) begin
        if (to_device && (state == FLIP_HOST || state == FLIP_GRANTS)) begin
          answered[flp_grant_ack.txn[3:0]] <= answered[flp_grant_ack.txn[3:0]] | flp_grant_ack.mask;
          if (flp_grant_ack.status == BK_STATUS_ERR) grant_error <= 1'b1;
          else granted_ok[flp_grant_ack.txn[3:0]] <= 1'b1;
        end else begin
          acked <= acked + 5'd1;
        end
      end
    end
  end

  // the first probe's lookup returns the page's row
  always_ff @(posedge clk) begin
    for (int pipe = 0; pipe < BK_PIPES; pipe++) begin
      if (capture[pipe] && !row_valid) row <= row_data[pipe];
    end
  end

`ifndef SYNTHESIS
  own_stable :
  assert property (@(posedge clk) disable iff (!rst_n) flp_own_valid && !flp_own_ready |=> flp_own_valid
                   && $stable(
      flp_own
  ));
  row_before_table :
  assert property (@(posedge clk) disable iff (!rst_n) state == FLIP_TABLE |-> row_valid);
  table_slot_no_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) state == FLIP_PEEK && flp_valid[0] |-> flp_op[0].mask
                   == '0);
  grant_has_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) flp_grant_valid |-> flp_grant_ack.mask != '0);
  acks_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) acked <= 5'(LINES));
`endif

endmodule
