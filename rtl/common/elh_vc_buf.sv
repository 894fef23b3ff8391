// ============================================================================
// elh_vc_buf.sv : shared flit buffer with per-VC linked lists
// ============================================================================

module elh_vc_buf #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned NumVcs = 8,
    parameter  type         meta_t = logic,
    parameter  type         data_t = logic,
    localparam int unsigned CntW   = $clog2(Depth + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         gate_en_i,
    input  logic                         early_i,
    input  logic                         wr_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] wr_vc_i,
    input  meta_t                        wr_meta_i,
    input  data_t                        wr_data_i,
    input  logic                         rd_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] rd_vc_i,
    input  logic  [elh_pkg::VcWidth-1:0] rd_data_vc_i,
    output data_t                        rd_data_o,
    input  logic  [elh_pkg::VcWidth-1:0] next_vc_i,
    output meta_t                        next_meta_o,
    output logic  [          NumVcs-1:0] head_valid_o,
    output meta_t                        head_meta_o [NumVcs],
    output logic  [            CntW-1:0] count_o     [NumVcs],
    output logic                         empty_o,
    output logic                         clk_on_o
);

  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;

  typedef logic [PtrW-1:0] ptr_t;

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
  data_t              data_q        [ Depth];
  meta_t              meta_q        [ Depth];
  ptr_t               next_q        [ Depth];
  ptr_t               head_q        [NumVcs];
  ptr_t               tail_q        [NumVcs];
  logic  [  CntW-1:0] count_q       [NumVcs];
  logic  [NumVcs-1:0] valid_q;
  logic  [  CntW-1:0] total_q;

  // Free list as a ring of entry indices
  ptr_t               free_q        [ Depth];
  ptr_t               free_rd_q;
  ptr_t               free_wr_q;

  // --------------------------------------------------------------------------
  // Allocate and release
  // --------------------------------------------------------------------------
  ptr_t               alloc;
  ptr_t               release_ptr;
  ptr_t               release_next;
  logic               write_to_idle;

  assign alloc = free_q[free_rd_q];
  assign release_ptr = head_q[rd_vc_i];
  assign release_next = next_q[release_ptr];

  // The written VC has no entry left after this cycle's read, so the new
  // entry becomes its head.
  assign write_to_idle = !valid_q[wr_vc_i] ||
      (rd_valid_i && (rd_vc_i == wr_vc_i) && (count_q[wr_vc_i] == CntW'(1)));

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
      next_q[tail_q[wr_vc_i]] <= alloc;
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
      for (int unsigned v = 0; v < NumVcs; v++) begin
        head_q[v]  <= '0;
        tail_q[v]  <= '0;
        count_q[v] <= '0;
      end
      valid_q    <= '0;
      total_q    <= '0;
      occupied_q <= 1'b0;
    end else begin
      if (rd_valid_i) begin
        head_q[rd_vc_i] <= release_next;
      end
      if (wr_valid_i) begin
        tail_q[wr_vc_i] <= alloc;
        if (write_to_idle) begin
          head_q[wr_vc_i] <= alloc;
        end
      end

      for (int unsigned v = 0; v < NumVcs; v++) begin
        count_q[v] <= count_next[v];
        valid_q[v] <= count_next[v] != '0;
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
  // Outputs
  // --------------------------------------------------------------------------
  // Metadata of every list head, flit data of one head and metadata of the
  // flit behind one head
  for (genvar v = 0; v < NumVcs; v++) begin : g_head
    assign head_meta_o[v] = meta_q[head_q[v]];
  end

  assign rd_data_o    = data_q[head_q[rd_data_vc_i]];
  assign next_meta_o  = meta_q[next_q[head_q[next_vc_i]]];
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
  end

  // Credit rule and list walk over the registered state
  logic [31:0] shared_used;
  logic [31:0] count_sum;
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
      if (count_q[v] > 1) begin
        shared_used += 32'(count_q[v]) - 1;
      end
      entry = 32'(head_q[v]);
      for (int unsigned n = 0; n < 32'(count_q[v]); n++) begin
        if (entry >= Depth) begin
          lists_sound = 1'b0;
          break;
        end
        seen[entry]++;
        if (n + 1 == 32'(count_q[v])) begin
          if (entry != 32'(tail_q[v])) lists_sound = 1'b0;
        end else begin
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
  end

  a_write_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid_i |-> (32'(wr_vc_i) < NumVcs) &&
                     ((count_q[wr_vc_i] == '0) || (shared_used < Depth - NumVcs)));
  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> (32'(rd_vc_i) < NumVcs) && valid_q[rd_vc_i]);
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

  // Entry order per VC. Every read releases the oldest entry written to its
  // VC, and a write never takes an entry that is still held, so each flit
  // leaves exactly once and in order.
  ptr_t        written_q    [NumVcs] [$];
  ptr_t        oldest       [NumVcs];
  logic [31:0] written_count[NumVcs];
  logic        alloc_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        written_q[v].delete();
      end
    end else begin
      if (rd_valid_i && 32'(rd_vc_i) < NumVcs && written_q[rd_vc_i].size() != 0) begin
        void'(written_q[rd_vc_i].pop_front());
      end
      if (wr_valid_i && 32'(wr_vc_i) < NumVcs) begin
        written_q[wr_vc_i].push_back(alloc);
      end
    end
  end

  always_comb begin
    alloc_held = 1'b0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      written_count[v] = 32'(written_q[v].size());
      oldest[v] = written_q[v].size() != 0 ? written_q[v][0] : '0;
      for (int unsigned n = 0; n < written_q[v].size(); n++) begin
        if (written_q[v][n] == alloc && !(rd_valid_i && rd_vc_i == elh_pkg::VcWidth'(v) && n == 0))
        begin
          alloc_held = 1'b1;
        end
      end
    end
  end

  a_read_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_i |-> (written_count[rd_vc_i] != 0) && (release_ptr == oldest[rd_vc_i]));
  a_write_unheld :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> !alloc_held);

  for (genvar v = 0; v < NumVcs; v++) begin : g_order
    a_count_written :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[v]) == written_count[v]);
  end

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
