// ============================================================================
// elh_formal_route.sv : output VC class and level of every route
// ============================================================================

module elh_formal_route (
    input logic clk,
    input elh_pkg::own_cfg_t own,
    input elh_pkg::port_cfg_t port_cfg[elh_pkg::CfgFormal.num_ports],
    input elh_pkg::tbl_wr_t tbl_wr,
    input logic tbl_swap,
    input elh_pkg::tbl_rd_req_t tbl_rd_req,
    input logic lookup_valid,
    input elh_pkg::hdr_t lookup_hdr,
    input logic [elh_pkg::VcWidth-1:0] lookup_vc,
    input logic [elh_pkg::CfgFormal.num_ports-1:0] awake,
    input logic [elh_pkg::GlobalSlots-1:0] class_awake
);

  import elh_pkg::*;

  localparam cfg_t Cfg = CfgFormal;
  localparam int unsigned P = Cfg.num_ports;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  // The solver starts every other register at a free value.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Route unit
  // --------------------------------------------------------------------------
  tbl_rd_rsp_t                 tbl_rd_rsp;
  logic                        copy_busy;
  logic                        sweep_busy;
  logic                        min_valid;
  logic        [PortWidth-1:0] min_port;
  logic        [  VcWidth-1:0] min_vc;
  logic                        min_miss;
  logic                        min_level_err;
  logic                        min_nonmin;
  cand_t                       cand          [2];

  elh_route #(
      .Cfg (Cfg),
      .Port(0)
  ) u_route (
      .clk            (clk),
      .rst_n          (rst_n),
      .own_i          (own),
      .port_cfg_i     (port_cfg),
      .tbl_wr_i       (tbl_wr),
      .tbl_swap_i     (tbl_swap),
      .tbl_rd_req_i   (tbl_rd_req),
      .tbl_rd_rsp_o   (tbl_rd_rsp),
      .copy_busy_o    (copy_busy),
      .sweep_busy_o   (sweep_busy),
      .lookup_valid_i (lookup_valid),
      .lookup_hdr_i   (lookup_hdr),
      .lookup_vc_i    (lookup_vc),
      .min_valid_o    (min_valid),
      .min_port_o     (min_port),
      .min_vc_o       (min_vc),
      .min_miss_o     (min_miss),
      .min_level_err_o(min_level_err),
      .min_nonmin_o   (min_nonmin),
      .awake_i        (awake),
      .class_awake_i  (class_awake),
      .cand_o         (cand)
  );

  // --------------------------------------------------------------------------
  // Input port
  // --------------------------------------------------------------------------
  // The input port looks up only checked headers after the sweep, whose
  // class matches the VC and whose level is allowed on arrival.
  always_comb begin
    if (rst_n) begin
      assume (!lookup_valid || (!sweep_busy && lookup_hdr.tclass == lookup_vc[VcWidth-1]));
      assume (!tbl_swap || (!copy_busy && !sweep_busy));
      assume (!tbl_wr.valid || (!copy_busy && !sweep_busy && !tbl_swap));
    end
  end

  // --------------------------------------------------------------------------
  // Arrival VC of each lookup
  // --------------------------------------------------------------------------
  logic [VcWidth-1:0] read_vc_q;
  logic [VcWidth-1:0] result_vc_q;

  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      read_vc_q <= lookup_vc;
    end
    if (u_route.read_valid_q) begin
      result_vc_q <= read_vc_q;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // A routable result and every offered candidate keep the class and never
  // fall below the arrival level.
  always_comb begin
    if (rst_n) begin
      p_min_class : assert (!min_valid || min_vc[VcWidth-1] == result_vc_q[VcWidth-1]);
      p_min_level :
      assert (!min_valid || min_level_err || min_vc[LevelWidth-1:0] >= result_vc_q[LevelWidth-1:0]);
      for (int k = 0; k < 2; k++) begin
        assert (!cand[k].valid || (cand[k].vc[VcWidth-1] == result_vc_q[VcWidth-1] &&
                                   cand[k].vc[LevelWidth-1:0] >= result_vc_q[LevelWidth-1:0]));
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_min_global :
      cover (min_valid && !min_level_err && min_vc[LevelWidth-1:0] == 2'd3 &&
                            result_vc_q[LevelWidth-1:0] == 2'd2);
      c_min_error : cover (min_valid && min_level_err);
      c_cand_global : cover (cand[1].valid && cand[1].vc[LevelWidth-1:0] == 2'd1);
      c_cand_local :
      cover (cand[0].valid && cand[0].vc[VcWidth-1] && cand[0].vc[LevelWidth-1:0] == 2'd1);
    end
  end

endmodule
