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
  localparam int LimitReset = P * int'(Cfg.row_buf_depth) / 4;
  localparam int CountMax = 65535;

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
  cand_t                         adapt_cand        [2];
  logic                          adapt_divert;
  logic                          adapt_pick;
  logic                          adapt_restore;

  // elh_status in front of elh_adapt, and a second one in front of elh_route
  status_t                       adapt_status      [P];
  adapt_cfg_t                    adapt_cfg;
  port_cost_t                    adapt_cost        [P];
  status_t                       route_status      [P];
  port_cost_t                    route_cost        [P];
  logic        [          P-1:0] route_awake;
  sel_t                          no_sel            [P];
  logic        [  HintWidth-1:0] adapt_global_hint;
  logic        [  HintWidth-1:0] route_global_hint;
  logic        [            7:0] adapt_queue_flits [P];
  logic        [            7:0] route_queue_flits [P];

  // Committed counts of the status unit in front of elh_adapt
  sel_t                          adapt_commit      [P];
  sel_t                          adapt_release     [P];
  logic        [          P-1:0] adapt_granted;
  logic        [           15:0] adapt_limit;
  logic        [          P-1:0] adapt_read;
  logic        [           15:0] adapt_count       [P];
  logic        [           15:0] adapt_peak        [P];
  logic        [           15:0] route_count       [P];
  logic        [           15:0] route_peak        [P];

  // elh_route
  own_cfg_t                      own;
  port_cfg_t                     port_cfg          [P];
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
  logic        [GlobalSlots-1:0] class_awake;
  cand_t                         cand              [2];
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
      .cost_i    (adapt_cost),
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
      .awake_i        (route_awake),
      .class_awake_i  (class_awake),
      .cand_o         (cand),
      .eligible_o     (route_eligible)
  );

  // The status unit in front of elh_route takes no commit, so its counts
  // stay 0 and only the status words reach its fields.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      no_sel[p]      = '0;
      route_awake[p] = route_cost[p].awake;
    end
  end

  elh_status #(
      .Cfg(Cfg)
  ) u_adapt_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_cfg_i    (port_cfg),
      .status_i      (adapt_status),
      .commit_i      (adapt_commit),
      .release_i     (adapt_release),
      .flit_granted_i(adapt_granted),
      .adapt_cfg_i   (adapt_cfg),
      .commit_limit_i(adapt_limit),
      .commit_read_i (adapt_read),
      .cost_o        (adapt_cost),
      .global_hint_o (adapt_global_hint),
      .count_o       (adapt_count),
      .peak_o        (adapt_peak),
      .queue_flits_o (adapt_queue_flits)
  );

  elh_status #(
      .Cfg(Cfg)
  ) u_route_status (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_cfg_i    (port_cfg),
      .status_i      (route_status),
      .commit_i      (no_sel),
      .release_i     (no_sel),
      .flit_granted_i('0),
      .adapt_cfg_i   (AdaptCfgReset),
      .commit_limit_i(16'(LimitReset)),
      .commit_read_i ('0),
      .cost_o        (route_cost),
      .global_hint_o (route_global_hint),
      .count_o       (route_count),
      .peak_o        (route_peak),
      .queue_flits_o (route_queue_flits)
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
  // Cost fields of one port as integers, so that a wrap in the design shows
  typedef struct {
    int cost;
    int divert_limit;
    int hold_limit;
    bit hold_clear;
    bit restore;
    bit awake;
  } fields_t;

  typedef struct {
    bit divert;
    bit pick;
    bit over;
    bit held;
    bit limit;
    bit cheap_pick;
    bit hold_pick;
    bit limit_pick;
    bit release_hold;
    bit restore;
  } choice_t;

  // Status unit stages: the words in the first stage, and the words and
  // ADAPT value that formed the broadcast fields. The first stage has no
  // specified value after a reset, so the broadcast of the second cycle after
  // a reset is not checked and carries no choice.
  status_t    adapt_first               [P];
  status_t    adapt_second              [P];
  adapt_cfg_t adapt_second_cfg;
  status_t    route_first               [P];
  status_t    route_second              [P];
  bit         first_known = 1'b0;
  bit         second_known = 1'b1;

  bit         adapt_hold                [P];
  bit         restore_expect = 1'b0;
  int         limit_divert_count = 0;
  int         limit_pick_count = 0;
  int         limit_blocked_count = 0;
  int         limit_first_count = 0;
  int         limit_hold_count = 0;
  int         divert_count = 0;
  int         pick_count = 0;
  int         hold_divert_count = 0;
  int         clear_count = 0;
  int         restore_count = 0;
  int         offered_restore_count = 0;
  int         asleep_refused_count = 0;
  int         field_checks = 0;

  // Queue and wake terms of a port, in backlog steps
  function automatic int queue_of(status_t status, adapt_cfg_t cfg);
    return int'(status.backlog) + int'(cfg.hint_weight) * int'(status.hint);
  endfunction

  function automatic int wake_of(status_t status, adapt_cfg_t cfg);
    if (status.sleep != SleepAwake || status.shed) return int'(cfg.wake_cost);
    return 0;
  endfunction

  function automatic bit awake_of(status_t status);
    return status.sleep == SleepAwake && !status.shed;
  endfunction

  function automatic fields_t fields_of(status_t status, adapt_cfg_t cfg);
    fields_t fields;
    int      queue;
    int      wake;
    queue               = queue_of(status, cfg);
    wake                = wake_of(status, cfg);
    fields.awake        = awake_of(status);
    fields.cost         = queue + wake;
    fields.divert_limit = 2 * queue + wake + int'(cfg.divert_threshold);
    fields.hold_limit   = fields.awake ? queue + int'(cfg.divert_threshold) : 1023;
    fields.hold_clear   = queue < int'(cfg.return_threshold) || !fields.awake;
    fields.restore      = queue + wake > int'(cfg.wake_cost) + int'(cfg.divert_threshold);
    return fields;
  endfunction

  function automatic void check_fields(string unit, int port, port_cost_t seen, fields_t expected);
    bit same;
    same = !$isunknown(seen);
    same &= int'(seen.cost) == expected.cost;
    same &= int'(seen.divert_limit) == expected.divert_limit;
    same &= int'(seen.hold_limit) == expected.hold_limit;
    same &= seen.hold_clear == expected.hold_clear;
    same &= seen.restore == expected.restore;
    same &= seen.awake == expected.awake;
    if (!same) begin
      fail($sformatf(
           "%s port %0d: cost %0d divert_limit %0d hold_limit %0d hold_clear %b restore %b awake %b, expected %0d %0d %0d %b %b %b",
           unit,
           port,
           seen.cost,
           seen.divert_limit,
           seen.hold_limit,
           seen.hold_clear,
           seen.restore,
           seen.awake,
           expected.cost,
           expected.divert_limit,
           expected.hold_limit,
           expected.hold_clear,
           expected.restore,
           expected.awake
           ));
    end
    field_checks++;
  endfunction

  function automatic void check_costs();
    fields_t expected;
    if (!second_known) return;
    for (int p = 0; p < P; p++) begin
      expected = fields_of(adapt_second[p], adapt_second_cfg);
      check_fields("adapt status unit", p, adapt_cost[p], expected);
      expected = fields_of(route_second[p], AdaptCfgReset);
      check_fields("route status unit", p, route_cost[p], expected);
    end
  endfunction

  // A reset clears the broadcast to the fields of a status word of 0 under
  // the reset ADAPT value.
  function automatic void reset_stages();
    for (int p = 0; p < P; p++) begin
      adapt_second[p] = '0;
      route_second[p] = '0;
    end
    adapt_second_cfg = AdaptCfgReset;
    first_known      = 1'b0;
    second_known     = 1'b1;
  endfunction

  function automatic void advance_stages();
    if (!rst_n) begin
      reset_stages();
      return;
    end
    second_known = first_known;
    first_known  = 1'b1;
    for (int p = 0; p < P; p++) begin
      adapt_second[p] = adapt_first[p];
      adapt_first[p]  = adapt_status[p];
      route_second[p] = route_first[p];
      route_first[p]  = route_status[p];
    end
    adapt_second_cfg = adapt_cfg;
  endfunction

  // --------------------------------------------------------------------------
  // Committed-count model
  // --------------------------------------------------------------------------
  // count_model is count_o of the running cycle, count_stage the commits less
  // the releases taken at the last edge, which count_o holds from the next
  // one. full_model is the full bit of the running cycle's broadcast.
  int count_model[P];
  int count_stage[P];
  int peak_model[P];
  bit full_model[P];
  int count_checks = 0;
  int busy_checks = 0;
  int reads_seen = 0;
  int full_seen = 0;
  int peak_restarts = 0;

  function automatic void reset_counts();
    for (int p = 0; p < P; p++) begin
      count_model[p] = 0;
      count_stage[p] = 0;
      peak_model[p]  = 0;
      full_model[p]  = 1'b0;
    end
  endfunction

  function automatic int larger(int first, int second);
    return first > second ? first : second;
  endfunction

  function automatic void check_counts();
    for (int p = 0; p < P; p++) begin
      if ($isunknown(adapt_count[p]) || int'(adapt_count[p]) != count_model[p]) begin
        fail($sformatf(
             "cycle %0d: count_o[%0d] %0d, expected %0d", cycle, p, adapt_count[p], count_model[p]
             ));
      end
      if ($isunknown(
              adapt_queue_flits[p]
          ) || int'(adapt_queue_flits[p]) != (count_model[p] > 255 ? 255 : count_model[p])) begin
        fail($sformatf(
             "cycle %0d: queue_flits_o[%0d] %0d with count %0d",
             cycle,
             p,
             adapt_queue_flits[p],
             count_model[p]
             ));
      end
      if ($isunknown(adapt_peak[p]) || int'(adapt_peak[p]) != peak_model[p]) begin
        fail($sformatf(
             "cycle %0d: peak_o[%0d] %0d, expected %0d", cycle, p, adapt_peak[p], peak_model[p]));
      end
      if (adapt_cost[p].full !== full_model[p]) begin
        fail($sformatf(
             "cycle %0d: full bit of port %0d %b, expected %b (count %0d, limit %0d)",
             cycle,
             p,
             adapt_cost[p].full,
             full_model[p],
             count_model[p],
             adapt_limit
             ));
      end
      if (route_count[p] !== '0 || route_peak[p] !== '0 || route_queue_flits[p] !== '0 ||
          route_cost[p].full !== 1'b0) begin
        fail($sformatf("cycle %0d: status unit without commits shows a count on port %0d", cycle, p
             ));
      end
    end
    count_checks++;
    for (int p = 0; p < P; p++) begin
      if (count_model[p] != 0) begin
        busy_checks++;
        break;
      end
    end
  endfunction

  // Commits and releases of cycle c are added in c + 1 and counted from
  // c + 2, a grant of cycle c counts from c + 1, and the full bit of c + 1
  // compares the count of c with the limit of c.
  function automatic void advance_counts();
    int next;
    int stage_next[P];
    if (!rst_n) begin
      reset_counts();
      return;
    end
    for (int p = 0; p < P; p++) stage_next[p] = 0;
    for (int i = 0; i < P; i++) begin
      if (adapt_commit[i].valid) stage_next[int'(adapt_commit[i].port)]++;
      if (adapt_release[i].valid) stage_next[int'(adapt_release[i].port)]--;
    end
    for (int p = 0; p < P; p++) begin
      next = count_model[p] + count_stage[p] - int'(adapt_granted[p]);
      if (next < 0 || next > CountMax)
        fail($sformatf("testbench: count of port %0d at %0d", p, next));
      full_model[p] = count_model[p] >= int'(adapt_limit);
      if (full_model[p]) full_seen++;
      if (adapt_read[p]) begin
        if (peak_model[p] > larger(count_model[p], next)) peak_restarts++;
        peak_model[p] = larger(count_model[p], next);
        reads_seen++;
      end else begin
        peak_model[p] = larger(peak_model[p], next);
      end
      count_model[p] = next;
      count_stage[p] = stage_next[p];
    end
  endfunction

  // The rules of the adaptive choice on the status words and ADAPT
  function automatic choice_t rule_choice(status_t min_status, status_t cand_status[2],
                                          bit offered[2], bit hold, bit ordered, bit eligible,
                                          bit bad, adapt_cfg_t cfg, bit min_full, bit cand_full[2]);
    choice_t choice;
    int      min_queue;
    int      min_cost;
    int      queue      [2];
    int      cost       [2];
    bit      any;
    bit      cheap_pick;
    bit      hold_ok    [2];
    bit      hold_pick;
    bit      held;
    bit      below      [2];
    min_queue = queue_of(min_status, cfg);
    min_cost  = min_queue + wake_of(min_status, cfg);
    for (int k = 0; k < 2; k++) begin
      queue[k] = queue_of(cand_status[k], cfg);
      cost[k]  = 2 * queue[k] + wake_of(cand_status[k], cfg);
    end
    any = offered[0] || offered[1];
    cheap_pick = offered[1] && (!offered[0] || cost[1] < cost[0]);
    choice.over = any && min_cost > (cheap_pick ? cost[1] : cost[0]) + int'(cfg.divert_threshold);

    // Held ports go to an awake candidate with a shorter first hop
    for (int k = 0; k < 2; k++) begin
      hold_ok[k] = offered[k] && awake_of(cand_status[k]) &&
          min_cost > queue[k] + int'(cfg.divert_threshold);
    end
    hold_pick = hold_ok[1] && (!hold_ok[0] || queue[1] < queue[0]);
    held = hold && awake_of(min_status) && min_queue >= int'(cfg.return_threshold) &&
        (hold_ok[0] || hold_ok[1]);

    // A full minimal port goes to the cheaper candidate below its own limit,
    // whatever that candidate costs
    for (int k = 0; k < 2; k++) below[k] = offered[k] && !cand_full[k];
    choice.limit = min_full && (below[0] || below[1]);
    choice.limit_pick = below[1] && (!below[0] || cost[1] < cost[0]);

    choice.held = held;
    choice.cheap_pick = cheap_pick;
    choice.hold_pick = hold_pick;
    choice.divert = any && !ordered && !bad && (choice.over || held || choice.limit);
    choice.pick = choice.over ? cheap_pick : held ? hold_pick : choice.limit_pick;
    choice.release_hold = min_queue < int'(cfg.return_threshold) || !awake_of(min_status);

    // A packet moved by the limit rule alone requests a restore as one that
    // stays minimal
    choice.restore = eligible && !bad && (!choice.divert || (!choice.over && !held)) &&
        min_cost > int'(cfg.wake_cost) + int'(cfg.divert_threshold);
    return choice;
  endfunction

  // The same choice as compares of the broadcast fields
  function automatic choice_t field_choice(fields_t min_fields, fields_t cand_fields[2],
                                           bit offered[2], bit hold, bit ordered, bit eligible,
                                           bit bad, bit min_full, bit cand_full[2]);
    choice_t choice;
    bit      first      [2];
    bit      qualify    [2];
    bit      any;
    bit      cheap_pick;
    bit      hold_pick;
    bit      held;
    bit      below      [2];
    for (int k = 0; k < 2; k++) begin
      first[k]   = offered[k] && min_fields.cost > cand_fields[k].divert_limit;
      qualify[k] = offered[k] && min_fields.cost > cand_fields[k].hold_limit;
    end
    any = offered[0] || offered[1];
    choice.over = first[0] || first[1];
    cheap_pick = offered[1] &&
        (!offered[0] || cand_fields[1].divert_limit < cand_fields[0].divert_limit);
    hold_pick = qualify[1] &&
        (!qualify[0] || cand_fields[1].hold_limit < cand_fields[0].hold_limit);
    held = hold && !min_fields.hold_clear && (qualify[0] || qualify[1]);
    for (int k = 0; k < 2; k++) below[k] = offered[k] && !cand_full[k];
    choice.limit = min_full && (below[0] || below[1]);
    choice.limit_pick = below[1] &&
        (!below[0] || cand_fields[1].divert_limit < cand_fields[0].divert_limit);
    choice.held = held;
    choice.cheap_pick = cheap_pick;
    choice.hold_pick = hold_pick;
    choice.divert = any && !ordered && !bad && (choice.over || held || choice.limit);
    choice.pick = choice.over ? cheap_pick : held ? hold_pick : choice.limit_pick;
    choice.release_hold = min_fields.hold_clear;
    choice.restore = eligible && !bad && (!choice.divert || (!choice.over && !held)) &&
        min_fields.restore;
    return choice;
  endfunction

  // Checked at the clock edge, with the inputs of the ending cycle and the
  // broadcast formed from the status words two cycles back. The restore
  // request leaves from a flop, so it is compared a cycle later.
  function automatic void check_adapt();
    int      min_idx;
    bit      hold;
    bit      offered    [2];
    status_t min_status;
    fields_t min_fields;
    status_t cand_status[2];
    fields_t cand_fields[2];
    bit      min_full;
    bit      cand_full  [2];
    choice_t rule;
    choice_t compare;

    if (adapt_restore !== restore_expect) begin
      fail($sformatf("restore request %b, expected %b", adapt_restore, restore_expect));
    end
    restore_expect = 1'b0;
    if (!adapt_valid) return;
    if (!second_known) fail("testbench: choice on the broadcast right after a reset");

    min_idx    = int'(adapt_min_port);
    hold       = min_idx < P && adapt_hold[min_idx];
    min_status = min_idx < P ? adapt_second[min_idx] : '0;
    min_fields = fields_of(min_status, adapt_second_cfg);
    min_full   = min_idx < P ? full_model[min_idx] : 1'b0;
    for (int k = 0; k < 2; k++) begin
      offered[k]     = adapt_cand[k].valid;
      cand_status[k] = adapt_second[int'(adapt_cand[k].port)];
      cand_fields[k] = fields_of(cand_status[k], adapt_second_cfg);
      cand_full[k]   = full_model[int'(adapt_cand[k].port)];
    end
    rule = rule_choice(
        min_status,
        cand_status,
        offered,
        hold,
        adapt_ordered,
        adapt_eligible,
        adapt_min_bad,
        adapt_second_cfg,
        min_full,
        cand_full
    );
    compare = field_choice(
        min_fields,
        cand_fields,
        offered,
        hold,
        adapt_ordered,
        adapt_eligible,
        adapt_min_bad,
        min_full,
        cand_full
    );
    if (rule.divert != compare.divert || (rule.divert && rule.pick != compare.pick) ||
        rule.restore != compare.restore ||
        (!adapt_min_bad && rule.release_hold != compare.release_hold)) begin
      fail("model: the adaptive rules and the compares of cost fields disagree");
    end

    if (adapt_divert !== rule.divert) begin
      fail($sformatf(
           "divert %b, expected %b (min port %0d cost %0d full %b, hold %b, ordered %b, bad %b, candidates offered %b%b full %b%b)",
           adapt_divert,
           rule.divert,
           min_idx,
           min_fields.cost,
           min_full,
           hold,
           adapt_ordered,
           adapt_min_bad,
           offered[0],
           offered[1],
           cand_full[0],
           cand_full[1]
           ));
    end
    if (rule.divert && adapt_pick !== rule.pick) begin
      fail($sformatf(
           "pick %b, expected %b (first rule %b, hold rule %b, limit rule %b, candidates full %b%b)",
           adapt_pick,
           rule.pick,
           rule.over,
           rule.held,
           rule.limit,
           cand_full[0],
           cand_full[1]
           ));
    end
    checks++;

    // Limit rule alone, blocked, and beside the other two rules
    if (!adapt_ordered && !adapt_min_bad && (offered[0] || offered[1])) begin
      if (rule.limit && !rule.over && !rule.held) begin
        limit_divert_count++;
        if (rule.limit_pick) limit_pick_count++;
      end
      if (min_full && !rule.limit) limit_blocked_count++;
      if (rule.limit && rule.over && rule.cheap_pick != rule.limit_pick) limit_first_count++;
      if (rule.limit && !rule.over && rule.held && rule.hold_pick != rule.limit_pick)
        limit_hold_count++;
    end

    // A held minimal port beside a candidate that pays no wake term but is
    // not awake, as with a wake cost of 0
    if (!adapt_min_bad && hold && !rule.release_hold) begin
      for (int k = 0; k < 2; k++) begin
        if (offered[k] && !cand_fields[k].awake && cand_fields[k].divert_limit == 2 * queue_of(
                cand_status[k], adapt_second_cfg
            ) + int'(adapt_second_cfg.divert_threshold))
          asleep_refused_count++;
      end
    end

    restore_expect = rule.restore;
    if (rule.restore) begin
      restore_count++;
      if (offered[0] || offered[1]) offered_restore_count++;
    end
    if (rule.divert) begin
      divert_count++;
      if (rule.pick) pick_count++;
      if (!rule.over) hold_divert_count++;
    end
    if (!adapt_min_bad) begin
      if (rule.divert) adapt_hold[min_idx] = 1'b1;
      else if (rule.release_hold) begin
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

  // One route result with the expected outcome written out by hand, made
  // once the status words and ADAPT set before it have reached the
  // broadcast. An ordered packet is never eligible. A restore request, when
  // one is expected, is seen in the cycle after.
  task automatic adapt_case(string label, int min_idx, bit ordered, bit bad, bit valid0, bit valid1,
                            bit expect_divert, bit expect_pick, int expect_restore = -1,
                            bit eligible = 1'b1);
    repeat (2) @(negedge clk);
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
    repeat (2) @(negedge clk);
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

  // Broadcast fields of one port, written out by hand
  task automatic expect_fields(string label, int port, int cost, int divert_limit, int hold_limit,
                               bit hold_clear, bit restore, bit awake);
    fields_t expected;
    expected.cost         = cost;
    expected.divert_limit = divert_limit;
    expected.hold_limit   = hold_limit;
    expected.hold_clear   = hold_clear;
    expected.restore      = restore;
    expected.awake        = awake;
    if (int'(adapt_cost[port].cost) != cost || int'(adapt_cost[port].divert_limit) != divert_limit ||
        int'(adapt_cost[port].hold_limit) != hold_limit || adapt_cost[port].hold_clear != hold_clear
        || adapt_cost[port].restore != restore || adapt_cost[port].awake != awake) begin
      $display("case %s", label);
    end
    check_fields("adapt status unit", port, adapt_cost[port], expected);
  endtask

  // The rows of the compare table that pick a candidate: one offered, ties
  // and the first rule against the hold rule. Reset settings: a candidate
  // with queue term q has divert_limit 2q + 1 awake and 2q + 7 otherwise,
  // and hold_limit q + 1 awake.
  task automatic test_adapt_table();
    adapt_cfg = AdaptCfgReset;

    // Cheaper candidate under the first rule, m 10
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[3] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("candidate 2 alone, dearer than the unoffered 1", 3, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1,
               1'b1);
    adapt_status[1] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[4] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("candidate 1 alone, dearer than the unoffered 2", 4, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1,
               1'b0);
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[5] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("divert limits tie at 7", 5, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[2] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[6] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("divert limit 5 of candidate 2 below 7", 6, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_status[1] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(0, 0, SleepWaking, 1'b0);
    adapt_status[7] = make_status(10, 0, SleepAwake, 1'b0);
    adapt_case("divert limit 7 of candidate 2 above 5", 7, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[8] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("m 5 at the divert limit 5", 8, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // Hold rule on port 9, m 6, whose first divert sets its bit
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[9] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 9", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[9] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_case("held, only candidate 2 qualifies", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_status[1] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_case("held, hold limits tie at 5", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_case("held, hold limit 4 of candidate 2 below 5", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_status[2] = make_status(0, 0, SleepAwake, 1'b1);
    adapt_case("held, candidate 1 offered alone", 9, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_case("held, candidate 2 offered alone", 9, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1);
    adapt_status[2] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("held, m 6 at the hold limit 6", 9, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);

    // The first rule takes its own candidate when both rules hold: m 8 is
    // above 7 of the sleeping candidate 1, and the hold rule would pick 2.
    adapt_status[1] = make_status(0, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[9] = make_status(8, 0, SleepAwake, 1'b0);
    adapt_case("first rule before the hold rule", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);

    // hold_clear of the minimal port
    adapt_status[9] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("port 9 below the return threshold", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
    adapt_status[9] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("port 9 released", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0);
  endtask

  // A wake cost of 0 (ADAPT 0x00020102): a port that is not awake pays no
  // wake term but must never be held onto, and a held minimal port that is
  // not awake clears its bit.
  task automatic test_adapt_wake_zero();
    adapt_cfg = '{
        hint_weight: 4'd2,
        divert_threshold: 8'd1,
        return_threshold: 8'd2,
        wake_cost: 8'd0
    };
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[3] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 3", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);

    // m 6 against a sleeping candidate of queue 3 and an awake one of 4
    adapt_status[1] = make_status(3, 0, SleepAsleep, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[3] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("sleeping candidate 1 not held onto", 3, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1);
    adapt_case("sleeping candidate 1 alone", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_status[1] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepEntering, 1'b0);
    adapt_case("entering candidate 2 not held onto", 3, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b1);
    adapt_case("shed candidate 2 alone", 3, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    adapt_status[1] = make_status(3, 0, SleepWaking, 1'b0);
    adapt_case("waking candidate 1 alone", 3, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);

    // The held minimal port itself stops being awake
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[3] = make_status(6, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping port 3 not held", 3, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    adapt_status[3] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("hold bit of port 3 cleared", 3, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[4] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 4", 4, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[4] = make_status(6, 0, SleepAwake, 1'b1);
    adapt_case("shed port 4 not held", 4, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);
    adapt_status[4] = make_status(6, 0, SleepAwake, 1'b0);
    adapt_case("hold bit of port 4 cleared", 4, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0);

    // The first rule still diverts onto a sleeping port: 6 > 2 x 2 + 0 + 1
    adapt_status[1] = make_status(2, 0, SleepAsleep, 1'b0);
    adapt_case("first rule onto a sleeping candidate", 4, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
  endtask

  // Every field at its largest value, and choices that a field one bit too
  // narrow would reverse
  task automatic test_adapt_fields_max();
    adapt_cfg = '{
        hint_weight: 4'd15,
        divert_threshold: 8'd255,
        return_threshold: 8'd255,
        wake_cost: 8'd255
    };
    adapt_status[1] = make_status(15, 7, SleepAwake, 1'b0);
    adapt_status[2] = make_status(15, 7, SleepAsleep, 1'b0);
    adapt_status[3] = make_status(15, 7, SleepAwake, 1'b1);
    adapt_status[4] = make_status(15, 7, SleepWaking, 1'b0);
    adapt_status[5] = make_status(0, 0, SleepAwake, 1'b0);
    repeat (2) @(negedge clk);
    expect_fields("awake, q 120", 1, 120, 495, 375, 1'b1, 1'b0, 1'b1);
    expect_fields("asleep, q 120", 2, 375, 750, 1023, 1'b1, 1'b0, 1'b0);
    expect_fields("shed, q 120", 3, 375, 750, 1023, 1'b1, 1'b0, 1'b0);
    expect_fields("waking, q 120", 4, 375, 750, 1023, 1'b1, 1'b0, 1'b0);
    expect_fields("idle", 5, 0, 255, 255, 1'b1, 1'b0, 1'b1);

    adapt_cfg.divert_threshold = 8'd0;
    repeat (2) @(negedge clk);
    expect_fields("awake, threshold 0", 1, 120, 240, 120, 1'b1, 1'b0, 1'b1);
    expect_fields("asleep, threshold 0", 2, 375, 495, 1023, 1'b1, 1'b1, 1'b0);

    adapt_cfg.divert_threshold = 8'd255;
    adapt_cfg.return_threshold = 8'd0;
    adapt_cfg.wake_cost = 8'd0;
    repeat (2) @(negedge clk);
    expect_fields("awake, wake cost 0", 1, 120, 495, 375, 1'b0, 1'b0, 1'b1);
    expect_fields("asleep, wake cost 0", 2, 120, 495, 1023, 1'b1, 1'b0, 1'b0);

    // m 375 above a divert limit of 255, and below one of 750
    adapt_cfg = '{
        hint_weight: 4'd15,
        divert_threshold: 8'd255,
        return_threshold: 8'd255,
        wake_cost: 8'd255
    };
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[6] = make_status(15, 7, SleepAsleep, 1'b0);
    adapt_case("m 375 against 255", 6, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[2] = make_status(15, 7, SleepAsleep, 1'b0);
    adapt_status[7] = make_status(15, 7, SleepAsleep, 1'b0);
    adapt_case("m 375 against 750", 7, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);

    // Restore bound: 375 is below 510, above 255
    adapt_case("m 375 below the restore bound 510", 7, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);
    adapt_cfg.divert_threshold = 8'd0;
    adapt_case("m 375 above the restore bound 255", 7, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1);
  endtask

  // Choices in every cycle from two cycles before a change to three after
  // it, on candidate 1 (port 1) alone. The change is made in cycle s and is
  // first seen by the choice in cycle s + lag.
  task automatic timing_case(string label, int min_idx, int lag, bit old_divert, bit new_divert,
                             status_t min_new, status_t cand_new, adapt_cfg_t cfg_new);
    repeat (3) @(negedge clk);
    adapt_valid    = 1'b1;
    adapt_ordered  = 1'b0;
    adapt_eligible = 1'b1;
    adapt_min_bad  = 1'b0;
    adapt_min_port = PortWidth'(min_idx);
    adapt_cand[0]  = make_cand(1'b1, 1);
    adapt_cand[1]  = make_cand(1'b0, 2);
    for (int n = -2; n <= 3; n++) begin
      bit expected;
      if (n == 0) begin
        adapt_status[min_idx] = min_new;
        adapt_status[1]       = cand_new;
        adapt_cfg             = cfg_new;
      end
      #1;
      expected = n >= lag ? new_divert : old_divert;
      if (adapt_divert !== expected) begin
        fail($sformatf(
             "case %s: divert %b in cycle s %s %0d, expected %b",
             label,
             adapt_divert,
             n < 0 ? "-" : "+",
             n < 0 ? -n : n,
             expected
             ));
      end
      @(negedge clk);
    end
    adapt_valid    = 1'b0;
    adapt_eligible = 1'b0;
  endtask

  // Status word and ADAPT latency to the choice. A status word loaded in
  // cycle s holds a pin change of cycle s - 1.
  task automatic test_adapt_timing();
    adapt_cfg_t slow;
    status_t    idle;
    status_t    busy;
    status_t    target;
    slow = '{
        hint_weight: 4'd2,
        divert_threshold: 8'd3,
        return_threshold: 8'd8,
        wake_cost: 8'd6
    };
    idle = make_status(0, 0, SleepAwake, 1'b0);
    busy = make_status(5, 0, SleepAwake, 1'b0);
    adapt_cfg = AdaptCfgReset;
    adapt_status[1] = idle;

    // Minimal port changes, m 0 against divert limit 1
    target = make_status(0, 7, SleepAwake, 1'b0);
    timing_case("hint of the minimal port", 3, 2, 1'b0, 1'b1, target, idle, AdaptCfgReset);
    target = make_status(0, 0, SleepEntering, 1'b0);
    timing_case("sleep of the minimal port", 4, 2, 1'b0, 1'b1, target, idle, AdaptCfgReset);
    target = make_status(0, 0, SleepAwake, 1'b1);
    timing_case("shed of the minimal port", 5, 2, 1'b0, 1'b1, target, idle, AdaptCfgReset);

    // Candidate changes under m 5, which the hold rule cannot keep
    adapt_status[6] = busy;
    target = make_status(0, 0, SleepAsleep, 1'b0);
    timing_case("sleep of the candidate", 6, 2, 1'b1, 1'b0, busy, target, AdaptCfgReset);
    adapt_status[1] = idle;
    adapt_status[7] = busy;
    target = make_status(0, 2, SleepAwake, 1'b0);
    timing_case("hint of the candidate", 7, 2, 1'b1, 1'b0, busy, target, AdaptCfgReset);

    // ADAPT: m 5 against 2 x 1 + 1, then 2 x 1 + 3 with return threshold 8
    target = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[1] = target;
    adapt_status[8] = busy;
    timing_case("ADAPT write", 8, 1, 1'b1, 1'b0, busy, target, slow);
    adapt_status[10] = busy;
    timing_case("ADAPT write back", 10, 1, 1'b0, 1'b1, busy, target, AdaptCfgReset);

    // Hold bits are kept across a write and then obey the new thresholds.
    // Port 11 is held at m 5 against h 2: 5 > 2 + 1 but not 2 x 2 + 1.
    adapt_status[1]  = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[11] = make_status(12, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 11", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_status[11] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("port 11 held", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_cfg.divert_threshold = 8'd2;
    adapt_case("port 11 held across a write, 5 > 2 + 2", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0);
    adapt_cfg.return_threshold = 8'd15;
    adapt_case("port 11 released by return threshold 15", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
    adapt_cfg = AdaptCfgReset;
    adapt_case("port 11 stays released", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0);
  endtask

  // ADAPT alternates between two values, then changes at random, with a
  // choice in every cycle. Value A (hint weight 0, threshold 5) diverts
  // m 10 against 9, value B (hint weight 3, threshold 7) keeps m 16 against
  // 17. A choice that took m from one value and the limit from the other
  // would get the opposite outcome.
  task automatic test_adapt_mixing();
    adapt_cfg_t values   [2];
    int         previous;
    int         current;
    values[0] = '{
        hint_weight: 4'd0,
        divert_threshold: 8'd5,
        return_threshold: 8'd255,
        wake_cost: 8'd6
    };
    values[1] = '{
        hint_weight: 4'd3,
        divert_threshold: 8'd7,
        return_threshold: 8'd255,
        wake_cost: 8'd6
    };
    adapt_status[1] = make_status(2, 1, SleepAwake, 1'b0);
    adapt_status[3] = make_status(10, 2, SleepAwake, 1'b0);
    adapt_cfg = values[0];
    previous = 0;
    repeat (3) @(negedge clk);
    adapt_valid    = 1'b1;
    adapt_eligible = 1'b1;
    adapt_min_port = PortWidth'(3);
    adapt_cand[0]  = make_cand(1'b1, 1);
    adapt_cand[1]  = make_cand(1'b0, 2);
    for (int n = 0; n < 400; n++) begin
      current   = n < 16 ? n % 2 : rand_below(2);
      adapt_cfg = values[current];
      #1;
      if (adapt_divert !== (previous == 0)) begin
        fail($sformatf(
             "cycle %0d: divert %b with value %s written the cycle before",
             n,
             adapt_divert,
             previous == 0 ? "A" : "B"
             ));
      end
      previous = current;
      @(negedge clk);
    end
    adapt_valid    = 1'b0;
    adapt_eligible = 1'b0;
  endtask

  function automatic adapt_cfg_t random_adapt_cfg();
    adapt_cfg_t cfg;
    cfg.hint_weight = 4'(rand_below(4));
    cfg.divert_threshold = 8'(rand_below(6));
    cfg.return_threshold = 8'(rand_below(5));
    cfg.wake_cost =
        8'(rand_below(3) == 0 ? (chance(30) ? 0 : rand_below(10)) : 10 + rand_below(40));
    if (chance(5)) cfg = '{4'hF, 8'hFF, 8'hFF, 8'hFF};
    if (chance(5)) cfg = '{4'h0, 8'h00, 8'h00, 8'h00};
    return cfg;
  endfunction

  function automatic status_t random_status();
    sleep_e sleep = chance(85) ? SleepAwake : sleep_e'(rand_below(4));
    return make_status(rand_below(16), chance(60) ? 0 : rand_below(8), sleep, chance(5));
  endfunction

  // Minimal ports come from a few ports so that hold bits get reused.
  // The last 200 cycles of every 1,000 write ADAPT in about every other
  // cycle, and single status words change in any cycle, so that choices
  // meet every age of a change.
  task automatic test_adapt_random(int cycles, bit with_reset);
    bit after_reset = 1'b0;
    for (int n = 0; n < cycles; n++) begin
      if (n % 1000 == 0 || (n % 1000 >= 800 && chance(50))) adapt_cfg = random_adapt_cfg();
      if (n % 4 == 0) for (int p = 0; p < P; p++) adapt_status[p] = random_status();
      else if (chance(30)) adapt_status[rand_below(P)] = random_status();
      adapt_valid = chance(70) && !after_reset;
      after_reset = 1'b0;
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
        reset_stages();
        reset_counts();
        after_reset = 1'b1;
      end
      @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Committed counts and the limit rule
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Count stimulus
  // --------------------------------------------------------------------------
  // Drawn at the falling edge from the model of the running cycle. A port's
  // owed count, count plus stage, is what count_o reaches once every event
  // driven so far has landed. A grant takes a flit already in count_o, and a
  // release a flit committed in an earlier cycle, as at the input ports.
  function automatic void count_idle();
    for (int i = 0; i < P; i++) begin
      adapt_commit[i]  = '0;
      adapt_release[i] = '0;
    end
    adapt_granted = '0;
    adapt_read    = '0;
  endfunction

  function automatic int owed_of(int port);
    return count_model[port] + count_stage[port];
  endfunction

  function automatic int grantable_of(int port);
    return count_model[port] + (count_stage[port] < 0 ? count_stage[port] : 0);
  endfunction

  function automatic sel_t make_sel(int port);
    sel_t value;
    value.valid = 1'b1;
    value.port  = PortWidth'(port);
    return value;
  endfunction

  // One cycle of random events. Commits go to the ports of hot_mask with the
  // given chance per input, grants and releases take from any port.
  function automatic void random_count_cycle(int commit_pct, int grant_pct, int release_pct,
                                             int read_pct, logic [P-1:0] hot_mask);
    int room[P];
    int hot [$];
    for (int p = 0; p < P; p++) if (hot_mask[p]) hot.push_back(p);
    count_idle();
    for (int p = 0; p < P; p++) begin
      room[p] = owed_of(p);
      if (grantable_of(p) > 0 && chance(grant_pct)) begin
        adapt_granted[p] = 1'b1;
        room[p]--;
      end
      adapt_read[p] = chance(read_pct);
    end
    for (int i = 0; i < P; i++) begin
      int port;
      if (chance(release_pct)) begin
        port = rand_below(P);
        if (room[port] > 0) begin
          adapt_release[i] = make_sel(port);
          room[port]--;
        end
      end
      if (hot.size() > 0 && chance(commit_pct)) begin
        port = chance(90) ? hot[rand_below(hot.size())] : rand_below(P);
        if (room[port] < CountMax) begin
          adapt_commit[i] = make_sel(port);
          room[port]++;
        end
      end
    end
  endfunction

  // Drives commits, releases and grants until every owed count equals its
  // target, then waits until the counts and the full bits show them.
  task automatic set_counts(int target[P]);
    bit done;
    forever begin
      int inputs_free;
      int releases_free;
      @(negedge clk);
      count_idle();
      done          = 1'b1;
      inputs_free   = P;
      releases_free = P;
      for (int p = 0; p < P; p++) begin
        int delta;
        delta = target[p] - owed_of(p);
        if (delta != 0) done = 1'b0;
        if (delta < 0 && grantable_of(p) > 0) begin
          adapt_granted[p] = 1'b1;
          delta++;
        end
        while (delta > 0 && inputs_free > 0) begin
          adapt_commit[P-inputs_free] = make_sel(p);
          inputs_free--;
          delta--;
        end
        while (delta < 0 && releases_free > 0) begin
          adapt_release[P-releases_free] = make_sel(p);
          releases_free--;
          delta++;
        end
      end
      if (done) break;
    end
    repeat (3) @(negedge clk);
  endtask

  // Hand-written values of one port in the running cycle
  function automatic void expect_count(string label, int port, int count, int peak, int full);
    if (int'(adapt_count[port]) != count || int'(adapt_peak[port]) != peak ||
        (full >= 0 && adapt_cost[port].full !== 1'(full))) begin
      fail($sformatf(
           "case %s: port %0d count %0d peak %0d full %b, expected %0d %0d %0d",
           label,
           port,
           adapt_count[port],
           adapt_peak[port],
           adapt_cost[port].full,
           count,
           peak,
           full
           ));
    end
    checks++;
  endfunction

  // --------------------------------------------------------------------------
  // Count tests
  // --------------------------------------------------------------------------
  // Timing, many inputs in one cycle, grants beside commits, the peak and
  // its restart, and the queue_flits limit of 255
  task automatic test_count_directed();
    int target[P];
    for (int p = 0; p < P; p++) target[p] = 0;
    adapt_limit = 16'(P);

    // Every input commits to port 5 in one cycle c
    @(negedge clk);
    for (int i = 0; i < P; i++) adapt_commit[i] = make_sel(5);
    expect_count("all inputs, cycle c", 5, 0, 0, 0);
    @(negedge clk);
    count_idle();
    expect_count("all inputs, c + 1", 5, 0, 0, 0);
    @(negedge clk);
    expect_count("all inputs, c + 2", 5, P, P, 0);
    @(negedge clk);
    expect_count("all inputs, c + 3", 5, P, P, 1);

    // A grant in cycle g counts from g + 1 and clears the full bit in g + 2
    adapt_granted[5] = 1'b1;
    expect_count("grant, cycle g", 5, P, P, 1);
    @(negedge clk);
    count_idle();
    expect_count("grant, g + 1", 5, P - 1, P, 1);
    @(negedge clk);
    expect_count("grant, g + 2", 5, P - 1, P, 0);

    // A commit and a grant of the same port in one cycle
    adapt_commit[3]  = make_sel(5);
    adapt_granted[5] = 1'b1;
    @(negedge clk);
    count_idle();
    expect_count("commit and grant, c + 1", 5, P - 2, P, 0);
    @(negedge clk);
    expect_count("commit and grant, c + 2", 5, P - 1, P, 0);

    // A commit and a release from one input, and releases of two inputs
    adapt_commit[7]  = make_sel(5);
    adapt_release[7] = make_sel(5);
    adapt_release[8] = make_sel(5);
    adapt_release[9] = make_sel(5);
    adapt_commit[9]  = make_sel(6);
    @(negedge clk);
    count_idle();
    expect_count("commit beside releases, c + 1", 5, P - 1, P, 0);
    expect_count("commit to port 6, c + 1", 6, 0, 0, 0);
    @(negedge clk);
    expect_count("commit beside releases, c + 2", 5, P - 3, P, 0);
    expect_count("commit to port 6, c + 2", 6, 1, 1, 0);

    // A read in cycle r returns the peak of r, and the peak of r + 1 starts
    // from the count of r
    adapt_read[5] = 1'b1;
    expect_count("read, cycle r", 5, P - 3, P, 0);
    @(negedge clk);
    count_idle();
    expect_count("read, r + 1", 5, P - 3, P - 3, 0);

    // A read beside a grant keeps the count of its own cycle in the peak
    adapt_granted[5] = 1'b1;
    adapt_read[5]    = 1'b1;
    @(negedge clk);
    count_idle();
    expect_count("read beside a grant, r + 2", 5, P - 4, P - 3, 0);
    adapt_read[5] = 1'b1;
    @(negedge clk);
    count_idle();
    expect_count("read at the lower count, r + 3", 5, P - 4, P - 4, 0);

    // Two commits and a grant raise a new peak after the read
    adapt_commit[0] = make_sel(5);
    adapt_commit[1] = make_sel(5);
    @(negedge clk);
    count_idle();
    adapt_granted[5] = 1'b1;
    expect_count("before the commits land", 5, P - 4, P - 4, 0);
    @(negedge clk);
    count_idle();
    expect_count("new peak after a read", 5, P - 3, P - 3, 0);
    @(negedge clk);
    expect_count("new peak, one cycle on", 5, P - 3, P - 3, 0);
    adapt_read[6] = 1'b1;
    @(negedge clk);
    count_idle();
    expect_count("read of port 6 leaves port 5", 5, P - 3, P - 3, 0);
    expect_count("read of port 6", 6, 1, 1, 0);

    // queue_flits_o stops at 255
    foreach (target[p]) target[p] = 0;
    target[5] = 300;
    target[6] = 255;
    target[7] = 254;
    set_counts(target);
    if (adapt_queue_flits[5] !== 8'd255 || adapt_queue_flits[6] !== 8'd255 ||
        adapt_queue_flits[7] !== 8'd254) begin
      fail($sformatf(
           "queue_flits_o %0d %0d %0d for counts 300, 255 and 254",
           adapt_queue_flits[5],
           adapt_queue_flits[6],
           adapt_queue_flits[7]
           ));
    end
    foreach (target[p]) target[p] = 0;
    set_counts(target);
    for (int p = 0; p < P; p++) begin
      if (adapt_count[p] !== '0 || adapt_queue_flits[p] !== '0)
        fail($sformatf("port %0d did not drain to 0", p));
    end
  endtask

  // Random events on all inputs, with reads of the peak and limit writes.
  // The phases alternate between build-up and drain. With with_reset set, a
  // core reset falls in every phase, with the counts away from 0.
  task automatic test_count_random(int cycles, bit with_reset);
    logic [P-1:0] hot;
    int           commit_pct;
    int           grant_pct;
    int           resets = 0;
    int           high = 0;
    for (int n = 0; n < cycles; n++) begin
      if (n % 400 == 0) begin
        hot = '0;
        for (int k = 0; k < 1 + rand_below(4); k++) hot[rand_below(P)] = 1'b1;
        commit_pct = (n / 400) % 2 == 0 ? 5 + rand_below(30) : rand_below(4);
        grant_pct  = (n / 400) % 2 == 0 ? rand_below(60) : 50 + rand_below(51);
      end
      @(negedge clk);
      if (with_reset && n % 400 == 250 + (n / 400) % 7) begin
        rst_n = 1'b0;
        #1;
        rst_n = 1'b1;
        reset_counts();
        reset_stages();
        for (int p = 0; p < P; p++) adapt_hold[p] = 1'b0;
        restore_expect = 1'b0;
        resets++;
      end
      if (chance(2)) adapt_limit = 16'(chance(10) ? 0 : chance(10) ? CountMax : rand_below(300));
      random_count_cycle(commit_pct, grant_pct, 3, 2, hot);
      for (int p = 0; p < P; p++) if (count_model[p] > high) high = count_model[p];
    end
    @(negedge clk);
    count_idle();
    $display(
        "count_random: highest count %0d, %0d reads, %0d peak restarts, %0d full port-cycles, %0d resets",
        high, reads_seen, peak_restarts, full_seen, resets);
    if (high < 256 || reads_seen == 0 || peak_restarts == 0 || full_seen == 0)
      fail("count traffic not exercised");
    if (with_reset && resets == 0) fail("no reset fell in the traffic");
  endtask

  // A core reset with counts, peaks and full bits set: everything reads 0
  // in the first cycle after it, and the counts start again from 0
  task automatic test_count_reset();
    int target[P];
    for (int p = 0; p < P; p++) target[p] = 3 * p + 1;
    adapt_limit = 16'd10;
    set_counts(target);
    adapt_read[3] = 1'b1;
    @(negedge clk);
    count_idle();
    target[3] = 0;
    set_counts(target);

    // The reset falls while commits and releases sit in the added stage
    @(negedge clk);
    for (int i = 0; i < P; i++) adapt_commit[i] = make_sel(i % 3);
    adapt_release[0] = make_sel(P - 1);
    adapt_granted = '1;
    adapt_granted[3] = 1'b0;
    @(negedge clk);
    count_idle();
    if (count_model[P-1] == 0 || peak_model[3] == 0 || !full_model[P-1])
      fail("testbench: nothing to clear at the reset");
    rst_n = 1'b0;
    #1;
    rst_n = 1'b1;
    reset_counts();
    reset_stages();
    for (int p = 0; p < P; p++) adapt_hold[p] = 1'b0;
    restore_expect = 1'b0;
    count_idle();
    for (int p = 0; p < P; p++) expect_count("first cycle after the reset", p, 0, 0, 0);

    // A commit in the first cycle after the reset counts as usual
    adapt_commit[2] = make_sel(4);
    @(negedge clk);
    count_idle();
    expect_count("commit after the reset, c + 1", 4, 0, 0, 0);
    @(negedge clk);
    expect_count("commit after the reset, c + 2", 4, 1, 1, 0);
    for (int p = 0; p < P; p++) if (p != 4) expect_count("other ports after the reset", p, 0, 0, 0);
    for (int p = 0; p < P; p++) target[p] = 0;
    set_counts(target);
    test_count_random(12000, 1'b1);
  endtask

  // The largest count: ADAPT_LIMIT 65535 sets the full bit at 65535 only
  task automatic test_count_max();
    int target[P];
    for (int p = 0; p < P; p++) target[p] = 0;
    adapt_cfg   = AdaptCfgReset;
    adapt_limit = 16'hFFFF;
    target[0]   = CountMax - 1;
    set_counts(target);
    expect_count("one below 65535", 0, CountMax - 1, CountMax - 1, 0);
    adapt_case("minimal port at 65534, limit 65535", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    target[0] = CountMax;
    set_counts(target);
    expect_count("at 65535", 0, CountMax, CountMax, 1);
    if (adapt_queue_flits[0] !== 8'd255) fail("queue_flits_o below 255 at count 65535");
    adapt_case("minimal port at 65535, limit 65535", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    target[0] = 1000;
    set_counts(target);
    expect_count("after the drain", 0, 1000, CountMax, 0);
    adapt_read[0] = 1'b1;
    @(negedge clk);
    count_idle();
    expect_count("peak after a read", 0, 1000, 1000, 0);
    target[0] = 0;
    set_counts(target);
  endtask

  // --------------------------------------------------------------------------
  // Limit rule
  // --------------------------------------------------------------------------
  // Port 0 or another minimal port against candidates on ports 1 and 2,
  // with the reset ADAPT value and a limit of 20. A port at 20 flits or more
  // is full.
  task automatic test_limit_directed();
    int target[P];
    for (int p = 0; p < P; p++) target[p] = 0;
    adapt_cfg   = AdaptCfgReset;
    adapt_limit = 16'd20;

    // The minimal port at the limit - 1, the limit and the limit + 1
    target[0]   = 19;
    set_counts(target);
    adapt_case("minimal port at 19", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    target[0] = 20;
    set_counts(target);
    adapt_case("minimal port at 20, candidates tie", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    target[0] = 21;
    set_counts(target);
    adapt_case("minimal port at 21", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);

    // Candidates at their own limits
    target[1] = 20;
    target[2] = 25;
    set_counts(target);
    adapt_case("both candidates full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    target[2] = 19;
    set_counts(target);
    adapt_case("candidate 1 full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 0);
    adapt_case("candidate 1 full and offered alone", 0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 0);
    adapt_case("candidate 2 below and offered alone", 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 0);
    target[1] = 0;
    target[2] = 20;
    set_counts(target);
    adapt_case("candidate 2 full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_case("candidate 2 full and offered alone", 0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 0);

    // Both below: the cheaper by c, candidate 1 on a tie
    target[2] = 0;
    set_counts(target);
    adapt_status[1] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("candidate 2 cheaper", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 0);
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_case("candidates tie at 3", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_status[2] = make_status(0, 1, SleepAwake, 1'b0);
    adapt_case("candidate 1 cheaper than a hinted 2", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);

    // Whatever it costs: a sleeping or shed candidate below its limit
    adapt_status[1] = make_status(9, 7, SleepAsleep, 1'b0);
    target[2] = 30;
    set_counts(target);
    adapt_case("sleeping candidate 1, 2 full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b1);
    adapt_case("shed candidate 1, 2 full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    target[2] = 0;
    set_counts(target);

    // Packets that never divert
    adapt_case("ordered", 0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    adapt_case("route miss", 0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    adapt_case("ineligible, no candidate", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0, 1'b0);
    adapt_case("eligible, no candidate offered", 0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 0);

    // The first rule takes its own candidate: m 12 against candidate 1 at
    // divert limit 1, full, and candidate 2 at 7, below its limit
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[3] = make_status(12, 0, SleepAwake, 1'b0);
    target[1] = 20;
    target[3] = 20;
    set_counts(target);
    adapt_case("first rule before the limit rule", 3, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);

    // The hold rule takes its own candidate: port 4 held at m 4, candidate
    // 1 qualifies with h 2, and the limit rule would take candidate 2
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[4] = make_status(15, 0, SleepAwake, 1'b0);
    target[1] = 0;
    set_counts(target);
    adapt_case("hold set on port 4", 4, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[1] = make_status(2, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[4] = make_status(4, 0, SleepAwake, 1'b0);
    target[1] = 20;
    target[4] = 20;
    set_counts(target);
    adapt_case("hold rule before the limit rule", 4, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_status[6] = make_status(4, 0, SleepAwake, 1'b0);
    target[6] = 20;
    set_counts(target);
    adapt_case("same costs, port 6 not held", 6, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 0);

    // A divert under the limit rule alone raises the restore request as a
    // packet that stays minimal: m 8 against candidates at divert limit 11
    adapt_status[1] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_status[7] = make_status(8, 0, SleepAwake, 1'b0);
    target[1] = 0;
    target[7] = 19;
    set_counts(target);
    adapt_case("m 8 below the limit requests a restore", 7, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1);
    target[7] = 20;
    set_counts(target);
    adapt_case("m 8 at the limit diverts and requests a restore", 7, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1,
               1'b0, 1);
    adapt_case("m 8 at the limit, ordered, requests nothing", 7, 1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0,
               0);
    adapt_status[1] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_case("m 8 under the first rule requests nothing", 7, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0,
               0);
    adapt_status[1] = make_status(5, 0, SleepAwake, 1'b0);
    adapt_case("m 8 held at the limit requests nothing", 7, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);

    // A minimal port that is not awake at its limit: the limit rule applies
    // and the hold rule does not. Port 10 waking costs 6 against divert
    // limit 7 of candidate 1, and port 11 sleeps with its hold bit set.
    adapt_status[1] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[10] = make_status(0, 0, SleepWaking, 1'b0);
    target[10] = 20;
    set_counts(target);
    adapt_case("waking minimal port at the limit", 10, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_status[1]  = make_status(0, 0, SleepAwake, 1'b0);
    adapt_status[11] = make_status(15, 0, SleepAwake, 1'b0);
    adapt_case("hold set on port 11", 11, 1'b0, 1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 0);
    adapt_status[1]  = make_status(4, 0, SleepAwake, 1'b0);
    adapt_status[11] = make_status(2, 0, SleepAsleep, 1'b0);
    adapt_case("sleeping port 11 below the limit, not held", 11, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0,
               1);
    adapt_case("sleeping port 11 again", 11, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 1);
    target[11] = 20;
    target[1]  = 20;
    set_counts(target);
    adapt_case("sleeping port 11 at the limit", 11, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1);
    target[1] = 0;
    set_counts(target);

    // A divert under the limit rule sets the hold bit of its minimal port:
    // port 8 at m 3 against candidates of h 1
    adapt_status[1] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[2] = make_status(1, 0, SleepAwake, 1'b0);
    adapt_status[8] = make_status(3, 0, SleepAwake, 1'b0);
    adapt_status[9] = make_status(3, 0, SleepAwake, 1'b0);
    target[8] = 20;
    set_counts(target);
    adapt_case("port 8 at the limit", 8, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    target[8] = 0;
    set_counts(target);
    adapt_case("port 8 below the limit, held", 8, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    adapt_case("port 9 never full, not held", 9, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);

    // Limit 0: every port is full, so no candidate is below its limit
    for (int p = 0; p < P; p++) target[p] = 0;
    set_counts(target);
    for (int p = 0; p < P; p++) adapt_status[p] = make_status(0, 0, SleepAwake, 1'b0);
    adapt_limit = 16'd0;
    adapt_case("limit 0, every port full", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
    for (int p = 0; p < P; p++) begin
      if (adapt_cost[p].full !== 1'b1) fail($sformatf("port %0d not full under limit 0", p));
    end
    adapt_limit = 16'd1;
    target[0]   = 1;
    set_counts(target);
    adapt_case("limit 1, count 1", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0, 0);
    target[0] = 0;
    set_counts(target);
    adapt_case("limit 1, count 0", 0, 1'b0, 1'b0, 1'b1, 1'b1, 1'b0, 1'b0, 0);
  endtask

  // Choices in every cycle around a limit write, a commit and a grant. A
  // change in cycle s is first seen by the choice in cycle s + lag.
  task automatic limit_timing_case(string label, int lag, bit old_divert, bit new_divert, int kind,
                                   int limit_new);
    repeat (3) @(negedge clk);
    adapt_valid    = 1'b1;
    adapt_ordered  = 1'b0;
    adapt_eligible = 1'b1;
    adapt_min_bad  = 1'b0;
    adapt_min_port = '0;
    adapt_cand[0]  = make_cand(1'b1, 1);
    adapt_cand[1]  = make_cand(1'b0, 2);
    for (int n = -2; n <= 5; n++) begin
      bit expected;
      count_idle();
      if (n == 0) begin
        case (kind)
          0:       adapt_limit = 16'(limit_new);
          1:       adapt_commit[P-1] = make_sel(0);
          default: adapt_granted[0] = 1'b1;
        endcase
      end
      #1;
      expected = n >= lag ? new_divert : old_divert;
      if (adapt_divert !== expected) begin
        fail($sformatf(
             "case %s: divert %b in cycle s %s %0d, expected %b",
             label,
             adapt_divert,
             n < 0 ? "-" : "+",
             n < 0 ? -n : n,
             expected
             ));
      end
      @(negedge clk);
    end
    count_idle();
    adapt_valid    = 1'b0;
    adapt_eligible = 1'b0;
  endtask

  task automatic test_limit_timing();
    int target[P];
    for (int p = 0; p < P; p++) target[p] = 0;
    adapt_cfg   = AdaptCfgReset;
    adapt_limit = 16'd40;
    target[0]   = 30;
    set_counts(target);
    limit_timing_case("limit written to 30", 1, 1'b0, 1'b1, 0, 30);
    limit_timing_case("limit written to 31", 1, 1'b1, 1'b0, 0, 31);
    limit_timing_case("commit to the limit", 3, 1'b0, 1'b1, 1, 0);
    limit_timing_case("grant below the limit", 2, 1'b1, 1'b0, 2, 0);

    // The limit changes in every cycle, the count stays at 30
    repeat (3) @(negedge clk);
    adapt_valid    = 1'b1;
    adapt_eligible = 1'b1;
    adapt_min_port = '0;
    adapt_cand[0]  = make_cand(1'b1, 1);
    adapt_cand[1]  = make_cand(1'b1, 2);
    for (int n = 0; n < 400; n++) begin
      int previous;
      previous    = int'(adapt_limit);
      adapt_limit = 16'(n < 16 ? (n % 2 == 0 ? 20 : 40) : 25 + rand_below(11));
      #1;
      if (adapt_divert !== (previous <= 30)) begin
        fail($sformatf(
             "cycle %0d: divert %b with limit %0d written the cycle before",
             n,
             adapt_divert,
             previous
             ));
      end
      @(negedge clk);
    end
    adapt_valid    = 1'b0;
    adapt_eligible = 1'b0;
  endtask

  // Choices on random status words, settings and limits, with counts that
  // rise and fall around the limit on the ports the choices use
  task automatic test_limit_random(int cycles);
    logic [P-1:0] hot;
    int           commit_pct;
    int           grant_pct;
    hot = P'(8'h3F);
    for (int n = 0; n < cycles; n++) begin
      if (n % 300 == 0) begin
        commit_pct  = (n / 300) % 2 == 0 ? 10 + rand_below(20) : rand_below(3);
        grant_pct   = (n / 300) % 2 == 0 ? rand_below(50) : 60 + rand_below(41);
        adapt_limit = 16'(chance(10) ? 0 : 5 + rand_below(40));
      end
      if (n % 1000 == 0 || (n % 1000 >= 800 && chance(50))) adapt_cfg = random_adapt_cfg();
      if (chance(3)) adapt_limit = 16'(rand_below(45));
      if (n % 8 == 0) for (int p = 0; p < P; p++) adapt_status[p] = random_status();
      else if (chance(20)) adapt_status[rand_below(P)] = random_status();
      random_count_cycle(commit_pct, grant_pct, 2, 1, hot);
      adapt_valid    = chance(80);
      adapt_ordered  = chance(8);
      adapt_min_bad  = chance(5);
      adapt_min_port = PortWidth'(rand_below(6));
      for (int k = 0; k < 2; k++) adapt_cand[k] = make_cand(chance(80), rand_below(6));
      adapt_eligible = !adapt_ordered && (adapt_cand[0].valid || adapt_cand[1].valid || chance(60));
      @(negedge clk);
    end
    count_idle();
    adapt_valid = 1'b0;
    $display(
        "limit_random: %0d limit diverts, %0d to candidate 2, %0d blocked, %0d beside the first rule, %0d beside the hold rule",
        limit_divert_count, limit_pick_count, limit_blocked_count, limit_first_count,
        limit_hold_count);
    if (limit_divert_count == 0 || limit_pick_count == 0 || limit_blocked_count == 0 ||
        limit_first_count == 0 || limit_hold_count == 0) begin
      fail("limit rule not exercised");
    end
  endtask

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
    bit    [P-1:0] awake_seen;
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

  // A global port that candidate 2 may offer toward dest, with the awake bit
  // of the broadcast in the lookup cycle
  function automatic bit glob_passes(int port, int dest);
    return port_role[port] == RoleGlobal && awake_of(route_second[port]) && far_group[port] < G &&
        far_group[port] != dest && class_awake[offset_class(dest, far_group[port])];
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
        if (out_role != RoleGlobal || !look.awake_seen[port]) begin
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
  function automatic void check_route();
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
        if (!second_known) fail("testbench: lookup on the broadcast right after a reset");
        for (int p = 0; p < P; p++) look.awake_seen[p] = awake_of(route_second[p]);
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
  endfunction

  // The models read the stages of the ending cycle before they advance.
  always @(posedge clk) begin
    if (rst_n) begin
      check_costs();
      check_adapt();
      check_counts();
    end
    check_route();
    advance_stages();
    advance_counts();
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
    if (role_of(shed_min) != RoleGlobal || awake_of(route_status[shed_min])) begin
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

  // The awake test of candidate 2 reads the broadcast of the lookup cycle:
  // a status word that shows port 13 awake from cycle s first lets it pass
  // for a lookup in cycle s + 2, and one that shows it asleep from s stops
  // it from the same lookup on.
  task automatic test_route_awake();
    load_table(0);
    for (int turn = 0; turn < 2; turn++) begin
      for (int lag = 0; lag < 5; lag++) begin
        bit rise;
        bit offer;
        rise = turn == 1;
        for (int p = 10; p < 15; p++) route_status[p] = make_status(0, 0, SleepAsleep, 1'b0);
        route_status[13] = make_status(0, 0, rise ? SleepAsleep : SleepAwake, 1'b0);
        repeat (4) @(negedge clk);
        clear_stats();
        route_status[13] = make_status(0, 0, rise ? SleepAwake : SleepAsleep, 1'b0);
        repeat (lag) @(negedge clk);
        send_head(1'b1, 0);
        drain();
        offer = rise ? lag >= 2 : lag < 2;
        if (eligible_count != 1 || found[1] != int'(offer)) begin
          fail($sformatf(
               "port 13 %s in cycle s, lookup in s + %0d: candidate 2 offered %0d times, expected %0d",
               rise ? "awake" : "asleep",
               lag,
               found[1],
               offer
               ));
        end
      end
    end
    default_roles();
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
    count_idle();
    reset_counts();
    adapt_limit  = 16'(LimitReset);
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

    if (PortCostReset.cost != '0 || PortCostReset.divert_limit != CostSumWidth'(1) ||
        PortCostReset.hold_limit != CostSumWidth'(1) || !PortCostReset.hold_clear ||
        PortCostReset.restore || !PortCostReset.awake || PortCostReset.full) begin
      fail("PortCostReset differs from the fields of a status word of 0");
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "adapt_directed":     test_adapt_directed();
      "adapt_cost":         test_adapt_cost();
      "adapt_hold_sleep":   test_adapt_hold_sleep();
      "adapt_request":      test_adapt_request();
      "adapt_table":        test_adapt_table();
      "adapt_wake_zero":    test_adapt_wake_zero();
      "adapt_fields_max":   test_adapt_fields_max();
      "adapt_timing":       test_adapt_timing();
      "adapt_mixing":       test_adapt_mixing();
      "adapt_random":       test_adapt_random(40000, 1'b0);
      "adapt_reset":        test_adapt_random(20000, 1'b1);
      "route_eligible":     test_route_eligible();
      "route_draw":         test_route_draw();
      "route_discard":      test_route_discard();
      "route_first_hop":    test_route_first_hop();
      "route_global":       test_route_global();
      "route_awake":        test_route_awake();
      "route_consolidated": test_route_consolidated();
      "route_swap":         test_route_swap();
      "route_busy":         test_route_busy();
      "route_levels":       test_route_levels();
      "count_directed":     test_count_directed();
      "count_random":       test_count_random(30000, 1'b0);
      "count_reset":        test_count_reset();
      "count_max":          test_count_max();
      "limit_directed":     test_limit_directed();
      "limit_timing":       test_limit_timing();
      "limit_random":       test_limit_random(40000);
      default:              fail("unknown test");
    endcase

    if (checks == 0 && busy_checks == 0) fail("nothing checked");
    if (test_name == "adapt_random" || test_name == "adapt_reset") begin
      if (divert_count == 0 || pick_count == 0 || hold_divert_count == 0 || clear_count == 0 ||
          restore_count == 0 || offered_restore_count == 0 || asleep_refused_count == 0) begin
        fail($sformatf(
             "choice not exercised: %0d diverts, %0d to candidate 2, %0d held, %0d cleared, %0d restore requests, %0d with a candidate, %0d held beside a port not awake",
             divert_count,
             pick_count,
             hold_divert_count,
             clear_count,
             restore_count,
             offered_restore_count,
             asleep_refused_count
             ));
      end
    end
    $display(
        "PASS %s (%0d checks, %0d field checks, %0d diverts, %0d held beside a port not awake, %0d candidates 1, %0d candidates 2)",
        test_name, checks, field_checks, divert_count, asleep_refused_count, found[0], found[1]);
    $finish;
  end

endmodule
