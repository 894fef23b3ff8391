// ============================================================================
// elh_formal_route_free.sv : route lookup with free results for the proofs
// ============================================================================

// Stands in for elh_route in chain_in. A head gets a port below the port
// count and a VC two cycles after its lookup, as from the real tables, both
// taken from the table write inputs, which the proof leaves free. The swap
// input stands for the sweep, which may hold the link input in any cycle.
// Misses, level errors and the adaptive candidates are left out.
module elh_route #(
    parameter  elh_pkg::cfg_t Cfg  = elh_pkg::CfgDefault,
    /* verilator lint_off UNUSEDPARAM */
    parameter  int unsigned   Port = 0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned   P    = Cfg.num_ports,
    localparam int unsigned   PortIdxW = $clog2(P)
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  elh_pkg::own_cfg_t                               own_i,
    input  elh_pkg::port_cfg_t                              port_cfg_i     [P],
    input  elh_pkg::tbl_wr_t                                tbl_wr_i,
    input  logic                                            tbl_swap_i,
    input  elh_pkg::tbl_rd_req_t                            tbl_rd_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output elh_pkg::tbl_rd_rsp_t                            tbl_rd_rsp_o,
    output logic                                            copy_busy_o,
    output logic                                            sweep_busy_o,
    input  logic                                            lookup_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  elh_pkg::hdr_t                                   lookup_hdr_i,
    input  logic                 [    elh_pkg::VcWidth-1:0] lookup_vc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                            min_valid_o,
    output logic                 [  elh_pkg::PortWidth-1:0] min_port_o,
    output logic                 [    elh_pkg::VcWidth-1:0] min_vc_o,
    output logic                                            min_miss_o,
    output logic                                            min_level_err_o,
    output logic                                            min_nonmin_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 [                   P-1:0] awake_i,
    input  logic                 [elh_pkg::GlobalSlots-1:0] class_awake_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output elh_pkg::cand_t                                  cand_o         [2],
    output logic                                            eligible_o
);

  // Lookup and result stages
  logic [1:0] valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], lookup_valid_i};
    end
  end

  assign min_valid_o     = valid_q[1];
  assign min_port_o      = elh_pkg::PortWidth'(tbl_wr_i.entry.port[PortIdxW-1:0]);
  assign min_vc_o        = tbl_wr_i.index[elh_pkg::VcWidth-1:0];
  assign min_miss_o      = 1'b0;
  assign min_level_err_o = 1'b0;
  assign min_nonmin_o    = tbl_wr_i.entry.reserved;

  assign sweep_busy_o    = tbl_swap_i;
  assign copy_busy_o     = 1'b0;
  assign tbl_rd_rsp_o    = '0;
  assign cand_o[0]       = '0;
  assign cand_o[1]       = '0;
  assign eligible_o      = 1'b0;

endmodule
