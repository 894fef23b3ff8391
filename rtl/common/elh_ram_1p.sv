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
  // Synthesis puts an array above FlopMaxBits onto the one-port ASAP7 macro
  // shape whose tiling takes the least area, each macro counted with its
  // placement halo. Simulation always uses the flop model.
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned MacroKinds = 6;
  localparam int unsigned MacroHalo = 200;

  // Shapes and outlines, in units of 10 nm
  localparam int unsigned MacroDepth[MacroKinds] = '{512, 64, 128, 256, 64, 256};
  localparam int unsigned MacroWidth[MacroKinds] = '{8, 21, 64, 32, 256, 256};
  localparam int unsigned MacroSizeX[MacroKinds] = '{418, 551, 1672, 836, 3325, 3325};
  localparam int unsigned MacroSizeY[MacroKinds] = '{4200, 1120, 2160, 4200, 4680, 8400};

  localparam int unsigned KindW = $clog2(MacroKinds);

  function automatic longint unsigned tiled_area(logic [KindW-1:0] kind);
    int unsigned rows;
    int unsigned cols;
    int unsigned outline_x;
    int unsigned outline_y;
    rows      = (Depth + MacroDepth[kind] - 1) / MacroDepth[kind];
    cols      = (Width + MacroWidth[kind] - 1) / MacroWidth[kind];
    outline_x = MacroSizeX[kind] + 2 * MacroHalo;
    outline_y = MacroSizeY[kind] + 2 * MacroHalo;
    return 64'(rows) * 64'(cols) * 64'(outline_x) * 64'(outline_y);
  endfunction

  function automatic int unsigned cheapest_macro();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < MacroKinds; kind++) begin
      if (tiled_area(KindW'(kind)) < tiled_area(KindW'(best))) begin
        best = kind;
      end
    end
    return best;
  endfunction

`ifdef SYNTHESIS
  localparam bit Synthesis = 1'b1;
`else
  localparam bit Synthesis = 1'b0;
`endif
  function automatic bit macro_shape();
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      if (Depth == MacroDepth[kind] && Width == MacroWidth[kind]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An array of exactly one macro's shape (the 512 by 8 group table) takes
  // that macro, because it costs a tenth of the flops' area.
  localparam bit UseMacro = Synthesis && (Depth * Width > FlopMaxBits || macro_shape());

  logic access;
  logic read;

  assign access = req_i && awake_o;
  assign read   = access && !we_i;

  // Flop model storage, also the target of peek and poke. It is left unused
  // when a macro is selected.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Width-1:0] mem_q[Depth];
  /* verilator lint_on UNUSEDSIGNAL */

  if (UseMacro) begin : g_macro
`ifdef SYNTHESIS

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------
    localparam int unsigned Kind = cheapest_macro();
    localparam int unsigned TileDepth = MacroDepth[Kind];
    localparam int unsigned TileWidth = MacroWidth[Kind];
    localparam int unsigned TileAddrW = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [     RowW-1:0] row;
    logic [TileAddrW-1:0] tile_addr;
    logic [ PadWidth-1:0] tile_wdata;
    // The pad bits are written as zero and dropped on read.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ PadWidth-1:0] tile_rdata [Rows];
    /* verilator lint_on UNUSEDSIGNAL */
    logic                 read_q;
    logic [     RowW-1:0] read_row_q;
    logic [    Width-1:0] hold_q;

    if (Rows > 1) begin : g_rows
      assign row       = RowW'(addr_i[AddrW-1:TileAddrW]);
      assign tile_addr = addr_i[TileAddrW-1:0];
    end else begin : g_one_row
      assign row       = '0;
      assign tile_addr = TileAddrW'(addr_i);
    end

    assign tile_wdata = PadWidth'(wdata_i);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic enable;

      assign enable = access && row == RowW'(r);

      for (genvar c = 0; c < Cols; c++) begin : g_col
        case (Kind)
          0: begin : g_512x8
            fakeram_512x8 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
          1: begin : g_64x21
            fakeram7_64x21 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
          2: begin : g_128x64
            fakeram7_128x64 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
          4: begin : g_64x256
            fakeram7_64x256 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
          default:
          begin : g_256x256
            fakeram7_256x256 u_macro (
                .rd_out (tile_rdata[r][c*TileWidth+:TileWidth]),
                .addr_in(tile_addr),
                .we_in  (we_i),
                .wd_in  (tile_wdata[c*TileWidth+:TileWidth]),
                .clk    (clk),
                .ce_in  (enable)
            );
          end
        endcase
      end
    end

    // Read return
    // The macros are not specified to hold rd_out after a cycle without
    // ce_in, so the last word read is kept in flops as the flop model does.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q     <= 1'b0;
        read_row_q <= '0;
      end else begin
        read_q <= read;
        if (read) begin
          read_row_q <= row;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_q) begin
        hold_q <= tile_rdata[read_row_q][Width-1:0];
      end
    end

    assign rdata_o = read_q ? tile_rdata[read_row_q][Width-1:0] : hold_q;

`endif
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
