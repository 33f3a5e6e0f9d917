module bk_home_tb_mem
  import bk_home_pkg::*;
  import bk_home_tb_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            ar_valid,
    input  bk_home_axi_ax_t ar,
    output logic            ar_ready,
    output logic            r_valid,
    output bk_home_axi_r_t  r,
    input  logic            r_ready,
    input  logic            aw_valid,
    input  bk_home_axi_ax_t aw,
    output logic            aw_ready,
    input  logic            w_valid,
    input  bk_home_axi_w_t  w,
    output logic            w_ready,
    output logic            b_valid,
    output bk_home_axi_b_t  b,
    input  logic            b_ready
);

  localparam logic [1:0] SLVERR = 2'b10;

  typedef struct {
    int                    id;
    logic [BKH_LINE_W-1:0] line;
    int                    first;
    int                    beats;
    int                    sent;
    longint                due;
    longint                order;
  } read_t;

  typedef struct {
    int                    id;
    logic [BKH_LINE_W-1:0] line;
    int                    first;
    int                    beats;
    bk_home_axi_w_t        data[4];
    longint                due;
    bit                    failed;
  } write_t;

  typedef struct {
    int                    id;
    logic [BKH_LINE_W-1:0] line;
    bit                    failed;
    longint                order;
  } b_item_t;

  read_t           reads[$];
  bk_home_axi_ax_t aw_q[$];
  bk_home_axi_w_t  w_q[$];
  write_t          writes[$];
  b_item_t         b_q[$];
  int              r_burst;
  longint          sequence_count;
  // the beat on R or B is a stray repeat of the id just completed
  bit              r_stray;
  bit              b_stray;

  // counts for the tests
  int     ar_count;
  int     aw_count;
  int     read_errors;
  int     write_errors;
  longint first_ar_cycle;
  int     r_strays;
  int     b_strays;

  function automatic void mem_error(input string text);
    agent_errors++;
    $error("memory: %s", text);
  endfunction

  function automatic bit [511:0] load(input logic [BKH_LINE_W-1:0] line, input int sector);
    bit [511:0] data;
    logic [BKH_LINE_W+1:0] key = {line, 2'(sector)};
    if (mem_store.exists(key)) return mem_store[key];
    bkh_ref_pattern(int'(line[BKH_WLINE_W-1:0]), sector, 0, data);
    return data;
  endfunction

  function automatic bit check_ax(input bk_home_axi_ax_t ax, input string channel);
    int first = int'(ax.addr[7:6]);
    if (ax.size != BKH_AXI_SIZE_64B || ax.burst != BKH_AXI_BURST_INCR || ax.addr[5:0] != 0 ||
        first + int'(ax.len) > 3) begin
      mem_error($sformatf("%s id %0d addr %h len %0d size %0d burst %0d leaves the line or the format",
                          channel, ax.id, ax.addr, ax.len, ax.size, ax.burst));
      return 0;
    end
    return 1;
  endfunction

  // reads of one id return in order, bursts of different ids in any order
  function automatic int pick_read();
    int choices[$];
    foreach (reads[i]) begin
      bit older = 0;
      if (reads[i].due > cycle) continue;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older = 1;
      if (!older) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic int pick_b();
    int choices[$];
    foreach (b_q[i]) begin
      bit older = 0;
      if (mem_knobs.b_hold && b_q[i].line == mem_knobs.b_hold_line) continue;
      for (int j = 0; j < i; j++) if (b_q[j].id == b_q[i].id) older = 1;
      if (!older) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[$urandom_range(choices.size() - 1)];
  endfunction

  function automatic void pair_writes();
    while (aw_q.size() != 0 && w_q.size() >= int'(aw_q[0].len) + 1) begin
      bk_home_axi_ax_t ax = aw_q.pop_front();
      write_t item;
      item.id = int'(ax.id);
      item.line = ax.addr[BKH_ADDR_W-1:8];
      item.first = int'(ax.addr[7:6]);
      item.beats = int'(ax.len) + 1;
      for (int i = 0; i < item.beats; i++) begin
        item.data[i] = w_q.pop_front();
        if (item.data[i].last != (i == item.beats - 1))
          mem_error($sformatf("W beat %0d of %0d of id %0d has last %0b", i, item.beats, item.id,
                              item.data[i].last));
        if (item.data[i].strb != '0 && item.data[i].strb != '1)
          mem_error($sformatf("W beat %0d of id %0d with a partial strobe", i, item.id));
      end
      item.due = cycle + $urandom_range(mem_knobs.write_max, mem_knobs.write_min);
      item.failed = chance(mem_knobs.write_err);
      writes.push_back(item);
    end
  endfunction

  // a write reaches the store only when its B is due, so reads issued meanwhile see older data
  function automatic void commit_writes();
    for (int i = 0; i < writes.size(); i++) begin
      b_item_t done;
      if (writes[i].due > cycle) continue;
      for (int beat = 0; beat < writes[i].beats; beat++) begin
        int sector = writes[i].first + beat;
        bk_home_axi_w_t data = writes[i].data[beat];
        if (data.strb == '0) continue;
        if (bkh_ref_mem_write(int'(writes[i].line[BKH_WLINE_W-1:0]), sector, data.data,
                              int'(writes[i].failed)) != 0)
          mem_error($sformatf("reference model refused a write of line %h sector %0d", writes[i].line,
                              sector));
        if (!writes[i].failed) mem_store[{writes[i].line, 2'(sector)}] = data.data;
      end
      if (writes[i].failed) write_errors++;
      done.id = writes[i].id;
      done.line = writes[i].line;
      done.failed = writes[i].failed;
      done.order = sequence_count++;
      b_q.push_back(done);
      writes.delete(i);
      i--;
    end
  endfunction

  function automatic bit read_open(input int id);
    foreach (reads[i]) if (reads[i].id == id) return 1;
    return 0;
  endfunction

  function automatic bit write_open(input int id);
    foreach (aw_q[i]) if (int'(aw_q[i].id) == id) return 1;
    foreach (writes[i]) if (writes[i].id == id) return 1;
    foreach (b_q[i]) if (b_q[i].id == id) return 1;
    return 0;
  endfunction

  function automatic void clear_all();
    reads.delete();
    aw_q.delete();
    w_q.delete();
    writes.delete();
    b_q.delete();
    r_burst = -1;
    r_stray = 0;
    b_stray = 0;
  endfunction

  initial begin
    clear_all();
    ar_count = 0;
    aw_count = 0;
    read_errors = 0;
    write_errors = 0;
    first_ar_cycle = -1;
    r_strays = 0;
    b_strays = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_all();
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      r_valid <= 1'b0;
      r <= '0;
      b_valid <= 1'b0;
      b <= '0;
    end else begin
      automatic bit repeat_r = 0;
      automatic bit repeat_b = 0;
      if (ar_valid && ar_ready) begin
        read_t item;
        ar_count++;
        if (first_ar_cycle < 0) first_ar_cycle = cycle;
        void'(check_ax(ar, "AR"));
        item.id = int'(ar.id);
        item.line = ar.addr[BKH_ADDR_W-1:8];
        item.first = int'(ar.addr[7:6]);
        item.beats = int'(ar.len) + 1;
        if (item.first + item.beats > 4) item.beats = 4 - item.first;
        item.sent = 0;
        item.due = cycle + $urandom_range(mem_knobs.read_max, mem_knobs.read_min);
        item.order = sequence_count++;
        reads.push_back(item);
      end
      if (aw_valid && aw_ready) begin
        aw_count++;
        void'(check_ax(aw, "AW"));
        aw_q.push_back(aw);
      end
      if (w_valid && w_ready) w_q.push_back(w);
      if (r_valid && r_ready && r_stray) begin
        r_stray = 0;
        r_strays++;
      end else if (r_valid && r_ready) begin
        automatic int sector = reads[r_burst].first + reads[r_burst].sent;
        bkh_ref_mem_read(int'(reads[r_burst].line[BKH_WLINE_W-1:0]), sector, int'(r.resp != BKH_AXI_OKAY));
        if (r.resp != BKH_AXI_OKAY) read_errors++;
        reads[r_burst].sent++;
        if (r.last) begin
          reads.delete(r_burst);
          r_burst = -1;
          repeat_r = mem_knobs.r_repeat > 0 && chance(mem_knobs.r_repeat) && !read_open(int'(r.id));
        end
      end
      if (b_valid && b_ready && b_stray) begin
        b_stray = 0;
        b_strays++;
      end else if (b_valid && b_ready) begin
        void'(b_q.pop_front());
        repeat_b = mem_knobs.b_repeat > 0 && chance(mem_knobs.b_repeat) && !write_open(int'(b.id));
      end

      pair_writes();
      commit_writes();

      // R: one burst at a time, chosen among those due
      if (r_burst < 0) r_burst = pick_read();
      if (repeat_r) begin
        r_valid <= 1'b1;
        r.data <= '1;
        r.resp <= BKH_AXI_OKAY;
        r.last <= 1'b1;
        r_stray = 1;
      end else if (r_burst >= 0 && !(r_valid && !r_ready) && !chance(mem_knobs.r_stall)) begin
        automatic read_t item = reads[r_burst];
        bk_home_axi_r_t beat;
        beat.id = BKH_AXI_ID_W'(item.id);
        beat.data = load(item.line, item.first + item.sent);
        beat.resp = chance(mem_knobs.read_err) ? SLVERR : BKH_AXI_OKAY;
        beat.last = item.sent == item.beats - 1;
        r_valid <= 1'b1;
        r <= beat;
      end else if (!(r_valid && !r_ready)) begin
        r_valid <= 1'b0;
        r <= '0;
      end

      // B: the picked response is moved to the front so that the pop above takes it
      if (repeat_b) begin
        b_valid <= 1'b1;
        b.resp <= BKH_AXI_OKAY;
        b_stray = 1;
      end else if (!(b_valid && !b_ready)) begin
        automatic int pick = b_q.size() != 0 && !chance(mem_knobs.b_stall) ? pick_b() : -1;
        if (pick >= 0) begin
          automatic b_item_t item = b_q[pick];
          b_q.delete(pick);
          b_q.push_front(item);
          b_valid <= 1'b1;
          b.id <= BKH_AXI_ID_W'(item.id);
          b.resp <= item.failed ? SLVERR : BKH_AXI_OKAY;
        end else begin
          b_valid <= 1'b0;
          b <= '0;
        end
      end

      // no burst of the repeated id starts while the stray is offered
      ar_ready <= !chance(mem_knobs.ar_stall) && !r_stray;
      aw_ready <= !chance(mem_knobs.aw_stall) && !b_stray;
      w_ready <= !chance(mem_knobs.w_stall);
    end
  end

endmodule
