// ============================================================================
// elh_vc_buf.sv : shared flit buffer with linked lists per VC
// ============================================================================

module elh_vc_buf #(
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned NumVcs     = 8,
    parameter  int unsigned ListsPerVc = 1,
    parameter  type         meta_t     = logic,
    parameter  type         data_t     = logic,
    localparam int unsigned CntW       = $clog2(Depth + 1),
    localparam int unsigned ListW      = ListsPerVc > 1 ? $clog2(ListsPerVc) : 1,
    localparam int unsigned NumLists   = NumVcs * ListsPerVc
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         gate_en_i,
    input  logic                         early_i,
    input  logic                         wr_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] wr_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // With one list per VC the list inputs are not read
    input  logic  [           ListW-1:0] wr_list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         wr_open_i,
    input  logic                         wr_close_i,
    input  meta_t                        wr_meta_i,
    input  data_t                        wr_data_i,
    input  logic                         rd_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] rd_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [           ListW-1:0] rd_list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic  [elh_pkg::VcWidth-1:0] rd_data_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [           ListW-1:0] rd_data_list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output data_t                        rd_data_o,
    input  logic  [elh_pkg::VcWidth-1:0] next_vc_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic  [           ListW-1:0] next_list_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         next_valid_o,
    output logic                         next_open_o,
    output meta_t                        next_meta_o,
    output logic  [        NumLists-1:0] head_valid_o,
    output logic  [        NumLists-1:0] head_open_o,
    output meta_t                        head_meta_o   [NumLists],
    output logic  [            CntW-1:0] count_o       [  NumVcs],
    output logic                         empty_o,
    output logic                         clk_on_o
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned IndexW = NumLists > 1 ? $clog2(NumLists) : 1;

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [IndexW-1:0] index_t;

  // List v x ListsPerVc + n is list n of VC v
  function automatic index_t list_index(logic [elh_pkg::VcWidth-1:0] vc, logic [ListW-1:0] list);
    if (ListsPerVc == 1) begin
      return index_t'(vc);
    end
    return index_t'(32'(vc) * ListsPerVc + 32'(list));
  endfunction

  // --------------------------------------------------------------------------
  // Clock gate
  // --------------------------------------------------------------------------
  // A read needs a held flit, so occupied_q already covers it and the late
  // grant stays off the gate enable.
  logic gclk;
  logic occupied_q;

  assign clk_on_o = early_i || wr_valid_i || occupied_q;

  elh_clk_gate u_clk_gate (
      .clk      (clk),
      .en_i     (clk_on_o || !gate_en_i),
      .test_en_i(1'b0),
      .gclk_o   (gclk)
  );

  // --------------------------------------------------------------------------
  // List state
  // --------------------------------------------------------------------------
  data_t                 data_q        [   Depth];
  meta_t                 meta_q        [   Depth];
  ptr_t                  next_q        [   Depth];
  ptr_t                  head_q        [NumLists];
  ptr_t                  tail_q        [NumLists];
  meta_t                 head_meta_q   [NumLists];
  logic   [NumLists-1:0] valid_q;
  logic   [    CntW-1:0] count_q       [  NumVcs];
  logic   [    CntW-1:0] total_q;

  // Free list as a ring of entry indices
  ptr_t                  free_q        [   Depth];
  ptr_t                  free_rd_q;
  ptr_t                  free_wr_q;

  // First flit of the open packet of each VC, while it is held
  logic   [  NumVcs-1:0] open_q;
  ptr_t                  open_ptr_q    [  NumVcs];

  // --------------------------------------------------------------------------
  // Allocate and release
  // --------------------------------------------------------------------------
  index_t                wr_index;
  index_t                rd_index;
  ptr_t                  alloc;
  ptr_t                  release_ptr;
  ptr_t                  release_next;
  logic                  release_last;
  logic                  write_to_idle;

  assign wr_index = list_index(wr_vc_i, wr_list_i);
  assign rd_index = list_index(rd_vc_i, rd_list_i);
  assign alloc = free_q[free_rd_q];
  assign release_ptr = head_q[rd_index];
  assign release_next = next_q[release_ptr];
  assign release_last = release_ptr == tail_q[rd_index];

  // The written list has no entry left after this cycle's read, so the new
  // entry becomes its head.
  assign write_to_idle = !valid_q[wr_index] ||
      (rd_valid_i && (rd_index == wr_index) && release_last);

  function automatic ptr_t ring_next(ptr_t ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  always_ff @(posedge gclk) begin
    if (wr_valid_i) begin
      data_q[alloc] <= wr_data_i;
      meta_q[alloc] <= wr_meta_i;
    end
  end

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        next_q[e] <= '0;
      end
    end else if (wr_valid_i && !write_to_idle) begin
      next_q[tail_q[wr_index]] <= alloc;
    end
  end

  // Head fields in flops, loaded from the write or from the entry behind a
  // read head. A read mux per list head would cost more.
  always_ff @(posedge gclk) begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      if (wr_valid_i && write_to_idle && wr_index == index_t'(l)) begin
        head_meta_q[l] <= wr_meta_i;
      end else if (rd_valid_i && rd_index == index_t'(l)) begin
        head_meta_q[l] <= meta_q[release_next];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pointers and counts
  // --------------------------------------------------------------------------
  logic [CntW-1:0] count_next[NumVcs];

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      count_next[v] = count_q[v];
      if (wr_valid_i && (wr_vc_i == elh_pkg::VcWidth'(v))) begin
        count_next[v] = count_next[v] + 1'b1;
      end
      if (rd_valid_i && (rd_vc_i == elh_pkg::VcWidth'(v))) begin
        count_next[v] = count_next[v] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        head_q[l] <= '0;
        tail_q[l] <= '0;
      end
      for (int unsigned v = 0; v < NumVcs; v++) begin
        count_q[v] <= '0;
      end
      valid_q    <= '0;
      total_q    <= '0;
      occupied_q <= 1'b0;
    end else begin
      if (rd_valid_i) begin
        head_q[rd_index] <= release_next;
        if (release_last) begin
          valid_q[rd_index] <= 1'b0;
        end
      end
      if (wr_valid_i) begin
        tail_q[wr_index]  <= alloc;
        valid_q[wr_index] <= 1'b1;
        if (write_to_idle) begin
          head_q[wr_index] <= alloc;
        end
      end

      for (int unsigned v = 0; v < NumVcs; v++) begin
        count_q[v] <= count_next[v];
      end

      if (wr_valid_i && !rd_valid_i) begin
        total_q    <= total_q + 1'b1;
        occupied_q <= 1'b1;
      end else if (rd_valid_i && !wr_valid_i) begin
        total_q    <= total_q - 1'b1;
        occupied_q <= total_q != CntW'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        free_q[e] <= ptr_t'(e);
      end
      free_rd_q <= '0;
      free_wr_q <= '0;
    end else begin
      if (wr_valid_i) begin
        free_rd_q <= ring_next(free_rd_q);
      end
      if (rd_valid_i) begin
        free_q[free_wr_q] <= release_ptr;
        free_wr_q         <= ring_next(free_wr_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Open packets
  // --------------------------------------------------------------------------
  // A write with wr_open_i marks its entry as the first flit of the VC's open
  // packet. The mark ends when that flit is read or when a write with
  // wr_close_i ends the packet. A marked entry is held in one list only, so a
  // list head or a flit behind one is marked exactly when its entry matches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        open_ptr_q[v] <= '0;
      end
    end else begin
      if (rd_valid_i && open_q[rd_vc_i] && release_ptr == open_ptr_q[rd_vc_i]) begin
        open_q[rd_vc_i] <= 1'b0;
      end
      if (wr_valid_i && wr_open_i) begin
        open_q[wr_vc_i]     <= 1'b1;
        open_ptr_q[wr_vc_i] <= alloc;
      end else if (wr_valid_i && wr_close_i) begin
        open_q[wr_vc_i] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  // Fields of every list head, flit data of one head and fields of the flit
  // behind one head
  index_t data_index;
  index_t next_index;
  ptr_t   next_ptr;

  assign data_index = list_index(rd_data_vc_i, rd_data_list_i);
  assign next_index = list_index(next_vc_i, next_list_i);
  assign next_ptr   = next_q[head_q[next_index]];

  for (genvar l = 0; l < NumLists; l++) begin : g_head
    localparam int unsigned Vc = l / ListsPerVc;
    assign head_open_o[l] = valid_q[l] && open_q[Vc] && head_q[l] == open_ptr_q[Vc];
  end

  assign head_meta_o  = head_meta_q;
  assign rd_data_o    = data_q[head_q[data_index]];
  assign next_meta_o  = meta_q[next_ptr];
  assign next_valid_o = valid_q[next_index] && head_q[next_index] != tail_q[next_index];
  assign next_open_o  = next_valid_o && open_q[next_vc_i] && next_ptr == open_ptr_q[next_vc_i];
  assign head_valid_o = valid_q;
  assign count_o      = count_q;
  assign empty_o      = !occupied_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Depth >= NumVcs)
    else $fatal(1, "elh_vc_buf: Depth below NumVcs");
    assert (ListsPerVc >= 1 && (ListsPerVc & (ListsPerVc - 1)) == 0)
    else $fatal(1, "elh_vc_buf: ListsPerVc must be a power of two");
  end

  // Credit rule and list walk over the registered state
  logic [31:0] shared_used;
  logic [31:0] count_sum;
  logic [31:0] list_sum    [NumVcs];
  logic        lists_sound;

  always_comb begin
    int unsigned seen  [Depth];
    int unsigned entry;
    shared_used = '0;
    count_sum   = '0;
    lists_sound = 1'b1;
    for (int unsigned e = 0; e < Depth; e++) begin
      seen[e] = 0;
    end
    for (int unsigned v = 0; v < NumVcs; v++) begin
      count_sum += 32'(count_q[v]);
      list_sum[v] = '0;
      if (count_q[v] > 1) begin
        shared_used += 32'(count_q[v]) - 1;
      end
    end
    for (int unsigned l = 0; l < NumLists; l++) begin
      if (valid_q[l]) begin
        entry = 32'(head_q[l]);
        for (int unsigned n = 0; n < Depth; n++) begin
          if (entry >= Depth) begin
            lists_sound = 1'b0;
            break;
          end
          seen[entry]++;
          list_sum[l/ListsPerVc]++;
          if (entry == 32'(tail_q[l])) break;
          if (n + 1 == Depth) lists_sound = 1'b0;
          entry = 32'(next_q[entry]);
        end
      end
    end
    // Constant bound, because total_q holds any value before reset.
    entry = 32'(free_rd_q);
    for (int unsigned n = 0; n < Depth; n++) begin
      if (n + 32'(total_q) < Depth) begin
        if (32'(free_q[entry]) >= Depth) begin
          lists_sound = 1'b0;
        end else begin
          seen[free_q[entry]]++;
        end
        entry = (entry == Depth - 1) ? 0 : entry + 1;
      end
    end
    for (int unsigned e = 0; e < Depth; e++) begin
      if (seen[e] != 1) lists_sound = 1'b0;
    end
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (list_sum[v] != 32'(count_q[v])) lists_sound = 1'b0;
    end
  end

  a_write_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_i |-> (32'(wr_vc_i) < NumVcs) && (32'(wr_list_i) < ListsPerVc) &&
                     ((count_q[wr_vc_i] == '0) || (shared_used < Depth - NumVcs)));
  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> (32'(rd_vc_i) < NumVcs) && (32'(rd_list_i) < ListsPerVc) &&
                     valid_q[rd_index]);
  a_count_sum :
  assert property (@(posedge clk) disable iff (!rst_n) count_sum == 32'(total_q));
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(total_q) <= Depth);
  a_free_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(free_wr_q) == (32'(free_rd_q) + Depth - 32'(total_q)) % Depth);
  a_lists_sound :
  assert property (@(posedge clk) disable iff (!rst_n) lists_sound);
  a_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) occupied_q == (total_q != '0));

  // Entry order per list. Every read releases the oldest entry written to its
  // list, and a write never takes an entry that is still held, so each flit
  // leaves exactly once and in order.
  ptr_t        written_q    [NumLists] [$];
  ptr_t        oldest       [NumLists];
  logic [31:0] written_count[  NumVcs];
  logic        alloc_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        written_q[l].delete();
      end
    end else begin
      if (rd_valid_i && 32'(rd_index) < NumLists && written_q[rd_index].size() != 0) begin
        void'(written_q[rd_index].pop_front());
      end
      if (wr_valid_i && 32'(wr_index) < NumLists) begin
        written_q[wr_index].push_back(alloc);
      end
    end
  end

  always_comb begin
    alloc_held = 1'b0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      written_count[v] = '0;
    end
    for (int unsigned l = 0; l < NumLists; l++) begin
      written_count[l/ListsPerVc] += 32'(written_q[l].size());
      oldest[l] = written_q[l].size() != 0 ? written_q[l][0] : '0;
      for (int unsigned n = 0; n < written_q[l].size(); n++) begin
        if (written_q[l][n] == alloc && !(rd_valid_i && rd_index == index_t'(l) && n == 0)) begin
          alloc_held = 1'b1;
        end
      end
    end
  end

  // The queues stay out of the assertions themselves, because the simulation
  // model would keep a sampled copy of every queue in each instance.
  logic read_held;

  assign read_held = written_q[rd_index].size() != 0;

  a_read_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> read_held && (release_ptr == oldest[rd_index]));
  a_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> !alloc_held);

  // Checks per list and VC are folded into one assertion each, because a
  // labelled assertion in a generate loop costs the simulation model one
  // scope per instance and index, which stalled the full-preset compile.
  logic [NumLists-1:0] list_written;
  logic [NumLists-1:0] list_meta;
  logic [  NumVcs-1:0] vc_written;
  logic [  NumVcs-1:0] vc_open_held;

  always_comb begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      list_written[l] = valid_q[l] == (written_q[l].size() != 0);
      list_meta[l]    = !valid_q[l] || head_meta_q[l] == meta_q[head_q[l]];
    end

    // The marked entry of an open packet is held in a list of its VC
    for (int unsigned v = 0; v < NumVcs; v++) begin
      vc_written[v]   = 32'(count_q[v]) == written_count[v];
      vc_open_held[v] = !open_q[v];
      for (int unsigned l = v * ListsPerVc; l < (v + 1) * ListsPerVc; l++) begin
        for (int unsigned n = 0; n < written_q[l].size(); n++) begin
          if (written_q[l][n] == open_ptr_q[v]) vc_open_held[v] = 1'b1;
        end
      end
    end
  end

  a_count_written :
  assert property (@(posedge clk) disable iff (!rst_n) &vc_written);
  a_valid_written :
  assert property (@(posedge clk) disable iff (!rst_n) &list_written);
  a_head_meta :
  assert property (@(posedge clk) disable iff (!rst_n) &list_meta);
  a_open_held :
  assert property (@(posedge clk) disable iff (!rst_n) &vc_open_held);

  // A gated buffer holds nothing and sees no write or read in that cycle
  a_clock_write :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> clk_on_o);
  a_clock_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_i |-> clk_on_o);
  a_gated_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !clk_on_o |-> total_q == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
