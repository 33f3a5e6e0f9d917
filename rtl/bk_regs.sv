module bk_regs
  import bk_pkg::*;
#(
    // the register map is the same in every configuration
    /* verilator lint_off UNUSEDPARAM */
    parameter bk_cfg_t CFG = BK_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter logic [BK_AGENT_W-1:0] AGENT_ID = '0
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [3:0]  pstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    // protection attributes are accepted and not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [2:0]  pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    input logic init_done,

    // events and errors of the units
    input bk_evt_t                      evt      [BK_EVT_SOURCES],
    input logic    [BK_ERR_SOURCES-1:0] err_valid,
    input bk_err_t                      err      [BK_ERR_SOURCES],

    // device window
    output logic [BK_ADDR_W-1:28] window_base,
    output logic                  window_en,

    // maintenance
    output logic                 maint_cmd_valid,
    output bk_maint_op_e         maint_cmd_op,
    output logic [BK_LINE_W-1:0] maint_lo,
    output logic [BK_LINE_W-1:0] maint_hi,
    input  logic                 maint_busy,
    input  logic                 maint_done,

    // bias flips
    output logic                 flip_cmd_valid,
    output logic [BK_PAGE_W-1:0] flip_cmd_page,
    output logic                 flip_cmd_device,
    input  logic                 flip_busy,
    input  logic                 flip_done,
    input  logic                 flip_refused,

    output logic irq
);

  localparam int unsigned COUNTERS = 12;
  localparam int unsigned INC_W = 8;

  // register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_AGENT = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h008;
  localparam logic [11:0] ADDR_WINDOW_LO = 12'h010;
  localparam logic [11:0] ADDR_WINDOW_HI = 12'h014;
  localparam logic [11:0] ADDR_MAINT_START_LO = 12'h020;
  localparam logic [11:0] ADDR_MAINT_START_HI = 12'h024;
  localparam logic [11:0] ADDR_MAINT_END_LO = 12'h028;
  localparam logic [11:0] ADDR_MAINT_END_HI = 12'h02c;
  localparam logic [11:0] ADDR_MAINT_CMD = 12'h030;
  localparam logic [11:0] ADDR_MAINT_STATUS = 12'h034;
  localparam logic [11:0] ADDR_FLIP_PAGE = 12'h040;
  localparam logic [11:0] ADDR_FLIP_CMD = 12'h044;
  localparam logic [11:0] ADDR_FLIP_STATUS = 12'h048;
  localparam logic [11:0] ADDR_ERR_STATUS = 12'h050;
  localparam logic [11:0] ADDR_ERR_ADDR_LO = 12'h054;
  localparam logic [11:0] ADDR_ERR_ADDR_HI = 12'h058;
  localparam logic [11:0] ADDR_ERR_COUNT = 12'h05c;
  localparam logic [11:0] ADDR_IRQ_ENABLE = 12'h060;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h064;
  localparam logic [11:0] ADDR_COUNTER_BASE = 12'h100;

  // interrupt causes
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_MAINT_DONE = 1;
  localparam int unsigned IRQ_FLIP_DONE = 2;
  localparam int unsigned IRQ_FLIP_REFUSED = 3;
  localparam int unsigned IRQ_CAUSES = 4;

  logic                   live;
  logic [11:0]            address;
  logic                   access;
  logic                   write_access;
  logic                   read_access;
  logic                   status_read;
  logic                   mapped;
  logic                   command_error;
  logic [31:0]            read_value;
  logic                   counter_hit;
  logic [3:0]             counter_index;
  logic                   counter_high;

  logic [31:0]            window_lo;
  logic [15:0]            window_hi;
  logic [31:8]            maint_start_lo;
  logic [15:0]            maint_start_hi;
  logic [31:8]            maint_end_lo;
  logic [15:0]            maint_end_hi;
  logic                   maint_done_flag;
  logic                   maint_refused_flag;
  logic [BK_PAGE_W-1:0]   flip_page_reg;
  logic                   flip_done_flag;
  logic                   flip_refused_flag;
  logic [10:1]            err_status;
  logic [10:1]            err_status_cleared;
  logic [BK_ADDR_W-1:0]   err_addr;
  logic [31:0]            err_count;
  logic [32:0]            err_count_sum;
  logic [IRQ_CAUSES-1:0]  irq_enable;
  logic [IRQ_CAUSES-1:0]  irq_status;
  logic [IRQ_CAUSES-1:0]  irq_set;

  logic [31:0]            count_low    [COUNTERS];
  logic [31:0]            count_high   [COUNTERS];
  logic [COUNTERS-1:0]    carry;
  logic [31:0]            snapshot     [COUNTERS];
  logic [INC_W-1:0]       increment    [COUNTERS];
  logic [INC_W-1:0]       increment_q  [COUNTERS];

  logic                   err_any;
  bk_err_t                err_first;
  logic [2:0]             err_new;
  logic [2:0]             err_new_q;

  // the block answers nothing until reset has ended
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign address = {paddr[11:2], 2'b00};
  assign access = psel && penable;
  assign status_read = !pwrite && (address == ADDR_STATUS);
  assign pready = live && (init_done || status_read);
  assign write_access = access && pready && pwrite;
  assign read_access = access && pready && !pwrite;

  assign counter_hit = (address >= ADDR_COUNTER_BASE) && (address < ADDR_COUNTER_BASE + 12'(8 * COUNTERS));
  assign counter_index = 4'((address - ADDR_COUNTER_BASE) >> 3);
  assign counter_high = address[2];

  // read mux and decode
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (address)
      ADDR_ID: read_value = BK_ID_VALUE;
      ADDR_AGENT: read_value = 32'(AGENT_ID);
      ADDR_STATUS: read_value = {29'd0, flip_busy, maint_busy, init_done};
      ADDR_WINDOW_LO: read_value = window_lo;
      ADDR_WINDOW_HI: read_value = {16'd0, window_hi};
      ADDR_MAINT_START_LO: read_value = {maint_start_lo, 8'd0};
      ADDR_MAINT_START_HI: read_value = {16'd0, maint_start_hi};
      ADDR_MAINT_END_LO: read_value = {maint_end_lo, 8'd0};
      ADDR_MAINT_END_HI: read_value = {16'd0, maint_end_hi};
      ADDR_MAINT_CMD: read_value = '0;
      ADDR_MAINT_STATUS: read_value = {29'd0, maint_refused_flag, maint_done_flag, maint_busy};
      ADDR_FLIP_PAGE: read_value = 32'(flip_page_reg);
      ADDR_FLIP_CMD: read_value = '0;
      ADDR_FLIP_STATUS: read_value = {29'd0, flip_refused_flag, flip_done_flag, flip_busy};
      ADDR_ERR_STATUS: read_value = {21'd0, err_status, 1'b0};
      ADDR_ERR_ADDR_LO: read_value = err_addr[31:0];
      ADDR_ERR_ADDR_HI: read_value = {16'd0, err_addr[47:32]};
      ADDR_ERR_COUNT: read_value = err_count;
      ADDR_IRQ_ENABLE: read_value = 32'(irq_enable);
      ADDR_IRQ_STATUS: read_value = 32'(irq_status);
      default: begin
        if (counter_hit) begin
          for (int index = 0; index < COUNTERS; index++) begin
            if (counter_index == 4'(index)) read_value = counter_high ? snapshot[index] : count_low[index];
          end
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

  assign command_error = pwrite && (address == ADDR_MAINT_CMD) && (pwdata[1:0] == 2'b11);
  assign prdata = (read_access && mapped) ? read_value : '0;
  assign pslverr = access && pready && (!mapped || command_error);

  // commands
  assign maint_cmd_valid = write_access && (address == ADDR_MAINT_CMD) && (pwdata[1:0] != 2'b00)
                           && !command_error && !maint_busy;
  assign maint_cmd_op = pwdata[0] ? BK_MAINT_FLUSH : BK_MAINT_INVAL;
  assign maint_lo = {maint_start_hi, maint_start_lo};
  assign maint_hi = {maint_end_hi, maint_end_lo};
  assign flip_cmd_valid = write_access && (address == ADDR_FLIP_CMD) && pwdata[0];
  assign flip_cmd_page = flip_page_reg;
  assign flip_cmd_device = pwdata[1];
  assign irq = |(irq_status & irq_enable);
  assign window_base = {window_hi, window_lo[31:28]};
  assign window_en = window_lo[0];

  // first error of the cycle, lowest source first
  always_comb begin
    err_any = |err_valid;
    err_first = '0;
    err_new = '0;
    for (int source = BK_ERR_SOURCES - 1; source >= 0; source--) begin
      if (err_valid[source]) err_first = err[source];
    end
    for (int source = 0; source < BK_ERR_SOURCES; source++) begin
      err_new = err_new + 3'(err_valid[source]);
    end
  end

  assign err_status_cleared = (write_access && address == ADDR_ERR_STATUS) ? (err_status & ~pwdata[10:1])
                              : err_status;
  // the add is kept as a carry tree, which synthesis would otherwise fold into a ripple chain
  bk_data_add #(
      .WIDTH(33)
  ) u_err_add (
      .left    ({1'b0, err_count}),
      .right   (33'(err_new_q)),
      .carry_in(1'b0),
      .sum     (err_count_sum)
  );

  assign irq_set[IRQ_ERROR] = err_any;
  assign irq_set[IRQ_MAINT_DONE] = maint_done;
  assign irq_set[IRQ_FLIP_DONE] = flip_done;
  assign irq_set[IRQ_FLIP_REFUSED] = flip_refused;

  // control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_lo <= '0;
      window_hi <= '0;
      maint_start_lo <= '0;
      maint_start_hi <= '0;
      maint_end_lo <= '0;
      maint_end_hi <= '0;
      maint_done_flag <= 1'b0;
      maint_refused_flag <= 1'b0;
      flip_page_reg <= '0;
      flip_done_flag <= 1'b0;
      flip_refused_flag <= 1'b0;
      err_status <= '0;
      err_addr <= '0;
      err_count <= '0;
      err_new_q <= '0;
      irq_enable <= '0;
      irq_status <= '0;
    end else begin
      if (write_access) begin
        case (address)
          ADDR_WINDOW_LO: window_lo <= pwdata & 32'hf000_0001;
          ADDR_WINDOW_HI: window_hi <= pwdata[15:0];
          ADDR_MAINT_START_LO: if (!maint_busy) maint_start_lo <= pwdata[31:8];
          ADDR_MAINT_START_HI: if (!maint_busy) maint_start_hi <= pwdata[15:0];
          ADDR_MAINT_END_LO: if (!maint_busy) maint_end_lo <= pwdata[31:8];
          ADDR_MAINT_END_HI: if (!maint_busy) maint_end_hi <= pwdata[15:0];
          ADDR_FLIP_PAGE: flip_page_reg <= pwdata[BK_PAGE_W-1:0];
          ADDR_IRQ_ENABLE: irq_enable <= pwdata[IRQ_CAUSES-1:0];
          default: ;
        endcase
      end

      // write-one-to-clear flags, a new event wins over the clear
      if (write_access && address == ADDR_MAINT_STATUS) begin
        if (pwdata[1]) maint_done_flag <= 1'b0;
        if (pwdata[2]) maint_refused_flag <= 1'b0;
      end
      if (maint_done) maint_done_flag <= 1'b1;
      if (write_access && address == ADDR_MAINT_CMD && pwdata[1:0] != 2'b00 && !command_error && maint_busy) begin
        maint_refused_flag <= 1'b1;
      end

      if (write_access && address == ADDR_FLIP_STATUS) begin
        if (pwdata[1]) flip_done_flag <= 1'b0;
        if (pwdata[2]) flip_refused_flag <= 1'b0;
      end
      if (flip_done) flip_done_flag <= 1'b1;
      if (flip_refused) flip_refused_flag <= 1'b1;

      // an error in the cycle of a clearing write is recorded after the clear
      err_status <= err_status_cleared;
      for (int source = 0; source < BK_ERR_SOURCES; source++) begin
        for (int code = 1; code <= 10; code++) begin
          if (err_valid[source] && 32'(err[source].code) == code) err_status[code] <= 1'b1;
        end
      end
      if (err_any && err_status_cleared == '0) err_addr <= err_first.addr;
      // errors are counted a cycle after they are recorded, to start the add from a register
      err_new_q <= err_new;
      err_count <= err_count_sum[32] ? '1 : err_count_sum[31:0];

      irq_status <= irq_status | irq_set;
      if (write_access && address == ADDR_IRQ_STATUS) begin
        irq_status <= (irq_status & ~pwdata[IRQ_CAUSES-1:0]) | irq_set;
      end
    end
  end

  // traffic counters, events summed a cycle ahead of the add
  always_comb begin
    for (int index = 0; index < COUNTERS; index++) increment[index] = '0;
    for (int source = 0; source < BK_EVT_SOURCES; source++) begin
      increment[0] = increment[0] + INC_W'(evt[source].hits);
      increment[1] = increment[1] + INC_W'(evt[source].misses);
      increment[2] = increment[2] + INC_W'(evt[source].fills_host);
      increment[3] = increment[3] + INC_W'(evt[source].fills_mem);
      increment[4] = increment[4] + INC_W'(evt[source].wb_host);
      increment[5] = increment[5] + INC_W'(evt[source].wb_mem);
      increment[6] = increment[6] + INC_W'(evt[source].upgrades);
      increment[7] = increment[7] + INC_W'(evt[source].snoops);
      increment[8] = increment[8] + INC_W'(evt[source].snoop_data);
      increment[9] = increment[9] + INC_W'(evt[source].victim_hits);
      increment[10] = increment[10] + INC_W'(evt[source].flips);
      increment[11] = increment[11] + INC_W'(evt[source].errors);
    end
    increment[11] = increment[11] + INC_W'(err_new);
  end

  // the low half's carry reaches the high half a cycle later, and a snapshot taken while it is in
  // flight adds it, which keeps a CNT_LO then CNT_HI read consistent
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry <= '0;
      for (int index = 0; index < COUNTERS; index++) begin
        increment_q[index] <= '0;
        count_low[index] <= '0;
        count_high[index] <= '0;
        snapshot[index] <= '0;
      end
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        increment_q[index] <= increment[index];
        {carry[index], count_low[index]} <= {1'b0, count_low[index]} + 33'(increment_q[index]);
        count_high[index] <= count_high[index] + 32'(carry[index]);
        if (read_access && counter_hit && !counter_high && counter_index == 4'(index)) begin
          snapshot[index] <= count_high[index] + 32'(carry[index]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  only_status_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) pready && psel && !init_done |-> status_read);
  error_code_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) err_any |-> 32'(err_first.code) < 16);
`endif

endmodule
