module port_env
  import bk_pkg::*;
#(
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    parameter int unsigned SEED = 1,
    parameter int unsigned RANDOM_CYCLES = 6000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   errors
);

  localparam int NP = BK_PORTS;
  localparam int IDS = 1 << BK_ENG_ID_W;
  localparam int SLOTS = CFG.sdb_slots;
  localparam int WAIT_DEPTH = CFG.wait_depth;
  localparam int RING = 64;
  localparam int SNOOP_BOUND = 32;
  localparam int CAPTURE_BOUND = 32;
  localparam int PROBE_BOUND = 20;
  localparam int LINES = 12;

  // dut
  logic enable;
  logic [NP-1:0] eng_req_valid;
  bk_eng_req_t eng_req[NP];
  logic [NP-1:0] eng_req_ready;
  logic [NP-1:0] eng_rsp_valid;
  bk_eng_rsp_t eng_rsp[NP];
  logic [NP-1:0] eng_rsp_ready;
  logic [BK_PIPES-1:0] snp_valid;
  bk_pipe_op_t snp_op[BK_PIPES];
  logic [BK_PIPES-1:0] snp_grant;
  // no snoop bursts here
  logic [BK_SECTORS-1:0] snp_hold;
  assign snp_hold = '0;
  logic [BK_PIPES-1:0] cap_valid;
  bk_pipe_op_t cap_op[BK_PIPES];
  logic [BK_PIPES-1:0] cap_grant;
  logic [NP-1:0] rep_valid[BK_PIPES];
  bk_pipe_op_t rep_op[BK_PIPES][NP];
  logic [NP-1:0] rep_grant[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_valid;
  bk_pipe_op_t mnt_op[BK_PIPES];
  logic [BK_PIPES-1:0] mnt_grant;
  logic [BK_PIPES-1:0] flp_valid;
  bk_pipe_op_t flp_op[BK_PIPES];
  logic [BK_PIPES-1:0] flp_grant;
  logic [BK_WAIT_W:0] wait_free[BK_PIPES][NP];
  logic [BK_PIPES-1:0] pick_valid;
  bk_pipe_op_t pick_op[BK_PIPES];
  logic [BK_PIPES-1:0] lookup_enable;
  logic [BK_TAG_READ_COPIES-1:0][BK_SET_W-1:0] lookup_set[BK_PIPES];
  logic [BK_LINE_W-1:0] bias_line[BK_PIPES];
  logic fill_book_valid;
  bk_fill_book_t fill_book;
  logic fill_book_ready;

  // the fill unit registers the offered slots together with the valid
  bk_fill_book_t fill_book_shown;
  always_comb begin
    fill_book_shown = fill_book;
    fill_book_shown.offer_read = (fill_book_valid && fill_book.need_read) ? BK_SECTORS'(1) << fill_book.bank : '0;
    fill_book_shown.offer_sdb = (fill_book_valid && fill_book.need_sdb) ? BK_PORTS'(1) << fill_book.target.port : '0;
    fill_book_shown.offer_ret = (fill_book_valid && fill_book.need_ret) ? BK_PORTS'(1) << fill_book.target.port : '0;
  end
  logic fill_ret_ok;
  logic [BK_SECTORS-1:0] st_valid;
  bk_st_data_t st_data[BK_SECTORS];
  logic fill_st_valid;
  bk_st_data_t fill_st_data;
  logic [NP-1:0] sdb_free;
  logic [BK_SDB_W-1:0] sdb_free_slot[NP];
  logic [NP-1:0] ret_valid;
  bk_ret_t ret[NP];
  bk_evt_t evt;

  bk_port #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .eng_req_valid  (eng_req_valid),
      .eng_req        (eng_req),
      .eng_req_ready  (eng_req_ready),
      .eng_rsp_valid  (eng_rsp_valid),
      .eng_rsp        (eng_rsp),
      .eng_rsp_ready  (eng_rsp_ready),
      .snp_valid      (snp_valid),
      .snp_op         (snp_op),
      .snp_grant      (snp_grant),
      .snp_hold       (snp_hold),
      .cap_valid      (cap_valid),
      .cap_op         (cap_op),
      .cap_grant      (cap_grant),
      .rep_valid      (rep_valid),
      .rep_op         (rep_op),
      .rep_grant      (rep_grant),
      .mnt_valid      (mnt_valid),
      .mnt_op         (mnt_op),
      .mnt_grant      (mnt_grant),
      .flp_valid      (flp_valid),
      .flp_op         (flp_op),
      .flp_grant      (flp_grant),
      .wait_free      (wait_free),
      .pick_valid     (pick_valid),
      .pick_op        (pick_op),
      .lookup_enable  (lookup_enable),
      .lookup_set     (lookup_set),
      .bias_line      (bias_line),
      .fill_book_valid(fill_book_valid),
      .fill_book      (fill_book_shown),
      .fill_book_ready(fill_book_ready),
      .fill_ret_ok    (fill_ret_ok),
      .st_valid       (st_valid),
      .st_data        (st_data),
      .fill_st_valid  (fill_st_valid),
      .fill_st_data   (fill_st_data),
      .sdb_free       (sdb_free),
      .sdb_free_slot  (sdb_free_slot),
      .ret_valid      (ret_valid),
      .ret            (ret),
      .evt            (evt)
  );

  // random numbers
  int unsigned seed_state;
  function automatic int unsigned rnd();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction
  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction
  function automatic bit chance(int unsigned percent);
    return (rnd() % 100) < percent;
  endfunction
  function automatic logic [511:0] rnd_data();
    logic [511:0] value;
    for (int w = 0; w < 16; w++) value[32*w+:32] = rnd();
    return value;
  endfunction

  int cycle;
  string name;
  bit trace;

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("ERROR %s cycle %0d: %s", name, cycle, text);
  endtask

  // reference helpers written from the engine port rules
  function automatic logic [3:0] ref_mask(logic [47:0] addr, int len);
    int first_sector;
    int last_byte;
    int last_sector;
    logic [3:0] mask;
    first_sector = int'(addr[7:6]);
    last_byte = int'(addr[7:0]) + len - 1;
    last_sector = (last_byte > 255) ? 3 : (last_byte >> 6);
    for (int s = 0; s < 4; s++) mask[s] = (s >= first_sector) && (s <= last_sector);
    return mask;
  endfunction
  function automatic int count_bits(logic [3:0] mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]) + int'(mask[3]);
  endfunction
  function automatic int nth_sector(logic [3:0] mask, int k);
    int seen = 0;
    for (int s = 0; s < 4; s++) begin
      if (mask[s]) begin
        if (seen == k) return s;
        seen++;
      end
    end
    return 0;
  endfunction
  function automatic int lowest_sector(logic [3:0] mask);
    for (int s = 0; s < 4; s++) if (mask[s]) return s;
    return 0;
  endfunction
  function automatic logic [511:0] byte_bits(logic [63:0] strobe);
    logic [511:0] bits;
    for (int b = 0; b < 64; b++) bits[8*b+:8] = {8{strobe[b]}};
    return bits;
  endfunction
  function automatic logic [63:0] byte_range(logic [47:0] addr, int len, int sector);
    int low;
    int high;
    logic [64:0] upto_high;
    logic [64:0] upto_low;
    low = int'(addr[7:0]) - sector * 64;
    high = int'(addr[7:0]) + len - sector * 64;
    low = (low < 0) ? 0 : (low > 64) ? 64 : low;
    high = (high < 0) ? 0 : (high > 64) ? 64 : high;
    upto_high = (65'd1 << high) - 65'd1;
    upto_low = (65'd1 << low) - 65'd1;
    return 64'(upto_high & ~upto_low);
  endfunction

  // requests, indexed by port and engine id
  bit r_active[NP][IDS];
  bit r_accepted[NP][IDS];
  int r_opcode[NP][IDS];
  logic [47:0] r_addr[NP][IDS];
  int r_len[NP][IDS];
  logic [3:0] r_mask[NP][IDS];
  bit r_err[NP][IDS];
  int r_flits[NP][IDS];
  logic [511:0] r_data[NP][IDS][4];
  logic [63:0] r_strb[NP][IDS][4];
  logic [63:0] r_eff[NP][IDS][4];
  logic [511:0] r_effbits[NP][IDS][4];
  bit r_picked[NP][IDS];
  bit r_done_own[NP][IDS];
  int r_carrier[NP][IDS];
  int r_candidate[NP][IDS];
  int r_notify[NP][IDS];
  int r_merge_state[NP][IDS];
  int r_comp_sent[NP][IDS];
  bit r_comp_err[NP][IDS];
  bit r_carrier_done[NP][IDS];
  bit r_carrier_err[NP][IDS];
  logic [511:0] r_rdata[NP][IDS][4];
  bit r_rerr[NP][IDS][4];
  bit r_ret_sent[NP][IDS][4];
  bit r_beat_seen[NP][IDS][4];
  int r_beats[NP][IDS];
  int r_accept_cycle[NP][IDS];
  bit r_force_hit[NP][IDS];
  bit r_seen_data[NP][IDS][4];
  logic [511:0] r_obs_data[NP][IDS][4];
  logic [63:0] r_obs_strb[NP][IDS][4];
  bit r_done[NP][IDS];

  // requests accepted and not yet picked, per port and pipe, oldest first
  int pending[NP][BK_PIPES][$];

  // store-data slot owners
  int slot_owner[NP][];

  // counters for the report
  int count_accepted;
  int count_merged;
  int count_errors;
  int count_parks;
  int count_fills;
  int count_primary;
  int count_snoops;
  int count_claimed_snoops;
  int max_snoop_wait;
  int max_capture_wait;
  int count_latency_checks;
  int count_beats;

  // phase controls
  int load_percent;
  int stream_mode;
  int burst_mode;
  int ready_percent;
  bit stop_traffic;
  int side_percent;
  int park_percent;
  int miss_percent;
  int error_percent;
  int directed_port;
  int merge_mode;
  int replay_delay;

  // engines
  bit stall_port0;
  bit flit_busy[NP];
  int flit_id[NP];
  int flit_index[NP];

  task automatic new_request(int port);
    int id;
    int tries;
    int kind;
    int line_index;
    logic [47:0] addr;
    int len;
    int opcode;
    bit error;
    logic [3:0] mask;
    id = -1;
    tries = 0;
    while (tries < 8) begin
      int candidate = int'(urange(0, IDS - 1));
      if (!r_active[port][candidate]) begin
        id = candidate;
        break;
      end
      tries++;
    end
    if (id < 0) return;
    line_index = int'(urange(0, LINES - 1));
    addr = {40'h12_3456_7800 + 40'(line_index), 8'h00};
    error = 1'b0;
    if (merge_mode != 0) begin
      opcode = BK_OP_WRITE;
      addr = {40'h12_3456_7803, 8'hc0};
      len = 64;
    end else if (directed_port >= 0) begin
      opcode = BK_OP_READ;
      addr[7:0] = 8'(urange(0, 3) * 64);
      addr[8] = port[0];
      len = 64;
    end else if (stream_mode != 0) begin
      opcode = BK_OP_READ;
      len = 256;
    end else begin
      kind = int'(urange(0, 99));
      opcode = (kind < 45) ? BK_OP_READ : (kind < 75) ? BK_OP_WRITE : (kind < 88) ? BK_OP_ADD_FP32 :
          BK_OP_ADD_INT32;
      addr[7:0] = 8'(urange(0, 255));
      len = int'(urange(1, 256 - int'(addr[7:0])));
      if (chance(30)) begin
        addr[7:0] = 8'(urange(0, 3) * 64);
        len = 64 * int'(urange(1, 4 - int'(addr[7:6])));
      end
      if (opcode != BK_OP_READ && opcode != BK_OP_WRITE) begin
        addr[1:0] = 2'b00;
        len = (len + 3) & ~3;
        if (int'(addr[7:0]) + len > 256) len = 256 - int'(addr[7:0]);
      end
      if (chance(error_percent)) begin
        error = 1'b1;
        case (urange(
            0, 5
        ))
          0: opcode = int'(urange(4, 7));
          1: len = 0;
          2: len = int'(urange(257, 511));
          3: len = 256 - int'(addr[7:0]) + int'(urange(1, 64));
          4: begin
            opcode = BK_OP_ADD_INT32;
            addr[1:0] = 2'(urange(1, 3));
          end
          default: begin
            opcode = BK_OP_ADD_FP32;
            error  = 1'b0;
          end
        endcase
      end
    end
    mask = ref_mask(addr, len);
    r_active[port][id] = 1'b1;
    r_accepted[port][id] = 1'b0;
    r_opcode[port][id] = opcode;
    r_addr[port][id] = addr;
    r_len[port][id] = len;
    r_mask[port][id] = mask;
    r_flits[port][id] = (opcode >= 1 && opcode <= 3 && len != 0) ? count_bits(mask) : 1;
    for (int s = 0; s < 4; s++) begin
      logic [63:0] strobe;
      r_data[port][id][s] = rnd_data();
      strobe = {rnd(), rnd()};
      if (opcode == BK_OP_ADD_FP32 || opcode == BK_OP_ADD_INT32) begin
        for (int l = 0; l < 16; l++) strobe[4*l+:4] = chance(70) ? 4'hf : 4'h0;
      end else if (chance(40)) begin
        strobe = '1;
      end
      r_strb[port][id][s] = strobe;
      r_eff[port][id][s] = strobe & byte_range(addr, len, s);
      r_effbits[port][id][s] = byte_bits(r_eff[port][id][s]);
    end
    // a partial lane strobe on one flit of an add
    if (!error && (opcode == BK_OP_ADD_FP32) && (directed_port < 0) && (stream_mode == 0) && chance(
            error_percent
        )) begin
      int s = nth_sector(mask, int'(urange(0, count_bits(mask) - 1)));
      int lane = -1;
      logic [63:0] range = byte_range(addr, len, s);
      for (int l = 0; l < 16; l++) begin
        if (range[4*l] && lane < 0) lane = l;
      end
      if (lane >= 0) begin
        r_strb[port][id][s][4*lane+:4] = 4'b0110;
        error = 1'b1;
      end
    end
    r_err[port][id] = error || (opcode > 3) || (len == 0) || (len > 256) ||
        (int'(addr[7:0]) + len > 256) ||
        ((opcode == BK_OP_ADD_FP32 || opcode == BK_OP_ADD_INT32) && (addr[1:0] != 0 || len % 4 != 0));
    r_picked[port][id] = 1'b0;
    r_done_own[port][id] = 1'b0;
    r_carrier[port][id] = -1;
    r_candidate[port][id] = -1;
    r_notify[port][id] = -1;
    r_merge_state[port][id] = 0;
    r_comp_sent[port][id] = 0;
    r_comp_err[port][id] = 1'b0;
    r_carrier_done[port][id] = 1'b0;
    r_carrier_err[port][id] = 1'b0;
    r_beats[port][id] = 0;
    r_force_hit[port][id] = (directed_port >= 0) || (stream_mode != 0) || (merge_mode != 0);
    r_done[port][id] = 1'b0;
    for (int s = 0; s < 4; s++) begin
      r_ret_sent[port][id][s]  = 1'b0;
      r_beat_seen[port][id][s] = 1'b0;
      r_seen_data[port][id][s] = 1'b0;
    end
    flit_busy[port] = 1'b1;
    flit_id[port] = id;
    flit_index[port] = 0;
  endtask

  task automatic drive_engines();
    for (int q = 0; q < NP; q++) begin
      if (!flit_busy[q] && !stop_traffic && (directed_port < 0 || directed_port == q) && chance(
              load_percent
          )) begin
        new_request(q);
      end
      eng_req_valid[q] = flit_busy[q];
      eng_req[q] = '0;
      if (flit_busy[q]) begin
        int id = flit_id[q];
        int s = nth_sector(r_mask[q][id], flit_index[q]);
        eng_req[q].id = 6'(id);
        eng_req[q].opcode = 3'(r_opcode[q][id]);
        eng_req[q].addr = r_addr[q][id];
        eng_req[q].len = 9'(r_len[q][id]);
        eng_req[q].data = r_data[q][id][s];
        eng_req[q].strb = r_strb[q][id][s];
      end
      eng_rsp_ready[q] = chance(ready_percent) && !(stall_port0 && q == 0);
    end
  endtask

  // store data expected in a slot, with a merged store already folded in
  typedef struct {
    int port;
    int id;
    int sector;
    bk_st_data_t seen;
    int where;
  } observation_t;
  observation_t observations[$];

  task automatic check_observations();
    while (observations.size() > 0) begin
      observation_t item = observations.pop_front();
      check_store_data(item.port, item.id, item.sector, item.seen,
                       (item.where == 0) ? "bank" : (item.where == 1) ? "fill" : "deferred");
    end
  endtask

  task automatic check_store_data(int port, int id, int sector, bk_st_data_t seen, string where);
    int merged_id;
    logic [63:0] want_strb;
    logic [511:0] want_data;
    merged_id = r_candidate[port][id];
    if (merged_id >= 0 && r_merge_state[port][merged_id] == 0) begin
      if (!r_seen_data[port][id][sector]) begin
        r_seen_data[port][id][sector] = 1'b1;
        r_obs_data[port][id][sector]  = seen.data;
        r_obs_strb[port][id][sector]  = seen.strb;
      end else if (seen.strb !== r_obs_strb[port][id][sector]) begin
        fail($sformatf("%s store data changed for port %0d id %0d", where, port, id));
      end
      return;
    end
    want_strb = r_eff[port][id][sector];
    want_data = r_data[port][id][sector];
    if (seen.strb !== want_strb) begin
      fail($sformatf("%s strobe wrong for port %0d id %0d sector %0d", where, port, id, sector));
      return;
    end
    if (((seen.data ^ want_data) & r_effbits[port][id][sector]) !== '0) begin
      fail($sformatf("%s data wrong for port %0d id %0d sector %0d", where, port, id, sector));
      if (trace) begin
        $display("  strobe %h\n  seen %h\n  want %h", want_strb, seen.data, want_data);
      end
    end
  endtask

  // a merged store's bytes are folded into its carrier once the merge is known
  task automatic resolve_merge(int port, int merged_id, int state);
    int carrier;
    if (r_merge_state[port][merged_id] != 0) begin
      if (r_merge_state[port][merged_id] != state) fail("merge outcome contradicts itself");
      return;
    end
    r_merge_state[port][merged_id] = state;
    carrier = r_carrier[port][merged_id];
    if (state == 1) begin
      int pipe = int'(r_addr[port][merged_id][8]);
      count_merged++;
      for (int i = 0; i < pending[port][pipe].size(); i++) begin
        if (pending[port][pipe][i] == merged_id) begin
          pending[port][pipe].delete(i);
          break;
        end
      end
      for (int s = 0; s < 4; s++) begin
        logic [511:0] take;
        take = r_effbits[port][merged_id][s];
        r_data[port][carrier][s] = (r_data[port][merged_id][s] & take) | (r_data[port][carrier][s] & ~take);
        r_eff[port][carrier][s] |= r_eff[port][merged_id][s];
        r_effbits[port][carrier][s] |= take;
      end
    end else begin
      r_notify[port][carrier] = -1;
    end
    r_candidate[port][carrier] = -1;
    for (int s = 0; s < 4; s++) begin
      if (r_seen_data[port][carrier][s]) begin
        observation_t item;
        item.port = port;
        item.id = carrier;
        item.sector = s;
        item.seen.data = r_obs_data[port][carrier][s];
        item.seen.strb = r_obs_strb[port][carrier][s];
        item.where = 2;
        observations.push_back(item);
      end
    end
    try_release(port, carrier);
  endtask

  task automatic try_release(int port, int id);
    if (r_done[port][id] && r_candidate[port][id] < 0) r_active[port][id] = 1'b0;
  endtask

  task automatic finish_request(int port, int id);
    r_done[port][id] = 1'b1;
    try_release(port, id);
    if (r_carrier[port][id] >= 0) try_release(port, r_carrier[port][id]);
  endtask

  // flit handshakes, and merge candidates at the first flit
  task automatic sample_engines();
    for (int q = 0; q < NP; q++) begin
      if (eng_req_valid[q] && eng_req_ready[q]) begin
        int id = flit_id[q];
        int pipe = int'(r_addr[q][id][8]);
        if (trace && flit_index[q] == 0) begin
          $display("%s %0d accept port %0d id %0d op %0d addr %h len %0d mask %b err %0d flits %0d", name,
                   cycle, q, id, r_opcode[q][id], r_addr[q][id], r_len[q][id], r_mask[q][id], r_err[q][id],
                   r_flits[q][id]);
        end
        if (flit_index[q] == 0 && !r_err[q][id]) begin
          if (pending[q][pipe].size() > 0 && r_opcode[q][id] == BK_OP_WRITE) begin
            int tail = pending[q][pipe][$];
            if (r_opcode[q][tail] == BK_OP_WRITE && r_addr[q][tail][47:8] == r_addr[q][id][47:8] &&
                r_mask[q][tail] == r_mask[q][id] && r_candidate[q][tail] < 0) begin
              r_candidate[q][tail] = id;
              r_notify[q][tail] = id;
              r_carrier[q][id] = tail;
            end
          end
          pending[q][pipe].push_back(id);
        end
        flit_index[q]++;
        if (flit_index[q] == r_flits[q][id]) begin
          flit_busy[q] = 1'b0;
          r_accepted[q][id] = 1'b1;
          r_accept_cycle[q][id] = cycle;
          count_accepted++;
          if (r_err[q][id]) count_errors++;
        end
      end
      if (!enable && eng_req_ready[q]) fail("ready while disabled");
    end
  endtask

  // responses
  task automatic sample_responses();
    if ($isunknown(
            {eng_rsp_valid, eng_req_ready, pick_valid, fill_book_ready, st_valid, fill_st_valid}
        )) begin
      fail("unknown value on a valid or ready output");
    end
    for (int q = 0; q < NP; q++) begin
      if (eng_rsp_valid[q] && $isunknown(
              {eng_rsp[q].id, eng_rsp[q].sector, eng_rsp[q].status, eng_rsp[q].last}
          )) begin
        fail($sformatf("unknown response header on port %0d", q));
      end
    end
    for (int q = 0; q < NP; q++) begin
      if (eng_rsp_valid[q] && eng_rsp_ready[q]) begin
        int id = int'(eng_rsp[q].id);
        int s = int'(eng_rsp[q].sector);
        count_beats++;
        if (!r_active[q][id] || !r_accepted[q][id] || r_done[q][id]) begin
          fail($sformatf("response for idle id %0d on port %0d", id, q));
          continue;
        end
        if (r_err[q][id]) begin
          if (eng_rsp[q].status !== BK_STATUS_ERR || eng_rsp[q].last !== 1'b1 || s != int'(r_addr[q][id][7:6]) ||
              eng_rsp[q].data !== '0) begin
            fail($sformatf("error response wrong on port %0d id %0d", q, id));
          end
          finish_request(q, id);
        end else if (r_opcode[q][id] == BK_OP_READ) begin
          if (!r_mask[q][id][s] || !r_ret_sent[q][id][s] || r_beat_seen[q][id][s]) begin
            fail($sformatf("read beat for sector %0d not due, port %0d id %0d", s, q, id));
            continue;
          end
          r_beat_seen[q][id][s] = 1'b1;
          r_beats[q][id]++;
          if (eng_rsp[q].data !== r_rdata[q][id][s])
            fail($sformatf("read data wrong port %0d id %0d", q, id));
          if (eng_rsp[q].status !== (r_rerr[q][id][s] ? BK_STATUS_ERR : BK_STATUS_OK)) begin
            fail($sformatf("read status wrong port %0d id %0d", q, id));
          end
          if (eng_rsp[q].last !== (r_beats[q][id] == count_bits(r_mask[q][id]))) begin
            fail($sformatf("read last wrong port %0d id %0d", q, id));
          end
          if (r_force_hit[q][id] && r_beats[q][id] == 1 && directed_port >= 0) begin
            count_latency_checks++;
            if (cycle != r_accept_cycle[q][id] + 5) begin
              fail($sformatf("hit latency %0d cycles on port %0d", cycle - r_accept_cycle[q][id], q));
            end
          end
          if (r_beats[q][id] == count_bits(r_mask[q][id])) finish_request(q, id);
        end else begin
          bit want_err;
          if (!r_picked[q][id] && r_carrier[q][id] >= 0) begin
            resolve_merge(q, id, 1);
            if (!r_carrier_done[q][id]) fail($sformatf("merged store answered early port %0d id %0d", q, id));
            want_err = r_carrier_err[q][id];
          end else begin
            if (r_comp_sent[q][id] != count_bits(r_mask[q][id])) begin
              fail($sformatf("store answered early port %0d id %0d", q, id));
            end
            want_err = r_comp_err[q][id];
          end
          if (eng_rsp[q].status !== (want_err ? BK_STATUS_ERR : BK_STATUS_OK) || eng_rsp[q].last !== 1'b1 ||
              s != lowest_sector(
                  r_mask[q][id]
              ) || eng_rsp[q].data !== '0) begin
            fail($sformatf("store response wrong port %0d id %0d", q, id));
          end
          finish_request(q, id);
        end
      end
    end
  endtask

  // slot bookings seen by the checker
  int bank_stamp[ 4][RING];
  int ret_stamp [NP][RING];
  int sdb_stamp [NP][RING];

  task automatic book(int kind, int index, int at, string who);
    int slot = at % RING;
    case (kind)
      0: begin
        if (bank_stamp[index][slot] == at)
          fail($sformatf("bank %0d booked twice at %0d (%s)", index, at, who));
        bank_stamp[index][slot] = at;
      end
      1: begin
        if (ret_stamp[index][slot] == at)
          fail($sformatf("return slot %0d booked twice at %0d (%s)", index, at, who));
        ret_stamp[index][slot] = at;
      end
      default: begin
        if (sdb_stamp[index][slot] == at)
          fail($sformatf("store read %0d booked twice at %0d (%s)", index, at, who));
        sdb_stamp[index][slot] = at;
      end
    endcase
  endtask

  // data unit schedule
  bit ret_due[NP][RING];
  bk_ret_t ret_item[NP][RING];
  bit free_due[NP][RING];
  int free_item[NP][RING];
  bit st_due[4][RING];
  int st_port[4][RING];
  int st_id[4][RING];
  int st_sector[4][RING];
  bit fst_due[RING];
  int fst_port[RING];
  int fst_id[RING];
  int fst_sector[RING];

  task automatic schedule_ret(int port, int id, int sector, int at, bit error);
    int slot = at % RING;
    if (ret_due[port][slot]) fail("two completions in one return slot");
    ret_due[port][slot] = 1'b1;
    ret_item[port][slot] = '0;
    ret_item[port][slot].eng_id = 6'(id);
    ret_item[port][slot].sector = 2'(sector);
    ret_item[port][slot].status = error ? BK_STATUS_ERR : BK_STATUS_OK;
    ret_item[port][slot].is_read = (r_opcode[port][id] == BK_OP_READ);
    if (r_opcode[port][id] == BK_OP_READ) ret_item[port][slot].data = rnd_data();
  endtask

  task automatic schedule_free(int port, int slot_index, int at);
    if (free_due[port][at%RING]) fail("two slot releases in one cycle");
    free_due[port][at%RING]  = 1'b1;
    free_item[port][at%RING] = slot_index;
  endtask

  // read-modify-writes in flight for the hazard check
  typedef struct {
    logic [39:0] line;
    int sector;
    int write_cycle;
  } rmw_t;
  rmw_t rmw_list[$];

  // wait buffers, replays and fills
  int wait_used[BK_PIPES][NP];
  int park_due[BK_PIPES][NP][RING];
  int done_due[BK_PIPES][NP][RING];
  typedef struct {
    bk_pipe_op_t op;
    int ready_cycle;
  } replay_t;
  replay_t replays[BK_PIPES][NP][$];
  bit rep_shown[BK_PIPES][NP];

  typedef struct {
    int ready_cycle;
    int port;
    int id;
    int sector;
    int slot;
    bit dummy;
    bit need_read;
  } fill_t;
  fill_t fills[$];
  bit fill_shown;
  fill_t fill_current;

  bit snoop_open[BK_PIPES];
  bit capture_open[BK_PIPES];
  bit maint_open[BK_PIPES];
  bit flip_open[BK_PIPES];
  int snoop_start[BK_PIPES];
  int capture_start[BK_PIPES];
  int maint_start[BK_PIPES];
  int flip_start[BK_PIPES];

  function automatic bk_pipe_op_t side_op(bk_kind_e kind, int pipe, bit full);
    bk_pipe_op_t op;
    op = '0;
    op.kind = kind;
    op.line = 40'h12_3456_7800 + 40'(urange(0, LINES - 1));
    op.line[0] = pipe[0];
    op.mask = full ? 4'hf : 4'(urange(1, 15));
    op.snp_id = 8'(urange(0, 255));
    op.victim = 3'(urange(0, 7));
    op.way = 4'(urange(0, 15));
    op.maint_op = (kind == BK_KIND_FLIP) ? BK_MAINT_FLIP : BK_MAINT_FLUSH;
    return op;
  endfunction

  task automatic drive_side();
    for (int p = 0; p < BK_PIPES; p++) begin
      if (!snoop_open[p] && !stop_traffic && chance(side_percent)) begin
        snoop_open[p] = 1'b1;
        snp_op[p] = side_op(BK_KIND_SNOOP, p, stream_mode != 0 || burst_mode != 0);
        if (burst_mode != 0) snp_op[p].mask = 4'b0001;
        snoop_start[p] = cycle;
      end
      if (!capture_open[p] && !stop_traffic && chance(side_percent)) begin
        capture_open[p] = 1'b1;
        cap_op[p] = side_op(BK_KIND_CAPTURE, p, stream_mode != 0);
        if (burst_mode != 0) cap_op[p].mask = 4'b0001;
        capture_start[p] = cycle;
      end
      if (!maint_open[p] && !stop_traffic && chance(side_percent / 2)) begin
        maint_open[p] = 1'b1;
        mnt_op[p] = side_op(BK_KIND_MAINT, p, 1'b1);
        maint_start[p] = cycle;
      end
      if (!flip_open[p] && !stop_traffic && chance(side_percent / 2)) begin
        flip_open[p] = 1'b1;
        flp_op[p] = side_op(BK_KIND_FLIP, p, 1'b1);
        flip_start[p] = cycle;
      end
      snp_valid[p] = snoop_open[p];
      cap_valid[p] = capture_open[p];
      mnt_valid[p] = maint_open[p];
      flp_valid[p] = flip_open[p];
      for (int q = 0; q < NP; q++) begin
        if (!rep_shown[p][q] && replays[p][q].size() > 0 && replays[p][q][0].ready_cycle <= cycle) begin
          rep_shown[p][q] = 1'b1;
          rep_op[p][q] = replays[p][q][0].op;
        end
        rep_valid[p][q] = rep_shown[p][q];
        wait_free[p][q] = (BK_WAIT_W + 1)'(WAIT_DEPTH - wait_used[p][q]);
      end
    end
    if (burst_mode != 0) begin
      if (!fill_shown) begin
        fill_current = '{
            ready_cycle: cycle,
            port: 0,
            id: 0,
            sector: 0,
            slot: 0,
            dummy: 1'b1,
            need_read: 1'b0
        };
        fill_shown = 1'b1;
      end
    end else if (!fill_shown && fills.size() > 0 && fills[0].ready_cycle <= cycle) begin
      fill_current = fills.pop_front();
      fill_shown   = 1'b1;
    end
    fill_book_valid = fill_shown;
    fill_book = '0;
    if (fill_shown) begin
      fill_book.bank = 2'(fill_current.sector);
      fill_book.need_ret = !fill_current.dummy;
      fill_book.need_sdb = !fill_current.dummy && r_opcode[fill_current.port][fill_current.id] != BK_OP_READ;
      fill_book.need_read = fill_current.need_read;
      fill_book.target.port = 2'(fill_current.port);
      fill_book.target.eng_id = 6'(fill_current.id);
      fill_book.target.eng_op = bk_eng_op_e'(fill_book.need_ret ? r_opcode[fill_current.port][fill_current.id] : 0);
      fill_book.target.sdb_slot = BK_SDB_W'(fill_current.slot);
    end
  endtask

  task automatic drive_data_unit();
    int slot = cycle % RING;
    for (int q = 0; q < NP; q++) begin
      ret_valid[q] = ret_due[q][slot];
      // the data unit drives a zero completion in a cycle without one
      ret[q] = ret_due[q][slot] ? ret_item[q][slot] : '0;
      sdb_free[q] = free_due[q][slot];
      sdb_free_slot[q] = BK_SDB_W'(free_item[q][slot]);
    end
  endtask

  // completions leave the data unit
  task automatic sample_data_unit();
    int slot = cycle % RING;
    for (int q = 0; q < NP; q++) begin
      if (ret_due[q][slot]) begin
        int id = int'(ret_item[q][slot].eng_id);
        int s = int'(ret_item[q][slot].sector);
        ret_due[q][slot] = 1'b0;
        r_ret_sent[q][id][s] = 1'b1;
        r_rdata[q][id][s] = ret_item[q][slot].data;
        r_rerr[q][id][s] = ret_item[q][slot].status == BK_STATUS_ERR;
        r_comp_sent[q][id]++;
        if (ret_item[q][slot].status == BK_STATUS_ERR) r_comp_err[q][id] = 1'b1;
        if (r_comp_sent[q][id] == count_bits(r_mask[q][id]) && r_notify[q][id] >= 0) begin
          int merged_id = r_notify[q][id];
          r_carrier_done[q][merged_id] = 1'b1;
          r_carrier_err[q][merged_id]  = r_comp_err[q][id];
        end
      end
      if (free_due[q][slot]) begin
        free_due[q][slot] = 1'b0;
        if (slot_owner[q][free_item[q][slot]] < 0) fail("release of a free store-data slot");
        slot_owner[q][free_item[q][slot]] = -1;
      end
    end

    // store data towards the banks
    for (int b = 0; b < 4; b++) begin
      if (st_due[b][slot]) begin
        st_due[b][slot] = 1'b0;
        if (!st_valid[b]) begin
          fail($sformatf("store data missing on bank %0d", b));
        end else begin
          observation_t item;
          item.port = st_port[b][slot];
          item.id = st_id[b][slot];
          item.sector = st_sector[b][slot];
          item.seen = st_data[b];
          item.where = 0;
          observations.push_back(item);
        end
      end else if (st_valid[b]) begin
        fail($sformatf("unexpected store data on bank %0d", b));
      end
    end
    if (fst_due[slot]) begin
      fst_due[slot] = 1'b0;
      if (!fill_st_valid) begin
        fail("fill store data missing");
      end else begin
        observation_t item;
        item.port = fst_port[slot];
        item.id = fst_id[slot];
        item.sector = fst_sector[slot];
        item.seen = fill_st_data;
        item.where = 1;
        observations.push_back(item);
      end
    end else if (fill_st_valid) begin
      fail("unexpected fill store data");
    end
  endtask

  // the tag pipes decide each picked operation
  task automatic complete_hits(bk_pipe_op_t op, int at, logic [3:0] hit, bit allow_park);
    int port = int'(op.port);
    int id = int'(op.eng_id);
    bit store = op.eng_op != BK_OP_READ;
    for (int k = 0; k < count_bits(op.mask); k++) begin
      int s = nth_sector(op.mask, k);
      int slot_index = (int'(op.sdb_slot) + k) % SLOTS;
      if (hit[s]) begin
        schedule_ret(port, id, s, at + BK_RET_OFS + k, 1'b0);
        if (store) schedule_free(port, slot_index, at + BK_RET_OFS + k);
      end else begin
        fill_t fill;
        fill.ready_cycle = at + 4 + int'(urange(4, 40));
        fill.port = port;
        fill.id = id;
        fill.sector = s;
        fill.slot = slot_index;
        fill.dummy = 1'b0;
        fill.need_read = store && chance(50);
        fills.push_back(fill);
      end
    end
  endtask

  task automatic sample_picks();
    for (int p = 0; p < BK_PIPES; p++) begin
      int grants;
      grants = int'(snp_grant[p]) + int'(cap_grant[p]) + int'(mnt_grant[p]) + int'(flp_grant[p]);
      for (int q = 0; q < NP; q++) grants += int'(rep_grant[p][q]);
      if (grants > 1) fail("several grants on one pipe");
      if (!pick_valid[p]) begin
        if (grants != 0) fail("grant without a pick");
        continue;
      end
      begin
        bk_pipe_op_t op;
        bit reads;
        op = pick_op[p];
        if (trace) begin
          $display("%s %0d pick%0d kind %0d port %0d id %0d op %0d mask %b line %h slot %0d replay %0d",
                   name, cycle, p, op.kind, op.port, op.eng_id, op.eng_op, op.mask, op.line, op.sdb_slot,
                   op.replay);
        end
        if (op.line[0] != p[0]) fail("pick on the wrong pipe");
        if (bias_line[p] !== op.line) fail("bias table read with another line than the pick's");
        reads = (op.kind != BK_KIND_MAINT) && (op.kind != BK_KIND_FLIP);

        // the granted source must match the pick
        if (snp_grant[p] && op != snp_op[p]) fail("snoop grant with another op");
        if (cap_grant[p] && op != cap_op[p]) fail("capture grant with another op");
        if (mnt_grant[p] && op != mnt_op[p]) fail("maintenance grant with another op");
        if (flp_grant[p] && op != flp_op[p]) fail("flip grant with another op");
        for (int q = 0; q < NP; q++) begin
          if (rep_grant[p][q] && op != rep_op[p][q]) fail("replay grant with another op");
        end

        // read-modify-write hazard
        if (reads) begin
          foreach (rmw_list[i]) begin
            if (rmw_list[i].line == op.line && op.mask[rmw_list[i].sector] && cycle < rmw_list[i].write_cycle) begin
              fail($sformatf("sector %0d read while its read-modify-write is open", rmw_list[i].sector));
            end
          end
        end

        // slots
        if (reads) begin
          for (int k = 0; k < count_bits(op.mask); k++) begin
            int s = nth_sector(op.mask, k);
            bit returns = (op.kind == BK_KIND_REQ) || (op.kind == BK_KIND_PRIMARY);
            bit store = returns && (op.eng_op != BK_OP_READ);
            book(0, s, cycle + BK_BANK_OFS + k, "pick read");
            if (returns) book(1, int'(op.port), cycle + BK_RET_OFS + k, "pick return");
            if (store) begin
              book(0, s, cycle + BK_BANK_OFS + BK_RMW_LAT + k, "pick write");
              book(2, int'(op.port), cycle + BK_BANK_OFS + k, "pick store read");
              rmw_list.push_back('{line: op.line, sector: s,
                                 write_cycle: cycle + BK_BANK_OFS + BK_RMW_LAT + k});
              begin
                int at = (cycle + BK_RET_OFS + k) % RING;
                if (st_due[s][at]) fail("two store reads for one bank");
                st_due[s][at] = 1'b1;
                st_port[s][at] = int'(op.port);
                st_id[s][at] = int'(op.eng_id);
                st_sector[s][at] = s;
              end
            end
          end
        end

        case (op.kind)
          BK_KIND_SNOOP: begin
            if (!snp_grant[p]) fail("snoop picked without grant");
            count_snoops++;
            if (cycle - snoop_start[p] > max_snoop_wait) max_snoop_wait = cycle - snoop_start[p];
            if (cycle - snoop_start[p] > 1) count_claimed_snoops++;
            if (cycle - snoop_start[p] > SNOOP_BOUND)
              fail($sformatf("snoop waited %0d cycles", cycle - snoop_start[p]));
          end
          BK_KIND_CAPTURE: begin
            if (!cap_grant[p]) fail("capture picked without grant");
            if (cycle - capture_start[p] > max_capture_wait) max_capture_wait = cycle - capture_start[p];
            if (trace && cycle - capture_start[p] > 25)
              $display("%s %0d long capture wait %0d", name, cycle, cycle - capture_start[p]);
            if (cycle - capture_start[p] > CAPTURE_BOUND)
              fail($sformatf("capture waited %0d cycles", cycle - capture_start[p]));
          end
          BK_KIND_MAINT: begin
            if (cycle - maint_start[p] > PROBE_BOUND)
              fail($sformatf("maintenance waited %0d cycles", cycle - maint_start[p]));
          end
          BK_KIND_FLIP: begin
            if (cycle - flip_start[p] > PROBE_BOUND)
              fail($sformatf("flip probe waited %0d cycles", cycle - flip_start[p]));
          end
          default: begin
            pick_request(p, op);
          end
        endcase
      end
    end
  endtask

  task automatic pick_request(int p, bk_pipe_op_t op);
    int q = int'(op.port);
    int id = int'(op.eng_id);
    bit store = op.eng_op != BK_OP_READ;
    logic [3:0] hit;
    if (!r_active[q][id] || !r_accepted[q][id] || r_err[q][id]) begin
      fail($sformatf("pick of an unknown request port %0d id %0d", q, id));
      return;
    end
    if (op.line != r_addr[q][id][47:8] || int'(op.eng_op) != r_opcode[q][id])
      fail("picked op differs from its request");
    if (op.kind == BK_KIND_PRIMARY) begin
      count_primary++;
      complete_hits(op, cycle, 4'hf, 1'b0);
      return;
    end
    if (!op.replay) begin
      int found = 0;
      if (op.mask != r_mask[q][id]) fail("picked mask differs from the request");
      while (pending[q][p].size() > 0) begin
        int front = pending[q][p].pop_front();
        if (front == id) begin
          found = 1;
          break;
        end
        if (r_carrier[q][front] >= 0 && r_picked[q][r_carrier[q][front]]) begin
          resolve_merge(q, front, 1);
        end else begin
          fail($sformatf("port %0d picked id %0d ahead of id %0d", q, id, front));
        end
      end
      if (found == 0) fail("picked request not pending");
      if (r_picked[q][id]) fail("request picked twice");
      r_picked[q][id] = 1'b1;
      if (r_carrier[q][id] >= 0) resolve_merge(q, id, 2);
      if (store) begin
        for (int k = 0; k < count_bits(op.mask); k++) begin
          int slot_index = (int'(op.sdb_slot) + k) % SLOTS;
          if (slot_owner[q][slot_index] >= 0) fail($sformatf("store-data slot %0d given twice", slot_index));
          slot_owner[q][slot_index] = id;
        end
      end
    end
    // outcome
    if (!r_force_hit[q][id] && chance(park_percent)) begin
      replay_t entry;
      count_parks++;
      if (!op.replay) park_due[p][q][(cycle+3)%RING]++;
      entry.op = op;
      entry.op.replay = 1'b1;
      entry.op.wait_idx = '0;
      entry.ready_cycle = cycle + 4 + int'(urange(2, replay_delay));
      replays[p][q].push_back(entry);
      return;
    end
    if (op.replay) done_due[p][q][(cycle+3)%RING]++;
    hit = 4'hf;
    if (!r_force_hit[q][id]) begin
      for (int s = 0; s < 4; s++) hit[s] = !chance(miss_percent);
    end
    complete_hits(op, cycle, hit, 1'b1);
  endtask

  // fill bookings
  task automatic sample_fill();
    if (fill_book_valid && fill_book_ready) begin
      int f = cycle;
      fill_shown = 1'b0;
      count_fills++;
      book(0, int'(fill_book.bank), f + BK_FILL_WR_OFS, "fill write");
      if (fill_book.need_read) book(0, int'(fill_book.bank), f + BK_FILL_RD_OFS, "fill read");
      if (fill_book.need_sdb) begin
        int at = (f + BK_FILL_RD_OFS + 1) % RING;
        book(2, int'(fill_book.target.port), f + BK_FILL_RD_OFS, "fill store read");
        fst_due[at] = 1'b1;
        fst_port[at] = fill_current.port;
        fst_id[at] = fill_current.id;
        fst_sector[at] = fill_current.sector;
      end
      if (fill_ret_ok) begin
        if (!fill_book.need_ret) fail("return granted to a fill that needs none");
        book(1, int'(fill_book.target.port), f + BK_FILL_RET_OFS, "fill return");
        schedule_ret(fill_current.port, fill_current.id, fill_current.sector, f + BK_FILL_RET_OFS, chance(3));
        if (fill_book.need_sdb) schedule_free(fill_current.port, fill_current.slot, f + BK_FILL_RD_OFS + 1);
      end else if (fill_book.need_ret) begin
        replay_t entry;
        entry.op = '0;
        entry.op.kind = BK_KIND_PRIMARY;
        entry.op.replay = 1'b1;
        entry.op.port = 2'(fill_current.port);
        entry.op.eng_id = 6'(fill_current.id);
        entry.op.eng_op = bk_eng_op_e'(r_opcode[fill_current.port][fill_current.id]);
        entry.op.line = r_addr[fill_current.port][fill_current.id][47:8];
        entry.op.mask = 4'(1 << fill_current.sector);
        entry.op.sdb_slot = BK_SDB_W'(fill_current.slot);
        entry.ready_cycle = cycle + 14 + int'(urange(0, 10));
        replays[int'(entry.op.line[0])][fill_current.port].push_back(entry);
      end
    end
  endtask

  task automatic sample_side();
    for (int p = 0; p < BK_PIPES; p++) begin
      if (snp_grant[p]) snoop_open[p] = 1'b0;
      if (cap_grant[p]) capture_open[p] = 1'b0;
      if (mnt_grant[p]) maint_open[p] = 1'b0;
      if (flp_grant[p]) flip_open[p] = 1'b0;
      for (int q = 0; q < NP; q++) begin
        if (rep_grant[p][q]) begin
          if (!rep_shown[p][q]) fail("replay granted while not offered");
          void'(replays[p][q].pop_front());
          rep_shown[p][q] = 1'b0;
        end
        if (park_due[p][q][cycle%RING] > 0) begin
          if (wait_used[p][q] + park_due[p][q][cycle%RING] > WAIT_DEPTH) fail("wait buffer overflow");
          wait_used[p][q] += park_due[p][q][cycle%RING];
          park_due[p][q][cycle%RING] = 0;
        end
        wait_used[p][q] -= done_due[p][q][cycle%RING];
        done_due[p][q][cycle%RING] = 0;
      end
    end
    while (rmw_list.size() > 0 && rmw_list[0].write_cycle < cycle) void'(rmw_list.pop_front());
  endtask

  function automatic bit quiet();
    int open;
    open = 0;
    for (int q = 0; q < NP; q++) begin
      if (flit_busy[q]) open++;
      for (int id = 0; id < IDS; id++) if (r_active[q][id]) open++;
    end
    for (int p = 0; p < BK_PIPES; p++) begin
      if (snoop_open[p] || capture_open[p] || maint_open[p] || flip_open[p]) open++;
      for (int q = 0; q < NP; q++) open += replays[p][q].size();
    end
    return (open == 0) && (fills.size() == 0) && !fill_shown;
  endfunction

  // one process runs every cycle; the sequence below only sets the phase and waits
  bit running;

  always begin
    @(posedge clk);
    #1;
    if (running) begin
      cycle++;
      drive_engines();
      drive_side();
      drive_data_unit();
    end
    @(negedge clk);
    if (running) begin
      sample_picks();
      sample_fill();
      sample_data_unit();
      sample_responses();
      sample_engines();
      sample_side();
      check_observations();
    end
  end

  task automatic run_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    name = $sformatf("env%0d", SEED);
    begin
      int unsigned extra;
      extra = 0;
      void'($value$plusargs("seed=%d", extra));
      seed_state = 32'h1234_5678 ^ SEED ^ (extra * 32'h9e37_79b9);
    end
    errors = 0;
    trace  = $test$plusargs("trace");
    done   = 1'b0;
    cycle  = 0;
    for (int q = 0; q < NP; q++) begin
      slot_owner[q] = new[SLOTS];
      for (int s = 0; s < SLOTS; s++) slot_owner[q][s] = -1;
      flit_busy[q] = 1'b0;
      for (int id = 0; id < IDS; id++) r_active[q][id] = 1'b0;
      for (int r = 0; r < RING; r++) begin
        ret_due[q][r]   = 1'b0;
        free_due[q][r]  = 1'b0;
        ret_stamp[q][r] = -1;
        sdb_stamp[q][r] = -1;
      end
    end
    for (int b = 0; b < 4; b++) begin
      for (int r = 0; r < RING; r++) begin
        st_due[b][r] = 1'b0;
        bank_stamp[b][r] = -1;
      end
    end
    for (int r = 0; r < RING; r++) fst_due[r] = 1'b0;
    for (int p = 0; p < BK_PIPES; p++) begin
      snp_valid[p] = 1'b0;
      cap_valid[p] = 1'b0;
      mnt_valid[p] = 1'b0;
      flp_valid[p] = 1'b0;
      snoop_open[p] = 1'b0;
      capture_open[p] = 1'b0;
      maint_open[p] = 1'b0;
      flip_open[p] = 1'b0;
      snp_op[p] = '0;
      cap_op[p] = '0;
      mnt_op[p] = '0;
      flp_op[p] = '0;
      for (int q = 0; q < NP; q++) begin
        wait_used[p][q] = 0;
        rep_shown[p][q] = 1'b0;
        rep_op[p][q] = '0;
        for (int r = 0; r < RING; r++) begin
          park_due[p][q][r] = 0;
          done_due[p][q][r] = 0;
        end
      end
      rep_valid[p] = '0;
    end
    fill_shown = 1'b0;
    stall_port0 = 1'b0;
    eng_req_valid = '0;
    eng_rsp_ready = '0;
    ret_valid = '0;
    sdb_free = '0;
    fill_book_valid = 1'b0;
    for (int q = 0; q < NP; q++) begin
      eng_req[q] = '0;
      ret[q] = '0;
      sdb_free_slot[q] = '0;
    end
    enable = 1'b0;
    stop_traffic = 1'b1;
    load_percent = 0;
    stream_mode = 0;
    burst_mode = 0;
    ready_percent = 100;
    side_percent = 0;
    park_percent = 0;
    miss_percent = 0;
    error_percent = 0;
    directed_port = -1;
    merge_mode = 0;
    replay_delay = 30;
    count_accepted = 0;
    count_merged = 0;
    count_errors = 0;
    count_parks = 0;
    count_fills = 0;
    count_primary = 0;
    count_snoops = 0;
    count_claimed_snoops = 0;
    max_snoop_wait = 0;
    max_capture_wait = 0;
    count_latency_checks = 0;
    count_beats = 0;

    running = 1'b0;
    wait (rst_n);
    @(negedge clk);
    running = 1'b1;
    run_cycles(3);
    enable = 1'b1;
    run_cycles(2);

    // hit latency, one port at a time on an idle unit
    stop_traffic = 1'b0;
    for (int q = 0; q < NP; q++) begin
      for (int n = 0; n < 2; n++) begin
        directed_port = q;
        load_percent  = 100;
        run_cycles(1);
        load_percent = 0;
        run_cycles(12);
      end
    end
    directed_port = -1;

    // same-line stores from one port while its responses are held back
    merge_mode = 1;
    directed_port = 1;
    load_percent = 100;
    ready_percent = 0;
    run_cycles(60);
    load_percent  = 0;
    ready_percent = 100;
    run_cycles(40);
    merge_mode = 0;
    directed_port = -1;

    // most requests park, so that the wait buffers fill
    load_percent = 100;
    ready_percent = 100;
    park_percent = 70;
    replay_delay = 120;
    run_cycles(400);
    replay_delay  = 30;

    // random traffic with backpressure, errors, parks, misses and side classes
    load_percent  = 70;
    ready_percent = 70;
    side_percent  = 4;
    park_percent  = 8;
    miss_percent  = 15;
    error_percent = 5;
    run_cycles(RANDOM_CYCLES / 2);

    // one port stalls its responses for a long time
    stall_port0  = 1'b1;
    miss_percent = 60;
    run_cycles(300);
    miss_percent = 15;
    stall_port0  = 1'b0;
    run_cycles(RANDOM_CYCLES / 2);

    // full-line streaming of hits with snoops and captures
    stop_traffic = 1'b1;
    run_cycles(300);
    stop_traffic  = 1'b0;
    stream_mode   = 1;
    load_percent  = 100;
    ready_percent = 100;
    park_percent  = 0;
    miss_percent  = 0;
    error_percent = 0;
    side_percent  = 10;
    run_cycles(1500);

    // a burst of fills to one bank with snoops and captures on that bank
    stream_mode  = 0;
    stop_traffic = 1'b1;
    run_cycles(200);
    stop_traffic = 1'b0;
    load_percent = 0;
    burst_mode   = 1;
    side_percent = 6;
    run_cycles(600);
    burst_mode = 0;
    fill_shown = 1'b0;

    // drain
    stop_traffic = 1'b1;
    ready_percent = 100;
    for (int n = 0; n < 4000 && !quiet(); n++) run_cycles(1);
    run_cycles(20);
    if (!quiet()) begin
      for (int q = 0; q < NP; q++) begin
        for (int id = 0; id < IDS; id++) begin
          if (r_active[q][id]) begin
            fail($sformatf(
                 "request port %0d id %0d never finished (picked %0d done %0d merge %0d)",
                 q,
                 id,
                 r_picked[q][id],
                 r_done[q][id],
                 r_merge_state[q][id]
                 ));
          end
        end
      end
      fail("unit did not drain");
    end
    if (count_latency_checks != 8) fail("hit latency not checked on every port");
    if (count_merged == 0) fail("no store was merged");
    if (count_parks == 0 || count_primary == 0 || count_errors == 0) fail("a traffic class never ran");
    $display("%s: %0d requests (%0d errors, %0d merged), %0d beats, %0d parks, %0d fills, %0d primaries",
             name, count_accepted, count_errors, count_merged, count_beats, count_parks, count_fills,
             count_primary);
    $display("%s: %0d snoops, longest snoop wait %0d, longest capture wait %0d", name, count_snoops,
             max_snoop_wait, max_capture_wait);
    done = 1'b1;
  end

endmodule
