// ============================================================================
// elh_tb_row_credit_check.sv : row credit mirrors against the row buffers
// ============================================================================

module elh_tb_row_credit_check #(
    parameter  elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault,
    localparam int unsigned   P   = Cfg.num_ports,
    localparam int unsigned   T   = Cfg.tiles_per_side
) (
    input logic clk,
    input logic rst_n
);

  import elh_pkg::*;

  localparam int unsigned ColW = T > 1 ? $clog2(T) : 1;

  // --------------------------------------------------------------------------
  // One check per input port, column and VC
  // --------------------------------------------------------------------------
  // The mirror of every input VC must equal the flits of that VC in the row
  // buffer plus every flit and credit between the two, the flits a reserved
  // packet has still to send, the credits given back in one step and the
  // restores still pending. The terms are read in the same cycle, each from
  // the register that holds it.
  for (genvar p = 0; p < P; p++) begin : g_port_check
    localparam int unsigned Row = p / T;
    localparam int unsigned In = p % T;

    for (genvar c = 0; c < T; c++) begin : g_column_check
      int                mirror   [NumVcs];
      int                expected [NumVcs];
      logic [NumVcs-1:0] vc_match;

      always_comb begin
        for (int v = 0; v < NumVcs; v++) begin
          mirror[v]   = int'(g_port[p].u_in_port.u_row_credit.g_column[c].occupancy[v]);

          // Row buffer and the flits on their way into it
          expected[v] = int'(g_row[Row].g_col[c].u_sub.count[In][v]);
          expected[v] += int'(g_row[Row].u_row.tile_valid_q[c][In] &&
                              g_row[Row].u_row.tile_flit_o[c][In].in_vc == VcWidth'(v));
          expected[v] += int'(g_row[Row].u_row.bus_valid_q[In] &&
                              g_row[Row].u_row.bus_flit_q[In].in_vc == VcWidth'(v) &&
                              g_row[Row].u_row.bus_flit_q[In].out_port[ColW-1:0] == ColW'(c));
          expected[v] += int'(g_port[p].u_in_port.row_valid_o &&
                              g_port[p].u_in_port.row_flit_o.in_vc == VcWidth'(v) &&
                              g_port[p].u_in_port.row_flit_o.out_port[ColW-1:0] == ColW'(c));

          // Decode stage. A squashed flit of a reserved packet is counted in
          // the credits given back instead.
          expected[v] += int'(g_port[p].u_in_port.u_read.check_valid_q &&
                              g_port[p].u_in_port.u_read.check_vc_q == VcWidth'(v) &&
                              g_port[p].u_in_port.u_read.check_col_q == ColW'(c) &&
                              !(g_port[p].u_in_port.u_read.squash &&
                                g_port[p].u_in_port.u_read.check_held_q));

          // Credits on their way back
          expected[v] += int'(g_row[Row].g_col[c].u_sub.crd_q[In].valid &&
                              g_row[Row].g_col[c].u_sub.crd_q[In].vc == VcWidth'(v));
          expected[v] += int'(g_row[Row].u_row.crd_near_q[In][c].valid &&
                              g_row[Row].u_row.crd_near_q[In][c].vc == VcWidth'(v));
          expected[v] += int'(g_row[Row].u_row.crd_far_q[In][c].valid &&
                              g_row[Row].u_row.crd_far_q[In][c].vc == VcWidth'(v));

          // Reserved flits not yet granted, credits given back and restores
          if (g_port[p].u_in_port.u_queue.lock_q &&
              g_port[p].u_in_port.u_queue.lock_queue_q == {VcWidth'(v), ColW'(c)}) begin
            expected[v] += int'(g_port[p].u_in_port.u_queue.lock_rest_q);
          end
          if (g_port[p].u_in_port.give && g_port[p].u_in_port.give_vc == VcWidth'(v) &&
              g_port[p].u_in_port.give_col == ColW'(c)) begin
            expected[v] += int'(g_port[p].u_in_port.give_count);
          end
          expected[v] += int'(g_port[p].u_in_port.u_row_credit.g_column[c].restore_q[v]);

          vc_match[v] = mirror[v] == expected[v];
        end
      end

      // The reset also disables the check, which is not a synchronous use.
      /* verilator lint_off SYNCASYNCNET */
      a_row_credit_balance :
      assert property (@(posedge clk) disable iff (!rst_n) &vc_match)
      else
        $error(
            "port %0d column %0d: row credit mirror %p, row buffer and flight %p",
            p,
            c,
            mirror,
            expected
        );
      /* verilator lint_on SYNCASYNCNET */
    end
  end

endmodule

bind elh_top elh_tb_row_credit_check #(
    .Cfg(Cfg)
) u_row_credit_check (
    .clk  (clk),
    .rst_n(core_rst_n)
);
