// ============================================================================
// elh_cnt.sv : per-port event counters in RAM
// ============================================================================

module elh_cnt #(
    parameter  elh_pkg::cfg_t Cfg      = elh_pkg::CfgDefault,
    localparam int unsigned   P        = Cfg.num_ports,
    localparam int unsigned   SelW     = P > 1 ? $clog2(P) : 1,
    localparam int unsigned   CounterW = $clog2(elh_pkg::NumCounters)
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  elh_pkg::cnt_inc_t                             cnt_inc_i     [P],
    input  logic                                          read_i,
    input  logic              [                 SelW-1:0] read_port_i,
    input  logic              [             CounterW-1:0] read_counter_i,
    output logic                                          read_done_o,
    output logic              [elh_pkg::CounterWidth-1:0] snapshot_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Layout
  // --------------------------------------------------------------------------
  // A port's counters are split over two words of eight slots. The 512-bit
  // word tiles the full preset's RAM with eight 128 by 64 macros, where one
  // 1024-bit word per port would need 49 of the 64 by 21 macros.
  localparam int unsigned WordsPerPort = 2;
  localparam int unsigned Slots = 8;
  localparam int unsigned HalfSelW = $clog2(WordsPerPort);
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned Words = P * WordsPerPort;
  localparam int unsigned WordW = Slots * CounterWidth;
  localparam int unsigned WordAddrW = $clog2(Words);
  localparam int unsigned HalfW = CounterWidth / 2;

  // A word is read every second cycle, so an accumulator collects at most
  // 2 * Words increments between two takes.
  localparam int unsigned AccMax = 2 * Words;
  localparam int unsigned AccW = $clog2(AccMax + 1);

  typedef enum logic {
    PhaseRead,
    PhaseWrite
  } phase_e;

  // --------------------------------------------------------------------------
  // Increments
  // --------------------------------------------------------------------------
  cnt_inc_t inc_q[P];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) inc_q[p] <= '0;
    end else begin
      inc_q <= cnt_inc_i;
    end
  end

  // --------------------------------------------------------------------------
  // Sweep position
  // --------------------------------------------------------------------------
  // The first pass after reset adds the accumulators to zero instead of the
  // RAM contents, which clears every word without losing an increment.
  phase_e                 phase_q;
  logic   [WordAddrW-1:0] sweep_word_q;
  logic                   clearing_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q      <= PhaseRead;
      sweep_word_q <= '0;
      clearing_q   <= 1'b1;
    end else if (phase_q == PhaseRead) begin
      phase_q <= PhaseWrite;
      if (32'(sweep_word_q) == Words - 1) begin
        sweep_word_q <= '0;
        clearing_q   <= 1'b0;
      end else begin
        sweep_word_q <= sweep_word_q + 1'b1;
      end
    end else begin
      phase_q <= PhaseRead;
    end
  end

  // --------------------------------------------------------------------------
  // Read request
  // --------------------------------------------------------------------------
  logic                 pending_q;
  logic [WordAddrW-1:0] req_word_q;
  logic [    SlotW-1:0] req_slot_q;
  logic                 finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q  <= 1'b0;
      req_word_q <= '0;
      req_slot_q <= '0;
    end else if (read_i) begin
      pending_q  <= 1'b1;
      req_word_q <= WordAddrW'({read_port_i, read_counter_i[SlotW+:HalfSelW]});
      req_slot_q <= read_counter_i[SlotW-1:0];
    end else if (finish) begin
      pending_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline
  // --------------------------------------------------------------------------
  // Stage 1 takes the RAM word and the accumulators, stage 2 adds the low
  // halves and stage 3 carries into the high halves and writes back. Stage 3
  // always falls on a write phase.
  logic                    stage1_valid_q;
  logic [   WordAddrW-1:0] stage1_word_q;
  logic                    stage1_clear_q;
  logic                    stage1_arm_q;
  logic                    stage2_valid_q;
  logic [   WordAddrW-1:0] stage2_word_q;
  logic                    stage2_arm_q;
  logic [       WordW-1:0] base_q;
  logic [        AccW-1:0] take_q         [Slots];
  logic                    stage3_valid_q;
  logic [   WordAddrW-1:0] stage3_word_q;
  logic                    stage3_arm_q;
  logic [         HalfW:0] low_q          [Slots];
  logic [       HalfW-1:0] high_q         [Slots];
  logic [       WordW-1:0] ram_rdata;
  logic [       WordW-1:0] sum;
  logic [CounterWidth-1:0] sum_counter    [Slots];
  logic [        AccW-1:0] acc            [Words] [Slots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= 1'b0;
      stage1_word_q  <= '0;
      stage1_clear_q <= 1'b0;
      stage1_arm_q   <= 1'b0;
      stage2_valid_q <= 1'b0;
      stage2_word_q  <= '0;
      stage2_arm_q   <= 1'b0;
      base_q         <= '0;
      stage3_valid_q <= 1'b0;
      stage3_word_q  <= '0;
      stage3_arm_q   <= 1'b0;
      for (int unsigned s = 0; s < Slots; s++) begin
        take_q[s] <= '0;
        low_q[s]  <= '0;
        high_q[s] <= '0;
      end
    end else begin
      stage1_valid_q <= phase_q == PhaseRead;
      stage1_word_q  <= sweep_word_q;
      stage1_clear_q <= clearing_q;
      stage1_arm_q   <= phase_q == PhaseRead && pending_q && sweep_word_q == req_word_q;

      stage2_valid_q <= stage1_valid_q;
      stage2_word_q  <= stage1_word_q;
      stage2_arm_q   <= stage1_valid_q && stage1_arm_q;
      if (stage1_valid_q) begin
        base_q <= stage1_clear_q ? '0 : ram_rdata;
        take_q <= acc[stage1_word_q];
      end

      stage3_valid_q <= stage2_valid_q;
      stage3_word_q  <= stage2_word_q;
      stage3_arm_q   <= stage2_arm_q;
      for (int unsigned s = 0; s < Slots; s++) begin
        low_q[s]  <= {1'b0, base_q[s*CounterWidth+:HalfW]} + (HalfW + 1)'(take_q[s]);
        high_q[s] <= base_q[s*CounterWidth+HalfW+:HalfW];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      sum_counter[s] = {high_q[s] + HalfW'(low_q[s][HalfW]), low_q[s][HalfW-1:0]};
      sum[s*CounterWidth+:CounterWidth] = sum_counter[s];
    end
  end

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  // A taken accumulator restarts from the increment of the same cycle.
  for (genvar w = 0; w < Words; w++) begin : g_word
    localparam int unsigned Port = w / WordsPerPort;
    logic take;

    assign take = stage1_valid_q && 32'(stage1_word_q) == w;

    for (genvar s = 0; s < Slots; s++) begin : g_slot
      localparam int unsigned Counter = (w % WordsPerPort) * Slots + s;

      if (Counter < NumCounters) begin : g_acc
        logic [AccW-1:0] inc;
        logic [AccW-1:0] count_q;

        assign inc = AccW'(inc_q[Port][Counter]);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= '0;
          end else if (take) begin
            count_q <= inc;
          end else begin
            count_q <= count_q + inc;
          end
        end

        assign acc[w][s] = count_q;

`ifndef SYNTHESIS
        /* verilator lint_off SYNCASYNCNET */
        a_acc_room :
        assert property (@(posedge clk) disable iff (!rst_n)
          !take |-> 32'(count_q) + 32'(inc) <= AccMax);
        /* verilator lint_on SYNCASYNCNET */
`endif
      end else begin : g_spare
        assign acc[w][s] = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // RAM
  // --------------------------------------------------------------------------
  logic                 ram_req;
  logic                 ram_we;
  logic [WordAddrW-1:0] ram_addr;
  logic                 ram_awake;

  assign ram_we   = phase_q == PhaseWrite;
  assign ram_req  = phase_q == PhaseRead || stage3_valid_q;
  assign ram_addr = ram_we ? stage3_word_q : sweep_word_q;

  elh_ram_1p #(
      .Depth(Words),
      .Width(WordW)
  ) u_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .shutdown_i(1'b0),
      .awake_o   (ram_awake),
      .req_i     (ram_req),
      .we_i      (ram_we),
      .addr_i    (ram_addr),
      .wdata_i   (sum),
      .rdata_o   (ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Snapshot
  // --------------------------------------------------------------------------
  logic [CounterWidth-1:0] snapshot_q;
  logic                    done_q;

  assign finish = stage3_valid_q && stage3_arm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snapshot_q <= '0;
      done_q     <= 1'b0;
    end else begin
      done_q <= finish;
      if (finish) begin
        snapshot_q <= sum_counter[req_slot_q];
      end
    end
  end

  assign read_done_o = done_q;
  assign snapshot_o  = snapshot_q;

  // --------------------------------------------------------------------------
  // Simulation hooks
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Overwrites the stored part of one counter for a testbench. It returns 0
  // and does nothing while the word is read or in the pipeline.
  function automatic bit preload(int port, int counter, logic [CounterWidth-1:0] value);
    int unsigned             word;
    int unsigned             ahead;
    logic        [WordW-1:0] data;
    word  = port * WordsPerPort + counter / Slots;
    ahead = (word + Words - 32'(sweep_word_q)) % Words;
    if (clearing_q || ahead == 0 || ahead > Words - 3) return 1'b0;
    data = u_ram.peek(word);
    data[(counter%Slots)*CounterWidth+:CounterWidth] = value;
    u_ram.poke(word, data);
    return 1'b1;
  endfunction
`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Words >= 4)
    else $fatal(1, "elh_cnt: the pipeline needs at least four words");
    assert (WordsPerPort * Slots >= NumCounters && 2 ** HalfSelW == WordsPerPort)
    else $fatal(1, "elh_cnt: the counters do not fit the word layout");
  end

  a_ram_awake :
  assert property (@(posedge clk) disable iff (!rst_n) ram_awake);
  a_read_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> !pending_q);
  a_read_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_i |-> 32'(read_port_i) < P && 32'(read_counter_i) < NumCounters);
  a_write_on_phase :
  assert property (@(posedge clk) disable iff (!rst_n) stage3_valid_q |-> phase_q == PhaseWrite);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done_q |-> !pending_q);
  a_finish_pending :
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> pending_q);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
