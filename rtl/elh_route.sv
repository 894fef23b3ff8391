// ============================================================================
// elh_route.sv : route tables, minimal and non-minimal candidates
// ============================================================================

module elh_route #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    /* verilator lint_off UNUSEDPARAM */
    // Only the non-minimal candidates depend on it, and they can be left out.
    parameter  int unsigned   Port      = 0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned   P         = Cfg.num_ports,
    localparam int unsigned   GroupRows = Cfg.num_groups - 1,
    localparam int unsigned   GroupIdxW = GroupRows > 1 ? $clog2(GroupRows) : 1
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  elh_pkg::own_cfg_t                               own_i,
    input  elh_pkg::port_cfg_t                              port_cfg_i     [P],
    input  elh_pkg::tbl_wr_t                                tbl_wr_i,
    input  logic                                            tbl_swap_i,
    input  elh_pkg::tbl_rd_req_t                            tbl_rd_req_i,
    output elh_pkg::tbl_rd_rsp_t                            tbl_rd_rsp_o,
    output logic                                            copy_busy_o,
    output logic                                            sweep_busy_o,
    input  logic                                            lookup_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The reserved bit steers no route, the ordered bit only the non-minimal
    // candidates, and the class is taken from the header.
    input  elh_pkg::hdr_t                                   lookup_hdr_i,
    input  logic                 [    elh_pkg::VcWidth-1:0] lookup_vc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            min_valid_o,
    output logic                 [  elh_pkg::PortWidth-1:0] min_port_o,
    output logic                 [    elh_pkg::VcWidth-1:0] min_vc_o,
    output logic                                            min_miss_o,
    output logic                                            min_level_err_o,
    output logic                                            min_nonmin_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the non-minimal candidates, which a build can leave out.
    input  elh_pkg::status_t                                status_i       [P],
    input  logic                 [elh_pkg::GlobalSlots-1:0] class_awake_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output elh_pkg::cand_t                                  cand_o         [2]
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned Groups = Cfg.num_groups;
  localparam int unsigned Routers = Cfg.routers_per_group;
  localparam int unsigned Endpoints = Cfg.endpoints_per_router;
  localparam int unsigned RouterIdxW = Routers > 1 ? $clog2(Routers) : 1;
  localparam int unsigned EndpointIdxW = Endpoints > 1 ? $clog2(Endpoints) : 1;
  localparam int unsigned SumW = GroupWidth + 2;

  typedef enum logic [1:0] {
    KindGroup    = 2'd0,
    KindRouter   = 2'd1,
    KindEndpoint = 2'd2,
    KindNone     = 2'd3
  } kind_e;

  // --------------------------------------------------------------------------
  // Active selection and sweep
  // --------------------------------------------------------------------------
  logic                 active_q;
  logic                 sweep_q;
  logic [GroupIdxW-1:0] sweep_idx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      sweep_q     <= 1'b1;
      sweep_idx_q <= '0;
    end else begin
      if (tbl_swap_i && !sweep_q) begin
        active_q <= !active_q;
      end
      if (sweep_q) begin
        if (32'(sweep_idx_q) == GroupRows - 1) begin
          sweep_q <= 1'b0;
        end else begin
          sweep_idx_q <= sweep_idx_q + 1'b1;
        end
      end
    end
  end

  assign sweep_busy_o = sweep_q;

  // --------------------------------------------------------------------------
  // Router and endpoint tables
  // --------------------------------------------------------------------------
  entry_t router_q[2][Routers];
  entry_t endpoint_q[2][Endpoints];

  logic flop_write;
  assign flop_write = tbl_wr_i.valid && !sweep_q;

  // A swap copies the new active copy over the new shadow in the same edge,
  // so only the group table needs the background copy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < 2; c++) begin
        for (int unsigned r = 0; r < Routers; r++) begin
          router_q[c][r] <= '0;
        end
        for (int unsigned e = 0; e < Endpoints; e++) begin
          endpoint_q[c][e] <= '0;
        end
      end
    end else if (tbl_swap_i && !sweep_q) begin
      router_q[active_q]   <= router_q[!active_q];
      endpoint_q[active_q] <= endpoint_q[!active_q];
    end else if (flop_write) begin
      if (tbl_wr_i.tbl == TableRouter && 32'(tbl_wr_i.index) < Routers) begin
        router_q[!active_q][RouterIdxW'(tbl_wr_i.index)] <= tbl_wr_i.entry;
      end
      if (tbl_wr_i.tbl == TableEndpoint && 32'(tbl_wr_i.index) < Endpoints) begin
        endpoint_q[!active_q][EndpointIdxW'(tbl_wr_i.index)] <= tbl_wr_i.entry;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lookup, first stage
  // --------------------------------------------------------------------------
  // The active copy is sampled here once and carried with the lookup.
  logic   [GroupWidth-1:0] target_group;
  logic                    nonmin_kept;
  logic   [      SumW-1:0] group_offset;
  logic   [      SumW-1:0] group_index;
  kind_e                   kind;
  entry_t                  flop_entry;

  assign nonmin_kept  = lookup_hdr_i.nonmin && (lookup_hdr_i.inter_group != own_i.own_group);
  assign target_group = nonmin_kept ? lookup_hdr_i.inter_group : lookup_hdr_i.group;
  assign group_offset = SumW'(target_group) - SumW'(own_i.own_group) - SumW'(1);
  assign group_index  = group_offset[SumW-1] ? group_offset + SumW'(Groups) : group_offset;

  always_comb begin
    if (target_group != own_i.own_group) begin
      kind = group_index < SumW'(GroupRows) ? KindGroup : KindNone;
    end else if (lookup_hdr_i.router != own_i.own_router) begin
      kind = KindRouter;
    end else begin
      kind = KindEndpoint;
    end
  end

  always_comb begin
    flop_entry = '0;
    if (kind == KindRouter && 32'(lookup_hdr_i.router) < Routers) begin
      flop_entry = router_q[active_q][RouterIdxW'(lookup_hdr_i.router)];
    end
    if (kind == KindEndpoint && 32'(lookup_hdr_i.endpoint) < Endpoints) begin
      flop_entry = endpoint_q[active_q][EndpointIdxW'(lookup_hdr_i.endpoint)];
    end
  end

  logic                   read_valid_q;
  logic                   read_copy_q;
  logic   [GroupIdxW-1:0] read_idx_q;
  kind_e                  read_kind_q;
  entry_t                 read_entry_q;
  logic                   read_nonmin_q;
  logic   [  VcWidth-1:0] read_vc_q;
  logic                   result_valid_q;
  logic                   result_copy_q;
  kind_e                  result_kind_q;
  entry_t                 result_entry_q;
  logic                   result_nonmin_q;
  logic   [  VcWidth-1:0] result_vc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q   <= 1'b0;
      result_valid_q <= 1'b0;
    end else begin
      read_valid_q   <= lookup_valid_i;
      result_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_valid_i) begin
      read_copy_q   <= active_q;
      read_idx_q    <= GroupIdxW'(group_index);
      read_kind_q   <= kind;
      read_entry_q  <= flop_entry;
      read_nonmin_q <= nonmin_kept;
      read_vc_q     <= {lookup_hdr_i.tclass, lookup_vc_i[LevelWidth-1:0]};
    end
    if (read_valid_q) begin
      result_copy_q   <= read_copy_q;
      result_kind_q   <= read_kind_q;
      result_entry_q  <= read_entry_q;
      result_nonmin_q <= read_nonmin_q;
      result_vc_q     <= read_vc_q;
    end
  end

  // --------------------------------------------------------------------------
  // Group table copies
  // --------------------------------------------------------------------------
  // Port users in order of priority: sweep, lookup read, table write (shadow),
  // copy write (shadow), table read, copy read (active), prefetch (active).
  logic                   lookup_read;
  logic   [          1:0] lookup_uses;
  logic   [          1:0] ram_req;
  logic   [          1:0] ram_we;
  logic   [GroupIdxW-1:0] ram_addr    [2];
  entry_t                 ram_wdata   [2];
  entry_t                 ram_rdata   [2];
  logic   [          1:0] ram_awake;

  assign lookup_read = read_valid_q && read_kind_q == KindGroup;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    assign lookup_uses[c] = lookup_read && read_copy_q == 1'(c);

    elh_ram_1p #(
        .Depth(GroupRows),
        .Width(EntryWidth)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .shutdown_i(1'b0),
        .awake_o   (ram_awake[c]),
        .req_i     (ram_req[c]),
        .we_i      (ram_we[c]),
        .addr_i    (ram_addr[c]),
        .wdata_i   (ram_wdata[c]),
        .rdata_o   (ram_rdata[c])
    );
  end

  // --------------------------------------------------------------------------
  // Background copy and table read
  // --------------------------------------------------------------------------
  logic                        copy_q;
  logic        [GroupIdxW-1:0] copy_idx_q;
  logic                        copy_read_done_q;
  logic                        copy_write_q;
  logic        [GroupIdxW-1:0] copy_write_idx_q;
  logic                        read_pending_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid bit is kept as read_pending_q.
  tbl_rd_req_t                 read_req_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        table_read_q;
  logic                        table_read_copy_q;
  logic                        flop_read_q;
  entry_t                      flop_read_entry_q;

  logic                        shadow_copy;
  logic                        group_write;
  logic                        copy_read;
  logic                        group_read;
  logic                        group_read_copy;
  logic                        group_read_free;
  logic                        prefetch_read;
  logic        [GroupIdxW-1:0] prefetch_idx;

  assign shadow_copy = !active_q;
  assign group_write = tbl_wr_i.valid && !sweep_q && tbl_wr_i.tbl == TableGroup &&
                       32'(tbl_wr_i.index) < GroupRows;

  assign group_read_copy = read_req_q.active ? active_q : shadow_copy;
  assign group_read_free = !lookup_uses[group_read_copy] &&
                           !(group_read_copy == shadow_copy && (group_write || copy_write_q));
  assign group_read = read_pending_q && read_req_q.tbl == TableGroup && group_read_free;
  assign copy_read  = copy_q && !copy_read_done_q && !lookup_uses[active_q] &&
                      !(group_read && group_read_copy == active_q);

  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      ram_req[c]   = 1'b0;
      ram_we[c]    = 1'b0;
      ram_addr[c]  = read_idx_q;
      ram_wdata[c] = '0;
      if (sweep_q) begin
        ram_req[c]  = 1'b1;
        ram_we[c]   = 1'b1;
        ram_addr[c] = sweep_idx_q;
      end else if (lookup_uses[c]) begin
        ram_req[c] = 1'b1;
      end else if (group_write && shadow_copy == 1'(c)) begin
        ram_req[c]   = 1'b1;
        ram_we[c]    = 1'b1;
        ram_addr[c]  = GroupIdxW'(tbl_wr_i.index);
        ram_wdata[c] = tbl_wr_i.entry;
      end else if (copy_write_q && shadow_copy == 1'(c)) begin
        ram_req[c]   = 1'b1;
        ram_we[c]    = 1'b1;
        ram_addr[c]  = copy_write_idx_q;
        ram_wdata[c] = ram_rdata[active_q];
      end else if (group_read && group_read_copy == 1'(c)) begin
        ram_req[c]  = 1'b1;
        ram_addr[c] = GroupIdxW'(read_req_q.index);
      end else if (copy_read && active_q == 1'(c)) begin
        ram_req[c]  = 1'b1;
        ram_addr[c] = copy_idx_q;
      end else if (prefetch_read && active_q == 1'(c)) begin
        ram_req[c]  = 1'b1;
        ram_addr[c] = prefetch_idx;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_q           <= 1'b0;
      copy_idx_q       <= '0;
      copy_read_done_q <= 1'b0;
      copy_write_q     <= 1'b0;
      copy_write_idx_q <= '0;
    end else begin
      copy_write_q     <= copy_read;
      copy_write_idx_q <= copy_idx_q;
      if (tbl_swap_i && !sweep_q) begin
        copy_q           <= 1'b1;
        copy_idx_q       <= '0;
        copy_read_done_q <= 1'b0;
      end else begin
        if (copy_read) begin
          if (32'(copy_idx_q) == GroupRows - 1) begin
            copy_read_done_q <= 1'b1;
          end else begin
            copy_idx_q <= copy_idx_q + 1'b1;
          end
        end
        if (copy_write_q && copy_read_done_q) begin
          copy_q <= 1'b0;
        end
      end
    end
  end

  assign copy_busy_o = copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending_q    <= 1'b0;
      read_req_q        <= '0;
      table_read_q      <= 1'b0;
      table_read_copy_q <= 1'b0;
      flop_read_q       <= 1'b0;
      flop_read_entry_q <= '0;
    end else begin
      table_read_q      <= group_read;
      table_read_copy_q <= group_read_copy;
      flop_read_q       <= 1'b0;
      if (tbl_rd_req_i.valid) begin
        read_pending_q <= 1'b1;
        read_req_q     <= tbl_rd_req_i;
      end else if (read_pending_q) begin
        if (read_req_q.tbl != TableGroup) begin
          read_pending_q    <= 1'b0;
          flop_read_q       <= 1'b1;
          flop_read_entry_q <= '0;
          if (read_req_q.tbl == TableRouter && 32'(read_req_q.index) < Routers) begin
            flop_read_entry_q <= router_q[read_req_q.active ? active_q : shadow_copy]
                                         [RouterIdxW'(read_req_q.index)];
          end
          if (read_req_q.tbl == TableEndpoint && 32'(read_req_q.index) < Endpoints) begin
            flop_read_entry_q <= endpoint_q[read_req_q.active ? active_q : shadow_copy]
                                           [EndpointIdxW'(read_req_q.index)];
          end
        end else if (group_read) begin
          read_pending_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    tbl_rd_rsp_o = '0;
    if (table_read_q) begin
      tbl_rd_rsp_o.valid = 1'b1;
      tbl_rd_rsp_o.entry = ram_rdata[table_read_copy_q];
    end else if (flop_read_q) begin
      tbl_rd_rsp_o.valid = 1'b1;
      tbl_rd_rsp_o.entry = flop_read_entry_q;
    end
  end

  // --------------------------------------------------------------------------
  // Minimal candidate
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // The reserved bit of an entry has no meaning.
  entry_t                entry;
  /* verilator lint_on UNUSEDSIGNAL */
  role_e                 out_role;
  logic   [LevelWidth:0] out_level;
  logic                  port_bad;

  always_comb begin
    case (result_kind_q)
      KindGroup: entry = ram_rdata[result_copy_q];
      KindNone:  entry = '0;
      default:   entry = result_entry_q;
    endcase
  end

  assign port_bad = 32'(entry.port) >= P;
  assign out_role = port_bad ? RoleUnused : port_cfg_i[entry.port[$clog2(P)-1:0]].role;
  assign out_level = (LevelWidth + 1)'(result_vc_q[LevelWidth-1:0]) +
                     (LevelWidth + 1)'(out_role == RoleGlobal);

  assign min_valid_o = result_valid_q;
  assign min_port_o = entry.port;
  assign min_miss_o = !entry.valid || out_role == RoleUnused;
  assign min_level_err_o = out_level[LevelWidth];
  assign min_vc_o = {result_vc_q[VcWidth-1], out_level[LevelWidth-1:0]};
  assign min_nonmin_o = result_nonmin_q;

  // --------------------------------------------------------------------------
  // Non-minimal candidates
  // --------------------------------------------------------------------------
  if (Cfg.en_nonminimal) begin : g_nonmin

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

    // ------------------------------------------------------------------------
    // Random source
    // ------------------------------------------------------------------------
    logic [LfsrW-1:0] lfsr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lfsr_q <= LfsrSeed;
      end else begin
        lfsr_q <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LfsrTaps : '0);
      end
    end

    // ------------------------------------------------------------------------
    // Eligibility
    // ------------------------------------------------------------------------
    role_e arrival_role;
    logic  eligible;
    logic  take;

    assign arrival_role = port_cfg_i[Port].role;
    assign eligible = lookup_vc_i[LevelWidth-1:0] == '0 && !lookup_hdr_i.nonmin &&
                      !lookup_hdr_i.ordered && lookup_hdr_i.group != own_i.own_group &&
                      (arrival_role == RoleEndpoint || arrival_role == RoleLocal);
    assign take = lookup_valid_i && eligible;

    // ------------------------------------------------------------------------
    // Candidate 1, prefetched group-table entry
    // ------------------------------------------------------------------------
    logic                 fetch_q;
    logic                 fetch_copy_q;
    logic [GroupIdxW-1:0] fetch_idx_q;
    logic                 slot_q;
    logic                 slot_copy_q;
    logic [GroupIdxW-1:0] slot_idx_q;
    logic                 slot_hit_q;
    logic [PortWidth-1:0] slot_port_q;
    logic                 slot_usable;
    logic                 active_free;
    logic                 slot_fill;
    logic                 swap;

    assign swap = tbl_swap_i && !sweep_q;
    assign active_free = !sweep_q && !lookup_uses[active_q] &&
                         !(group_read && group_read_copy == active_q) && !copy_read;
    assign prefetch_idx = lfsr_q[GroupIdxW-1:0];
    assign prefetch_read = !slot_q && !fetch_q && active_free && 32'(prefetch_idx) < GroupRows;
    assign slot_fill = fetch_q && fetch_copy_q == active_q && !swap;
    assign slot_usable = slot_q && slot_copy_q == active_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fetch_q <= 1'b0;
        slot_q  <= 1'b0;
      end else begin
        fetch_q <= prefetch_read;
        if (swap || (take && slot_usable)) begin
          slot_q <= 1'b0;
        end else if (slot_fill) begin
          slot_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (prefetch_read) begin
        fetch_copy_q <= active_q;
        fetch_idx_q  <= prefetch_idx;
      end
      if (slot_fill) begin
        slot_copy_q <= fetch_copy_q;
        slot_idx_q  <= fetch_idx_q;
        slot_hit_q  <= ram_rdata[fetch_copy_q].valid;
        slot_port_q <= ram_rdata[fetch_copy_q].port;
      end
    end

    // ------------------------------------------------------------------------
    // Candidate 2, global port state
    // ------------------------------------------------------------------------
    // Only the packet-independent part is kept per port. The far group is a
    // configuration register and is read where it is.
    logic [P-1:0] glob_ok_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        glob_ok_q <= '0;
      end else begin
        for (int unsigned p = 0; p < P; p++) begin
          glob_ok_q[p] <= port_cfg_i[p].role == RoleGlobal && status_i[p].sleep == SleepAwake &&
                          !status_i[p].shed && 32'(port_cfg_i[p].far_group) < Groups;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Read stage
    // ------------------------------------------------------------------------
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

    // ------------------------------------------------------------------------
    // Candidate 2, passing ports
    // ------------------------------------------------------------------------
    logic [  ClassW-1:0] glob_class  [P];
    logic [       P-1:0] glob_pass;
    logic [       P-1:0] glob_below;
    logic [       P-1:0] glob_upper;
    logic [       P-1:0] glob_search;
    logic [       P-1:0] glob_first;
    logic [PortIdxW-1:0] glob_pick;
    logic [PortIdxW-1:0] glob_next_q;
    logic                cand_ok     [2];

    for (genvar p = 0; p < P; p++) begin : g_glob
      assign glob_class[p] = offset_class(cand_read_dest_q, port_cfg_i[p].far_group);
      assign glob_pass[p]  = glob_ok_q[p] && class_awake_i[glob_class[p]] &&
                             port_cfg_i[p].far_group != cand_read_dest_q;
    end

    // Round robin from the port after the last one offered
    assign glob_below  = (P'(1) << glob_next_q) - P'(1);
    assign glob_upper  = glob_pass & ~glob_below;
    assign glob_search = |glob_upper ? glob_upper : glob_pass;
    assign glob_first  = glob_search & (~glob_search + P'(1));

    always_comb begin
      glob_pick = '0;
      for (int unsigned p = 0; p < P; p++) begin
        if (glob_first[p]) begin
          glob_pick = glob_pick | PortIdxW'(p);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        glob_next_q <= PortIdxW'(Port % P);
      end else if (read_valid_q && cand_ok[1]) begin
        glob_next_q <= 32'(glob_pick) == P - 1 ? '0 : glob_pick + 1'b1;
      end
    end

    // ------------------------------------------------------------------------
    // Candidate checks
    // ------------------------------------------------------------------------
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
    assign cand_inter[0] = index_group(own_i.own_group, cand_read_draw_idx_q);

    assign cand_found[1] = |glob_pass;
    assign cand_port[1] = PortWidth'(glob_pick);
    assign cand_inter[1] = port_cfg_i[glob_pick].far_group;

    for (genvar k = 0; k < 2; k++) begin : g_check
      assign cand_role[k] = 32'(cand_port[k]) >= P ? RoleUnused :
                            port_cfg_i[cand_port[k][PortIdxW-1:0]].role;
      assign cand_level[k] = (LevelWidth + 1)'(read_vc_q[LevelWidth-1:0]) +
                             (LevelWidth + 1)'(cand_role[k] == RoleGlobal) +
                             (LevelWidth + 1)'(cand_read_local_q && cand_role[k] == RoleLocal);
      assign cand_ok[k] = cand_read_eligible_q && cand_found[k] && cand_role[k] != RoleUnused &&
                          !cand_level[k][LevelWidth];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cand_valid_q[k] <= 1'b0;
        end else if (read_valid_q) begin
          cand_valid_q[k] <= cand_ok[k];
        end
      end

      always_ff @(posedge clk) begin
        if (read_valid_q) begin
          cand_port_q[k]  <= cand_port[k];
          cand_vc_q[k]    <= {read_vc_q[VcWidth-1], cand_level[k][LevelWidth-1:0]};
          cand_inter_q[k] <= cand_inter[k];
        end
      end

      always_comb begin
        cand_o[k].valid       = cand_valid_q[k] && result_valid_q;
        cand_o[k].port        = cand_port_q[k];
        cand_o[k].vc          = cand_vc_q[k];
        cand_o[k].inter_group = cand_inter_q[k];
      end
    end

  end else begin : g_minimal_only

    assign prefetch_read = 1'b0;
    assign prefetch_idx  = '0;
    assign cand_o[0]     = '0;
    assign cand_o[1]     = '0;

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Groups >= 2 && Groups <= (1 << GroupWidth))
    else $fatal(1, "elh_route: group count out of range");
    assert (Routers <= (1 << RouterWidth) && Endpoints <= (1 << EndpointWidth))
    else $fatal(1, "elh_route: table size above the header field");
    assert (GlobalSlots == (1 << $clog2(GlobalSlots)))
    else $fatal(1, "elh_route: offset classes must be a power of two");
  end

  a_awake :
  assert property (@(posedge clk) disable iff (!rst_n) ram_awake == 2'b11);
  a_swap_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_swap_i |-> !copy_q && !sweep_q);
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_i.valid |-> !copy_q && !sweep_q);
  a_write_not_swap :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr_i.valid && tbl_swap_i));
  a_lookup_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_i |-> !sweep_q);
  a_read_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_req_i.valid |-> !read_pending_q);
  // The shadow copy is never read by a lookup while it is being written.
  a_shadow_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (group_write || copy_write_q) |-> !lookup_uses[shadow_copy]);
  a_copy_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_write_q |-> copy_q && !lookup_uses[shadow_copy]);
  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_read_q && flop_read_q));

  if (Cfg.en_nonminimal) begin : g_nonmin_assert
    // A prefetch never takes the port from another user.
    a_prefetch_lowest :
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_read |-> !sweep_q && !lookup_uses[active_q] && !copy_read &&
                          !(group_read && group_read_copy == active_q));
    a_slot_current :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_nonmin.slot_q |-> g_nonmin.slot_copy_q == active_q);
    a_glob_next_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(g_nonmin.glob_next_q) < P);
    a_glob_one_pick :
    assert property (@(posedge clk) disable iff (!rst_n) g_nonmin.cand_found[1] |-> $onehot(
        g_nonmin.glob_first
    ));
    a_glob_pick_passes :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_nonmin.cand_found[1] |-> g_nonmin.glob_pass[g_nonmin.glob_pick]);
    for (genvar k = 0; k < 2; k++) begin : g_cand
      a_cand_with_result :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_o[k].valid |-> min_valid_o && 32'(cand_o[k].port) < P);
      a_cand_class_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_o[k].valid |-> cand_o[k].vc[VcWidth-1] == result_vc_q[VcWidth-1]);
    end
  end else begin : g_minimal_only_assert
    a_no_cand :
    assert property (@(posedge clk) disable iff (!rst_n) !cand_o[0].valid && !cand_o[1].valid);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
