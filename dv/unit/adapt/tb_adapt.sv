// ============================================================================
// tb_adapt.sv : adaptive choice and non-minimal candidate testbench
// ============================================================================

module tb_adapt;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and fixed setup
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int P = int'(Cfg.num_ports);
  localparam int G = int'(Cfg.num_groups);
  localparam int Rows = G - 1;
  localparam int RoutePort = 2;
  localparam int OwnGroup = 100 % G;
  localparam int Bins = 8;
  localparam longint CycleLimit = 400000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUTs
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // elh_adapt
  logic                          adapt_valid;
  logic                          adapt_ordered;
  logic                          adapt_eligible;
  logic        [  PortWidth-1:0] adapt_min_port;
  logic                          adapt_min_bad;
  cand_t                         adapt_cand     [2];
  status_t                       adapt_status   [P];
  adapt_cfg_t                    adapt_cfg;
  logic                          adapt_divert;
  logic                          adapt_pick;
  logic                          adapt_restore;

  // elh_route
  own_cfg_t                      own;
  port_cfg_t                     port_cfg       [P];
  tbl_wr_t                       tbl_wr;
  logic                          tbl_swap;
  tbl_rd_req_t                   tbl_rd_req;
  tbl_rd_rsp_t                   tbl_rd_rsp;
  logic                          copy_busy;
  logic                          sweep_busy;
  logic                          lookup_valid;
  hdr_t                          lookup_hdr;
  logic        [    VcWidth-1:0] lookup_vc;
  logic                          min_valid;
  logic        [  PortWidth-1:0] min_port;
  logic        [    VcWidth-1:0] min_vc;
  logic                          min_miss;
  logic                          min_level_err;
  logic                          min_nonmin;
  status_t                       route_status   [P];
  logic        [GlobalSlots-1:0] class_awake;
  cand_t                         cand           [2];
  logic                          route_eligible;

  elh_adapt #(
      .Cfg (Cfg),
      .Port(0)
  ) u_adapt (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid_i   (adapt_valid),
      .ordered_i (adapt_ordered),
      .eligible_i(adapt_eligible),
      .min_port_i(adapt_min_port),
      .min_bad_i (adapt_min_bad),
      .cand_i    (adapt_cand),
      .status_i  (adapt_status),
      .cfg_i     (adapt_cfg),
      .divert_o  (adapt_divert),
      .pick_o    (adapt_pick),
      .restore_o (adapt_restore)
  );

  elh_route #(
      .Cfg (Cfg),
      .Port(RoutePort)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .own_i          (own),
      .port_cfg_i     (port_cfg),
      .tbl_wr_i       (tbl_wr),
      .tbl_swap_i     (tbl_swap),
      .tbl_rd_req_i   (tbl_rd_req),
      .tbl_rd_rsp_o   (tbl_rd_rsp),
      .copy_busy_o    (copy_busy),
      .sweep_busy_o   (sweep_busy),
      .lookup_valid_i (lookup_valid),
      .lookup_hdr_i   (lookup_hdr),
      .lookup_vc_i    (lookup_vc),
      .min_valid_o    (min_valid),
      .min_port_o     (min_port),
      .min_vc_o       (min_vc),
      .min_miss_o     (min_miss),
      .min_level_err_o(min_level_err),
      .min_nonmin_o   (min_nonmin),
      .status_i       (route_status),
      .class_awake_i  (class_awake),
      .cand_o         (cand),
      .eligible_o     (route_eligible)
  );

  // --------------------------------------------------------------------------
  // Random numbers and verdict
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  longint      cycle = 0;
  int          checks = 0;

  `include "dv/common/tb_random.svh"

  function automatic void fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) fail("watchdog");
  end

  // ==========================================================================
  // Adaptive choice
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  bit adapt_hold                [P];
  bit restore_expect = 1'b0;
  int divert_count = 0;
  int pick_count = 0;
  int hold_divert_count = 0;
  int clear_count = 0;
  int restore_count = 0;
  int offered_restore_count = 0;

  // Queue and wake terms of a port, in backlog steps
  function automatic int queue_of(status_t status, adapt_cfg_t cfg);
    return int'(status.backlog) + int'(cfg.hint_weight) * int'(status.hint);
  endfunction

  function automatic int wake_of(status_t status, adapt_cfg_t cfg);
    if (status.sleep != SleepAwake || status.shed) return int'(cfg.wake_cost);
    return 0;
  endfunction

  // Minimal port queue + wake, a candidate 2 x queue + wake
  function automatic int cand_cost_of(status_t status, adapt_cfg_t cfg);
    return 2 * queue_of(status, cfg) + wake_of(status, cfg);
  endfunction


  // Checked at the clock edge, with the inputs of the ending cycle. The
  // restore request leaves from a flop, so it is compared a cycle later.
  function automatic void check_adapt();
    int cost   [2];
    int min_queue;
    int min_wake;
    int min_cost;
    int cheap;
    bit hold_ok[2];
    bit hold_pick;
    int min_idx;
    bit any;
    bit pick;
    bit over;
    bit held;
    bit release_hold;
    bit divert;
    bit restore;

    if (adapt_restore !== restore_expect) begin
      fail($sformatf("restore request %b, expected %b", adapt_restore, restore_expect));
    end
    restore_expect = 1'b0;
    if (!adapt_valid) return;

    min_idx = int'(adapt_min_port);
    any     = adapt_cand[0].valid || adapt_cand[1].valid;
    for (int k = 0; k < 2; k++) begin
      cost[k] = cand_cost_of(adapt_status[int'(adapt_cand[k].port)], adapt_cfg);
    end
    pick = adapt_cand[1].valid && (!adapt_cand[0].valid || cost[1] < cost[0]);
    cheap = pick ? cost[1] : cost[0];
    min_queue = adapt_min_bad ? 0 : queue_of(adapt_status[min_idx], adapt_cfg);
    min_wake = adapt_min_bad ? 0 : wake_of(adapt_status[min_idx], adapt_cfg);
    min_cost = min_queue + min_wake;
    over = min_cost > cheap + int'(adapt_cfg.divert_threshold);

    // Held ports go to an awake candidate with a shorter first hop
    for (int k = 0; k < 2; k++) begin
      hold_ok[k] = adapt_cand[k].valid &&
          wake_of(adapt_status[int'(adapt_cand[k].port)], adapt_cfg) == 0 && min_cost > queue_of(
          adapt_status[int'(adapt_cand[k].port)], adapt_cfg) + int'(adapt_cfg.divert_threshold);
    end
    hold_pick = hold_ok[1] &&
        (!hold_ok[0] || queue_of(adapt_status[int'(adapt_cand[1].port)], adapt_cfg) <
         queue_of(adapt_status[int'(adapt_cand[0].port)], adapt_cfg));
    if (!over) pick = hold_pick;
    held = !adapt_min_bad && adapt_hold[min_idx] && min_wake == 0 &&
        min_queue >= int'(adapt_cfg.return_threshold) && (hold_ok[0] || hold_ok[1]);
    release_hold = min_queue < int'(adapt_cfg.return_threshold) || min_wake != 0;
    divert = any && !adapt_ordered && !adapt_min_bad && (over || held);
    restore = adapt_eligible && !adapt_min_bad && !divert &&
        min_cost > int'(adapt_cfg.wake_cost) + int'(adapt_cfg.divert_threshold);

    if (adapt_divert !== divert) begin
      fail($sformatf(
           "divert %b, expected %b (min port %0d queue %0d wake %0d, cheaper cost %0d, hold %b, ordered %b, bad %b)",
           adapt_divert,
           divert,
           min_idx,
           min_queue,
           min_wake,
           cheap,
           adapt_min_bad ? 1'b0 : adapt_hold[min_idx],
           adapt_ordered,
           adapt_min_bad
           ));
    end
    if (divert && adapt_pick !== pick) fail($sformatf("pick %b, expected %b", adapt_pick, pick));
    checks++;

    restore_expect = restore;
    if (restore) begin
      restore_count++;
      if (any) offered_restore_count++;
    end
    if (divert) begin
      divert_count++;
      if (pick) pick_count++;
      if (!over) hold_divert_count++;
    end
    if (!adapt_min_bad) begin
      if (divert) adapt_hold[min_idx] = 1'b1;
      else if (release_hold) begin
        if (adapt_hold[min_idx]) clear_count++;
        adapt_hold[min_idx] = 1'b0;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic status_t make_status(int backlog, int hint, sleep_e sleep, bit shed);
    status_t status;
    status.backlog = BacklogWidth'(backlog);
    status.hint    = HintWidth'(hint);
    status.sleep   = sleep;
    status.shed    = shed;
    return status;
  endfunction

  function automatic void adapt_idle();
    adapt_valid    = 1'b0;
    adapt_ordered  = 1'b0;
    adapt_eligible = 1'b0;
    adapt_min_bad  = 1'b0;
    adapt_min_port = '0;
    adapt_cand[0]  = '0;
    adapt_cand[1]  = '0;
    for (int p = 0; p < P; p++) adapt_status[p] = '0;
  endfunction

  function automatic cand_t make_cand(bit valid, int port);
    cand_t value;
    value             = '0;
    value.valid       = valid;
    value.port        = PortWidth'(port);
    value.inter_group = GroupWidth'(port + 1);
    return value;
  endfunction

  // One route result with the expected outcome written out by hand. An
  // ordered packet is never eligible. A restore request, when one is
  // expected, is seen in the cycle after.
  task automatic adapt_case(string label, int min_idx, bit ordered, bit bad, bit valid0, bit valid1,
                            bit expect_divert, bit expect_pick, int expect_restore = -1,
                            bit eligible = 1'b1);
    adapt_valid    = 1'b1;
    adapt_ordered  = ordered;
    adapt_eligible = eligible && !ordered;
    adapt_min_bad  = bad;
    adapt_min_port = PortWidth'(min_idx);
    adapt_cand[0]  = make_cand(valid0, 1);
    adapt_cand[1]  = make_cand(valid1, 2);
    #1;
    if (adapt_divert !== expect_divert || (expect_divert && adapt_pick !== expect_pick)) begin
      fail($sformatf(
           "case %s: divert %b pick %b, expected divert %b pick %b",
           label,
           adapt_divert,
           adapt_pick,
           expect_divert,
           expect_pick
           ));
    end
    @(posedge clk);
    @(negedge clk);
    adapt_valid    = 1'b0;
    adapt_eligible = 1'b0;
    if (expect_restore >= 0 && adapt_restore !== 1'(expect_restore)) begin
      fail($sformatf(
           "case %s: restore request %b, expected %0d", label, adapt_restore, expect_restore));
    end
  endtask

  // Port 0 is the minimal port, ports 1 and 2 carry the candidates.
  task automatic test_adapt_directed();
    adapt_cfg = '{
        hint_weight: 4'd2,
        divert_threshold: 8'd3,
        return_threshold: 8'd2,
        wake_cost: 8'd40
    };
    adapt_status[1] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);

    // Threshold: 9 is not above 2 x 3 + 3, 10 is
    adapt_status[0] = make_status(9, 0, SleepAwake, 1'b0);
    adapt_case("at the limit", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[0] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("above the limit", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);

    // Hysteresis holds while the queue is at least 2 and an awake candidate's
    // first hop h is below m - 3
    adapt_status[0] = make_status(7, 0, SleepAwake, 1'b0);
    adapt_case("held, h 3", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[0] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("held, h not short enough", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[2] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("held, lower h of candidate 2", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("held, h 1", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[0] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_case("held at the return threshold", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_case("held, no candidate", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    adapt_case("held, ordered", 0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[0] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("held, route miss", 0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[0] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("still held", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[0] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("released", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[0] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("released stays minimal", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // Hold bits are per minimal port
    adapt_status[3] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("port 3 diverts", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[3] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("port 3 held", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_case("port 0 not held", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // Hint: 1 + 2 x 3 = 7 against 2 x 0 + 3
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(1, 3, SleepAwake, 1'b0);
    adapt_case("hint", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("hint released", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // Ordered, miss and no candidate against a very high cost
    adapt_status[0] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_case("ordered", 0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_case("route miss", 0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_case("no candidate", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("low cost releases port 0", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // Candidate costs: a sleeping candidate costs 40, candidate 2 costs
    // 2 x (2 + 2 x 1) = 8, so candidate 2 wins.
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(2, 1, SleepAwake, 1'b0);
    adapt_status[0] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("sleeping candidate", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("release", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1);
    adapt_status[1] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(0, 2, SleepAwake, 1'b0);
    adapt_status[0] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("equal costs take candidate 1", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("release again", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);

    // Minimal port at wake cost 40 against 2 x 4 + 3
    for (int state = 0; state < 4; state++) begin
      adapt_status[0] = make_status(0, 0, sleep_e'(state), state == 0);
      adapt_case($sformatf("minimal port sleep state %0d", state), 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1,
                 1'b0);
      adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
      adapt_case("release after wake cost", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    end

    // A held port cheaper than a sleeping or shed candidate stays minimal.
    adapt_cfg = AdaptCfgReset;
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("hold set", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[0] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_case("held, m 3, sleeping candidate", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(7, 0, SleepAwake, 1'b0);
    adapt_case("held, m 3, c 14", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b1);
    adapt_case("held, m 3, shed candidate", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("held, m 3, c 2", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("release at reset settings", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_cfg = '{
        hint_weight: 4'd2,
        divert_threshold: 8'd3,
        return_threshold: 8'd2,
        wake_cost: 8'd40
    };

    // A shed or sleeping candidate is no cheaper than its wake cost.
    adapt_status[0] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b1);
    adapt_case("shed candidate too dear", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepWaking, 1'b0);
    adapt_case("waking candidate too dear", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepEntering, 1'b0);
    adapt_case("entering candidate too dear", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
  endtask

  // The cases worked through for the reset settings: hint weight 2, divert
  // threshold 1, return threshold 2 and wake cost 6. Each case uses a
  // minimal port of its own, so no hold bit carries over.
  task automatic test_adapt_cost();
    adapt_cfg = AdaptCfgReset;
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(0, 0, SleepAsleep, 1'b0);

    adapt_status[3] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("m 12 onto a sleeping candidate, c 6", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[4] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("two sleeping candidates tie on candidate 1", 4, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0,
               0);
    adapt_status[5] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("idle minimal port, m 1", 5, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    adapt_status[5] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("idle minimal port, m 0", 5, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    adapt_status[6] = make_status(7, 0, SleepAwake, 1'b0);
    adapt_case("m 7 is not above 6 + 1", 6, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    adapt_status[7] = make_status(8, 0, SleepAwake, 1'b0);
    adapt_case("m 8 is above 6 + 1", 7, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);

    // A sleeping minimal port pays 6 once, against two queues of 3 steps
    adapt_status[1] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[8] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping minimal port waits for its wake", 8, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0,
               0);
    adapt_status[9] = make_status(2, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping minimal port with a queue of 2", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);

    // Candidate queue terms are doubled, hints included: 2 x (1 + 2) = 6
    // against 2 x 2 = 4
    adapt_status[1]  = make_status(1, 1, SleepAwake, 1'b0);
    adapt_status[2]  = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[10] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("doubled candidate queues", 10, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 0);
    adapt_status[11] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("doubled candidate queues, m 5", 11, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);

    // An awake candidate that is shed pays the wake: 0 + 6 ties with 2 x 3
    adapt_status[1]  = make_status(0, 0, SleepAwake, 1'b1);
    adapt_status[2]  = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[12] = make_status(8, 0, SleepAwake, 1'b0);
    adapt_case("shed awake candidate ties", 12, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);

    // A waking minimal port pays the full wake: 1 + 6 against 0 + 1
    adapt_status[1]  = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[13] = make_status(1, 0, SleepWaking, 1'b0);
    adapt_case("waking minimal port", 13, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);

    // The largest sums: m = 120 + 255 = 375, c = 240 + 255 = 495, and
    // c + 255 = 750 and 255 + 255 = 510 must not wrap.
    adapt_cfg = '{
        hint_weight: 4'd15,
        divert_threshold: 8'd255,
        return_threshold: 8'd2,
        wake_cost: 8'd255
    };
    adapt_status[1] = make_status(15, 7, SleepAwake, 1'b1);
    adapt_status[14] = make_status(15, 7, SleepAsleep, 1'b0);
    adapt_case("largest sums", 14, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    adapt_cfg.divert_threshold = 8'd0;
    adapt_status[1] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_case("m 375 against c 240", 14, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[15] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_case("m 120 against c 240", 15, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
  endtask

  // A set hold bit is obeyed only while its port is awake and not shed, and
  // a port that pays a wake term clears it.
  task automatic test_adapt_hold_sleep();
    adapt_cfg = AdaptCfgReset;
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 0", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_case("awake port 0 held, m 3, c 2", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);

    // Asleep with a queue of 3: m 9 >= c 8 and 9 is not above 8 + 1
    adapt_status[1] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(3, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping port 0 not held", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[0] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_case("hold bit of port 0 cleared", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // The same for every other state that pays the wake
    for (int state = 0; state < 4; state++) begin
      int port = 3 + state;
      adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
      adapt_status[port] = make_status(12, 0, SleepAwake, 1'b0);
      adapt_case($sformatf("hold set on port %0d", port), port, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
      adapt_status[1] = make_status(4, 0, SleepAwake, 1'b0);
      adapt_status[port] = make_status(3, 0, sleep_e'(state), state == 0);
      adapt_case($sformatf("port %0d in state %0d not held", port, state), port, 1'b0, 1'b0, 1'b1,
                 1'b0, 1'b0, 1'b0);
      adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
      adapt_status[port] = make_status(3, 0, SleepAwake, 1'b0);
      adapt_case($sformatf("hold bit of port %0d cleared", port), port, 1'b0, 1'b0, 1'b1, 1'b0,
                 1'b0, 1'b0);
    end

    // Without a candidate the bit clears in the same way
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[8] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 8", 8, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[8] = make_status(3, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping port 8 without candidate", 8, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[8] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_case("hold bit of port 8 cleared", 8, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // The queue term, not the backlog, is held against the return
    // threshold: backlog 1 and hint 1 give 3, which keeps the hold.
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[9] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 9", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[9] = make_status(1, 1, SleepAwake, 1'b0);
    adapt_case("port 9 held by its hint", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[9] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("port 9 released below the threshold", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[9] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_case("port 9 stays released", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
  endtask

  // Restore requests: eligible, routable, minimal, and m above 6 + 1
  task automatic test_adapt_request();
    adapt_cfg = AdaptCfgReset;
    adapt_status[1] = make_status(5, 0, SleepAwake, 1'b0);

    adapt_status[0] = make_status(8, 0, SleepAwake, 1'b0);
    adapt_case("m 8, no candidate", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    adapt_status[0] = make_status(7, 0, SleepAwake, 1'b0);
    adapt_case("m 7, no candidate", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    adapt_status[0] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_case("not eligible", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 1'b0);
    adapt_case("ordered", 0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    adapt_case("route miss", 0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b0, 0);

    // Offered a candidate of cost 10 that m 9 does not beat by more than 1
    adapt_status[0] = make_status(9, 0, SleepAwake, 1'b0);
    adapt_case("candidate offered, minimal taken", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("diverted", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[0] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("release port 0", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);

    // The wake term counts: asleep with a queue of 2 is m 8
    adapt_status[2] = make_status(2, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping minimal port, m 8", 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    adapt_status[2] = make_status(1, 0, SleepAsleep, 1'b1);
    adapt_case("shed minimal port, m 7", 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    adapt_status[2] = make_status(0, 4, SleepAwake, 1'b0);
    adapt_case("hint of 4, m 8", 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);

    // Settings of 0 request on any queue
    adapt_cfg.wake_cost = 8'd0;
    adapt_cfg.divert_threshold = 8'd0;
    adapt_status[2] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("limit 0, m 1", 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
    adapt_status[2] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_case("limit 0, m 0", 2, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);

    // One request a packet, in back-to-back cycles
    adapt_cfg = AdaptCfgReset;
    adapt_status[0] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_valid    = 1'b1;
    adapt_eligible = 1'b1;
    adapt_min_port = '0;
    adapt_cand[0]  = '0;
    adapt_cand[1]  = '0;
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      if (n == 3) begin
        adapt_valid    = 1'b0;
        adapt_eligible = 1'b0;
      end
      if (adapt_restore !== 1'b1) fail($sformatf("no restore request for packet %0d of 4", n));
    end
    @(negedge clk);
    if (adapt_restore !== 1'b0) fail("restore request without a packet");
  endtask

  function automatic adapt_cfg_t random_adapt_cfg();
    adapt_cfg_t cfg;
    cfg.hint_weight      = 4'(rand_below(4));
    cfg.divert_threshold = 8'(rand_below(6));
    cfg.return_threshold = 8'(rand_below(5));
    cfg.wake_cost        = 8'(rand_below(3) == 0 ? rand_below(10) : 10 + rand_below(40));
    if (chance(5)) cfg = '{4'hF, 8'hFF, 8'hFF, 8'hFF};
    if (chance(5)) cfg = '{4'h0, 8'h00, 8'h00, 8'h00};
    return cfg;
  endfunction

  function automatic status_t random_status();
    sleep_e sleep = chance(85) ? SleepAwake : sleep_e'(rand_below(4));
    return make_status(rand_below(16), chance(60) ? 0 : rand_below(8), sleep, chance(5));
  endfunction

  // Minimal ports come from a few ports so that hold bits get reused.
  task automatic test_adapt_random(int cycles, bit with_reset);
    for (int n = 0; n < cycles; n++) begin
      if (n % 1000 == 0) adapt_cfg = random_adapt_cfg();
      if (n % 4 == 0) for (int p = 0; p < P; p++) adapt_status[p] = random_status();
      adapt_valid = chance(70);
      adapt_ordered = chance(10);
      adapt_min_bad = chance(8);
      adapt_min_port = PortWidth
          '(adapt_min_bad && P < 64 && chance(50) ? P + rand_below(64 - P) : rand_below(4));
      for (int k = 0; k < 2; k++) adapt_cand[k] = make_cand(chance(75), rand_below(P));
      adapt_eligible = !adapt_ordered && (adapt_cand[0].valid || adapt_cand[1].valid || chance(60));
      if (with_reset && n % 3000 == 2999) begin
        rst_n = 1'b0;
        #1;
        rst_n = 1'b1;
        for (int p = 0; p < P; p++) adapt_hold[p] = 1'b0;
        restore_expect = 1'b0;
      end
      @(negedge clk);
    end
  endtask

  always @(posedge clk) if (rst_n) check_adapt();

  // ==========================================================================
  // Non-minimal candidates
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  typedef struct {
    bit    eligible;
    int    copy;
    int    dest;
    bit    tclass;
    int    level;
    role_e arrival;
    bit    group_kind;
    int    version;
    bit    glob_any;
  } lookup_t;

  entry_t  table_model        [   2] [Rows];
  role_e   port_role          [   P];
  int      far_group          [   P];
  int      active_copy = 0;
  int      version = 0;
  entry_t  retired_table      [Rows];
  lookup_t pending            [   $];

  // Candidate statistics
  int      eligible_count = 0;
  int      found              [   2];
  int      group_bin          [Bins];
  int      port_hits          [   P];
  bit      expect_glob = 1'b0;
  bit      expect_draw = 1'b0;
  int      no_glob_count = 0;
  int      lookup_count = 0;
  int      result_count = 0;

  function automatic int group_index(int group);
    return (group - OwnGroup - 1 + 2 * G) % G;
  endfunction

  function automatic int offset_class(int dest, int inter);
    return ((dest - inter - 1 + 2 * G) % G) % GlobalSlots;
  endfunction

  function automatic role_e role_of(int port);
    return port < P ? port_role[port] : RoleUnused;
  endfunction

  function automatic bit awake_unshed(status_t status);
    return status.sleep == SleepAwake && !status.shed;
  endfunction

  // A global port that candidate 2 may offer toward dest
  function automatic bit glob_passes(int port, int dest);
    return port_role[port] == RoleGlobal && awake_unshed(route_status[port]) && far_group[port] <
        G && far_group[port] != dest && class_awake[offset_class(dest, far_group[port])];
  endfunction

  function automatic bit glob_any(int dest);
    for (int p = 0; p < P; p++) if (glob_passes(p, dest)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int cand_level(int in_level, role_e arrival, role_e out_role);
    return in_level + (out_role == RoleGlobal ? 1 : 0) +
        (arrival == RoleLocal && out_role == RoleLocal ? 1 : 0);
  endfunction

  // A lookup taken just before a swap still reads the old active copy, which
  // the background copy overwrites only later.
  function automatic entry_t table_entry(lookup_t look, int index);
    if (look.version == version) return table_model[look.copy][index];
    if (look.version == version - 1) return retired_table[index];
    fail("route result outlived two swaps");
    return '0;
  endfunction

  function automatic void check_cand(lookup_t look);
    for (int k = 0; k < 2; k++) begin
      int inter;
      int port;
      role_e out_role;
      int level;
      if (!cand[k].valid) continue;
      if (!look.eligible) fail($sformatf("candidate %0d offered to an ineligible packet", k + 1));
      inter = int'(cand[k].inter_group);
      port  = int'(cand[k].port);
      if (inter >= G || inter == OwnGroup) fail($sformatf("candidate %0d group %0d", k + 1, inter));
      if (inter == look.dest) fail($sformatf("candidate %0d through the destination group", k + 1));
      if (!class_awake[offset_class(look.dest, inter)]) begin
        fail($sformatf(
             "candidate %0d in shed offset class %0d", k + 1, offset_class(look.dest, inter)));
      end
      if (k == 0 && !class_awake[group_index(inter)%GlobalSlots]) begin
        fail($sformatf("candidate 1 with shed first-hop class %0d", group_index(inter) % GlobalSlots
             ));
      end
      out_role = role_of(port);
      if (out_role == RoleUnused)
        fail($sformatf("candidate %0d on unusable port %0d", k + 1, port));
      if (k == 0) begin
        entry_t entry = table_entry(look, group_index(inter));
        if (!entry.valid || int'(entry.port) != port) begin
          fail($sformatf(
               "candidate 1 group %0d port %0d, copy %0d holds valid %b port %0d",
               inter,
               port,
               look.copy,
               entry.valid,
               entry.port
               ));
        end
        group_bin[group_index(inter)*Bins/Rows]++;
      end else begin
        if (out_role != RoleGlobal || !awake_unshed(route_status[port])) begin
          fail($sformatf(
               "candidate 2 on port %0d, role %0d, not an awake global port", port, out_role));
        end
        if (inter != far_group[port]) fail($sformatf("candidate 2 group %0d", inter));
        port_hits[port]++;
      end
      level = cand_level(look.level, look.arrival, out_role);
      if (level > 3) fail($sformatf("candidate %0d above level 3", k + 1));
      if (cand[k].vc !== {look.tclass, 2'(level)}) begin
        fail($sformatf(
             "candidate %0d VC %0d, expected %0d", k + 1, cand[k].vc, {look.tclass, 2'(level)}));
      end
      found[k]++;
      checks++;
    end
    if (look.eligible) begin
      eligible_count++;
      if (expect_draw && !cand[0].valid) fail("candidate 1 missing with a full slot");
      if (expect_glob && !cand[1].valid) fail("candidate 2 missing");
      if (look.glob_any && !cand[1].valid) fail("candidate 2 missing while a global port passes");
      if (!look.glob_any) no_glob_count++;
    end
    if (look.group_kind) begin
      entry_t entry = table_entry(look, group_index(look.dest));
      if (entry.valid && min_port !== entry.port) fail("minimal port differs from its table");
    end
  endfunction

  // Lookups are recorded with the copy active in their cycle, before a swap
  // of the same edge takes effect.
  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (min_valid) begin
        lookup_t look;
        if (pending.size() == 0) fail("route result without a lookup");
        look = pending.pop_front();
        if (route_eligible !== look.eligible) begin
          fail($sformatf("eligible %b, expected %b", route_eligible, look.eligible));
        end
        check_cand(look);
        result_count++;
      end else if (cand[0].valid || cand[1].valid || route_eligible) begin
        fail("candidate or eligibility without a route result");
      end
      if (lookup_valid) begin
        lookup_t look;
        look.dest = int'(lookup_hdr.group);
        look.tclass = lookup_hdr.tclass;
        look.level = int'(lookup_vc[1:0]);
        look.arrival = port_role[RoutePort];
        look.copy = active_copy;
        look.version = version;
        look.group_kind = look.dest != OwnGroup && !lookup_hdr.nonmin;
        look.glob_any = glob_any(look.dest);
        look.eligible   = Cfg.en_nonminimal && look.level == 0 && !lookup_hdr.nonmin &&
            !lookup_hdr.ordered && look.dest != OwnGroup &&
            (look.arrival == RoleEndpoint || look.arrival == RoleLocal);
        pending.push_back(look);
        lookup_count++;
      end
      if (tbl_wr.valid) table_model[1-active_copy][int'(tbl_wr.index)] = tbl_wr.entry;
      if (tbl_swap) begin
        retired_table = table_model[active_copy];
        version++;
        active_copy = 1 - active_copy;
        table_model[1-active_copy] = table_model[active_copy];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic entry_t make_entry(bit valid, int port);
    entry_t entry;
    entry.valid    = valid;
    entry.reserved = 1'b0;
    entry.port     = PortWidth'(port);
    return entry;
  endfunction

  // Ports 0-3 endpoint, 4-9 local, 10-14 global, 15 and up unused
  function automatic void default_roles();
    for (int p = 0; p < P; p++) begin
      port_role[p] = p < 4 ? RoleEndpoint : p < 10 ? RoleLocal : p < 15 ? RoleGlobal : RoleUnused;
      far_group[p] = (OwnGroup + 5 + 37 * p) % G;
      route_status[p] = make_status(0, 0, SleepAwake, 1'b0);
    end
  endfunction

  always_comb begin
    own.own_group  = GroupWidth'(OwnGroup);
    own.own_router = '0;
    for (int p = 0; p < P; p++) begin
      port_cfg[p].role      = port_role[p];
      port_cfg[p].far_group = GroupWidth'(far_group[p]);
      port_cfg[p].allowance = '0;
    end
  end

  task automatic wait_copy();
    @(negedge clk);
    while (copy_busy || sweep_busy) @(negedge clk);
  endtask

  // Writes every shadow entry from a function of the index, then swaps.
  task automatic load_table(int kind, bit swap = 1'b1);
    wait_copy();
    for (int i = 0; i < Rows; i++) begin
      entry_t entry;
      case (kind)
        0: entry = make_entry(1'b1, 4 + i % 6);
        1: entry = make_entry(i % 2 == 1, 4 + i % 11);
        2: entry = make_entry(1'b0, 4);
        3: entry = make_entry(1'b1, 15);
        4: entry = make_entry(1'b1, P + i % (64 - P));
        5: entry = make_entry(1'b1, 10 + i % 5);
        6: entry = make_entry(1'b1, 4);
        7: entry = make_entry(1'b1, 5);
        8: entry = make_entry(chance(70), rand_below(P + 4));
        9: entry = make_entry(1'b1, i >= 4 && i < 16 ? i : 3);
        default: entry = make_entry(1'b1, 4 + i % 6);
      endcase
      tbl_wr = '{valid: 1'b1, tbl: TableGroup, index: TableIdxWidth'(i), entry: entry};
      @(negedge clk);
    end
    tbl_wr = '0;
    if (swap) begin
      tbl_swap = 1'b1;
      @(negedge clk);
      tbl_swap = 1'b0;
      wait_copy();
    end
  endtask

  // Remote groups other than the far ends of global ports, so that candidate 2
  // is discarded only where a test means it to be.
  function automatic int random_remote();
    int group;
    bit far;
    do begin
      group = rand_below(G);
      far   = 1'b0;
      for (int p = 0; p < P; p++)
      if (port_role[p] == RoleGlobal && far_group[p] == group) far = 1'b1;
    end while (group == OwnGroup || far);
    return group;
  endfunction

  // One header: eligible unless a rule is broken on purpose
  task automatic send_head(bit eligible_only, int gap, int dest = -1);
    hdr_t hdr = '0;
    int   level = 0;
    hdr.group  = GroupWidth'(dest < 0 ? random_remote() : dest);
    hdr.tclass = 1'(rand_below(2));
    if (!eligible_only) begin
      case (rand_below(
          6
      ))
        0:       hdr.ordered = 1'b1;
        1:       level = 1 + rand_below(3);
        2: begin
          hdr.nonmin      = 1'b1;
          hdr.inter_group = GroupWidth'(random_remote());
        end
        3:       hdr.group = GroupWidth'(OwnGroup);
        default: ;
      endcase
    end
    lookup_hdr   = hdr;
    lookup_vc    = {hdr.tclass, 2'(level)};
    lookup_valid = 1'b1;
    @(negedge clk);
    lookup_valid = 1'b0;
    repeat (gap) @(negedge clk);
  endtask

  task automatic drain();
    repeat (4) @(negedge clk);
    if (pending.size() != 0) fail("route results missing");
  endtask

  function automatic void clear_stats();
    eligible_count = 0;
    found = '{0, 0};
    for (int b = 0; b < Bins; b++) group_bin[b] = 0;
    for (int p = 0; p < P; p++) port_hits[p] = 0;
    no_glob_count = 0;
  endfunction

  function automatic void expect_share(string label, int count, int total, int low, int high);
    if (total == 0) fail($sformatf("%s: no samples", label));
    if (count * 100 < low * total || count * 100 > high * total) begin
      fail($sformatf("%s: %0d of %0d, expected %0d%% to %0d%%", label, count, total, low, high));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Eligibility against every arrival role and header rule
  task automatic test_route_eligible();
    load_table(0);
    for (int phase = 0; phase < 4; phase++) begin
      port_role[RoutePort] = role_e'(phase);
      repeat (3) @(negedge clk);
      clear_stats();
      for (int n = 0; n < 2000; n++) send_head(1'b0, rand_below(6));
      drain();
      if (phase == int'(RoleEndpoint) || phase == int'(RoleLocal)) begin
        expect_share("eligible packets with candidate 2", found[1], eligible_count, 95, 100);
      end else if (found[0] + found[1] != 0) begin
        fail("candidate offered on a global or unused arrival port");
      end
    end
    port_role[RoutePort] = RoleEndpoint;
  endtask

  // Candidate 1: full slot, discard of invalid entries, uniform draw
  task automatic test_route_draw();
    load_table(0);
    clear_stats();
    expect_draw = 1'b0;
    for (int n = 0; n < 4000; n++) send_head(1'b1, 5);
    drain();
    // Only a draw of the destination group itself may be missing.
    expect_share("candidate 1 with a full slot", found[0], eligible_count, 98, 100);
    for (int b = 0; b < Bins; b++)
      expect_share($sformatf("group bin %0d", b), group_bin[b], found[0], 100 / Bins - 4,
                   100 / Bins + 4);
    load_table(1);
    clear_stats();
    for (int n = 0; n < 4000; n++) send_head(1'b1, 5);
    drain();
    expect_share("candidate 1 with half the entries valid", found[0], eligible_count, 44, 56);
    load_table(8);
    clear_stats();
    for (int n = 0; n < 4000; n++) send_head(1'b0, rand_below(8));
    drain();
    if (found[0] == 0) fail("candidate 1 never offered");
  endtask

  // Tables in which every entry breaks one rule, and the class filter
  task automatic test_route_discard();
    for (int p = 10; p < 15; p++) route_status[p] = make_status(0, 0, SleepAsleep, 1'b0);
    for (int kind = 2; kind <= 4; kind++) begin
      load_table(kind);
      clear_stats();
      for (int n = 0; n < 1000; n++) send_head(1'b1, 5);
      drain();
      if (found[0] != 0) fail($sformatf("candidate 1 from discarded table %0d", kind));
      if (found[1] != 0) fail("candidate 2 with every global port asleep");
    end
    default_roles();
    load_table(0);
    class_awake = '0;
    clear_stats();
    for (int n = 0; n < 1000; n++) send_head(1'b1, 5);
    drain();
    if (found[0] + found[1] != 0) fail("candidate with every offset class shed");
    class_awake = 16'h00FF;
    clear_stats();
    for (int n = 0; n < 4000; n++) send_head(1'b1, 5);
    drain();
    // Both hops must fall in classes 0 to 7, about one draw in four.
    expect_share("candidate 1 with half the classes awake", found[0], eligible_count, 18, 32);
    class_awake = '1;

    // Candidate 2 through the destination group
    for (int p = 10; p < 15; p++) route_status[p] = make_status(0, 0, SleepAsleep, 1'b0);
    route_status[13] = make_status(0, 0, SleepAwake, 1'b0);
    repeat (200) @(negedge clk);
    clear_stats();
    for (int n = 0; n < 500; n++) send_head(1'b1, 3, far_group[13]);
    drain();
    if (found[1] != 0) fail("candidate 2 through the destination group");
    clear_stats();
    expect_glob = 1'b1;
    for (int n = 0; n < 500; n++) send_head(1'b1, 3);
    drain();
    expect_glob = 1'b0;
    if (port_hits[13] != found[1]) fail("candidate 2 on a sleeping port");
  endtask

  // Candidate 1 whose onward class is awake but whose first hop is shed.
  // Every row in first-hop class 8 is valid (group offset 41 among them), and
  // toward offset 10 each has onward class 0 or 1.
  task automatic test_route_first_hop();
    int inter = (OwnGroup + 41) % G;
    int dest = (OwnGroup + 10) % G;
    if (G <= 42) fail("preset has too few groups for this case");
    for (int p = 10; p < 15; p++) route_status[p] = make_status(0, 0, SleepAsleep, 1'b0);
    wait_copy();
    for (int i = 0; i < Rows; i++) begin
      tbl_wr = '{
          valid: 1'b1,
          tbl: TableGroup,
          index: TableIdxWidth'(i),
          entry: make_entry(i % GlobalSlots == 8, 4)
      };
      @(negedge clk);
    end
    tbl_wr   = '0;
    tbl_swap = 1'b1;
    @(negedge clk);
    tbl_swap = 1'b0;
    wait_copy();
    if (offset_class(dest, inter) != 1 || group_index(inter) % GlobalSlots != 8) begin
      fail("test setup: expected onward class 1 and first-hop class 8");
    end

    // Class 8 shed: never offered
    class_awake = 16'h00FF;
    clear_stats();
    for (int n = 0; n < 3000; n++) send_head(1'b1, 2, dest);
    drain();
    if (found[0] != 0) fail("candidate 1 through a shed first hop");

    // Class 8 awake: the same entry is offered once the draw finds it.
    class_awake = 16'h01FF;
    clear_stats();
    for (int n = 0; n < 3000; n++) send_head(1'b1, 2, dest);
    drain();
    if (found[0] == 0) fail("candidate 1 never offered with both hops awake");
    class_awake = '1;
  endtask

  // Consolidated router: global port p leads to group offset p, classes 8 to
  // 15 are shed, and only ports 4 to 7 are awake.
  task automatic test_route_consolidated();
    int dest;
    int passing;
    int shed_min;
    if (P < 16) fail("preset has too few ports for this case");
    for (int p = 0; p < P; p++) begin
      port_role[p] = p == 3 ? RoleLocal : p < 4 ? RoleEndpoint : p < 16 ? RoleGlobal : RoleUnused;
      far_group[p] = (OwnGroup + 1 + p) % G;
      route_status[p] = p < 8 ? make_status(0, 0, SleepAwake, 1'b0) :
          make_status(0, 0, p % 2 == 0 ? SleepAsleep : SleepAwake, 1'b1);
    end
    class_awake = 16'h00FF;
    load_table(9);
    repeat (3) @(negedge clk);

    // Every destination offset, each once
    clear_stats();
    for (int offset = 0; offset < Rows; offset++) begin
      send_head(1'b1, rand_below(4), (OwnGroup + 1 + offset) % G);
    end
    drain();
    if (no_glob_count == 0 || found[1] == 0) fail("passing and failing cases not both seen");
    for (int p = 8; p < 16; p++) begin
      if (port_hits[p] != 0) fail($sformatf("candidate 2 on shed port %0d", p));
    end

    // Offsets 8 to 15 have a shed minimal port, and offset 15 only one detour.
    shed_min = int'(table_model[active_copy][15].port);
    if (role_of(shed_min) != RoleGlobal || awake_unshed(route_status[shed_min])) begin
      fail("test setup: minimal port of offset 15 is not a shed global port");
    end
    for (int offset = 8; offset < 16; offset++) begin
      dest = (OwnGroup + 1 + offset) % G;
      clear_stats();
      for (int n = 0; n < 400; n++) send_head(1'b1, rand_below(4), dest);
      drain();
      if (found[1] != eligible_count) begin
        fail($sformatf("offset %0d: candidate 2 on %0d of %0d", offset, found[1], eligible_count));
      end
      passing = 0;
      for (int p = 0; p < P; p++) passing += int'(glob_passes(p, dest));
      if (offset == 15 && !(passing == 1 && glob_passes(7, dest)))
        fail("model: offset 15 needs port 7");
      for (int p = 0; p < P; p++) begin
        if (glob_passes(p, dest)) begin
          expect_share($sformatf("offset %0d port %0d", offset, p), port_hits[p], found[1],
                       100 / passing - 5, 100 / passing + 5);
        end
      end
    end
    default_roles();
    class_awake = '1;
  endtask

  // Candidate 2 only among awake, unshed global ports, uniformly
  task automatic test_route_global();
    load_table(0);
    route_status[10] = make_status(0, 0, SleepAsleep, 1'b0);
    route_status[11] = make_status(0, 0, SleepAwake, 1'b1);
    route_status[12] = make_status(5, 3, SleepWaking, 1'b0);
    repeat (200) @(negedge clk);
    clear_stats();
    expect_glob = 1'b1;
    for (int n = 0; n < 4000; n++) send_head(1'b1, rand_below(4));
    drain();
    expect_glob = 1'b0;
    if (port_hits[10] + port_hits[11] + port_hits[12] != 0) fail("candidate 2 on a failing port");
    expect_share("candidate 2 on port 13", port_hits[13], found[1], 40, 60);

    // Status changes between packets
    for (int round = 0; round < 300; round++) begin
      for (int p = 10; p < 15; p++) begin
        route_status[p] = chance(60) ? make_status(0, 0, SleepAwake, 1'b0) :
            make_status(0, 0, sleep_e'(rand_below(4)), chance(50));
      end
      port_role[9+rand_below(2)] = chance(50) ? RoleGlobal : RoleLocal;
      repeat (3) @(negedge clk);
      for (int n = 0; n < 10; n++) send_head(1'b1, 3);
      drain();
    end
    if (found[1] == 0) fail("candidate 2 never offered");
  endtask

  // A swap between packets: no packet sees an entry of the other copy.
  task automatic test_route_swap();
    load_table(6);
    for (int round = 0; round < 12; round++) begin
      // The shadow differs from the active copy in every entry.
      load_table(round % 2 == 0 ? 7 : 6, 1'b0);
      for (int n = 0; n < 200; n++) begin
        send_head(1'b1, rand_below(5));
      end
      // Swap right after a head so that the slot is being refilled
      send_head(1'b1, rand_below(4));
      tbl_swap = 1'b1;
      if (chance(50)) begin
        lookup_hdr   = '0;
        lookup_hdr.group = GroupWidth'(random_remote());
        lookup_vc    = '0;
        lookup_valid = 1'b1;
      end
      @(negedge clk);
      tbl_swap     = 1'b0;
      lookup_valid = 1'b0;
      for (int n = 0; n < 50; n++) send_head(1'b1, rand_below(3));
      wait_copy();
    end
    if (found[0] == 0) fail("candidate 1 never offered");
  endtask

  // Back-to-back heads keep the table port busy: no stall, and no stale entry
  task automatic test_route_busy();
    load_table(0);
    clear_stats();
    for (int n = 0; n < 3000; n++) send_head(1'b1, 0);
    drain();
    if (lookup_count != result_count) fail("a route result was lost");
    if (found[0] * 10 > eligible_count) fail("candidate 1 offered without an idle table port");
    clear_stats();
    for (int n = 0; n < 2000; n++) send_head(1'b1, 5 * rand_below(2));
    drain();
    if (found[0] == 0) fail("candidate 1 never offered");
  endtask

  // Levels for endpoint and local arrivals onto local and global ports
  task automatic test_route_levels();
    for (int phase = 0; phase < 4; phase++) begin
      port_role[RoutePort] = phase % 2 == 0 ? RoleEndpoint : RoleLocal;
      load_table(phase < 2 ? 0 : 5);
      clear_stats();
      for (int n = 0; n < 1500; n++) send_head(1'b1, 5);
      drain();
      expect_share("candidate 1", found[0], eligible_count, 95, 100);
    end
    port_role[RoutePort] = RoleEndpoint;
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "adapt_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E3779B9 ^ (seed * 32'h85EBCA6B);
    if (rng_state == 0) rng_state = 1;

    adapt_idle();
    adapt_cfg    = AdaptCfgReset;
    tbl_wr       = '0;
    tbl_swap     = 1'b0;
    tbl_rd_req   = '0;
    lookup_valid = 1'b0;
    lookup_hdr   = '0;
    lookup_vc    = '0;
    class_awake  = '1;
    default_roles();
    for (int c = 0; c < 2; c++) for (int i = 0; i < Rows; i++) table_model[c][i] = '0;
    for (int p = 0; p < P; p++) adapt_hold[p] = 1'b0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_name)
      "adapt_directed":     test_adapt_directed();
      "adapt_cost":         test_adapt_cost();
      "adapt_hold_sleep":   test_adapt_hold_sleep();
      "adapt_request":      test_adapt_request();
      "adapt_random":       test_adapt_random(40000, 1'b0);
      "adapt_reset":        test_adapt_random(20000, 1'b1);
      "route_eligible":     test_route_eligible();
      "route_draw":         test_route_draw();
      "route_discard":      test_route_discard();
      "route_first_hop":    test_route_first_hop();
      "route_global":       test_route_global();
      "route_consolidated": test_route_consolidated();
      "route_swap":         test_route_swap();
      "route_busy":         test_route_busy();
      "route_levels":       test_route_levels();
      default:              fail("unknown test");
    endcase

    if (checks == 0) fail("nothing checked");
    if (test_name == "adapt_random" || test_name == "adapt_reset") begin
      if (divert_count == 0 || pick_count == 0 || hold_divert_count == 0 || clear_count == 0 ||
          restore_count == 0 || offered_restore_count == 0) begin
        fail($sformatf(
             "choice not exercised: %0d diverts, %0d to candidate 2, %0d held, %0d cleared, %0d restore requests, %0d with a candidate",
             divert_count,
             pick_count,
             hold_divert_count,
             clear_count,
             restore_count,
             offered_restore_count
             ));
      end
    end
    $display("PASS %s (%0d checks, %0d diverts, %0d candidates 1, %0d candidates 2)", test_name,
             checks, divert_count, found[0], found[1]);
    $finish;
  end

endmodule
