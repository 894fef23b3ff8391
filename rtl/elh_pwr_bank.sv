// ============================================================================
// elh_pwr_bank.sv : input-buffer bank power slice
// ============================================================================

module elh_pwr_bank #(
    parameter  int unsigned BankDepth  = 96,
    parameter  int unsigned WakeCycles = 16,
    localparam int unsigned NumBanks   = elh_pkg::NumBanks,
    localparam int unsigned CountW     = $clog2(BankDepth + 1),
    localparam int unsigned TotalW     = $clog2(NumBanks * BankDepth + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [elh_pkg::MarginWidth-1:0] margin_i,
    input  logic [              CountW-1:0] free_i        [NumBanks],
    input  logic [            NumBanks-1:0] ready_i,
    input  logic [            NumBanks-1:0] access_i,
    input  logic                            read_blocked_i,
    output logic [            NumBanks-1:0] awake_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  // The margin is held at least at the wake time plus the decision and
  // allocation delay, so a low register value cannot starve a credited flit.
  localparam int unsigned MarginFloor = WakeCycles + 4;
  localparam int unsigned IdleCycles = 32;

  localparam int unsigned SumW = TotalW + 2;
  localparam int unsigned IdleW = $clog2(IdleCycles + 1);
  localparam int unsigned BankW = $clog2(NumBanks);

  // --------------------------------------------------------------------------
  // Free space
  // --------------------------------------------------------------------------
  logic [    SumW-1:0] margin;
  logic [    SumW-1:0] free_awake;
  logic [    SumW-1:0] free_ready;
  logic [NumBanks-1:0] awake_q;
  logic [NumBanks-1:0] waking;

  assign margin = 32'(margin_i) < MarginFloor ? SumW'(MarginFloor) : SumW'(margin_i);
  assign waking = awake_q & ~ready_i;

  always_comb begin
    free_awake = '0;
    free_ready = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (awake_q[b]) begin
        free_awake += SumW'(free_i[b]);
      end
      if (awake_q[b] && ready_i[b]) begin
        free_ready += SumW'(free_i[b]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wake
  // --------------------------------------------------------------------------
  logic             space_low;
  logic             reads_starved;
  logic             wake;
  logic [BankW-1:0] wake_bank;

  assign space_low = free_awake < margin;
  // A read blocked by a write wakes a bank at once. With one bank awake every
  // flit is written, also one that cuts through, so a queue that formed would
  // otherwise be read only between writes and grow at line rate.
  assign reads_starved = read_blocked_i && waking == '0;
  assign wake = (space_low || reads_starved) && awake_q != '1;

  always_comb begin
    wake_bank = '0;
    for (int b = NumBanks - 1; b >= 0; b--) begin
      if (!awake_q[b]) begin
        wake_bank = BankW'(b);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shutdown
  // --------------------------------------------------------------------------
  // Only banks that can take a write count as the space left behind, so a
  // bank still waking never stands in for the one being shut down.
  logic [   IdleW-1:0] idle_q    [NumBanks];
  logic [NumBanks-1:0] idle_done;
  logic [NumBanks-1:0] can_shut;
  logic                shut;
  logic [   BankW-1:0] shut_bank;

  for (genvar b = 0; b < NumBanks; b++) begin : g_idle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q[b] <= '0;
      end else if (access_i[b] || !awake_q[b] || !ready_i[b]) begin
        idle_q[b] <= '0;
      end else if (!idle_done[b]) begin
        idle_q[b] <= idle_q[b] + 1'b1;
      end
    end

    assign idle_done[b] = 32'(idle_q[b]) >= IdleCycles;
    assign can_shut[b] = awake_q[b] && ready_i[b] && idle_done[b] && !access_i[b] &&
        32'(free_i[b]) == BankDepth &&
        free_ready > margin + SumW'(MaxPacketFlits) + SumW'(BankDepth);
  end

  always_comb begin
    shut      = 1'b0;
    shut_bank = '0;
    for (int unsigned b = 0; b < NumBanks; b++) begin
      if (can_shut[b]) begin
        shut      = 1'b1;
        shut_bank = BankW'(b);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bank state
  // --------------------------------------------------------------------------
  // Every bank leaves reset awake and the idle ones shut down during the
  // table sweep. A preset whose banks are smaller than the margin keeps them
  // all awake, which it needs from the first flit on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= '1;
    end else if (wake) begin
      awake_q[wake_bank] <= 1'b1;
    end else if (shut) begin
      awake_q[shut_bank] <= 1'b0;
    end
  end

  assign awake_o = awake_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (IdleCycles >= 2)
    else $fatal(1, "elh_pwr_bank: the idle time must cover the read stage");
  end

  a_one_awake :
  assert property (@(posedge clk) disable iff (!rst_n) awake_q != '0);
  a_ready_awake :
  assert property (@(posedge clk) disable iff (!rst_n) (ready_i & ~awake_q) == '0);
  a_shut_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      shut && !wake |-> 32'(free_i[shut_bank]) == BankDepth && !access_i[shut_bank]);
  a_asleep_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (access_i & ~awake_q) == '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
