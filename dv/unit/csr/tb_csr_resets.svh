// ============================================================================
// tb_csr_resets.svh : random APB and core resets around accesses
// ============================================================================

// ----------------------------------------------------------------------------
// reset_mix
// ----------------------------------------------------------------------------
// A failed check is printed as a CASE line and the test goes on, so one run
// lists every failing case. Only the first MixReportLines lines are printed.

// The delays of this test are never zero, but Verilator cannot see that
/* verilator lint_off ZERODLY */

localparam time MixEdgeGap = 20;
localparam time MixNever = 64'h1000_0000_0000_0000;
localparam int unsigned MixReportLines = 60;

typedef struct packed {
  logic [15:0] addr;
  logic [31:0] value;
} mix_pending_t;

bit                     mix_running = 1'b0;
time                    mix_rst_fall               [$];
time                    mix_rst_rise               [$];
time                    mix_sweep_end              [$];
int unsigned            mix_rst_fall_cycle         [$];
bit                     mix_rst_fall_ready         [$];
bit                     mix_rst_fall_err           [$];
logic            [31:0] mix_rst_fall_rdata         [$];
time                    mix_preset_fall            [$];
time                    mix_preset_rise            [$];
mix_pending_t           mix_pending                [$];
longint unsigned        mix_reset_hash = 0;
longint unsigned        mix_hash_last = 0;
bit                     mix_was_in_reset = 1'b1;
bit                     mix_transfer_busy = 1'b0;
time                    mix_open_until = 0;
bit                     mix_abandon_open = 1'b0;
bit                     mix_core_busy = 1'b0;
bit                     mix_apb_busy = 1'b0;
bit                     mix_reset_reported = 1'b0;
time                    mix_last_done = 0;
bit                     mix_last_err = 1'b0;
string                  mix_context = "";
time                    mix_write_time = 0;
int unsigned            mix_lines = 0;

// APB response 1 ps before the next rst_n fall
time                    mix_before_time = MixNever;
bit                     mix_before_ready = 1'b0;
bit                     mix_before_err = 1'b0;
logic            [31:0] mix_before_rdata = '0;

// Transfer in flight and its read values at the first rst_n fall
bit                     mix_flight_write = 1'b0;
logic            [15:0] mix_flight_addr = '0;
time                    mix_flight_fall = MixNever;
logic            [31:0] mix_flight_values          [$];

// Last transfer
bit                     access_aborted;
bit                     access_err;
logic            [31:0] access_rdata;
time                    access_psel;
time                    access_complete;
int unsigned            access_early;

// Tallies
int unsigned            mix_kind_count             [6];
int unsigned            mix_need                   [3];
int unsigned            mix_need_err               [3];
int unsigned            mix_abandoned = 0;
int unsigned            mix_pending_made = 0;
int unsigned            mix_pending_landed = 0;
int unsigned            mix_pending_lost = 0;
int unsigned            mix_bound_checked = 0;
int unsigned            mix_phase_checked = 0;
int unsigned            mix_first_preset = 0;
int unsigned            mix_first_sweep = 0;
int unsigned            mix_first_release = 0;
int unsigned            mix_held = 0;
int unsigned            mix_core_resets = 0;
int unsigned            mix_apb_resets = 0;
int unsigned            mix_accesses = 0;
int unsigned            mix_past_total             [3];
int unsigned            mix_past_err               [3];
int unsigned            mix_past_first = 0;
int unsigned            mix_past_first_err = 0;
int unsigned            mix_met_whole = 0;
int unsigned            mix_met_err = 0;
int unsigned            mix_met_either = 0;
int unsigned            mix_met_other = 0;
int unsigned            mix_met_ok_seen = 0;

localparam string MixKindNames[6] = '{
    "both resets during an access",
    "APB reset inside a core reset",
    "access at the end of the sweep",
    "access held while presetn is asserted",
    "access stream with random resets",
    "read-back"
};

function automatic time latest(time a, time b);
  return a > b ? a : b;
endfunction

// First pclk rise after t
function automatic time pclk_rise_after(time t);
  time first;
  first = pclk_phase + (pclk_full - pclk_half);
  if (t < first) return first;
  return first + ((t - first) / pclk_full + 1) * pclk_full;
endfunction

function automatic bit mix_near_edge(longint t, longint first, longint period);
  longint r;
  r = (t - first) % period;
  if (r < 0) r += period;
  return r < longint'(MixEdgeGap) || period - r < longint'(MixEdgeGap);
endfunction

