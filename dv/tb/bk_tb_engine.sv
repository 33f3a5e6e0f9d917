// bench records carry whole messages and requests, of which each check reads only some fields
/* verilator lint_off UNUSEDSIGNAL */
module bk_tb_engine
  import bk_pkg::*;
  import bk_tb_pkg::*;
#(
    parameter int INST = 0,
    parameter int PORT = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        req_valid,
    output bk_eng_req_t req,
    input  logic        req_ready,
    input  logic        rsp_valid,
    input  bk_eng_rsp_t rsp,
    output logic        rsp_ready
);

  localparam int KEY = INST * BK_PORTS + PORT;
  localparam int IDS = 64;

  typedef struct {
    bit               busy;
    bit               accepted;
    bit               bad;
    tb_req_t          request;
    logic [3:0]       mask;
    logic [3:0]       got;
    logic [3:0][31:0] handle;
    longint           accept_cycle;
    longint           age;
    bit               first_seen;
    bit               overdue;
    bit               past_bound;
  } entry_t;

  entry_t entry[IDS];
  tb_req_t current;
  bit current_active;
  int current_id;
  int current_flit;
  int current_flits;
  int busy_count;
  // first cycle of the current run of cycles with every ready input of the bound high
  longint released;
  logic shared_ready;

  assign shared_ready = tb_top.host_req_ready[INST] && tb_top.host_srsp_ready[INST] &&
      tb_top.g_inst[INST].axi_ar_ready && tb_top.g_inst[INST].axi_aw_ready && tb_top.g_inst[INST].axi_w_ready;

  // request generation

  function automatic logic [511:0] random_words(input int kind);
    logic [511:0] words;
    for (int lane = 0; lane < 16; lane++) begin
      int value;
      case (kind)
        KIND_FP32: value = bk_dpi_fp32_of_int($signed($urandom_range(200)) - 100);
        KIND_INT32: value = $signed($urandom_range(2000)) - 1000;
        default: value = bk_dpi_fp32_of_int($signed($urandom_range(2000)) - 1000);
      endcase
      words[lane*32+:32] = value;
    end
    return words;
  endfunction

  function automatic logic [63:0] random_lane_strobe();
    logic [63:0] strobe;
    for (int lane = 0; lane < 16; lane++) strobe[lane*4+:4] = rand_pct(90) ? 4'hf : 4'h0;
    return strobe;
  endfunction

  function automatic tb_req_t make_random();
    tb_req_t request;
    eng_cfg_t config_now;
    int pick;
    int line;
    int kind;
    int offset;
    int length;
    config_now = eng_cfg[KEY];
    request = '0;

    if (config_now.hot_lines > 0 && rand_pct(config_now.hot_pct))
      line = config_now.base_line + int'($urandom_range(config_now.hot_lines - 1)) * config_now.stride;
    else line = config_now.base_line + int'($urandom_range(config_now.lines - 1)) * config_now.stride;

    pick = $urandom_range(99);
    if (pick < config_now.read_pct) request.opcode = BK_OP_READ;
    else if (pick < config_now.read_pct + config_now.write_pct) request.opcode = BK_OP_WRITE;
    else if (pick < config_now.read_pct + config_now.write_pct + config_now.fp_pct + config_now.int_pct) begin
      // floating-point adds stay on lines whose bit 1 is clear so that integer adds never make NaNs there
      request.opcode = line[1] ? BK_OP_ADD_INT32 : BK_OP_ADD_FP32;
    end else request.opcode = BK_OP_READ;

    pick = $urandom_range(99);
    if (pick < config_now.full_line_pct) begin
      offset = 0;
      length = 256;
    end else if (pick < config_now.full_line_pct + config_now.random_len_pct) begin
      offset = $urandom_range(255);
      length = 1 + $urandom_range(255 - offset);
      if (request.opcode != BK_OP_READ && request.opcode != BK_OP_WRITE) begin
        offset = offset & ~3;
        length = (length + 3) & ~3;
        if (offset + length > 256) length = 256 - offset;
      end
    end else begin
      offset = (config_now.fixed_sector >= 0) ? 64 * config_now.fixed_sector : 64 * $urandom_range(3);
      length = 64;
    end
    request.addr = {line_of(line), 8'(offset)};
    request.len = 9'(length);

    kind = (request.opcode == BK_OP_ADD_FP32) ? KIND_FP32 :
        (request.opcode == BK_OP_ADD_INT32) ? KIND_INT32 : KIND_WRITE;
    for (int s = 0; s < 4; s++) begin
      request.data[s] = random_words(kind);
      if (kind == KIND_WRITE) request.strb[s] = rand_pct(70) ? '1 : {$urandom, $urandom};
      else request.strb[s] = random_lane_strobe();
    end

    if (rand_pct(config_now.error_pct)) begin
      case ($urandom_range(
          3
      ))
        0: begin
          request.opcode = BK_OP_ADD_INT32;
          request.addr[1:0] = 2'd2;
          request.len = 9'd8;
        end
        1: begin
          request.opcode = BK_OP_ADD_FP32;
          request.addr[7:0] = 8'd0;
          request.len = 9'd64;
          request.strb[0][3:0] = 4'b0110;
        end
        2: begin
          request.opcode = BK_OP_READ;
          request.len = 9'd0;
        end
        default: begin
          request.opcode = BK_OP_READ;
          request.addr[7:0] = 8'd200;
          request.len = 9'd100;
        end
      endcase
    end
    request.expect_error = request_is_bad(request);
    return request;
  endfunction

  function automatic int free_id();
    int start;
    start = $urandom_range(IDS - 1);
    for (int i = 0; i < IDS; i++) begin
      int id;
      id = (start + i) % IDS;
      if (!entry[id].busy) return id;
    end
    return -1;
  endfunction

  // flit acceptance

  function automatic void flit_accepted();
    logic [1:0] sector;
    logic [63:0] strobe;
    int kind;
    entry_t e;
    e = entry[current_id];
    if (tb_trace)
      $display(
          "[%0d] engine %0d.%0d accept id %0d flit %0d: %s",
          cycle,
          INST,
          PORT,
          current_id,
          current_flit,
          describe(
              current
          )
      );
    if (current_flit == 0) begin
      e.accept_cycle = cycle;
      eng_accepted[KEY]++;
      if (eng_first_accept[KEY] < 0) eng_first_accept[KEY] = cycle;
    end
    if (!e.bad) begin
      if (current.opcode == BK_OP_READ) begin
        for (int s = 0; s < 4; s++)
        if (e.mask[s]) e.handle[s] = bk_dpi_read_begin(KEY, sector_key(current.addr[BK_ADDR_W-1:8], s));
      end else begin
        sector = bk_nth_sector(e.mask, 2'(current_flit));
        strobe = current.strb[sector] & range_strobe(current.addr, current.len, int'(sector));
        kind = (current.opcode == BK_OP_ADD_FP32) ? KIND_FP32 :
            (current.opcode == BK_OP_ADD_INT32) ? KIND_INT32 : KIND_WRITE;
        e.handle[sector] = bk_dpi_write_begin(KEY, sector_key(current.addr[BK_ADDR_W-1:8], int'(sector)),
                                              kind, current.data[sector], strobe);
      end
    end
    current_flit++;
    if (current_flit == current_flits) begin
      e.accepted = 1;
      current_active = 0;
    end
    entry[current_id] = e;
  endfunction

  // response beats

  function automatic longint since_release(input int id);
    return cycle - (released > entry[id].accept_cycle ? released : entry[id].accept_cycle);
  endfunction

  function automatic void finish(input int id);
    if (eng_bound > 0) begin
      eng_bound_checks[KEY]++;
      if (since_release(id) > eng_bound_worst[KEY]) eng_bound_worst[KEY] = since_release(id);
      if (since_release(id) > eng_bound) begin
        eng_bound_over[KEY]++;
        if (!entry[id].past_bound)
          tb_error($sformatf(
                   "engine %0d.%0d id %0d: %s completed %0d cycles after acceptance or release, bound %0d",
                   INST,
                   PORT,
                   id,
                   describe(
                       entry[id].request
                   ),
                   since_release(
                       id
                   ),
                   eng_bound
                   ));
      end
    end
    entry[id].busy = 0;
    busy_count--;
    eng_completed[KEY]++;
  endfunction

  function automatic void beat(input bk_eng_rsp_t beat_in);
    entry_t e;
    int id;
    int result;
    bit error_allowed;
    if ($isunknown({beat_in.id, beat_in.sector, beat_in.status, beat_in.last})) begin
      tb_error($sformatf("engine %0d.%0d: response beat with unknown header bits", INST, PORT));
      return;
    end
    id = int'(beat_in.id);
    e  = entry[id];
    if (tb_trace)
      $display(
          "[%0d] engine %0d.%0d beat id %0d sector %0d status %0d last %0d data %h",
          cycle,
          INST,
          PORT,
          id,
          beat_in.sector,
          beat_in.status,
          beat_in.last,
          beat_in.data[63:0]
      );
    eng_beats[KEY]++;
    error_allowed = (host_grant_err_pct > 0) || (mem_err_pct > 0) || eng_err_ok[KEY];
    if (!e.busy || !e.accepted) begin
      tb_error($sformatf("engine %0d.%0d: response for id %0d with nothing outstanding", INST, PORT, id));
      return;
    end
    if (!e.first_seen) begin
      e.first_seen = 1;
      eng_last_lat_first[KEY] = cycle - e.accept_cycle;
      if (eng_last_lat_first[KEY] < eng_lat_first_min[KEY] || eng_lat_first_min[KEY] == 0)
        eng_lat_first_min[KEY] = eng_last_lat_first[KEY];
      if (eng_last_lat_first[KEY] > eng_lat_first_max[KEY]) eng_lat_first_max[KEY] = eng_last_lat_first[KEY];
    end
    if (beat_in.status == BK_STATUS_ERR) eng_err_rsp[KEY]++;

    if (e.bad) begin
      if (beat_in.status != BK_STATUS_ERR || !beat_in.last || beat_in.sector != e.request.addr[7:6] ||
          beat_in.data != '0)
        tb_error($sformatf(
                 "engine %0d.%0d id %0d: bad request %s answered with status %0d last %0d sector %0d",
                 INST,
                 PORT,
                 id,
                 describe(
                     e.request
                 ),
                 beat_in.status,
                 beat_in.last,
                 beat_in.sector
                 ));
      entry[id] = e;
      finish(id);
      return;
    end

    if (e.request.opcode == BK_OP_READ) begin
      if (!e.mask[beat_in.sector] || e.got[beat_in.sector]) begin
        tb_error($sformatf(
                 "engine %0d.%0d id %0d: unexpected beat for sector %0d of %s",
                 INST,
                 PORT,
                 id,
                 beat_in.sector,
                 describe(
                     e.request
                 )
                 ));
        entry[id] = e;
        return;
      end
      e.got[beat_in.sector] = 1;
      if (beat_in.status == BK_STATUS_OK && $isunknown(beat_in.data))
        tb_error($sformatf("engine %0d.%0d id %0d: read data with unknown bits", INST, PORT, id));
      if (beat_in.status == BK_STATUS_OK) begin
        result = bk_dpi_read_end(e.handle[beat_in.sector], beat_in.data);
        if (result == REF_MISMATCH) begin
          tb_error($sformatf(
                   "engine %0d.%0d id %0d: read data mismatch, sector %0d of %s",
                   INST,
                   PORT,
                   id,
                   beat_in.sector,
                   describe(
                       e.request
                   )
                   ));
          bk_dpi_explain(sector_key(e.request.addr[BK_ADDR_W-1:8], int'(beat_in.sector)), beat_in.data);
        end else if (result != REF_OK && result != REF_SATURATED) begin
          tb_error($sformatf("engine %0d.%0d id %0d: reference model code %0d", INST, PORT, id, result));
        end
      end else begin
        if (!error_allowed)
          tb_error($sformatf(
                   "engine %0d.%0d id %0d: error response to %s", INST, PORT, id, describe(e.request)));
        bk_dpi_read_cancel(e.handle[beat_in.sector]);
      end
      if (beat_in.last != (e.got == e.mask)) begin
        if (beat_in.status == BK_STATUS_ERR && beat_in.last) begin
          for (int s = 0; s < 4; s++) if (e.mask[s] && !e.got[s]) bk_dpi_read_cancel(e.handle[s]);
          e.got = e.mask;
        end else begin
          tb_error($sformatf(
                   "engine %0d.%0d id %0d: last %0d on sector %0d with sectors %b of %b",
                   INST,
                   PORT,
                   id,
                   beat_in.last,
                   beat_in.sector,
                   e.got,
                   e.mask
                   ));
        end
      end
      entry[id] = e;
      if (e.got == e.mask) finish(id);
      return;
    end

    if (!beat_in.last || beat_in.sector != bk_nth_sector(e.mask, 2'd0))
      tb_error($sformatf(
               "engine %0d.%0d id %0d: store response last %0d sector %0d for %s",
               INST,
               PORT,
               id,
               beat_in.last,
               beat_in.sector,
               describe(
                   e.request
               )
               ));
    if (beat_in.data != '0)
      tb_error($sformatf("engine %0d.%0d id %0d: store response data not zero", INST, PORT, id));
    for (int s = 0; s < 4; s++) begin
      if (!e.mask[s]) continue;
      if (beat_in.status == BK_STATUS_OK) begin
        result = bk_dpi_write_end(e.handle[s]);
        if (result == REF_ORDER)
          tb_error(
              $sformatf(
              "engine %0d.%0d id %0d: store to sector %0d completed before an older one", INST, PORT, id, s));
      end else begin
        result = bk_dpi_write_abort(e.handle[s]);
      end
    end
    if (beat_in.status == BK_STATUS_ERR && !error_allowed)
      tb_error($sformatf("engine %0d.%0d id %0d: error response to %s", INST, PORT, id, describe(e.request)));
    entry[id] = e;
    finish(id);
  endfunction

  function automatic string describe(input tb_req_t request);
    string name;
    case (request.opcode)
      BK_OP_READ: name = "read";
      BK_OP_WRITE: name = "write";
      BK_OP_ADD_FP32: name = "add-fp32";
      BK_OP_ADD_INT32: name = "add-int32";
      default: name = $sformatf("opcode-%0d", request.opcode);
    endcase
    return $sformatf("%s 0x%012h len %0d", name, request.addr, request.len);
  endfunction

  // watchdog

  function automatic void age_all(input bit ready_now);
    for (int id = 0; id < IDS; id++) begin
      if (!entry[id].busy || !entry[id].accepted) continue;
      if (ready_now) entry[id].age++;
      if (entry[id].age > eng_max_age[KEY]) eng_max_age[KEY] = entry[id].age;
      if (entry[id].request.opcode != BK_OP_READ && entry[id].age > eng_max_store_age[KEY])
        eng_max_store_age[KEY] = entry[id].age;
      if (eng_bound > 0 && since_release(id) > eng_bound && !entry[id].past_bound) begin
        entry[id].past_bound = 1;
        tb_error($sformatf(
                 "engine %0d.%0d id %0d: %s open %0d cycles after acceptance or release, bound %0d",
                 INST,
                 PORT,
                 id,
                 describe(
                     entry[id].request
                 ),
                 since_release(
                     id
                 ),
                 eng_bound
                 ));
      end
      if (entry[id].age > wd_bound && !entry[id].overdue) begin
        entry[id].overdue = 1;
        tb_error($sformatf(
                 "engine %0d.%0d id %0d: %s not complete after %0d cycles",
                 INST,
                 PORT,
                 id,
                 describe(
                     entry[id].request
                 ),
                 entry[id].age
                 ));
      end
    end
  endfunction

  function automatic bit next_request(output tb_req_t request);
    request = '0;
    if (busy_count >= eng_cfg[KEY].max_outstanding || busy_count >= IDS) return 0;
    case (eng_mode[KEY])
      ENG_DIRECTED: begin
        if (dir_q[KEY].size() == 0) return 0;
        request = dir_q[KEY].pop_front();
        request.expect_error = request_is_bad(request);
        return 1;
      end
      ENG_RANDOM: begin
        if (rand_pct(eng_cfg[KEY].valid_gap_pct)) return 0;
        request = make_random();
        return 1;
      end
      default: return 0;
    endcase
  endfunction

  function automatic void present(output bk_eng_req_t flit);
    logic [1:0] sector;
    flit = '0;
    flit.id = 6'(current_id);
    flit.opcode = current.opcode;
    flit.addr = current.addr;
    flit.len = current.len;
    if (current.opcode != BK_OP_READ && current_flits > 0 && !entry[current_id].bad) begin
      sector = bk_nth_sector(entry[current_id].mask, 2'(current_flit));
      flit.data = current.data[sector];
      flit.strb = current.strb[sector];
    end else begin
      flit.data = current.data[0];
      flit.strb = current.strb[0];
    end
  endfunction

  // the clocked process keeps its own state in blocking assignments and drives the port with nonblocking ones
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) entry[id] = '{default: '0};
      current_active = 0;
      busy_count = 0;
      eng_outstanding[KEY] = 0;
      eng_first_accept[KEY] = -1;
      released = 0;
      req_valid <= 1'b0;
      req <= '0;
      rsp_ready <= 1'b0;
    end else begin
      bk_eng_req_t flit;
      tb_req_t request;
      bit ready_now;
      ready_now = rsp_ready;
      if (rsp_valid && rsp_ready) beat(rsp);
      if (req_valid && req_ready) flit_accepted();
      if (!ready_now || !shared_ready) released = cycle + 1;
      age_all(ready_now);

      if (!req_valid || req_ready) begin
        if (!current_active && next_request(request)) begin
          current_id = free_id();
          current = request;
          current_flit = 0;
          current_flits = request_flits(request);
          current_active = 1;
          entry[current_id] = '{default: '0};
          entry[current_id].busy = 1;
          entry[current_id].bad = request.expect_error;
          entry[current_id].request = request;
          entry[current_id].mask = entry[current_id].bad ? 4'b0 :
              bk_sector_mask(request.addr[7:0], request.len);
          busy_count++;
        end
        if (current_active && (current_flit == 0 || !rand_pct(eng_cfg[KEY].valid_gap_pct))) begin
          present(flit);
          req <= flit;
          req_valid <= 1'b1;
        end else begin
          req_valid <= 1'b0;
        end
      end
      eng_outstanding[KEY] = busy_count;
      rsp_ready <= !rsp_hold[KEY] && !rand_pct(eng_cfg[KEY].rsp_stall_pct);
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
