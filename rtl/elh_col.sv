// ============================================================================
// elh_col.sv : column channels, column buffers, output arbiter
// ============================================================================

module elh_col #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           flit_t  = elh_pkg::flit_default_t,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    parameter  int unsigned   Port    = 0,
    localparam int unsigned   T       = Cfg.tiles_per_side,
    localparam int unsigned   SrcW    = T > 1 ? $clog2(T) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                gate_en_i,
    input  logic                                ch_valid_i     [              T],
    input  iflit_t                              ch_flit_i      [              T],
    output elh_pkg::crd_t                       ch_crd_o       [              T],
    output logic                                grant_valid_o,
    output flit_t                               grant_flit_o,
    output logic          [           SrcW-1:0] grant_src_o,
    input  logic          [elh_pkg::NumVcs-1:0] vc_held_i,
    input  logic          [           SrcW-1:0] vc_owner_i     [elh_pkg::NumVcs],
    input  logic          [elh_pkg::NumVcs-1:0] vc_credit_ok_i,
    input  logic                                egress_ready_i,
    output logic          [                7:0] occupancy_o,
    output logic                                busy_o,
    output logic                                colbuf_clk_on_o[              T]
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------
  localparam int unsigned NumReq = T * NumVcs;
  localparam int unsigned IdxW = $clog2(NumReq);
  localparam int unsigned BufDepth = Cfg.col_buf_depth;
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned OccW = $clog2(T * BufDepth + 1);
  localparam int unsigned FlitW = $bits(flit_t);
  localparam int unsigned OccMax = 255;

  typedef struct packed {
    logic [AgeWidth-1:0] age;
    flit_t               flit;
  } entry_t;

  // --------------------------------------------------------------------------
  // Column channels
  // --------------------------------------------------------------------------
  logic   [T-1:0] stage1_valid_q;
  logic   [T-1:0] stage2_valid_q;
  entry_t         stage1_entry_q [T];
  entry_t         stage2_entry_q [T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= '0;
      stage2_valid_q <= '0;
    end else begin
      for (int r = 0; r < T; r++) begin
        stage1_valid_q[r] <= ch_valid_i[r];
      end
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < T; r++) begin
      if (ch_valid_i[r]) begin
        stage1_entry_q[r].age  <= ch_flit_i[r].age;
        stage1_entry_q[r].flit <= ch_flit_i[r].flit;
      end
      if (stage1_valid_q[r]) begin
        stage2_entry_q[r] <= stage1_entry_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column buffers
  // --------------------------------------------------------------------------
  logic   [ NumVcs-1:0] head_valid  [T];
  entry_t               head_data   [T] [NumVcs];
  logic   [      T-1:0] buf_empty;
  logic   [      T-1:0] read_valid;
  logic   [      T-1:0] early;
  crd_t                 crd_stage1_q[T];
  crd_t                 crd_stage2_q[T];
  logic                 grant_valid;
  logic   [VcWidth-1:0] grant_vc;
  logic   [   SrcW-1:0] grant_src;

  for (genvar r = 0; r < T; r++) begin : g_buf
    /* verilator lint_off UNUSEDSIGNAL */
    // Per-VC counts unused, the column keeps one occupancy counter
    logic [CountW-1:0] count[NumVcs];
    /* verilator lint_on UNUSEDSIGNAL */

    assign read_valid[r] = grant_valid && (T == 1 || grant_src == SrcW'(r));

    // Pending credit returns hold the buffer clock on, as in the row buffers
    assign early[r] = stage1_valid_q[r] || crd_stage1_q[r].valid || crd_stage2_q[r].valid;

    elh_vc_buf #(
        .Depth (BufDepth),
        .NumVcs(NumVcs),
        .data_t(entry_t)
    ) u_buf (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (gate_en_i),
        .early_i     (early[r]),
        .wr_valid_i  (stage2_valid_q[r]),
        .wr_vc_i     (stage2_entry_q[r].flit.vc),
        .wr_data_i   (stage2_entry_q[r]),
        .rd_valid_i  (read_valid[r]),
        .rd_vc_i     (grant_vc),
        .head_valid_o(head_valid[r]),
        .head_data_o (head_data[r]),
        .count_o     (count),
        .empty_o     (buf_empty[r]),
        .clk_on_o    (colbuf_clk_on_o[r])
    );

    // Credit returns
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crd_stage1_q[r] <= '0;
        crd_stage2_q[r] <= '0;
      end else begin
        crd_stage1_q[r].valid <= read_valid[r];
        crd_stage1_q[r].vc    <= grant_vc;
        crd_stage2_q[r]       <= crd_stage1_q[r];
      end
    end

    assign ch_crd_o[r] = crd_stage2_q[r];
  end

  // --------------------------------------------------------------------------
  // Eligibility
  // --------------------------------------------------------------------------
  logic  [  NumReq-1:0] request;
  logic  [AgeWidth-1:0] request_age [NumReq];
  flit_t                request_flit[NumReq];
  logic  [  NumReq-1:0] vc_open;

  for (genvar r = 0; r < T; r++) begin : g_row
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      localparam int unsigned Idx = r * NumVcs + v;

      assign request_flit[Idx] = head_data[r][v].flit;
      assign request_age[Idx] = head_data[r][v].age;

      assign vc_open[Idx] = head_data[r][v].flit.head ? !vc_held_i[v]
                          : vc_held_i[v] && (T == 1 || vc_owner_i[v] == SrcW'(r));

      assign request[Idx] = head_valid[r][v] && vc_credit_ok_i[v] && vc_open[Idx] && egress_ready_i;
    end
  end

  // --------------------------------------------------------------------------
  // Output arbiter
  // --------------------------------------------------------------------------
  logic [NumReq-1:0] grant_onehot;
  logic [  IdxW-1:0] grant_idx;
  logic [ FlitW-1:0] grant_bits;

  assign grant_valid = |request;

  elh_arb_age #(
      .N   (NumReq),
      .AgeW(AgeWidth)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (request),
      .age_i    (request_age),
      .advance_i(grant_valid),
      .gnt_o    (grant_onehot),
      .gnt_idx_o(grant_idx)
  );

  assign grant_vc = grant_idx[VcWidth-1:0];

  if (T > 1) begin : g_src
    assign grant_src = grant_idx[IdxW-1:VcWidth];
  end else begin : g_src_single
    assign grant_src = '0;
  end

  // Flit select
  always_comb begin
    grant_bits = '0;
    for (int i = 0; i < NumReq; i++) begin
      grant_bits |= request_flit[i] & {FlitW{grant_onehot[i]}};
    end
  end

  assign grant_valid_o = grant_valid;
  assign grant_flit_o  = flit_t'(grant_bits);
  assign grant_src_o   = grant_src;

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  logic [OccW-1:0] occupancy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'($countones(stage2_valid_q)) - OccW'(grant_valid);
    end
  end

  always_comb begin
    if (32'(occupancy_q) > OccMax) begin
      occupancy_o = 8'(OccMax);
    end else begin
      occupancy_o = 8'(occupancy_q);
    end
  end

  assign busy_o = (|stage1_valid_q) || (|stage2_valid_q) || !(&buf_empty);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [T-1:0] crd_valid_vector;

  always_comb begin
    for (int r = 0; r < T; r++) begin
      crd_valid_vector[r] = ch_crd_o[r].valid;
    end
  end

  initial begin
    assert (T >= 1 && Port < Cfg.num_ports)
    else $fatal(1, "elh_col: port %0d outside %0d ports", Port, Cfg.num_ports);
  end

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant_onehot
  ) && (grant_valid == (|grant_onehot)));

  a_grant_vc :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant_flit_o.vc == grant_vc);

  a_grant_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_flit_o.head |-> !vc_held_i[grant_vc]);

  a_grant_body_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && !grant_flit_o.head |-> vc_held_i[grant_vc] && vc_owner_i[grant_vc] == grant_src);

  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> vc_credit_ok_i[grant_vc] && egress_ready_i);

  a_grant_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> occupancy_q != '0 && !buf_empty[grant_src]);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= T * BufDepth);

  a_one_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(crd_valid_vector));

  a_channel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      stage2_valid_q
  ) && !$isunknown(
      grant_valid
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
