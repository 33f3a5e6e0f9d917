module tb_regs;
  import bk_pkg::*;

  localparam logic [BK_AGENT_W-1:0] AGENT_ID = 4'hb;
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned HISTORY = 6;

  typedef enum int {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     mask;
    string           name;
  } reg_t;

  logic clk;
  // the bench drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  int   errors = 0;

  // the models update their own state in order within one edge
  /* verilator lint_off BLKSEQ */
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // dut ports
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic         [              11:0] paddr;
  logic         [              31:0] pwdata;
  logic         [               3:0] pstrb;
  logic         [               2:0] pprot;
  logic         [              31:0] prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              init_done;
  bk_evt_t                           evt             [BK_EVT_SOURCES];
  logic         [BK_ERR_SOURCES-1:0] err_valid;
  bk_err_t                           err             [BK_ERR_SOURCES];
  logic         [    BK_ADDR_W-1:28] window_base;
  logic                              window_en;
  logic                              maint_cmd_valid;
  bk_maint_op_e                      maint_cmd_op;
  logic         [     BK_LINE_W-1:0] maint_lo;
  logic         [     BK_LINE_W-1:0] maint_hi;
  logic                              maint_busy;
  logic                              maint_done;
  logic                              flip_cmd_valid;
  logic         [     BK_PAGE_W-1:0] flip_cmd_page;
  logic                              flip_cmd_device;
  logic                              flip_busy;
  logic                              flip_done;
  logic                              flip_refused;
  logic                              irq;

  bk_regs #(
      .CFG     (BK_CFG_SMALL),
      .AGENT_ID(AGENT_ID)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .init_done      (init_done),
      .evt            (evt),
      .err_valid      (err_valid),
      .err            (err),
      .window_base    (window_base),
      .window_en      (window_en),
      .maint_cmd_valid(maint_cmd_valid),
      .maint_cmd_op   (maint_cmd_op),
      .maint_lo       (maint_lo),
      .maint_hi       (maint_hi),
      .maint_busy     (maint_busy),
      .maint_done     (maint_done),
      .flip_cmd_valid (flip_cmd_valid),
      .flip_cmd_page  (flip_cmd_page),
      .flip_cmd_device(flip_cmd_device),
      .flip_busy      (flip_busy),
      .flip_done      (flip_done),
      .flip_refused   (flip_refused),
      .irq            (irq)
  );

  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] AGENT = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] WINDOW_LO = 12'h010;
  localparam logic [11:0] WINDOW_HI = 12'h014;
  localparam logic [11:0] MAINT_START_LO = 12'h020;
  localparam logic [11:0] MAINT_START_HI = 12'h024;
  localparam logic [11:0] MAINT_END_LO = 12'h028;
  localparam logic [11:0] MAINT_END_HI = 12'h02c;
  localparam logic [11:0] MAINT_CMD = 12'h030;
  localparam logic [11:0] MAINT_STATUS = 12'h034;
  localparam logic [11:0] FLIP_PAGE = 12'h040;
  localparam logic [11:0] FLIP_CMD = 12'h044;
  localparam logic [11:0] FLIP_STATUS = 12'h048;
  localparam logic [11:0] ERR_STATUS = 12'h050;
  localparam logic [11:0] ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] ERR_COUNT = 12'h05c;
  localparam logic [11:0] IRQ_ENABLE = 12'h060;
  localparam logic [11:0] IRQ_STATUS = 12'h064;
  localparam logic [11:0] CNT_BASE = 12'h100;

  reg_t regs[$];
  int unsigned counter_mismatches = 0;
  longint unsigned cycle;
  logic [11:0] unmapped[] = '{
      12'h00c,
      12'h018,
      12'h01c,
      12'h038,
      12'h03c,
      12'h04c,
      12'h068,
      12'h0fc,
      12'h160,
      12'h164,
      12'h800,
      12'hffc
  };

  function automatic void fail(input string text);
    errors++;
    $error("[cycle %0d] %s", cycle, text);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // event and command models
  longint unsigned                      count_model        [      COUNTERS];
  longint unsigned                      count_history      [       HISTORY] [COUNTERS];
  bit                                   events_on;
  bit                                   events_small;
  bit                                   errors_queued;
  logic            [BK_ERR_SOURCES-1:0] queued_valid;
  bk_err_t                              queued_err         [BK_ERR_SOURCES];
  int unsigned                          error_rate;
  int unsigned                          maint_pulses;
  bk_maint_op_e                         maint_last_op;
  int unsigned                          flip_pulses;
  logic            [     BK_PAGE_W-1:0] flip_last_page;
  logic                                 flip_last_device;
  int unsigned                          maint_hold;
  int unsigned                          flip_hold;
  bit                                   flip_refuse_next;
  bit                                   hit_once;

  // error model
  int unsigned                          err_total;
  logic            [              10:0] err_status_model;
  logic            [     BK_ADDR_W-1:0] err_addr_candidates[             $];
  logic            [     BK_ADDR_W-1:0] err_addr_model;

  function automatic longint unsigned event_field(input bk_evt_t value, input int unsigned index);
    case (index)
      0: return 64'(value.hits);
      1: return 64'(value.misses);
      2: return 64'(value.fills_host);
      3: return 64'(value.fills_mem);
      4: return 64'(value.wb_host);
      5: return 64'(value.wb_mem);
      6: return 64'(value.upgrades);
      7: return 64'(value.snoops);
      8: return 64'(value.snoop_data);
      9: return 64'(value.victim_hits);
      10: return 64'(value.flips);
      11: return 64'(value.errors);
      default: return 0;
    endcase
  endfunction

  bit clear_seen;

  always @(negedge clk) begin
    #2;
    clear_seen = psel && penable && pready && pwrite && paddr[11:2] == ERR_STATUS[11:2];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < COUNTERS; i++) count_model[i] = 0;
      for (int h = 0; h < HISTORY; h++) for (int i = 0; i < COUNTERS; i++) count_history[h][i] = 0;
      err_total = 0;
      err_status_model = '0;
      err_addr_candidates.delete();
      err_addr_model = '0;
    end else begin
      int unsigned recorded;
      logic [10:0] codes;

      for (int h = HISTORY - 1; h > 0; h--) count_history[h] = count_history[h-1];
      for (int i = 0; i < COUNTERS; i++) begin
        for (int s = 0; s < BK_EVT_SOURCES; s++) count_model[i] += event_field(evt[s], i);
      end

      // a clearing write in this cycle takes effect before the errors of the same cycle
      if (clear_seen) begin
        err_status_model &= ~pwdata[10:0];
      end
      recorded = 0;
      codes = '0;
      if (err_status_model == 0) err_addr_candidates.delete();
      for (int s = 0; s < BK_ERR_SOURCES; s++) begin
        if (err_valid[s]) begin
          recorded++;
          codes[err[s].code] = 1'b1;
          if (err_status_model == 0) err_addr_candidates.push_back(err[s].addr);
        end
      end
      err_status_model |= codes;
      // ERR_COUNT stops at its maximum
      err_total = (longint'(err_total) + longint'(recorded) > 64'hffff_ffff) ? 32'hffff_ffff : err_total + recorded;
      count_model[11] += 64'(recorded);
      for (int i = 0; i < COUNTERS; i++) count_history[0][i] = count_model[i];
    end
  end

  // stimulus of the units, driven after the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < BK_EVT_SOURCES; s++) evt[s] <= '0;
      err_valid <= '0;
    end else begin
      for (int s = 0; s < BK_EVT_SOURCES; s++) begin
        bk_evt_t value;
        value = bk_evt_t'({$urandom, $urandom});
        if (events_small) begin
          // up to four sectors a source and cycle, as the units raise them
          value.hits = 4'(value.hits % 5);
          value.misses = 4'(value.misses % 5);
          value.wb_host = 3'(value.wb_host % 5);
          value.wb_mem = 3'(value.wb_mem % 5);
          value.upgrades = 3'(value.upgrades % 5);
          value.snoop_data = 3'(value.snoop_data % 5);
          value.victim_hits = 3'(value.victim_hits % 5);
        end
        // units raise no error events, errors arrive on err_valid
        value.errors = '0;
        evt[s] <= events_on ? value : '0;
      end
      if (hit_once) begin
        evt[0] <= '0;
        evt[0].hits <= 4'd1;
        hit_once = 1'b0;
      end
      if (errors_queued) begin
        err_valid <= queued_valid;
        err <= queued_err;
        errors_queued = 1'b0;
      end else if (error_rate != 0) begin
        for (int s = 0; s < BK_ERR_SOURCES; s++) begin
          err_valid[s] <= chance(error_rate);
          err[s] <= '{code: bk_err_e'($urandom % 10 + 1), addr: {16'($urandom), $urandom}};
        end
      end else begin
        err_valid <= '0;
      end
    end
  end

  // maintenance walker and flip sequencer stand-ins
  assign flip_refused = flip_cmd_valid && (flip_busy || flip_refuse_next);

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_busy <= 1'b0;
      maint_done <= 1'b0;
      flip_busy  <= 1'b0;
      flip_done  <= 1'b0;
      maint_hold = 0;
      flip_hold = 0;
      maint_pulses = 0;
      flip_pulses = 0;
    end else begin
      maint_done <= 1'b0;
      flip_done  <= 1'b0;
      if (maint_cmd_valid) begin
        maint_pulses++;
        maint_last_op = maint_cmd_op;
        if (maint_busy) fail("maintenance command while the walker is busy");
        maint_hold = 100 + $urandom % 20;
        maint_busy <= 1'b1;
      end else if (maint_hold != 0) begin
        maint_hold--;
        if (maint_hold == 0) begin
          maint_busy <= 1'b0;
          maint_done <= 1'b1;
        end
      end
      if (flip_cmd_valid) begin
        flip_pulses++;
        flip_last_page   = flip_cmd_page;
        flip_last_device = flip_cmd_device;
      end
      if (flip_cmd_valid && !flip_refused) begin
        flip_hold = 100 + $urandom % 20;
        flip_busy <= 1'b1;
      end else if (flip_hold != 0) begin
        flip_hold--;
        if (flip_hold == 0) begin
          flip_busy <= 1'b0;
          flip_done <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) if (rst_n) cycle <= cycle + 1;

  // apb master

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit slverr);
    int unsigned waited;

    // the bus is driven and sampled away from the rising edge, so both simulators see the same order
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = {addr[11:2], 2'($urandom)};
    pwdata = data;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      #2;
      if (pready) break;
      waited++;
      if (waited > 2000) begin
        fail($sformatf("APB transfer to %h never completes", addr));
        break;
      end
      @(negedge clk);
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data, input bit error_expected = 1'b0);
    logic [31:0] unused;
    bit slverr;
    apb(1'b1, addr, data, unused, slverr);
    if (slverr != error_expected)
      fail($sformatf("write %h: pslverr %0d, %0d expected", addr, slverr, error_expected));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data, input bit error_expected = 1'b0);
    bit slverr;
    apb(1'b0, addr, 32'($urandom), data, slverr);
    if (slverr != error_expected)
      fail($sformatf("read %h: pslverr %0d, %0d expected", addr, slverr, error_expected));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value, input string what = "");
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== value) fail($sformatf("%s read %h = %h, %h expected", what, addr, data, value));
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic reset_block(input int unsigned init_cycles);
    int unsigned waited;
    logic [31:0] data;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    events_on = 1'b0;
    error_rate = 0;
    flip_refuse_next = 1'b0;

    // a transfer held through reset never completes
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = STATUS;
    @(negedge clk);
    penable = 1'b1;
    repeat (6) begin
      @(negedge clk);
      if (pready !== 1'b0) fail("pready high in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    // status reads complete during initialization, other transfers wait for its end
    read_reg(STATUS, data);
    if (data !== 32'd0) fail($sformatf("STATUS during initialization %h", data));
    fork
      begin
        idle(init_cycles);
        init_done <= 1'b1;
      end
      begin
        @(negedge clk);
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = WINDOW_HI;
        pwdata = 32'h0000_5a5a;
        @(negedge clk);
        penable = 1'b1;
        waited  = 0;
        forever begin
          #2;
          if (pready && !init_done) fail("write completes during initialization");
          if (pready || waited > 5000) break;
          waited++;
          @(negedge clk);
        end
        if (!pready) fail("write after initialization never completes");
        if (pslverr) fail("write after initialization with pslverr");
        @(negedge clk);
        psel = 1'b0;
        penable = 1'b0;
      end
    join
    read_reg(WINDOW_HI, data);
    if (data !== 32'h0000_5a5a) fail($sformatf("write held over initialization lost, WINDOW_HI %h", data));
    write_reg(WINDOW_HI, 32'h0);
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    int unsigned pulses;

    regs = '{
        '{ID, ACCESS_RO, 32'h0, "ID"},
        '{AGENT, ACCESS_RO, 32'h0, "AGENT"},
        '{STATUS, ACCESS_RO, 32'h0, "STATUS"},
        '{WINDOW_LO, ACCESS_RW, 32'hf000_0001, "WINDOW_LO"},
        '{WINDOW_HI, ACCESS_RW, 32'h0000_ffff, "WINDOW_HI"},
        '{MAINT_START_LO, ACCESS_RW, 32'hffff_ff00, "MAINT_START_LO"},
        '{MAINT_START_HI, ACCESS_RW, 32'h0000_ffff, "MAINT_START_HI"},
        '{MAINT_END_LO, ACCESS_RW, 32'hffff_ff00, "MAINT_END_LO"},
        '{MAINT_END_HI, ACCESS_RW, 32'h0000_ffff, "MAINT_END_HI"},
        '{MAINT_CMD, ACCESS_WO, 32'h0, "MAINT_CMD"},
        '{MAINT_STATUS, ACCESS_W1C, 32'h0, "MAINT_STATUS"},
        '{FLIP_PAGE, ACCESS_RW, 32'h0000_ffff, "FLIP_PAGE"},
        '{FLIP_CMD, ACCESS_WO, 32'h0, "FLIP_CMD"},
        '{FLIP_STATUS, ACCESS_W1C, 32'h0, "FLIP_STATUS"},
        '{ERR_STATUS, ACCESS_W1C, 32'h0, "ERR_STATUS"},
        '{ERR_ADDR_LO, ACCESS_RO, 32'h0, "ERR_ADDR_LO"},
        '{ERR_ADDR_HI, ACCESS_RO, 32'h0, "ERR_ADDR_HI"},
        '{ERR_COUNT, ACCESS_RO, 32'h0, "ERR_COUNT"},
        '{IRQ_ENABLE, ACCESS_RW, 32'h0000_000f, "IRQ_ENABLE"},
        '{IRQ_STATUS, ACCESS_W1C, 32'h0, "IRQ_STATUS"}
    };
    for (int i = 0; i < COUNTERS; i++) begin
      regs.push_back('{CNT_BASE + 12'(8 * i), ACCESS_RO, 32'h0, $sformatf("CNT_LO(%0d)", i)});
      regs.push_back('{CNT_BASE + 12'(8 * i + 4), ACCESS_RO, 32'h0, $sformatf("CNT_HI(%0d)", i)});
    end

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    errors_queued = 1'b0;
    cycle = 0;
    events_small = 1'b1;
    reset_block(BK_CFG_SMALL.init_cycles + 20);

    // reset values
    foreach (regs[i]) begin
      logic [31:0] want;
      want = 32'h0;
      if (regs[i].addr == ID) want = BK_ID_VALUE;
      if (regs[i].addr == AGENT) want = 32'(AGENT_ID);
      if (regs[i].addr == STATUS) want = 32'h1;
      expect_reg(regs[i].addr, want, {regs[i].name, " after reset"});
    end
    if (irq !== 1'b0 || window_en !== 1'b0 || window_base !== '0 || maint_lo !== '0 || maint_hi !== '0) begin
      fail("outputs not at their reset values");
    end

    // read-write and read-only registers
    foreach (regs[i]) begin
      logic [31:0] previous;
      logic [31:0] value;
      if (regs[i].access == ACCESS_W1C || regs[i].access == ACCESS_WO) continue;
      read_reg(regs[i].addr, previous);
      for (int trial = 0; trial < 3; trial++) begin
        value = (trial == 0) ? 32'hffff_ffff : (trial == 1) ? 32'h0 : $urandom;
        write_reg(regs[i].addr, value);
        if (regs[i].access == ACCESS_RW) expect_reg(regs[i].addr, value & regs[i].mask, regs[i].name);
        else expect_reg(regs[i].addr, previous, {regs[i].name, " is read-only,"});
      end
    end
    expect_reg(MAINT_CMD, 32'h0, "MAINT_CMD reads zero,");
    expect_reg(FLIP_CMD, 32'h0, "FLIP_CMD reads zero,");

    // the outputs follow their registers
    write_reg(WINDOW_LO, 32'ha000_0001);
    write_reg(WINDOW_HI, 32'h0000_1234);
    write_reg(MAINT_START_LO, 32'h8765_4300);
    write_reg(MAINT_START_HI, 32'h0000_00ab);
    write_reg(MAINT_END_LO, 32'hfedc_ba00);
    write_reg(MAINT_END_HI, 32'h0000_cdef);
    idle(2);
    if (window_en !== 1'b1 || window_base !== 20'h1234a)
      fail($sformatf("window %b %h", window_en, window_base));
    if (maint_lo !== 40'h00ab_8765_43 || maint_hi !== 40'hcdef_fedc_ba)
      fail($sformatf("range %h %h", maint_lo, maint_hi));

    // unmapped offsets, with every register read back after each write
    foreach (unmapped[i]) begin
      logic [31:0] snapshot[$];
      foreach (regs[r]) begin
        read_reg(regs[r].addr, data);
        snapshot.push_back(data);
      end
      read_reg(unmapped[i], data, 1'b1);
      if (data !== 32'h0) fail($sformatf("unmapped %h reads %h", unmapped[i], data));
      write_reg(unmapped[i], 32'hffff_ffff, 1'b1);
      foreach (regs[r]) begin
        if (regs[r].addr == STATUS || regs[r].addr >= CNT_BASE) continue;
        expect_reg(regs[r].addr, snapshot[r], $sformatf("after a write to unmapped %h,", unmapped[i]));
      end
    end

    // maintenance commands
    write_reg(IRQ_ENABLE, 32'h0);
    write_reg(IRQ_STATUS, 32'hf);
    pulses = maint_pulses;
    write_reg(MAINT_CMD, 32'h0);
    idle(3);
    if (maint_pulses != pulses) fail("MAINT_CMD without a bit starts the walker");
    write_reg(MAINT_CMD, 32'h3, 1'b1);
    idle(3);
    if (maint_pulses != pulses) fail("MAINT_CMD with both bits starts the walker");
    expect_reg(MAINT_STATUS, 32'h0, "MAINT_CMD with both bits,");
    write_reg(MAINT_CMD, 32'h1);
    idle(3);
    if (maint_pulses != pulses + 1 || maint_last_op != BK_MAINT_FLUSH) fail("flush command not passed on");
    expect_reg(MAINT_STATUS, 32'h1, "walker busy,");
    expect_reg(STATUS, 32'h3, "walker busy,");
    write_reg(MAINT_START_LO, 32'h1111_1100);
    write_reg(MAINT_END_HI, 32'h0000_2222);
    expect_reg(MAINT_START_LO, 32'h8765_4300, "range written while busy,");
    expect_reg(MAINT_END_HI, 32'h0000_cdef, "range written while busy,");
    if (maint_lo !== 40'h00ab_8765_43 || maint_hi !== 40'hcdef_fedc_ba)
      fail("range outputs changed while busy");
    write_reg(MAINT_CMD, 32'h3, 1'b1);
    expect_reg(MAINT_STATUS, 32'h1, "MAINT_CMD with both bits while busy,");
    write_reg(MAINT_CMD, 32'h2);
    idle(3);
    if (maint_pulses != pulses + 1) fail("command while busy passed on");
    expect_reg(MAINT_STATUS, 32'h5, "command while busy,");
    wait (!maint_busy);
    idle(3);
    expect_reg(MAINT_STATUS, 32'h6, "walker done,");
    expect_reg(IRQ_STATUS, 32'h2, "walker done,");
    if (irq !== 1'b0) fail("irq without enable");
    write_reg(IRQ_ENABLE, 32'h2);
    if (irq !== 1'b1) fail("irq low in the cycle after maintenance done was enabled");
    write_reg(MAINT_STATUS, 32'h2);
    expect_reg(MAINT_STATUS, 32'h4, "done cleared,");
    write_reg(MAINT_STATUS, 32'h5);
    expect_reg(MAINT_STATUS, 32'h0, "refused cleared,");
    write_reg(IRQ_STATUS, 32'h2);
    if (irq !== 1'b0) fail("irq high in the cycle after IRQ_STATUS was cleared");
    write_reg(MAINT_START_LO, 32'h1111_1100);
    expect_reg(MAINT_START_LO, 32'h1111_1100, "range written when idle,");
    write_reg(MAINT_CMD, 32'h2);
    idle(3);
    if (maint_pulses != pulses + 2 || maint_last_op != BK_MAINT_INVAL)
      fail("invalidate command not passed on");
    wait (!maint_busy);
    idle(3);
    write_reg(MAINT_STATUS, 32'h6);
    write_reg(IRQ_STATUS, 32'hf);

    // flip commands
    pulses = flip_pulses;
    write_reg(FLIP_PAGE, 32'hdead_beef);
    expect_reg(FLIP_PAGE, 32'h0000_beef);
    write_reg(FLIP_CMD, 32'h2);
    idle(3);
    if (flip_pulses != pulses) fail("FLIP_CMD without go starts a flip");
    write_reg(FLIP_CMD, 32'h3);
    write_reg(FLIP_PAGE, 32'h0000_1234);
    idle(3);
    if (flip_pulses != pulses + 1 || flip_last_page != 16'hbeef || flip_last_device != 1'b1) begin
      fail($sformatf("flip command page %h device %b", flip_last_page, flip_last_device));
    end
    expect_reg(FLIP_STATUS, 32'h1, "flip busy,");
    expect_reg(STATUS, 32'h5, "flip busy,");
    write_reg(IRQ_ENABLE, 32'hc);
    write_reg(FLIP_CMD, 32'h1);
    idle(3);
    if (flip_pulses != pulses + 2 || flip_last_page != 16'h1234 || flip_last_device != 1'b0) begin
      fail("second flip command not passed on");
    end
    expect_reg(FLIP_STATUS, 32'h5, "flip refused,");
    expect_reg(IRQ_STATUS, 32'h8, "flip refused,");
    if (irq !== 1'b1) fail("irq low with flip refused enabled");
    wait (!flip_busy);
    idle(3);
    expect_reg(FLIP_STATUS, 32'h6, "flip done,");
    expect_reg(IRQ_STATUS, 32'hc, "flip done,");
    write_reg(FLIP_STATUS, 32'h4);
    expect_reg(FLIP_STATUS, 32'h2, "refused cleared,");
    write_reg(IRQ_STATUS, 32'h8);
    expect_reg(IRQ_STATUS, 32'h4, "refused interrupt cleared,");
    if (irq !== 1'b1) fail("irq low with flip done pending");
    write_reg(FLIP_STATUS, 32'h2);
    write_reg(IRQ_STATUS, 32'h4);
    idle(2);
    if (irq !== 1'b0) fail("irq high after every cause cleared");
    write_reg(IRQ_ENABLE, 32'h0);

    // error capture
    raise_errors('{1'b1, 1'b0, 1'b0, 1'b0}, '{BK_ERR_AXI_READ, BK_ERR_NONE, BK_ERR_NONE, BK_ERR_NONE},
                 '{48'h1234_5678_9a00, 0, 0, 0});
    check_errors("first error");
    raise_errors('{1'b0, 1'b0, 1'b1, 1'b0}, '{BK_ERR_NONE, BK_ERR_NONE, BK_ERR_WB_ACK, BK_ERR_NONE},
                 '{0, 0, 48'h0, 0});
    check_errors("second error");
    write_reg(ERR_STATUS, 32'h0000_0080);
    idle(2);
    check_errors("one bit cleared");
    write_reg(ERR_STATUS, 32'h0000_07fe);
    idle(2);
    check_errors("all clear");
    raise_errors('{1'b1, 1'b1, 1'b1, 1'b1},
                 '{BK_ERR_GRANT_IDLE, BK_ERR_SNP_DEVICE, BK_ERR_AXI_WRITE, BK_ERR_FLIP_BUSY},
                 '{48'h0, 48'h7777_0000_0100, 48'h0000_4444_5500, 48'h0});
    check_errors("errors in one cycle");

    // an error in the cycle of a clearing write is kept
    clear_with_error(32'h0000_07fe, BK_ERR_GRANT_STATUS, 48'habcd_0123_4500);
    check_errors("error while clearing");
    write_reg(IRQ_ENABLE, 32'h1);
    idle(2);
    if (irq !== 1'b1) fail("irq low with an error pending and enabled");
    write_reg(IRQ_STATUS, 32'h1);
    idle(2);
    if (irq !== 1'b0) fail("irq high after the error interrupt cleared");
    write_reg(IRQ_ENABLE, 32'h0);

    // counters while counting, low word first, with event values the units raise and then with any value
    events_on  = 1'b1;
    error_rate = 2;
    for (int trial = 0; trial < 600; trial++) begin
      int unsigned index;
      longint unsigned seen;
      bit matched;
      longint unsigned near[HISTORY];
      events_small = trial < 300;
      index = $urandom % COUNTERS;
      read_reg(CNT_BASE + 12'(8 * index), low);
      for (int h = 0; h < HISTORY; h++) near[h] = count_history[h][index];
      if (chance(80)) idle($urandom % 3);
      read_reg(CNT_BASE + 12'(8 * index + 4), high);
      seen = {high, low};
      matched = 1'b0;
      for (int h = 0; h < HISTORY; h++) begin
        if (seen == near[h]) matched = 1'b1;
      end
      if (!matched) begin
        counter_mismatches++;
        if (counter_mismatches <= 5) begin
          fail($sformatf(
               "counter %0d read %0d, near %0d expected (%s event values)",
               index,
               seen,
               near[0],
               events_small ? "small" : "full-range"
               ));
        end else errors++;
      end
    end
    events_on  = 1'b0;
    error_rate = 0;
    idle(5);
    for (int i = 0; i < COUNTERS; i++) begin
      read_reg(CNT_BASE + 12'(8 * i), low);
      read_reg(CNT_BASE + 12'(8 * i + 4), high);
      if ({high, low} != count_model[i])
        fail($sformatf("counter %0d = %0d, %0d expected", i, {high, low}, count_model[i]));
    end
    check_errors("after random errors");
    if (count_model[0] < 1000 || err_total < 20) fail("too few events");

    // reads of a counter while the carry of its low half is in flight, and the wrap at 2 to the 64
    for (int wrap = 0; wrap < 2; wrap++) begin
      for (int delay = 0; delay < 8; delay++) begin
        longint unsigned start_value;
        preset_hits(wrap == 0 ? 32'h0000_1234 : 32'hffff_ffff, 32'hffff_ffff);
        start_value = count_model[0];
        fork
          begin
            @(negedge clk);
            hit_once = 1'b1;
          end
          begin
            idle(delay);
            read_reg(CNT_BASE, low);
          end
        join
        read_reg(CNT_BASE + 12'd4, high);
        if ({high, low} != start_value && {high, low} != start_value + 1)
          fail($sformatf("hits read %h_%h around a carry (delay %0d), %h or %h expected", high, low, delay,
                         start_value, start_value + 1));
        idle(4);
        read_reg(CNT_BASE, low);
        read_reg(CNT_BASE + 12'd4, high);
        if ({high, low} != count_model[0])
          fail($sformatf("hits %h_%h after a carry, %h expected", high, low, count_model[0]));
      end
    end

    // ERR_COUNT saturates, also with several errors in one cycle
    force u_dut.err_count = 32'hffff_fffd;
    @(negedge clk);
    release u_dut.err_count;
    err_total = 32'hffff_fffd;
    raise_errors('{1'b1, 1'b1, 1'b1, 1'b1},
                 '{BK_ERR_GRANT_SECTOR, BK_ERR_AXI_ID, BK_ERR_FLIT_COUNT, BK_ERR_SNP_DEVICE},
                 '{48'h0000_0000_0200, 48'h0, 48'h0, 48'h0000_0000_0300});
    check_errors("count saturated");
    expect_reg(ERR_COUNT, 32'hffff_ffff, "saturated");
    raise_errors('{1'b0, 1'b1, 1'b0, 1'b0}, '{BK_ERR_NONE, BK_ERR_AXI_ID, BK_ERR_NONE, BK_ERR_NONE},
                 '{0, 48'h0, 0, 0});
    expect_reg(ERR_COUNT, 32'hffff_ffff, "after saturation");
    check_errors("after saturation");

    // reset in the middle of traffic
    events_on  = 1'b1;
    error_rate = 5;
    write_reg(WINDOW_LO, 32'h3000_0001);
    write_reg(IRQ_ENABLE, 32'hf);
    idle(50);
    reset_block(BK_CFG_SMALL.init_cycles);
    foreach (regs[i]) begin
      logic [31:0] want;
      want = 32'h0;
      if (regs[i].addr == ID) want = BK_ID_VALUE;
      if (regs[i].addr == AGENT) want = 32'(AGENT_ID);
      if (regs[i].addr == STATUS) want = 32'h1;
      expect_reg(regs[i].addr, want, {regs[i].name, " after the second reset"});
    end
    if (irq !== 1'b0) fail("irq high after reset");

    idle(5);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("PASS");
    $finish;
  end

  // counter 0 is preset with a quiet bench, so that the model can follow
  task automatic preset_hits(input logic [31:0] high, input logic [31:0] low);
    events_on  = 1'b0;
    error_rate = 0;
    idle(5);
    @(negedge clk);
    force u_dut.count_low[0] = low;
    force u_dut.count_high[0] = high;
    @(negedge clk);
    release u_dut.count_low[0];
    release u_dut.count_high[0];
    count_model[0] = {high, low};
    idle(HISTORY);
  endtask

  task automatic raise_errors(input bit valid[BK_ERR_SOURCES], input bk_err_e code[BK_ERR_SOURCES],
                              input logic [BK_ADDR_W-1:0] addr[BK_ERR_SOURCES]);
    for (int s = 0; s < BK_ERR_SOURCES; s++) begin
      queued_valid[s] = valid[s];
      queued_err[s]   = '{code: code[s], addr: addr[s]};
    end
    errors_queued = 1'b1;
    idle(4);
  endtask

  // the error is presented in the access phase of the write
  task automatic clear_with_error(input logic [31:0] bits, input bk_err_e code,
                                  input logic [BK_ADDR_W-1:0] addr);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ERR_STATUS;
    pwdata = bits;
    queued_valid = 4'b0001;
    queued_err[0] = '{code: code, addr: addr};
    errors_queued = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #2;
    if (!pready) fail("ERR_STATUS write waits");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    idle(3);
  endtask

  task automatic check_errors(input string what);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] count;
    logic [BK_ADDR_W-1:0] addr;
    bit known;
    read_reg(ERR_STATUS, status);
    read_reg(ERR_ADDR_LO, low);
    read_reg(ERR_ADDR_HI, high);
    read_reg(ERR_COUNT, count);
    if (status !== 32'(err_status_model))
      fail($sformatf("%s: ERR_STATUS %h, %h expected", what, status, err_status_model));
    if (count !== err_total) fail($sformatf("%s: ERR_COUNT %0d, %0d expected", what, count, err_total));
    if (high[31:16] !== 16'h0) fail($sformatf("%s: ERR_ADDR_HI %h has bits above 15", what, high));
    addr  = {high[15:0], low};
    known = (err_addr_candidates.size() == 0 && addr == err_addr_model);
    foreach (err_addr_candidates[i]) if (addr == err_addr_candidates[i]) known = 1'b1;
    if (!known) fail($sformatf("%s: ERR_ADDR %h is not the first error's address", what, addr));
    if (err_addr_candidates.size() != 0) err_addr_model = addr;
    err_addr_candidates.delete();
  endtask

endmodule
