module tb_fpadd;
  import bk_pkg::*;

  import "DPI-C" function int bk_ref_fp32_init();
  import "DPI-C" function int unsigned bk_ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bk_ref_int32_add(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned bk_ref_fp32_mode_faults();

  localparam int unsigned Lanes = BK_SECTOR_BITS / 32;
  localparam int unsigned RowW = 16;
  localparam int unsigned Latency = BK_RMW_LAT - 1;
  localparam int unsigned RandomFpVectors = 1_048_576;
  localparam int unsigned RandomIntVectors = 65_536;
  localparam int unsigned RandomWriteCycles = 4096;
  localparam int unsigned MaxReports = 10;

  typedef struct {
    int unsigned old_value;
    int unsigned store_value;
  } pair_t;

  typedef struct {
    int unsigned               due;
    logic [RowW-1:0]           row;
    logic [BK_SECTOR_BITS-1:0] data;
    bk_eng_op_e                op;
    logic [BK_SECTOR_BITS-1:0] old_data;
    logic [BK_SECTOR_BITS-1:0] store_data;
  } expect_t;

  logic                             clk;
  logic                             rst_n;
  logic                             in_valid;
  bk_eng_op_e                       in_op;
  logic        [          RowW-1:0] in_row;
  logic        [BK_SECTOR_BITS-1:0] in_old;
  bk_st_data_t                      in_store;
  logic                             out_valid;
  logic        [          RowW-1:0] out_row;
  logic        [BK_SECTOR_BITS-1:0] out_data;

  bk_data_merge #(
      .ROW_W(RowW)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_op    (in_op),
      .in_row   (in_row),
      .in_old   (in_old),
      .in_store (in_store),
      .out_valid(out_valid),
      .out_row  (out_row),
      .out_data (out_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // xorshift64*, fixed seed
  longint unsigned random_state = 64'h2545_f491_4f6c_dd1d;

  function automatic int unsigned random32();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return int'((random_state * 64'h2545_f491_4f6c_dd1d) >> 32);
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return random32() % limit;
  endfunction

  // operand generators
  function automatic logic [22:0] random_fraction();
    case (random_below(
        8
    ))
      0: return '0;
      1: return '1;
      2: return 23'(1) << random_below(23);
      3: return 23'(random32() & random32() & random32());
      4: return ~(23'(random32()) & 23'(random32()));
      default: return 23'(random32());
    endcase
  endfunction

  function automatic int unsigned random_exponent();
    case (random_below(
        8
    ))
      0: return random_below(4);
      1: return 250 + random_below(5);
      2: return 120 + random_below(16);
      default: return random_below(255);
    endcase
  endfunction

  function automatic pair_t random_fp_pair();
    pair_t pair;
    int    exp_a;
    int    exp_b;
    if (random_below(4) == 0) begin
      pair.old_value   = random32();
      pair.store_value = random32();
      return pair;
    end
    exp_a = int'(random_exponent());
    case (random_below(
        4
    ))
      0: exp_b = exp_a;
      1: exp_b = exp_a + int'(random_below(5)) - 2;
      2: exp_b = exp_a + int'(random_below(53)) - 26;
      default: exp_b = exp_a + int'(random_below(3)) - 1;
    endcase
    if (exp_b < 0) exp_b = 0;
    if (exp_b > 254) exp_b = 254;
    pair.old_value   = {random32() % 2 == 1, 8'(exp_a), random_fraction()};
    pair.store_value = {random32() % 2 == 1, 8'(exp_b), random_fraction()};
    if (random_below(32) == 0) pair.store_value = pair.old_value ^ 32'h8000_0000;
    if (random_below(2) == 0) pair.old_value[31] = !pair.store_value[31];
    return pair;
  endfunction

  // directed cases
  pair_t fp_directed [$];
  pair_t int_directed[$];

  function automatic void add_both(int unsigned a, int unsigned b);
    fp_directed.push_back('{a, b});
    fp_directed.push_back('{b, a});
  endfunction

  function automatic void build_directed();
    int unsigned nan_values[6] = '{
        32'h7fc0_0000,
        32'h7f80_0001,
        32'hffc0_0000,
        32'h7fff_ffff,
        32'hff80_0001,
        32'h7fa0_1234
    };
    int unsigned other_values[8] = '{
        32'h0000_0000,
        32'h8000_0000,
        32'h3f80_0000,
        32'h7f80_0000,
        32'hff80_0000,
        32'h0000_0001,
        32'h7f7f_ffff,
        32'h807f_ffff
    };

    // signed zeros
    add_both(32'h0000_0000, 32'h0000_0000);
    add_both(32'h0000_0000, 32'h8000_0000);
    add_both(32'h8000_0000, 32'h8000_0000);
    add_both(32'h3f80_0000, 32'hbf80_0000);
    add_both(32'h0000_0001, 32'h8000_0001);
    add_both(32'h8000_0000, 32'h0000_0005);

    // subnormals
    add_both(32'h0000_0001, 32'h0000_0001);
    add_both(32'h0040_0000, 32'h0040_0000);
    add_both(32'h007f_ffff, 32'h0000_0001);
    add_both(32'h007f_ffff, 32'h007f_ffff);
    add_both(32'h0012_3456, 32'h8001_0000);
    add_both(32'h0080_0000, 32'h8000_0001);
    add_both(32'h00c0_0000, 32'h80a0_0000);
    add_both(32'h0100_0001, 32'h8100_0000);
    add_both(32'h0080_0001, 32'h8080_0000);
    add_both(32'h3f80_0001, 32'hbf80_0000);
    add_both(32'h0180_0000, 32'h8100_0001);

    // overflow
    add_both(32'h7f7f_ffff, 32'h7f7f_ffff);
    add_both(32'hff7f_ffff, 32'hff7f_ffff);
    add_both(32'h7f7f_ffff, 32'h7300_0000);
    add_both(32'h7f7f_ffff, 32'h72ff_ffff);
    add_both(32'h7f7f_fffe, 32'h7300_0000);
    add_both(32'h7f00_0000, 32'h7f00_0000);

    // infinities and nans
    foreach (other_values[i]) begin
      foreach (nan_values[j]) add_both(other_values[i], nan_values[j]);
      add_both(32'h7f80_0000, other_values[i]);
      add_both(32'hff80_0000, other_values[i]);
    end
    foreach (nan_values[i]) begin
      foreach (nan_values[j]) fp_directed.push_back('{nan_values[i], nan_values[j]});
    end

    // ties at every rounding position, both parities, both signs, carry and no carry
    for (int distance = 1; distance <= 25; distance++) begin
      for (int parity = 0; parity < 2; parity++) begin
        for (int negate = 0; negate < 2; negate++) begin
          for (int high = 0; high < 3; high++) begin
            int unsigned frac_a;
            int unsigned sig_b;
            int unsigned exp_a;
            frac_a = (high == 0) ? 32'(parity) : (high == 1) ? (32'h7f_fffe | 32'(parity)) :
                ((random32() & 32'h7f_fffe) | 32'(parity));
            exp_a = 100;
            sig_b = 32'h80_0000 | (random32() & 32'h7f_ffff);
            if (distance <= 24) begin
              sig_b = (sig_b & ~((32'(1) << distance) - 1)) | (32'(1) << (distance - 1));
            end else begin
              sig_b = 32'h80_0000;
            end
            add_both({1'b0, 8'(exp_a), 23'(frac_a)}, {1'(negate), 8'(exp_a - 32'(distance)), 23'(sig_b)});
          end
        end
      end
    end

    // integer lanes
    int_directed.push_back('{32'h7fff_ffff, 32'h0000_0001});
    int_directed.push_back('{32'hffff_ffff, 32'h0000_0001});
    int_directed.push_back('{32'h8000_0000, 32'h8000_0000});
    int_directed.push_back('{32'h8000_0000, 32'hffff_ffff});
    int_directed.push_back('{32'h7fff_ffff, 32'h7fff_ffff});
    int_directed.push_back('{32'hffff_ffff, 32'hffff_ffff});
    int_directed.push_back('{32'h0000_0000, 32'h0000_0000});
    int_directed.push_back('{32'h1234_5678, 32'hedcb_a988});
  endfunction

  // expected result of one lane
  function automatic int unsigned lane_expect(bk_eng_op_e op, logic [3:0] strobe, int unsigned a,
                                              int unsigned b);
    int unsigned result;
    case (op)
      BK_OP_ADD_FP32:  result = (strobe == 4'hf) ? bk_ref_fp32_add(a, b) : a;
      BK_OP_ADD_INT32: result = (strobe == 4'hf) ? bk_ref_int32_add(a, b) : a;
      default: begin
        result = a;
        for (int i = 0; i < 4; i++) if (strobe[i]) result[8*i+:8] = b[8*i+:8];
      end
    endcase
    return result;
  endfunction

  // driver and checker
  expect_t                pending        [$];
  int unsigned            cycles = 0;
  int unsigned            checked = 0;
  int unsigned            fp_checked = 0;
  int unsigned            errors = 0;
  logic        [RowW-1:0] next_row = '0;

  task automatic drive(bk_eng_op_e op, pair_t pairs[Lanes], logic [BK_SECTOR_BYTES-1:0] strobes);
    expect_t item;
    in_valid = 1'b1;
    in_op = op;
    in_row = next_row;
    in_store.strb = strobes;
    for (int lane = 0; lane < Lanes; lane++) begin
      in_old[32*lane+:32] = pairs[lane].old_value;
      in_store.data[32*lane+:32] = pairs[lane].store_value;
      item.data[32*lane+:32] =
          lane_expect(op, strobes[4*lane+:4], pairs[lane].old_value, pairs[lane].store_value);
    end
    item.due = cycles + Latency;
    item.row = next_row;
    item.op = op;
    item.old_data = in_old;
    item.store_data = in_store.data;
    pending.push_back(item);
    if (op == BK_OP_ADD_FP32) fp_checked += Lanes;
    next_row++;
  endtask

  task automatic idle();
    in_valid = 1'b0;
    in_op = BK_OP_WRITE;
    in_row = 'x;
    in_old = 'x;
    in_store = 'x;
  endtask

  // outputs are compared on the falling edge, before the next inputs are driven
  task automatic step();
    @(negedge clk);
    cycles++;
    if (out_valid) begin
      expect_t item;
      if (pending.size() == 0 || pending[0].due != cycles) begin
        $error("result without an input: row %0d", out_row);
        errors++;
      end else begin
        item = pending.pop_front();
        if (out_row !== item.row) begin
          $error("row %0d came out where %0d was expected", out_row, item.row);
          errors++;
        end
        for (int lane = 0; lane < Lanes; lane++) begin
          if (out_data[32*lane+:32] !== item.data[32*lane+:32]) begin
            errors++;
            if (errors <= MaxReports) begin
              $error("%s lane %0d: %08x + %08x gave %08x, expected %08x", item.op.name(), lane,
                     item.old_data[32*lane+:32], item.store_data[32*lane+:32], out_data[32*lane+:32],
                     item.data[32*lane+:32]);
            end
          end
        end
        checked += Lanes;
      end
    end else if (pending.size() != 0 && pending[0].due <= cycles) begin
      $error("result missing for row %0d", pending[0].row);
      errors++;
    end
  endtask

  task automatic run_pairs(bk_eng_op_e op, pair_t list[$], logic lanes_off);
    pair_t                             pairs   [Lanes];
    logic        [BK_SECTOR_BYTES-1:0] strobes;
    int unsigned                       used;
    used = 0;
    while (used < list.size()) begin
      strobes = '1;
      for (int lane = 0; lane < Lanes; lane++) begin
        pairs[lane] = list[(used+lane)%list.size()];
        if (lanes_off && random_below(16) == 0) strobes[4*lane+:4] = '0;
      end
      used += Lanes;
      drive(op, pairs, strobes);
      step();
    end
  endtask

  task automatic run_random(bk_eng_op_e op, int unsigned vectors);
    pair_t                       pairs   [Lanes];
    logic  [BK_SECTOR_BYTES-1:0] strobes;
    for (int unsigned done = 0; done < vectors; done += Lanes) begin
      strobes = '1;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (op == BK_OP_ADD_FP32) begin
          pairs[lane] = random_fp_pair();
        end else begin
          pairs[lane].old_value   = random32();
          pairs[lane].store_value = random32();
        end
        if (random_below(32) == 0) strobes[4*lane+:4] = '0;
      end
      drive(op, pairs, strobes);
      if (random_below(16) == 0) begin
        step();
        idle();
      end
      step();
    end
  endtask

  task automatic run_writes(int unsigned count);
    pair_t pairs[Lanes];
    for (int unsigned i = 0; i < count; i++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        pairs[lane].old_value   = random32();
        pairs[lane].store_value = random32();
      end
      drive(BK_OP_WRITE, pairs, {random32(), random32()});
      step();
    end
  endtask

  initial begin
    if (bk_ref_fp32_init() != 0) $fatal(1, "the host cannot serve as an IEEE 754 reference");
    idle();
    rst_n = 1'b0;
    repeat (3) step();
    rst_n = 1'b1;
    step();

    build_directed();
    run_pairs(BK_OP_ADD_FP32, fp_directed, 1'b0);
    run_pairs(BK_OP_ADD_INT32, int_directed, 1'b0);
    run_pairs(BK_OP_ADD_FP32, fp_directed, 1'b1);
    run_random(BK_OP_ADD_FP32, RandomFpVectors);
    run_random(BK_OP_ADD_INT32, RandomIntVectors);
    run_writes(RandomWriteCycles);
    idle();
    repeat (Latency + 2) step();

    if (pending.size() != 0) begin
      $error("%0d results never came out", pending.size());
      errors++;
    end
    if (bk_ref_fp32_mode_faults() != 0) begin
      $error("the reference left round to nearest or saw FTZ/DAZ %0d times", bk_ref_fp32_mode_faults());
      errors++;
    end
    $display("fpadd: %0d lane results checked (%0d fp32, %0d directed fp32 pairs) in %0d cycles", checked,
             fp_checked, fp_directed.size(), cycles);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS");
    $finish;
  end

endmodule
