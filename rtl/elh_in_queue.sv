// ============================================================================
// elh_in_queue.sv : input-port queues per VC and tile column
// ============================================================================

module elh_in_queue #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  type           ptr_t     = logic,
    parameter  type           front_t   = logic,
    localparam int unsigned   T         = Cfg.tiles_per_side,
    localparam int unsigned   NumVcs    = elh_pkg::NumVcs,
    localparam int unsigned   NumQueues = NumVcs * T,
    localparam int unsigned   NumBanks  = elh_pkg::NumBanks,
    localparam int unsigned   VcWidth   = elh_pkg::VcWidth,
    localparam int unsigned   AgeWidth  = elh_pkg::AgeWidth,
    localparam int unsigned   BankW     = $clog2(NumBanks),
    localparam int unsigned   ColW      = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   CountW    = $clog2(elh_pkg::in_buf_depth(Cfg.bank_depth) + 1),
    localparam int unsigned   LenW      = $clog2(elh_pkg::MaxPacketFlits + 1)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              append_i,
    input  logic              [  VcWidth-1:0] append_vc_i,
    input  logic              [     ColW-1:0] append_col_i,
    input  ptr_t                              append_ptr_i,
    input  front_t                            append_front_i,
    input  logic                              cut_i,
    input  logic              [   NumVcs-1:0] open_i,
    input  logic              [     ColW-1:0] open_col_i     [   NumVcs],
    input  logic              [ NumBanks-1:0] write_busy_i,
    input  logic              [ NumBanks-1:0] route_busy_i,
    input  logic                              read_valid_i,
    input  logic              [  VcWidth-1:0] read_vc_i,
    input  logic              [     ColW-1:0] read_col_i,
    input  logic              [NumQueues-1:0] drop_i,
    input  logic              [   NumVcs-1:0] row_ok_i       [        T],
    input  logic              [     LenW-1:0] fit_i          [        T][NumVcs],
    input  logic                              unlock_i,
    output logic                              pop_o,
    output logic              [  VcWidth-1:0] pop_vc_o,
    output logic              [     ColW-1:0] pop_col_o,
    output ptr_t                              pop_ptr_o,
    output logic                              pop_first_o,
    output logic                              pop_last_o,
    output logic                              pop_miss_o,
    output logic              [ AgeWidth-1:0] pop_age_o,
    output logic                              pop_discard_o,
    output logic                              pop_reserve_o,
    output logic                              pop_held_o,
    output logic              [     LenW-1:0] pop_length_o,
    output logic              [     LenW-1:0] pop_rest_o,
    output logic              [NumQueues-1:0] blocked_o,
    output logic              [        T-1:0] column_wanted_o,
    output logic              [NumQueues-1:0] empty_o,
    output logic              [   NumVcs-1:0] vc_empty_o,
    output logic              [ AgeWidth-1:0] follow_age_o   [NumQueues],
    output logic              [ NumBanks-1:0] avoid_o,
    output logic              [ NumBanks-1:0] avoid_queued_o,
    output logic              [ NumBanks-1:0] avoid_read_o,
    output logic              [   CountW-1:0] count_o        [NumQueues],
    output elh_pkg::in_scan_t                 scan_o
);

  localparam int unsigned BankDepth = Cfg.bank_depth;
  localparam int unsigned QueueW = $clog2(NumQueues);
  localparam int unsigned OpenW = $clog2(elh_pkg::MaxPacketFlits + 1);

  // Next entry of a queue and its front, stored beside the entry before it
  typedef struct packed {
    ptr_t   next;
    front_t front;
  } link_t;

  // --------------------------------------------------------------------------
  // Queue state
  // --------------------------------------------------------------------------
  ptr_t                   head_q        [NumQueues];
  ptr_t                   tail_q        [NumQueues];
  logic   [   CountW-1:0] count_q       [NumQueues];
  front_t                 front_q       [NumQueues];
  logic   [ AgeWidth-1:0] follow_age_q  [NumQueues];
  logic   [     LenW-1:0] front_len_q   [NumQueues];
  logic   [NumQueues-1:0] front_known_q;
  logic   [     LenW-1:0] next_len_q    [NumQueues];
  logic   [NumQueues-1:0] next_known_q;
  logic   [NumQueues-1:0] occupied;
  logic   [NumQueues-1:0] remove;

  logic                   pop;
  logic   [  VcWidth-1:0] pop_vc;
  logic   [     ColW-1:0] pop_col;
  ptr_t                   pop_ptr;
  front_t                 pop_front;
  link_t                  pop_link;
  ptr_t                   stream_head;
  logic   [    BankW-1:0] stream_bank;

  for (genvar q = 0; q < NumQueues; q++) begin : g_occupied
    assign occupied[q] = count_q[q] != '0;
  end

  // --------------------------------------------------------------------------
  // Links beside the banks
  // --------------------------------------------------------------------------
  // The queue of a link-stage flit is known only after the adaptive choice,
  // so the link into the old tail is written one cycle later from flops, and
  // a read of that tail in the meantime takes the held link instead.
  logic              pend_valid_q;
  ptr_t              pend_at_q;
  link_t             pend_link_q;
  ptr_t              link_tail    [       T];
  logic  [    T-1:0] link_busy;
  link_t             bank_link    [NumBanks];
  logic  [BankW-1:0] bank_stream  [NumBanks];

  always_comb begin
    for (int unsigned c = 0; c < T; c++) begin
      link_tail[c] = tail_q[{append_vc_i, ColW'(c)}];
      link_busy[c] = occupied[{append_vc_i, ColW'(c)}];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= append_i && link_busy[append_col_i];
    end
  end

  always_ff @(posedge clk) begin
    pend_at_q         <= link_tail[append_col_i];
    pend_link_q.next  <= append_ptr_i;
    pend_link_q.front <= append_front_i;
  end

  // Every queue keeps the link of its head in flops, so a pop takes the next
  // head without a RAM read. The link of the new head is read in the cycle
  // after the pop from a registered address, and a second pop of the same
  // queue in that cycle takes it straight from the read.
  logic               refill_valid_q;
  logic  [QueueW-1:0] refill_queue_q;
  ptr_t               refill_at_q;
  link_t              refill_link;
  logic               refill_needed;

  // Packet length beside the entry of its head, written when the tail is in
  // the link stage and read with the link of the entry before the head
  logic               length_write;
  ptr_t               length_at;
  logic  [  LenW-1:0] length_value;
  logic  [  LenW-1:0] run_len_q      [  NumVcs];
  ptr_t               open_head_q    [  NumVcs];
  logic  [NumVcs-1:0] head_queued_q;
  logic  [  LenW-1:0] link_len;
  logic               close;
  logic  [  LenW-1:0] close_len;
  logic  [QueueW-1:0] close_queue;
  logic  [CountW-1:0] close_place;

  logic  [  LenW-1:0] bank_length    [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_entry
    link_t            link_mem  [BankDepth];
    logic  [LenW-1:0] length_mem[BankDepth];

    always_ff @(posedge clk) begin
      if (pend_valid_q && pend_at_q.bank == BankW'(b)) begin
        link_mem[pend_at_q.addr] <= pend_link_q;
      end
      if (length_write && length_at.bank == BankW'(b)) begin
        length_mem[length_at.addr] <= length_value;
      end
    end

    assign bank_link[b]   = link_mem[refill_at_q.addr];
    assign bank_stream[b] = link_mem[stream_head.addr].next.bank;
    assign bank_length[b] = length_mem[refill_link.next.addr];
  end

  assign refill_link = pend_valid_q && pend_at_q == refill_at_q ? pend_link_q :
      bank_link[refill_at_q.bank];
  assign stream_bank = pend_valid_q && pend_at_q == stream_head ? pend_link_q.next.bank :
      bank_stream[stream_head.bank];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refill_valid_q <= 1'b0;
    end else begin
      refill_valid_q <= pop && refill_needed;
    end
  end

  always_ff @(posedge clk) begin
    refill_queue_q <= {pop_vc, pop_col};
    refill_at_q    <= pop_link.next;
  end

  // --------------------------------------------------------------------------
  // Queues per VC and column
  // --------------------------------------------------------------------------
  link_t                 head_link_q  [NumQueues];
  link_t                 head_link    [NumQueues];
  logic  [NumQueues-1:0] refill_after;
  logic  [     LenW-1:0] next_len     [NumQueues];
  logic  [NumQueues-1:0] next_known;
  logic  [     LenW-1:0] refill_len;
  logic                  refill_known;
  logic  [NumQueues-1:0] close_front;
  logic  [NumQueues-1:0] close_next;

  for (genvar q = 0; q < NumQueues; q++) begin : g_queue
    logic append;
    logic renew;
    logic refilling;

    assign append = append_i && {append_vc_i, append_col_i} == QueueW'(q);
    assign renew = count_q[q] == '0 || (count_q[q] == CountW'(1) && remove[q]);
    assign refilling = refill_valid_q && refill_queue_q == QueueW'(q);
    assign head_link[q] = refilling ? refill_link : head_link_q[q];
    assign next_len[q] = refilling ? refill_len : next_len_q[q];
    assign next_known[q] = refilling ? refill_known : next_known_q[q];

    // A pop leaves a head with a link to read when two flits stay behind it
    assign refill_after[q] = count_q[q] > CountW'(2) || (count_q[q] == CountW'(2) && append);

    always_ff @(posedge clk) begin
      if (append && count_q[q] == CountW'(1) && !remove[q]) begin
        head_link_q[q].next  <= append_ptr_i;
        head_link_q[q].front <= append_front_i;
      end else if (refilling) begin
        head_link_q[q] <= refill_link;
      end
    end

    // Length of the front and of the entry behind it, known once closed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        front_len_q[q]   <= '0;
        front_known_q[q] <= 1'b0;
        next_len_q[q]    <= '0;
        next_known_q[q]  <= 1'b0;
      end else begin
        if (append && renew) begin
          front_len_q[q]   <= LenW'(1);
          front_known_q[q] <= append_front_i.first && append_front_i.last;
        end else if (remove[q]) begin
          front_len_q[q]   <= close_next[q] ? close_len : next_len[q];
          front_known_q[q] <= close_next[q] || next_known[q];
        end else if (close_front[q]) begin
          front_len_q[q]   <= close_len;
          front_known_q[q] <= 1'b1;
        end

        if (append && count_q[q] == CountW'(1) && !remove[q]) begin
          next_len_q[q]   <= LenW'(1);
          next_known_q[q] <= append_front_i.first && append_front_i.last;
        end else if (refilling) begin
          next_len_q[q]   <= refill_len;
          next_known_q[q] <= refill_known;
        end else if (close_next[q] && !remove[q]) begin
          next_len_q[q]   <= close_len;
          next_known_q[q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[q]       <= '0;
        tail_q[q]       <= '0;
        count_q[q]      <= '0;
        front_q[q]      <= '0;
        follow_age_q[q] <= '0;
      end else begin
        // A cut-through meets no pop and takes an empty queue, so it holds the
        // count, and the pointers and front it writes are unused. The late
        // decision then reaches only this enable.
        if (append && !remove[q] && !cut_i) begin
          count_q[q] <= count_q[q] + 1'b1;
        end else if (remove[q] && !append) begin
          count_q[q] <= count_q[q] - 1'b1;
        end
        if (append) begin
          tail_q[q] <= append_ptr_i;
        end
        if (append && renew) begin
          head_q[q]  <= append_ptr_i;
          front_q[q] <= append_front_i;
        end else if (remove[q]) begin
          head_q[q]  <= pop_link.next;
          front_q[q] <= pop_link.front;
        end

        // Age of the packet being read, from its head's grant or cut-through
        if (remove[q] && pop_front.first) begin
          follow_age_q[q] <= pop_front.age;
        end else if (append && cut_i && append_front_i.first) begin
          follow_age_q[q] <= append_front_i.age;
        end
      end
    end
  end

  assign empty_o      = ~occupied;
  assign count_o      = count_q;
  assign follow_age_o = follow_age_q;

  // --------------------------------------------------------------------------
  // Open packet per VC
  // --------------------------------------------------------------------------
  // Only the youngest packet of a VC can still wait for its tail, and its
  // flits are the last ones of its queue, so the queue holds nothing else
  // exactly when its count equals the packet's queued flits. The count is
  // compared in every queue of the VC at once, so no column select comes
  // before the compare.
  logic [   CountW-1:0] total_q     [NumVcs];
  logic [    OpenW-1:0] open_count_q[NumVcs];
  logic [   NumVcs-1:0] open_now;
  logic [   NumVcs-1:0] open_others;
  logic [NumQueues-1:0] open_alone;

  for (genvar q = 0; q < NumQueues; q++) begin : g_alone
    assign open_alone[q] = open_col_i[q/T] == ColW'(q % T) &&
        count_q[q] == CountW'(open_count_q[q/T]);
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_open
    logic arrive;
    logic leave;
    logic open_leave;

    assign arrive = append_i && append_vc_i == VcWidth'(v);
    assign leave = pop && pop_vc == VcWidth'(v);
    assign open_leave = open_i[v] && (remove[v*T+:T] & open_alone[v*T+:T]) != '0;

    assign open_now[v] = open_i[v];
    assign open_others[v] = total_q[v] != CountW'(open_count_q[v]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        total_q[v]      <= '0;
        open_count_q[v] <= '0;
      end else begin
        if (arrive && !leave && !cut_i) begin
          total_q[v] <= total_q[v] + 1'b1;
        end else if (leave && !(arrive && !cut_i)) begin
          total_q[v] <= total_q[v] - 1'b1;
        end

        if (arrive && (append_front_i.first || append_front_i.last)) begin
          open_count_q[v] <= OpenW'(append_front_i.first && !append_front_i.last && !cut_i);
        end else if (arrive && !cut_i && !open_leave) begin
          open_count_q[v] <= open_count_q[v] + 1'b1;
        end else if (open_leave && !(arrive && !cut_i)) begin
          open_count_q[v] <= open_count_q[v] - 1'b1;
        end
      end
    end

    assign vc_empty_o[v] = total_q[v] == '0;
  end

  // --------------------------------------------------------------------------
  // Packet length
  // --------------------------------------------------------------------------
  // The running length is kept per VC. A tail writes it beside its head only
  // while that head is queued, because the entry of a head that has left may
  // already hold another flit. The head is found by its place in its queue:
  // the open packet's flits are the last open_count_q of the open column.

  assign link_len = append_front_i.first ? LenW'(1) : run_len_q[append_vc_i] + 1'b1;
  assign close = append_i && append_front_i.last && !append_front_i.first &&
      head_queued_q[append_vc_i];
  // A flit that is not a head joins the open column of its VC, which comes
  // from flops, so the close does not wait for the adaptive choice of heads.
  assign close_len = link_len;
  assign close_queue = {append_vc_i, open_col_i[append_vc_i]};
  assign close_place = count_q[close_queue] - CountW'(open_count_q[append_vc_i]);

  for (genvar q = 0; q < NumQueues; q++) begin : g_close
    assign close_front[q] = close && close_queue == QueueW'(q) && close_place == '0;
    assign close_next[q]  = close && close_queue == QueueW'(q) && close_place == CountW'(1);
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_length
    logic arrive;
    logic head_leaves;

    assign arrive = append_i && append_vc_i == VcWidth'(v);
    assign head_leaves = pop && pop_vc == VcWidth'(v) && pop_front.first && open_i[v] &&
        open_alone[{VcWidth'(v), pop_col}];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_len_q[v]     <= '0;
        head_queued_q[v] <= 1'b0;
      end else begin
        if (arrive) begin
          run_len_q[v] <= link_len;
        end
        if (arrive && append_front_i.first) begin
          head_queued_q[v] <= !append_front_i.last && !cut_i;
        end else if ((arrive && append_front_i.last) || head_leaves) begin
          head_queued_q[v] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (arrive && append_front_i.first) begin
        open_head_q[v] <= append_ptr_i;
      end
    end
  end

  // A one-flit packet writes its own entry. A cut-through frees the entry
  // only from the next cycle, so the write never meets a new flit.
  assign length_write = close || (append_i && append_front_i.first && append_front_i.last);
  assign length_at = append_front_i.first ? append_ptr_i : open_head_q[append_vc_i];
  assign length_value = link_len;

  // The refill reads the length of the entry that becomes the second of its
  // queue. That entry is the open head exactly when it sits in place 1 of
  // the open column, and a close in the same cycle is taken by bypass.
  logic [VcWidth-1:0] refill_vc;
  logic [   ColW-1:0] refill_col;
  logic               refill_open;

  assign refill_vc = refill_queue_q[QueueW-1:ColW];
  assign refill_col = refill_queue_q[ColW-1:0];
  assign refill_open = open_i[refill_vc] && head_queued_q[refill_vc] &&
      open_col_i[refill_vc] == refill_col &&
      count_q[refill_queue_q] - CountW'(open_count_q[refill_vc]) == CountW'(1);
  assign refill_len = refill_open ? close_len : bank_length[refill_link.next.bank];
  assign refill_known = !refill_open || (close && append_vc_i == refill_vc);

  // --------------------------------------------------------------------------
  // Eligible heads
  // --------------------------------------------------------------------------
  // The bank written in this cycle was fixed a cycle ago, so the read goes
  // elsewhere and never collides with the write. A header read also stays
  // away from the route RAM that the link stage writes. Both banks arrive
  // decoded from flops, because every queue head compares against them.
  logic [NumQueues-1:0] discard;
  logic [NumQueues-1:0] want;
  logic [ AgeWidth-1:0] want_age  [NumQueues];
  logic [ NumBanks-1:0] head_busy;

  assign head_busy = write_busy_i | route_busy_i;

  // A closed routable head whose length fits the registered room of its VC
  // is granted under packet credits. Its queue is then locked: only its
  // front is granted, without a row credit, until the tail is granted.
  logic                 lock_q;
  logic [   QueueW-1:0] lock_queue_q;
  logic [     LenW-1:0] lock_rest_q;
  logic [NumQueues-1:0] reserve;

  for (genvar q = 0; q < NumQueues; q++) begin : g_head
    localparam int unsigned V = q / T;
    localparam int unsigned C = q % T;
    logic clash;
    logic hold;
    logic head_ok;
    logic credit_ok;
    logic locked;

    assign head_ok = row_ok_i[C][V];
    assign discard[q] = front_q[q].first ? front_q[q].bad : drop_i[q];
    assign want_age[q] = front_q[q].first ? front_q[q].age : follow_age_q[q];
    assign clash = front_q[q].first ? head_busy[head_q[q].bank] : write_busy_i[head_q[q].bank];
    assign hold = open_now[V] && open_others[V] && open_alone[q] && front_q[q].first;
    assign reserve[q] = front_q[q].first && front_known_q[q] && !front_q[q].bad &&
        front_len_q[q] <= fit_i[C][V];
    assign credit_ok = front_q[q].first ? reserve[q] || head_ok : row_ok_i[C][V];
    assign locked = lock_q && lock_queue_q == QueueW'(q);
    assign want[q] = occupied[q] && (lock_q ? locked && !clash :
        !hold && (discard[q] || (!clash && credit_ok)));
    assign blocked_o[q] = occupied[q] && clash && (lock_q ? locked :
        !hold && !discard[q] && credit_ok);
  end

  // --------------------------------------------------------------------------
  // Read scheduling
  // --------------------------------------------------------------------------
  logic [  NumVcs-1:0] vc_grant;
  logic [       T-1:0] col_grant[NumVcs];
  logic [    ColW-1:0] col_pick [NumVcs];
  logic [AgeWidth-1:0] pick_age [NumVcs];

  elh_in_sched #(
      .T(T)
  ) u_sched (
      .clk        (clk),
      .rst_n      (rst_n),
      .want_i     (want),
      .age_i      (want_age),
      .pop_o      (pop),
      .pop_vc_o   (pop_vc),
      .vc_grant_o (vc_grant),
      .col_grant_o(col_grant),
      .col_pick_o (col_pick),
      .pick_age_o (pick_age)
  );

  for (genvar q = 0; q < NumQueues; q++) begin : g_remove
    assign remove[q] = pop && vc_grant[q/T] && col_grant[q/T][q%T];
  end

  // The head of each VC's pick is selected beside the age comparison, so
  // only the last step waits for the granted VC.
  ptr_t pick_head[NumVcs];
  front_t pick_front[NumVcs];
  link_t pick_link[NumVcs];
  logic [NumVcs-1:0] pick_refill;
  logic [NumVcs-1:0] pick_reserve;
  logic [LenW-1:0] pick_len[NumVcs];
  logic [NumVcs-1:0] pick_discard;

  for (genvar v = 0; v < NumVcs; v++) begin : g_pick
    assign pick_head[v] = head_q[{VcWidth'(v), col_pick[v]}];
    assign pick_front[v] = front_q[{VcWidth'(v), col_pick[v]}];
    assign pick_link[v] = head_link[{VcWidth'(v), col_pick[v]}];
    assign pick_refill[v] = refill_after[{VcWidth'(v), col_pick[v]}];
    assign pick_reserve[v] = reserve[{VcWidth'(v), col_pick[v]}];
    assign pick_len[v] = front_len_q[{VcWidth'(v), col_pick[v]}];
    assign pick_discard[v] = discard[{VcWidth'(v), col_pick[v]}];
  end

  // --------------------------------------------------------------------------
  // Lock
  // --------------------------------------------------------------------------
  // The lock also ends in the cycle after a double-bit error on one of its
  // flits, when the queue starts to discard the rest of the packet.
  logic pop_reserve;
  logic pop_held;

  assign pop_reserve = pop && !lock_q && pick_reserve[pop_vc];
  assign pop_held    = pop && lock_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q       <= 1'b0;
      lock_queue_q <= '0;
      lock_rest_q  <= '0;
    end else begin
      if (pop_reserve) begin
        lock_q       <= !pop_front.last;
        lock_queue_q <= {pop_vc, pop_col};
        lock_rest_q  <= pick_len[pop_vc] - 1'b1;
      end else if (pop_held) begin
        lock_q      <= !pop_front.last;
        lock_rest_q <= lock_rest_q - 1'b1;
      end
      if (unlock_i) begin
        lock_q <= 1'b0;
      end
    end
  end

  assign pop_col       = col_pick[pop_vc];
  assign pop_ptr       = pick_head[pop_vc];
  assign pop_front     = pick_front[pop_vc];
  assign pop_link      = pick_link[pop_vc];
  assign refill_needed = pick_refill[pop_vc];

  // Columns that a queued head waits for, closed to cut-through
  always_comb begin
    for (int unsigned c = 0; c < T; c++) begin
      column_wanted_o[c] = 1'b0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (occupied[v*T+c] && !discard[v*T+c]) begin
          column_wanted_o[c] = 1'b1;
        end
      end
    end
  end

  assign pop_o         = pop;
  assign pop_vc_o      = pop_vc;
  assign pop_col_o     = pop_col;
  assign pop_ptr_o     = pop_ptr;
  assign pop_first_o   = pop_front.first;
  assign pop_last_o    = pop_front.last;
  assign pop_miss_o    = pop_front.miss;
  assign pop_age_o     = pick_age[pop_vc];
  assign pop_discard_o = pick_discard[pop_vc];
  assign pop_reserve_o = pop_reserve;
  assign pop_held_o    = pop_reserve || pop_held;
  assign pop_length_o  = pick_len[pop_vc];
  assign pop_rest_o    = pop_reserve ? pick_len[pop_vc] - 1'b1 : lock_rest_q - 1'b1;

  // --------------------------------------------------------------------------
  // Bank steering
  // --------------------------------------------------------------------------
  // The write fixed now lands in the next cycle, when the queue read in the
  // last cycle reads the entry behind its present head. The bank of that read
  // is kept clear first, then the banks of the queue heads, so a queue that
  // formed in one bank drains once a second bank is awake, and last the bank
  // of the flit in the link stage, which is read if it fails to cut through.
  logic stream_follows;

  assign stream_head    = head_q[{read_vc_i, read_col_i}];
  assign stream_follows = read_valid_i && count_q[{read_vc_i, read_col_i}] > CountW'(1);

  always_comb begin
    avoid_read_o = '0;
    if (stream_follows) begin
      avoid_read_o[stream_bank] = 1'b1;
    end
    avoid_queued_o = avoid_read_o;
    for (int unsigned q = 0; q < NumQueues; q++) begin
      if (occupied[q]) begin
        avoid_queued_o[head_q[q].bank] = 1'b1;
      end
    end
    avoid_o = avoid_queued_o;
    if (append_i) begin
      avoid_o[append_ptr_i.bank] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Watchdog scan
  // --------------------------------------------------------------------------
  // The pointer stays on a queue that holds a flit until its head is granted.
  // The report leaves from flops one cycle late.
  logic              [QueueW-1:0] scan_q;
  logic                           scan_step;
  elh_pkg::in_scan_t              scan_out_q;

  assign scan_step = !occupied[scan_q] || remove[scan_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_q     <= '0;
      scan_out_q <= '0;
    end else begin
      if (scan_step) begin
        scan_q <= scan_q + 1'b1;
      end
      scan_out_q.waiting <= occupied[scan_q] && !discard[scan_q] && !remove[scan_q];
      scan_out_q.step    <= scan_step;
      scan_out_q.vc      <= scan_q[QueueW-1:ColW];
      scan_out_q.column  <= elh_pkg::ColumnWidth'(scan_q[ColW-1:0]);
    end
  end

  assign scan_o = scan_out_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NumQueues == (1 << QueueW))
    else $fatal(1, "elh_in_queue: the queue count must be a power of two");
  end

  // Front of every entry as appended, against the front that reaches the
  // scheduler through the links
  front_t entry_front_q[NumBanks] [BankDepth];
  int     open_sum     [  NumVcs];
  int     total_sum    [  NumVcs];

  always_ff @(posedge clk) begin
    if (append_i) begin
      entry_front_q[append_ptr_i.bank][append_ptr_i.addr] <= append_front_i;
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      total_sum[v] = 0;
      for (int unsigned c = 0; c < T; c++) begin
        total_sum[v] += int'(count_q[v*T+c]);
      end
      open_sum[v] = int'(count_q[{VcWidth'(v), open_col_i[v]}]);
    end
  end

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> occupied[{pop_vc, pop_col}]);
  a_pop_first_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_front.first |-> pop_discard_o == pop_front.bad);
  a_pop_one_queue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(remove) && pop == (remove != '0));
  a_pop_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) (remove & ~want) == '0);
  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cut_i |-> append_i && !pop);
  a_cut_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cut_i |-> !occupied[{
    append_vc_i, append_col_i
  }]);
  a_cut_head_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut_i && append_front_i.first |-> total_q[append_vc_i] == '0);
  a_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !pop_discard_o && pop_front.first |-> !pop_front.bad);
  a_front_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> pop_front == entry_front_q[pop_ptr.bank][pop_ptr.addr]);
  a_hold_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_front.first && open_now[pop_vc] && open_alone[{pop_vc, pop_col}] |->
      total_q[pop_vc] == count_q[{pop_vc, pop_col}]);
  a_scan_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scan_out_q.column) < T);
  a_lock_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_held |-> {pop_vc, pop_col} == lock_queue_q && !pop_discard_o && !pop_front.first);
  a_lock_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_held |-> pop_front.last == (lock_rest_q == LenW'(1)) && lock_rest_q != '0);
  a_lock_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_q |-> occupied[lock_queue_q] && !drop_i[lock_queue_q]);
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_reserve |-> pop_front.first && !pop_front.bad &&
                      pick_len[pop_vc] <= fit_i[pop_col][pop_vc] && pick_len[pop_vc] != '0);

  // Packet lengths from the appends alone. Every head takes a packet number,
  // and the front of a queue must know the length of its packet exactly when
  // the packet's tail was appended in an earlier cycle.
  localparam int unsigned PacketSlots = 1024;

  int unsigned model_packet_q;
  int unsigned model_open_q   [     NumVcs];
  int unsigned entry_packet_q [   NumBanks] [BankDepth];
  int unsigned packet_len_q   [PacketSlots];
  logic        packet_closed_q[PacketSlots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_packet_q <= 0;
    end else if (append_i) begin
      if (append_front_i.first) begin
        model_packet_q <= (model_packet_q + 1) % PacketSlots;
        model_open_q[append_vc_i] <= model_packet_q;
        entry_packet_q[append_ptr_i.bank][append_ptr_i.addr] <= model_packet_q;
        packet_len_q[model_packet_q] <= 1;
        packet_closed_q[model_packet_q] <= append_front_i.last;
      end else begin
        entry_packet_q[append_ptr_i.bank][append_ptr_i.addr] <= model_open_q[append_vc_i];
        packet_len_q[model_open_q[append_vc_i]] <= packet_len_q[model_open_q[append_vc_i]] + 1;
        packet_closed_q[model_open_q[append_vc_i]] <= append_front_i.last;
      end
    end
  end

  logic [NumQueues-1:0] front_len_match;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      logic [$clog2(PacketSlots)-1:0] packet;
      packet = $clog2(PacketSlots)'(entry_packet_q[head_q[q].bank][head_q[q].addr]);
      front_len_match[q] = !occupied[q] || !front_q[q].first ||
          (front_known_q[q] == packet_closed_q[packet] &&
           (!front_known_q[q] || 32'(front_len_q[q]) == packet_len_q[packet]));
    end
  end

  a_front_length :
  assert property (@(posedge clk) disable iff (!rst_n) &front_len_match);

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc_check
    a_total_sum :
    assert property (@(posedge clk) disable iff (!rst_n) total_sum[v] == int'(total_q[v]));
    a_open_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(open_count_q[v]) <= open_sum[v] && (open_i[v] || open_count_q[v] == '0));
  end

  // Folded over the queues to keep the simulation model's scopes few
  logic [NumQueues-1:0] queue_count_bound;
  logic [NumQueues-1:0] queue_single_entry;

  always_comb begin
    for (int q = 0; q < NumQueues; q++) begin
      queue_count_bound[q]  = 32'(count_q[q]) <= elh_pkg::in_buf_depth(Cfg.bank_depth);
      queue_single_entry[q] = count_q[q] != CountW'(1) || head_q[q] == tail_q[q];
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_count_bound);
  a_single_entry :
  assert property (@(posedge clk) disable iff (!rst_n) &queue_single_entry);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
