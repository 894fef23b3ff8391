// ============================================================================
// elh_sub.sv : subswitch of one tile
// ============================================================================

module elh_sub #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    parameter  int unsigned   Row     = 0,
    parameter  int unsigned   Col     = 0,
    localparam int unsigned   T       = Cfg.tiles_per_side
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          gate_en_i,
    input  logic          in_valid_i     [T],
    input  iflit_t        in_flit_i      [T],
    input  logic          in_early_i     [T],
    output elh_pkg::crd_t in_crd_o       [T],
    output logic          ch_valid_o     [T],
    output iflit_t        ch_flit_o      [T],
    input  elh_pkg::crd_t ch_crd_i       [T],
    output logic          rowbuf_clk_on_o[T]
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // --------------------------------------------------------------------------
  // Row buffers, one per input of the row, lists keyed by input VC
  // --------------------------------------------------------------------------
  logic   [ NumVcs-1:0] head_valid[T];
  logic   [ NumVcs-1:0] head_more [T];
  iflit_t               head_flit [T] [NumVcs];
  logic   [ CountW-1:0] count     [T] [NumVcs];
  logic   [      T-1:0] empty;
  logic                 rd_valid  [T];
  logic   [VcWidth-1:0] rd_vc     [T];
  crd_t                 crd_q     [T];

  for (genvar i = 0; i < T; i++) begin : g_rowbuf
    elh_vc_buf #(
        .Depth (Depth),
        .NumVcs(NumVcs),
        .data_t(iflit_t)
    ) u_buf (
        .clk         (clk),
        .rst_n       (rst_n),
        .gate_en_i   (gate_en_i),
        .early_i     (in_early_i[i] || crd_q[i].valid),
        .wr_valid_i  (in_valid_i[i]),
        .wr_vc_i     (in_flit_i[i].in_vc),
        .wr_data_i   (in_flit_i[i]),
        .rd_valid_i  (rd_valid[i]),
        .rd_vc_i     (rd_vc[i]),
        .head_valid_o(head_valid[i]),
        .head_data_o (head_flit[i]),
        .count_o     (count[i]),
        .empty_o     (empty[i]),
        .clk_on_o    (rowbuf_clk_on_o[i])
    );

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      assign head_more[i][v] = count[i][v] > CountW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  elh_sub_alloc #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t),
      .Col    (Col)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid_i(head_valid),
      .head_more_i (head_more),
      .head_flit_i (head_flit),
      .rd_valid_o  (rd_valid),
      .rd_vc_o     (rd_vc),
      .ch_valid_o  (ch_valid_o),
      .ch_flit_o   (ch_flit_o),
      .ch_crd_i    (ch_crd_i)
  );

  // --------------------------------------------------------------------------
  // Row buffer credit returns
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < T; i++) begin
        crd_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        crd_q[i].valid <= rd_valid[i];
        crd_q[i].vc    <= rd_vc[i];
      end
    end
  end

  assign in_crd_o = crd_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Row < T && Col < T)
    else $fatal(1, "elh_sub: tile index out of range");
  end

  for (genvar i = 0; i < T; i++) begin : g_assert
    int unsigned total;
    logic        early_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_q <= 1'b0;
      end else begin
        early_q <= in_early_i[i];
      end
    end

    always_comb begin
      total = 0;
      for (int v = 0; v < NumVcs; v++) begin
        total += 32'(count[i][v]);
      end
    end

    a_in_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_i[i] |-> 32'(in_flit_i[i].out_port) % T == Col);
    a_early_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[i] |-> early_q);
    a_read_head :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[i] |-> head_valid[i][rd_vc[i]]);
    a_fill_bound :
    assert property (@(posedge clk) disable iff (!rst_n) total <= Depth);
    a_empty :
    assert property (@(posedge clk) disable iff (!rst_n) empty[i] == (total == 0));
    a_clock_on :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!empty[i] || in_valid_i[i] || !gate_en_i) |-> rowbuf_clk_on_o[i]);

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_head_count :
      assert property (@(posedge clk) disable iff (!rst_n) head_valid[i][v] == (count[i][v] != '0));
      // A list never holds a new head behind the body of an unfinished packet
      logic open_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          open_q <= 1'b0;
        end else begin
          open_q <= rd_valid[i] && rd_vc[i] == VcWidth'(v) && !head_flit[i][v].flit.tail;
        end
      end

      a_list_packet :
      assert property (@(posedge clk) disable iff (!rst_n)
          open_q && head_valid[i][v] |-> !head_flit[i][v].flit.head);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
