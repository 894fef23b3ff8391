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
    input  elh_pkg::port_cost_t                             cost_i       [P],
    /* verilator lint_off UNUSEDSIGNAL */
    // Of the power settings only the bank margin is used here.
    input  elh_pkg::pwr_cfg_t                               pwr_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [elh_pkg::GlobalSlots-1:0] class_awake_i,
    output logic                 [   elh_pkg::NumBanks-1:0] bank_awake_o,
    output elh_pkg::sel_t                                   sel_o,
    output logic                                            restore_o,
    output elh_pkg::sel_t                                   commit_o,
    output elh_pkg::sel_t                                   release_o,
    output logic                                            row_valid_o,
    output iflit_t                                          row_flit_o,
    input  elh_pkg::crd_t                                   row_crd_i    [T],
    output elh_pkg::in_event_t                              event_o,
    output elh_pkg::in_scan_t                               scan_o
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
  localparam int unsigned NumQueues = NumVcs * T;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned EccAddrW = $bits(event_o.ecc_addr);
  localparam int unsigned FreeW = $clog2(BankDepth + 1);
  localparam int unsigned BankWakeCycles = 16;
  localparam int unsigned LenW = $clog2(MaxPacketFlits + 1);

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
    logic                     ect;
    logic                     ce;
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

  // Congestion marks, kept with the route result for a rebuilt header. A
  // payload too narrow to hold them, as in some unit proofs, carries none.
  logic [1:0] ingress_marks;

  if (DataW > HdrCeBit) begin : g_marks
    assign ingress_marks = {ingress_flit_q.data[HdrCeBit], ingress_flit_q.data[HdrEctBit]};
  end else begin : g_no_marks
    assign ingress_marks = '0;
  end
  assign ingress_vc = ingress_flit_q.vc;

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
  logic               link_valid;
  ptr_t               link_ptr_q;
  logic [VcWidth-1:0] link_vc;

  // A pop and a cut-through never meet, so the early pop picks the entry
  // and the late cut-through only enables the free.
  assign leave     = pop || cut;
  assign leave_vc  = pop ? pop_vc : link_vc;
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
  cand_t                 route_cand      [2];
  logic                  route_eligible;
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
  logic [         1:0] write_marks_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= store;
    end
  end

  // Banks of the data and route RAM writes of the next cycle, decoded here
  // for the read scheduler
  logic [NumBanks-1:0] write_busy_q;
  logic [NumBanks-1:0] route_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= '0;
      route_busy_q <= '0;
    end else begin
      for (int unsigned b = 0; b < NumBanks; b++) begin
        write_busy_q[b] <= store && alloc_bank == BankW'(b);
        route_busy_q[b] <= write_valid_q && write_head_q && write_ptr_q.bank == BankW'(b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      write_ptr_q <= '{bank: alloc_bank, addr: alloc_addr};
      write_word_q <= store_word;
      write_vc_q <= ingress_vc;
      write_head_q <= ingress_flit_q.head;
      write_tail_q <= store_tail;
      write_age_q <= age_q;
      write_hdr_q <= ingress_hdr;
      write_marks_q <= ingress_marks;
    end
  end

  // --------------------------------------------------------------------------
  // Queues and read scheduling
  // --------------------------------------------------------------------------
  logic   [   NumVcs-1:0] row_ok        [        T];
  logic   [     LenW-1:0] row_fit       [        T] [NumVcs];
  logic                   pop_reserve;
  logic                   pop_held;
  logic   [     LenW-1:0] pop_length;
  logic   [     LenW-1:0] pop_rest;
  logic                   unlock;
  logic   [NumQueues-1:0] dropping;
  logic   [   CountW-1:0] count         [NumQueues];
  logic   [NumQueues-1:0] queue_empty;
  logic   [   NumVcs-1:0] vc_empty;
  logic                   read_valid;
  logic   [  VcWidth-1:0] read_vc;
  logic   [     ColW-1:0] read_col;
  logic                   pop_first;
  logic                   pop_last;
  logic                   pop_miss;
  logic   [     ColW-1:0] pop_col;
  logic   [ AgeWidth-1:0] pop_age;
  logic                   pop_discard;
  logic   [        T-1:0] column_wanted;
  logic   [ AgeWidth-1:0] follow_age    [NumQueues];
  logic   [   NumVcs-1:0] packet_open;
  logic   [     ColW-1:0] open_col      [   NumVcs];
  logic   [     ColW-1:0] link_col;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read only by the bank power slice, which a build without sleep leaves out.
  logic   [NumQueues-1:0] blocked;
  /* verilator lint_on UNUSEDSIGNAL */
  front_t                 link_front;

  elh_in_queue #(
      .Cfg    (Cfg),
      .ptr_t  (ptr_t),
      .front_t(front_t)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .append_i       (link_valid),
      .append_vc_i    (link_vc),
      .append_col_i   (link_col),
      .append_ptr_i   (link_ptr_q),
      .append_front_i (link_front),
      .cut_i          (cut),
      .open_i         (packet_open),
      .open_col_i     (open_col),
      .write_busy_i   (write_busy_q),
      .route_busy_i   (route_busy_q),
      .read_valid_i   (read_valid),
      .read_vc_i      (read_vc),
      .read_col_i     (read_col),
      .drop_i         (dropping),
      .row_ok_i       (row_ok),
      .fit_i          (row_fit),
      .unlock_i       (unlock),
      .pop_o          (pop),
      .pop_vc_o       (pop_vc),
      .pop_col_o      (pop_col),
      .pop_ptr_o      (pop_ptr),
      .pop_first_o    (pop_first),
      .pop_last_o     (pop_last),
      .pop_miss_o     (pop_miss),
      .pop_age_o      (pop_age),
      .pop_discard_o  (pop_discard),
      .pop_reserve_o  (pop_reserve),
      .pop_held_o     (pop_held),
      .pop_length_o   (pop_length),
      .pop_rest_o     (pop_rest),
      .blocked_o      (blocked),
      .column_wanted_o(column_wanted),
      .empty_o        (queue_empty),
      .vc_empty_o     (vc_empty),
      .follow_age_o   (follow_age),
      .avoid_o        (bank_avoid),
      .avoid_queued_o (bank_avoid_queued),
      .avoid_read_o   (bank_avoid_read),
      .count_o        (count),
      .scan_o         (scan_o)
  );

  assign pop_read = pop && !pop_discard;

  // --------------------------------------------------------------------------
  // Link stage
  // --------------------------------------------------------------------------
  logic   [   DataW-1:0] link_data_q;
  logic                  link_poison_q;
  route_t                link_route;
  logic                  divert;
  logic   [       T-1:0] cut_take;
  logic   [    ColW-1:0] cut_col;
  logic   [AgeWidth-1:0] cut_age;

  // Entry and data of the link-stage flit
  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      link_ptr_q    <= write_ptr_q;
      link_data_q   <= write_word_q[DataW-1:0];
      link_poison_q <= write_word_q[DataW];
    end
  end

  elh_in_link #(
      .Cfg    (Cfg),
      .Port   (Port),
      .route_t(route_t),
      .front_t(front_t)
  ) u_link (
      .clk              (clk),
      .rst_n            (rst_n),
      .write_valid_i    (write_valid_q),
      .write_vc_i       (write_vc_q),
      .write_head_i     (write_head_q),
      .write_tail_i     (write_tail_q),
      .write_age_i      (write_age_q),
      .write_hdr_i      (write_hdr_q),
      .write_marks_i    (write_marks_q),
      .route_valid_i    (route_valid),
      .route_port_i     (route_port),
      .route_vc_i       (route_vc),
      .route_miss_i     (route_miss),
      .route_level_err_i(route_level_err),
      .route_nonmin_i   (route_nonmin),
      .route_cand_i     (route_cand),
      .route_eligible_i (route_eligible),
      .cost_i           (cost_i),
      .pop_i            (pop),
      .empty_i          (queue_empty),
      .vc_empty_i       (vc_empty),
      .drop_i           (dropping),
      .row_ok_i         (row_ok),
      .column_wanted_i  (column_wanted),
      .follow_age_i     (follow_age),
      .link_valid_o     (link_valid),
      .link_vc_o        (link_vc),
      .link_col_o       (link_col),
      .link_front_o     (link_front),
      .link_route_o     (link_route),
      .divert_o         (divert),
      .restore_o        (restore_o),
      .sel_o            (sel_o),
      .commit_o         (commit_o),
      .open_o           (packet_open),
      .open_col_o       (open_col),
      .cut_o            (cut),
      .cut_take_o       (cut_take),
      .cut_col_o        (cut_col),
      .cut_age_o        (cut_age)
  );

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
    assign route_bank_write[b] = link_valid && link_front.first && link_ptr_q.bank == BankW'(b);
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
        .wdata_i   (RouteWidth'(link_route)),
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
  logic               squash;
  logic [   ColW-1:0] squash_col;
  logic               squash_restore;
  logic               give;
  logic [VcWidth-1:0] give_vc;
  logic [   ColW-1:0] give_col;
  logic [   LenW-1:0] give_count;
  logic               ecc_corrected;
  logic               ecc_uncorrected;
  ptr_t               ecc_ptr;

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
      .pop_col_i        (pop_col),
      .pop_ptr_i        (pop_ptr),
      .pop_first_i      (pop_first),
      .pop_last_i       (pop_last),
      .pop_age_i        (pop_age),
      .pop_discard_i    (pop_discard),
      .pop_reserve_i    (pop_reserve),
      .pop_held_i       (pop_held),
      .pop_rest_i       (pop_rest),
      .cut_i            (cut),
      .cut_vc_i         (link_vc),
      .cut_first_i      (link_front.first),
      .cut_last_i       (link_front.last),
      .cut_col_i        (cut_col),
      .cut_age_i        (cut_age),
      .cut_data_i       (link_data_q),
      .cut_poison_i     (link_poison_q),
      .cut_route_i      (link_route),
      .bank_rdata_i     (bank_rdata),
      .route_rdata_i    (route_rdata),
      .row_valid_o      (row_valid_o),
      .row_flit_o       (row_flit_o),
      .read_valid_o     (read_valid),
      .read_vc_o        (read_vc),
      .read_col_o       (read_col),
      .drop_o           (dropping),
      .squash_o         (squash),
      .squash_col_o     (squash_col),
      .restore_o        (squash_restore),
      .give_o           (give),
      .give_vc_o        (give_vc),
      .give_col_o       (give_col),
      .give_count_o     (give_count),
      .unlock_o         (unlock),
      .release_o        (release_o),
      .ecc_corrected_o  (ecc_corrected),
      .ecc_uncorrected_o(ecc_uncorrected),
      .ecc_ptr_o        (ecc_ptr)
  );

  // --------------------------------------------------------------------------
  // Row buffer credits
  // --------------------------------------------------------------------------
  // A reserved head takes the credits of its whole packet, and the flits
  // behind it take none. The VC and count of a take are formed without the
  // discard, because a discard takes nothing and a reserved head is never
  // discarded.
  logic [   T-1:0] pop_take;
  logic [LenW-1:0] take_count;

  always_comb begin
    for (int unsigned c = 0; c < T; c++) begin
      pop_take[c] = pop_read && pop_col == ColW'(c) && (pop_reserve || !pop_held);
    end
  end

  assign take_count = pop_reserve ? pop_length : LenW'(1);

  elh_in_row_credit #(
      .Cfg(Cfg)
  ) u_row_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .take_i       (pop_take | cut_take),
      .take_vc_i    (pop ? pop_vc : link_vc),
      .take_count_i (take_count),
      .restore_i    (squash_restore),
      .restore_col_i(squash_col),
      .restore_vc_i (read_vc),
      .give_i       (give),
      .give_col_i   (give_col),
      .give_vc_i    (give_vc),
      .give_count_i (give_count),
      .row_crd_i    (row_crd_i),
      .ok_o         (row_ok),
      .fit_o        (row_fit)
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
      event_q.nonmin          <= link_valid && link_front.first && !link_front.bad && divert;
      event_q.route_bad       <= link_valid && link_front.first && link_front.bad;
      event_q.route_bad_level <= !route_miss;
      event_q.bad_group       <= link_route.group;
      event_q.bad_router      <= link_route.router;
      event_q.bad_endpoint    <= link_route.endpoint;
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

  logic [         31:0] listed;
  logic [         31:0] in_flight  [   NumVcs];
  logic [         31:0] queued     [   NumVcs];
  logic [NumQueues-1:0] out_open_q;
  logic [  VcWidth-1:0] out_vc_q   [NumQueues];
  logic [   QueueW-1:0] row_queue;

  always_comb begin
    listed = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      queued[v] = '0;
      for (int unsigned c = 0; c < T; c++) begin
        queued[v] += 32'(count[v*T+c]);
      end
      listed += queued[v];
      in_flight[v] = queued[v] + 32'(write_valid_q && write_vc_q == VcWidth'(v)) +
                     32'(link_valid && link_vc == VcWidth'(v));
    end
  end

  // Packets of one input VC may interleave on the row bus only toward
  // different row buffers, so framing is kept per VC and column.
  assign row_queue = {row_flit_o.in_vc, row_flit_o.out_port[ColW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_open_q <= '0;
    end else if (row_valid_o) begin
      out_open_q[row_queue] <= !row_flit_o.flit.tail;
      if (row_flit_o.flit.head) begin
        out_vc_q[row_queue] <= row_flit_o.flit.vc;
      end
    end
  end

  a_ready_swept :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready_o |-> !sweep_busy_o);
  a_bank_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_write & bank_read) == '0);
  a_route_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) (route_bank_write & route_bank_read) == '0);
  a_busy_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_busy_q == bank_write && route_busy_q == route_bank_write);
  a_arrival_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      ingress_valid_q && link_ok[ingress_vc] && (store || drop_no_credit) |-> place_ok);
  a_list_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      listed + 32'(write_valid_q) + 32'(link_valid) == 32'(link_total));
  a_read_awake :
  assert property (@(posedge clk) disable iff (!rst_n) pop_read |-> bank_usable[pop_ptr.bank]);
  a_write_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid_q |-> bank_usable[write_ptr_q.bank]);
  a_row_framing :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> row_flit_o.flit.head == !out_open_q[row_queue]);
  a_row_packet_vc :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o && !row_flit_o.flit.head |-> row_flit_o.flit.vc == out_vc_q[row_queue]);
  a_row_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> row_flit_o.flit.vc[VcWidth-1] == row_flit_o.in_vc[VcWidth-1] &&
                      row_flit_o.flit.vc[LevelWidth-1:0] >= row_flit_o.in_vc[LevelWidth-1:0]);
  a_row_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> 32'(row_flit_o.out_port) < P);

  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_occupancy_matches :
    assert property (@(posedge clk) disable iff (!rst_n) in_flight[v] == 32'(link_occupancy[v]));
  end

  // Commit and release model. Each entry keeps whether its flit was committed
  // and to which port, so every release and every flit on the row bus can be
  // traced back to its commit.
  logic [   NumVcs-1:0] model_routable_q;
  logic [PortWidth-1:0] model_port_q       [  NumVcs];
  logic [BankDepth-1:0] entry_committed_q  [NumBanks];
  logic [PortWidth-1:0] entry_port_q       [NumBanks] [BankDepth];
  logic                 link_commit;
  logic [PortWidth-1:0] link_port;
  logic                 pop_committed;
  logic [PortWidth-1:0] pop_port;
  logic                 commit_expected_q;
  logic                 commit_head_q;
  logic [  VcWidth-1:0] commit_vc_q;
  logic [PortWidth-1:0] commit_port_q;
  logic                 decode_cut_q;
  logic [PortWidth-1:0] decode_port_q;
  logic [PortWidth-1:0] row_port_q;
  logic                 discard_pending_q;
  logic [  VcWidth-1:0] discard_vc_q;
  logic [PortWidth-1:0] discard_port_q;
  logic                 release_expected_q;
  logic [  VcWidth-1:0] release_vc_q;
  logic [PortWidth-1:0] release_port_q;
  int                   queued_committed_q [  NumVcs];
  int                   owed_q             [  NumVcs];
  int                   owed               [  NumVcs];
  int                   held               [  NumVcs];

  assign link_commit = link_valid && (link_front.first ? !link_front.bad : model_routable_q[link_vc]);
  assign link_port = link_front.first ? link_route.port : model_port_q[link_vc];
  assign pop_committed = entry_committed_q[pop_ptr.bank][pop_ptr.addr];
  assign pop_port = entry_port_q[pop_ptr.bank][pop_ptr.addr];

  always_ff @(posedge clk) begin
    if (link_valid) begin
      entry_committed_q[link_ptr_q.bank][link_ptr_q.addr] <= link_commit;
      entry_port_q[link_ptr_q.bank][link_ptr_q.addr]      <= link_port;
    end
    if (link_valid && link_front.first) begin
      model_port_q[link_vc] <= link_route.port;
    end
    commit_head_q  <= link_front.first;
    commit_vc_q    <= link_vc;
    commit_port_q  <= link_port;
    decode_port_q  <= cut ? link_port : pop_port;
    row_port_q     <= decode_port_q;
    discard_vc_q   <= pop_vc;
    discard_port_q <= pop_port;
    release_vc_q   <= squash ? read_vc : discard_vc_q;
    release_port_q <= squash ? decode_port_q : discard_port_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_routable_q   <= '0;
      commit_expected_q  <= 1'b0;
      decode_cut_q       <= 1'b0;
      discard_pending_q  <= 1'b0;
      release_expected_q <= 1'b0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        queued_committed_q[v] <= 0;
        owed_q[v]             <= 0;
      end
    end else begin
      if (link_valid && link_front.first) begin
        model_routable_q[link_vc] <= !link_front.bad;
      end
      commit_expected_q  <= link_commit;
      decode_cut_q       <= cut;
      discard_pending_q  <= pop && pop_discard && pop_committed;
      release_expected_q <= squash || discard_pending_q;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        queued_committed_q[v] <= queued_committed_q[v] +
            int'(link_commit && !cut && link_vc == VcWidth'(v)) -
            int'(pop && pop_committed && pop_vc == VcWidth'(v));
        owed_q[v] <= owed[v];
      end
    end
  end

  // Committed and not yet released or sent, against the committed flits in
  // the queue, in the decode stage and between a discard and its release
  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      owed[v] = owed_q[v] + int'(commit_o.valid && commit_vc_q == VcWidth'(v)) -
          int'(release_o.valid && release_vc_q == VcWidth'(v)) -
          int'(row_valid_o && row_flit_o.in_vc == VcWidth'(v));
      held[v] = queued_committed_q[v] +
          int'((read_valid || decode_cut_q) && read_vc == VcWidth'(v)) +
          int'(discard_pending_q && discard_vc_q == VcWidth'(v));
    end
  end

  a_commit_rule :
  assert property (@(posedge clk) disable iff (!rst_n) commit_o.valid == commit_expected_q);
  a_commit_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_o.valid |-> commit_o.port == commit_port_q);
  a_commit_wake :
  assert property (@(posedge clk) disable iff (!rst_n) sel_o.valid == (commit_o.valid && commit_head_q));
  a_sent_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_read || cut |-> (pop_read ? pop_committed : link_commit));
  a_release_rule :
  assert property (@(posedge clk) disable iff (!rst_n) release_o.valid == release_expected_q);
  a_release_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_o.valid |-> release_o.port == release_port_q);
  a_row_committed_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid_o |-> row_flit_o.out_port == row_port_q);

  for (genvar v = 0; v < NumVcs; v++) begin : g_owed
    a_owed_held :
    assert property (@(posedge clk) disable iff (!rst_n) owed[v] == held[v]);
  end

  // Queue order model. Every flit in the link stage takes the next arrival
  // number of its queue, and every flit leaving a queue, by a grant or a
  // cut-through, must carry the next departure number of that queue.
  logic [QueueW-1:0] link_queue;
  logic [QueueW-1:0] pop_queue;
  logic [      31:0] arrived_q    [NumQueues];
  logic [      31:0] departed_q   [NumQueues];
  logic [      31:0] entry_order_q[ NumBanks] [BankDepth];

  assign link_queue = {link_vc, link_col};
  assign pop_queue  = {pop_vc, pop_col};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        arrived_q[q]  <= '0;
        departed_q[q] <= '0;
      end
    end else begin
      if (link_valid) begin
        arrived_q[link_queue] <= arrived_q[link_queue] + 1'b1;
        entry_order_q[link_ptr_q.bank][link_ptr_q.addr] <= arrived_q[link_queue];
      end
      if (pop) begin
        departed_q[pop_queue] <= departed_q[pop_queue] + 1'b1;
      end else if (cut) begin
        departed_q[link_queue] <= departed_q[link_queue] + 1'b1;
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> entry_order_q[pop_ptr.bank][pop_ptr.addr] == departed_q[pop_queue]);
  a_cut_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut |-> arrived_q[link_queue] == departed_q[link_queue]);

  // Folded over the queues to keep the simulation model's scopes few
  logic [NumQueues-1:0] queue_count_match;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_count_match[q] = arrived_q[q] - departed_q[q] == 32'(count[q]);
    end
  end

  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_count_match);

  // An open packet leaves alone. Each entry keeps its packet number, and a
  // head whose packet's tail has not reached the link stage is granted or
  // cut through only while no other flit of its VC is queued.
  logic [      31:0] packet_number_q[  NumVcs];
  logic [NumVcs-1:0] packet_open_q;
  logic [      31:0] entry_packet_q [NumBanks] [BankDepth];
  logic              pop_open;

  assign pop_open = packet_open_q[pop_vc] &&
      entry_packet_q[pop_ptr.bank][pop_ptr.addr] == packet_number_q[pop_vc] &&
      !(link_valid && link_vc == pop_vc && link_front.last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_open_q <= '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        packet_number_q[v] <= '0;
      end
    end else if (link_valid) begin
      if (link_front.first) begin
        packet_number_q[link_vc] <= packet_number_q[link_vc] + 1'b1;
        entry_packet_q[link_ptr_q.bank][link_ptr_q.addr] <= packet_number_q[link_vc] + 1'b1;
      end else begin
        entry_packet_q[link_ptr_q.bank][link_ptr_q.addr] <= packet_number_q[link_vc];
      end
      packet_open_q[link_vc] <= !link_front.last;
    end
  end

  a_open_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_first && pop_open |-> queued[pop_vc] == 32'(count[pop_queue]));
  a_cut_open_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && link_front.first |-> queued[link_vc] == '0);

  // Watchdog scan, checked one cycle late against a pointer of its own
  logic [QueueW-1:0] scan_model_q;
  logic              scan_expect_valid_q;
  logic              scan_expect_waiting_q;
  logic              scan_expect_step_q;
  logic              scan_granted;
  logic              scan_discard;

  assign scan_granted = pop && pop_queue == scan_model_q;
  assign scan_discard = u_queue.front_q[scan_model_q].first ? u_queue.front_q[scan_model_q].bad :
      dropping[scan_model_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_model_q        <= '0;
      scan_expect_valid_q <= 1'b0;
    end else begin
      scan_expect_valid_q   <= 1'b1;
      scan_expect_waiting_q <= count[scan_model_q] != '0 && !scan_discard && !scan_granted;
      scan_expect_step_q    <= count[scan_model_q] == '0 || scan_granted;
      if (count[scan_model_q] == '0 || scan_granted) begin
        scan_model_q <= scan_model_q + 1'b1;
      end
    end
  end

  a_scan_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      scan_expect_valid_q |-> scan_o.waiting == scan_expect_waiting_q &&
                              scan_o.step == scan_expect_step_q &&
                              {scan_o.vc, ColW'(scan_o.column)} == scan_model_q - QueueW'(scan_o.step));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
