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
    input  elh_pkg::status_t                              status_i       [P],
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
    output elh_pkg::cand_t                                cand_o         [2]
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

  // Lowest set bit, through a log-depth prefix OR rather than a carry chain
  function automatic logic [P-1:0] first_one(logic [P-1:0] bits);
    logic [P-1:0] seen;
    seen = bits;
    for (int unsigned shift = 1; shift < P; shift = shift * 2) begin
      seen = seen | (seen << shift);
    end
    return bits & ~(seen << 1);
  endfunction

  // Index of a one-hot vector
  function automatic logic [PortIdxW-1:0] encode(logic [P-1:0] onehot);
    logic [PortIdxW-1:0] index;
    index = '0;
    for (int unsigned p = 0; p < P; p++) begin
      if (onehot[p]) begin
        index = index | PortIdxW'(p);
      end
    end
    return index;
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
  // The port configuration terms are registered in the lookup cycle. The
  // configuration arrives too late to also carry the offset class arithmetic
  // and the search in the read cycle.
  logic [P-1:0] glob_ok_q;
  logic [ClassW-1:0] glob_class_q[P];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_ok_q <= '0;
    end else if (lookup_valid_i) begin
      for (int unsigned p = 0; p < P; p++) begin
        glob_ok_q[p] <= port_cfg_i[p].role == RoleGlobal && status_i[p].sleep == SleepAwake &&
                        !status_i[p].shed && 32'(port_cfg_i[p].far_group) < Groups &&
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
  logic                  cand_read_eligible_q;
  logic                  cand_read_local_q;
  logic [GroupWidth-1:0] cand_read_dest_q;
  logic                  cand_read_draw_q;
  logic [ GroupIdxW-1:0] cand_read_draw_idx_q;
  logic [ PortWidth-1:0] cand_read_draw_port_q;

  always_ff @(posedge clk) begin
    if (lookup_valid_i) begin
      cand_read_eligible_q  <= eligible;
      cand_read_local_q     <= arrival_role == RoleLocal;
      cand_read_dest_q      <= lookup_hdr_i.group;
      cand_read_draw_q      <= slot_usable && slot_hit_q;
      cand_read_draw_idx_q  <= slot_idx_q;
      cand_read_draw_port_q <= slot_port_q;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate 2, passing ports
  // --------------------------------------------------------------------------
  logic                   glob_pass_any;
  logic  [         P-1:0] glob_pass;
  logic  [         P-1:0] glob_below;
  logic  [         P-1:0] glob_upper;
  logic  [         P-1:0] glob_first;
  logic  [  PortIdxW-1:0] glob_pick;
  logic  [  PortIdxW-1:0] glob_next_q;
  logic  [GroupWidth-1:0] glob_far;
  role_e                  glob_role;
  logic                   cand_ok       [2];

  for (genvar p = 0; p < P; p++) begin : g_glob
    assign glob_pass[p] = glob_ok_q[p] && class_awake_i[glob_class_q[p]];
  end

  // Round robin from the port after the last one offered. Both searches run
  // side by side and the pick selects the far group and role one-hot, so no
  // encoded index sits on the path to the candidate registers.
  assign glob_pass_any = |glob_pass;
  assign glob_below    = (P'(1) << glob_next_q) - P'(1);
  assign glob_upper    = glob_pass & ~glob_below;
  assign glob_first    = |glob_upper ? first_one(glob_upper) : first_one(glob_pass);
  assign glob_pick     = encode(glob_first);

  always_comb begin
    glob_far  = '0;
    glob_role = RoleUnused;
    for (int unsigned p = 0; p < P; p++) begin
      glob_far  = glob_far | (glob_first[p] ? port_cfg_i[p].far_group : '0);
      glob_role = role_e'(glob_role | (glob_first[p] ? port_cfg_i[p].role : RoleUnused));
    end
  end

  // The pointer moves by an increment of the pick. Yosys takes a pointer
  // loaded from an encoded one-hot for a state machine, and its extraction
  // over 64 control inputs does not finish.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      glob_next_q <= PortIdxW'(Port % P);
    end else if (read_valid_i && cand_ok[1]) begin
      glob_next_q <= 32'(glob_pick) == P - 1 ? '0 : glob_pick + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate checks
  // --------------------------------------------------------------------------
  logic  [    ClassW-1:0] draw_class;
  logic                   cand_found  [2];
  logic  [ PortWidth-1:0] cand_port   [2];
  logic  [GroupWidth-1:0] cand_inter  [2];
  role_e                  cand_role   [2];
  logic  [  LevelWidth:0] cand_level  [2];
  logic                   cand_valid_q[2];
  logic  [ PortWidth-1:0] cand_port_q [2];
  logic  [   VcWidth-1:0] cand_vc_q   [2];
  logic  [GroupWidth-1:0] cand_inter_q[2];

  assign draw_class = offset_class(cand_read_dest_q, cand_inter[0]);

  // The row index is the first hop's group offset, so its low bits give
  // the class of the global link that leaves this group toward I.
  assign cand_found[0] = cand_read_draw_q && class_awake_i[ClassW'(cand_read_draw_idx_q)] &&
                         class_awake_i[draw_class] && cand_inter[0] != cand_read_dest_q;
  assign cand_port[0] = cand_read_draw_port_q;
  assign cand_inter[0] = index_group(own_group_i, cand_read_draw_idx_q);

  assign cand_found[1] = glob_pass_any;
  assign cand_port[1] = PortWidth'(glob_pick);
  assign cand_inter[1] = glob_far;

  assign cand_role[0] = 32'(cand_port[0]) >= P ? RoleUnused :
                        port_cfg_i[cand_port[0][PortIdxW-1:0]].role;
  assign cand_role[1] = glob_role;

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

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (GlobalSlots == (1 << $clog2(GlobalSlots)))
    else $fatal(1, "elh_route_cand: offset classes must be a power of two");
  end

  a_fill_empty_slot :
  assert property (@(posedge clk) disable iff (!rst_n) slot_fill |-> !slot_q);
  a_slot_current :
  assert property (@(posedge clk) disable iff (!rst_n) slot_q |-> slot_copy_q == active_i);
  a_glob_next_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(glob_next_q) < P);
  a_glob_one_pick :
  assert property (@(posedge clk) disable iff (!rst_n) cand_found[1] |-> $onehot(glob_first));
  a_glob_pick_passes :
  assert property (@(posedge clk) disable iff (!rst_n) cand_found[1] |-> glob_pass[glob_pick]);
  a_glob_far_of_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_found[1] |-> glob_far == port_cfg_i[glob_pick].far_group &&
                      glob_role == port_cfg_i[glob_pick].role);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
