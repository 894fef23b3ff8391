// ============================================================================
// elh_route_cand.sv : non-minimal candidates and their checks
// ============================================================================

module elh_route_cand #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  int unsigned   Port      = 0,
    localparam int unsigned   P         = Cfg.num_ports,
    localparam int unsigned   GroupRows = Cfg.num_groups - 1,
    localparam int unsigned   GroupIdxW = GroupRows > 1 ? $clog2(GroupRows) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic               [ elh_pkg::GroupWidth-1:0] own_group_i,
    input  elh_pkg::port_cfg_t                            port_cfg_i     [P],
    input  logic               [                   P-1:0] awake_i,
    input  logic               [elh_pkg::GlobalSlots-1:0] class_awake_i,
    input  logic                                          lookup_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the destination group, the nonmin and ordered bits and the level
    // decide eligibility.
    input  elh_pkg::hdr_t                                 lookup_hdr_i,
    input  logic               [    elh_pkg::VcWidth-1:0] lookup_vc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                          read_valid_i,
    input  logic               [    elh_pkg::VcWidth-1:0] read_vc_i,
    input  logic                                          result_valid_i,
    input  logic                                          swap_i,
    input  logic                                          active_i,
    input  logic                                          active_free_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved bit of an entry has no meaning.
    input  elh_pkg::entry_t                               active_rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                          prefetch_read_o,
    output logic               [           GroupIdxW-1:0] prefetch_idx_o,
    output elh_pkg::cand_t                                cand_o         [2],
    output logic                                          eligible_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned Groups = Cfg.num_groups;
  localparam int unsigned SumW = GroupWidth + 2;
  localparam int unsigned PortIdxW = P > 1 ? $clog2(P) : 1;
  localparam int unsigned LfsrW = 16;
  localparam logic [LfsrW-1:0] LfsrTaps = 16'hB400;
  // Each port starts its sequence at a different nonzero state.
  localparam logic [LfsrW-1:0] LfsrMix = 16'hACE1 ^ LfsrW'(Port * 32'h9E37);
  localparam logic [LfsrW-1:0] LfsrSeed = LfsrMix == '0 ? 16'h0001 : LfsrMix;
  localparam int unsigned ClassW = $clog2(GlobalSlots);

  // Intermediate group of a group-table index, (own + 1 + index) mod groups
  function automatic logic [GroupWidth-1:0] index_group(logic [GroupWidth-1:0] own,
                                                        logic [GroupIdxW-1:0] index);
    logic [SumW-1:0] sum;
    sum = SumW'(own) + SumW'(index) + SumW'(1);
    if (sum >= SumW'(Groups)) begin
      sum = sum - SumW'(Groups);
    end
    return GroupWidth'(sum);
  endfunction

  // Offset class of the onward global hop, ((dest - inter - 1) mod groups) mod slots
  function automatic logic [ClassW-1:0] offset_class(logic [GroupWidth-1:0] dest,
                                                     logic [GroupWidth-1:0] inter);
    logic [SumW-1:0] offset;
    offset = SumW'(dest) - SumW'(inter) - SumW'(1);
    if (offset[SumW-1]) begin
      offset = offset + SumW'(Groups);
    end
    return ClassW'(offset);
  endfunction

  // --------------------------------------------------------------------------
  // Random source
  // --------------------------------------------------------------------------
  logic [LfsrW-1:0] lfsr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LfsrSeed;
    end else begin
      lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LfsrTaps : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Eligibility
  // --------------------------------------------------------------------------
  role_e arrival_role;
  logic  eligible;
  logic  take;

  assign arrival_role = port_cfg_i[Port].role;
  assign eligible = lookup_vc_i[LevelWidth-1:0] == '0 && !lookup_hdr_i.nonmin &&
                    !lookup_hdr_i.ordered && lookup_hdr_i.group != own_group_i &&
                    (arrival_role == RoleEndpoint || arrival_role == RoleLocal);
  assign take = lookup_valid_i && eligible;

  // --------------------------------------------------------------------------
  // Candidate 1, prefetched group-table entry
  // --------------------------------------------------------------------------
  logic                 fetch_q;
  logic                 fetch_copy_q;
  logic [GroupIdxW-1:0] fetch_idx_q;
  logic                 slot_q;
  logic                 slot_copy_q;
  logic [GroupIdxW-1:0] slot_idx_q;
  logic                 slot_hit_q;
  logic [PortWidth-1:0] slot_port_q;
  logic                 slot_usable;
  logic                 slot_fill;

  assign prefetch_idx_o = lfsr_q[GroupIdxW-1:0];
  assign prefetch_read_o = !slot_q && !fetch_q && active_free_i && 32'(prefetch_idx_o) < GroupRows;
  assign slot_fill = fetch_q && fetch_copy_q == active_i && !swap_i;
  assign slot_usable = slot_q && slot_copy_q == active_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
      slot_q  <= 1'b0;
    end else begin
      fetch_q <= prefetch_read_o;
      if (swap_i || (take && slot_usable)) begin
        slot_q <= 1'b0;
      end else if (slot_fill) begin
        slot_q <= 1'b1;
      end
    end
  end

  // A fill needs the read copy still active, so the active read data is the
  // entry that was fetched.
  always_ff @(posedge clk) begin
    if (prefetch_read_o) begin
      fetch_copy_q <= active_i;
      fetch_idx_q  <= prefetch_idx_o;
    end
    if (slot_fill) begin
      slot_copy_q <= fetch_copy_q;
      slot_idx_q  <= fetch_idx_q;
      slot_hit_q  <= active_rdata_i.valid;
      slot_port_q <= active_rdata_i.port;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate 2, per-port terms at lookup
  // --------------------------------------------------------------------------
  // The destination-dependent terms of every port are registered in the
  // lookup cycle, so the read cycle only looks up the awake classes and
  // searches.
  logic [P-1:0] glob_ok_q;
  logic [ClassW-1:0] glob_class_q[P];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_ok_q <= '0;
    end else if (lookup_valid_i) begin
      for (int unsigned p = 0; p < P; p++) begin
        glob_ok_q[p] <= port_cfg_i[p].role == RoleGlobal && awake_i[p] &&
                        32'(port_cfg_i[p].far_group) < Groups &&
                        port_cfg_i[p].far_group != lookup_hdr_i.group;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_i) begin
      for (int unsigned p = 0; p < P; p++) begin
        glob_class_q[p] <= offset_class(lookup_hdr_i.group, port_cfg_i[p].far_group);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  logic                  draw_dest_ok;
  logic [GroupWidth-1:0] draw_inter;
  logic                  cand_read_eligible_q;
  logic                  cand_read_local_q;
  logic                  cand_read_draw_q;
  logic [    ClassW-1:0] cand_read_draw_first_q;
  logic [    ClassW-1:0] cand_read_draw_onward_q;
  logic [GroupWidth-1:0] cand_read_draw_inter_q;
  logic [ PortWidth-1:0] cand_read_draw_port_q;

  assign draw_inter   = index_group(own_group_i, slot_idx_q);
  assign draw_dest_ok = draw_inter != lookup_hdr_i.group;

  // The row index is the first hop's group offset, so its low bits give
  // the class of the global link that leaves this group toward I.
  always_ff @(posedge clk) begin
    if (lookup_valid_i) begin
      cand_read_eligible_q    <= eligible;
      cand_read_local_q       <= arrival_role == RoleLocal;
      cand_read_draw_q        <= slot_usable && slot_hit_q && draw_dest_ok;
      cand_read_draw_first_q  <= ClassW'(slot_idx_q);
      cand_read_draw_onward_q <= offset_class(lookup_hdr_i.group, draw_inter);
      cand_read_draw_inter_q  <= draw_inter;
      cand_read_draw_port_q   <= slot_port_q;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate 2, round-robin search
  // --------------------------------------------------------------------------
  localparam int unsigned Leaves = 1 << PortIdxW;

  typedef struct packed {
    logic                  upper;
    logic                  any;
    logic [PortIdxW-1:0]   port;
    logic [GroupWidth-1:0] far_group;
  } glob_pick_t;

  // Lower ports win with a pass at or above the pointer, or with any pass
  // while the upper ports have none at or above it
  function automatic glob_pick_t pick_merge(glob_pick_t lower, glob_pick_t higher);
    glob_pick_t node;
    node       = lower.upper || (lower.any && !higher.upper) ? lower : higher;
    node.upper = lower.upper || higher.upper;
    node.any   = lower.any || higher.any;
    return node;
  endfunction

  logic       [P-1:0] glob_pass;
  logic       [P-1:0] glob_upper;
  logic       [P-1:0] glob_skip_q;
  logic       [P-1:0] glob_skip_next;
  glob_pick_t         glob_node      [Leaves];
  glob_pick_t         glob_pick;
  logic               cand_ok        [     2];

  for (genvar p = 0; p < P; p++) begin : g_glob
    assign glob_pass[p] = glob_ok_q[p] && class_awake_i[glob_class_q[p]];
  end

  assign glob_upper = glob_pass & ~glob_skip_q;

  // The search is a tree of two-way picks, so the awake classes, which
  // arrive late in the cycle, pass few logic levels to the candidate and
  // pointer registers.
  always_comb begin
    for (int unsigned n = 0; n < Leaves; n++) begin
      glob_node[n] = '0;
      if (n < P) begin
        glob_node[n].upper     = glob_upper[n];
        glob_node[n].any       = glob_pass[n];
        glob_node[n].port      = PortIdxW'(n);
        glob_node[n].far_group = port_cfg_i[n].far_group;
      end
    end
    for (int unsigned width = Leaves / 2; width > 0; width = width / 2) begin
      for (int unsigned n = 0; n < width; n++) begin
        glob_node[n] = pick_merge(glob_node[2*n], glob_node[2*n+1]);
      end
    end
  end

  assign glob_pick = glob_node[0];

  // The pointer is held as the mask of ports below it. An offer moves it
  // past the pick, and a pick of the last port masks every port, which
  // searches from port 0 as a wrapped pointer would.
  assign glob_skip_next = (P'(2) << glob_pick.port) - P'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_skip_q <= (P'(1) << (Port % P)) - P'(1);
    end else if (read_valid_i && cand_ok[1]) begin
      glob_skip_q <= glob_skip_next;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate checks
  // --------------------------------------------------------------------------
  logic                   cand_found  [2];
  logic  [ PortWidth-1:0] cand_port   [2];
  logic  [GroupWidth-1:0] cand_inter  [2];
  role_e                  cand_role   [2];
  logic  [  LevelWidth:0] cand_level  [2];
  logic                   cand_valid_q[2];
  logic  [ PortWidth-1:0] cand_port_q [2];
  logic  [   VcWidth-1:0] cand_vc_q   [2];
  logic  [GroupWidth-1:0] cand_inter_q[2];

  assign cand_found[0] = cand_read_draw_q && class_awake_i[cand_read_draw_first_q] &&
                         class_awake_i[cand_read_draw_onward_q];
  assign cand_port[0] = cand_read_draw_port_q;
  assign cand_inter[0] = cand_read_draw_inter_q;
  assign cand_role[0] = 32'(cand_port[0]) >= P ? RoleUnused :
                        port_cfg_i[cand_port[0][PortIdxW-1:0]].role;

  assign cand_found[1] = glob_pick.any;
  assign cand_port[1] = PortWidth'(glob_pick.port);
  assign cand_inter[1] = glob_pick.far_group;
  // A passing port was global in the lookup cycle, and a register write is
  // allowed to take effect a cycle late, so the pick is taken as global and
  // its role and level checks always pass.
  assign cand_role[1] = RoleGlobal;

  for (genvar k = 0; k < 2; k++) begin : g_check
    assign cand_level[k] = (LevelWidth + 1)'(read_vc_i[LevelWidth-1:0]) +
                           (LevelWidth + 1)'(cand_role[k] == RoleGlobal) +
                           (LevelWidth + 1)'(cand_read_local_q && cand_role[k] == RoleLocal);
    assign cand_ok[k] = cand_read_eligible_q && cand_found[k] && cand_role[k] != RoleUnused &&
                        !cand_level[k][LevelWidth];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cand_valid_q[k] <= 1'b0;
      end else if (read_valid_i) begin
        cand_valid_q[k] <= cand_ok[k];
      end
    end

    always_ff @(posedge clk) begin
      if (read_valid_i) begin
        cand_port_q[k]  <= cand_port[k];
        cand_vc_q[k]    <= {read_vc_i[VcWidth-1], cand_level[k][LevelWidth-1:0]};
        cand_inter_q[k] <= cand_inter[k];
      end
    end

    always_comb begin
      cand_o[k].valid       = cand_valid_q[k] && result_valid_i;
      cand_o[k].port        = cand_port_q[k];
      cand_o[k].vc          = cand_vc_q[k];
      cand_o[k].inter_group = cand_inter_q[k];
    end
  end

  // Eligibility travels with the candidates for the restore request.
  logic eligible_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= 1'b0;
    end else if (read_valid_i) begin
      eligible_q <= cand_read_eligible_q;
    end
  end

  assign eligible_o = eligible_q && result_valid_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [P-1:0] glob_skip_after;

  assign glob_skip_after = ~({P{1'b1}} << (32'(glob_pick.port) + 1));

  initial begin
    assert (GlobalSlots == (1 << $clog2(GlobalSlots)))
    else $fatal(1, "elh_route_cand: offset classes must be a power of two");
  end

  a_fill_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fill |-> !slot_q);
  a_slot_current :
  assert property (@(posedge clk) disable iff (!rst_n) slot_q |-> slot_copy_q == active_i);
  a_glob_skip_from_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (glob_skip_q & (glob_skip_q + 1'b1)) == '0);
  a_glob_pick_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    glob_pick.upper == |glob_upper && glob_pick.any == |glob_pass);
  a_glob_skip_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_valid_i && cand_ok[1] |=> glob_skip_q == $past(
      glob_skip_after
  ));
  a_glob_pick_passes :
  assert property (@(posedge clk) disable iff (!rst_n) cand_found[1] |-> glob_pass[glob_pick.port]);
  a_glob_pick_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_found[1] |-> (|glob_upper ? glob_upper[glob_pick.port] &&
                                     (glob_upper & ((P'(1) << glob_pick.port) - 1'b1)) == '0 :
                                     (glob_pass & ((P'(1) << glob_pick.port) - 1'b1)) == '0));
  a_glob_far_of_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_found[1] |-> glob_pick.far_group == port_cfg_i[glob_pick.port].far_group);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
