module tb_mem_model;
  import bk_pkg::*;
  import bk_tb_pkg::*;

  logic clk;
  // the test drives reset and also qualifies its checks with it
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic ar_valid;
  bk_axi_ax_t ar;
  logic ar_ready;
  logic r_valid;
  bk_axi_r_t r;
  logic r_ready;
  logic aw_valid;
  bk_axi_ax_t aw;
  logic aw_ready;
  logic w_valid;
  bk_axi_w_t w;
  logic w_ready;
  logic b_valid;
  bk_axi_b_t b;
  logic b_ready;

  longint issued[128];
  int beats_seen[128];
  int beats_due[128];
  int order[$];
  int errors_seen;

  bk_tb_mem #(
      .INST(0)
  ) u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(ar_valid),
      .ar      (ar),
      .ar_ready(ar_ready),
      .r_valid (r_valid),
      .r       (r),
      .r_ready (r_ready),
      .aw_valid(aw_valid),
      .aw      (aw),
      .aw_ready(aw_ready),
      .w_valid (w_valid),
      .w       (w),
      .w_ready (w_ready),
      .b_valid (b_valid),
      .b       (b),
      .b_ready (b_ready)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // read beats: data from the store, first beat no sooner than the latency, one id's bursts in order
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && r_valid && r_ready) begin
      logic [511:0] expected;
      longint sector_addr;
      sector_addr = longint'(r.id) * 256 + 64 * beats_seen[r.id];
      bk_dpi_store_read(64'h10_0000 + sector_addr, expected);
      if (r.resp == 2'b00 && r.data != expected)
        tb_error($sformatf("read id %0d beat %0d data", r.id, beats_seen[r.id]));
      if (r.resp != 2'b00) errors_seen++;
      if (beats_seen[r.id] == 0 && cycle - issued[r.id] < longint'(mem_latency))
        tb_error($sformatf("read id %0d returned after %0d cycles", r.id, cycle - issued[r.id]));
      beats_seen[r.id]++;
      if (r.last != (beats_seen[r.id] == beats_due[r.id]))
        tb_error($sformatf("read id %0d last on beat %0d", r.id, beats_seen[r.id]));
      if (r.last) order.push_back(int'(r.id));
    end
  end
  /* verilator lint_on BLKSEQ */

  task automatic read_burst(input int id, input int beats);
    beats_due[id] = beats;
    @(negedge clk);
    ar_valid = 1'b1;
    ar = '{
        id: 7'(id),
        addr: 48'h10_0000 + 48'(id * 256),
        len: 8'(beats - 1),
        size: BK_AXI_SIZE_64B,
        burst: BK_AXI_BURST_INCR
    };
    @(posedge clk);
    while (!ar_ready) @(posedge clk);
    issued[id] = cycle;
    @(negedge clk);
    ar_valid = 1'b0;
  endtask

  initial begin
    logic [511:0] value;
    bit shuffled;
    rst_n = 1'b1;
    ar_valid = 1'b0;
    aw_valid = 1'b0;
    w_valid = 1'b0;
    r_ready = 1'b1;
    b_ready = 1'b1;
    ar = '0;
    aw = '0;
    w = '0;
    cycle = 0;
    void'(bk_dpi_init(1));

    // every address of the test lies in device-bias pages of a window at address 0
    window_base = '0;
    window_on[0] = 1;
    page_bias[0][16'h0100] = PAGE_DEVICE;
    page_bias[0][16'h0200] = PAGE_DEVICE;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    // eight reads back to back come back after the latency, in some order
    for (int id = 0; id < 8; id++) read_burst(id, 4);
    repeat (200) @(posedge clk);
    if (order.size() != 8) tb_error($sformatf("%0d of 8 reads completed", order.size()));
    shuffled = 0;
    foreach (order[i]) if (order[i] != i) shuffled = 1;
    if (!shuffled) tb_error("reads of different ids never came back out of order");

    // a write lands in the store and is answered on B; the reference model is told first, since the
    // memory model checks every written sector against it
    void'(bk_dpi_write_end(bk_dpi_write_begin(50, 64'h20_0040, KIND_WRITE, {16{32'hcafe_f00d}}, '1)));
    void'(bk_dpi_write_end(bk_dpi_write_begin(50, 64'h20_0080, KIND_WRITE, {16{32'h1234_5678}}, '1)));
    @(negedge clk);
    aw_valid = 1'b1;
    aw = '{id: 7'd5, addr: 48'h20_0040, len: 8'd1, size: BK_AXI_SIZE_64B, burst: BK_AXI_BURST_INCR};
    w_valid = 1'b1;
    w = '{data: {16{32'hcafe_f00d}}, strb: '1, last: 1'b0};
    @(posedge clk);
    if (!aw_ready || !w_ready) tb_error("write address or data not accepted at once");
    @(negedge clk);
    aw_valid = 1'b0;
    w = '{data: {16{32'h1234_5678}}, strb: '1, last: 1'b1};
    @(posedge clk);
    @(negedge clk);
    w_valid = 1'b0;
    bk_dpi_store_read(64'h20_0040, value);
    if (value != {16{32'hcafe_f00d}}) tb_error("first write beat not in the store");
    bk_dpi_store_read(64'h20_0080, value);
    if (value != {16{32'h1234_5678}}) tb_error("last write beat not in the store");
    begin
      longint start;
      start = cycle;
      while (!(b_valid && b_ready)) @(posedge clk);
      if (b.id != 7'd5 || b.resp != 2'b00) tb_error("write response");
      if (cycle - start < longint'(mem_latency) - 4) tb_error("write response too early");
    end

    // data ahead of its address waits for it
    void'(bk_dpi_write_end(bk_dpi_write_begin(50, 64'h20_0100, KIND_WRITE, {16{32'h0bad_cafe}}, '1)));
    @(negedge clk);
    w_valid = 1'b1;
    w = '{data: {16{32'h0bad_cafe}}, strb: '1, last: 1'b1};
    @(posedge clk);
    @(negedge clk);
    w_valid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    aw_valid = 1'b1;
    aw = '{id: 7'd6, addr: 48'h20_0100, len: 8'd0, size: BK_AXI_SIZE_64B, burst: BK_AXI_BURST_INCR};
    @(posedge clk);
    @(negedge clk);
    aw_valid = 1'b0;
    @(posedge clk);
    bk_dpi_store_read(64'h20_0100, value);
    if (value != {16{32'h0bad_cafe}}) tb_error("write beat ahead of its address not in the store");
    while (!(b_valid && b_ready)) @(posedge clk);
    if (b.id != 7'd6 || b.resp != 2'b00) tb_error("write response of data ahead of its address");

    // random errors hit one-beat bursts only, and a chosen sector fails inside a longer burst
    mem_err_pct = 100;
    order.delete();
    for (int id = 8; id < 12; id++) read_burst(id, 1);
    read_burst(12, 4);
    repeat (200) @(posedge clk);
    if (errors_seen != 4) tb_error($sformatf("%0d error beats of 4", errors_seen));
    mem_err_pct = 0;
    mem_fail_read[0].push_back(64'h10_0000 + 13 * 256 + 128);
    read_burst(13, 4);
    repeat (200) @(posedge clk);
    if (errors_seen != 5 || mem_fail_read[0].size() != 0)
      tb_error($sformatf("%0d error beats of 5 after a chosen sector failed", errors_seen));

    // a response for an idle id goes out between bursts
    mem_stray_b[0] = 1;
    begin
      longint start;
      start = cycle;
      while (!(b_valid && b_ready) && cycle - start < 50) @(posedge clk);
      if (!b_valid || mem_stray_b[0] != 0) tb_error("no write response for an idle id");
    end

    if (tb_errors == 0) $display("PASS");
    $finish;
  end

endmodule
