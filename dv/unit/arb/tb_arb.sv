// ============================================================================
// tb_arb.sv : testbench for elh_arb_rr and elh_arb_age
// ============================================================================

module tb_arb;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // Each arbiter is placed at a power-of-two width and at an odd width.
  localparam int unsigned WideN = 64;
  localparam int unsigned OddN = 5;
  localparam int unsigned AgeW = elh_pkg::AgeWidth;
  localparam int unsigned SmallAgeW = 4;
  localparam int unsigned Steps = 20000;
  localparam int unsigned WatchdogCycles = 10 * Steps;

  typedef logic [AgeW-1:0] age_t;
  typedef logic [SmallAgeW-1:0] small_age_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUTs
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic       [WideN-1:0] rr_wide_req = '0;
  logic       [WideN-1:0] rr_wide_gnt;
  logic       [      5:0] rr_wide_idx;
  logic       [ OddN-1:0] rr_odd_req = '0;
  logic       [ OddN-1:0] rr_odd_gnt;
  logic       [      2:0] rr_odd_idx;

  logic       [WideN-1:0] age_wide_req = '0;
  age_t                   age_wide_age      [WideN];
  logic       [WideN-1:0] age_wide_gnt;
  logic       [      5:0] age_wide_idx;
  logic       [ OddN-1:0] age_odd_req = '0;
  small_age_t             age_odd_age       [ OddN];
  logic       [ OddN-1:0] age_odd_gnt;
  logic       [      2:0] age_odd_idx;

  logic                   advance = 1'b0;

  elh_arb_rr #(
      .N(WideN)
  ) u_rr_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (rr_wide_req),
      .advance_i(advance),
      .gnt_o    (rr_wide_gnt),
      .gnt_idx_o(rr_wide_idx)
  );

  elh_arb_rr #(
      .N(OddN)
  ) u_rr_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (rr_odd_req),
      .advance_i(advance),
      .gnt_o    (rr_odd_gnt),
      .gnt_idx_o(rr_odd_idx)
  );

  elh_arb_age #(
      .N   (WideN),
      .AgeW(AgeW)
  ) u_age_wide (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (age_wide_req),
      .age_i    (age_wide_age),
      .advance_i(advance),
      .gnt_o    (age_wide_gnt),
      .gnt_idx_o(age_wide_idx)
  );

  elh_arb_age #(
      .N   (OddN),
      .AgeW(SmallAgeW)
  ) u_age_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (age_odd_req),
      .age_i    (age_odd_age),
      .advance_i(advance),
      .gnt_o    (age_odd_gnt),
      .gnt_idx_o(age_odd_idx)
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  int unsigned grants = 0;

  `include "dv/common/tb_verdict.svh"

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  // Pointers: the index with top priority among equals, moved just past the
  // granted index on an advance with any request.
  int unsigned rr_wide_ptr = 0;
  int unsigned rr_odd_ptr = 0;
  int unsigned age_wide_ptr = 0;
  int unsigned age_odd_ptr = 0;

  // a is older than b when (b - a) mod 2^width is nonzero and below half
  function automatic bit older(int unsigned a, int unsigned b, int unsigned width);
    int unsigned diff = (b - a) & ((1 << width) - 1);
    return diff != 0 && diff < (1 << (width - 1));
  endfunction

  // Expected index or -1, scanning from the pointer for an oldest request
  function automatic int expect_grant(logic [WideN-1:0] req, int unsigned ages[WideN],
                                      int unsigned n, int unsigned ptr, bit use_age,
                                      int unsigned width);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned i = (ptr + k) % n;
      bit oldest = 1'b1;
      if (!req[i]) continue;
      if (use_age) begin
        for (int unsigned j = 0; j < n; j++) begin
          if (req[j] && older(ages[j], ages[i], width)) oldest = 1'b0;
        end
      end
      if (oldest) return int'(i);
    end
    return -1;
  endfunction

  task automatic check_one(string name, logic [WideN-1:0] req, logic [WideN-1:0] gnt,
                           int unsigned idx, int unsigned ages[WideN], int unsigned n,
                           ref int unsigned ptr, input bit use_age, input int unsigned width);
    int expected = expect_grant(req, ages, n, ptr, use_age, width);
    if (expected < 0) begin
      if (gnt != '0) fail($sformatf("%s granted %h without a request", name, gnt));
    end else begin
      if (gnt != (WideN'(1) << expected)) begin
        fail($sformatf(
             "%s granted %h (index %0d), expected index %0d, pointer %0d",
             name,
             gnt,
             idx,
             expected,
             ptr
             ));
      end
      if (idx != expected) fail($sformatf("%s index %0d, expected %0d", name, idx, expected));
      grants++;
      if (advance) ptr = (expected + 1) % n;
    end
  endtask

  // Called after the falling edge, once the inputs of this cycle are applied
  task automatic check_all();
    int unsigned wide_ages[WideN];
    int unsigned odd_ages [WideN];
    #1;
    for (int unsigned i = 0; i < WideN; i++) begin
      wide_ages[i] = 32'(age_wide_age[i]);
      odd_ages[i]  = i < OddN ? 32'(age_odd_age[i]) : 0;
    end
    check_one("rr_wide", rr_wide_req, rr_wide_gnt, 32'(rr_wide_idx), wide_ages, WideN, rr_wide_ptr,
              1'b0, AgeW);
    check_one("rr_odd", WideN'(rr_odd_req), WideN'(rr_odd_gnt), 32'(rr_odd_idx), wide_ages, OddN,
              rr_odd_ptr, 1'b0, AgeW);
    check_one("age_wide", age_wide_req, age_wide_gnt, 32'(age_wide_idx), wide_ages, WideN,
              age_wide_ptr, 1'b1, AgeW);
    check_one("age_odd", WideN'(age_odd_req), WideN'(age_odd_gnt), 32'(age_odd_idx), odd_ages, OddN,
              age_odd_ptr, 1'b1, SmallAgeW);
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic logic [WideN-1:0] random_mask(int unsigned percent);
    logic [WideN-1:0] mask = '0;
    for (int unsigned i = 0; i < WideN; i++) mask[i] = $urandom_range(99) < percent;
    return mask;
  endfunction

  // Stamps within less than half the range of a moving base, as produced by
  // a free-running counter, so the age order is total
  task automatic random_ages(int unsigned base, int unsigned spread, int unsigned small_spread);
    for (int unsigned i = 0; i < WideN; i++) age_wide_age[i] = AgeW'(base + $urandom_range(spread));
    for (int unsigned i = 0; i < OddN; i++)
      age_odd_age[i] = SmallAgeW'(base + $urandom_range(small_spread));
  endtask

  task automatic step();
    check_all();
    @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_rr_directed();
    advance = 1'b1;
    rr_odd_req = 5'b10110;
    step();  // index 1
    step();  // index 2
    step();  // index 4
    step();  // index 1 after the wrap
    advance = 1'b0;
    rr_odd_req = 5'b00001;
    step();  // index 0, pointer held
    rr_odd_req = 5'b00101;
    step();  // index 2, pointer still at 2
    advance = 1'b1;
    rr_odd_req = 5'b00000;
    step();  // no request, pointer held
    rr_odd_req = 5'b11111;
    step();
    if (rr_odd_ptr != 3) fail("pointer after directed sequence");
    rr_wide_req = '0;
    rr_wide_req[63] = 1'b1;
    rr_wide_req[0] = 1'b1;
    step();
    step();
    step();
  endtask

  task automatic test_rr_random();
    for (int unsigned n = 0; n < Steps; n++) begin
      int unsigned density = (n / 1000) % 4 == 0 ? 3 : 40;
      rr_wide_req = random_mask(density);
      rr_odd_req  = OddN'(random_mask(50));
      advance     = $urandom_range(3) != 0;
      step();
    end
  endtask

  // With every input requesting, each index is granted once in every N grants
  task automatic test_rr_fair();
    int unsigned last_wide[WideN];
    advance = 1'b1;
    rr_wide_req = '1;
    rr_odd_req = '1;
    age_wide_req = '1;
    for (int unsigned i = 0; i < WideN; i++) age_wide_age[i] = '0;
    for (int unsigned i = 0; i < OddN; i++) age_odd_age[i] = '0;
    age_odd_req = '1;
    for (int unsigned n = 0; n < 4 * WideN; n++) begin
      step();
      if (n >= WideN) begin
        if (last_wide[rr_wide_idx] != n - WideN) fail("rr_wide skipped or repeated an index");
      end
      last_wide[rr_wide_idx] = n;
      if (age_wide_idx != rr_wide_idx) fail("equal ages not served round-robin");
    end

    // Random requests: a waiting request is served within N grants
    begin
      int unsigned waited[WideN];
      logic [WideN-1:0] granted;
      for (int unsigned i = 0; i < WideN; i++) waited[i] = 0;
      for (int unsigned n = 0; n < Steps; n++) begin
        for (int unsigned i = 0; i < WideN; i++) begin
          if (!rr_wide_req[i]) rr_wide_req[i] = $urandom_range(9) == 0;
        end
        check_all();
        granted = rr_wide_gnt;
        @(negedge clk);
        for (int unsigned i = 0; i < WideN; i++) begin
          if (granted[i]) begin
            waited[i] = 0;
            rr_wide_req[i] = 1'b0;
          end else if (rr_wide_req[i]) begin
            waited[i]++;
            if (waited[i] > WideN) fail($sformatf("index %0d waited %0d grants", i, waited[i]));
          end
        end
      end
    end
  endtask

  task automatic test_age_directed();
    advance = 1'b1;
    age_odd_req = 5'b11111;
    age_odd_age[0] = 4'd3;
    age_odd_age[1] = 4'd2;
    age_odd_age[2] = 4'd5;
    age_odd_age[3] = 4'd2;
    age_odd_age[4] = 4'd4;
    step();  // index 1: oldest, lowest index at the pointer
    step();  // index 3: same age, after the pointer
    step();  // index 1 again
    age_odd_req = 5'b10101;
    step();  // index 0
    // Wrap-around: 15 is older than 1
    age_odd_age[0] = 4'd1;
    age_odd_age[2] = 4'd15;
    age_odd_age[4] = 4'd0;
    step();  // index 2

    age_wide_req = '0;
    for (int unsigned i = 0; i < WideN; i++) age_wide_age[i] = AgeW'(500);
    age_wide_req[10] = 1'b1;
    age_wide_req[50] = 1'b1;
    age_wide_age[50] = AgeW'(1020);
    age_wide_age[10] = AgeW'(3);
    step();  // index 50: 1020 is older than 3 across the wrap
    age_wide_age[10] = AgeW'(1019);
    step();  // index 10
  endtask

  task automatic test_age_random(bit near_wrap);
    int unsigned base = near_wrap ? (1 << AgeW) - 40 : 0;
    for (int unsigned n = 0; n < Steps; n++) begin
      int unsigned density = (n / 500) % 3 == 0 ? 4 : 50;
      age_wide_req = random_mask(density);
      age_odd_req  = OddN'(random_mask(60));
      advance      = $urandom_range(3) != 0;
      if (near_wrap) begin
        random_ages(base, 80, 7);
        if (n % 200 == 199) base = (base + 1) % (1 << AgeW);
      end else begin
        random_ages(base, $urandom_range(1) != 0 ? 7 : 500, 7);
        base = (base + $urandom_range(3)) % (1 << AgeW);
      end
      step();
    end
  endtask

  // Few distinct stamps, so most decisions are ties
  task automatic test_age_ties();
    for (int unsigned n = 0; n < Steps; n++) begin
      int unsigned base = $urandom;
      age_wide_req = random_mask(30);
      age_odd_req  = OddN'(random_mask(70));
      advance      = $urandom_range(4) != 0;
      random_ages(base, 1, 1);
      step();
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    read_plusargs("rr_directed");
    for (int unsigned i = 0; i < WideN; i++) age_wide_age[i] = '0;
    for (int unsigned i = 0; i < OddN; i++) age_odd_age[i] = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "rr_directed":  test_rr_directed();
      "rr_random":    test_rr_random();
      "rr_fair":      test_rr_fair();
      "age_directed": test_age_directed();
      "age_random":   test_age_random(1'b0);
      "age_wrap":     test_age_random(1'b1);
      "age_ties":     test_age_ties();
      default:        fail("unknown test");
    endcase

    if (grants == 0) fail("no grant checked");
    $display("PASS %s (%0d grants)", test_name, grants);
    $finish;
  end

endmodule
