module tb_home_dir;
  import bk_home_pkg::*;

  logic clk;
  int   errors  [5];
  logic finished[5];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // two ways per set and few entries: evictions, way and entry waits are common
  home_dir_env #(
      .CFG      (BKH_CFG_SMALL),
      .SEED     (5),
      .CYCLES   (20000),
      .USED_SETS(4),
      .TAGS     (6)
  ) u_small (
      .clk     (clk),
      .finished(finished[0]),
      .errors  (errors[0])
  );

  // one set only, so nearly every operation takes its row and line match from an older one
  home_dir_env #(
      .CFG      (BKH_CFG_SMALL),
      .SEED     (17),
      .CYCLES   (20000),
      .USED_SETS(1),
      .TAGS     (4),
      .FLIP_RATE(2)
  ) u_one_set (
      .clk     (clk),
      .finished(finished[1]),
      .errors  (errors[1])
  );

  home_dir_env #(
      .CFG        (BKH_CFG_DEFAULT),
      .SEED       (29),
      .CYCLES     (10000),
      .USED_SETS  (4),
      .TAGS       (12),
      .REQ_PERCENT(10)
  ) u_default (
      .clk     (clk),
      .finished(finished[2]),
      .errors  (errors[2])
  );

  // a write-back whose entry ends as it is decided, with a request for its sector close behind
  home_dir_env #(
      .CFG      (BKH_CFG_SMALL),
      .SEED     (41),
      .CYCLES   (20000),
      .USED_SETS(4),
      .DIRECTED (1'b1)
  ) u_directed (
      .clk     (clk),
      .finished(finished[3]),
      .errors  (errors[3])
  );

  // two agents flip one page, with long sector lifetimes so that a sector waits across the owner's releases
  home_dir_env #(
      .CFG        (BKH_CFG_SMALL),
      .SEED       (41),
      .CYCLES     (3000),
      .REQ_PERCENT(0),
      .FLIP_RATE  (0),
      .HOLD_MIN   (100),
      .CLASH      (1'b1)
  ) u_clash (
      .clk     (clk),
      .finished(finished[4]),
      .errors  (errors[4])
  );

  initial begin
    repeat (2) @(posedge clk);
    fork
      wait (finished[0] && finished[1] && finished[2] && finished[3] && finished[4]);
      begin
        #20000000;
        $fatal(1, "timeout");
      end
    join_any
    if (errors.sum() != 0) begin
      $fatal(1, "%0d errors", errors.sum());
    end
    $display("PASS");
    $finish;
  end

endmodule
