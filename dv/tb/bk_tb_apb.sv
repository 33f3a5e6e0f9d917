module bk_tb_apb
  import bk_tb_pkg::*;
#(
    parameter int INST = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel <= 1'b0;
      penable <= 1'b0;
      pwrite <= 1'b0;
      paddr <= '0;
      pwdata <= '0;
      pstrb <= '0;
      pprot <= '0;
      if (apb_q[INST].size() > 0 && apb_busy[INST]) begin
        apb_result[INST].push_back('{data: '0, error: 1'b1, done: 1'b0, cycle: cycle});
        void'(apb_q[INST].pop_front());
        apb_busy[INST] = 0;
      end
    end else if (psel && penable) begin
      if (pready) begin
        apb_result[INST].push_back('{data: prdata, error: pslverr, done: 1'b1, cycle: cycle});
        void'(apb_q[INST].pop_front());
        apb_busy[INST] = 0;
        psel <= 1'b0;
        penable <= 1'b0;
      end
    end else if (psel) begin
      penable <= 1'b1;
    end else if (apb_q[INST].size() > 0) begin
      apb_busy[INST] = 1;
      psel   <= 1'b1;
      pwrite <= apb_q[INST][0].write;
      paddr  <= apb_q[INST][0].addr;
      pwdata <= apb_q[INST][0].data;
      pstrb  <= apb_q[INST][0].write ? apb_strobe[INST] : 4'h0;
      pprot  <= 3'($urandom_range(7));
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
