// ============================================================================
// elh_formal_vc_buf.sv : one tagged flit through the VC lists
// ============================================================================

module elh_formal_vc_buf #(
    parameter int unsigned Depth  = 10,
    parameter int unsigned NumVcs = 8
) (
    input logic                        clk,
    input logic                        gate_en,
    input logic                        early,
    input logic                        wr_valid,
    input logic [elh_pkg::VcWidth-1:0] wr_vc,
    input logic                        wr_tag,
    input logic                        rd_valid,
    input logic [elh_pkg::VcWidth-1:0] rd_vc,
    input logic [elh_pkg::VcWidth-1:0] rd_data_vc,
    input logic [elh_pkg::VcWidth-1:0] next_vc
);

  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SumW = CntW + 3;
  localparam int unsigned SharedDepth = Depth - NumVcs;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  // The solver starts every other register at a free value.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Buffer
  // --------------------------------------------------------------------------
  // Data and metadata are one bit each, set only on the tagged flit.
  logic              write_tagged;
  logic              rd_data;
  logic              next_meta;
  logic [NumVcs-1:0] head_valid;
  logic              head_meta    [NumVcs];
  logic [  CntW-1:0] count        [NumVcs];
  logic              empty;
  logic              clk_on;

  elh_vc_buf #(
      .Depth (Depth),
      .NumVcs(NumVcs),
      .meta_t(logic),
      .data_t(logic)
  ) u_buf (
      .clk         (clk),
      .rst_n       (rst_n),
      .gate_en_i   (gate_en),
      .early_i     (early),
      .wr_valid_i  (wr_valid),
      .wr_vc_i     (wr_vc),
      .wr_meta_i   (write_tagged),
      .wr_data_i   (write_tagged),
      .rd_valid_i  (rd_valid),
      .rd_vc_i     (rd_vc),
      .rd_data_vc_i(rd_data_vc),
      .rd_data_o   (rd_data),
      .next_vc_i   (next_vc),
      .next_meta_o (next_meta),
      .head_valid_o(head_valid),
      .head_meta_o (head_meta),
      .count_o     (count),
      .empty_o     (empty),
      .clk_on_o    (clk_on)
  );

  // --------------------------------------------------------------------------
  // Credit rule at the writer
  // --------------------------------------------------------------------------
  logic [SumW-1:0] total;
  logic [SumW-1:0] shared;

  always_comb begin
    total  = '0;
    shared = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      total += SumW'(count[v]);
      if (count[v] > CntW'(1)) begin
        shared += SumW'(count[v]) - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (32'(wr_vc) < NumVcs && 32'(rd_vc) < NumVcs);
      assume (32'(rd_data_vc) < NumVcs && 32'(next_vc) < NumVcs);
      assume (!wr_valid || count[wr_vc] == '0 || shared < SumW'(SharedDepth));
      assume (!rd_valid || head_valid[rd_vc]);
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // One write, picked by the solver, carries the tag. ahead_q counts the
  // flits in front of it on its VC.
  logic                        tracked_q;
  logic                        delivered_q;
  logic [elh_pkg::VcWidth-1:0] tracked_vc_q;
  logic [            CntW-1:0] ahead_q;
  logic                        read_tracked;
  logic                        read_ahead;

  assign write_tagged = wr_valid && wr_tag && !tracked_q && !delivered_q;
  assign read_tracked = tracked_q && rd_valid && rd_vc == tracked_vc_q && ahead_q == '0;
  assign read_ahead   = tracked_q && rd_valid && rd_vc == tracked_vc_q && ahead_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q    <= 1'b0;
      delivered_q  <= 1'b0;
      tracked_vc_q <= '0;
      ahead_q      <= '0;
    end else begin
      if (write_tagged) begin
        tracked_q    <= 1'b1;
        tracked_vc_q <= wr_vc;
        ahead_q      <= count[wr_vc] - CntW'(rd_valid && rd_vc == wr_vc);
      end
      if (read_tracked) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
      if (read_ahead) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry ownership
  // --------------------------------------------------------------------------
  // Each entry is free or holds position pos of the list of VC vc. The
  // invariants below tie the pointers of the buffer to this map, which makes
  // the properties inductive.
  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;

  logic [           Depth-1:0] used_q;
  logic [elh_pkg::VcWidth-1:0] owner_q         [Depth];
  logic [            CntW-1:0] position_q      [Depth];
  logic [            PtrW-1:0] tracked_entry_q;
  logic [            PtrW-1:0] alloc;

  assign alloc = u_buf.alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q          <= '0;
      tracked_entry_q <= '0;
      for (int unsigned e = 0; e < Depth; e++) begin
        owner_q[e]    <= '0;
        position_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (rd_valid && used_q[e] && owner_q[e] == rd_vc) begin
          if (position_q[e] == '0) begin
            used_q[e] <= 1'b0;
          end else begin
            position_q[e] <= position_q[e] - 1'b1;
          end
        end
        if (wr_valid && 32'(alloc) == e) begin
          used_q[e]     <= 1'b1;
          owner_q[e]    <= wr_vc;
          position_q[e] <= count[wr_vc] - CntW'(rd_valid && rd_vc == wr_vc);
        end
      end
      if (write_tagged) begin
        tracked_entry_q <= alloc;
      end
    end
  end

  function automatic logic in_window(int unsigned slot, logic [PtrW-1:0] first,
                                     logic [CntW-1:0] held);
    int unsigned offset;
    offset = (slot + Depth - 32'(first)) % Depth;
    return offset + 32'(held) < Depth;
  endfunction

  logic [SumW-1:0] used_count;

  always_comb begin
    used_count = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      used_count += SumW'(used_q[e]);
    end
  end

  always_comb begin
    if (rst_n) begin
      // Lists
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (32'(u_buf.head_q[v]) < Depth && 32'(u_buf.tail_q[v]) < Depth);
        assert (u_buf.valid_q[v] == (count[v] != '0));
        if (count[v] != '0) begin
          assert (used_q[u_buf.head_q[v]] && owner_q[u_buf.head_q[v]] == v &&
                  position_q[u_buf.head_q[v]] == '0);
          assert (used_q[u_buf.tail_q[v]] && owner_q[u_buf.tail_q[v]] == v &&
                  position_q[u_buf.tail_q[v]] == count[v] - 1'b1);
        end
      end
      for (int unsigned e = 0; e < Depth; e++) begin
        assert (32'(u_buf.next_q[e]) < Depth);
        if (used_q[e]) begin
          assert (32'(owner_q[e]) < NumVcs && position_q[e] < count[owner_q[e]]);
          if (position_q[e] + 1'b1 < count[owner_q[e]]) begin
            assert (used_q[u_buf.next_q[e]] && owner_q[u_buf.next_q[e]] == owner_q[e] &&
                    position_q[u_buf.next_q[e]] == position_q[e] + 1'b1);
          end
          assert (u_buf.meta_q[e] == (tracked_q && tracked_entry_q == e));
          assert (u_buf.data_q[e] == (tracked_q && tracked_entry_q == e));
        end
        for (int unsigned f = e + 1; f < Depth; f++) begin
          assert (!(used_q[e] && used_q[f] && owner_q[e] == owner_q[f] &&
                    position_q[e] == position_q[f]));
        end
      end
      assert (SumW'(u_buf.total_q) == total && used_count == total);
      assert (u_buf.occupied_q == (total != '0));
      assert (shared <= SumW'(SharedDepth));

      // Free ring
      assert (32'(u_buf.free_rd_q) < Depth);
      assert (32'(u_buf.free_wr_q) == (32'(u_buf.free_rd_q) + Depth - 32'(total)) % Depth);
      for (int unsigned i = 0; i < Depth; i++) begin
        if (in_window(i, u_buf.free_rd_q, u_buf.total_q)) begin
          assert (32'(u_buf.free_q[i]) < Depth && !used_q[u_buf.free_q[i]]);
          for (int unsigned j = i + 1; j < Depth; j++) begin
            if (in_window(j, u_buf.free_rd_q, u_buf.total_q)) begin
              assert (u_buf.free_q[i] != u_buf.free_q[j]);
            end
          end
        end
      end

      // Tagged entry
      if (tracked_q) begin
        assert (32'(tracked_entry_q) < Depth);
        assert (used_q[tracked_entry_q] && owner_q[tracked_entry_q] == tracked_vc_q &&
                position_q[tracked_entry_q] == ahead_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Every head shows the tag exactly when it is the tagged flit, so the flit
  // is neither lost, reordered nor duplicated, also after its read.
  always_comb begin
    if (rst_n) begin
      p_held : assert (!tracked_q || count[tracked_vc_q] > ahead_q);
      p_one : assert (!(tracked_q && delivered_q));
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (!head_valid[v] ||
                head_meta[v] == (tracked_q && tracked_vc_q == v && ahead_q == '0));
        assert (head_valid[v] == (count[v] != '0));
      end
      p_data :
      assert (!head_valid[rd_data_vc] ||
                       rd_data == (tracked_q && tracked_vc_q == rd_data_vc && ahead_q == '0));
      p_next :
      assert (count[next_vc] < CntW'(2) ||
                       next_meta == (tracked_q && tracked_vc_q == next_vc && ahead_q == CntW'(1)));
      p_total : assert (total <= SumW'(Depth));
      p_empty : assert (empty == (total == '0));
      // The clock gate is modelled as a wire, which holds because every
      // gated register changes only on a write.
      p_gate_write : assert (!wr_valid || clk_on);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (read_tracked);
      c_delivered_behind_full : cover (read_tracked && total == SumW'(Depth) && ahead_q == '0);
      c_deep : cover (tracked_q && ahead_q == CntW'(SharedDepth));
    end
  end

endmodule
