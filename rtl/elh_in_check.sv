// ============================================================================
// elh_in_check.sv : ingress header check and packet framing
// ============================================================================

module elh_in_check #(
    parameter elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  valid_i,
    input  logic           [elh_pkg::VcWidth-1:0] vc_i,
    input  logic                                  head_i,
    input  logic                                  tail_i,
    input  logic                                  poison_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ordered and reserved bits are not checked.
    input  elh_pkg::hdr_t                         hdr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  elh_pkg::role_e                        role_i,
    input  logic           [ elh_pkg::NumVcs-1:0] credit_ok_i,
    input  logic                                  place_ok_i,
    output logic                                  store_o,
    output logic                                  drop_o,
    output logic                                  tail_o,
    output logic                                  poison_o,
    output logic                                  drop_malformed_o,
    output logic                                  drop_headless_o,
    output logic                                  drop_overlong_o,
    output logic                                  drop_no_credit_o
);

  import elh_pkg::*;

  localparam int unsigned LengthW = $clog2(MaxPacketFlits + 1);

  // --------------------------------------------------------------------------
  // Header check
  // --------------------------------------------------------------------------
  logic [LevelWidth-1:0] level;
  logic                  level_ok;
  logic                  malformed;

  assign level = vc_i[LevelWidth-1:0];

  always_comb begin
    case (role_i)
      RoleEndpoint: level_ok = level == '0;
      RoleLocal:    level_ok = 1'b1;
      RoleGlobal:   level_ok = level != '0;
      default:      level_ok = 1'b0;
    endcase
  end

  assign malformed = 32'(hdr_i.group) >= Cfg.num_groups ||
                     32'(hdr_i.router) >= Cfg.routers_per_group ||
                     32'(hdr_i.endpoint) >= Cfg.endpoints_per_router ||
                     (hdr_i.nonmin && 32'(hdr_i.inter_group) >= Cfg.num_groups) ||
                     vc_i[VcWidth-1] != hdr_i.tclass ||
                     !level_ok;

  // --------------------------------------------------------------------------
  // Packet state per VC
  // --------------------------------------------------------------------------
  logic [ NumVcs-1:0] open_q;
  logic [ NumVcs-1:0] skip_q;
  logic [ NumVcs-1:0] taint_q;
  logic [LengthW-1:0] length_q    [NumVcs];

  logic               room;
  logic               cut;
  logic               open_next;
  logic               skip_next;
  logic               taint_next;
  logic [LengthW-1:0] length_next;

  assign room = credit_ok_i[vc_i] && place_ok_i;
  assign cut  = !tail_i && 32'(length_q[vc_i]) == MaxPacketFlits - 1;

  always_comb begin
    store_o          = 1'b0;
    drop_o           = 1'b0;
    tail_o           = tail_i;
    poison_o         = poison_i;
    drop_malformed_o = 1'b0;
    drop_headless_o  = 1'b0;
    drop_overlong_o  = 1'b0;
    drop_no_credit_o = 1'b0;
    open_next        = open_q[vc_i];
    skip_next        = skip_q[vc_i];
    taint_next       = taint_q[vc_i];
    length_next      = length_q[vc_i];

    if (head_i) begin
      if (open_q[vc_i]) begin
        drop_o           = 1'b1;
        drop_malformed_o = 1'b1;
      end else if (malformed) begin
        drop_o           = 1'b1;
        drop_malformed_o = 1'b1;
        skip_next        = !tail_i;
      end else if (!room) begin
        drop_o           = 1'b1;
        drop_no_credit_o = 1'b1;
        skip_next        = 1'b0;
      end else begin
        store_o     = 1'b1;
        open_next   = !tail_i;
        skip_next   = 1'b0;
        taint_next  = 1'b0;
        length_next = LengthW'(1);
      end

    end else if (skip_q[vc_i]) begin
      drop_o    = 1'b1;
      skip_next = !tail_i;

    end else if (!open_q[vc_i]) begin
      drop_o          = 1'b1;
      drop_headless_o = 1'b1;

    end else if (!room) begin
      // The packet goes on one flit short, so its tail is poisoned.
      drop_o           = 1'b1;
      drop_no_credit_o = 1'b1;
      taint_next       = 1'b1;

    end else begin
      store_o     = 1'b1;
      length_next = length_q[vc_i] + 1'b1;
      tail_o      = tail_i || cut;
      poison_o    = poison_i || ((tail_i || cut) && taint_q[vc_i]) || cut;
      if (tail_i || cut) begin
        open_next  = 1'b0;
        taint_next = 1'b0;
      end
      if (cut) begin
        skip_next       = 1'b1;
        drop_overlong_o = 1'b1;
      end
    end

    if (!valid_i) begin
      store_o          = 1'b0;
      drop_o           = 1'b0;
      drop_malformed_o = 1'b0;
      drop_headless_o  = 1'b0;
      drop_overlong_o  = 1'b0;
      drop_no_credit_o = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q  <= '0;
      skip_q  <= '0;
      taint_q <= '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        length_q[v] <= '0;
      end
    end else if (valid_i) begin
      open_q[vc_i]   <= open_next;
      skip_q[vc_i]   <= skip_next;
      taint_q[vc_i]  <= taint_next;
      length_q[vc_i] <= length_next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) valid_i |-> store_o ^ drop_o);
  a_open_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && open_q[vc_i] |-> length_q[vc_i] != '0 &&
                                  32'(length_q[vc_i]) < MaxPacketFlits);
  a_open_not_skip :
  assert property (@(posedge clk) disable iff (!rst_n) (open_q & skip_q) == '0);
  a_stored_room :
  assert property (@(posedge clk) disable iff (!rst_n) store_o |-> room);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
