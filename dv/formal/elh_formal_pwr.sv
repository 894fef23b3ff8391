// ============================================================================
// elh_formal_pwr.sv : drain before sleep and the egress gate
// ============================================================================

module elh_formal_pwr (
    input logic                                        clk,
    input elh_pkg::pwr_cfg_t                           pwr_cfg,
    input elh_pkg::own_cfg_t                           own,
    input elh_pkg::port_cfg_t                          port_cfg     [elh_pkg::CfgFormal.num_ports],
    input logic                                        sweep_busy,
    input elh_pkg::sel_t                               sel          [elh_pkg::CfgFormal.num_ports],
    input logic                                        other_sent   [elh_pkg::CfgFormal.num_ports],
    input logic                                        other_tail   [elh_pkg::CfgFormal.num_ports],
    input logic                                        other_drained[elh_pkg::CfgFormal.num_ports],
    input logic                                        col_busy     [elh_pkg::CfgFormal.num_ports],
    input logic                                        out_sleep_ack[elh_pkg::CfgFormal.num_ports],
    input logic                                        grant_valid,
    input elh_pkg::flit_small_t                        grant_flit,
    input logic                                        grant_src,
    input logic                                        out_ready,
    input logic                                        out_crd_valid,
    input logic                 [elh_pkg::VcWidth-1:0] out_crd_vc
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
  // Power controller with the output port of port 0
  // --------------------------------------------------------------------------
  logic                          sent           [     P];
  logic                          sent_tail      [     P];
  logic                          drained        [     P];
  logic                          out_sleep_req  [     P];
  logic                          block          [     P];
  sleep_e                        sleep          [     P];
  logic                          shed           [     P];
  logic        [GlobalSlots-1:0] class_awake;

  logic        [     NumVcs-1:0] vc_held;
  logic                          vc_owner       [NumVcs];
  logic        [     NumVcs-1:0] vc_credit_ok;
  logic                          egress_ready;
  logic                          out_valid;
  flit_small_t                   out_flit;
  status_t                       status;
  logic                          in_crd_valid;
  logic        [    VcWidth-1:0] in_crd_vc;
  logic        [  HintWidth-1:0] in_hint;

  logic                          drained_port;
  logic                          sent_port;
  logic                          sent_tail_port;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      sent[p]      = other_sent[p];
      sent_tail[p] = other_tail[p];
      drained[p]   = other_drained[p];
    end
    sent[0]      = sent_port;
    sent_tail[0] = sent_tail_port;
    drained[0]   = drained_port;
  end

  elh_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk            (clk),
      .rst_n          (rst_n),
      .pwr_cfg_i      (pwr_cfg),
      .own_i          (own),
      .port_cfg_i     (port_cfg),
      .sweep_busy_i   (sweep_busy),
      .sel_i          (sel),
      .sent_i         (sent),
      .sent_tail_i    (sent_tail),
      .drained_i      (drained),
      .col_busy_i     (col_busy),
      .out_sleep_ack_i(out_sleep_ack),
      .out_sleep_req_o(out_sleep_req),
      .block_o        (block),
      .sleep_o        (sleep),
      .shed_o         (shed),
      .class_awake_o  (class_awake)
  );

  elh_out_port #(
      .Cfg   (Cfg),
      .flit_t(flit_small_t)
  ) u_out_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid_i  (grant_valid),
      .grant_flit_i   (grant_flit),
      .grant_src_i    (grant_src),
      .vc_held_o      (vc_held),
      .vc_owner_o     (vc_owner),
      .vc_credit_ok_o (vc_credit_ok),
      .egress_ready_o (egress_ready),
      .col_occupancy_i(8'd0),
      .allowance_i    ('0),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_flit_o     (out_flit),
      .out_crd_valid_i(out_crd_valid),
      .out_crd_vc_i   (out_crd_vc),
      .out_hint_i     ('0),
      .sent_o         (sent_port),
      .sent_tail_o    (sent_tail_port),
      .block_i        (block[0]),
      .sleep_i        (sleep[0]),
      .shed_i         (shed[0]),
      .in_crd_i       ('0),
      .hint_i         ('0),
      .in_crd_valid_o (in_crd_valid),
      .in_crd_vc_o    (in_crd_vc),
      .in_hint_o      (in_hint),
      .status_o       (status),
      .drained_o      (drained_port)
  );

  // --------------------------------------------------------------------------
  // Column and link layer
  // --------------------------------------------------------------------------
  // The column grants as elh_col asserts it does (a_grant_credit,
  // a_grant_from_buffer, a_grant_head_free, a_grant_body_owner), and a flit
  // in a column buffer shows on col_busy. The link layer keeps rule 3 of
  // the sleep handshake and returns only credits it holds.
  logic [P-1:0] ack_q;
  logic [P-1:0] req_q;

  always_ff @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      ack_q[p] <= out_sleep_ack[p];
      req_q[p] <= out_sleep_req[p];
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!grant_valid || (egress_ready && vc_credit_ok[grant_flit.vc] && col_busy[0]));
      assume (!grant_valid || !grant_flit.head || !vc_held[grant_flit.vc]);
      assume (!grant_valid || grant_flit.head ||
              (vc_held[grant_flit.vc] && vc_owner[grant_flit.vc] == grant_src));
      assume (!out_crd_valid || u_out_port.far_occupancy[out_crd_vc] != '0);
    end
  end

  // The link partners are reset with the core.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      if (!rst_n) begin
        assume (!out_sleep_ack[p]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < P; p++) begin
        assume (!out_sleep_ack[p] || ack_q[p] || req_q[p]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // A rising request finds the egress side empty, and nothing enters it until
  // the acknowledge has fallen.
  logic request_rise;
  logic fifo_empty;
  logic quiet_q;

  // Nothing selected, counted or buffered for the port in the cycle before
  always_ff @(posedge clk) begin
    quiet_q <= u_pwr.g_sleep.pending_q[0] == '0 && u_pwr.g_sleep.inc_q[0] == '0 &&
               !u_pwr.g_sleep.sel_hit[0] && !col_busy[0];
  end

  assign request_rise = out_sleep_req[0] && !u_pwr.g_sleep.req_d_q[0];
  assign fifo_empty   = !out_valid && u_out_port.spare_count_q == '0;

  always_comb begin
    if (rst_n) begin
      p_rise_drained : assert (!request_rise || (fifo_empty && vc_held == '0));
      p_rise_quiet : assert (!request_rise || quiet_q);
      p_rise_ack_low : assert (!request_rise || !u_pwr.g_sleep.ack_q[0]);
      p_sleep_empty :
      assert (!(out_sleep_req[0] || u_pwr.g_sleep.ack_q[0]) || (fifo_empty && vc_held == '0));
      p_rule5 : assert (!out_valid || (!out_sleep_req[0] && !out_sleep_ack[0]));
      p_no_grant : assert (!block[0] || !grant_valid);
      p_fifo_bound : assert (u_out_port.spare_count_q <= 1);
      p_fifo_head : assert (u_out_port.spare_count_q == '0 || out_valid);
    end
  end

  // Port 0 has been asleep
  logic slept_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slept_q <= 1'b0;
    end else if (sleep[0] == SleepAsleep) begin
      slept_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_asleep : cover (sleep[0] == SleepAsleep);
      c_woken_sent : cover (slept_q && out_valid && out_ready);
      c_sent_then_asleep :
      cover (sleep[0] == SleepAsleep && u_pwr.g_sleep.pending_q[0] == '0 &&
                                  u_out_port.u_far_credit.total_q != '0);
      c_waking : cover (sleep[0] == SleepWaking && out_sleep_ack[0]);
      c_withdraw : cover (sleep[0] == SleepEntering && u_pwr.g_sleep.wake[0]);
    end
  end

endmodule
