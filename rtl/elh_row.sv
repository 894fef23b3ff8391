// ============================================================================
// elh_row.sv : row bus from the inputs of a tile row
// ============================================================================

module elh_row #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    localparam int unsigned   T       = Cfg.tiles_per_side
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid_i  [T],
    input  iflit_t        in_flit_i   [T],
    output elh_pkg::crd_t in_crd_o    [T][T],
    output logic          tile_valid_o[T][T],
    output iflit_t        tile_flit_o [T][T],
    output logic          tile_early_o[T][T],
    input  elh_pkg::crd_t tile_crd_i  [T][T]
);

  import elh_pkg::*;

  localparam int unsigned TileW = T > 1 ? $clog2(T) : 1;

  // --------------------------------------------------------------------------
  // Bus stage 1
  // --------------------------------------------------------------------------
  logic   [T-1:0] bus_valid_q;
  iflit_t         bus_flit_q  [T];
  logic   [T-1:0] bus_hit     [T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_valid_q <= '0;
    end else begin
      for (int i = 0; i < T; i++) begin
        bus_valid_q[i] <= in_valid_i[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < T; i++) begin
      if (in_valid_i[i]) begin
        bus_flit_q[i] <= in_flit_i[i];
      end
    end
  end

  // Tile of a flit: the column of its output port, out_port % T
  always_comb begin
    for (int i = 0; i < T; i++) begin
      for (int c = 0; c < T; c++) begin
        bus_hit[i][c] = bus_valid_q[i] && (T == 1 || bus_flit_q[i].out_port[TileW-1:0] == TileW'(c));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bus stage 2, one register per tile
  // --------------------------------------------------------------------------
  logic [T-1:0] tile_valid_q[T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < T; c++) begin
        tile_valid_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < T; c++) begin
        for (int i = 0; i < T; i++) begin
          tile_valid_q[c][i] <= bus_hit[i][c];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        if (bus_hit[i][c]) begin
          tile_flit_o[c][i] <= bus_flit_q[i];
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        tile_valid_o[c][i] = tile_valid_q[c][i];
        tile_early_o[c][i] = bus_hit[i][c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credit returns, two stages
  // --------------------------------------------------------------------------
  crd_t crd_near_q[T][T];
  crd_t crd_far_q [T][T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < T; i++) begin
        for (int c = 0; c < T; c++) begin
          crd_near_q[i][c] <= '0;
          crd_far_q[i][c]  <= '0;
        end
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        for (int c = 0; c < T; c++) begin
          crd_near_q[i][c] <= tile_crd_i[c][i];
          crd_far_q[i][c]  <= crd_near_q[i][c];
        end
      end
    end
  end

  assign in_crd_o = crd_far_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (T >= 1 && (1 << TileW) >= T && (T & (T - 1)) == 0)
    else $fatal(1, "elh_row: tiles per side must be a power of two");
  end

  for (genvar i = 0; i < T; i++) begin : g_assert_in
    a_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_i[i] |-> 32'(in_flit_i[i].out_port) < Cfg.num_ports);
    a_one_tile :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bus_hit[i]));
    a_hit_when_valid :
    assert property (@(posedge clk) disable iff (!rst_n) bus_valid_q[i] |-> (|bus_hit[i]));
  end

  for (genvar c = 0; c < T; c++) begin : g_assert_tile
    for (genvar i = 0; i < T; i++) begin : g_in
      logic early_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_q <= 1'b0;
        end else begin
          early_q <= tile_early_o[c][i];
        end
      end

      a_early_ahead :
      assert property (@(posedge clk) disable iff (!rst_n) early_q == tile_valid_o[c][i]);
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
