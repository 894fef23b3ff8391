// ============================================================================
// elh_ram_1p.sv : single-port RAM wrapper with shutdown
// ============================================================================

module elh_ram_1p #(
    parameter  int unsigned Depth      = 512,
    parameter  int unsigned Width      = 8,
    parameter  int unsigned WakeCycles = 16,
    localparam int unsigned AddrW      = Depth > 1 ? $clog2(Depth) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             shutdown_i,
    output logic             awake_o,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned WakeW = WakeCycles > 1 ? $clog2(WakeCycles) : 1;

  // --------------------------------------------------------------------------
  // Wake timer
  // --------------------------------------------------------------------------
  logic             up_q;
  logic [WakeW-1:0] wake_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q         <= 1'b1;
      wake_count_q <= '0;
    end else if (shutdown_i) begin
      up_q         <= 1'b0;
      wake_count_q <= '0;
    end else if (!up_q) begin
      if (32'(wake_count_q) + 1 >= WakeCycles) begin
        up_q <= 1'b1;
      end else begin
        wake_count_q <= wake_count_q + 1'b1;
      end
    end
  end

  assign awake_o = up_q && !shutdown_i;

  // --------------------------------------------------------------------------
  // Macro selection
  // --------------------------------------------------------------------------
`ifdef ELH_ASAP7
  localparam bit UseByteMacro = (Depth == 512) && (Width == 8);
  localparam bit UseBankMacro = (Depth > 64) && (Depth <= 128) && (Width > 64);
`else
  localparam bit UseByteMacro = 1'b0;
  localparam bit UseBankMacro = 1'b0;
`endif

  logic access;
  logic read;

  assign access = req_i && awake_o;
  assign read   = access && !we_i;

  // Flop model storage, also the target of peek and poke. It is left unused
  // when a macro is selected.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Width-1:0] mem_q[Depth];
  /* verilator lint_on UNUSEDSIGNAL */

  if (UseByteMacro) begin : g_byte_macro

    // ------------------------------------------------------------------------
    // fakeram_512x8
    // ------------------------------------------------------------------------
    // The macro drives X on rd_out after a cycle without ce_in, so the last
    // read word is held in flops.
    logic             read_q;
    logic [Width-1:0] macro_rdata;
    logic [Width-1:0] hold_q;

    fakeram_512x8 u_macro (
        .rd_out (macro_rdata),
        .addr_in(addr_i),
        .we_in  (we_i),
        .wd_in  (wdata_i),
        .clk    (clk),
        .ce_in  (access)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata;
      end
    end

    assign rdata_o = read_q ? macro_rdata : hold_q;

  end else if (UseBankMacro) begin : g_bank_macro

    // ------------------------------------------------------------------------
    // fakeram7_128x64 side by side
    // ------------------------------------------------------------------------
    // Five 128x64 macros take less area than a 256x256 plus a 256x32 pair.
    // The macros have no write mask, so the pad bits are written as zero.
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrW = 7;
    localparam int unsigned MacroCount = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned PadWidth = MacroCount * MacroWidth;

    logic                  read_q;
    logic [  PadWidth-1:0] macro_wdata;
    // The pad bits read back as zero and are dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [  PadWidth-1:0] macro_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MacroAddrW-1:0] macro_addr;
    logic [     Width-1:0] hold_q;

    assign macro_wdata = PadWidth'(wdata_i);
    assign macro_addr  = MacroAddrW'(addr_i);

    for (genvar m = 0; m < MacroCount; m++) begin : g_slice
      fakeram7_128x64 u_macro (
          .rd_out (macro_rdata[m*MacroWidth+:MacroWidth]),
          .addr_in(macro_addr),
          .we_in  (we_i),
          .wd_in  (macro_wdata[m*MacroWidth+:MacroWidth]),
          .clk    (clk),
          .ce_in  (access)
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= 1'b0;
      end else begin
        read_q <= read;
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= macro_rdata[Width-1:0];
      end
    end

    assign rdata_o = read_q ? macro_rdata[Width-1:0] : hold_q;

  end else begin : g_flops

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (shutdown_i) begin
`ifndef SYNTHESIS
        for (int unsigned a = 0; a < Depth; a++) begin
          mem_q[a] <= garbage(a);
        end
`endif
      end else if (access && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // --------------------------------------------------------------------------
  // Simulation hooks
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The pattern and the int address are wider than the word.
  /* verilator lint_off UNUSEDSIGNAL */
  localparam int unsigned GarbageW = (Width + 31) / 32 * 32;

  // Contents after shutdown: a fixed pattern mixed with the address, so that
  // stale data is never mistaken for a write
  function automatic logic [Width-1:0] garbage(int unsigned addr);
    logic [GarbageW-1:0] word;
    for (int unsigned b = 0; b < GarbageW; b += 32) begin
      word[b+:32] = 32'hDEAD_5A5A ^ (addr * 32'h9E37_79B9) ^ b;
    end
    return Width'(word);
  endfunction

  function automatic logic [Width-1:0] peek(int addr);
    return mem_q[AddrW'(addr)];
  endfunction

  function automatic void poke(int addr, logic [Width-1:0] value);
    mem_q[AddrW'(addr)] = value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (WakeCycles >= 1)
    else $fatal(1, "elh_ram_1p: WakeCycles must be at least 1");
  end

  a_req_awake :
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> awake_o);
  a_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) req_i |-> (32'(addr_i) < Depth));
  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(req_i));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
