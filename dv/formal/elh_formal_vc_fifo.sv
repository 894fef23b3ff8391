// ============================================================================
// elh_formal_vc_fifo.sv : per-list FIFO model of the VC buffer
// ============================================================================

// Stands in for elh_vc_buf in the unit proofs of the chain. The vc_buf proofs
// show that the lists behave as these FIFOs under the two rules asserted at
// the end, and the unit proofs discharge those rules for every instance.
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         gate_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         early_i,
    input  logic                         wr_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] wr_vc_i,
    input  logic  [           ListW-1:0] wr_list_i,
    input  logic                         wr_open_i,
    input  logic                         wr_close_i,
    input  meta_t                        wr_meta_i,
    input  data_t                        wr_data_i,
    input  logic                         rd_valid_i,
    input  logic  [elh_pkg::VcWidth-1:0] rd_vc_i,
    input  logic  [           ListW-1:0] rd_list_i,
    input  logic  [elh_pkg::VcWidth-1:0] rd_data_vc_i,
    input  logic  [           ListW-1:0] rd_data_list_i,
    output data_t                        rd_data_o,
    input  logic  [elh_pkg::VcWidth-1:0] next_vc_i,
    input  logic  [           ListW-1:0] next_list_i,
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

  // The credit rule keeps every VC, and so every list, at one entry plus the
  // shared part
  localparam int unsigned SharedDepth = Depth - NumVcs;
  localparam int unsigned Slots = SharedDepth + 1;
  localparam int unsigned SumW = CntW + 4;
  localparam int unsigned IndexW = NumLists > 1 ? $clog2(NumLists) : 1;

  typedef logic [IndexW-1:0] index_t;

  function automatic index_t list_index(logic [elh_pkg::VcWidth-1:0] vc, logic [ListW-1:0] list);
    return index_t'(32'(vc) * ListsPerVc + (ListsPerVc > 1 ? 32'(list) : 0));
  endfunction

  index_t wr_index;
  index_t rd_index;

  assign wr_index = list_index(wr_vc_i, wr_list_i);
  assign rd_index = list_index(rd_vc_i, rd_list_i);

  // --------------------------------------------------------------------------
  // FIFO state
  // --------------------------------------------------------------------------
  // Each slot also holds the open mark of its VC, which a read carries along,
  // a new mark of the VC or a close clears, and the marked write sets.
  meta_t             meta_q [NumLists] [Slots];
  data_t             data_q [NumLists] [Slots];
  logic  [Slots-1:0] mark_q [NumLists];
  logic  [ CntW-1:0] count_q[NumLists];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        count_q[l] <= '0;
      end
    end else begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        count_q[l] <= count_q[l] + CntW'(wr_valid_i && wr_index == index_t'(l))
                                 - CntW'(rd_valid_i && rd_index == index_t'(l));
      end
    end
  end

  // A read shifts its list by one, a write lands behind the last flit left
  always_ff @(posedge clk) begin
    for (int unsigned l = 0; l < NumLists; l++) begin
      logic            shift;
      logic            unmark;
      logic [CntW-1:0] left;
      shift  = rst_n && rd_valid_i && rd_index == index_t'(l);
      unmark = rst_n && wr_valid_i && (wr_open_i || wr_close_i) && 32'(wr_vc_i) == l / ListsPerVc;
      left   = count_q[l] - CntW'(shift);
      for (int unsigned s = 0; s < Slots; s++) begin
        if (shift && s + 1 < Slots) begin
          meta_q[l][s] <= meta_q[l][s+1];
          data_q[l][s] <= data_q[l][s+1];
          mark_q[l][s] <= mark_q[l][s+1] && !unmark;
        end else if (unmark) begin
          mark_q[l][s] <= 1'b0;
        end
        if (rst_n && wr_valid_i && wr_index == index_t'(l) && 32'(left) == s) begin
          meta_q[l][s] <= wr_meta_i;
          data_q[l][s] <= wr_data_i;
          mark_q[l][s] <= wr_open_i;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic   [SumW-1:0] total;
  logic   [SumW-1:0] shared;
  logic   [SumW-1:0] vc_count   [NumVcs];
  index_t            data_index;
  index_t            next_index;

  always_comb begin
    total  = '0;
    shared = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      vc_count[v] = '0;
      for (int unsigned n = 0; n < ListsPerVc; n++) begin
        vc_count[v] += SumW'(count_q[v*ListsPerVc+n]);
      end
      total += vc_count[v];
      if (vc_count[v] > SumW'(1)) begin
        shared += vc_count[v] - 1'b1;
      end
    end
  end

  for (genvar l = 0; l < NumLists; l++) begin : g_head
    assign head_meta_o[l]  = meta_q[l][0];
    assign head_valid_o[l] = count_q[l] != '0;
    assign head_open_o[l]  = count_q[l] != '0 && mark_q[l][0];
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_count
    assign count_o[v] = CntW'(vc_count[v]);
  end

  assign data_index   = list_index(rd_data_vc_i, rd_data_list_i);
  assign next_index   = list_index(next_vc_i, next_list_i);
  assign rd_data_o    = data_q[data_index][0];
  assign next_meta_o  = meta_q[next_index][1];
  assign next_valid_o = count_q[next_index] > CntW'(1);
  assign next_open_o  = next_valid_o && mark_q[next_index][1];
  assign empty_o      = total == '0;
  assign clk_on_o     = early_i || wr_valid_i || total != '0;

  // --------------------------------------------------------------------------
  // Rules of the buffer
  // --------------------------------------------------------------------------
  // These are the assumptions of the vc_buf proofs, checked here on the
  // unit that drives the buffer.
  always_comb begin
    if (rst_n) begin
      a_write_credit :
      assert (!wr_valid_i || (32'(wr_vc_i) < NumVcs && 32'(wr_list_i) < ListsPerVc &&
                              (vc_count[wr_vc_i] == '0 || shared < SumW'(SharedDepth))));
      a_read_valid :
      assert (!rd_valid_i || (32'(rd_vc_i) < NumVcs && 32'(rd_list_i) < ListsPerVc &&
                              count_q[rd_index] != '0));
      a_slots : assert (total <= SumW'(Depth) && shared <= SumW'(SharedDepth));
    end
  end

endmodule
