// ============================================================================
// elh_in_port.sv : input port with SECDED buffer and scheduler
// ============================================================================

module elh_in_port #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           flit_t  = elh_pkg::flit_default_t,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    parameter  int unsigned   Port    = 0,
    localparam int unsigned   P       = Cfg.num_ports,
    localparam int unsigned   T       = Cfg.tiles_per_side
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            in_valid_i,
    output logic                                            in_ready_o,
    input  flit_t                                           in_flit_i,
    output elh_pkg::crd_t                                   crd_o,
    input  elh_pkg::own_cfg_t                               own_i,
    input  elh_pkg::port_cfg_t                              port_cfg_i   [P],
    input  elh_pkg::tbl_wr_t                                tbl_wr_i,
    input  logic                                            tbl_swap_i,
    input  elh_pkg::tbl_rd_req_t                            tbl_rd_req_i,
    output elh_pkg::tbl_rd_rsp_t                            tbl_rd_rsp_o,
    output logic                                            copy_busy_o,
    output logic                                            sweep_busy_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read only by the adaptive stage and the candidates, which a build
    // without non-minimal routing leaves out, and of the power settings only
    // the bank margin is used here.
    input  elh_pkg::port_cost_t                             cost_i       [P],
    input  elh_pkg::pwr_cfg_t                               pwr_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [elh_pkg::GlobalSlots-1:0] class_awake_i,
    output logic                 [   elh_pkg::NumBanks-1:0] bank_awake_o,
    output elh_pkg::sel_t                                   sel_o,
    output logic                                            restore_o,
    output logic                                            row_valid_o,
    output iflit_t                                          row_flit_o,
    input  elh_pkg::crd_t                                   row_crd_i    [T],
    output elh_pkg::in_event_t                              event_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------
  localparam int unsigned DataW = $bits(flit_t) - VcWidth - 3;
  localparam int unsigned BankDepth = Cfg.bank_depth;
  localparam int unsigned BufDepth = in_buf_depth(Cfg.bank_depth);
  localparam int unsigned BankW = $clog2(NumBanks);
  localparam int unsigned AddrW = BankDepth > 1 ? $clog2(BankDepth) : 1;
  localparam int unsigned WordW = DataW + 1 + secded_check_bits(DataW + 1);
  localparam int unsigned ColW = T > 1 ? $clog2(T) : 1;
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned EccAddrW = $bits(event_o.ecc_addr);
  localparam int unsigned FreeW = $clog2(BankDepth + 1);
  localparam int unsigned BankWakeCycles = 16;

  typedef struct packed {
    logic [BankW-1:0] bank;
    logic [AddrW-1:0] addr;
  } ptr_t;

  // Route result and the header fields needed to rebuild the header, kept in
  // the route RAM beside each bank
  typedef struct packed {
    logic [PortWidth-1:0]     port;
    logic [VcWidth-1:0]       vc;
    logic                     nonmin;
    logic [GroupWidth-1:0]    inter_group;
    logic                     ordered;
    logic [GroupWidth-1:0]    group;
    logic [RouterWidth-1:0]   router;
    logic [EndpointWidth-1:0] endpoint;
  } route_t;

  // A route RAM of 96 entries or a little fewer is padded to 128 by 64, the
  // shape of one fakeram7_128x64, so the wrapper places that macro instead of
  // 3,840 flops per bank.
  localparam int unsigned RouteBits = $bits(route_t);
  localparam bit RoutePadded = BankDepth > 64 && BankDepth <= 128 && RouteBits <= 64;
  localparam int unsigned RouteDepth = RoutePadded ? 128 : BankDepth;
  localparam int unsigned RouteWidth = RoutePadded ? 64 : RouteBits;
  localparam int unsigned RouteAddrW = $clog2(RouteDepth);

  // Queue head as the scheduler sees it, also kept in flops for every entry
  typedef struct packed {
    logic                first;
    logic                last;
    logic                miss;
    logic                bad;
    logic [ColW-1:0]     col;
    logic [AgeWidth-1:0] age;
  } front_t;

  // --------------------------------------------------------------------------
  // Ingress register
  // --------------------------------------------------------------------------
  logic                 ready_q;
  logic                 accept;
  logic                 ingress_valid_q;
  flit_t                ingress_flit_q;
  logic  [AgeWidth-1:0] age_q;

  assign accept     = in_valid_i && ready_q;
  assign in_ready_o = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q         <= 1'b0;
      ingress_valid_q <= 1'b0;
      age_q           <= '0;
    end else begin
      ready_q         <= !sweep_busy_o;
      ingress_valid_q <= accept;
      age_q           <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      ingress_flit_q <= in_flit_i;
    end
  end

  // --------------------------------------------------------------------------
  // Check, table index, encode, bank choice
  // --------------------------------------------------------------------------
  hdr_t                ingress_hdr;
  logic [ VcWidth-1:0] ingress_vc;
  logic [  NumVcs-1:0] link_ok;
  logic                place_ok;
  logic                store;
  logic                drop;
  logic                store_tail;
  logic                store_poison;
  logic                drop_malformed;
  logic                drop_headless;
  logic                drop_overlong;
  logic                drop_no_credit;
  logic [   BankW-1:0] alloc_bank;
  logic [   AddrW-1:0] alloc_addr;
  logic [   WordW-1:0] store_word;
  logic [NumBanks-1:0] bank_usable;
  logic [NumBanks-1:0] bank_avoid;
  logic [NumBanks-1:0] bank_avoid_queued;
  logic [NumBanks-1:0] bank_avoid_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bank power slice, which a build without sleep leaves out.
  logic [   FreeW-1:0] bank_free         [NumBanks];
  /* verilator lint_on UNUSEDSIGNAL */

  assign ingress_hdr = hdr_t'(ingress_flit_q.data[HdrWidth-1:0]);
  assign ingress_vc  = ingress_flit_q.vc;

  elh_in_check #(
      .Cfg(Cfg)
  ) u_check (
      .clk             (clk),
      .rst_n           (rst_n),
      .valid_i         (ingress_valid_q),
      .vc_i            (ingress_vc),
      .head_i          (ingress_flit_q.head),
      .tail_i          (ingress_flit_q.tail),
      .poison_i        (ingress_flit_q.poison),
      .hdr_i           (ingress_hdr),
      .role_i          (port_cfg_i[Port].role),
      .credit_ok_i     (link_ok),
      .place_ok_i      (place_ok),
      .store_o         (store),
      .drop_o          (drop),
      .tail_o          (store_tail),
      .poison_o        (store_poison),
      .drop_malformed_o(drop_malformed),
      .drop_headless_o (drop_headless),
      .drop_overlong_o (drop_overlong),
      .drop_no_credit_o(drop_no_credit)
  );

  elh_secded_enc #(
      .DataWidth(DataW + 1)
  ) u_encode (
      .data_i({store_poison, ingress_flit_q.data}),
      .code_o(store_word)
  );

  // Pop side of the queues, driven by the scheduler below, and the
  // cut-through of the link stage, which frees its entry in a cycle without
  // a pop
  logic               pop;
  logic [VcWidth-1:0] pop_vc;
  ptr_t               pop_ptr;
  logic               pop_read;
  logic               cut;
  logic               leave;
  logic [VcWidth-1:0] leave_vc;
  ptr_t               leave_ptr;
  logic               link_valid_q;
  ptr_t               link_ptr_q;
  logic [VcWidth-1:0] link_vc_q;

  // A pop and a cut-through never meet, so the early pop picks the entry
  // and the late cut-through only enables the free.
  assign leave     = pop || cut;
  assign leave_vc  = pop ? pop_vc : link_vc_q;
  assign leave_ptr = pop ? pop_ptr : link_ptr_q;

  elh_in_free #(
      .BankDepth(BankDepth)
  ) u_free (
      .clk           (clk),
      .rst_n         (rst_n),
      .usable_i      (bank_usable),
      .avoid_i       (bank_avoid),
      .avoid_queued_i(bank_avoid_queued),
      .avoid_read_i  (bank_avoid_read),
      .alloc_i       (store),
      .place_ok_o    (place_ok),
      .alloc_bank_o  (alloc_bank),
      .alloc_addr_o  (alloc_addr),
      .free_i        (leave),
      .free_bank_i   (leave_ptr.bank),
      .free_addr_i   (leave_ptr.addr),
      .free_count_o  (bank_free)
  );

  // Link credit mirror: stored flits until their entry is freed
  logic [CountW-1:0] link_occupancy[NumVcs];
  logic [CountW-1:0] link_total;

  elh_credit_mirror #(
      .Depth (BufDepth),
      .NumVcs(NumVcs)
  ) u_link_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (store),
      .take_vc_i  (ingress_vc),
      .free_i     (leave),
      .free_vc_i  (leave_vc),
      .ok_o       (link_ok),
      .occupancy_o(link_occupancy),
      .total_o    (link_total)
  );

  elh_in_credit #(
      .Depth(BufDepth)
  ) u_credit_return (
      .clk      (clk),
      .rst_n    (rst_n),
      .drop_i   (drop),
      .drop_vc_i(ingress_vc),
      .free_i   (leave),
      .free_vc_i(leave_vc),
      .crd_o    (crd_o)
  );

  // --------------------------------------------------------------------------
  // Route lookup
  // --------------------------------------------------------------------------
  logic                  route_valid;
  logic  [PortWidth-1:0] route_port;
  logic  [  VcWidth-1:0] route_vc;
  logic                  route_miss;
  logic                  route_level_err;
  logic                  route_nonmin;
  /* verilator lint_off UNUSEDSIGNAL */
  // Left unread in a build without non-minimal routing.
  cand_t                 route_cand      [2];
  logic                  route_eligible;
  /* verilator lint_on UNUSEDSIGNAL */
  logic  [        P-1:0] port_awake;

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      port_awake[p] = cost_i[p].awake;
    end
  end

  elh_route #(
      .Cfg (Cfg),
      .Port(Port)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .own_i          (own_i),
      .port_cfg_i     (port_cfg_i),
      .tbl_wr_i       (tbl_wr_i),
      .tbl_swap_i     (tbl_swap_i),
      .tbl_rd_req_i   (tbl_rd_req_i),
      .tbl_rd_rsp_o   (tbl_rd_rsp_o),
      .copy_busy_o    (copy_busy_o),
      .sweep_busy_o   (sweep_busy_o),
      .lookup_valid_i (store && ingress_flit_q.head),
      .lookup_hdr_i   (ingress_hdr),
      .lookup_vc_i    (ingress_vc),
      .min_valid_o    (route_valid),
      .min_port_o     (route_port),
      .min_vc_o       (route_vc),
      .min_miss_o     (route_miss),
      .min_level_err_o(route_level_err),
      .min_nonmin_o   (route_nonmin),
      .awake_i        (port_awake),
      .class_awake_i  (class_awake_i),
      .cand_o         (route_cand),
      .eligible_o     (route_eligible)
  );

  // --------------------------------------------------------------------------
  // Table read and buffer write stage
  // --------------------------------------------------------------------------
  logic                write_valid_q;
  ptr_t                write_ptr_q;
  logic [   WordW-1:0] write_word_q;
  logic [ VcWidth-1:0] write_vc_q;
  logic                write_head_q;
  logic                write_tail_q;
  logic [AgeWidth-1:0] write_age_q;
  hdr_t                write_hdr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= store;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      write_ptr_q  <= '{bank: alloc_bank, addr: alloc_addr};
      write_word_q <= store_word;
      write_vc_q   <= ingress_vc;
      write_head_q <= ingress_flit_q.head;
      write_tail_q <= store_tail;
      write_age_q  <= age_q;
      write_hdr_q  <= ingress_hdr;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate choice stage
  // --------------------------------------------------------------------------
  logic                  link_head_q;
  logic                  link_tail_q;
  logic   [AgeWidth-1:0] link_age_q;
  logic   [   DataW-1:0] link_data_q;
  logic                  link_poison_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Class and nonmin come from the route result, the reserved bit stays in the
  // stored flit.
  hdr_t                  link_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  route_t                chosen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= write_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      link_ptr_q    <= write_ptr_q;
      link_vc_q     <= write_vc_q;
      link_head_q   <= write_head_q;
      link_tail_q   <= write_tail_q;
      link_age_q    <= write_age_q;
      link_hdr_q    <= write_hdr_q;
      link_data_q   <= write_word_q[DataW-1:0];
      link_poison_q <= write_word_q[DataW];
    end
  end

  logic divert;
  logic pick;

  if (Cfg.en_nonminimal) begin : g_adapt
    elh_adapt #(
        .Cfg (Cfg),
        .Port(Port)
    ) u_adapt (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid_i   (route_valid),
        .ordered_i (link_hdr_q.ordered),
        .eligible_i(route_eligible),
        .min_port_i(route_port),
        .min_bad_i (route_miss || route_level_err),
        .cand_i    (route_cand),
        .cost_i    (cost_i),
        .divert_o  (divert),
        .pick_o    (pick),
        .restore_o (restore_o)
    );
  end else begin : g_minimal
    assign divert = 1'b0;
    assign pick = 1'b0;
    assign restore_o = 1'b0;
  end

  always_comb begin
    chosen             = '0;
    chosen.port        = route_port;
    chosen.vc          = route_vc;
    chosen.nonmin      = route_nonmin;
    chosen.inter_group = link_hdr_q.inter_group;
    chosen.ordered     = link_hdr_q.ordered;
    chosen.group       = link_hdr_q.group;
    chosen.router      = link_hdr_q.router;
    chosen.endpoint    = link_hdr_q.endpoint;
    if (divert) begin
      chosen.port        = route_cand[pick].port;
      chosen.vc          = route_cand[pick].vc;
      chosen.nonmin      = 1'b1;
      chosen.inter_group = route_cand[pick].inter_group;
    end
  end

  front_t link_front;

  always_comb begin
    link_front.first = link_head_q;
    link_front.last  = link_tail_q;
    link_front.miss  = route_miss;
    link_front.bad   = route_miss || route_level_err;
    link_front.col   = chosen.port[ColW-1:0];
    link_front.age   = link_age_q;
  end

  // Output port of a routable head, for the port wake. It leaves from a flop
  // because the adaptive choice already fills the link stage.
  sel_t sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
    end else begin
      sel_q.valid <= link_valid_q && link_head_q && !link_front.bad;
      sel_q.port  <= chosen.port;
    end
  end

  assign sel_o = sel_q;

  // --------------------------------------------------------------------------
  // Queues and read scheduling
  // --------------------------------------------------------------------------
  logic [  NumVcs-1:0] row_ok        [     T];
  logic [  NumVcs-1:0] dropping;
  logic [  CountW-1:0] count         [NumVcs];
  logic                read_valid;
  logic [ VcWidth-1:0] read_vc;
  logic                pop_first;
  logic                pop_last;
  logic                pop_miss;
  logic [    ColW-1:0] pop_col;
  logic [AgeWidth-1:0] pop_age;
  logic                pop_discard;
  logic [       T-1:0] column_wanted;
  logic [    ColW-1:0] follow_col    [NumVcs];
  logic [AgeWidth-1:0] follow_age    [NumVcs];
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bank power slice, which a build without sleep leaves out.
  logic [  NumVcs-1:0] blocked;
  /* verilator lint_on UNUSEDSIGNAL */

  elh_in_queue #(
      .Cfg    (Cfg),
      .ptr_t  (ptr_t),
      .front_t(front_t)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .append_i       (link_valid_q),
      .append_vc_i    (link_vc_q),
      .append_ptr_i   (link_ptr_q),
      .append_front_i (link_front),
      .cut_i          (cut),
      .write_i        (write_valid_q),
      .write_bank_i   (write_ptr_q.bank),
      .read_valid_i   (read_valid),
      .read_vc_i      (read_vc),
      .drop_i         (dropping),
      .row_ok_i       (row_ok),
      .pop_o          (pop),
      .pop_vc_o       (pop_vc),
      .pop_ptr_o      (pop_ptr),
      .pop_first_o    (pop_first),
      .pop_last_o     (pop_last),
      .pop_miss_o     (pop_miss),
      .pop_col_o      (pop_col),
      .pop_age_o      (pop_age),
      .pop_discard_o  (pop_discard),
      .blocked_o      (blocked),
      .column_wanted_o(column_wanted),
      .follow_col_o   (follow_col),
      .follow_age_o   (follow_age),
      .avoid_o        (bank_avoid),
      .avoid_queued_o (bank_avoid_queued),
      .avoid_read_o   (bank_avoid_read),
      .count_o        (count)
  );

  assign pop_read = pop && !pop_discard;

  // --------------------------------------------------------------------------
  // Cut-through
  // --------------------------------------------------------------------------
  // The column of a head is known only after the adaptive choice, late in
  // the link stage, so the row credit is checked and taken per column for the
  // minimal route and both candidates, and the choice picks one result at
  // the end.
  logic                cut_ready;
  logic                min_free;
  logic [         1:0] cand_free;
  logic                head_free;
  logic                follow_free;
  logic [       T-1:0] column_free;
  logic [       T-1:0] min_take;
  logic [       T-1:0] cand_take   [2];
  logic [       T-1:0] follow_take;
  logic [       T-1:0] cut_take;
  logic [       T-1:0] pop_take;
  logic [    ColW-1:0] cut_col;
  logic [AgeWidth-1:0] cut_age;

  assign cut_ready = link_valid_q && count[link_vc_q] == '0 && !dropping[link_vc_q] && !pop &&
      !(link_head_q && link_front.bad);

  always_comb begin
    for (int unsigned c = 0; c < T; c++) begin
      column_free[c]  = row_ok[c][link_vc_q] && !column_wanted[c];
      min_take[c]     = column_free[c] && route_port[ColW-1:0] == ColW'(c);
      cand_take[0][c] = column_free[c] && route_cand[0].port[ColW-1:0] == ColW'(c);
      cand_take[1][c] = column_free[c] && route_cand[1].port[ColW-1:0] == ColW'(c);
      follow_take[c]  = column_free[c] && follow_col[link_vc_q] == ColW'(c);
      pop_take[c]     = pop_read && pop_col == ColW'(c);
    end
    if (!cut_ready) begin
      cut_take = '0;
    end else if (!link_head_q) begin
      cut_take = follow_take;
    end else if (divert) begin
      cut_take = cand_take[pick];
    end else begin
      cut_take = min_take;
    end
  end

  // The decision itself picks one bit, not the column vector
  assign min_free     = column_free[route_port[ColW-1:0]];
  assign cand_free[0] = column_free[route_cand[0].port[ColW-1:0]];
  assign cand_free[1] = column_free[route_cand[1].port[ColW-1:0]];
  assign head_free    = divert ? cand_free[pick] : min_free;
  assign follow_free  = column_free[follow_col[link_vc_q]];

  assign cut          = cut_ready && (link_head_q ? head_free : follow_free);
  assign cut_col      = link_head_q ? link_front.col : follow_col[link_vc_q];
  assign cut_age      = link_head_q ? link_age_q : follow_age[link_vc_q];

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  logic   [   WordW-1:0] bank_rdata       [NumBanks];
  logic   [NumBanks-1:0] bank_write;
  logic   [NumBanks-1:0] bank_read;
  route_t                route_rdata      [NumBanks];
  logic   [NumBanks-1:0] route_bank_write;
  logic   [NumBanks-1:0] route_bank_read;

  logic   [NumBanks-1:0] bank_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bank power slice, which a build without sleep leaves out.
  logic   [NumBanks-1:0] bank_access;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic awake;
    logic route_awake;

    assign bank_write[b] = write_valid_q && write_ptr_q.bank == BankW'(b);
    assign bank_read[b] = pop_read && pop_ptr.bank == BankW'(b);
    assign route_bank_write[b] = link_valid_q && link_head_q && link_ptr_q.bank == BankW'(b);
    assign route_bank_read[b] = bank_read[b] && pop_first;
    assign bank_ready[b] = awake && route_awake;
    assign bank_usable[b] = bank_awake_o[b] && bank_ready[b];
    assign bank_access[b] = bank_write[b] || bank_read[b] || (store && alloc_bank == BankW'(b));

    elh_ram_1p #(
        .Depth     (BankDepth),
        .Width     (WordW),
        .WakeCycles(BankWakeCycles)
    ) u_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .shutdown_i(!bank_awake_o[b]),
        .awake_o   (awake),
        .req_i     (bank_write[b] || bank_read[b]),
        .we_i      (bank_write[b]),
        .addr_i    (bank_write[b] ? write_ptr_q.addr : pop_ptr.addr),
        .wdata_i   (write_word_q),
        .rdata_o   (bank_rdata[b])
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // The pad bits read back as zero.
    logic [RouteWidth-1:0] route_word;
    /* verilator lint_on UNUSEDSIGNAL */

    elh_ram_1p #(
        .Depth     (RouteDepth),
        .Width     (RouteWidth),
        .WakeCycles(BankWakeCycles)
    ) u_route_ram (
        .clk       (clk),
        .rst_n     (rst_n),
        .shutdown_i(!bank_awake_o[b]),
        .awake_o   (route_awake),
        .req_i     (route_bank_write[b] || route_bank_read[b]),
        .we_i      (route_bank_write[b]),
        .addr_i    (RouteAddrW'(route_bank_write[b] ? link_ptr_q.addr : pop_ptr.addr)),
        .wdata_i   (RouteWidth'(chosen)),
        .rdata_o   (route_word)
    );

    assign route_rdata[b] = route_t'(route_word[RouteBits-1:0]);
  end

  // --------------------------------------------------------------------------
  // Bank power
  // --------------------------------------------------------------------------
  if (Cfg.en_sleep) begin : g_bank_power
    logic read_blocked;

    assign read_blocked = (|blocked) && !pop;

    elh_pwr_bank #(
        .BankDepth (BankDepth),
        .WakeCycles(BankWakeCycles)
    ) u_pwr_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .margin_i      (pwr_cfg_i.bank_margin),
        .free_i        (bank_free),
        .ready_i       (bank_ready),
        .access_i      (bank_access),
        .read_blocked_i(read_blocked),
        .awake_o       (bank_awake_o)
    );
  end else begin : g_bank_always
    assign bank_awake_o = '1;
  end

  // --------------------------------------------------------------------------
  // SECDED check and header rewrite
  // --------------------------------------------------------------------------
  logic            squash;
  logic [ColW-1:0] squash_col;
  logic            ecc_corrected;
  logic            ecc_uncorrected;
  ptr_t            ecc_ptr;

  elh_in_read #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t),
      .ptr_t  (ptr_t),
      .route_t(route_t),
      .DataW  (DataW)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .pop_i            (pop),
      .pop_vc_i         (pop_vc),
      .pop_ptr_i        (pop_ptr),
      .pop_first_i      (pop_first),
      .pop_last_i       (pop_last),
      .pop_col_i        (pop_col),
      .pop_age_i        (pop_age),
      .pop_discard_i    (pop_discard),
      .cut_i            (cut),
      .cut_vc_i         (link_vc_q),
      .cut_first_i      (link_head_q),
      .cut_last_i       (link_tail_q),
      .cut_col_i        (cut_col),
      .cut_age_i        (cut_age),
      .cut_data_i       (link_data_q),
      .cut_poison_i     (link_poison_q),
      .cut_route_i      (chosen),
      .bank_rdata_i     (bank_rdata),
      .route_rdata_i    (route_rdata),
      .row_valid_o      (row_valid_o),
      .row_flit_o       (row_flit_o),
      .read_valid_o     (read_valid),
      .read_vc_o        (read_vc),
      .drop_o           (dropping),
      .squash_o         (squash),
      .squash_col_o     (squash_col),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected),
      .ecc_ptr_o        (ecc_ptr)
  );

  // --------------------------------------------------------------------------
  // Row buffer credits
  // --------------------------------------------------------------------------
  elh_in_row_credit #(
      .Cfg(Cfg)
  ) u_row_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_i       (pop_take | cut_take),
      .take_vc_i    (pop_read ? pop_vc : link_vc_q),
      .restore_i    (squash),
      .restore_col_i(squash_col),
      .restore_vc_i (read_vc),
      .row_crd_i    (row_crd_i),
      .ok_o         (row_ok)
  );

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  in_event_t event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q.flit_in         <= accept;
      event_q.packet_in       <= accept && in_flit_i.head;
      event_q.nonmin          <= link_valid_q && link_head_q && !link_front.bad && divert;
      event_q.route_bad       <= link_valid_q && link_head_q && link_front.bad;
      event_q.route_bad_level <= !route_miss;
      event_q.bad_group       <= link_hdr_q.group;
      event_q.bad_router      <= link_hdr_q.router;
      event_q.bad_endpoint    <= link_hdr_q.endpoint;
      event_q.drop_malformed  <= drop_malformed;
      event_q.drop_headless   <= drop_headless;
      event_q.drop_overlong   <= drop_overlong;
      event_q.drop_no_credit  <= drop_no_credit;
      event_q.drop_route_miss <= pop && pop_discard && pop_first && pop_miss;
      event_q.drop_level      <= pop && pop_discard && pop_first && !pop_miss;
      event_q.ecc_corrected   <= ecc_corrected;
      event_q.ecc_uncorrected <= ecc_uncorrected;
      if (ecc_corrected || ecc_uncorrected) begin
        event_q.ecc_bank <= ecc_ptr.bank;
        event_q.ecc_addr <= EccAddrW'(ecc_ptr.addr);
      end
    end
  end

  assign event_o = event_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (T >= 2 && (T & (T - 1)) == 0)
    else $fatal(1, "elh_in_port: tiles per side must be a power of two");
    assert (AddrW <= EccAddrW)
    else $fatal(1, "elh_in_port: bank address wider than the event field");
    assert (Port < P)
    else $fatal(1, "elh_in_port: port index out of range");
  end

  logic [31:0] listed;
  logic [31:0] in_flight [NumVcs];
  logic        out_open_q[NumVcs];

  always_comb begin
    listed = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      listed += 32'(count[v]);
      in_flight[v] = 32'(count[v]) + 32'(write_valid_q && write_vc_q == VcWidth'(v)) +
                     32'(link_valid_q && link_vc_q == VcWidth'(v));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        out_open_q[v] <= 1'b0;
      end
    end else if (row_valid_o) begin
      out_open_q[row_flit_o.in_vc] <= !row_flit_o.flit.tail;
    end
  end

  a_ready_swept :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready_o |-> !sweep_busy_o);
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0);
  a_route_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (route_bank_write & route_bank_read) == '0);
  a_arrival_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_valid_q && link_ok[ingress_vc] && (store || drop_no_credit) |-> place_ok);
  a_route_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_valid == (link_valid_q && link_head_q));
  a_list_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      listed + 32'(write_valid_q) + 32'(link_valid_q) == 32'(link_total));
  a_read_awake :
  assert property (@(posedge clk) disable iff (!rst_n) pop_read |-> bank_usable[pop_ptr.bank]);
  a_write_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> bank_usable[write_ptr_q.bank]);
  a_row_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> row_flit_o.flit.head == !out_open_q[row_flit_o.in_vc]);
  a_row_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> row_flit_o.flit.vc[VcWidth-1] == row_flit_o.in_vc[VcWidth-1] &&
                      row_flit_o.flit.vc[LevelWidth-1:0] >= row_flit_o.in_vc[LevelWidth-1:0]);
  a_divert_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      divert |-> route_valid && !route_miss && !route_level_err);
  a_cut_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && link_head_q |-> !route_miss && !route_level_err);
  a_cut_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> row_ok[cut_col][link_vc_q]);
  a_cut_column :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> cut_take == T'(1) << cut_col);
  a_cut_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !pop);
  a_row_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> 32'(row_flit_o.out_port) < P);

  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_occupancy_matches :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[v] == 32'(link_occupancy[v]));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
