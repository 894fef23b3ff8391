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
    input  logic                 [                   P-1:0] awake_i,
    input  logic                 [elh_pkg::GlobalSlots-1:0] class_awake_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output elh_pkg::cand_t                                  cand_o         [2],
    output logic                                            eligible_o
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

    logic active_free;

    assign active_free = !sweep_q && !lookup_uses[active_q] &&
                         !(group_read && group_read_copy == active_q) && !copy_read;

    elh_route_cand #(
        .Cfg (Cfg),
        .Port(Port)
    ) u_cand (
        .clk            (clk),
        .rst_n          (rst_n),
        .own_group_i    (own_i.own_group),
        .port_cfg_i     (port_cfg_i),
        .awake_i        (awake_i),
        .class_awake_i  (class_awake_i),
        .lookup_valid_i (lookup_valid_i),
        .lookup_hdr_i   (lookup_hdr_i),
        .lookup_vc_i    (lookup_vc_i),
        .read_valid_i   (read_valid_q),
        .read_vc_i      (read_vc_q),
        .result_valid_i (result_valid_q),
        .swap_i         (tbl_swap_i && !sweep_q),
        .active_i       (active_q),
        .active_free_i  (active_free),
        .active_rdata_i (ram_rdata[active_q]),
        .prefetch_read_o(prefetch_read),
        .prefetch_idx_o (prefetch_idx),
        .cand_o         (cand_o),
        .eligible_o     (eligible_o)
    );

  end else begin : g_minimal_only

    assign prefetch_read = 1'b0;
    assign prefetch_idx  = '0;
    assign cand_o[0]     = '0;
    assign cand_o[1]     = '0;
    assign eligible_o    = 1'b0;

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
  // The minimal route keeps the class and never lowers the level
  a_min_vc_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_valid_o && !min_level_err_o |->
        min_vc_o[VcWidth-1] == result_vc_q[VcWidth-1] &&
        min_vc_o[LevelWidth-1:0] >= result_vc_q[LevelWidth-1:0]);
  a_response_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(table_read_q && flop_read_q));

  if (Cfg.en_nonminimal) begin : g_nonmin_assert
    // A prefetch never takes the port from another user.
    a_prefetch_lowest :
    assert property (@(posedge clk) disable iff (!rst_n)
        prefetch_read |-> !sweep_q && !lookup_uses[active_q] && !copy_read &&
                          !(group_read && group_read_copy == active_q));
    for (genvar k = 0; k < 2; k++) begin : g_cand
      a_cand_with_result :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_o[k].valid |-> min_valid_o && 32'(cand_o[k].port) < P);
      a_cand_class_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_o[k].valid |-> cand_o[k].vc[VcWidth-1] == result_vc_q[VcWidth-1]);
      a_cand_level_kept :
      assert property (@(posedge clk) disable iff (!rst_n)
          cand_o[k].valid |-> cand_o[k].vc[LevelWidth-1:0] >= result_vc_q[LevelWidth-1:0]);
    end
  end else begin : g_minimal_only_assert
    a_no_cand :
    assert property (@(posedge clk) disable iff (!rst_n) !cand_o[0].valid && !cand_o[1].valid);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
