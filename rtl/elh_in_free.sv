// ============================================================================
// elh_in_free.sv : input buffer free lists and write bank choice
// ============================================================================

module elh_in_free #(
    parameter  int unsigned BankDepth = 96,
    localparam int unsigned NumBanks  = elh_pkg::NumBanks,
    localparam int unsigned BankW     = $clog2(NumBanks),
    localparam int unsigned AddrW     = BankDepth > 1 ? $clog2(BankDepth) : 1,
    localparam int unsigned CountW    = $clog2(BankDepth + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [NumBanks-1:0] usable_i,
    input  logic [NumBanks-1:0] avoid_i,
    input  logic [NumBanks-1:0] avoid_queued_i,
    input  logic [NumBanks-1:0] avoid_read_i,
    input  logic                alloc_i,
    output logic                place_ok_o,
    output logic [   BankW-1:0] alloc_bank_o,
    output logic [   AddrW-1:0] alloc_addr_o,
    input  logic                free_i,
    input  logic [   BankW-1:0] free_bank_i,
    input  logic [   AddrW-1:0] free_addr_i,
    output logic [  CountW-1:0] free_count_o  [NumBanks]
);

  // --------------------------------------------------------------------------
  // Bank choice
  // --------------------------------------------------------------------------
  logic [CountW-1:0] count_q[NumBanks];
  logic [NumBanks-1:0] eligible;
  logic [NumBanks-1:0] preferred;
  logic [NumBanks-1:0] off_queued;
  logic [NumBanks-1:0] off_read;
  logic [NumBanks-1:0] request;
  logic [NumBanks-1:0] grant;

  for (genvar b = 0; b < NumBanks; b++) begin : g_eligible
    assign eligible[b] = usable_i[b] && count_q[b] != '0;
  end

  // Steer away from the banks to avoid when another bank has room. With two
  // banks awake both are often to be avoided, and then the bank of a queue
  // read in progress is kept clear first and the banks of queue heads next,
  // because a backlog drains only while its reads are not blocked.
  assign preferred  = eligible & ~avoid_i;
  assign off_queued = eligible & ~avoid_queued_i;
  assign off_read   = eligible & ~avoid_read_i;

  always_comb begin
    if (preferred != '0) begin
      request = preferred;
    end else if (off_queued != '0) begin
      request = off_queued;
    end else if (off_read != '0) begin
      request = off_read;
    end else begin
      request = eligible;
    end
  end

  elh_arb_rr #(
      .N(NumBanks)
  ) u_bank_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (request),
      .advance_i(alloc_i),
      .gnt_o    (grant),
      .gnt_idx_o(alloc_bank_o)
  );

  assign place_ok_o   = |eligible;
  assign free_count_o = count_q;

  // --------------------------------------------------------------------------
  // Free address rings
  // --------------------------------------------------------------------------
  // Every ring starts full with its addresses in order.
  logic [AddrW-1:0] ring_q [NumBanks] [BankDepth];
  logic [AddrW-1:0] read_q [NumBanks];
  logic [AddrW-1:0] write_q[NumBanks];

  assign alloc_addr_o = ring_q[alloc_bank_o][read_q[alloc_bank_o]];

  function automatic logic [AddrW-1:0] step(logic [AddrW-1:0] index);
    return 32'(index) == BankDepth - 1 ? '0 : index + 1'b1;
  endfunction

  for (genvar b = 0; b < NumBanks; b++) begin : g_ring
    logic take;
    logic give;

    assign take = alloc_i && grant[b];
    assign give = free_i && free_bank_i == BankW'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned a = 0; a < BankDepth; a++) begin
          ring_q[b][a] <= AddrW'(a);
        end
        read_q[b]  <= '0;
        write_q[b] <= '0;
        count_q[b] <= CountW'(BankDepth);
      end else begin
        if (take) begin
          read_q[b] <= step(read_q[b]);
        end
        if (give) begin
          ring_q[b][write_q[b]] <= free_addr_i;
          write_q[b]            <= step(write_q[b]);
        end
        if (take && !give) begin
          count_q[b] <= count_q[b] - 1'b1;
        end else if (give && !take) begin
          count_q[b] <= count_q[b] + 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_alloc_place :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_i |-> place_ok_o);
  a_alloc_steered :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_i && preferred != '0 |-> (grant & avoid_i) == '0);
  a_alloc_off_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_i && off_read != '0 |-> (grant & avoid_read_i) == '0);
  a_free_addr :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_i |-> 32'(free_addr_i) < BankDepth && 32'(free_bank_i) < NumBanks);

  for (genvar b = 0; b < NumBanks; b++) begin : g_check
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count_q[b]) <= BankDepth);
    a_no_overfill :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_i && free_bank_i == BankW'(b) && !(alloc_i && grant[b]) |->
        32'(count_q[b]) < BankDepth);
    a_ring_pointers :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(write_q[b]) == (32'(read_q[b]) + 32'(count_q[b])) % BankDepth);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
