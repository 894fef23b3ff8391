// ============================================================================
// elh_formal_vc_buf.sv : one tagged flit through the VC lists
// ============================================================================

module elh_formal_vc_buf #(
    parameter  int unsigned Depth      = 10,
    parameter  int unsigned NumVcs     = 8,
    parameter  int unsigned ListsPerVc = 1,
    localparam int unsigned ListW      = ListsPerVc > 1 ? $clog2(ListsPerVc) : 1
) (
    input logic                        clk,
    input logic                        gate_en,
    input logic                        early,
    input logic                        wr_valid,
    input logic [elh_pkg::VcWidth-1:0] wr_vc,
    input logic [           ListW-1:0] wr_list,
    input logic                        wr_tag,
    input logic                        wr_open,
    input logic                        wr_close,
    input logic                        rd_valid,
    input logic [elh_pkg::VcWidth-1:0] rd_vc,
    input logic [           ListW-1:0] rd_list,
    input logic [elh_pkg::VcWidth-1:0] rd_data_vc,
    input logic [           ListW-1:0] rd_data_list,
    input logic [elh_pkg::VcWidth-1:0] next_vc,
    input logic [           ListW-1:0] next_list
);

  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SumW = CntW + 3;
  localparam int unsigned SharedDepth = Depth - NumVcs;
  localparam int unsigned NumLists = NumVcs * ListsPerVc;
  localparam int unsigned IndexW = NumLists > 1 ? $clog2(NumLists) : 1;

  typedef logic [IndexW-1:0] index_t;

  function automatic index_t list_of(logic [elh_pkg::VcWidth-1:0] vc, logic [ListW-1:0] list);
    return index_t'(32'(vc) * ListsPerVc + (ListsPerVc > 1 ? 32'(list) : 0));
  endfunction

  function automatic int unsigned vc_of(index_t index);
    return 32'(index) / ListsPerVc;
  endfunction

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
  logic                write_tagged;
  logic                rd_data;
  logic                next_meta;
  logic                next_valid;
  logic                next_open;
  logic [NumLists-1:0] head_valid;
  logic [NumLists-1:0] head_open;
  logic                head_meta    [NumLists];
  logic [    CntW-1:0] count        [  NumVcs];
  logic                empty;
  logic                clk_on;

  elh_vc_buf #(
      .Depth     (Depth),
      .NumVcs    (NumVcs),
      .ListsPerVc(ListsPerVc),
      .meta_t    (logic),
      .data_t    (logic)
  ) u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate_en_i     (gate_en),
      .early_i       (early),
      .wr_valid_i    (wr_valid),
      .wr_vc_i       (wr_vc),
      .wr_list_i     (wr_list),
      .wr_open_i     (wr_open),
      .wr_close_i    (wr_close),
      .wr_meta_i     (write_tagged),
      .wr_data_i     (write_tagged),
      .rd_valid_i    (rd_valid),
      .rd_vc_i       (rd_vc),
      .rd_list_i     (rd_list),
      .rd_data_vc_i  (rd_data_vc),
      .rd_data_list_i(rd_data_list),
      .rd_data_o     (rd_data),
      .next_vc_i     (next_vc),
      .next_list_i   (next_list),
      .next_valid_o  (next_valid),
      .next_open_o   (next_open),
      .next_meta_o   (next_meta),
      .head_valid_o  (head_valid),
      .head_open_o   (head_open),
      .head_meta_o   (head_meta),
      .count_o       (count),
      .empty_o       (empty),
      .clk_on_o      (clk_on)
  );

  // --------------------------------------------------------------------------
  // Credit rule at the writer
  // --------------------------------------------------------------------------
  index_t            wr_index;
  index_t            rd_index;
  index_t            data_index;
  index_t            next_index;
  logic   [SumW-1:0] total;
  logic   [SumW-1:0] shared;

  assign wr_index   = list_of(wr_vc, wr_list);
  assign rd_index   = list_of(rd_vc, rd_list);
  assign data_index = list_of(rd_data_vc, rd_data_list);
  assign next_index = list_of(next_vc, next_list);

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

  // Lengths of the lists, kept beside the buffer
  logic [CntW-1:0] length_q[NumLists];

  always_comb begin
    if (rst_n) begin
      assume (32'(wr_vc) < NumVcs && 32'(rd_vc) < NumVcs);
      assume (32'(rd_data_vc) < NumVcs && 32'(next_vc) < NumVcs);
      assume (32'(wr_list) < ListsPerVc && 32'(rd_list) < ListsPerVc);
      assume (32'(rd_data_list) < ListsPerVc && 32'(next_list) < ListsPerVc);
      assume (!wr_valid || count[wr_vc] == '0 || shared < SumW'(SharedDepth));
      assume (!rd_valid || length_q[rd_index] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // One write, picked by the solver, carries the tag. ahead_q counts the
  // flits in front of it on its list.
  logic              tracked_q;
  logic              delivered_q;
  index_t            tracked_list_q;
  logic   [CntW-1:0] ahead_q;
  logic              read_tracked;
  logic              read_ahead;

  assign write_tagged = wr_valid && wr_tag && !tracked_q && !delivered_q;
  assign read_tracked = tracked_q && rd_valid && rd_index == tracked_list_q && ahead_q == '0;
  assign read_ahead   = tracked_q && rd_valid && rd_index == tracked_list_q && ahead_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q      <= 1'b0;
      delivered_q    <= 1'b0;
      tracked_list_q <= '0;
      ahead_q        <= '0;
    end else begin
      if (write_tagged) begin
        tracked_q      <= 1'b1;
        tracked_list_q <= wr_index;
        ahead_q        <= length_q[wr_index] - CntW'(rd_valid && rd_index == wr_index);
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
  // Each entry is free or holds position pos of list l, and it may carry the
  // mark of its VC's open packet. The invariants below tie the pointers of
  // the buffer to this map, which makes the properties inductive.
  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;

  logic   [Depth-1:0] used_q;
  logic   [Depth-1:0] marked_q;
  index_t             owner_q         [Depth];
  logic   [ CntW-1:0] position_q      [Depth];
  logic   [ PtrW-1:0] tracked_entry_q;
  logic   [ PtrW-1:0] alloc;

  assign alloc = u_buf.alloc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q          <= '0;
      marked_q        <= '0;
      tracked_entry_q <= '0;
      for (int unsigned l = 0; l < NumLists; l++) begin
        length_q[l] <= '0;
      end
      for (int unsigned e = 0; e < Depth; e++) begin
        owner_q[e]    <= '0;
        position_q[e] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        length_q[l] <= length_q[l] + CntW'(wr_valid && wr_index == index_t'(l))
                                   - CntW'(rd_valid && rd_index == index_t'(l));
      end
      for (int unsigned e = 0; e < Depth; e++) begin
        if (rd_valid && used_q[e] && owner_q[e] == rd_index) begin
          if (position_q[e] == '0) begin
            used_q[e]   <= 1'b0;
            marked_q[e] <= 1'b0;
          end else begin
            position_q[e] <= position_q[e] - 1'b1;
          end
        end
        // A new mark or a close ends the mark of the VC
        if (wr_valid && (wr_open || wr_close) && vc_of(owner_q[e]) == 32'(wr_vc)) begin
          marked_q[e] <= 1'b0;
        end
        if (wr_valid && 32'(alloc) == e) begin
          used_q[e]     <= 1'b1;
          marked_q[e]   <= wr_open;
          owner_q[e]    <= wr_index;
          position_q[e] <= length_q[wr_index] - CntW'(rd_valid && rd_index == wr_index);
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
  logic [SumW-1:0] length_sum [NumVcs];

  always_comb begin
    used_count = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      used_count += SumW'(used_q[e]);
    end
    for (int unsigned v = 0; v < NumVcs; v++) begin
      length_sum[v] = '0;
      for (int unsigned n = 0; n < ListsPerVc; n++) begin
        length_sum[v] += SumW'(length_q[v*ListsPerVc+n]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Lists
      for (int unsigned l = 0; l < NumLists; l++) begin
        assert (32'(u_buf.head_q[l]) < Depth && 32'(u_buf.tail_q[l]) < Depth);
        assert (u_buf.valid_q[l] == (length_q[l] != '0));
        if (length_q[l] != '0) begin
          assert (used_q[u_buf.head_q[l]] && owner_q[u_buf.head_q[l]] == index_t'(l) &&
                  position_q[u_buf.head_q[l]] == '0);
          assert (used_q[u_buf.tail_q[l]] && owner_q[u_buf.tail_q[l]] == index_t'(l) &&
                  position_q[u_buf.tail_q[l]] == length_q[l] - 1'b1);
          assert (u_buf.head_meta_q[l] == u_buf.meta_q[u_buf.head_q[l]]);
        end
      end
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (SumW'(count[v]) == length_sum[v]);
      end
      for (int unsigned e = 0; e < Depth; e++) begin
        assert (32'(u_buf.next_q[e]) < Depth);
        if (used_q[e]) begin
          assert (32'(owner_q[e]) < NumLists && position_q[e] < length_q[owner_q[e]]);
          if (position_q[e] + 1'b1 < length_q[owner_q[e]]) begin
            assert (used_q[u_buf.next_q[e]] && owner_q[u_buf.next_q[e]] == owner_q[e] &&
                    position_q[u_buf.next_q[e]] == position_q[e] + 1'b1);
          end
          assert (u_buf.meta_q[e] == (tracked_q && tracked_entry_q == e));
          assert (u_buf.data_q[e] == (tracked_q && tracked_entry_q == e));
          // The mark of the VC is the buffer's open entry
          if (marked_q[e]) begin
            assert (u_buf.open_q[vc_of(owner_q[e])] &&
                    32'(u_buf.open_ptr_q[vc_of(owner_q[e])]) == e);
          end
        end else begin
          assert (!marked_q[e]);
        end
        for (int unsigned f = e + 1; f < Depth; f++) begin
          assert (!(used_q[e] && used_q[f] && owner_q[e] == owner_q[f] &&
                    position_q[e] == position_q[f]));
        end
      end
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (u_buf.open_q[v]) begin
          assert (32'(u_buf.open_ptr_q[v]) < Depth);
          assert (used_q[u_buf.open_ptr_q[v]] && marked_q[u_buf.open_ptr_q[v]] && vc_of(
              owner_q[u_buf.open_ptr_q[v]]
          ) == v);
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
        assert (used_q[tracked_entry_q] && owner_q[tracked_entry_q] == tracked_list_q &&
                position_q[tracked_entry_q] == ahead_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // Every head shows the tag exactly when it is the tagged flit, so the flit
  // is neither lost, reordered nor duplicated, also after its read. A head,
  // or the flit behind one, shows the open mark exactly when that flit is
  // the last one written with wr_open_i on its VC and neither a close of the
  // VC nor its read has ended the mark since.
  logic [PtrW-1:0] next_entry;

  assign next_entry = u_buf.next_q[u_buf.head_q[next_index]];

  always_comb begin
    if (rst_n) begin
      p_held : assert (!tracked_q || length_q[tracked_list_q] > ahead_q);
      p_one : assert (!(tracked_q && delivered_q));
      for (int unsigned l = 0; l < NumLists; l++) begin
        assert (!head_valid[l] ||
                head_meta[l] == (tracked_q && tracked_list_q == index_t'(l) && ahead_q == '0));
        assert (head_valid[l] == (length_q[l] != '0));
        assert (head_open[l] == (length_q[l] != '0 && marked_q[u_buf.head_q[l]]));
      end
      p_data :
      assert (!head_valid[data_index] ||
                       rd_data == (tracked_q && tracked_list_q == data_index && ahead_q == '0));
      p_next_valid : assert (next_valid == (length_q[next_index] > CntW'(1)));
      p_next :
      assert (!next_valid ||
                       next_meta == (tracked_q && tracked_list_q == next_index && ahead_q == CntW'(1)));
      p_next_open : assert (next_open == (next_valid && marked_q[next_entry]));
      p_total : assert (total <= SumW'(Depth));
      p_empty : assert (empty == (total == '0));
      // The clock gate is modelled as a wire, which holds because every
      // gated register changes only on a write or a read of a held flit.
      p_gate_write : assert (!wr_valid || clk_on);
    end
  end

  // A mark moves with its flit: the head that shows it was the flit behind
  // the head read in the cycle before
  logic   read_next_q;
  logic   next_open_q;
  index_t next_index_q;

  always_ff @(posedge clk) begin
    read_next_q  <= rst_n && rd_valid && rd_index == next_index;
    next_open_q  <= next_open;
    next_index_q <= next_index;
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (read_tracked);
      c_delivered_behind_full : cover (read_tracked && total == SumW'(Depth) && ahead_q == '0);
      c_deep : cover (tracked_q && ahead_q == CntW'(SharedDepth));
      c_open_moves : cover (read_next_q && next_open_q && head_open[next_index_q]);
      c_open_behind : cover (next_open && tracked_q && ahead_q == CntW'(1));
    end
  end

endmodule
