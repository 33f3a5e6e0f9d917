module bk_home_regs
  import bk_home_pkg::*;
#(
    parameter bk_home_cfg_t CFG = BKH_CFG_DEFAULT,
    parameter int unsigned ERR_SOURCES = 4,
    parameter int unsigned EVT_SOURCES = 4
) (
    input logic clk,
    input logic rst_n,

    // apb4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    // registers are word aligned, the byte offset is ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [31:0] pwdata,
    // strobes and protection are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // initialization after reset and page table clears
    output logic pt_init,
    output logic init_done,

    // events and errors of the units
    input bkh_evt_t                   evt      [EVT_SOURCES],
    input logic     [ERR_SOURCES-1:0] err_valid,
    input bkh_err_t                   err      [ERR_SOURCES],

    // device window
    output logic [BKH_BASE_W-1:0] window_base,
    output logic                  window_en,

    output logic irq
);

  localparam int unsigned INIT_W = $clog2(CFG.init_cycles + 1);
  localparam int unsigned INC_W = 8;
  localparam int unsigned ERR_NEW_W = $clog2(ERR_SOURCES + 1);
  localparam int unsigned CODES = 12;
  localparam int unsigned COUNTER_W = $clog2(BKH_COUNTERS);

  // interrupt causes
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_PT_DONE = 1;
  localparam int unsigned IRQ_CAUSES = 2;

  localparam logic [31:0] CONFIG_VALUE = {
    6'(CFG.wbs),
    6'(CFG.evicts),
    8'(CFG.txns),
    4'($clog2(CFG.sf_sets)),
    3'($clog2(CFG.sf_ways)),
    5'(CFG.agents)
  };

  logic                        live;
  logic     [            11:0] address;
  logic                        access;
  logic                        write_access;
  logic                        read_access;
  logic                        status_read;
  logic                        mapped;
  logic     [            31:0] read_value;
  logic                        counter_hit;
  logic     [   COUNTER_W-1:0] counter_index;

  logic     [      INIT_W-1:0] init_count;
  logic                        init_after_reset;
  logic                        pt_clear;

  logic     [            31:0] window_lo;
  logic     [            15:0] window_hi;
  logic     [         CODES:1] err_codes;
  logic     [         CODES:1] err_codes_cleared;
  bkh_err_e                    err_first_code;
  logic     [ BKH_AGENT_W-1:0] err_first_agent;
  logic     [  BKH_ADDR_W-1:0] err_addr;
  logic     [            31:0] err_count;
  logic     [            32:0] err_count_sum;
  logic     [  IRQ_CAUSES-1:0] irq_enable;
  logic     [  IRQ_CAUSES-1:0] irq_status;
  logic     [  IRQ_CAUSES-1:0] irq_set;

  logic     [            31:0] count_low         [BKH_COUNTERS];
  logic     [            31:0] count_high        [BKH_COUNTERS];
  logic     [BKH_COUNTERS-1:0] carry;
  logic     [            31:0] snapshot;
  logic     [       INC_W-1:0] increment         [BKH_COUNTERS];
  logic     [       INC_W-1:0] increment_q       [BKH_COUNTERS];

  logic                        err_any;
  bkh_err_t                    err_pick;
  logic     [   ERR_NEW_W-1:0] err_new;
  logic     [   ERR_NEW_W-1:0] err_new_q;

  // the block answers nothing until reset has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign address = {paddr[11:2], 2'b00};
  assign access = psel && penable;
  assign status_read = !pwrite && (address == BKH_REG_STATUS);
  assign pready = live && (init_done || status_read);
  assign write_access = access && pready && pwrite;
  assign read_access = access && pready && !pwrite;

  assign counter_hit = (address >= BKH_REG_COUNTER_BASE)
      && (address < BKH_REG_COUNTER_BASE + 12'(4 * BKH_COUNTERS));
  assign counter_index = COUNTER_W'((address - BKH_REG_COUNTER_BASE) >> 2);

  // initialization after reset, and clears on command
  assign pt_clear = write_access && (address == BKH_REG_PT_CMD) && pwdata[0] && !pt_init;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count <= INIT_W'(CFG.init_cycles);
      init_after_reset <= 1'b1;
      init_done <= 1'b0;
    end else begin
      if (pt_clear) init_count <= INIT_W'(CFG.init_cycles);
      else if (init_count != '0) init_count <= init_count - INIT_W'(1);
      if (init_count == INIT_W'(1)) begin
        init_after_reset <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign pt_init = init_count != '0;

  // read mux and decode
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (address)
      BKH_REG_ID: read_value = BKH_ID_VALUE;
      BKH_REG_CONFIG: read_value = CONFIG_VALUE;
      BKH_REG_STATUS: read_value = {30'd0, pt_init, init_done};
      BKH_REG_WINDOW_LO: read_value = window_lo;
      BKH_REG_WINDOW_HI: read_value = {16'd0, window_hi};
      BKH_REG_PT_CMD: read_value = '0;
      BKH_REG_ERR_STATUS: begin
        read_value = {8'd0, err_first_agent, err_first_code, 3'd0, err_codes, 1'b0};
      end
      BKH_REG_ERR_ADDR_LO: read_value = err_addr[31:0];
      BKH_REG_ERR_ADDR_HI: read_value = {16'd0, err_addr[47:32]};
      BKH_REG_ERR_COUNT: read_value = err_count;
      BKH_REG_IRQ_ENABLE: read_value = 32'(irq_enable);
      BKH_REG_IRQ_STATUS: read_value = 32'(irq_status);
      BKH_REG_CNT_HI: read_value = snapshot;
      default: begin
        if (counter_hit) begin
          for (int index = 0; index < BKH_COUNTERS; index++) begin
            if (counter_index == COUNTER_W'(index)) read_value = count_low[index];
          end
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign prdata = (read_access && mapped) ? read_value : '0;
  assign pslverr = access && pready && !mapped;

  assign irq = |(irq_status & irq_enable);
  assign window_base = {window_hi, window_lo[31:28]};
  assign window_en = window_lo[0];

  // one error of the cycle is captured, the lowest source
  always_comb begin
    err_any  = |err_valid;
    err_pick = '0;
    err_new  = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (err_valid[source]) err_pick = err[source];
    end
    for (int source = 0; source < ERR_SOURCES; source++) begin
      err_new = err_new + ERR_NEW_W'(err_valid[source]);
    end
  end

  assign err_codes_cleared = (write_access && address == BKH_REG_ERR_STATUS)
      ? (err_codes & ~pwdata[CODES:1]) : err_codes;
  assign err_count_sum = {1'b0, err_count} + 33'(err_new_q);

  assign irq_set[IRQ_ERROR] = err_any;
  assign irq_set[IRQ_PT_DONE] = (init_count == INIT_W'(1)) && !init_after_reset;

  // control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lo <= '0;
      window_hi <= '0;
      err_codes <= '0;
      err_first_code <= BKH_ERR_NONE;
      err_first_agent <= '0;
      err_addr <= '0;
      err_count <= '0;
      err_new_q <= '0;
      irq_enable <= '0;
      irq_status <= '0;
    end else begin
      if (write_access) begin
        case (address)
          BKH_REG_WINDOW_LO: window_lo <= pwdata & 32'hf000_0001;
          BKH_REG_WINDOW_HI: window_hi <= pwdata[15:0];
          BKH_REG_IRQ_ENABLE: irq_enable <= pwdata[IRQ_CAUSES-1:0];
          default: ;
        endcase
      end

      // an error in the cycle of a clearing write is recorded after the clear
      err_codes <= err_codes_cleared;
      for (int source = 0; source < ERR_SOURCES; source++) begin
        for (int code = 1; code <= CODES; code++) begin
          if (err_valid[source] && 32'(err[source].code) == code) err_codes[code] <= 1'b1;
        end
      end
      if (err_any && err_codes_cleared == '0) begin
        err_first_code <= err_pick.code;
        err_first_agent <= err_pick.agent;
        err_addr <= err_pick.addr;
      end

      // errors are counted a cycle after they are recorded, to start the add from a register
      err_new_q  <= err_new;
      err_count  <= err_count_sum[32] ? '1 : err_count_sum[31:0];

      irq_status <= irq_status | irq_set;
      if (write_access && address == BKH_REG_IRQ_STATUS) begin
        irq_status <= (irq_status & ~pwdata[IRQ_CAUSES-1:0]) | irq_set;
      end
    end
  end

  // traffic counters, events summed a cycle ahead of the add
  always_comb begin
    for (int index = 0; index < BKH_COUNTERS; index++) increment[index] = '0;
    for (int source = 0; source < EVT_SOURCES; source++) begin
      increment[0] = increment[0] + INC_W'(evt[source].rd_shared);
      increment[1] = increment[1] + INC_W'(evt[source].rd_own);
      increment[2] = increment[2] + INC_W'(evt[source].upgrades);
      increment[3] = increment[3] + INC_W'(evt[source].writebacks);
      increment[4] = increment[4] + INC_W'(evt[source].snoops);
      increment[5] = increment[5] + INC_W'(evt[source].back_inv);
      increment[6] = increment[6] + INC_W'(evt[source].mem_reads);
      increment[7] = increment[7] + INC_W'(evt[source].mem_writes);
      increment[8] = increment[8] + INC_W'(evt[source].error_grants);
    end
  end

  // the low half's carry reaches the high half a cycle later, and a snapshot taken while it is in
  // flight adds it, which keeps a CNT_LO then CNT_HI read consistent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
      snapshot <= '0;
      for (int index = 0; index < BKH_COUNTERS; index++) begin
        increment_q[index] <= '0;
        count_low[index]   <= '0;
        count_high[index]  <= '0;
      end
    end else begin
      for (int index = 0; index < BKH_COUNTERS; index++) begin
        increment_q[index] <= increment[index];
        {carry[index], count_low[index]} <= {1'b0, count_low[index]} + 33'(increment_q[index]);
        count_high[index] <= count_high[index] + 32'(carry[index]);
        if (read_access && counter_hit && counter_index == COUNTER_W'(index)) begin
          snapshot <= count_high[index] + 32'(carry[index]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_only_status_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) pready && psel && !init_done |-> status_read);
  a_error_code_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_any |-> 32'(err_pick.code) >= 1 && 32'(err_pick.code) <= CODES);
  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done);
`endif

endmodule
