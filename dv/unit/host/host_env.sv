module host_env
  import bk_pkg::*;
#(
    parameter logic [BK_AGENT_W-1:0] AGENT = 4'h5,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SALT = 1
) (
    input  logic clk,
    output int   errors,
    output int   snoops_done,
    output int   fills_seen,
    output int   max_idle_latency,
    output logic done
);

  localparam int unsigned RING = 32;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned DISABLED_CYCLES = 40;
  localparam int unsigned LATENCY_SNOOPS = 20;
  localparam int unsigned IDLE_BOUND = 24;

  typedef enum int {
    PH_RESET,
    PH_DISABLED,
    PH_LATENCY,
    PH_RANDOM,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  // pending host answer, sent as a whole message
  typedef struct packed {
    bk_hrsp_flit_t                  header;
    logic [3:0][BK_SECTOR_BITS-1:0] data;
    logic [2:0]                     corrupt;
  } answer_t;

  typedef struct packed {
    logic [BK_SNP_ID_W-1:0]    id;
    logic [1:0]                sector;
    logic [BK_SECTOR_BITS-1:0] data;
    longint                    not_before;
  } vsnp_job_t;

  typedef struct packed {
    bk_ack_t ack;
    longint  cycle;
  } ack_seen_t;

  // dut ports
  logic                             rst_n;
  logic                             enable;
  logic                             hreq_valid;
  bk_hreq_flit_t                    hreq;
  logic                             hreq_ready;
  logic                             hrsp_valid;
  bk_hrsp_flit_t                    hrsp;
  logic                             hrsp_ready;
  logic                             snp_valid;
  bk_snp_t                          snp;
  logic                             snp_ready;
  logic                             srsp_valid;
  bk_srsp_flit_t                    srsp;
  logic                             srsp_ready;
  logic                             own_valid;
  bk_own_req_t                      own;
  logic                             own_ready;
  logic                             ack_valid;
  bk_ack_t                          ack;
  logic                             ack_ready;
  logic                             flp_own_valid;
  bk_own_req_t                      flp_own;
  logic                             flp_own_ready;
  logic                             flp_grant_valid;
  bk_ack_t                          flp_grant;
  logic                             wbf_valid;
  bk_hreq_flit_t                    wbf;
  logic                             wbf_ready;
  logic                             wback_valid;
  bk_wb_done_t                      wback;
  logic                             hfill_valid;
  bk_fill_t                         hfill;
  logic                             hfill_ready;
  logic            [  BK_PIPES-1:0] snp_cand_valid;
  bk_pipe_op_t                      snp_cand        [  BK_PIPES];
  logic            [  BK_PIPES-1:0] snp_grant;
  logic            [BK_SECTORS-1:0] snp_hold;
  logic            [  BK_PIPES-1:0] snp_res_valid;
  bk_snp_res_t                      snp_res         [  BK_PIPES];
  logic            [BK_SECTORS-1:0] snp_data_valid;
  bk_sector_data_t                  snp_data        [BK_SECTORS];
  logic                             vsnp_data_valid;
  bk_sector_data_t                  vsnp_data;
  logic                             vsnp_data_ready;
  bk_evt_t                          evt;
  logic                             err_valid;
  bk_err_t                          err;

  bk_host #(
      .CFG     (BK_CFG_DEFAULT),
      .AGENT_ID(AGENT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .hreq_valid     (hreq_valid),
      .hreq           (hreq),
      .hreq_ready     (hreq_ready),
      .hrsp_valid     (hrsp_valid),
      .hrsp           (hrsp),
      .hrsp_ready     (hrsp_ready),
      .snp_valid      (snp_valid),
      .snp            (snp),
      .snp_ready      (snp_ready),
      .srsp_valid     (srsp_valid),
      .srsp           (srsp),
      .srsp_ready     (srsp_ready),
      .own_valid      (own_valid),
      .own            (own),
      .own_ready      (own_ready),
      .ack_valid      (ack_valid),
      .ack            (ack),
      .ack_ready      (ack_ready),
      .flp_own_valid  (flp_own_valid),
      .flp_own        (flp_own),
      .flp_own_ready  (flp_own_ready),
      .flp_grant_valid(flp_grant_valid),
      .flp_grant      (flp_grant),
      .wbf_valid      (wbf_valid),
      .wbf            (wbf),
      .wbf_ready      (wbf_ready),
      .wback_valid    (wback_valid),
      .wback          (wback),
      .hfill_valid    (hfill_valid),
      .hfill          (hfill),
      .hfill_ready    (hfill_ready),
      .snp_cand_valid (snp_cand_valid),
      .snp_cand       (snp_cand),
      .snp_grant      (snp_grant),
      .snp_hold       (snp_hold),
      .snp_res_valid  (snp_res_valid),
      .snp_res        (snp_res),
      .snp_data_valid (snp_data_valid),
      .snp_data       (snp_data),
      .vsnp_data_valid(vsnp_data_valid),
      .vsnp_data      (vsnp_data),
      .vsnp_data_ready(vsnp_data_ready),
      .evt            (evt),
      .err_valid      (err_valid),
      .err            (err)
  );

  // test state
  phase_e                                                 phase;
  longint                                                 cycle;
  longint                                                 phase_start;
  int                                                     ready_level;
  int                                                     quiet;
  int                                                     own_passed;
  int                                                     flip_passed;
  int                                                     wb_passed;
  logic                                                   wb_started;

  // expected traffic
  bk_hreq_flit_t                                          exp_own            [         $];
  bk_hreq_flit_t                                          exp_flip           [         $];
  bk_hreq_flit_t                                          exp_wb             [         $];
  bk_fill_t                                               exp_fill           [         $];
  bk_wb_done_t                                            exp_wback          [         $];
  bk_ack_t                                                exp_flp            [         $];
  bk_ack_t                                                exp_fack           [         $];
  ack_seen_t                                              exp_ack            [         $];
  bk_err_t                                                exp_err            [         $];
  answer_t                                                pending            [         $];
  bk_hrsp_flit_t                                          hrsp_queue         [         $];
  vsnp_job_t                                              vsnp_queue         [         $];
  logic                                                   wb_open_seen;
  logic                                                   wb_sending;
  logic          [    BK_SECTORS-1:0]                     wb_left;
  logic                                                   wb_half;
  bk_hreq_flit_t                                          wb_header;
  logic          [               3:0][BK_SECTOR_BITS-1:0] wb_data;

  // receiver model of the response channel
  logic                                                   model_open;
  logic                                                   model_drop;
  bk_hrsp_flit_t                                          model_header;
  int                                                     model_index;
  logic                                                   model_discard;
  logic          [  BK_FLIT_BITS-1:0]                     model_half;
  logic          [    BK_SECTORS-1:0]                     model_flip_open    [        16];
  logic                                                   model_release_open [        16];
  logic          [BK_PAGE_LINE_W-1:0]                     model_page;

  // flip source
  logic          [BK_PAGE_LINE_W-1:0]                     flip_page;
  logic                                                   flip_busy          [        16];
  int                                                     flip_left          [        16];
  logic                                                   flip_stray         [        16];
  logic                                                   stray_done;

  // snoops, by id
  logic                                                   s_busy             [       256];
  bk_snp_t                                                s_snoop            [       256];
  bk_snp_res_t                                            s_res              [       256];
  logic          [               3:0][BK_SECTOR_BITS-1:0] s_data             [       256];
  longint                                                 s_valid_at         [       256];
  longint                                                 s_base             [       256];
  longint                                                 s_vlast            [       256];
  int                                                     s_vleft            [       256];
  logic                                                   s_granted          [       256];
  logic                                                   s_started          [       256];
  int                                                     s_index            [       256];
  logic                                                   srsp_open;
  logic          [   BK_SNP_ID_W-1:0]                     srsp_id;
  int                                                     outstanding_snoops;
  logic          [   BK_SNP_ID_W-1:0]                     next_id;

  // tag pipe schedule, by the edge at which the agent samples
  logic                                                   res_at_valid       [  BK_PIPES] [RING];
  logic          [   BK_SNP_ID_W-1:0]                     res_at_id          [  BK_PIPES] [RING];
  logic                                                   data_at_valid      [BK_SECTORS] [RING];
  logic          [   BK_SNP_ID_W-1:0]                     data_at_id         [BK_SECTORS] [RING];
  logic          [      BK_PIPES-1:0]                     grant_enable;

  // previous cycle, for the stability checks
  logic                                                   hreq_hold;
  bk_hreq_flit_t                                          hreq_prev;
  logic                                                   srsp_hold;
  bk_srsp_flit_t                                          srsp_prev;
  logic                                                   hfill_hold;
  bk_fill_t                                               hfill_prev;
  int                                                     errors_seen        [        16];

  function automatic logic [BK_FLIT_BITS-1:0] random_flit();
    logic [BK_FLIT_BITS-1:0] value;
    for (int i = 0; i < BK_FLIT_BITS / 32; i++) value[i*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [BK_SECTORS-1:0] random_mask();
    return 4'($urandom_range(1, 15));
  endfunction

  function automatic logic [BK_SECTORS-1:0] random_subset(input logic [BK_SECTORS-1:0] mask);
    return mask & 4'($urandom);
  endfunction

  function automatic logic [1:0] nth_sector(input logic [BK_SECTORS-1:0] mask, input int k);
    int seen = 0;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (mask[s]) begin
        if (seen == k) return 2'(s);
        seen++;
      end
    end
    return 2'd0;
  endfunction

  function automatic int count(input logic [BK_SECTORS-1:0] mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]) + int'(mask[3]);
  endfunction

  function automatic int rank(input logic [BK_SECTORS-1:0] mask, input int sector);
    int result = 0;
    for (int s = 0; s < sector; s++) if (mask[s]) result++;
    return result;
  endfunction

  function automatic logic chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endtask

  // flits of a host answer, with an optional fault
  task automatic emit(input answer_t answer);
    bk_hrsp_flit_t flits[$];
    bk_hrsp_flit_t flit;
    logic has_data;
    int total;
    int victim;
    has_data = answer.header.op == BK_HRSP_GRANT && answer.header.status == BK_STATUS_OK &&
        answer.header.datamask != '0;
    total = has_data ? 2 * count(answer.header.datamask) : 1;
    for (int k = 0; k < total; k++) begin
      flit = answer.header;
      flit.data = '0;
      if (has_data) begin
        flit.sector = nth_sector(answer.header.datamask, k / 2);
        flit.half = k[0];
        flit.data = flit.half ? answer.data[flit.sector][BK_SECTOR_BITS-1:BK_FLIT_BITS] :
            answer.data[flit.sector][BK_FLIT_BITS-1:0];
      end
      flit.last = k == total - 1;
      flits.push_back(flit);
    end
    victim = $urandom_range(0, total - 1);
    case (answer.corrupt)
      3'd1: flits[victim].sector = flits[victim].sector + 2'd1;
      3'd2: flits[victim].half = !flits[victim].half;
      3'd3: flits[victim].last = !flits[victim].last;
      3'd4: flits[victim].txn = flits[victim].txn ^ 8'h01;
      3'd5: begin
        flit = flits[total-1];
        flits.push_back(flit);
      end
      3'd6: flits[victim].excl = ~flits[victim].excl;
      default: ;
    endcase
    foreach (flits[k]) hrsp_queue.push_back(flits[k]);
  endtask

  // receive rules of the response channel, one accepted flit at a time
  task automatic model_flit(input bk_hrsp_flit_t flit);
    logic has_data;
    logic [1:0] want_sector;
    logic want_half;
    logic want_last;
    logic same;
    int total;
    int index;
    logic [BK_SECTORS-1:0] open;
    bk_fill_t record;
    if (model_drop) begin
      model_drop = !flit.last;
      return;
    end
    if (!model_open) begin
      has_data = flit.op == BK_HRSP_GRANT && flit.status == BK_STATUS_OK && flit.datamask != '0;
      want_sector = has_data ? nth_sector(flit.datamask, 0) : 2'd0;
      if (flit.sector != want_sector || flit.half || flit.last == has_data) begin
        exp_err.push_back('{code: BK_ERR_FLIT_COUNT, addr: '0});
        model_drop = !flit.last;
        return;
      end
      model_header = flit;
      model_index = 1;
      model_open = has_data;
      model_discard = flit.txn >= BK_TXN_FLIP_BASE;
      model_half = flit.data;
      index = int'(flit.txn[3:0]);
      if (flit.op == BK_HRSP_WB_ACK) begin
        if (flit.txn < BK_TXN_FLIP_BASE) begin
          exp_wback.push_back('{txn: BK_TRACKER_W'(flit.txn), status: BK_STATUS_OK});
        end else if (flit.txn < BK_TXN_FLIP_BASE + 16 && model_release_open[index]) begin
          model_release_open[index] = 1'b0;
          exp_flp.push_back('{txn: flit.txn, mask: 4'b1111, status: BK_STATUS_OK});
        end else begin
          exp_err.push_back('{code: BK_ERR_WB_ACK, addr: '0});
        end
      end else if (flit.txn >= BK_TXN_FLIP_BASE) begin
        open = (flit.txn < BK_TXN_FLIP_BASE + 16) ? model_flip_open[index] : '0;
        if (open == '0) begin
          exp_err.push_back('{code: BK_ERR_GRANT_IDLE, addr: '0});
          model_open = 1'b0;
          model_drop = has_data;
        end else if (flit.granted == '0 || (flit.granted & ~open) != '0) begin
          exp_err.push_back('{code: BK_ERR_GRANT_SECTOR, addr: {model_page, flit.txn[3:0], 8'h00}});
          model_open = 1'b0;
          model_drop = has_data;
        end else begin
          model_flip_open[index] = open & ~flit.granted;
          exp_fack.push_back('{txn: flit.txn, mask: flit.granted, status: flit.status});
          exp_flp.push_back('{txn: flit.txn, mask: flit.granted, status: flit.status});
          if (flit.status == BK_STATUS_ERR) begin
            exp_err.push_back('{code: BK_ERR_GRANT_STATUS, addr: {model_page, flit.txn[3:0], 8'h00}});
          end
        end
      end else begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (flit.granted[s] && (flit.status == BK_STATUS_ERR || !flit.datamask[s])) begin
            record = '0;
            record.txn = BK_MSHR_W'(flit.txn);
            record.sector = 2'(s);
            record.excl = flit.status == BK_STATUS_OK && flit.excl[s];
            record.status = flit.status;
            exp_fill.push_back(record);
          end
        end
      end
      return;
    end
    total = 2 * count(model_header.datamask);
    want_sector = nth_sector(model_header.datamask, model_index / 2);
    want_half = model_index[0];
    want_last = model_index == total - 1;
    same = flit.op == model_header.op && flit.txn == model_header.txn && flit.granted == model_header.granted &&
        flit.excl == model_header.excl && flit.datamask == model_header.datamask &&
        flit.status == model_header.status;
    if (!same || flit.sector != want_sector || flit.half != want_half || flit.last != want_last) begin
      exp_err.push_back('{code: BK_ERR_FLIT_COUNT, addr: '0});
      model_open = 1'b0;
      model_drop = !flit.last;
      return;
    end
    if (!flit.half) begin
      model_half = flit.data;
    end else if (!model_discard && model_header.granted[flit.sector]) begin
      record = '0;
      record.txn = BK_MSHR_W'(model_header.txn);
      record.sector = flit.sector;
      record.has_data = 1'b1;
      record.excl = model_header.excl[flit.sector];
      record.status = BK_STATUS_OK;
      record.data = {flit.data, model_half};
      exp_fill.push_back(record);
    end
    model_index++;
    if (flit.last) model_open = 1'b0;
  endtask

  // host answers to the requests it sees
  task automatic answer_request(input bk_hreq_flit_t flit);
    answer_t answer;
    logic [BK_SECTORS-1:0] rest;
    logic [BK_SECTORS-1:0] part;
    int index;
    answer = '0;
    answer.header.agent = AGENT;
    answer.header.txn = flit.txn;
    index = int'(flit.txn[3:0]);
    if (flit.op == BK_HREQ_WRITEBACK) begin
      answer.header.op = BK_HRSP_WB_ACK;
      pending.push_back(answer);
    end else if (flit.op == BK_HREQ_RELEASE) begin
      answer.header.op = BK_HRSP_WB_ACK;
      pending.push_back(answer);
      flip_left[index]++;
      if (chance(15)) begin
        pending.push_back(answer);
        flip_left[index]++;
      end
    end else if (flit.txn >= BK_TXN_FLIP_BASE) begin
      answer.header.op = BK_HRSP_GRANT;
      rest = flit.mask;
      while (rest != '0) begin
        part = chance(50) ? rest : random_subset(rest);
        if (part == '0) part = rest;
        rest = rest & ~part;
        answer.header.granted = part;
        answer.header.status = chance(20) ? BK_STATUS_ERR : BK_STATUS_OK;
        answer.header.excl = answer.header.status == BK_STATUS_OK ? part : '0;
        // a faulty host may attach data to a no-data grant, which the agent must swallow
        answer.header.datamask = (answer.header.status == BK_STATUS_OK && chance(10)) ? part : '0;
        for (int s = 0; s < BK_SECTORS; s++) answer.data[s] = {random_flit(), random_flit()};
        pending.push_back(answer);
        flip_left[index]++;
      end
      // a repeated grant, of the last part or of half the line, answered as the model decides
      if (chance(15)) begin
        if (chance(50)) answer.header.granted = 4'b0011;
        answer.header.excl = answer.header.status == BK_STATUS_OK ? answer.header.granted : '0;
        answer.header.datamask = '0;
        pending.push_back(answer);
        flip_left[index]++;
      end
    end else begin
      answer.header.op = BK_HRSP_GRANT;
      rest = flit.mask;
      while (rest != '0) begin
        part = chance(60) ? rest : random_subset(rest);
        if (part == '0) part = rest;
        rest = rest & ~part;
        answer.header.granted = part;
        answer.header.status = chance(10) ? BK_STATUS_ERR : BK_STATUS_OK;
        if (answer.header.status == BK_STATUS_OK) begin
          answer.header.excl = (flit.op == BK_HREQ_RD_SHARED) ? random_subset(part) : part;
          answer.header.datamask = (flit.op == BK_HREQ_UPGRADE) ? random_subset(part) : part;
        end else begin
          answer.header.excl = '0;
          answer.header.datamask = '0;
        end
        for (int s = 0; s < BK_SECTORS; s++) begin
          answer.data[s] = {random_flit(), random_flit()};
        end
        answer.corrupt = chance(6) ? 3'($urandom_range(1, 6)) : 3'd0;
        pending.push_back(answer);
      end
    end
  endtask

  // bank slots of a snoop granted in the cycle that ends at edge
  function automatic logic slots_free(input logic [BK_SNP_ID_W-1:0] id, input longint edge_at,
                                      input logic [BK_SECTORS-1:0] taken[RING]);
    logic [BK_SECTORS-1:0] bank;
    bank = s_res[id].bank_data;
    for (int s = 0; s < BK_SECTORS; s++) begin
      if (bank[s]) begin
        if (data_at_valid[s][(edge_at+4+rank(s_snoop[id].mask, s))%RING]) return 1'b0;
        if (taken[(edge_at+4+rank(s_snoop[id].mask, s))%RING][s]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // tag pipe arbiter stand-in: grants a snoop only when its bank slots are free. During the cycle that
  // ends at edge n the counter already reads n.
  always_comb begin
    logic [ BK_SECTORS-1:0] taken[RING];
    logic [BK_SNP_ID_W-1:0] id;
    for (int t = 0; t < RING; t++) taken[t] = '0;
    for (int p = 0; p < BK_PIPES; p++) begin
      id = snp_cand[p].snp_id;
      snp_grant[p] = snp_cand_valid[p] && grant_enable[p] && slots_free(id, cycle, taken);
      if (snp_grant[p]) begin
        for (int s = 0; s < BK_SECTORS; s++) begin
          if (s_res[id].bank_data[s]) taken[(cycle+4+rank(s_snoop[id].mask, s))%RING][s] = 1'b1;
        end
      end
    end
  end

  // a new snoop with its scripted outcome
  task automatic new_snoop(input logic clean);
    bk_snp_t value;
    bk_snp_res_t result;
    logic [BK_SNP_ID_W-1:0] id;
    id = next_id;
    while (s_busy[id]) id = id + 8'd1;
    next_id = id + 8'd1;
    value.agent = AGENT;
    value.op = chance(50) ? BK_SNP_INV : BK_SNP_SHARED;
    value.id = id;
    value.line = {$urandom, 8'($urandom)};
    value.mask = random_mask();
    result = '0;
    result.id = id;
    result.op = value.op;
    result.mask = value.mask;
    if (!clean && chance(8)) begin
      result.error = 1'b1;
    end else begin
      result.kept_s = value.op == BK_SNP_SHARED ? random_subset(value.mask) : '0;
      if (!clean) begin
        result.bank_data = random_subset(value.mask);
        result.victim_data = random_subset(value.mask & ~result.bank_data);
        result.wbpend = random_subset(value.mask & ~result.bank_data & ~result.victim_data);
      end
    end
    s_busy[id]  = 1'b1;
    s_snoop[id] = value;
    s_res[id]   = result;
    for (int s = 0; s < BK_SECTORS; s++) s_data[id][s] = {random_flit(), random_flit()};
    s_started[id] = 1'b0;
    s_index[id] = 0;
    s_granted[id] = 1'b0;
    s_vleft[id] = 0;
    s_base[id] = 0;
    s_vlast[id] = 0;
    s_valid_at[id] = -1;
    snp <= value;
    snp_valid <= 1'b1;
    outstanding_snoops++;
  endtask

  function automatic bk_srsp_flit_t expected_srsp(input logic [BK_SNP_ID_W-1:0] id, input int k);
    bk_srsp_flit_t flit;
    logic [BK_SECTORS-1:0] datamask;
    datamask = s_res[id].bank_data | s_res[id].victim_data;
    flit = '0;
    flit.agent = AGENT;
    flit.op = BK_SRSP_SNOOP;
    flit.id = id;
    flit.mask = s_snoop[id].mask;
    flit.kept_s = s_res[id].kept_s;
    flit.datamask = datamask;
    flit.wbpend = s_res[id].wbpend;
    flit.error = s_res[id].error;
    if (datamask == '0) begin
      flit.last = 1'b1;
    end else begin
      flit.sector = nth_sector(datamask, k / 2);
      flit.half = k[0];
      flit.last = k == 2 * count(datamask) - 1;
      flit.data = flit.half ? s_data[id][flit.sector][BK_SECTOR_BITS-1:BK_FLIT_BITS] :
          s_data[id][flit.sector][BK_FLIT_BITS-1:0];
    end
    return flit;
  endfunction

  function automatic longint complete_at(input logic [BK_SNP_ID_W-1:0] id);
    return (s_vlast[id] > s_base[id]) ? s_vlast[id] : s_base[id];
  endfunction

  task automatic check_srsp(input bk_srsp_flit_t flit);
    bk_srsp_flit_t want;
    ack_seen_t seen;
    if (flit.op == BK_SRSP_COMPACK) begin
      if (srsp_open) fail("acknowledge inside a snoop response");
      if (flit.kept_s != '0 || flit.datamask != '0 || flit.wbpend != '0 || flit.error || flit.sector != '0 ||
          flit.half || !flit.last || flit.data != '0 || flit.agent != AGENT) begin
        fail($sformatf("malformed acknowledge %p", flit));
      end
      if (flit.id >= BK_TXN_FLIP_BASE) begin
        if (exp_fack.size() == 0) fail("unexpected flip acknowledge");
        else if (exp_fack[0].txn != flit.id || exp_fack[0].mask != flit.mask) begin
          fail($sformatf(
               "flip acknowledge %0d/%b, expected %0d/%b",
               flit.id,
               flit.mask,
               exp_fack[0].txn,
               exp_fack[0].mask
               ));
        end
        if (exp_fack.size() != 0) void'(exp_fack.pop_front());
      end else begin
        if (exp_ack.size() == 0) begin
          fail("unexpected acknowledge");
        end else begin
          seen = exp_ack.pop_front();
          if (seen.ack.txn != flit.id || seen.ack.mask != flit.mask)
            fail("acknowledge out of order or wrong");
          // every snoop that the agent could have answered before taking this acknowledge
          for (int id = 0; id < 256; id++) begin
            if (s_busy[id] && !s_started[id] && s_granted[id] && s_vleft[id] == 0 && complete_at(
                    8'(id)
                ) + 1 <= seen.cycle) begin
              fail($sformatf(
                   "acknowledge taken at %0d ahead of snoop %0d complete at %0d",
                   seen.cycle,
                   id,
                   complete_at(
                       8'(id)
                   )
                   ));
            end
          end
        end
      end
      return;
    end
    if (srsp_open && flit.id != srsp_id) fail("snoop responses interleaved");
    if (!s_busy[flit.id]) begin
      fail($sformatf("response for unknown snoop %0d", flit.id));
      return;
    end
    want = expected_srsp(flit.id, s_index[flit.id]);
    if (flit != want) fail($sformatf("snoop response flit\n got %p\nwant %p", flit, want));
    s_started[flit.id] = 1'b1;
    s_index[flit.id]++;
    srsp_open = !flit.last;
    srsp_id   = flit.id;
    if (flit.last) begin
      s_busy[flit.id] = 1'b0;
      outstanding_snoops--;
      snoops_done++;
    end
  endtask

  task automatic check_hreq(input bk_hreq_flit_t flit);
    bk_hreq_flit_t want;
    if (flit.agent != AGENT) fail("request agent field");
    if (wb_open_seen && flit.op != BK_HREQ_WRITEBACK) fail("request inside a write-back");
    if (flit.op == BK_HREQ_WRITEBACK) begin
      if (exp_wb.size() == 0) begin
        fail("unexpected write-back flit");
        return;
      end
      want = exp_wb.pop_front();
      wb_open_seen = !flit.last;
    end else if (flit.txn >= BK_TXN_FLIP_BASE) begin
      if (exp_flip.size() == 0) begin
        fail("unexpected flip request");
        return;
      end
      want = exp_flip.pop_front();
    end else begin
      if (exp_own.size() == 0) begin
        fail("unexpected ownership request");
        return;
      end
      want = exp_own.pop_front();
    end
    if (flit != want) fail($sformatf("request flit\n got %p\nwant %p", flit, want));
    if (flit.last) answer_request(flit);
  endtask

  task automatic check_fill(input bk_fill_t fill);
    int found = -1;
    foreach (exp_fill[i]) begin
      if (found < 0 && exp_fill[i].txn == fill.txn && exp_fill[i].sector == fill.sector &&
          exp_fill[i].has_data == fill.has_data && exp_fill[i].excl == fill.excl &&
          exp_fill[i].status == fill.status && (!fill.has_data || exp_fill[i].data == fill.data)) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "unexpected fill txn %0d sector %0d data %b excl %b status %0d",
           fill.txn,
           fill.sector,
           fill.has_data,
           fill.excl,
           fill.status
           ));
    end else exp_fill.delete(found);
    fills_seen++;
  endtask

  task automatic check_err(input bk_err_t value);
    int found = -1;
    foreach (exp_err[i]) if (found < 0 && exp_err[i] == value) found = i;
    if (found < 0) fail($sformatf("unexpected error %s at %h", value.code.name(), value.addr));
    else exp_err.delete(found);
    errors_seen[value.code]++;
  endtask

  // per-phase readiness of the environment
  function automatic logic ready_draw();
    case (ready_level)
      0: return 1'b1;
      1: return chance(80);
      2: return chance(40);
      default: return chance(15);
    endcase
  endfunction

  // everything on one edge: sample the agent's outputs, then drive the next cycle
  always @(posedge clk) begin
    logic fire;
    if (phase == PH_RESET) begin
      if (cycle == RESET_CYCLES) begin
        phase <= PH_DISABLED;
        rst_n <= 1'b1;
      end
    end else begin
      // stability of held outputs
      if (hreq_hold && !(hreq_valid && hreq == hreq_prev)) fail("request flit changed while stalled");
      if (srsp_hold && !(srsp_valid && srsp == srsp_prev)) fail("snoop-response flit changed while stalled");
      if (hfill_hold && !(hfill_valid && hfill == hfill_prev)) fail("fill record changed while stalled");
      if (!enable && (hrsp_ready || snp_ready)) fail("ready while disabled");

      // snoop-response latency when idle
      if (srsp_valid && srsp.op == BK_SRSP_SNOOP && s_busy[srsp.id] && s_index[srsp.id] == 0 &&
          phase == PH_LATENCY && s_valid_at[srsp.id] >= 0) begin
        if (cycle - s_valid_at[srsp.id] > IDLE_BOUND) fail("idle snoop latency above bound");
        if (int'(cycle - s_valid_at[srsp.id]) > max_idle_latency) begin
          max_idle_latency = int'(cycle - s_valid_at[srsp.id]);
        end
        s_valid_at[srsp.id] = -1;
      end

      // outputs of the agent
      if (hreq_valid && hreq_ready) check_hreq(hreq);
      if (srsp_valid && srsp_ready) check_srsp(srsp);
      if (hfill_valid && hfill_ready) check_fill(hfill);
      if (evt != '0) fail("event raised by the agent");
      if (wback_valid) begin
        if (exp_wback.size() == 0) fail("unexpected write-back acknowledge");
        else if (exp_wback.pop_front() != wback) fail("write-back acknowledge");
      end
      if (flp_grant_valid) begin
        if (exp_flp.size() == 0) fail($sformatf("unexpected flip grant %p", flp_grant));
        else if (exp_flp[0] != flp_grant)
          fail($sformatf("flip grant %p, expected %p", flp_grant, exp_flp[0]));
        if (exp_flp.size() != 0) void'(exp_flp.pop_front());
      end
      if (err_valid) check_err(err);

      // round-robin fairness: a waiting source sees at most three other messages leave first
      if (hreq_valid && hreq_ready && hreq.last) begin
        if (own_valid && !own_ready) own_passed++;
        if (flp_own_valid && !flp_own_ready) flip_passed++;
        if (wbf_valid && !wbf_ready && !wb_started) wb_passed++;
      end
      if (own_valid && own_ready) own_passed = 0;
      if (flp_own_valid && flp_own_ready) flip_passed = 0;
      if (wbf_valid && wbf_ready) begin
        wb_passed  = 0;
        wb_started = !wbf.last;
      end
      if (own_passed > 3 || flip_passed > 3 || wb_passed > 3) fail("request source starved");

      // inputs taken by the agent
      if (own_valid && own_ready) own_valid <= 1'b0;
      if (flp_own_valid && flp_own_ready) flp_own_valid <= 1'b0;
      if (ack_valid && ack_ready) begin
        exp_ack.push_back('{ack: ack, cycle: cycle});
        ack_valid <= 1'b0;
      end
      if (snp_valid && snp_ready) snp_valid <= 1'b0;
      if (hrsp_valid && hrsp_ready) begin
        model_flit(hrsp);
        if (hrsp.txn >= BK_TXN_FLIP_BASE && hrsp.txn < BK_TXN_FLIP_BASE + 16 && hrsp.last) begin
          if (flip_stray[hrsp.txn[3:0]]) begin
            flip_stray[hrsp.txn[3:0]] = 1'b0;
          end else begin
            flip_left[hrsp.txn[3:0]]--;
            if (flip_left[hrsp.txn[3:0]] == 0) flip_busy[hrsp.txn[3:0]] = 1'b0;
          end
        end
        void'(hrsp_queue.pop_front());
      end

      // a flip line is open from the cycle its request is taken, after this edge's response
      if (flp_own_valid && flp_own_ready) begin
        if (flp_own.op == BK_HREQ_UPGRADE) model_flip_open[flp_own.txn[3:0]] = flp_own.mask;
        else model_release_open[flp_own.txn[3:0]] = 1'b1;
        model_page = flp_own.line[BK_LINE_W-1:4];
      end
      if (vsnp_data_valid && vsnp_data_ready) begin
        s_vleft[vsnp_data.tag]--;
        s_vlast[vsnp_data.tag] = cycle;
        void'(vsnp_queue.pop_front());
      end

      // granted snoops: outcome at T3, bank data at c+4+k, victim data later
      for (int p = 0; p < BK_PIPES; p++) begin
        if (snp_cand_valid[p] && snp_grant[p]) begin
          logic [BK_SNP_ID_W-1:0] id;
          id = snp_cand[p].snp_id;
          if (!s_busy[id] || snp_cand[p].line != s_snoop[id].line || snp_cand[p].mask != s_snoop[id].mask ||
              snp_cand[p].snp_op != s_snoop[id].op || snp_cand[p].kind != BK_KIND_SNOOP ||
              snp_cand[p].line[0] != 1'(p)) begin
            fail($sformatf("snoop candidate %p", snp_cand[p]));
          end else begin
            res_at_valid[p][(cycle+3)%RING] <= 1'b1;
            res_at_id[p][(cycle+3)%RING] <= id;
            s_granted[id] = 1'b1;
            s_base[id] = cycle + 3;
            for (int s = 0; s < BK_SECTORS; s++) begin
              if (s_res[id].bank_data[s]) begin
                data_at_valid[s][(cycle+4+rank(s_snoop[id].mask, s))%RING] <= 1'b1;
                data_at_id[s][(cycle+4+rank(s_snoop[id].mask, s))%RING] <= id;
                if (cycle + 4 + rank(s_snoop[id].mask, s) > s_base[id]) begin
                  s_base[id] = cycle + 4 + rank(s_snoop[id].mask, s);
                end
              end
              if (s_res[id].victim_data[s]) begin
                vsnp_queue.push_back('{id: id, sector: 2'(s), data: s_data[id][s], not_before: cycle + 5
                                     });
                s_vleft[id]++;
              end
            end
            if (s_res[id].error)
              exp_err.push_back('{code: BK_ERR_SNP_DEVICE, addr: {s_snoop[id].line, 8'h00}});
          end
        end
      end

      // drive the scheduled pipe outputs for the next edge
      for (int p = 0; p < BK_PIPES; p++) begin
        snp_res_valid[p] <= res_at_valid[p][(cycle+1)%RING];
        snp_res[p] <= s_res[res_at_id[p][(cycle+1)%RING]];
        res_at_valid[p][(cycle+1)%RING] <= 1'b0;
      end
      for (int s = 0; s < BK_SECTORS; s++) begin
        snp_data_valid[s] <= data_at_valid[s][(cycle+1)%RING];
        snp_data[s].tag <= data_at_id[s][(cycle+1)%RING];
        snp_data[s].sector <= 2'(s);
        snp_data[s].data <= s_data[data_at_id[s][(cycle+1)%RING]][s];
        data_at_valid[s][(cycle+1)%RING] <= 1'b0;
      end
      for (int p = 0; p < BK_PIPES; p++) begin
        grant_enable[p] <= (phase == PH_LATENCY || phase == PH_DRAIN) ? 1'b1 : chance(60);
      end

      // victim snoop data, one sector at a time
      if (!(vsnp_data_valid && !vsnp_data_ready)) begin
        if (vsnp_queue.size() != 0 && vsnp_queue[0].not_before <= cycle && chance(50)) begin
          vsnp_data_valid <= 1'b1;
          vsnp_data <= '{tag: vsnp_queue[0].id, sector: vsnp_queue[0].sector, data: vsnp_queue[0].data};
        end else begin
          vsnp_data_valid <= 1'b0;
        end
      end

      // host answers, in any order
      if (pending.size() != 0 && chance(30)) begin
        int pick;
        pick = $urandom_range(0, pending.size() - 1);
        emit(pending[pick]);
        pending.delete(pick);
      end
      if (!(hrsp_valid && !hrsp_ready)) begin
        if (hrsp_queue.size() != 0 && (phase == PH_DISABLED || chance(70))) begin
          hrsp_valid <= 1'b1;
          hrsp <= hrsp_queue[0];
        end else begin
          hrsp_valid <= 1'b0;
        end
      end

      // readiness of the host and the fill path
      hreq_ready  <= ready_draw();
      srsp_ready  <= (phase == PH_LATENCY) ? 1'b1 : ready_draw();
      hfill_ready <= ready_draw();

      // sources of the agent
      if (phase == PH_RANDOM) begin
        if (!(own_valid && !own_ready) && chance(25)) begin
          bk_own_req_t   value;
          bk_hreq_flit_t flit;
          value.op = bk_hreq_op_e'($urandom_range(0, 2));
          value.txn = 8'($urandom_range(0, 127));
          value.line = {$urandom, 8'($urandom)};
          value.mask = random_mask();
          value.nodata = 1'b0;
          own <= value;
          own_valid <= 1'b1;
          flit = '0;
          flit.agent = AGENT;
          flit.op = value.op;
          flit.txn = value.txn;
          flit.line = value.line;
          flit.mask = value.mask;
          flit.last = 1'b1;
          exp_own.push_back(flit);
        end
        if (!(flp_own_valid && !flp_own_ready) && chance(4)) begin
          int   index;
          logic idle;
          index = $urandom_range(0, 15);
          idle  = 1'b1;
          for (int i = 0; i < 16; i++) if (flip_busy[i]) idle = 1'b0;
          if (idle && chance(10)) flip_page = {$urandom, 4'($urandom)};
          if (!flip_busy[index]) begin
            bk_own_req_t   value;
            bk_hreq_flit_t flit;
            value.op = chance(60) ? BK_HREQ_UPGRADE : BK_HREQ_RELEASE;
            value.txn = BK_TXN_FLIP_BASE + 8'(index);
            value.line = {flip_page, 4'(index)};
            value.mask = 4'b1111;
            value.nodata = 1'b1;
            flp_own <= value;
            flp_own_valid <= 1'b1;
            flip_busy[index] = 1'b1;
            flip_left[index] = 0;
            stray_done = 1'b0;
            flit = '0;
            flit.agent = AGENT;
            flit.op = value.op;
            flit.txn = value.txn;
            flit.line = value.line;
            flit.mask = value.mask;
            flit.nodata = value.op == BK_HREQ_UPGRADE;
            flit.last = 1'b1;
            exp_flip.push_back(flit);
          end
        end
        // early grant for a waiting upgrade, which must be refused as idle until the request is taken
        if (flp_own_valid && !flp_own_ready && flp_own.op == BK_HREQ_UPGRADE && !stray_done) begin
          if (chance(50)) begin
            bk_hrsp_flit_t flit;
            int at;
            at = 0;
            while (at < hrsp_queue.size() && !hrsp_queue[at].last) at++;
            if (at < hrsp_queue.size()) at++;
            flit = '0;
            flit.agent = AGENT;
            flit.op = BK_HRSP_GRANT;
            flit.txn = flp_own.txn;
            flit.granted = random_subset(flp_own.mask);
            if (flit.granted == '0) flit.granted = flp_own.mask;
            flit.excl = flit.granted;
            flit.last = 1'b1;
            hrsp_queue.insert(at, flit);
            flip_stray[flp_own.txn[3:0]] = 1'b1;
            stray_done = 1'b1;
          end
        end
        if (!(ack_valid && !ack_ready) && chance(20)) begin
          ack <= '{txn: 8'($urandom_range(0, 127)), mask: random_mask(), status: BK_STATUS_OK};
          ack_valid <= 1'b1;
        end
        if (!(snp_valid && !snp_ready) && outstanding_snoops < 12 && chance(12)) new_snoop(1'b0);
        if (chance(1)) begin
          answer_t bogus;
          bogus = '0;
          bogus.header.op = chance(50) ? BK_HRSP_GRANT : BK_HRSP_WB_ACK;
          bogus.header.txn = 8'($urandom_range(144, 255));
          bogus.header.granted = random_mask();
          bogus.header.datamask = random_subset(bogus.header.granted);
          pending.push_back(bogus);
        end
      end else if (own_valid && own_ready) begin
        own_valid <= 1'b0;
      end

      // write-back messages, with gaps between flits
      fire = wbf_valid && wbf_ready;
      if (fire) begin
        bk_hreq_flit_t want;
        want = wbf;
        want.agent = AGENT;
        exp_wb.push_back(want);
        if (wbf.last) wb_sending = 1'b0;
      end
      if (!(wbf_valid && !wbf_ready)) begin
        if (!wb_sending && phase == PH_RANDOM && chance(5)) begin
          wb_sending = 1'b1;
          wb_header = '0;
          wb_header.agent = 4'($urandom);
          wb_header.op = BK_HREQ_WRITEBACK;
          wb_header.txn = 8'($urandom_range(0, 127));
          wb_header.line = {$urandom, 8'($urandom)};
          wb_header.mask = random_mask();
          wb_left = wb_header.mask;
          wb_half = 1'b0;
          for (int s = 0; s < BK_SECTORS; s++) wb_data[s] = {random_flit(), random_flit()};
        end else if (fire && !wbf.last) begin
          if (wb_half) wb_left[nth_sector(wb_left, 0)] = 1'b0;
          wb_half = !wb_half;
        end
        if (wb_sending && chance(70)) begin
          bk_hreq_flit_t flit;
          flit = wb_header;
          flit.sector = nth_sector(wb_left, 0);
          flit.half = wb_half;
          flit.last = wb_half && count(wb_left) == 1;
          flit.data = wb_half ? wb_data[flit.sector][BK_SECTOR_BITS-1:BK_FLIT_BITS] :
              wb_data[flit.sector][BK_FLIT_BITS-1:0];
          wbf <= flit;
          wbf_valid <= 1'b1;
        end else begin
          wbf_valid <= 1'b0;
        end
      end

      // phases
      case (phase)
        PH_DISABLED: begin
          if (cycle == RESET_CYCLES + DISABLED_CYCLES) begin
            enable <= 1'b1;
            phase <= PH_LATENCY;
            phase_start <= cycle;
            ready_level <= 0;
          end else if (!snp_valid) begin
            new_snoop(1'b1);
          end
          if (cycle == RESET_CYCLES + 1) begin
            bk_hrsp_flit_t flit;
            flit = '0;
            flit.op = BK_HRSP_WB_ACK;
            flit.txn = 8'd3;
            flit.last = 1'b1;
            hrsp_queue.push_back(flit);
          end
        end
        PH_LATENCY: begin
          // clean snoops are timed against the bound, the rest only checked
          if (!snp_valid && outstanding_snoops == 0 && snoops_done < int'(LATENCY_SNOOPS) + 1) begin
            new_snoop(snoops_done < int'(LATENCY_SNOOPS) / 2);
            if (snoops_done < int'(LATENCY_SNOOPS) / 2) s_valid_at[next_id-8'd1] = cycle + 1;
          end
          if (snoops_done >= int'(LATENCY_SNOOPS) + 1 && outstanding_snoops == 0) begin
            phase <= PH_RANDOM;
            phase_start <= cycle;
          end
        end
        PH_RANDOM: begin
          if ((cycle - phase_start) % 2000 == 0) ready_level <= $urandom_range(0, 3);
          if (cycle - phase_start >= longint'(CYCLES)) begin
            phase <= PH_DRAIN;
            phase_start <= cycle;
            ready_level <= 0;
          end
        end
        PH_DRAIN: begin
          // the agent may still hold records that are not visible yet, so wait for a quiet stretch
          if (pending.size() == 0 && hrsp_queue.size() == 0 && outstanding_snoops == 0 && !wb_sending &&
              vsnp_queue.size() == 0 && !own_valid && !ack_valid && !flp_own_valid && !wbf_valid &&
              !hreq_valid && !srsp_valid && !hfill_valid && !err_valid) begin
            quiet <= quiet + 1;
          end else begin
            quiet <= 0;
          end
          if (quiet > 50 && cycle - phase_start > 200) phase <= PH_DONE;
          if (cycle - phase_start > 20000) begin
            fail("drain did not finish");
            phase <= PH_DONE;
          end
        end
        default: ;
      endcase
    end

    hreq_hold <= hreq_valid && !hreq_ready;
    hreq_prev <= hreq;
    srsp_hold <= srsp_valid && !srsp_ready;
    srsp_prev <= srsp;
    hfill_hold <= hfill_valid && !hfill_ready;
    hfill_prev <= hfill;
    cycle <= cycle + 1;
  end

  // final account
  always @(posedge clk) begin
    if (phase == PH_DONE && !done) begin
      if (exp_own.size() + exp_flip.size() + exp_wb.size() != 0) fail("requests never sent");
      foreach (exp_fill[i])
      $display(
          "missing fill txn %0d sector %0d data %b excl %b status %0d",
          exp_fill[i].txn,
          exp_fill[i].sector,
          exp_fill[i].has_data,
          exp_fill[i].excl,
          exp_fill[i].status
      );
      if (exp_fill.size() != 0) fail($sformatf("%0d fill records never delivered", exp_fill.size()));
      if (exp_wback.size() + exp_flp.size() + exp_fack.size() + exp_ack.size() != 0) begin
        fail("acknowledges or flip grants never delivered");
      end
      if (exp_err.size() != 0) begin
        foreach (exp_err[i]) fail($sformatf("error %s never reported", exp_err[i].code.name()));
      end
      $display(
          "agent %0d errors reported: flit count %0d, grant idle %0d, grant sector %0d, grant status %0d, write-back acknowledge %0d, device snoop %0d",
          AGENT, errors_seen[BK_ERR_FLIT_COUNT], errors_seen[BK_ERR_GRANT_IDLE],
          errors_seen[BK_ERR_GRANT_SECTOR], errors_seen[BK_ERR_GRANT_STATUS], errors_seen[BK_ERR_WB_ACK],
          errors_seen[BK_ERR_SNP_DEVICE]);
      if (CYCLES >= 20000) begin
        if (errors_seen[BK_ERR_FLIT_COUNT] == 0 || errors_seen[BK_ERR_GRANT_IDLE] == 0 ||
            errors_seen[BK_ERR_GRANT_SECTOR] == 0 || errors_seen[BK_ERR_GRANT_STATUS] == 0 ||
            errors_seen[BK_ERR_WB_ACK] == 0 || errors_seen[BK_ERR_SNP_DEVICE] == 0) begin
          fail("an error case was never exercised");
        end
      end
      done <= 1'b1;
    end
  end

  initial begin
    errors = 0;
    snoops_done = 0;
    fills_seen = 0;
    max_idle_latency = 0;
    done = 1'b0;
    phase = PH_RESET;
    cycle = 0;
    phase_start = 0;
    ready_level = 0;
    quiet = 0;
    own_passed = 0;
    flip_passed = 0;
    stray_done = 1'b0;
    wb_passed = 0;
    wb_started = 1'b0;
    rst_n = 1'b0;
    enable = 1'b0;
    hreq_ready = 1'b0;
    hrsp_valid = 1'b0;
    hrsp = '0;
    snp_valid = 1'b0;
    snp = '0;
    srsp_ready = 1'b0;
    own_valid = 1'b0;
    own = '0;
    ack_valid = 1'b0;
    ack = '0;
    flp_own_valid = 1'b0;
    flp_own = '0;
    wbf_valid = 1'b0;
    wbf = '0;
    hfill_ready = 1'b0;
    snp_res_valid = '0;
    snp_data_valid = '0;
    vsnp_data_valid = 1'b0;
    vsnp_data = '0;
    grant_enable = '0;
    for (int p = 0; p < BK_PIPES; p++) snp_res[p] = '0;
    for (int s = 0; s < BK_SECTORS; s++) snp_data[s] = '0;
    for (int t = 0; t < RING; t++) begin
      for (int p = 0; p < BK_PIPES; p++) res_at_valid[p][t] = 1'b0;
      for (int s = 0; s < BK_SECTORS; s++) data_at_valid[s][t] = 1'b0;
    end
    for (int i = 0; i < 256; i++) begin
      s_busy[i] = 1'b0;
      s_valid_at[i] = -1;
      s_granted[i] = 1'b0;
      s_vleft[i] = 0;
    end
    for (int i = 0; i < 16; i++) begin
      flip_busy[i] = 1'b0;
      flip_left[i] = 0;
      flip_stray[i] = 1'b0;
      model_flip_open[i] = '0;
      model_release_open[i] = 1'b0;
    end
    model_open = 1'b0;
    model_drop = 1'b0;
    model_page = '0;
    flip_page = {32'h0001_2345 * SALT, 4'h0};
    wb_open_seen = 1'b0;
    wb_sending = 1'b0;
    srsp_open = 1'b0;
    outstanding_snoops = 0;
    next_id = 8'(SALT * 40);
    for (int i = 0; i < 16; i++) errors_seen[i] = 0;
    hreq_hold  = 1'b0;
    srsp_hold  = 1'b0;
    hfill_hold = 1'b0;
  end

endmodule
