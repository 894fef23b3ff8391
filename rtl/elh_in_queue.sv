// ============================================================================
// elh_in_queue.sv : input-port VC queues and read scheduler
// ============================================================================

module elh_in_queue #(
    parameter  elh_pkg::cfg_t Cfg      = elh_pkg::CfgDefault,
    parameter  type           ptr_t    = logic,
    parameter  type           front_t  = logic,
    localparam int unsigned   T        = Cfg.tiles_per_side,
    localparam int unsigned   NumVcs   = elh_pkg::NumVcs,
    localparam int unsigned   NumBanks = elh_pkg::NumBanks,
    localparam int unsigned   VcWidth  = elh_pkg::VcWidth,
    localparam int unsigned   AgeWidth = elh_pkg::AgeWidth,
    localparam int unsigned   BankW    = $clog2(NumBanks),
    localparam int unsigned   ColW     = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   CountW   = $clog2(elh_pkg::in_buf_depth(Cfg.bank_depth) + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  append_i,
    input  logic   [ VcWidth-1:0] append_vc_i,
    input  ptr_t                  append_ptr_i,
    input  front_t                append_front_i,
    input  logic                  cut_i,
    input  logic                  write_i,
    input  logic   [   BankW-1:0] write_bank_i,
    input  logic                  read_valid_i,
    input  logic   [ VcWidth-1:0] read_vc_i,
    input  logic   [  NumVcs-1:0] drop_i,
    input  logic   [  NumVcs-1:0] row_ok_i       [     T],
    output logic                  pop_o,
    output logic   [ VcWidth-1:0] pop_vc_o,
    output ptr_t                  pop_ptr_o,
    output logic                  pop_first_o,
    output logic                  pop_last_o,
    output logic                  pop_miss_o,
    output logic   [    ColW-1:0] pop_col_o,
    output logic   [AgeWidth-1:0] pop_age_o,
    output logic                  pop_discard_o,
    output logic   [  NumVcs-1:0] blocked_o,
    output logic   [       T-1:0] column_wanted_o,
    output logic   [    ColW-1:0] follow_col_o   [NumVcs],
    output logic   [AgeWidth-1:0] follow_age_o   [NumVcs],
    output logic   [NumBanks-1:0] avoid_o,
    output logic   [NumBanks-1:0] avoid_queued_o,
    output logic   [NumBanks-1:0] avoid_read_o,
    output logic   [  CountW-1:0] count_o        [NumVcs]
);

  localparam int unsigned BankDepth = Cfg.bank_depth;

  // --------------------------------------------------------------------------
  // Per-entry state beside the banks
  // --------------------------------------------------------------------------
  // The scheduler needs the next entry's front in the cycle of the pop, so
  // only that part is in flops. The rest of the route sits in the route RAMs.
  ptr_t                 head_q      [  NumVcs];
  ptr_t                 tail_q      [  NumVcs];
  logic   [ CountW-1:0] count_q     [  NumVcs];
  front_t               front_q     [  NumVcs];

  logic                 pop;
  logic   [VcWidth-1:0] pop_vc;
  ptr_t                 pop_ptr;
  ptr_t                 stream_head;
  ptr_t                 pop_next;
  front_t               next_front;
  ptr_t                 bank_next   [NumBanks];
  ptr_t                 bank_stream [NumBanks];
  front_t               bank_front  [NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_entry
    ptr_t   next_mem [BankDepth];
    front_t front_mem[BankDepth];

    always_ff @(posedge clk) begin
      if (append_i && append_ptr_i.bank == BankW'(b)) begin
        front_mem[append_ptr_i.addr] <= append_front_i;
      end
      if (append_i && count_q[append_vc_i] != '0 && tail_q[append_vc_i].bank == BankW'(b)) begin
        next_mem[tail_q[append_vc_i].addr] <= append_ptr_i;
      end
    end

    assign bank_next[b]   = next_mem[pop_ptr.addr];
    assign bank_stream[b] = next_mem[stream_head.addr];
    assign bank_front[b]  = front_mem[pop_next.addr];
  end

  // --------------------------------------------------------------------------
  // Queues per VC
  // --------------------------------------------------------------------------
  assign pop_next   = bank_next[pop_ptr.bank];
  assign next_front = bank_front[pop_next.bank];

  for (genvar v = 0; v < NumVcs; v++) begin : g_queue
    logic append;
    logic remove;

    assign append = append_i && append_vc_i == VcWidth'(v);
    assign remove = pop && pop_vc == VcWidth'(v);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_q[v]  <= '0;
        tail_q[v]  <= '0;
        count_q[v] <= '0;
        front_q[v] <= '0;
      end else begin
        // A cut-through meets no pop and takes an empty queue, so it holds the
        // count, and the pointers and front it writes are unused. The late
        // decision then reaches only this enable.
        if (!cut_i) begin
          count_q[v] <= count_q[v] + CountW'(append) - CountW'(remove);
        end
        if (append) begin
          tail_q[v] <= append_ptr_i;
        end
        if (append && (count_q[v] == '0 || (count_q[v] == CountW'(1) && remove))) begin
          head_q[v]  <= append_ptr_i;
          front_q[v] <= append_front_i;
        end else if (remove) begin
          head_q[v]  <= pop_next;
          front_q[v] <= next_front;
        end
      end
    end
  end

  assign count_o = count_q;

  // --------------------------------------------------------------------------
  // Read scheduling
  // --------------------------------------------------------------------------
  logic [    ColW-1:0] follow_col_q[NumVcs];
  logic [AgeWidth-1:0] follow_age_q[NumVcs];

  logic [  NumVcs-1:0] discard;
  logic [    ColW-1:0] want_col    [NumVcs];
  logic [AgeWidth-1:0] want_age    [NumVcs];
  logic [  NumVcs-1:0] want;
  logic [  NumVcs-1:0] grant;
  logic                route_write;

  assign route_write = append_i && append_front_i.first;

  for (genvar v = 0; v < NumVcs; v++) begin : g_head
    logic occupied;
    logic clash;

    assign occupied = count_q[v] != '0;
    assign discard[v] = front_q[v].first ? front_q[v].bad : drop_i[v];
    assign want_col[v] = front_q[v].first ? front_q[v].col : follow_col_q[v];
    assign want_age[v] = front_q[v].first ? front_q[v].age : follow_age_q[v];

    // The bank written in this cycle was fixed a cycle ago, so the read goes
    // elsewhere and never collides with the write. A header read also stays
    // away from the route RAM that the link stage writes.
    assign clash = (write_i && write_bank_i == head_q[v].bank) ||
        (front_q[v].first && route_write && append_ptr_i.bank == head_q[v].bank);
    assign want[v] = occupied && (discard[v] || (!clash && row_ok_i[want_col[v]][v]));
    assign blocked_o[v] = occupied && !discard[v] && clash && row_ok_i[want_col[v]][v];
  end

  elh_arb_age #(
      .N   (NumVcs),
      .AgeW(AgeWidth)
  ) u_sched_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (want),
      .age_i    (want_age),
      .advance_i(pop),
      .gnt_o    (grant),
      .gnt_idx_o(pop_vc)
  );

  front_t pop_front;

  // The arbiter grants whenever any head wants, so the pop and the
  // cut-through decision behind it skip the age tree.
  assign pop       = |want;
  assign pop_ptr   = head_q[pop_vc];
  assign pop_front = front_q[pop_vc];

  // Route of the open packet, from its head's grant or cut-through, which
  // never meet in one cycle
  logic                follow_pop;
  logic                follow_load;
  logic [ VcWidth-1:0] follow_vc;
  logic [    ColW-1:0] follow_col;
  logic [AgeWidth-1:0] follow_age;

  assign follow_pop  = pop && !discard[pop_vc] && pop_front.first;
  assign follow_load = follow_pop || (cut_i && append_front_i.first);
  assign follow_vc   = pop ? pop_vc : append_vc_i;
  assign follow_col  = pop ? pop_front.col : append_front_i.col;
  assign follow_age  = pop ? pop_front.age : append_front_i.age;

  always_ff @(posedge clk) begin
    if (follow_load) begin
      follow_col_q[follow_vc] <= follow_col;
      follow_age_q[follow_vc] <= follow_age;
    end
  end

  assign follow_col_o = follow_col_q;
  assign follow_age_o = follow_age_q;

  // Columns that a queued head waits for, closed to cut-through
  always_comb begin
    column_wanted_o = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (count_q[v] != '0 && !discard[v]) begin
        column_wanted_o[want_col[v]] = 1'b1;
      end
    end
  end

  assign pop_o         = pop;
  assign pop_vc_o      = pop_vc;
  assign pop_ptr_o     = pop_ptr;
  assign pop_first_o   = pop_front.first;
  assign pop_last_o    = pop_front.last;
  assign pop_miss_o    = pop_front.miss;
  assign pop_col_o     = want_col[pop_vc];
  assign pop_age_o     = want_age[pop_vc];
  assign pop_discard_o = discard[pop_vc];

  // --------------------------------------------------------------------------
  // Bank steering
  // --------------------------------------------------------------------------
  // The write fixed now lands in the next cycle, when the queue read in the
  // last cycle reads the entry behind its present head. The bank of that read
  // is kept clear first, then the banks of the queue heads, so a queue that
  // formed in one bank drains once a second bank is awake, and last the bank
  // of the flit in the link stage, which is read if it fails to cut through.
  logic stream_follows;

  assign stream_head    = head_q[read_vc_i];
  assign stream_follows = read_valid_i && count_q[read_vc_i] > CountW'(1);

  always_comb begin
    avoid_read_o = '0;
    if (stream_follows) begin
      avoid_read_o[bank_stream[stream_head.bank].bank] = 1'b1;
    end
    avoid_queued_o = avoid_read_o;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (count_q[v] != '0) begin
        avoid_queued_o[head_q[v].bank] = 1'b1;
      end
    end
    avoid_o = avoid_queued_o;
    if (append_i) begin
      avoid_o[append_ptr_i.bank] = 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  front_t stored_front[NumBanks];

  for (genvar b = 0; b < NumBanks; b++) begin : g_stored
    assign stored_front[b] = g_entry[b].front_mem[pop_ptr.addr];
  end

  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count_q[pop_vc] != '0);
  a_pop_first_discard :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && pop_front.first |-> pop_discard_o == pop_front.bad);
  a_front_marks :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> pop_front.first == stored_front[pop_ptr.bank].first &&
              pop_front.last == stored_front[pop_ptr.bank].last);
  a_pop_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pop == (grant != '0));
  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cut_i |-> append_i && !pop);
  a_cut_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cut_i |-> count_q[append_vc_i] == '0);
  a_read_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && !pop_discard_o && pop_front.first |-> !pop_front.bad);

  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[v]) <= elh_pkg::in_buf_depth(
        Cfg.bank_depth
    ));
    a_single_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_q[v] == CountW'(1) |-> head_q[v] == tail_q[v]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