function automatic bit mix_near_clock(longint t);
  longint rise;
  rise = longint'(pclk_phase + pclk_full - pclk_half);
  if (mix_near_edge(t, rise, longint'(pclk_full))) return 1'b1;
  if (mix_near_edge(t, rise + longint'(pclk_half), longint'(pclk_full))) return 1'b1;
  return mix_near_edge(t, longint'(clk_half), longint'(clk_half));
endfunction

// First time from t on that is MixEdgeGap clear of every clock edge
function automatic time mix_off_edges(time t);
  longint tt;
  tt = longint'(t);
  while (mix_near_clock(tt)) tt += 7;
  return time'(tt);
endfunction

// Reset and sweep edges on the pins
always @(negedge rst_n) begin
  mix_rst_fall.push_back($time);
  mix_rst_rise.push_back(MixNever);
  mix_sweep_end.push_back(MixNever);
  mix_rst_fall_cycle.push_back(clk_cycles);
  if (mix_before_time + 1 == $time) begin
    mix_rst_fall_ready.push_back(mix_before_ready);
    mix_rst_fall_err.push_back(mix_before_err);
    mix_rst_fall_rdata.push_back(mix_before_rdata);
  end else begin
    mix_rst_fall_ready.push_back(1'b0);
    mix_rst_fall_err.push_back(1'b0);
    mix_rst_fall_rdata.push_back('0);
  end
  if (mix_running && mix_transfer_busy && !mix_flight_write && mix_flight_fall == MixNever) begin
    logic [31:0] value;
    mix_flight_fall = $time;
    mix_flight_values.delete();
    void'(ref_access(1'b0, mix_flight_addr, 32'h0, 4'h0, value, 1'b0));
    mix_flight_values.push_back(value);
    foreach (mix_pending[i]) begin
      if (mix_pending[i].addr == mix_flight_addr) mix_flight_values.push_back(mix_pending[i].value);
    end
  end
  if (mix_running) begin
    ref_reset();
    mix_pending.delete();
    mix_abandon_open   = 1'b0;
    mix_reset_reported = 1'b0;
  end
end

always @(posedge rst_n) begin
  if (mix_rst_rise.size() > 0) mix_rst_rise[mix_rst_rise.size()-1] = $time;
end

always @(negedge sweep_busy[0]) begin
  if (rst_n === 1'b1 && mix_sweep_end.size() > 0) begin
    mix_sweep_end[mix_sweep_end.size()-1] = $time;
  end
end

always @(negedge presetn) begin
  mix_preset_fall.push_back($time);
  mix_preset_rise.push_back(MixNever);
end

always @(posedge presetn) begin
  if (mix_preset_rise.size() > 0) mix_preset_rise[mix_preset_rise.size()-1] = $time;
end

task automatic mix_report(string text);
  if (mix_lines < MixReportLines) report_case({mix_context, ": ", text});
  else case_count++;
  mix_lines++;
endtask

// Register outputs
function automatic longint unsigned hash_step(longint unsigned h, longint unsigned x);
  return (h ^ x) * 64'h0000_0100_0000_01B3 + 64'h9E37_79B9;
endfunction

function automatic longint unsigned mix_outputs_hash();
  longint unsigned h;
  h = 64'hCBF2_9CE4_8422_2325;
  h = hash_step(h, 64'(own));
  for (int p = 0; p < P; p++) h = hash_step(h, 64'(port_cfg[p]));
  for (int f = 0; f < int'(NumSettingFields); f++) begin
    h = hash_step(h, 64'(output_field(setting_fld_e'(f))));
  end
  h = hash_step(h, 64'(err_cfg));
  for (int r = 0; r < int'(MarkSets); r++) h = hash_step(h, 64'(mark_cfg[r]));
  return h;
endfunction

always @(posedge clk) begin
  if (mix_running) begin
    longint unsigned h;
    bit              open;
    h    = mix_outputs_hash();
    open = mix_transfer_busy || $time <= mix_open_until || mix_abandon_open;
    if (rst_n !== 1'b1) begin
      if (h != mix_reset_hash && !mix_reset_reported) begin
        mix_reset_reported = 1'b1;
        mix_report($sformatf(
                   "register outputs differ from their reset values at cycle %0d while rst_n is low",
                   clk_cycles
                   ));
      end
      if (tbl_swap === 1'b1 || tbl_wr.valid === 1'b1) begin
        mix_report($sformatf("table command at cycle %0d while rst_n is low", clk_cycles));
      end
    end else begin
      if (!mix_was_in_reset && h != mix_hash_last && !open) begin
        mix_report($sformatf("register outputs changed at cycle %0d with no access open", clk_cycles
                   ));
      end
      if (tbl_swap === 1'b1 && !open) begin
        mix_report($sformatf("swap pulse at cycle %0d with no access open", clk_cycles));
      end
      if (tbl_wr.valid === 1'b1) begin
        mix_report($sformatf("table write pulse at cycle %0d", clk_cycles));
      end
      if (commit_read !== '0) begin
        mix_report($sformatf("commit_read pulse at cycle %0d", clk_cycles));
      end
      if (err_clear !== '0) begin
        mix_report($sformatf("IRQ_STATUS clear pulse at cycle %0d", clk_cycles));
      end
    end
    mix_hash_last    = h;
    mix_was_in_reset = rst_n !== 1'b1;
  end
end

always @(posedge pclk) begin
  if (mix_running && presetn !== 1'b1 && apb_rsp.pready === 1'b1) begin
    mix_report($sformatf("PREADY high at %0d ps while presetn is asserted", $time));
  end
end

// Random access
logic [15:0] mix_regs[$];

function automatic void mix_random_access(output bit write, output logic [15:0] addr,
                                          output logic [31:0] data);
  int pick;
  int choice;
  pick  = draw(0, 99);
  data  = $urandom;
  write = 1'b1;
  if (pick < 60) begin
    addr = mix_regs[draw(0, mix_regs.size()-1)];
  end else if (pick < 84) begin
    write  = 1'b0;
    choice = draw(0, 5);
    case (choice)
      0: addr = RegId;
      1: addr = RegStatus;
      2: addr = RegConfig;
      default: addr = mix_regs[draw(0, mix_regs.size()-1)];
    endcase
  end else if (pick < 93) begin
    addr = RegSwap;
    data = 32'h1;
  end else begin
    write  = draw(0, 1) == 1;
    choice = draw(0, 2);
    case (choice)
      0: addr = 16'h000C;
      1: addr = RegOwn + 16'h2;
      default: begin
        addr  = RegId;
        write = 1'b1;
      end
    endcase
  end
endfunction

// Register value after a write, from the model
function automatic logic [31:0] mix_value_after(logic [15:0] addr, logic [31:0] wdata);
  logic [31:0] old;
  logic [31:0] value;
  logic [31:0] unused;
  void'(ref_access(1'b0, addr, 32'h0, 4'h0, old, 1'b0));
  void'(ref_access(1'b1, addr, wdata, 4'hF, unused, 1'b1));
  void'(ref_access(1'b0, addr, 32'h0, 4'h0, value, 1'b0));
  void'(ref_access(1'b1, addr, old, 4'hF, unused, 1'b1));
  return value;
endfunction

function automatic void mix_add_pending(logic [15:0] addr, logic [31:0] wdata);
  mix_pending_t entry;
  if (addr == RegSwap) begin
    entry.addr  = RegStatus;
    entry.value = {29'h0, !ref_active, 2'b00};
  end else begin
    entry.addr  = addr;
    entry.value = mix_value_after(addr, wdata);
  end
  mix_pending.push_back(entry);
  mix_pending_made++;
endfunction

function automatic void mix_drop_pending(logic [15:0] addr);
  for (int i = mix_pending.size() - 1; i >= 0; i--) begin
    if (mix_pending[i].addr == addr) mix_pending.delete(i);
  end
endfunction

// Completed write, applied to the model
function automatic void mix_apply(logic [15:0] addr, logic [31:0] wdata);
  logic [31:0] unused;
  void'(ref_access(1'b1, addr, wdata, 4'hF, unused, 1'b1));
  if (addr == RegSwap) begin
    foreach (mix_pending[i]) begin
      if (mix_pending[i].addr == RegStatus) mix_pending[i].value[2] ^= 1'b1;
    end
  end else begin
    mix_drop_pending(addr);
  end
endfunction

// ----------------------------------------------------------------------------
// Expected outcome
// ----------------------------------------------------------------------------
// An access reaches the core within MixCaptureClk core cycles and
// MixCapturePclk pclk cycles of its start, so one that starts earlier than
// that before the sweep ends must complete with PSLVERR.
localparam int unsigned MixCaptureClk = 8;
localparam int unsigned MixCapturePclk = 4;

// Outcome of a start at s (0 normal, 1 PSLVERR, 2 either)
function automatic int mix_class_at(time s);
  int  i;
  time rise;
  time sweep;
  time err_until;
  time ok_from;
  time margin;
  i = -1;
  for (int k = mix_rst_fall.size() - 1; k >= 0; k--) begin
    if (mix_rst_fall[k] <= s) begin
      i = k;
      break;
    end
  end
  if (i < 0) return 0;
  rise  = mix_rst_rise[i];
  sweep = mix_sweep_end[i];
  if (rise == MixNever || s < rise) return 1;
  margin    = time'(MixCaptureClk) * 2 * clk_half + time'(MixCapturePclk) * pclk_full;
  err_until = rise + 4 * pclk_full;
  if (sweep == MixNever) return 1;
  if (sweep > margin && sweep - margin > err_until) err_until = sweep - margin;
  if (s < err_until) return 1;
  ok_from = latest(sweep, rise + 4 * clk_half + 7 * pclk_full);
  if (s > ok_from) return 0;
  return 2;
endfunction

// Outcome of every start in lo to hi, combined as in mix_class_at
function automatic int mix_class_range(time lo, time hi);
  time cands[$];
  int result;
  int outcome;
  time bounds[$];
  time margin;
  margin = time'(MixCaptureClk) * 2 * clk_half + time'(MixCapturePclk) * pclk_full;
  cands.push_back(lo);
  cands.push_back(hi);
  foreach (mix_rst_fall[k]) begin
    bounds.delete();
    bounds.push_back(mix_rst_fall[k]);
    if (mix_rst_rise[k] != MixNever) begin
      bounds.push_back(mix_rst_rise[k]);
      bounds.push_back(mix_rst_rise[k] + 4 * pclk_full);
      bounds.push_back(mix_rst_rise[k] + 4 * clk_half + 7 * pclk_full);
    end
    if (mix_sweep_end[k] != MixNever) begin
      bounds.push_back(mix_sweep_end[k]);
      if (mix_sweep_end[k] > margin) bounds.push_back(mix_sweep_end[k] - margin);
    end
    foreach (bounds[b]) begin
      if (bounds[b] > lo && bounds[b] - 1 <= hi) cands.push_back(bounds[b] - 1);
      if (bounds[b] + 1 >= lo && bounds[b] + 1 <= hi) cands.push_back(bounds[b] + 1);
    end
  end
  result = -1;
  foreach (cands[c]) begin
    outcome = mix_class_at(cands[c]);
    if (result < 0) result = outcome;
    else if (result != outcome) result = 2;
  end
  return result;
endfunction

function automatic int mix_union(int a, int b);
  if (a < 0) return b;
  if (b < 0 || a == b) return a;
  return 2;
endfunction

// ----------------------------------------------------------------------------
// Completing edge after a core reset
// ----------------------------------------------------------------------------
// Edges are counted from the first pclk rise after rst_n falls. Every fall
// lies MixEdgeGap clear of the clock edges, so its count is never in doubt.

// First clk rise after t
function automatic time clk_rise_after(time t);
  if (t < clk_half) return clk_half;
  return clk_half + ((t - clk_half) / (2 * clk_half) + 1) * 2 * clk_half;
endfunction

// Number of the pclk edge at t after a fall at f, 0 for an edge before it
function automatic int mix_edge_number(time f, time t);
  time first;
  first = pclk_rise_after(f);
  if (t < first) return 0;
  return int'((t - first) / pclk_full) + 1;
endfunction

// Earliest completion of an undisturbed access that starts at the pclk edge
// s. The request reaches the core through two clk flops and is
// captured one clk edge later, the acknowledge rises at least one clk cycle
// after the response is loaded, and it passes two pclk flops ahead of the
// PREADY register, which completes the access at the next edge.
function automatic time mix_earliest_done(time s);
  return pclk_rise_after(clk_rise_after(s) + 6 * clk_half) + 3 * pclk_full;
endfunction

// Reset edges near an access, for the report
function automatic string mix_edges(time from, time upto, time origin);
  string text;
  int    first;
  text  = "";
  first = 0;
  foreach (mix_rst_fall[k]) begin
    if (mix_rst_fall[k] <= from) first = k;
  end
  foreach (mix_rst_fall[k]) begin
    if (k >= first && mix_rst_fall[k] <= upto) begin
      text = $sformatf(
          "%s [rst_n falls at %0d ps (cycle %0d, %0d ps from PSEL)",
          text,
          mix_rst_fall[k],
          mix_rst_fall_cycle[k],
          longint'(mix_rst_fall[k]) - longint'(origin)
      );
      if (mix_rst_rise[k] != MixNever) begin
        text = $sformatf(
            "%s, rises at %0d ps (%0d from PSEL)",
            text,
            mix_rst_rise[k],
            longint'(mix_rst_rise[k]) - longint'(origin)
        );
      end
      if (mix_sweep_end[k] != MixNever) begin
        text = $sformatf(
            "%s, sweep ends at %0d ps (%0d from PSEL)",
            text,
            mix_sweep_end[k],
            longint'(mix_sweep_end[k]) - longint'(origin)
        );
      end
      text = {text, "]"};
    end
  end
  foreach (mix_preset_fall[k]) begin
    if (mix_preset_fall[k] <= upto && mix_preset_rise[k] + 40 * pclk_full >= from) begin
      text = $sformatf(
          "%s [presetn falls at %0d ps (%0d from PSEL)",
          text,
          mix_preset_fall[k],
          longint'(mix_preset_fall[k]) - longint'(origin)
      );
      if (mix_preset_rise[k] != MixNever) begin
        text = $sformatf(
            "%s, rises at %0d ps (%0d from PSEL)",
            text,
            mix_preset_rise[k],
            longint'(mix_preset_rise[k]) - longint'(origin)
        );
      end
      text = {text, "]"};
    end
  end
  return text == "" ? " [no reset edges]" : text;
endfunction

// ----------------------------------------------------------------------------
// Transfers
// ----------------------------------------------------------------------------
// The response is sampled 1 ps before each rising edge. With now set the
// caller is at a rising edge and PSEL is driven at once.
task automatic mix_transfer(bit write, logic [15:0] addr, logic [31:0] wdata, bit now);
  int unsigned waited;
  int unsigned resets;
  access_aborted = 1'b0;
  access_err     = 1'b0;
  access_rdata   = '0;
  access_early   = 0;
  if (!now) @(posedge pclk);
  access_psel = $time;
  resets = mix_apb_resets;
  if (apb_abort || presetn_raw !== 1'b1) begin
    access_aborted = 1'b1;
    return;
  end
  mix_flight_write  = write;
  mix_flight_addr   = addr;
  mix_flight_fall   = MixNever;
  mix_transfer_busy = 1'b1;
  apb_req.psel    <= 1'b1;
  apb_req.penable <= 1'b0;
  apb_req.pwrite  <= write;
  apb_req.paddr   <= addr;
  apb_req.pwdata  <= write ? wdata : 32'h0;
  apb_req.pstrb   <= write ? 4'hF : 4'h0;
  apb_req.pprot   <= 3'(seed);
  @(posedge pclk);
  if (apb_abort || resets != mix_apb_resets) begin
    access_aborted = 1'b1;
    mix_transfer_busy = 1'b0;
    return;
  end
  apb_req.penable <= 1'b1;
  waited = 0;
  forever begin
    @(negedge pclk);
    #(pclk_full - pclk_half - 1);
    if (apb_abort || resets != mix_apb_resets) begin
      access_aborted = 1'b1;
      mix_transfer_busy = 1'b0;
      return;
    end
    if (apb_rsp.pready === 1'b1) break;
    if (apb_rsp.pslverr === 1'b1) access_early++;
    waited++;
    if (waited > AccessTimeout) begin
      $display("HANG %s: pwrite %b paddr 0x%04h, PSEL at %0d ps, now %0d ps", mix_context, write,
               addr, access_psel, $time);
      $display("HANG presetn %b raw %b, rst_n %b raw %b, psel %b penable %b pready %b pslverr %b",
               presetn, presetn_raw, rst_n, rst_n_raw, apb_req.psel, apb_req.penable,
               apb_rsp.pready, apb_rsp.pslverr);
      $display("HANG sweep_busy %b copy_busy %b, abort %b%s", sweep_busy[0], copy_busy[0],
               apb_abort, mix_edges(access_psel - 400 * clk_half, $time, access_psel));
      fail($sformatf("access to 0x%04h never completed", addr));
    end
  end
  access_rdata = apb_rsp.prdata;
  access_err   = apb_rsp.pslverr;
  @(posedge pclk);
  apb_req.psel    <= 1'b0;
  apb_req.penable <= 1'b0;
  access_complete   = $time;
  mix_open_until    = $time + 4 * clk_half;
  mix_transfer_busy = 1'b0;
endtask

// Completing edge and response of a transfer that rst_n met after its start
task automatic mix_judge_met(bit write, logic [15:0] addr, string what, string outcome, int met,
                             int core_class, int first_edge, int done_edge);
  logic [31:0] seen;
  bit          matched;
  if (mix_rst_fall_ready[met]) begin
    if (done_edge != 1 || access_err != mix_rst_fall_err[met] ||
        (!write && !access_err && access_rdata != mix_rst_fall_rdata[met])) begin
      mix_report($sformatf(
                 "%s%s: expected PSLVERR %0d PRDATA 0x%08h at pclk edge 1, seen PSLVERR %0d PRDATA 0x%08h at edge %0d",
                 what,
                 outcome,
                 mix_rst_fall_err[met],
                 mix_rst_fall_rdata[met],
                 access_err,
                 access_rdata,
                 done_edge
                 ));
    end
  end else if (!access_err && (done_edge < first_edge || done_edge > 4)) begin
    mix_report($sformatf(
               "%s%s: expected PSLVERR 0 only at pclk edges %0d to 4, seen it at edge %0d",
               what,
               outcome,
               first_edge,
               done_edge
               ));
  end else if (access_err && done_edge < 4 && core_class == 0) begin
    mix_report(
        $sformatf(
        "%s%s: expected PSLVERR from pclk edge 4 on, seen it at edge %0d", what, outcome, done_edge
        ));
  end

  // read data of the whole response, as the registers held when rst_n fell
  if (write || access_err || mix_flight_fall != mix_rst_fall[met]) return;
  seen = access_rdata;
  if (addr == RegStatus) seen[1] = 1'b0;
  matched = 1'b0;
  foreach (mix_flight_values[i]) begin
    if (seen == mix_flight_values[i]) matched = 1'b1;
  end
  if (!matched) begin
    mix_report($sformatf(
               "%s%s: expected PRDATA 0x%08h as read before rst_n fell, seen 0x%08h",
               what,
               outcome,
               mix_flight_values[0],
               seen
               ));
  end
endtask

// Check of the last transfer
task automatic mix_judge(bit write, logic [15:0] addr, logic [31:0] wdata, string label);
  time          see;
  time          hi;
  time          slack;
  int           need;
  bit           decode_err;
  bit           touched;
  bit           before_fall;
  logic  [31:0] exp_rdata;
  logic  [31:0] seen;
  string        what;
  string        edges;
  string        outcome;
  string        when;
  int           met;
  int           core_class;
  int           after_class;
  int           met_class;
  int           first_edge;
  int           done_edge;
  bit           exact;
  time          fall;

  mix_accesses++;
  see = access_psel + pclk_full;
  if (write) what = $sformatf("%s write of 0x%04h data 0x%08h", label, addr, wdata);
  else what = $sformatf("%s read of 0x%04h", label, addr);
  what =
      $sformatf("%s, PSEL at %0d ps (cycle %0d)", what, access_psel, access_psel / (2 * clk_half));

  // Abandoned access. A write can still land when presetn fell after the
  // bridge sampled PSEL.
  if (access_aborted) begin
    mix_abandoned++;
    if (write && mix_preset_fall.size() > 0) begin
      fall = mix_preset_fall[mix_preset_fall.size()-1];
      if (fall > see && !ref_access(write, addr, wdata, 4'hF, exp_rdata, 1'b0)) begin
        mix_add_pending(addr, wdata);
      end
    end
    return;
  end

  // The bridge can start late after a recent completion or APB reset, so
  // the start is only known to lie between see and hi.
  slack = pclk_full;
  if (see < mix_last_done + 30 * pclk_full + 20 * clk_half) slack = 30 * pclk_full + 20 * clk_half;
  if (mix_preset_rise.size() > 0) begin
    time pr;
    pr = mix_preset_rise[mix_preset_rise.size()-1];
    if (pr == MixNever || pr + 30 * pclk_full + 200 * clk_half >= see)
      slack = 30 * pclk_full + 200 * clk_half;
  end
  hi = see + slack;
  if (hi + pclk_full > access_complete) begin
    hi = access_complete > pclk_full ? access_complete - pclk_full : see;
  end
  if (hi < see) hi = see;

  decode_err = ref_access(write, addr, wdata, 4'hF, exp_rdata, 1'b0);

  // First rst_n fall after the earliest start. A start before it is judged
  // by the number of its completing edge after the fall, a start after it
  // by the reset and sweep edges at the start.
  met = -1;
  foreach (mix_rst_fall[k]) begin
    if (met < 0 && mix_rst_fall[k] > see && mix_rst_fall[k] < access_complete) met = k;
  end
  core_class  = -1;
  after_class = -1;
  met_class   = -1;
  first_edge  = 0;
  done_edge   = 0;
  exact       = 1'b0;
  outcome     = "";
  if (met < 0) begin
    need = mix_class_range(see, hi);
  end else begin
    // PREADY high as rst_n falls was registered before the fall, so the
    // access had started and undisturbed it completes at the next edge.
    fall       = mix_rst_fall[met];
    exact      = mix_rst_fall_ready[met];
    core_class = mix_class_range(see, hi < fall ? hi : fall - 1);
    if (hi > fall && !exact) after_class = mix_class_range(fall + 1, hi);
    done_edge = mix_edge_number(fall, access_complete);
    if (exact) begin
      first_edge = 1;
      met_class  = core_class;
    end else begin
      first_edge = mix_edge_number(fall, mix_earliest_done(see));
      if (first_edge < 2) first_edge = 2;
      met_class = first_edge >= 5 || core_class == 1 ? 1 : 2;
    end
    need = mix_union(met_class, after_class);
    if (exact) when = $sformatf("%0d (PREADY high as rst_n fell)", first_edge);
    else when = $sformatf("%0d at the earliest", first_edge);
    outcome = $sformatf(
        " [rst_n fell at %0d ps, completion at pclk edge %0d after it, undisturbed completing edge %s]",
        fall,
        done_edge,
        when
    );
  end
  if (decode_err) need = 1;

  // strictly judged cases
  if (met >= 0 && !decode_err) begin
    if (need == 0 && exact) mix_met_whole++;
    else if (need == 1 && !exact && first_edge >= 5 && core_class != 1) mix_met_err++;
    else if (need == 2) mix_met_either++;
    else mix_met_other++;
    if (!access_err) mix_met_ok_seen++;
  end

  mix_need[need]++;
  if (access_err) mix_need_err[need]++;
  edges = mix_edges(access_psel - 400 * clk_half, access_complete, access_psel);
  what = $sformatf(
      "%s, completed at %0d ps (%0d ps from PSEL)",
      what,
      access_complete,
      access_complete - access_psel
  );
  what = $sformatf(
      "%s, previous access completed at %0d ps with PSLVERR %0d%s",
      what,
      mix_last_done,
      mix_last_err,
      edges
  );

  if (need == 1 && !access_err) begin
    mix_report({what, outcome, ": expected PSLVERR 1, seen PSLVERR 0"});
  end else if (need == 0 && access_err) begin
    mix_report({what, outcome, ": expected PSLVERR 0, seen PSLVERR 1"});
  end else if (met >= 0 && after_class < 0 && !decode_err) begin
    mix_judge_met(write, addr, what, outcome, met, core_class, first_edge, done_edge);
  end
  if (access_err && access_rdata != 32'h0) begin
    mix_report($sformatf("%s: PSLVERR with PRDATA 0x%08h, expected 0", what, access_rdata));
  end

  // PSLVERR only with PREADY
  if (access_early > 0) begin
    mix_report($sformatf("%s: PSLVERR high with PREADY low in %0d cycles", what, access_early));
  end

  // completion bounds after rst_n falls
  begin
    bit    settling;
    bit    preset_recent;
    string note;
    string late;
    settling = mix_last_err && see < mix_last_done + 24 * pclk_full + 16 * clk_half;
    preset_recent = 1'b0;
    if (mix_preset_rise.size() > 0) begin
      time pr;
      pr = mix_preset_rise[mix_preset_rise.size()-1];
      preset_recent = pr == MixNever || pr + 30 * pclk_full + 200 * clk_half >= see;
    end
    note = "";
    if (hi != see + pclk_full) note = " (bridge idle at PSEL not certain)";
    foreach (mix_rst_fall[k]) begin
      time f;
      time bound;
      f = mix_rst_fall[k];
      if (f > see && f < access_complete && !settling && !preset_recent) begin
        bound = latest(pclk_rise_after(f) + 4 * pclk_full, access_psel + 2 * pclk_full);
        mix_bound_checked++;
        if (access_complete > bound) begin
          late = $sformatf(
              "expected completion by %0d ps (%s), seen %0d ps%s",
              bound,
              "fifth pclk edge after rst_n fell, or the first access phase after it",
              access_complete,
              note
          );
          mix_report({what, ": ", late});
        end
      end
      if (f + 4 * pclk_full <= see && !settling && !preset_recent &&
          (mix_rst_rise[k] == MixNever || mix_rst_rise[k] > see + 2 * pclk_full)) begin
        mix_phase_checked++;
        if (access_complete > access_psel + 2 * pclk_full) begin
          late = $sformatf(
              "%s, expected completion in the first access phase at %0d ps, seen %0d ps%s",
              "started with the core in reset and the core-lost flag seen",
              access_psel + 2 * pclk_full,
              access_complete,
              note
          );
          mix_report({what, ": ", late});
        end
      end
    end
  end

  // effect on the model
  touched     = 1'b0;
  before_fall = 1'b1;
  foreach (mix_rst_fall[k]) begin
    if (mix_rst_fall[k] <= access_complete &&
        (mix_rst_rise[k] == MixNever || mix_rst_rise[k] >= see)) begin
      touched = 1'b1;
      if (mix_rst_fall[k] <= hi) before_fall = 1'b0;
    end
  end
  if (!access_err && !decode_err) begin
    if (write) begin
      if (!touched) mix_apply(addr, wdata);
      else if (!before_fall) mix_add_pending(addr, wdata);
    end else if (!touched) begin
      bit matched;
      seen = access_rdata;
      if (addr == RegStatus) seen[1] = 1'b0;
      matched = seen == exp_rdata;
      foreach (mix_pending[i]) begin
        if (mix_pending[i].addr == addr && seen == mix_pending[i].value) begin
          if (!matched) mix_pending_landed++;
          matched = 1'b1;
        end
      end
      if (!matched) begin
        string alts;
        alts = "";
        foreach (mix_pending[i]) begin
          if (mix_pending[i].addr == addr) begin
            alts = $sformatf("%s or 0x%08h", alts, mix_pending[i].value);
          end
        end
        mix_report($sformatf(
                   "%s: expected PRDATA 0x%08h%s, seen 0x%08h", what, exp_rdata, alts, seen));
      end else if (seen == exp_rdata) begin
        foreach (mix_pending[i]) begin
          if (mix_pending[i].addr == addr && mix_pending[i].value != seen) mix_pending_lost++;
        end
      end
      if (addr == RegStatus) ref_active = seen[2];
      else if (addr != RegId && addr != RegConfig && addr != RegBuild) begin
        logic [31:0] unused;
        void'(ref_access(1'b1, addr, seen, 4'hF, unused, 1'b1));
      end
      mix_drop_pending(addr);
    end
  end
  mix_last_done = access_complete;
  mix_last_err  = access_err;
  // the first access completed after an APB reset closes its window
  if (mix_abandon_open && presetn === 1'b1) mix_abandon_open = 1'b0;
endtask

task automatic mix_do(bit write, logic [15:0] addr, logic [31:0] wdata, bit now, string label);
  mix_transfer(write, addr, wdata, now);
  mix_judge(write, addr, wdata, label);
endtask

task automatic mix_random_do(bit now, string label);
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
  mix_random_access(write, addr, data);
  mix_do(write, addr, data, now, label);
endtask

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
// Core reset at t, held for hold falling clk edges
task automatic mix_core_reset(time t, int hold, int sweep);
  mix_core_busy = 1'b1;
  if (t <= $time) t = mix_off_edges($time + 1);
  #(t - $time - 1);
  mix_before_ready = apb_rsp.pready === 1'b1 && apb_req.psel === 1'b1 && apb_req.penable === 1'b1;
  mix_before_err   = apb_rsp.pslverr === 1'b1;
  mix_before_rdata = apb_rsp.prdata;
  mix_before_time  = $time;
  #1;
  if (rst_n_raw == 1'b0) begin
    mix_core_busy = 1'b0;
    return;
  end
  sweep_length = sweep;
  mix_core_resets++;
  rst_n_raw = 1'b0;
  repeat (hold) @(negedge clk);
  rst_n_raw = 1'b1;
  mix_core_busy = 1'b0;
endtask

// Core reset in the pclk cycle in which PREADY is high, or none when the
// transfer ends without it
task automatic mix_core_reset_at_ready(time t_psel);
  time t;
  #(t_psel - $time);
  forever begin
    @(posedge pclk);
    #1;
    if (!mix_transfer_busy) return;
    if (apb_rsp.pready === 1'b1 && apb_req.penable === 1'b1) break;
  end
  t = mix_off_edges($time + time'(64'($urandom) % 64'(pclk_full - 4 * MixEdgeGap)));
  mix_core_reset(t, mix_hold(), mix_sweep());
endtask

// APB reset at t, held for hold falling pclk edges. The master drops PSEL
// at once, as a master reset by presetn would.
task automatic mix_apb_reset(time t, int hold);
  mix_apb_busy = 1'b1;
  if (t <= $time) t = mix_off_edges($time + 1);
  #(t - $time);
  mix_apb_resets++;
  if (mix_transfer_busy) mix_abandon_open = 1'b1;
  presetn_raw       = 1'b0;
  apb_abort         = 1'b1;
  apb_req           = '0;
  mix_transfer_busy = 1'b0;
  repeat (hold) @(negedge pclk);
  presetn_raw = 1'b1;
  apb_abort = 1'b0;
  mix_apb_busy = 1'b0;
endtask

// Access B after an APB reset. Variant 0 drives PSEL before the synchronized
// release, 1 in the first pclk cycle after it and 2 one cycle later.
task automatic mix_after_preset(int variant, string label);
  wait (!mix_apb_busy);
  if (variant == 0) begin
    mix_random_do(1'b0, label);
  end else begin
    if (presetn !== 1'b1) begin
      @(posedge presetn);
      mix_first_preset++;
    end
    mix_random_do(variant == 2 ? 1'b0 : 1'b1, label);
  end
endtask

function automatic int mix_sweep();
  return draw(0, 1) == 1 ? draw(3, 5) : int'(SweepCycles);
endfunction

function automatic int mix_hold();
  return draw(0, 4) == 0 ? draw(10, 80) : draw(1, 6);
endfunction

task automatic mix_wait_free();
  wait (!mix_core_busy && !mix_apb_busy);
  while (rst_n !== 1'b1 || sweep_busy[0] !== 1'b0 || presetn !== 1'b1) @(posedge clk);
  repeat (4) @(posedge clk);
  repeat (12) @(posedge pclk);
endtask

task automatic mix_compare_outputs();
  bit bad;
  bad = 1'b0;
  if (own.own_group != ref_own[9:0] || own.own_router != ref_own[20:16]) bad = 1'b1;
  for (int p = 0; p < P; p++) begin
    if (port_cfg[p].role != role_e'(ref_port_cfg[p][1:0]) ||
        port_cfg[p].allowance != ref_port_cfg[p][24:16] ||
        port_cfg[p].far_group != ref_port_far[p][9:0]) begin
      bad = 1'b1;
    end
  end
  for (int f = 0; f < int'(NumSettingFields); f++) begin
    setting_fld_e field_id;
    field_id = setting_fld_e'(f);
    if (output_field(field_id) !== field_of(field_id, ref_setting[field_register(field_id)])) begin
      bad = 1'b1;
    end
  end
  if (32'(err_cfg.irq_enable) != ref_irq_enable || err_cfg.wd_limit != ref_wd_cfg[7:0] ||
      err_cfg.wd_shift != ref_wd_cfg[12:8]) begin
    bad = 1'b1;
  end
  for (int r = 0; r < int'(MarkSets); r++) begin
    if (mark_cfg[r].kmin !== ref_mark_k[r][7:0] || mark_cfg[r].kmax !== ref_mark_k[r][15:8] ||
        mark_cfg[r].enable !== ref_mark_k[r][31] ||
        mark_cfg[r].slope !== ref_mark_slope[r][15:0]) begin
      bad = 1'b1;
    end
  end
  if (bad) mix_report("register outputs differ from the registers read back");
endtask

task automatic mix_readback();
  mix_wait_free();
  mix_kind_count[5]++;
  foreach (mix_regs[i]) begin
    if (mix_regs[i] != RegSwap) mix_do(1'b0, mix_regs[i], 32'h0, 1'b0, "read-back");
  end
  mix_do(1'b0, RegStatus, 32'h0, 1'b0, "read-back");
  if (mix_pending.size() != 0) begin
    mix_report($sformatf("%0d alternatives left after the read-back", mix_pending.size()));
  end
  mix_pending.delete();
  mix_compare_outputs();
endtask

// ----------------------------------------------------------------------------
// Case kinds
// ----------------------------------------------------------------------------
// Both resets at random offsets from the PSEL of access A. B follows the APB
// reset release and C reads the register of A.
task automatic mix_case_dual(int n);
  bit            write;
  logic   [15:0] addr;
  logic   [31:0] data;
  time           t_psel;
  longint        dr;
  longint        dp;
  longint        span;
  int            variant;
  bit            use_core;
  bit            use_apb;
  bit            at_ready;
  string         apb_when;
  string         core_when;
  mix_kind_count[0]++;
  mix_random_access(write, addr, data);
  span = longint'(mix_write_time + 6 * pclk_full);
  dr = longint'(64'($urandom) % 64'(span)) - longint'(3 * pclk_full);
  dp = longint'(64'($urandom) % 64'(span)) - longint'(3 * pclk_full);
  use_core = draw(0, 5) != 0;
  use_apb = draw(0, 5) != 0;
  variant = draw(0, 2);
  at_ready = use_core && draw(0, 3) == 0;
  t_psel = pclk_rise_after($time + 8 * pclk_full + 8 * clk_half);
  apb_when = $sformatf("presetn %0d ps", use_apb ? dp : 0);
  core_when = $sformatf("rst_n %0d ps from PSEL of A", use_core ? dr : 0);
  if (at_ready) begin
    if (use_apb) apb_when = "presetn after A";
    core_when = "rst_n in the PREADY cycle of A";
  end
  mix_context = $sformatf("case %0d (%s), %s and %s", n, MixKindNames[0], apb_when, core_when);
  fork
    begin
      #(t_psel - pclk_half - $time);
      mix_transfer(write, addr, data, 1'b0);
      mix_judge(write, addr, data, "access A,");
    end
    if (at_ready) begin
      mix_core_reset_at_ready(t_psel);
    end else if (use_core) begin
      mix_core_reset(mix_off_edges(time'(longint'(t_psel) + dr)), mix_hold(), mix_sweep());
    end
    if (use_apb && at_ready) begin
      #(t_psel + pclk_full - $time);
      wait (!mix_transfer_busy);
      mix_apb_reset(mix_off_edges($time + time'(64'($urandom) % 64'(3 * pclk_full))), draw(1, 6));
    end else if (use_apb) begin
      mix_apb_reset(mix_off_edges(time'(longint'(t_psel) + dp)), draw(1, 6));
    end
  join
  if (use_apb) begin
    wait (!mix_transfer_busy);
    mix_after_preset(variant, "access B after presetn,");
  end
  mix_do(1'b0, addr[1:0] == 0 && addr != RegSwap ? addr : RegStatus, 32'h0, 1'b1, "access C,");
endtask

// APB reset inside a core reset, with or without access A
task automatic mix_case_apb_in_core(int n);
  time t_fall;
  int  hold;
  int  sweep;
  int  variant;
  int  pre_hold;
  bit  with_a;
  bit  past_sweep;
  mix_kind_count[1]++;
  hold    = draw(6, 80);
  sweep   = mix_sweep();
  variant = draw(0, 2);
  with_a  = draw(0, 1) == 1;
  past_sweep   = draw(0, 2) == 0;
  // presetn released after the sweep, or a pulse inside the core reset
  if (past_sweep) begin
    pre_hold = draw(0, 1) == 1 ? draw(0, 20) : draw(100, 2000);
    pre_hold += int'(((time'(hold) + time'(sweep) + 8) * 2 * clk_half) / pclk_full);
  end else begin
    pre_hold = draw(0, 3) == 0 ? draw(10, 60) : draw(1, 6);
  end
  t_fall = mix_off_edges($time + 6 * pclk_full);
  mix_context =
      $sformatf("case %0d (%s), presetn held %0d pclk cycles", n, MixKindNames[1], pre_hold);
  if (past_sweep) mix_context = {mix_context, " past the sweep"};
  fork
    mix_core_reset(t_fall, hold, sweep);
    begin
      time t_pre;
      t_pre =
          mix_off_edges(t_fall + time'(64'($urandom) % 64'(hold * 2 * clk_half + 4 * pclk_full)));
      if (past_sweep) t_pre = mix_off_edges(t_fall + time'(64'($urandom) % 64'(hold * clk_half)));
      if (past_sweep && draw(0, 1) == 1) begin
        // presetn first, as at power-up
        t_pre  = mix_off_edges(t_fall - time'(draw(1, 10)) * pclk_full);
        with_a = 1'b0;
      end
      if (with_a) begin
        #((t_fall + (t_pre - t_fall) / 2) - $time);
        fork
          mix_random_do(1'b0, "access A,");
          mix_apb_reset(t_pre, pre_hold);
        join
      end else begin
        mix_apb_reset(t_pre, pre_hold);
      end
      wait (!mix_transfer_busy);
      mix_after_preset(variant, "access B after presetn,");
      if (past_sweep) begin
        mix_past_total[variant]++;
        if (access_err) mix_past_err[variant]++;
        if (t_pre < t_fall) mix_past_first++;
        if (t_pre < t_fall && access_err) mix_past_first_err++;
      end
      mix_random_do(1'b1, "access C back to back,");
    end
  join
endtask

// Accesses at the end of the sweep and in the first cycle after it
task automatic mix_case_after_sweep(int n);
  int sweep;
  int variant;
  int lead;
  mix_kind_count[2]++;
  sweep   = mix_sweep();
  variant = draw(0, 3);
  lead    = draw(0, 30);
  mix_context = $sformatf("case %0d (%s), variant %0d", n, MixKindNames[2], variant);
  if (variant == 3) begin
    // the bridge idle, the core-lost flag seen and the core still in reset
    fork
      mix_core_reset(mix_off_edges($time + 3 * pclk_full),
                     int'((40 * pclk_full) / (2 * clk_half)) + 30, sweep);
      begin
        repeat (36) @(posedge pclk);
        mix_random_do(1'b0, "access A inside the core reset,");
        mix_random_do(1'b1, "access B back to back,");
      end
    join
    return;
  end
  mix_core_reset(mix_off_edges($time + 3 * pclk_full), draw(1, 6), sweep);
  @(posedge rst_n);
  case (variant)
    0: begin
      // the first pclk cycle after the release
      @(posedge pclk);
      mix_first_release++;
      mix_random_do(1'b1, "access A in the first pclk cycle after rst_n rose,");
      mix_random_do(1'b1, "access B back to back,");
    end
    1: begin
      // A ends near the sweep end, B back to back
      if (sweep > lead) repeat (sweep - lead) @(posedge clk);
      mix_random_do(1'b0, "access A near the end of the sweep,");
      mix_random_do(1'b1, "access B back to back,");
      mix_random_do(1'b1, "access C back to back,");
    end
    default: begin
      if (sweep_busy[0] !== 1'b0) @(negedge sweep_busy[0]);
      @(posedge pclk);
      mix_first_sweep++;
      mix_random_do(1'b1, "access A in the first pclk cycle after the sweep,");
      mix_random_do(1'b1, "access B back to back,");
    end
  endcase
endtask

// Write presented while presetn is asserted, never accepted
task automatic mix_case_held(int n);
  bit          write;
  logic [15:0] addr;
  logic [31:0] data;
  int          hold;
  mix_kind_count[3]++;
  mix_held++;
  do mix_random_access(write, addr, data); while (!write);
  hold = draw(4, 12);
  mix_context = $sformatf("case %0d (%s), write 0x%08h to 0x%04h", n, MixKindNames[3], data, addr);
  @(negedge pclk);
  presetn_raw = 1'b0;
  mix_apb_resets++;
  @(posedge pclk);
  apb_req.psel    <= 1'b1;
  apb_req.penable <= 1'b0;
  apb_req.pwrite  <= 1'b1;
  apb_req.paddr   <= addr;
  apb_req.pwdata  <= data;
  apb_req.pstrb   <= 4'hF;
  @(posedge pclk);
  apb_req.penable <= 1'b1;
  repeat (hold) @(negedge pclk);
  apb_req = '0;
  presetn_raw = 1'b1;
  mix_after_preset(draw(0, 2), "access B after presetn,");
  mix_do(1'b0, addr == RegSwap ? RegStatus : addr, 32'h0, 1'b1, "access C,");
endtask

// Access stream, each access hit by a core or APB reset at random
task automatic mix_case_stream(int n);
  int count;
  mix_kind_count[4]++;
  count = draw(6, 16);
  mix_context = $sformatf("case %0d (%s)", n, MixKindNames[4]);
  for (int i = 0; i < count; i++) begin
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    bit          hit_core;
    bit          hit_apb;
    time         t_psel;
    mix_random_access(write, addr, data);
    hit_core = draw(0, 3) == 0 && !mix_core_busy;
    hit_apb  = draw(0, 11) == 0 && !mix_apb_busy;
    repeat (draw(0, 1) == 0 ? 0 : draw(1, 10)) @(posedge pclk);
    t_psel = pclk_rise_after($time);
    fork
      begin
        wait (!mix_apb_busy);
        mix_do(write, addr, data, 1'b0, $sformatf("access %0d,", i));
      end
      if (hit_core) begin
        longint d;
        d = longint'(draw(-4, 30)) * longint'(2 * clk_half) +
            longint'(64'($urandom) % 64'(2 * clk_half));
        mix_core_reset(mix_off_edges(time'(longint'(t_psel) + d)), mix_hold(), mix_sweep());
      end
      if (hit_apb) begin
        time t_pre;
        t_pre = mix_off_edges(t_psel + time'(64'($urandom) % 64'(mix_write_time + 2 * pclk_full)));
        mix_apb_reset(t_pre, draw(1, 6));
      end
    join
  end
endtask

// ----------------------------------------------------------------------------
// Test
// ----------------------------------------------------------------------------
task automatic test_reset_mix();
  int cases;
  if (!$value$plusargs("cases=%d", cases)) cases = 200;
  writable_regs(mix_regs);
  mix_regs.push_back(RegSwap);
  foreach (mix_kind_count[k]) begin
    mix_kind_count[k] = 0;
  end
  foreach (mix_past_total[k]) begin
    mix_past_total[k] = 0;
    mix_past_err[k]   = 0;
  end
  foreach (mix_need[k]) begin
    mix_need[k] = 0;
    mix_need_err[k] = 0;
  end

  // undisturbed write time and the reset values of the outputs
  mix_reset_hash = mix_outputs_hash();
  mix_hash_last = mix_reset_hash;
  mix_was_in_reset = 1'b0;
  mix_running = 1'b1;
  mix_context = "setup";
  @(posedge pclk);
  mix_do(1'b1, RegOwn, 32'h0001_0003, 1'b0, "setup");
  mix_write_time = access_complete - access_psel;
  $display("NOTE undisturbed write completes %0d ps after PSEL", mix_write_time);
  foreach (mix_regs[i]) begin
    if (mix_regs[i] != RegSwap) mix_do(1'b1, mix_regs[i], $urandom, 1'b0, "setup");
  end
  mix_readback();

  for (int n = 1; n <= cases; n++) begin
    int kind;
    kind = draw(0, 9);
    case (kind)
      0, 1, 2: mix_case_dual(n);
      3, 4:    mix_case_apb_in_core(n);
      5, 6:    mix_case_after_sweep(n);
      7:       mix_case_held(n);
      default: mix_case_stream(n);
    endcase
    mix_context = $sformatf("case %0d read-back", n);
    mix_readback();
  end
  mix_running = 1'b0;

  for (int k = 0; k < 6; k++) begin
    $display("NOTE %0d cases: %s", mix_kind_count[k], MixKindNames[k]);
  end
  $display(
      "NOTE %0d accesses, %0d core resets, %0d APB resets, %0d abandoned accesses, %0d held in presetn",
      mix_accesses, mix_core_resets, mix_apb_resets, mix_abandoned, mix_held);
  $display(
      "NOTE completed accesses: %0d needed OKAY (%0d PSLVERR), %0d needed PSLVERR (%0d PSLVERR), %0d either (%0d PSLVERR)",
      mix_need[0], mix_need_err[0], mix_need[1], mix_need_err[1], mix_need[2], mix_need_err[2]);
  $display("NOTE %0d writes left two values, %0d read back as applied, %0d as not applied",
           mix_pending_made, mix_pending_landed, mix_pending_lost);
  $display(
      "NOTE %0d completions checked against the bound after rst_n fell, %0d against the first access phase",
      mix_bound_checked, mix_phase_checked);
  $display(
      "NOTE first-cycle accesses: %0d after presetn rose, %0d after rst_n rose, %0d after the sweep ended",
      mix_first_preset, mix_first_release, mix_first_sweep);
  for (int k = 0; k < 3; k++) begin
    $display("NOTE presetn released after the sweep, B variant %0d: %0d cases, %0d B with PSLVERR",
             k, mix_past_total[k], mix_past_err[k]);
  end
  $display("NOTE of them presetn asserted before rst_n: %0d cases, %0d B with PSLVERR",
           mix_past_first, mix_past_first_err);
  $display(
      "NOTE rst_n fell after the start: %0d needed the whole response, %0d PSLVERR, %0d either, %0d other (%0d PSLVERR 0 seen)",
      mix_met_whole, mix_met_err, mix_met_either, mix_met_other, mix_met_ok_seen);
  if (case_count != 0) begin
    fail($sformatf("%0d failed checks in %0d cases, the first: %s", case_count, cases, first_case));
  end
  if (mix_met_whole == 0 || mix_met_err == 0) begin
    fail($sformatf(
         "rst_n fell after the start of %0d accesses that needed the whole response and %0d that needed PSLVERR, expected some of each",
         mix_met_whole,
         mix_met_err
         ));
  end
endtask
/* verilator lint_on ZERODLY */
