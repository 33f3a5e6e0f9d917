module bk_port_ingress
  import bk_pkg::*;
  import bk_port_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter type req_t = bk_eng_req_t,
    parameter int unsigned PORT = 0,
    parameter int unsigned SLOT_W = bk_clog2(CFG.sdb_slots)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // engine request
    input  logic req_valid,
    input  req_t req,
    output logic req_ready,

    // queue heads, one queue per pipe
    output logic        [BK_PIPES-1:0] head_valid,
    output bk_pipe_op_t                head_op   [BK_PIPES],
    input  logic        [BK_PIPES-1:0] head_pop,

    // the head of each queue in the next cycle, as it stays and after a pop
    output bk_pipe_op_t       head_next_op  [BK_PIPES][HEAD_CASES],
    output logic        [2:0] head_next_need[BK_PIPES][HEAD_CASES],

    // store-data buffer
    output logic                       sdb_we,
    output logic        [  SLOT_W-1:0] sdb_waddr,
    output bk_st_data_t                sdb_wdata,
    output logic                       sdb_re,
    output logic        [  SLOT_W-1:0] sdb_raddr,
    input  bk_st_data_t                sdb_rdata,
    input  logic                       sdb_read_busy,
    input  logic                       sdb_free,
    input  logic        [BK_SDB_W-1:0] sdb_free_slot,

    // response unit
    output logic                   acc_valid,
    output logic [BK_ENG_ID_W-1:0] acc_id,
    output logic [            2:0] acc_count,
    output logic [            1:0] acc_lowest,
    output logic                   link_valid,
    output logic [BK_ENG_ID_W-1:0] link_carrier,
    output logic [BK_ENG_ID_W-1:0] link_merged,
    output logic                   side_take,
    input  logic                   side_room,
    output logic                   err_valid,
    output logic [BK_ENG_ID_W-1:0] err_id,
    output logic [            1:0] err_sector,
    input  logic                   err_room
);

  localparam int unsigned DEPTH = CFG.queue_depth;
  localparam int unsigned SLOTS = CFG.sdb_slots;
  localparam int unsigned COUNT_W = bk_clog2(DEPTH + 1);
  localparam int unsigned LANES = BK_SECTOR_BYTES / 4;

  typedef enum logic [1:0] {
    MODE_STORE,
    MODE_MERGE,
    MODE_ERROR
  } mode_e;

  typedef struct packed {
    logic [BK_ENG_ID_W-1:0] eng_id;
    bk_eng_op_e             eng_op;
    logic [BK_LINE_W-1:0]   line;
    logic [BK_SECTORS-1:0]  mask;
    logic [SLOT_W-1:0]      slot;
    logic                   locked;
    logic                   merged;
  } entry_t;

  // an erroneous range is cut at the line end, which sets its flit count
  function automatic logic [BK_SECTORS-1:0] covered(input logic [7:0] offset, input logic [8:0] len);
    logic [9:0] last_byte;
    logic [1:0] last_sector;
    logic [BK_SECTORS-1:0] result;
    last_byte   = 10'(offset) + 10'(len) - 10'd1;
    last_sector = (last_byte > 10'd255) ? 2'd3 : last_byte[7:6];
    for (int s = 0; s < BK_SECTORS; s++) begin
      result[s] = (offset[7:6] <= 2'(s)) && (last_sector >= 2'(s));
    end
    return result;
  endfunction

  function automatic logic store_op(input logic [2:0] opcode);
    return (opcode == 3'(BK_OP_WRITE)) || (opcode == 3'(BK_OP_ADD_FP32)) || (opcode == 3'(BK_OP_ADD_INT32));
  endfunction

  function automatic logic add_op(input logic [2:0] opcode);
    return (opcode == 3'(BK_OP_ADD_FP32)) || (opcode == 3'(BK_OP_ADD_INT32));
  endfunction

  function automatic logic header_error_of(input logic [2:0] opcode, input logic [7:0] offset,
                                           input logic [8:0] len);
    logic [9:0] range_end;
    range_end = 10'(offset) + 10'(len);
    return (opcode > 3'(BK_OP_ADD_INT32)) || (len == '0) || (len > 9'd256) || (range_end > 10'd256) ||
        (add_op(
        opcode
    ) && ((offset[1:0] != '0) || (len[1:0] != '0)));
  endfunction

  function automatic logic [BK_SECTOR_BYTES-1:0] in_range_of(input logic [1:0] sector,
                                                             input logic [7:0] offset, input logic [8:0] len);
    logic [9:0] range_end;
    logic [BK_SECTOR_BYTES-1:0] result;
    range_end = 10'(offset) + 10'(len);
    for (int b = 0; b < BK_SECTOR_BYTES; b++) begin
      logic [9:0] position;
      position  = {2'b00, sector, 6'(b)};
      result[b] = (position >= 10'(offset)) && (position < range_end);
    end
    return result;
  endfunction

  function automatic logic [2:0] flits_of(input logic [2:0] opcode, input logic [8:0] len,
                                          input logic [BK_SECTORS-1:0] mask);
    return (store_op(opcode) && (len != '0)) ? bk_popcount4(mask) : 3'd1;
  endfunction

  // Each queue is a ring, so a pop only moves the first place and never the entries, which keeps the late
  // pop of the arbiter off the wide entry registers.
  localparam int unsigned PLACE_W = bk_clog2(DEPTH);

  entry_t queue_q[BK_PIPES][DEPTH];
  logic [COUNT_W-1:0] count_q[BK_PIPES];
  logic [COUNT_W-1:0] count_next[BK_PIPES];
  logic [PLACE_W-1:0] first_q[BK_PIPES];
  logic [PLACE_W-1:0] tail_place[BK_PIPES];
  logic [PLACE_W-1:0] free_place[BK_PIPES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      free_place[p] = first_q[p] + PLACE_W'(count_q[p]);
      tail_place[p] = free_place[p] - PLACE_W'(1);
    end
  end

  // request in progress
  logic busy_q;
  mode_e mode_q;
  logic [BK_ENG_ID_W-1:0] id_q;
  logic [8:0] addr_q;
  logic [8:0] len_q;
  logic [2:0] opcode_q;
  logic [BK_SECTORS-1:0] mask_q;
  logic [1:0] index_q;
  logic [SLOT_W-1:0] base_q;
  logic error_q;

  // store-data write stage
  logic wr_valid_q;
  logic wr_merge_q;
  logic [SLOT_W-1:0] wr_slot_q;
  bk_st_data_t wr_data_q;

  logic [SLOTS-1:0] free_q;
  logic [SLOT_W-1:0] alloc_q;

  // header of the current flit
  logic first;
  logic [BK_SECTORS-1:0] mask;
  logic [2:0] flits;
  logic [1:0] index;
  logic last;
  logic pipe;
  logic is_store;
  logic is_add;
  logic header_error;
  logic strobe_error;
  logic any_error;
  logic [BK_SECTOR_BYTES-1:0] in_range;

  // The checks of a first flit come from the request and those of a later flit from the held header.
  // Both are formed in parallel and chosen last, which keeps busy_q off the long request checks.
  logic [BK_SECTORS-1:0] req_mask;
  logic [2:0] req_flits;
  logic [2:0] held_flits;

  assign first = !busy_q;
  assign req_mask = covered(req.addr[7:0], req.len);
  assign mask = first ? req_mask : mask_q;
  assign index = first ? 2'd0 : index_q;
  assign is_store = first ? store_op(req.opcode) : store_op(opcode_q);
  assign is_add = first ? add_op(req.opcode) : add_op(opcode_q);
  assign req_flits = flits_of(req.opcode, req.len, req_mask);
  assign held_flits = flits_of(opcode_q, len_q, mask_q);
  assign flits = first ? req_flits : held_flits;
  assign last = first ? (req_flits == 3'd1) : (({1'b0, index_q} + 3'd1) == held_flits);
  assign pipe = first ? req.addr[8] : addr_q[8];

  // engine request errors
  assign header_error = first ? header_error_of(
      req.opcode, req.addr[7:0], req.len
  ) : header_error_of(
      opcode_q, addr_q[7:0], len_q
  );
  // the first flit is always the lowest covered sector, which is the address's own sector
  assign in_range = first ? in_range_of(
      req.addr[7:6], req.addr[7:0], req.len
  ) : in_range_of(
      bk_nth_sector(mask_q, index_q), addr_q[7:0], len_q
  );

  always_comb begin
    strobe_error = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (is_add && in_range[4*l] && (req.strb[4*l+:4] != 4'h0) && (req.strb[4*l+:4] != 4'hf)) begin
        strobe_error = 1'b1;
      end
    end
  end

  assign any_error = header_error || strobe_error || (!first && error_q);

  // merge into the tail of the same queue, both pipes compared before the address picks one
  entry_t tails[BK_PIPES];
  logic [BK_PIPES-1:0] tail_open;
  logic [BK_PIPES-1:0] tail_match;
  logic merge_hit;
  logic [SLOT_W-1:0] slot;
  logic read_hazard;

  // the tail must not be the head, so that it cannot be picked in this cycle
  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      tails[p] = queue_q[p][tail_place[p]];
      tail_open[p] = (32'(count_q[p]) >= 2) && (tails[p].eng_op == BK_OP_WRITE) && !tails[p].merged &&
          !tails[p].locked;
      tail_match[p] = (tails[p].line == req.addr[47:8]) && (tails[p].mask == req_mask);
    end
  end

  assign merge_hit = first && !header_error && (req.opcode == 3'(BK_OP_WRITE)) && side_room &&
      tail_open[req.addr[8]] && tail_match[req.addr[8]];

  always_comb begin
    if (first) begin
      slot = merge_hit ? tails[pipe].slot : alloc_q;
    end else begin
      slot = base_q + SLOT_W'(index_q);
    end
  end

  assign read_hazard = sdb_read_busy || (wr_valid_q && (wr_slot_q == slot));

  // free run of slots for a new store
  logic run_free;
  always_comb begin
    run_free = 1'b1;
    for (int k = 0; k < BK_SECTORS; k++) begin
      if ((k < 32'(req_flits)) && !free_q[alloc_q+SLOT_W'(k)]) run_free = 1'b0;
    end
  end

  logic queue_room;
  assign queue_room = 32'(count_q[req.addr[8]]) < DEPTH;

  always_comb begin
    req_ready = 1'b0;
    if (enable) begin
      if (any_error || (!first && (mode_q == MODE_ERROR))) begin
        req_ready = !last || err_room;
      end else if (first) begin
        if (!is_store) begin
          req_ready = queue_room;
        end else if (merge_hit) begin
          req_ready = !read_hazard;
        end else begin
          req_ready = queue_room && run_free;
        end
      end else if (mode_q == MODE_MERGE) begin
        req_ready = !read_hazard;
      end else begin
        req_ready = 1'b1;
      end
    end
  end

  logic fire;
  assign fire = req_valid && req_ready;

  // actions of an accepted flit
  logic push;
  logic lock_tail;
  logic unlock_tail;
  logic remove_tail;
  logic mark_merged;
  logic allocate;
  logic release_run;
  logic write_flit;
  logic merge_flit;
  entry_t push_entry;
  logic [BK_ENG_ID_W-1:0] id;

  assign id = first ? req.id : id_q;

  always_comb begin
    push = 1'b0;
    lock_tail = 1'b0;
    unlock_tail = 1'b0;
    remove_tail = 1'b0;
    mark_merged = 1'b0;
    allocate = 1'b0;
    release_run = 1'b0;
    write_flit = 1'b0;
    merge_flit = 1'b0;
    acc_valid = 1'b0;
    link_valid = 1'b0;
    side_take = 1'b0;
    err_valid = 1'b0;
    if (fire) begin
      if (first) begin
        if (any_error) begin
          err_valid = last;
        end else if (!is_store) begin
          push = 1'b1;
          acc_valid = 1'b1;
        end else if (merge_hit) begin
          side_take   = 1'b1;
          lock_tail   = !last;
          mark_merged = last;
          link_valid  = last;
          write_flit  = 1'b1;
          merge_flit  = 1'b1;
        end else begin
          push = 1'b1;
          allocate = 1'b1;
          write_flit = 1'b1;
          acc_valid = last;
        end
      end else begin
        case (mode_q)
          MODE_ERROR: begin
            err_valid = last;
          end
          MODE_MERGE: begin
            write_flit  = 1'b1;
            merge_flit  = 1'b1;
            unlock_tail = last;
            mark_merged = last;
            link_valid  = last;
          end
          default: begin
            write_flit = 1'b1;
            if (last && any_error) begin
              remove_tail = 1'b1;
              release_run = 1'b1;
              err_valid   = 1'b1;
            end else if (last) begin
              unlock_tail = 1'b1;
              acc_valid   = 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_comb begin
    push_entry = '0;
    push_entry.eng_id = req.id;
    push_entry.eng_op = bk_eng_op_e'(req.opcode[1:0]);
    push_entry.line = req.addr[47:8];
    push_entry.mask = mask;
    push_entry.slot = alloc_q;
    push_entry.locked = is_store && !last;
  end

  assign acc_id = id;
  assign acc_count = bk_popcount4(mask);
  assign acc_lowest = bk_nth_sector(mask, 2'd0);
  assign link_carrier = tails[pipe].eng_id;
  assign link_merged = id;
  assign err_id = id;
  assign err_sector = first ? req.addr[7:6] : addr_q[7:6];

  // queues
  // The counts without and with a pop, each for a push, a removal or neither, are formed from the registers,
  // and the late handshake and pop only select.
  logic [COUNT_W-1:0] count_after[BK_PIPES][HEAD_CASES];

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      for (int k = 0; k < HEAD_CASES; k++) begin
        logic [COUNT_W-1:0] kept;
        kept = count_q[p] - COUNT_W'(k);
        count_after[p][k] = kept;
        if ((32'(pipe) == p) && push) count_after[p][k] = kept + COUNT_W'(1);
        if ((32'(pipe) == p) && remove_tail) count_after[p][k] = kept - COUNT_W'(1);
      end
      count_next[p] = head_pop[p] ? count_after[p][HEAD_POPPED] : count_after[p][HEAD_KEPT];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < BK_PIPES; p++) begin
        count_q[p] <= '0;
        first_q[p] <= '0;
        for (int i = 0; i < DEPTH; i++) begin
          queue_q[p][i] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < BK_PIPES; p++) begin
        if ((32'(pipe) == p) && (count_q[p] != '0)) begin
          if (lock_tail) queue_q[p][tail_place[p]].locked <= 1'b1;
          if (unlock_tail) queue_q[p][tail_place[p]].locked <= 1'b0;
          if (mark_merged) queue_q[p][tail_place[p]].merged <= 1'b1;
        end

        // The new entry goes into the first free place of both queues whether or not the flit is taken,
        // which keeps the handshake off the wide entry enables. A place past the count is never read.
        if (32'(count_q[p]) < DEPTH) begin
          queue_q[p][free_place[p]] <= push_entry;
        end
        first_q[p] <= first_q[p] + PLACE_W'(head_pop[p]);
        count_q[p] <= count_next[p];
      end
    end
  end

  function automatic bk_pipe_op_t op_of(
      input logic [BK_ENG_ID_W-1:0] eng_id, input bk_eng_op_e eng_op, input logic [BK_LINE_W-1:0] line,
      input logic [BK_SECTORS-1:0] sector_mask, input logic [SLOT_W-1:0] store_slot);
    bk_pipe_op_t op;
    op = '0;
    op.kind = BK_KIND_REQ;
    op.port = 2'(PORT);
    op.eng_id = eng_id;
    op.eng_op = eng_op;
    op.line = line;
    op.mask = sector_mask;
    op.sdb_slot = BK_SDB_W'(store_slot);
    return op;
  endfunction

  // The next head is the present one, the entry behind it or the entry written now, which goes into the first
  // free place whether or not it is pushed. Only the pop that chooses between the two cases comes late, and
  // both cases are registered when they become the head, for the registered pop to select. The credit that
  // the next head needs is taken from the queue alone, and a head written now asks for a whole line, which
  // keeps the request off the credit check.
  logic [HEAD_CASES-1:0] case_valid_q[BK_PIPES];
  bk_pipe_op_t case_op_q[BK_PIPES][HEAD_CASES];
  logic [BK_PIPES-1:0] popped_q;
  logic [HEAD_CASES-1:0] head_next_locked[BK_PIPES];

  function automatic logic locked_after(input logic locked, input logic tail);
    logic result;
    result = locked;
    if (tail && lock_tail) result = 1'b1;
    if (tail && unlock_tail) result = 1'b0;
    return result;
  endfunction

  always_comb begin
    bk_pipe_op_t pushed;
    pushed = op_of(push_entry.eng_id, push_entry.eng_op, push_entry.line, push_entry.mask, push_entry.slot);
    for (int p = 0; p < BK_PIPES; p++) begin
      logic [PLACE_W-1:0] behind;
      logic own;
      behind = first_q[p] + PLACE_W'(1);
      own = 32'(pipe) == p;
      head_next_op[p][HEAD_KEPT] = (count_q[p] == '0) ? pushed : head_op[p];
      head_next_op[p][HEAD_POPPED] = (32'(count_q[p]) == 1) ? pushed : op_of(
        queue_q[p][behind].eng_id,
        queue_q[p][behind].eng_op,
        queue_q[p][behind].line,
        queue_q[p][behind].mask,
        queue_q[p][behind].slot
      );
      head_next_need[p][HEAD_KEPT] = (count_q[p] == '0) ? 3'(BK_SECTORS) : bk_popcount4(head_op[p].mask);
      head_next_need[p][HEAD_POPPED] = (32'(count_q[p]) == 1) ? 3'(BK_SECTORS) :
          bk_popcount4(queue_q[p][behind].mask);
      head_next_locked[p][HEAD_KEPT] = (count_q[p] == '0) ? push_entry.locked :
          locked_after(queue_q[p][first_q[p]].locked, own && (32'(count_q[p]) == 1));
      head_next_locked[p][HEAD_POPPED] = (32'(count_q[p]) == 1) ? push_entry.locked :
          locked_after(queue_q[p][behind].locked, own && (32'(count_q[p]) == 2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      popped_q <= '0;
      for (int p = 0; p < BK_PIPES; p++) begin
        case_valid_q[p] <= '0;
      end
    end else begin
      popped_q <= head_pop;
      for (int p = 0; p < BK_PIPES; p++) begin
        for (int k = 0; k < HEAD_CASES; k++) begin
          case_valid_q[p][k] <= (count_after[p][k] != '0) && !head_next_locked[p][k];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    case_op_q <= head_next_op;
  end

  always_comb begin
    for (int p = 0; p < BK_PIPES; p++) begin
      head_valid[p] = popped_q[p] ? case_valid_q[p][HEAD_POPPED] : case_valid_q[p][HEAD_KEPT];
      head_op[p] = popped_q[p] ? case_op_q[p][HEAD_POPPED] : case_op_q[p][HEAD_KEPT];
    end
  end

  // request in progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      mode_q <= MODE_STORE;
      id_q <= '0;
      addr_q <= '0;
      len_q <= '0;
      opcode_q <= '0;
      mask_q <= '0;
      index_q <= '0;
      base_q <= '0;
      error_q <= 1'b0;
    end else begin
      // the header is loaded while no request is in progress, taken or not, since it is read only later
      if (first) begin
        index_q <= 2'd1;
        error_q <= any_error;
        id_q <= req.id;
        addr_q <= req.addr[8:0];
        len_q <= req.len;
        opcode_q <= req.opcode;
        mask_q <= mask;
        base_q <= slot;
        if (any_error) begin
          mode_q <= MODE_ERROR;
        end else if (merge_hit) begin
          mode_q <= MODE_MERGE;
        end else begin
          mode_q <= MODE_STORE;
        end
      end else if (fire) begin
        index_q <= index + 2'd1;
        error_q <= any_error;
      end
      if (fire) begin
        busy_q <= !last;
      end
    end
  end

  // store-data slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q  <= '1;
      alloc_q <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        logic [SLOT_W-1:0] offset;
        offset = SLOT_W'(s) - alloc_q;
        if (allocate && (32'(offset) < 32'(flits))) free_q[s] <= 1'b0;
        offset = SLOT_W'(s) - base_q;
        if (release_run && (32'(offset) < 32'(flits))) free_q[s] <= 1'b1;
        if (sdb_free && (SLOT_W'(sdb_free_slot) == SLOT_W'(s))) free_q[s] <= 1'b1;
      end
      if (allocate) begin
        alloc_q <= alloc_q + SLOT_W'(flits);
      end else if (!free_q[alloc_q] || (req_valid && first && is_store && !any_error && !merge_hit &&
                                        !run_free)) begin
        alloc_q <= alloc_q + SLOT_W'(1);
      end
    end
  end

  // write stage, one cycle after the flit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      wr_merge_q <= 1'b0;
      wr_slot_q  <= '0;
    end else begin
      wr_valid_q <= write_flit;
      wr_merge_q <= merge_flit;
      wr_slot_q  <= slot;
    end
  end

  // loaded every cycle, the write stage reads them only behind wr_valid_q
  always_ff @(posedge clk) begin
    wr_data_q.data <= req.data;
    wr_data_q.strb <= req.strb & in_range;
  end

  // The merge read is issued for every write flit that may merge, before the header checks and the tail
  // compare have decided, so that the macro read pins do not wait for them. The read data is used only
  // behind wr_merge_q.
  assign sdb_re = req_valid && !sdb_read_busy &&
      (first ? (req.opcode == 3'(BK_OP_WRITE)) : (mode_q == MODE_MERGE));
  assign sdb_raddr = first ? tails[req.addr[8]].slot : base_q + SLOT_W'(index_q);
  assign sdb_we = wr_valid_q;
  assign sdb_waddr = wr_slot_q;
  always_comb begin
    sdb_wdata = wr_data_q;
    if (wr_merge_q) begin
      sdb_wdata.strb = wr_data_q.strb | sdb_rdata.strb;
      for (int b = 0; b < BK_SECTOR_BYTES; b++) begin
        if (!wr_data_q.strb[b]) sdb_wdata.data[8*b+:8] = sdb_rdata.data[8*b+:8];
      end
    end
  end

`ifndef SYNTHESIS
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (32'(count_q[0]) <= DEPTH) && (32'(count_q[1]) <= DEPTH));
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (head_pop & ~head_valid) == '0);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) allocate |-> run_free);
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) sdb_free |-> !free_q[SLOT_W'(sdb_free_slot)]);
  a_merge_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) sdb_re |-> !sdb_read_busy);
  a_merge_read :
  assert property (@(posedge clk) disable iff (!rst_n) merge_flit |-> sdb_re && (sdb_raddr == slot));
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready |=> req_valid && $stable(req));
  a_slots_power_of_two :
  assert property (@(posedge clk) (SLOTS & (SLOTS - 1)) == 0);
  a_queue_power_of_two :
  assert property (@(posedge clk) (DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0));
`endif

endmodule
