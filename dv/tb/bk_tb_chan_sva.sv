module bk_tb_chan_sva
  import bk_tb_pkg::*;
#(
    parameter int WIDTH = 1,
    parameter bit DUT_READY = 1,
    parameter string NAME = "channel"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_busy,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  valid_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(valid))
  else tb_error($sformatf("%s: valid is unknown", NAME));

  ready_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(ready))
  else tb_error($sformatf("%s: ready is unknown", NAME));

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else tb_error($sformatf("%s: valid dropped before ready", NAME));

  payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> payload === $past(payload))
  else tb_error($sformatf("%s: payload changed while valid and not ready", NAME));

  if (DUT_READY) begin : g_dut_ready
    ready_low_in_reset :
    assert property (@(posedge clk) (!rst_n || init_busy) |-> !ready)
    else tb_error($sformatf("%s: ready during reset or initialization", NAME));
  end else begin : g_dut_valid
    valid_low_in_reset :
    assert property (@(posedge clk) (!rst_n || init_busy) |-> !valid)
    else tb_error($sformatf("%s: valid during reset or initialization", NAME));
  end

endmodule
