module rr_arb_check #(
    parameter int unsigned N = 4,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output int   errors,
    output int   grants,
    output logic done
);

  logic         rst_n;
  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic         take;

  bk_rr_arb #(
      .N(N)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .grant(grant),
      .take (take)
  );

  int           pointer;
  logic [N-1:0] expected;
  int           served   [N];
  int           waiting  [N];

  // first requester at or after the pointer, in circular order
  function automatic logic [N-1:0] reference_grant(input logic [N-1:0] requests, input int start);
    for (int i = 0; i < N; i++) begin
      if (requests[(start+i)%N]) return N'(1) << ((start + i) % N);
    end
    return '0;
  endfunction

  initial begin
    errors = 0;
    grants = 0;
    done = 1'b0;
    pointer = 0;
    rst_n = 1'b0;
    req = '0;
    take = 1'b0;
    for (int i = 0; i < N; i++) served[i] = 0;
    for (int i = 0; i < N; i++) waiting[i] = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      if (cycle % 3001 == 3000) begin
        rst_n   = 1'b0;
        pointer = 0;
        for (int i = 0; i < N; i++) waiting[i] = 0;
        @(negedge clk);
        rst_n = 1'b1;
      end

      // sparse, dense and full request patterns
      case ((cycle / 256) % 3)
        0: for (int i = 0; i < N; i++) req[i] = ($urandom_range(3, 0) == 0);
        1: for (int i = 0; i < N; i++) req[i] = ($urandom_range(3, 0) != 0);
        default: req = '1;
      endcase
      take = ($urandom_range(3, 0) != 0);
      #1;

      expected = reference_grant(req, pointer);
      if (grant !== expected) begin
        errors++;
        $error("bk_rr_arb %0d: req %b pointer %0d grant %b, expected %b", N, req, pointer, grant, expected);
      end

      // a held request is served within N grants
      for (int i = 0; i < N; i++) begin
        if (req[i] && !(take && expected[i])) waiting[i] += (take && req != '0) ? 1 : 0;
        else waiting[i] = 0;
        if (waiting[i] > N - 1) begin
          errors++;
          $error("bk_rr_arb %0d: requester %0d passed over %0d times", N, i, waiting[i]);
        end
      end

      if (take && req != '0) begin
        for (int i = 0; i < N; i++) if (expected[i]) pointer = (i + 1) % N;
        for (int i = 0; i < N; i++) if (expected[i]) served[i]++;
        grants++;
      end
    end

    @(negedge clk);
    req  = '0;
    take = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (served[i] == 0) begin
        errors++;
        $error("bk_rr_arb %0d: requester %0d never served", N, i);
      end
    end
    done = 1'b1;
  end

endmodule
