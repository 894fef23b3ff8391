// ============================================================================
// elh_tb_pkg.sv : top-level reference model and scoreboard
// ============================================================================

package elh_tb_pkg;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int P = Cfg.num_ports;
  localparam int T = Cfg.tiles_per_side;
  localparam int NumGroups = Cfg.num_groups;
  localparam int NumRouters = Cfg.routers_per_group;
  localparam int NumEndpoints = Cfg.endpoints_per_router;
  localparam int GroupEntries = NumGroups - 1;
  localparam int InDepth = in_buf_depth(Cfg.bank_depth);
  localparam int FarDepth = Cfg.far_buf_depth;
  localparam int BankDepth = Cfg.bank_depth;
  localparam int DataW = DataWidthFull;
`ifdef ELH_PRESET_FORMAL
  localparam int RowDepth = 10;
`else
  localparam int RowDepth = 16;
`endif
  localparam int WordW = DataW + 1 + secded_check_bits(DataW);

  localparam longint ClkPeriod = 3000;
  localparam longint PclkPeriod = 7300;
  localparam int LatencyLimit = 18;
  localparam int LatencyLimitNonmin = 20;
  localparam logic [31:0] IdValue = 32'h454C_4801;

  // Payload marks carried by every flit
  localparam int IdLsb = 224;
  localparam int IndexLsb = 216;
  localparam int SrcLsb = 208;

  // Congestion marks of the header, and the counter of headers marked
  localparam int EctBit = 33;
  localparam int CeBit = 34;
  localparam int MarkedCounter = 15;
  localparam int MarkSets = 3;
  localparam int MarkDrawRange = 1 << 24;

  // Route outcomes
  localparam int RouteOk = 0;
  localparam int RouteMiss = 1;
  localparam int RouteLevel = 2;

  // ECC faults placed by a test
  localparam int EccNone = 0;
  localparam int EccSingle = 1;
  localparam int EccDouble = 2;

  // Ingress drop modes per input VC
  localparam int DropNone = 0;
  localparam int DropMalformed = 1;
  localparam int DropOverlong = 2;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  typedef enum int {
    RegId,
    RegConfig,
    RegBuild,
    RegOwn,
    RegStatus,
    RegSwap,
    RegTblIndex,
    RegTblData,
    RegPortCfg,
    RegPortFar,
    RegPortStride,
    RegReservedErr,
    RegReservedCounter,
    RegAdapt,
    RegPwrIdle,
    RegPwrWindow,
    RegPwrShed,
    RegPwrAwake,
    RegPwrClock,
    RegAdaptLimit,
    RegCommit,
    RegCommitStride,
    NumRegIds
  } reg_id_e;

  typedef enum int {
    FldOwnGroup,
    FldOwnRouter,
    FldStatusSweep,
    FldStatusCopy,
    FldStatusActive,
    FldIndex,
    FldTable,
    FldReadCopy,
    FldReadPort,
    FldEntryValid,
    FldEntryPort,
    FldRole,
    FldAllowance,
    FldFarGroup,
    FldCfgPorts,
    FldCfgTiles,
    FldCfgGroups,
    FldBuildNonmin,
    FldBuildSleep,
    FldBuildCounters,
    FldHintWeight,
    FldDivert,
    FldReturn,
    FldWakeCost,
    FldIdleTime,
    FldWindow,
    FldShedBelow,
    FldRestoreAbove,
    FldAwakeMin,
    FldBankMargin,
    FldClockForce,
    FldCommitLimit,
    FldCommitCount,
    FldCommitPeak,
    NumFldIds
  } fld_id_e;

  import "DPI-C" function int elh_regs_offset(input int id);
  import "DPI-C" function int elh_regs_field(input int id);
  import "DPI-C" function int elh_regs_mask(input int id);
  import "DPI-C" function int elh_regs_id_value();
  import "DPI-C" function int elh_regs_reset(input int id);
  import "DPI-C" function int elh_regs_limit_reset(
    input int ports,
    input int row_depth
  );

  function automatic int spec_offset(reg_id_e id);
    case (id)
      RegId:              return 'h0000;
      RegConfig:          return 'h0004;
      RegBuild:           return 'h0008;
      RegOwn:             return 'h0010;
      RegStatus:          return 'h0014;
      RegSwap:            return 'h0018;
      RegTblIndex:        return 'h0020;
      RegTblData:         return 'h0024;
      RegPortCfg:         return 'h0100;
      RegPortFar:         return 'h0104;
      RegPortStride:      return 8;
      RegReservedErr:     return 'h0A00;
      RegReservedCounter: return 'h1000;
      RegAdapt:           return 'h0030;
      RegPwrIdle:         return 'h0800;
      RegPwrWindow:       return 'h0804;
      RegPwrShed:         return 'h0808;
      RegPwrAwake:        return 'h080C;
      RegPwrClock:        return 'h0810;
      RegAdaptLimit:      return 'h0034;
      RegCommit:          return 'h0300;
      RegCommitStride:    return 4;
      default:            return -1;
    endcase
  endfunction

  // Field positions are least significant bits
  function automatic int spec_field(fld_id_e id);
    case (id)
      FldOwnGroup:      return 0;
      FldOwnRouter:     return 16;
      FldStatusSweep:   return 0;
      FldStatusCopy:    return 1;
      FldStatusActive:  return 2;
      FldIndex:         return 0;
      FldTable:         return 12;
      FldReadCopy:      return 16;
      FldReadPort:      return 24;
      FldEntryValid:    return 7;
      FldEntryPort:     return 0;
      FldRole:          return 0;
      FldAllowance:     return 16;
      FldFarGroup:      return 0;
      FldCfgPorts:      return 0;
      FldCfgTiles:      return 8;
      FldCfgGroups:     return 16;
      FldBuildNonmin:   return 0;
      FldBuildSleep:    return 1;
      FldBuildCounters: return 2;
      FldHintWeight:    return 0;
      FldDivert:        return 8;
      FldReturn:        return 16;
      FldWakeCost:      return 24;
      FldIdleTime:      return 0;
      FldWindow:        return 0;
      FldShedBelow:     return 0;
      FldRestoreAbove:  return 16;
      FldAwakeMin:      return 0;
      FldBankMargin:    return 8;
      FldClockForce:    return 0;
      FldCommitLimit:   return 0;
      FldCommitCount:   return 0;
      FldCommitPeak:    return 16;
      default:          return -1;
    endcase
  endfunction

  function automatic logic [31:0] spec_mask(fld_id_e id);
    case (id)
      FldOwnGroup:      return 32'h0000_03FF;
      FldOwnRouter:     return 32'h001F_0000;
      FldStatusSweep:   return 32'h0000_0001;
      FldStatusCopy:    return 32'h0000_0002;
      FldStatusActive:  return 32'h0000_0004;
      FldIndex:         return 32'h0000_03FF;
      FldTable:         return 32'h0000_3000;
      FldReadCopy:      return 32'h0001_0000;
      FldReadPort:      return 32'h3F00_0000;
      FldEntryValid:    return 32'h0000_0080;
      FldEntryPort:     return 32'h0000_003F;
      FldRole:          return 32'h0000_0003;
      FldAllowance:     return 32'h01FF_0000;
      FldFarGroup:      return 32'h0000_03FF;
      FldCfgPorts:      return 32'h0000_007F;
      FldCfgTiles:      return 32'h0000_0F00;
      FldCfgGroups:     return 32'hFFFF_0000;
      FldBuildNonmin:   return 32'h0000_0001;
      FldBuildSleep:    return 32'h0000_0002;
      FldBuildCounters: return 32'h0000_0004;
      FldHintWeight:    return 32'h0000_000F;
      FldDivert:        return 32'h0000_FF00;
      FldReturn:        return 32'h00FF_0000;
      FldWakeCost:      return 32'hFF00_0000;
      FldIdleTime:      return 32'h0000_FFFF;
      FldWindow:        return 32'h0000_FFFF;
      FldShedBelow:     return 32'h0000_FFFF;
      FldRestoreAbove:  return 32'hFFFF_0000;
      FldAwakeMin:      return 32'h0000_003F;
      FldBankMargin:    return 32'h0000_FF00;
      FldClockForce:    return 32'h0000_0001;
      FldCommitLimit:   return 32'h0000_FFFF;
      FldCommitCount:   return 32'h0000_FFFF;
      FldCommitPeak:    return 32'hFFFF_0000;
      default:          return 32'h0;
    endcase
  endfunction

  // Reset values of the adaptive and power registers. The commit limit is a
  // quarter of the row buffers of one tile column.
  function automatic logic [31:0] spec_reset(reg_id_e id);
    case (id)
      RegAdapt:      return 32'h0602_0102;
      RegAdaptLimit: return 32'(P * RowDepth / 4);
      RegPwrIdle:    return 32'h0000_0FA0;
      RegPwrWindow:  return 32'h0000_0400;
      RegPwrShed:    return 32'h0A00_0600;
      RegPwrAwake:   return 32'h0000_1808;
      RegPwrClock:   return 32'h0000_0000;
      default:       return 32'h0;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Credit rule
  // --------------------------------------------------------------------------
  function automatic bit credit_ok(int occupancy[NumVcs], int vc, int depth);
    int shared_used;
    if (occupancy[vc] == 0) return 1'b1;
    shared_used = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (occupancy[v] > 1) shared_used += occupancy[v] - 1;
    end
    return shared_used < depth - NumVcs;
  endfunction

  // --------------------------------------------------------------------------
  // Roles and levels
  // --------------------------------------------------------------------------
  function automatic bit level_allowed(role_e role, int level);
    case (role)
      RoleEndpoint: return level == 0;
      RoleLocal:    return 1'b1;
      RoleGlobal:   return level >= 1;
      default:      return 1'b0;
    endcase
  endfunction

  function automatic string role_name(role_e role);
    case (role)
      RoleEndpoint: return "endpoint";
      RoleLocal:    return "local";
      RoleGlobal:   return "global";
      default:      return "unused";
    endcase
  endfunction

  // Default role plan: rotate roles across tile rows, last port spare
  function automatic role_e default_role(int port);
    if (port == P - 1) return RoleUnused;
    case ((port + port / T) % 4)
      0:       return RoleEndpoint;
      2:       return RoleGlobal;
      default: return RoleLocal;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Route tables
  // --------------------------------------------------------------------------
  class elh_tb_tables;
    logic [7:0] group_entry[GroupEntries];
    logic [7:0] router_entry[NumRouters];
    logic [7:0] endpoint_entry[NumEndpoints];

    function new();
      foreach (group_entry[i]) group_entry[i] = '0;
      foreach (router_entry[i]) router_entry[i] = '0;
      foreach (endpoint_entry[i]) endpoint_entry[i] = '0;
    endfunction

    function elh_tb_tables copy();
      elh_tb_tables other = new();
      other.group_entry = group_entry;
      other.router_entry = router_entry;
      other.endpoint_entry = endpoint_entry;
      return other;
    endfunction

    function logic [7:0] get(int tbl, int index);
      case (tbl)
        0:       return group_entry[index];
        1:       return router_entry[index];
        default: return endpoint_entry[index];
      endcase
    endfunction

    function void set(int tbl, int index, logic [7:0] entry);
      case (tbl)
        0:       group_entry[index] = entry;
        1:       router_entry[index] = entry;
        default: endpoint_entry[index] = entry;
      endcase
    endfunction
  endclass

  typedef struct {
    int kind;
    int port;
    int vc;
    bit clear_nonmin;
  } route_t;

  // One destination that the tables map to a port
  typedef struct {
    int group;
    int router;
    int endpoint;
    bit nonmin;
    int inter_group;
  } dest_t;

  // Mark decision of one head grant, read at the test hooks
  typedef struct {
    bit     decision;
    int     flits;
    longint cycle;
  } mark_grant_t;

  // --------------------------------------------------------------------------
  // Packet record
  // --------------------------------------------------------------------------
  class elh_tb_packet;
    int id;
    int src;
    int in_vc;
    int seq;
    flit_t sent[$];
    flit_t taken[$];
    bit head_taken;
    longint t_in;
    bit malformed;
    bit no_credit;
    bit poison_tail;
    bit overlong;
    int ecc_kind;
    int ecc_index;
    bit lost;
    bit delivered_head;
    bit done;
    int out_port;
    int out_vc;
    int version;
    bit clear_nonmin;
    bit diverted;
    int next_index;
    longint t_out;
    bit marked;
    bit ce_out;
    bit mark_decision;
    int mark_queue;
    longint t_grant;

    function new(int id, int src, int in_vc);
      this.id = id;
      this.src = src;
      this.in_vc = in_vc;
      ecc_kind = EccNone;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Environment: stimulus queues, model, scoreboard
  // --------------------------------------------------------------------------
  class elh_tb_env;
    string test_name;
    bit failed;
    bit verbose;

    // Programmed state
    role_e role[P];
    int far_group[P];
    int far_alt[P];
    int allowance[P];
    int own_group;
    int own_router;
    elh_tb_tables shadow;
    elh_tb_tables versions[$];
    longint swap_start[$];
    longint swap_end[$];
    dest_t dests[P][$];
    dest_t miss_dests[$];

    // Link knobs
    int inject_num[P];
    int inject_den[P];
    int ready_num[P];
    int ready_den[P];
    bit ready_hold[P];
    int drain_num[P];
    int drain_den[P];
    int cable_up[P];
    int cable_down[P];
    bit interleave;
    bit far_hint;
    bit generate_on[P];
    int gen_len_min;
    int gen_len_max;
    int gen_nonmin_pct;
    int gen_ordered_permille;

    // Hot-group traffic
    bit hot_mode;
    int hot_group;
    int hot_port;
    int hot_pct;
    dest_t hot_dests[$];
    dest_t own_dests[$];
    int hot_sent;
    int source_sent;
    int all_sent;

    // Routing rules in force: non-minimal routes allowed, order owed on every output VC
    bit nonmin_allowed;
    bit order_all;

    // Link status, written by the link models every cycle
    int link_up_busy[P];
    int up_occ[P][NumVcs];
    int up_pending[P];
    int link_down_busy[P];
    longint first_ready_time[P];
    longint first_take_time[P];
    longint flits_offered;

    // Stimulus
    flit_t tx_q[P][NumVcs][$];
    elh_tb_packet pkts[int];
    elh_tb_packet live[int];
    int next_id;

    // Ingress model
    elh_tb_packet in_open[P][NumVcs];
    int in_drop[P][NumVcs];
    int in_seq[P][NumVcs];
    int headless[P];

    // Flits sent against the credit rule: the VC a link model forces once, the
    // flag of a forced flit taken without a credit, and the drops it causes
    int force_vc[P];
    bit in_no_credit[P];
    int no_credit_drops[P];

    // Egress model
    elh_tb_packet out_open[P][NumVcs];
    int last_seq[int];
    int last_ordered_seq[int];
    int diverted_count;
    int minimal_count;
    int level_raised_count;

    // Figures
    longint flits_out;
    longint flits_out_window;
    bit window_on;
    int latency_max;
    int latency_max_src;
    int latency_max_dst;
    int latency_nonmin_max;
    bit latency_check;
    longint last_egress_time;

    // Congestion marking. A fraction below 0 keeps the payload bits as drawn:
    // ect then is set on half the headers and ce on one in 16.
    int gen_ect_permille;
    int gen_ce_permille;
    logic [31:0] mark_k[MarkSets];
    logic [31:0] mark_slope[MarkSets];
    logic [31:0] mark_k_old[MarkSets];
    logic [31:0] mark_slope_old[MarkSets];
    longint mark_change_first;
    longint mark_change_last;
    bit mark_ever_on[MarkSets];
    bit mark_hooks;
    mark_grant_t grants[P][$];
    longint marked[P];
    longint ect_heads[P];

    // Marks against the ramp, over every ect header granted at an enabled port
    bit ramp_on;
    longint ramp_heads;
    longint ramp_marks;
    real ramp_mean;
    real ramp_variance;

    function new(string test_name);
      this.test_name = test_name;
      next_id = 1;
      for (int p = 0; p < P; p++) begin
        inject_num[p] = 10;
        inject_den[p] = 17;
        ready_num[p]  = 1;
        ready_den[p]  = 1;
        drain_num[p]  = 1;
        drain_den[p]  = 1;
        cable_up[p]   = 4;
        cable_down[p] = 4;
      end
      gen_len_min = 1;
      gen_len_max = MaxPacketFlits;
      gen_ordered_permille = -1;
      gen_ect_permille = -1;
      gen_ce_permille = -1;
      hot_pct = 67;
      nonmin_allowed = Cfg.en_nonminimal;
      order_all = 1'b1;
      core_reset();
    endfunction

    // ------------------------------------------------------------------------
    // Verdict
    // ------------------------------------------------------------------------
    function void fail(string reason);
      if (failed) return;
      failed = 1'b1;
      $display("FAIL %s: %s (time %0t, cycle %0d)", test_name, reason, $time, $time / ClkPeriod);
      $fatal(1);
    endfunction

    function void pass();
      $display("PASS %s", test_name);
    endfunction

    // ------------------------------------------------------------------------
    // Core reset: the link partners are reset with the core
    // ------------------------------------------------------------------------
    function void core_reset();
      foreach (pkts[id]) begin
        if (!pkts[id].done) pkts[id].lost = 1'b1;
      end
      live.delete();
      for (int p = 0; p < P; p++) begin
        role[p] = RoleUnused;
        far_group[p] = 0;
        far_alt[p] = -1;
        allowance[p] = 0;
        first_ready_time[p] = -1;
        first_take_time[p] = -1;
        headless[p] = 0;
        force_vc[p] = -1;
        in_no_credit[p] = 1'b0;
        no_credit_drops[p] = 0;
        dests[p].delete();
        for (int v = 0; v < NumVcs; v++) begin
          tx_q[p][v].delete();
          in_open[p][v]  = null;
          in_drop[p][v]  = DropNone;
          out_open[p][v] = null;
        end
      end
      miss_dests.delete();
      hot_dests.delete();
      own_dests.delete();
      mark_reset();
      last_seq.delete();
      last_ordered_seq.delete();
      own_group = 0;
      own_router = 0;
      shadow = new();
      versions.delete();
      versions.push_back(shadow.copy());
      swap_start.delete();
      swap_end.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Congestion marking
    // ------------------------------------------------------------------------
    function void mark_reset();
      for (int r = 0; r < MarkSets; r++) begin
        mark_k[r]         = '0;
        mark_slope[r]     = '0;
        mark_k_old[r]     = '0;
        mark_slope_old[r] = '0;
        mark_ever_on[r]   = 1'b0;
      end
      mark_change_first = -1;
      mark_change_last  = -1;
      for (int p = 0; p < P; p++) begin
        grants[p].delete();
        marked[p]    = 0;
        ect_heads[p] = 0;
      end
    endfunction

    // Register set of the port's role, -1 for a port that never marks
    function int mark_set(int port);
      case (role[port])
        RoleEndpoint: return 0;
        RoleLocal:    return 1;
        RoleGlobal:   return 2;
        default:      return -1;
      endcase
    endfunction

    // A register access from cycle first to cycle last: decisions of those
    // cycles and of the two after them may use the old or the new value
    function void mark_begin(longint cycle);
      mark_k_old = mark_k;
      mark_slope_old = mark_slope;
      mark_change_first = cycle;
      mark_change_last = -1;
    endfunction

    function void mark_end(longint cycle);
      mark_change_last = cycle;
      for (int r = 0; r < MarkSets; r++) if (mark_k[r][31]) mark_ever_on[r] = 1'b1;
    endfunction

    function bit mark_either(longint cycle);
      if (mark_change_first < 0 || cycle < mark_change_first) return 1'b0;
      return mark_change_last < 0 || cycle < mark_change_last + 2;
    endfunction

    function bit mark_rule(logic [31:0] k, logic [31:0] slope, int queued, int draw);
      int kmin;
      int kmax;
      if (!k[31]) return 1'b0;
      kmin = int'(k[7:0]);
      kmax = int'(k[15:8]);
      if (queued >= kmax) return 1'b1;
      if (queued <= kmin) return 1'b0;
      return longint'(draw) < (longint'(queued) - longint'(kmin)) * longint'(slope[15:0]);
    endfunction

    function real mark_probability(logic [31:0] k, logic [31:0] slope, int queued);
      int kmin;
      int kmax;
      if (!k[31]) return 0.0;
      kmin = int'(k[7:0]);
      kmax = int'(k[15:8]);
      if (queued >= kmax) return 1.0;
      if (queued <= kmin) return 0.0;
      return real'(queued - kmin) * real'(slope[15:0]) / real'(MarkDrawRange);
    endfunction

    // Decision of port in cycle, from the queue of two cycles before and the
    // draw of the cycle before, is legal under a setting that may apply
    function bit mark_legal(int port, longint cycle, int queued, int draw, bit decision);
      int r;
      r = mark_set(port);
      if (r < 0) return !decision;
      if (decision == mark_rule(mark_k[r], mark_slope[r], queued, draw)) return 1'b1;
      if (!mark_either(cycle)) return 1'b0;
      if (decision == mark_rule(mark_k_old[r], mark_slope_old[r], queued, draw)) return 1'b1;
      if (decision == mark_rule(mark_k_old[r], mark_slope[r], queued, draw)) return 1'b1;
      return decision == mark_rule(mark_k[r], mark_slope_old[r], queued, draw);
    endfunction

    function logic [DataW-1:0] with_marks(logic [DataW-1:0] data);
      logic [DataW-1:0] result = data;
      if (gen_ect_permille >= 0) result[EctBit] = rand_range(0, 999) < gen_ect_permille;
      if (gen_ce_permille >= 0) result[CeBit] = rand_range(0, 999) < gen_ce_permille;
      else result[CeBit] = &data[CeBit+:4];
      return result;
    endfunction

    // Marks of a delivered head. With the hooks, ce must follow the decision
    // of the head's grant, and heads leave a port in grant order.
    function void mark_head(elh_tb_packet pkt, int port, flit_t f);
      bit ect_in;
      bit ce_in;
      bit expected;
      int r;
      real chance;
      mark_grant_t grant;
      ect_in = pkt.taken[0].data[EctBit];
      ce_in = pkt.taken[0].data[CeBit];
      pkt.ce_out = f.data[CeBit];
      pkt.marked = pkt.ce_out && !ce_in;
      if (pkt.marked) marked[port]++;
      if (ect_in && !ce_in) ect_heads[port]++;
      r = mark_set(port);
      if (!mark_hooks) begin
        if (pkt.marked && (r < 0 || !mark_ever_on[r]))
          fail($sformatf(
               "packet %0d marked on port %0d, whose role never had marking on", pkt.id, port));
        return;
      end
      if (grants[port].size() == 0) begin
        fail($sformatf(
             "port %0d: head of packet %0d left without a grant at the hooks", port, pkt.id));
        return;
      end
      grant = grants[port].pop_front();
      pkt.t_grant = grant.cycle;
      pkt.mark_decision = grant.decision;
      pkt.mark_queue = grant.flits;
      expected = ce_in || (ect_in && grant.decision);
      if (pkt.ce_out != expected) begin
        fail($sformatf(
             "packet %0d on port %0d granted in cycle %0d with decision %0d (queue %0d): ect %0d and ce %0d in, ce %0d out, expected %0d",
             pkt.id,
             port,
             grant.cycle,
             grant.decision,
             grant.flits,
             ect_in,
             ce_in,
             pkt.ce_out,
             expected
             ));
        return;
      end
      if (ramp_on && ect_in && !ce_in && r >= 0 && mark_k[r][31]) begin
        chance = mark_probability(mark_k[r], mark_slope[r], grant.flits);
        ramp_heads++;
        if (pkt.marked) ramp_marks++;
        ramp_mean += chance;
        ramp_variance += chance * (1.0 - chance);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Tables
    // ------------------------------------------------------------------------
    function void table_write(int tbl, int index, logic [7:0] entry);
      shadow.set(tbl, index, entry);
    endfunction

    // The new version exists from the start of the SWAP access
    function void swap_begin(longint t);
      versions.push_back(shadow.copy());
      swap_start.push_back(t);
      swap_end.push_back(-1);
    endfunction

    function void swap_done(longint t);
      swap_end[swap_end.size()-1] = t;
    endfunction

    function int group_index(int group);
      return (group - own_group - 1 + 2 * NumGroups) % NumGroups;
    endfunction

    function int index_group(int index);
      return (index + own_group + 1) % NumGroups;
    endfunction

    // Versions that may route a header taken at time t
    function void versions_for(longint t, output int lo, output int hi);
      lo = 0;
      hi = versions.size() - 1;
      for (int s = 0; s < swap_start.size(); s++) begin
        if (swap_start[s] - t >= 3 * ClkPeriod) begin
          if (s < hi) hi = s;
        end else if (swap_end[s] >= 0 && t > swap_end[s]) begin
          if (s + 1 > lo) lo = s + 1;
        end
      end
      if (lo > hi) lo = hi;
    endfunction

    // ------------------------------------------------------------------------
    // Reference model
    // ------------------------------------------------------------------------
    function bit malformed(int src, flit_t f);
      hdr_t hdr;
      int   level;
      hdr   = hdr_t'(f.data[HdrWidth-1:0]);
      level = int'(f.vc[1:0]);
      if (int'(hdr.group) >= NumGroups) return 1'b1;
      if (int'(hdr.router) >= NumRouters) return 1'b1;
      if (int'(hdr.endpoint) >= NumEndpoints) return 1'b1;
      if (hdr.tclass != f.vc[2]) return 1'b1;
      if (hdr.nonmin && int'(hdr.inter_group) >= NumGroups) return 1'b1;
      return !level_allowed(role[src], level);
    endfunction

    function route_t route(int version, int in_vc, logic [DataW-1:0] data);
      hdr_t hdr;
      route_t result;
      int target;
      logic [7:0] entry;
      int port;
      int level;
      elh_tb_tables tables;
      tables = versions[version];
      hdr = hdr_t'(data[HdrWidth-1:0]);
      result.clear_nonmin = 1'b0;
      result.port = -1;
      result.vc = -1;
      target = int'(hdr.group);
      if (hdr.nonmin) begin
        if (int'(hdr.inter_group) == own_group) result.clear_nonmin = 1'b1;
        else target = int'(hdr.inter_group);
      end
      if (target != own_group) entry = tables.group_entry[group_index(target)];
      else if (int'(hdr.router) != own_router) entry = tables.router_entry[hdr.router];
      else entry = tables.endpoint_entry[hdr.endpoint];
      port = int'(entry[5:0]);
      if (!entry[7] || port >= P || role[port] == RoleUnused) begin
        result.kind = RouteMiss;
        return result;
      end
      level = (in_vc % 4) + (role[port] == RoleGlobal ? 1 : 0);
      if (level > 3) begin
        result.kind = RouteLevel;
        return result;
      end
      result.kind = RouteOk;
      result.port = port;
      result.vc   = int'(hdr.tclass) * 4 + level;
      return result;
    endfunction

    // Non-minimal eligibility of a header taken on port src
    function bit eligible(int src, int in_vc, logic [DataW-1:0] data);
      hdr_t hdr;
      hdr = hdr_t'(data[HdrWidth-1:0]);
      if (!nonmin_allowed || in_vc % NumLevels != 0) return 1'b0;
      if (hdr.nonmin || hdr.ordered || int'(hdr.group) == own_group) return 1'b0;
      return role[src] == RoleEndpoint || role[src] == RoleLocal;
    endfunction

    // Port leads to group inter by its group-table entry, or as a global port facing it
    function bit leads_to(int version, int port, int inter);
      logic [7:0] entry;
      if (inter >= NumGroups) return 1'b0;
      if (role[port] == RoleGlobal && (far_group[port] == inter || far_alt[port] == inter))
        return 1'b1;
      if (inter == own_group) return 1'b0;
      entry = versions[version].group_entry[group_index(inter)];
      return entry[7] && int'(entry[5:0]) == port && role[port] != RoleUnused;
    endfunction

    function int diverted_vc(int src, int in_vc, int port);
      int level;
      level = in_vc % NumLevels;
      if (role[port] == RoleGlobal) level++;
      if (role[src] == RoleLocal && role[port] == RoleLocal) level++;
      return (in_vc / NumLevels) * NumLevels + level;
    endfunction

    // Head f of pkt leaving on port, checked against one table version; empty when legal
    function string check_head(int version, elh_tb_packet pkt, int port, flit_t f, bit rebuild,
                               output bit diverted, output bit clear_nonmin);
      route_t r;
      hdr_t hdr_in;
      hdr_t hdr_out;
      int vc;
      int inter;
      logic [DataW-1:0] data;
      logic [DataW-1:0] expected;
      diverted = 1'b0;
      clear_nonmin = 1'b0;
      vc = int'(f.vc);
      data = pkt.taken[0].data;
      r = route(version, pkt.in_vc, data);
      if (r.kind != RouteOk) return "minimal route is a miss or level error";
      hdr_in  = hdr_t'(data[HdrWidth-1:0]);
      hdr_out = hdr_t'(f.data[HdrWidth-1:0]);

      // Diverted: nonmin set here
      if (hdr_out.nonmin && !hdr_in.nonmin) begin
        inter = int'(hdr_out.inter_group);
        if (!eligible(pkt.src, pkt.in_vc, data)) return "diverted but not eligible";
        if (inter == int'(hdr_in.group))
          return $sformatf("diverted through its destination group %0d", inter);
        if (!leads_to(version, port, inter))
          return $sformatf("port %0d does not lead to intermediate group %0d", port, inter);
        if (vc != diverted_vc(pkt.src, pkt.in_vc, port))
          return $sformatf(
              "diverted on vc %0d, legal vc %0d", vc, diverted_vc(pkt.src, pkt.in_vc, port)
          );
        data[HdrNonminBit] = 1'b1;
        data[HdrInterLsb+:GroupWidth] = hdr_out.inter_group;
        expected = rebuild ? rebuilt(data, 1'b0) : data;
        diverted = 1'b1;
      end else begin
        if (port != r.port || vc != r.vc) return $sformatf("minimal port %0d vc %0d", r.port, r.vc);
        expected = rebuild ? rebuilt(data, r.clear_nonmin) : rewrite(data, r.clear_nonmin);
        clear_nonmin = r.clear_nonmin;
      end

      // ce is judged by mark_head; every other bit must match
      expected[CeBit] = f.data[CeBit];
      if (f.data != expected) begin
        return $sformatf(
            "header %09h, expected %09h (payload equal %0d)",
            f.data[HdrWidth-1:0],
            expected[HdrWidth-1:0],
            f.data[DataW-1:HdrWidth] == expected[DataW-1:HdrWidth]
        );
      end
      return "";
    endfunction

    function logic [DataW-1:0] rewrite(logic [DataW-1:0] data, bit clear_nonmin);
      logic [DataW-1:0] result = data;
      if (clear_nonmin) result[HdrNonminBit] = 1'b0;
      return result;
    endfunction

    function logic [DataW-1:0] rebuilt(logic [DataW-1:0] data, bit clear_nonmin);
      hdr_t hdr;
      logic [DataW-1:0] result = '0;
      hdr = hdr_t'(data[HdrWidth-1:0]);
      hdr.reserved = 1'b0;
      if (clear_nonmin) hdr.nonmin = 1'b0;
      result[HdrWidth-1:0] = hdr;
      result[EctBit] = data[EctBit];
      result[CeBit] = data[CeBit];
      return result;
    endfunction

    // Every version that may apply drops the packet
    function bit may_drop(elh_tb_packet pkt);
      int lo;
      int hi;
      route_t r;
      versions_for(pkt.t_in, lo, hi);
      for (int v = lo; v <= hi; v++) begin
        r = route(v, pkt.in_vc, pkt.taken[0].data);
        if (r.kind != RouteOk) return 1'b1;
      end
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus
    // ------------------------------------------------------------------------
    function int rand_range(int lo, int hi);
      return lo + int'($urandom % (hi - lo + 1));
    endfunction

    function logic [DataW-1:0] rand_data();
      logic [DataW-1:0] data;
      for (int w = 0; w < DataW / 32; w++) data[w*32+:32] = $urandom;
      return data;
    endfunction

    function logic [DataW-1:0] header_data(dest_t dest, int tclass);
      hdr_t hdr;
      hdr.endpoint = EndpointWidth'(dest.endpoint);
      hdr.router = RouterWidth'(dest.router);
      hdr.group = GroupWidth'(dest.group);
      hdr.reserved = 1'($urandom);
      hdr.tclass = 1'(tclass);
      hdr.ordered = gen_ordered_permille < 0 ? 1'($urandom) :
          1'(rand_range(0, 999) < gen_ordered_permille);
      hdr.nonmin = dest.nonmin;
      hdr.inter_group = dest.nonmin ? GroupWidth'(dest.inter_group) : GroupWidth'($urandom);
      return DataW'(hdr);
    endfunction

    // Packet of len flits with unique marks; queued on its input VC when push is set
    function elh_tb_packet make_packet(int src, int in_vc, logic [DataW-1:0] hdr_bits, int len,
                                       bit push = 1'b1);
      elh_tb_packet pkt;
      flit_t f;
      pkt = new(next_id, src, in_vc);
      next_id++;
      for (int i = 0; i < len; i++) begin
        f.vc = VcWidth'(in_vc);
        f.head = (i == 0);
        f.tail = (i == len - 1);
        f.poison = 1'b0;
        f.data = rand_data();
        if (i == 0) begin
          f.data[HdrWidth-1:0] = hdr_bits[HdrWidth-1:0];
          f.data = with_marks(f.data);
        end
        f.data[IdLsb+:32]   = 32'(pkt.id);
        f.data[IndexLsb+:8] = 8'(i);
        f.data[SrcLsb+:8]   = 8'(src);
        pkt.sent.push_back(f);
        if (push) tx_q[src][in_vc].push_back(f);
      end
      pkts[pkt.id] = pkt;
      live[pkt.id] = pkt;
      return pkt;
    endfunction

    // Input levels that a port of role src_role may send toward dst_role without a level error
    function int pick_level(role_e src_role, role_e dst_role);
      int levels[$];
      for (int l = 0; l < NumLevels; l++) begin
        if (level_allowed(src_role, l) && l + (dst_role == RoleGlobal ? 1 : 0) <= 3)
          levels.push_back(l);
      end
      if (levels.size() == 0) return -1;
      return levels[$urandom%levels.size()];
    endfunction

    function dest_t pick_dest(int dst);
      return dests[dst][$urandom%dests[dst].size()];
    endfunction

    // Packet to a given output port, legal level, random class
    function elh_tb_packet packet_to(int src, int dst, int len, int level = -1, int tclass = -1,
                                     bit push = 1'b1);
      dest_t dest;
      if (tclass < 0) tclass = int'($urandom % 2);
      if (level < 0) level = pick_level(role[src], role[dst]);
      if (level < 0) level = 0;
      dest = pick_dest(dst);
      return make_packet(src, tclass * 4 + level, header_data(dest, tclass), len, push);
    endfunction

    function int active_count();
      int count = 0;
      for (int p = 0; p < P; p++) if (role[p] != RoleUnused) count++;
      return count;
    endfunction

    // Uniform output port among the ports that have a destination
    function int pick_output();
      int ports[$];
      for (int p = 0; p < P; p++) if (dests[p].size() > 0) ports.push_back(p);
      return ports[$urandom%ports.size()];
    endfunction

    function void generate_one(int src);
      int dst;
      int len;
      if (hot_mode) begin
        generate_hot(src);
        return;
      end
      dst = pick_output();
      len = rand_range(gen_len_min, gen_len_max);
      void'(packet_to(src, dst, len));
    endfunction

    // Hot-group mix: endpoint and local ports send hot_pct of their packets to
    // the hot group at level 0. The rest, and every packet of a global port, go
    // to uniform output ports other than the hot port. A global port's packet
    // is at level 1, and one for a remote group is a transit packet at its
    // intermediate group.
    function void generate_hot(int src);
      int tclass;
      int level;
      int dst;
      dest_t dest;
      tclass = int'($urandom % 2);
      level  = 0;
      all_sent++;
      if (role[src] != RoleGlobal && rand_range(0, 99) < hot_pct) begin
        dest = hot_dests[$urandom%hot_dests.size()];
        hot_sent++;
        source_sent++;
      end else begin
        do dst = pick_output(); while (dst == hot_port);
        do dest = pick_dest(dst); while (dest.group == hot_group || dest.nonmin);
        if (role[src] == RoleGlobal) begin
          level = 1;
          if (dest.group != own_group) begin
            dest.nonmin = 1'b1;
            dest.inter_group = own_group;
          end
        end else begin
          source_sent++;
        end
      end
      void'(make_packet(
          src,
          tclass * NumLevels + level,
          header_data(
              dest, tclass
          ),
          rand_range(
              gen_len_min, gen_len_max)
      ));
    endfunction

    // Hot group reached through port
    function void set_hot(int group, int port);
      dest_t dest;
      hot_mode  = 1'b1;
      hot_group = group;
      hot_port  = port;
      hot_dests.delete();
      for (int k = 0; k < 32; k++) begin
        dest = '{group, rand_range(0, NumRouters - 1), rand_range(0, NumEndpoints - 1), 1'b0, 0};
        hot_dests.push_back(dest);
      end
    endfunction

    function int queued_flits(int port);
      int count = 0;
      for (int v = 0; v < NumVcs; v++) count += tx_q[port][v].size();
      return count;
    endfunction

    // Destinations from the newest tables; a fraction uses the nonmin fields
    function void build_dests();
      elh_tb_tables tables;
      dest_t dest;
      int port;
      tables = versions[versions.size()-1];
      for (int p = 0; p < P; p++) dests[p].delete();
      miss_dests.delete();
      own_dests.delete();
      for (int e = 0; e < NumEndpoints; e++) begin
        dest = '{own_group, own_router, e, 1'b0, 0};
        if (add_dest(tables.endpoint_entry[e], dest)) own_dests.push_back(dest);
      end
      for (int r = 0; r < NumRouters; r++) begin
        if (r == own_router) continue;
        dest = '{own_group, r, rand_range(0, NumEndpoints - 1), 1'b0, 0};
        if (add_dest(tables.router_entry[r], dest)) own_dests.push_back(dest);
      end
      for (int i = 0; i < GroupEntries; i++) begin
        if (!tables.group_entry[i][7] && i % 97 != 5) continue;
        dest = '{
            index_group(i),
            rand_range(0, NumRouters - 1),
            rand_range(0, NumEndpoints - 1),
            1'b0,
            0
        };
        void'(add_dest(tables.group_entry[i], dest));
        // Same port through the intermediate group
        dest.nonmin = 1'b1;
        dest.inter_group = index_group(i);
        dest.group = rand_range(0, NumGroups - 1);
        void'(add_dest(tables.group_entry[i], dest));
      end
      // Nonmin at its intermediate group: the bit is cleared, the route follows the destination
      for (int p = 0; p < P; p++) begin
        if (dests[p].size() == 0) continue;
        dest = dests[p][0];
        if (dest.nonmin) continue;
        dest.nonmin = 1'b1;
        dest.inter_group = own_group;
        dests[p].push_back(dest);
      end
    endfunction

    function bit add_dest(logic [7:0] entry, dest_t dest);
      int port;
      port = int'(entry[5:0]);
      if (entry[7] && port < P && role[port] != RoleUnused) begin
        dests[port].push_back(dest);
        return 1'b1;
      end
      miss_dests.push_back(dest);
      return 1'b0;
    endfunction

    // ------------------------------------------------------------------------
    // Ingress model, called for every flit taken at an input port
    // ------------------------------------------------------------------------
    function void ingress(int port, flit_t f, longint t);
      int vc;
      int id;
      elh_tb_packet pkt;
      elh_tb_packet open_pkt;
      vc = int'(f.vc);
      id = int'(f.data[IdLsb+:32]);
      if (first_take_time[port] < 0) first_take_time[port] = t;
      if (in_no_credit[port]) begin
        in_no_credit[port] = 1'b0;
        ingress_no_credit(port, f, t);
        return;
      end
      if (f.head) begin
        if (!pkts.exists(id)) begin
          fail($sformatf("port %0d took a head of unknown packet %0d", port, id));
          return;
        end
        pkt = pkts[id];
        pkt.head_taken = 1'b1;
        pkt.t_in = t;
        if (verbose) $display("%0t in  port %0d %s", t, port, flit_text(f));
        if (in_open[port][vc] != null || in_drop[port][vc] != DropNone) begin
          // Head on an open VC: dropped, the flits behind it continue the open packet
          pkt.malformed = 1'b1;
          live.delete(id);
          return;
        end
        if (malformed(port, f)) begin
          pkt.malformed = 1'b1;
          live.delete(id);
          if (!f.tail) in_drop[port][vc] = DropMalformed;
          return;
        end
        pkt.seq = in_seq[port][vc]++;
        pkt.taken.push_back(f);
        if (!f.tail) in_open[port][vc] = pkt;
        return;
      end
      if (in_drop[port][vc] != DropNone) begin
        if (f.tail) in_drop[port][vc] = DropNone;
        return;
      end
      open_pkt = in_open[port][vc];
      if (open_pkt == null) begin
        headless[port]++;
        return;
      end
      if (open_pkt.taken.size() == MaxPacketFlits - 1 && !f.tail) begin
        f.tail = 1'b1;
        f.poison = 1'b1;
        open_pkt.overlong = 1'b1;
        open_pkt.taken.push_back(f);
        in_open[port][vc] = null;
        in_drop[port][vc] = DropOverlong;
        return;
      end
      if (f.tail && open_pkt.poison_tail) f.poison = 1'b1;
      open_pkt.taken.push_back(f);
      if (f.tail) in_open[port][vc] = null;
    endfunction

    // A flit taken while the credit rule allowed no entry for its VC is
    // dropped. A dropped head leaves the rest of its packet headless. A dropped
    // body or tail poisons the tail that closes its packet, so a dropped tail
    // leaves the packet open.
    function void ingress_no_credit(int port, flit_t f, longint t);
      int vc;
      int id;
      elh_tb_packet pkt;
      vc = int'(f.vc);
      id = int'(f.data[IdLsb+:32]);
      no_credit_drops[port]++;
      if (in_drop[port][vc] != DropNone) begin
        fail($sformatf("port %0d vc %0d: flit forced while the VC is discarding", port, vc));
        return;
      end
      if (f.head) begin
        if (in_open[port][vc] != null) begin
          fail($sformatf("port %0d vc %0d: head forced on an open VC", port, vc));
          return;
        end
        pkt = pkts[id];
        pkt.head_taken = 1'b1;
        pkt.t_in = t;
        pkt.no_credit = 1'b1;
        live.delete(id);
        return;
      end
      if (in_open[port][vc] == null) begin
        fail($sformatf("port %0d vc %0d: body flit forced with no open packet", port, vc));
        return;
      end
      in_open[port][vc].poison_tail = 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Scoreboard, called for every flit taken at an output port
    // ------------------------------------------------------------------------
    function void egress(int port, flit_t f, longint t);
      int vc;
      vc = int'(f.vc);
      flits_out++;
      if (window_on) flits_out_window++;
      last_egress_time = t;
      if (verbose) $display("%0t out port %0d %s", t, port, flit_text(f));
      if (f.head) egress_head(port, f, t);
      else egress_body(port, f, t);
    endfunction

    function string flit_text(flit_t f);
      return $sformatf(
          "vc %0d head %0d tail %0d poison %0d id %0d index %0d hdr %09h",
          f.vc,
          f.head,
          f.tail,
          f.poison,
          f.data[IdLsb+:32],
          f.data[IndexLsb+:8],
          f.data[HdrWidth-1:0]
      );
    endfunction

    function elh_tb_packet find_rebuilt(int port, flit_t f);
      int lo;
      int hi;
      bit diverted;
      bit clear_nonmin;
      foreach (live[id]) begin
        if (live[id].ecc_kind != EccDouble || live[id].ecc_index != 0) continue;
        if (!live[id].head_taken || live[id].delivered_head) continue;
        versions_for(live[id].t_in, lo, hi);
        for (int v = lo; v <= hi; v++) begin
          if (check_head(v, live[id], port, f, 1'b1, diverted, clear_nonmin) == "") return live[id];
        end
      end
      return null;
    endfunction

    function void egress_head(int port, flit_t f, longint t);
      int vc;
      int id;
      int lo;
      int hi;
      int key;
      int latency;
      bit matched;
      bit rebuild;
      bit diverted;
      bit clear_nonmin;
      elh_tb_packet pkt;
      string tried;
      string reason;
      vc = int'(f.vc);
      id = int'(f.data[IdLsb+:32]);
      if (out_open[port][vc] != null) begin
        fail($sformatf(
             "port %0d vc %0d: head (%s) inside open packet %0d",
             port,
             vc,
             flit_text(
                 f
             ),
             out_open[port][vc].id
             ));
        return;
      end
      pkt = null;
      if (pkts.exists(id) && id != 0) pkt = pkts[id];
      else if (f.tail && f.poison) pkt = find_rebuilt(port, f);
      if (pkt == null) begin
        fail($sformatf("port %0d: head of unknown packet (%s)", port, flit_text(f)));
        return;
      end
      if (pkt.lost) begin
        fail($sformatf("port %0d: packet %0d delivered after the core reset", port, pkt.id));
        return;
      end
      if (!pkt.head_taken) begin
        fail($sformatf("port %0d: packet %0d delivered before it was taken", port, pkt.id));
        return;
      end
      if (pkt.malformed) begin
        fail($sformatf("port %0d: malformed packet %0d delivered (%s)", port, pkt.id, flit_text(f)
             ));
        return;
      end
      if (pkt.no_credit) begin
        fail($sformatf(
             "port %0d: packet %0d delivered, its head was taken without a credit", port, pkt.id));
        return;
      end
      if (pkt.delivered_head) begin
        fail($sformatf("port %0d: packet %0d delivered twice", port, pkt.id));
        return;
      end
      rebuild = pkt.ecc_kind == EccDouble && pkt.ecc_index == 0;

      // Congestion marks: ce set only with ect, never cleared
      if (f.data[CeBit] && !pkt.taken[0].data[CeBit] && !pkt.taken[0].data[EctBit]) begin
        fail($sformatf(
             "port %0d: packet %0d with ect clear left with ce set (%s)", port, pkt.id, flit_text(f)
             ));
        return;
      end
      if (!f.data[CeBit] && pkt.taken[0].data[CeBit]) begin
        fail($sformatf(
             "port %0d: packet %0d arrived with ce set and left with it clear", port, pkt.id));
        return;
      end

      // Class kept, level never lower
      if (vc / NumLevels != pkt.in_vc / NumLevels || vc % NumLevels < pkt.in_vc % NumLevels) begin
        fail($sformatf(
             "packet %0d from port %0d vc %0d left on port %0d vc %0d, a lower level or another class",
             pkt.id,
             pkt.src,
             pkt.in_vc,
             port,
             vc
             ));
        return;
      end

      // Legal port, VC and rewrite under one table version
      versions_for(pkt.t_in, lo, hi);
      matched = 1'b0;
      tried   = "";
      for (int v = lo; v <= hi && !matched; v++) begin
        reason = check_head(v, pkt, port, f, rebuild, diverted, clear_nonmin);
        if (reason != "") begin
          tried = {tried, $sformatf(" version %0d: %s;", v, reason)};
          continue;
        end
        matched = 1'b1;
        pkt.version = v;
        pkt.clear_nonmin = clear_nonmin;
        pkt.diverted = diverted;
      end
      if (!matched) begin
        fail($sformatf(
             "packet %0d from port %0d vc %0d hdr %09h left on port %0d vc %0d hdr %09h, model:%s",
             pkt.id,
             pkt.src,
             pkt.in_vc,
             pkt.taken[0].data[HdrWidth-1:0],
             port,
             vc,
             f.data[HdrWidth-1:0],
             tried
             ));
        return;
      end
      if (pkt.diverted) diverted_count++;
      else minimal_count++;
      if (vc % NumLevels > pkt.in_vc % NumLevels) level_raised_count++;
      if (rebuild ? !(f.tail && f.poison) : (f.tail != pkt.taken[0].tail || f.poison != pkt.taken[0].poison))
      begin
        fail($sformatf("port %0d: packet %0d head marks wrong (%s)", port, pkt.id, flit_text(f)));
        return;
      end
      mark_head(pkt, port, f);

      // Order owed on (input port, input VC, output port)
      key = (pkt.src * NumVcs + pkt.in_vc) * P + port;
      if (pkt.taken[0].data[HdrOrderedBit]) begin
        if (last_ordered_seq.exists(key) && pkt.seq <= last_ordered_seq[key]) begin
          fail($sformatf(
               "ordered packet %0d (seq %0d) from port %0d vc %0d overtaken on port %0d (seq %0d)",
               pkt.id,
               pkt.seq,
               pkt.src,
               pkt.in_vc,
               port,
               last_ordered_seq[key]
               ));
          return;
        end
        last_ordered_seq[key] = pkt.seq;
      end
      // Unordered packets are owed their order only on one output VC, because
      // a packet diverted onto a local port leaves a level higher
      if (order_all) begin
        key = key * NumVcs + vc;
        if (last_seq.exists(key) && pkt.seq <= last_seq[key]) begin
          fail($sformatf(
               "packet %0d (seq %0d) from port %0d vc %0d overtaken on port %0d (seq %0d)",
               pkt.id,
               pkt.seq,
               pkt.src,
               pkt.in_vc,
               port,
               last_seq[key]
               ));
          return;
        end
        last_seq[key] = pkt.seq;
      end

      pkt.delivered_head = 1'b1;
      pkt.out_port = port;
      pkt.out_vc = vc;
      pkt.next_index = 1;
      pkt.t_out = t;
      latency = int'((t - pkt.t_in) / ClkPeriod);
      if (pkt.diverted) begin
        if (latency > latency_nonmin_max) latency_nonmin_max = latency;
      end else if (latency > latency_max) begin
        latency_max = latency;
        latency_max_src = pkt.src;
        latency_max_dst = port;
      end
      if (latency_check && latency > (pkt.diverted ? LatencyLimitNonmin : LatencyLimit)) begin
        fail($sformatf(
             "packet %0d from port %0d to port %0d took %0d cycles on a %s route",
             pkt.id,
             pkt.src,
             port,
             latency,
             pkt.diverted ? "non-minimal" : "minimal"
             ));
        return;
      end
      if (f.tail) finish_packet(pkt, port, vc);
      else out_open[port][vc] = pkt;
    endfunction

    function void egress_body(int port, flit_t f, longint t);
      int vc;
      int index;
      flit_t expected;
      elh_tb_packet pkt;
      vc  = int'(f.vc);
      pkt = out_open[port][vc];
      if (pkt == null) begin
        fail($sformatf("port %0d vc %0d: body flit with no open packet (%s)", port, vc, flit_text(f)
             ));
        return;
      end
      index = pkt.next_index;
      if (pkt.ecc_kind == EccDouble && index == pkt.ecc_index) begin
        if (!f.tail || !f.poison) begin
          fail($sformatf(
               "port %0d: packet %0d flit %0d with a double-bit error left without poisoned tail (%s)",
               port,
               pkt.id,
               index,
               flit_text(
                   f
               )
               ));
          return;
        end
        finish_packet(pkt, port, vc);
        return;
      end
      if (index >= pkt.taken.size()) begin
        fail($sformatf(
             "port %0d: packet %0d flit %0d left before it was taken (%s)",
             port,
             pkt.id,
             index,
             flit_text(
                 f
             )
             ));
        return;
      end
      expected = pkt.taken[index];
      if (f.data != expected.data || f.tail != expected.tail || f.poison != expected.poison) begin
        fail($sformatf(
             "port %0d: packet %0d flit %0d is (%s), expected (%s)",
             port,
             pkt.id,
             index,
             flit_text(
                 f
             ),
             flit_text(
                 expected
             )
             ));
        return;
      end
      pkt.next_index++;
      if (f.tail) finish_packet(pkt, port, vc);
    endfunction

    function void finish_packet(elh_tb_packet pkt, int port, int vc);
      pkt.done = 1'b1;
      out_open[port][vc] = null;
      live.delete(pkt.id);
    endfunction

    // ------------------------------------------------------------------------
    // End of test
    // ------------------------------------------------------------------------
    // Packets still owed a delivery, zero when the router has nothing left to send
    function int owed();
      int count = 0;
      for (int p = 0; p < P; p++) count += queued_flits(p);
      foreach (live[id]) begin
        if (!live[id].head_taken) count++;
        else if (live[id].delivered_head) count++;
        else if (!may_drop(live[id])) count++;
      end
      return count;
    endfunction

    function bit links_idle();
      for (int p = 0; p < P; p++) begin
        if (link_up_busy[p] != 0 || link_down_busy[p] != 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function string describe_owed();
      string text = "";
      int shown = 0;
      for (int p = 0; p < P; p++) begin
        if (queued_flits(p) != 0)
          text = {text, $sformatf(" port %0d has %0d flits unsent;", p, queued_flits(p))};
      end
      foreach (live[id]) begin
        if (shown == 4) break;
        if (live[id].head_taken && !live[id].delivered_head && may_drop(live[id])) continue;
        text = {
          text,
          $sformatf(
              " packet %0d port %0d vc %0d taken %0d head out %0d flits out %0d/%0d;",
              id,
              live[id].src,
              live[id].in_vc,
              live[id].head_taken,
              live[id].delivered_head,
              live[id].next_index,
              live[id].taken.size()
          )
        };
        shown++;
      end
      for (int p = 0; p < P; p++) begin
        if (link_up_busy[p] != 0)
          text = {text, $sformatf(" port %0d: %0d input credits out;", p, link_up_busy[p])};
        if (link_down_busy[p] != 0)
          text = {text, $sformatf(" port %0d: %0d far credits out;", p, link_down_busy[p])};
      end
      return text;
    endfunction

    function void final_check();
      for (int p = 0; p < P; p++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (out_open[p][v] != null) begin
            fail($sformatf("port %0d vc %0d: packet %0d never completed", p, v, out_open[p][v].id));
            return;
          end
        end
      end
      foreach (live[id]) begin
        if (!live[id].head_taken) begin
          fail($sformatf("packet %0d was never taken at port %0d", id, live[id].src));
          return;
        end
        if (live[id].delivered_head) begin
          fail($sformatf("packet %0d left incomplete on port %0d", id, live[id].out_port));
          return;
        end
        if (!may_drop(live[id])) begin
          fail($sformatf(
               "packet %0d from port %0d vc %0d never delivered", id, live[id].src, live[id].in_vc
               ));
          return;
        end
      end
      if (!links_idle()) fail({"credits not home:", describe_owed()});
    endfunction
  endclass

  elh_tb_env env;

endpackage
