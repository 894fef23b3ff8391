// ============================================================================
// elh_formal_vc_fifo.sv : per-VC FIFO model of the VC buffer
// ============================================================================

// Stands in for elh_vc_buf in the unit proofs of the chain. The vc_buf proofs
// show that the lists behave as these FIFOs under the two rules asserted at
// the end, and the unit proofs discharge those rules for every instance.
module elh_vc_buf #(
    parameter  int unsigned Depth  = 16,
    parameter  int unsigned NumVcs = 8,
    parameter  type         meta_t = logic,
    parameter  type         data_t = logic,
    localparam int unsigned CntW   = $clog2(Depth + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                         gate_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // The credit rule keeps every VC at one entry plus the shared part
  localparam int unsigned SharedDepth = Depth - NumVcs;
  localparam int unsigned Slots = SharedDepth + 1;
  localparam int unsigned SumW = CntW + 4;

  // --------------------------------------------------------------------------
  // FIFO state
  // --------------------------------------------------------------------------
  meta_t            meta_q [NumVcs] [Slots];
  data_t            data_q [NumVcs] [Slots];
  logic  [CntW-1:0] count_q[NumVcs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        count_q[v] <= '0;
      end
    end else begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        count_q[v] <= count_q[v] + CntW'(wr_valid_i && wr_vc_i == elh_pkg::VcWidth'(v))
                                 - CntW'(rd_valid_i && rd_vc_i == elh_pkg::VcWidth'(v));
      end
    end
  end

  // A read shifts its list by one, a write lands behind the last flit left
  always_ff @(posedge clk) begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      logic            shift;
      logic [CntW-1:0] left;
      shift = rst_n && rd_valid_i && rd_vc_i == elh_pkg::VcWidth'(v);
      left  = count_q[v] - CntW'(shift);
      for (int unsigned s = 0; s < Slots; s++) begin
        if (shift && s + 1 < Slots) begin
          meta_q[v][s] <= meta_q[v][s+1];
          data_q[v][s] <= data_q[v][s+1];
        end
        if (rst_n && wr_valid_i && wr_vc_i == elh_pkg::VcWidth'(v) && 32'(left) == s) begin
          meta_q[v][s] <= wr_meta_i;
          data_q[v][s] <= wr_data_i;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  logic [SumW-1:0] total;
  logic [SumW-1:0] shared;

  always_comb begin
    total  = '0;
    shared = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      total += SumW'(count_q[v]);
      if (count_q[v] > CntW'(1)) begin
        shared += SumW'(count_q[v]) - 1'b1;
      end
    end
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_head
    assign head_meta_o[v]  = meta_q[v][0];
    assign head_valid_o[v] = count_q[v] != '0;
  end

  assign rd_data_o   = data_q[rd_data_vc_i][0];
  assign next_meta_o = meta_q[next_vc_i][1];
  assign count_o     = count_q;
  assign empty_o     = total == '0;
  assign clk_on_o    = early_i || wr_valid_i || total != '0;

  // --------------------------------------------------------------------------
  // Rules of the buffer
  // --------------------------------------------------------------------------
  // These are the assumptions of the vc_buf proofs, checked here on the
  // unit that drives the buffer.
  always_comb begin
    if (rst_n) begin
      a_write_credit :
      assert (!wr_valid_i || (32'(wr_vc_i) < NumVcs &&
                              (count_q[wr_vc_i] == '0 || shared < SumW'(SharedDepth))));
      a_read_valid : assert (!rd_valid_i || (32'(rd_vc_i) < NumVcs && count_q[rd_vc_i] != '0));
      a_slots : assert (total <= SumW'(Depth) && shared <= SumW'(SharedDepth));
    end
  end

endmodule
