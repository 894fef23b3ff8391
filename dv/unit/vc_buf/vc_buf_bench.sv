// ============================================================================
// vc_buf_bench.sv : traffic and model for one elh_vc_buf depth
// ============================================================================

module vc_buf_bench #(
    parameter int unsigned Depth      = 16,
    parameter int unsigned ListsPerVc = 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  string       test_name,
    input  int unsigned seed,
    output logic        done_o
);

  localparam int unsigned NumVcs = 8;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SharedDepth = Depth - NumVcs;
  localparam int unsigned ListW = ListsPerVc > 1 ? $clog2(ListsPerVc) : 1;
  localparam int unsigned NumLists = NumVcs * ListsPerVc;

  typedef struct packed {
    logic [2:0]       vc;
    logic [ListW-1:0] list;
    logic             open;
    logic             close;
    logic [31:0]      serial;
    logic [63:0]      payload;
  } word_t;

  // The serial number is kept in both halves, so a read of the wrong entry
  // shows in either
  typedef struct packed {
    logic [2:0]       vc;
    logic [ListW-1:0] list;
    logic [31:0]      serial;
  } meta_t;

  typedef struct packed {
    logic [31:0] serial;
    logic [63:0] payload;
  } data_t;

  // --------------------------------------------------------------------------
  // DUT and credit mirror
  // --------------------------------------------------------------------------
  logic                 gate_en = 1'b1;
  logic                 early = 1'b0;
  logic                 wr_valid = 1'b0;
  logic  [         2:0] wr_vc = '0;
  logic  [   ListW-1:0] wr_list = '0;
  word_t                wr_data = '0;
  logic                 rd_valid = 1'b0;
  logic  [         2:0] rd_vc = '0;
  logic  [   ListW-1:0] rd_list = '0;
  logic  [         2:0] rd_data_vc = '0;
  logic  [   ListW-1:0] rd_data_list = '0;
  data_t                rd_data;
  logic  [NumLists-1:0] head_valid;
  logic  [NumLists-1:0] head_open;
  meta_t                head_meta         [NumLists];
  logic  [         2:0] next_vc = '0;
  logic  [   ListW-1:0] next_list = '0;
  logic                 next_valid;
  logic                 next_open;
  meta_t                next_meta;
  logic  [    CntW-1:0] count             [  NumVcs];
  logic                 empty;
  logic                 clk_on;

  logic  [  NumVcs-1:0] ok;
  logic  [    CntW-1:0] occupancy         [  NumVcs];
  logic  [    CntW-1:0] total;

  elh_vc_buf #(
      .Depth     (Depth),
      .NumVcs    (NumVcs),
      .ListsPerVc(ListsPerVc),
      .meta_t    (meta_t),
      .data_t    (data_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate_en_i     (gate_en),
      .early_i       (early),
      .wr_valid_i    (wr_valid),
      .wr_vc_i       (wr_vc),
      .wr_list_i     (wr_list),
      .wr_open_i     (wr_data.open),
      .wr_close_i    (wr_data.close),
      .wr_meta_i     ('{vc: wr_data.vc, list: wr_data.list, serial: wr_data.serial}),
      .wr_data_i     ('{serial: wr_data.serial, payload: wr_data.payload}),
      .rd_valid_i    (rd_valid),
      .rd_vc_i       (rd_vc),
      .rd_list_i     (rd_list),
      .rd_data_vc_i  (rd_data_vc),
      .rd_data_list_i(rd_data_list),
      .rd_data_o     (rd_data),
      .next_vc_i     (next_vc),
      .next_list_i   (next_list),
      .next_valid_o  (next_valid),
      .next_open_o   (next_open),
      .next_meta_o   (next_meta),
      .head_valid_o  (head_valid),
      .head_open_o   (head_open),
      .head_meta_o   (head_meta),
      .count_o       (count),
      .empty_o       (empty),
      .clk_on_o      (clk_on)
  );

  elh_credit_mirror #(
      .Depth (Depth),
      .NumVcs(NumVcs)
  ) u_mirror (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (wr_valid),
      .take_vc_i  (wr_vc),
      .free_i     (rd_valid),
      .free_vc_i  (rd_vc),
      .ok_o       (ok),
      .occupancy_o(occupancy),
      .total_o    (total)
  );

  // --------------------------------------------------------------------------
  // Model
  // --------------------------------------------------------------------------
  // One queue per list, and per VC the serial number of the marked first
  // flit of its open packet
  word_t       queue              [NumLists] [$];
  bit          mark_valid         [  NumVcs];
  int unsigned mark_serial        [  NumVcs];
  int unsigned serial = 0;
  int unsigned writes = 0;
  int unsigned reads = 0;
  int unsigned same_list_both = 0;
  int unsigned full_cycles = 0;
  int unsigned refused = 0;
  int unsigned open_heads = 0;
  int unsigned open_nexts = 0;

  function automatic int unsigned list_of(int vc, int list);
    return vc * ListsPerVc + list;
  endfunction

  function automatic int unsigned vc_total(int vc);
    int unsigned sum = 0;
    for (int n = 0; n < ListsPerVc; n++) sum += queue[list_of(vc, n)].size();
    return sum;
  endfunction

  function automatic int unsigned model_total();
    int unsigned sum = 0;
    for (int v = 0; v < NumVcs; v++) sum += vc_total(v);
    return sum;
  endfunction

  // The credit rule: a VC with no entry may always take one, others only
  // while the shared part has room
  function automatic bit model_ok(int vc);
    int unsigned shared_used = 0;
    for (int v = 0; v < NumVcs; v++) if (vc_total(v) > 1) shared_used += vc_total(v) - 1;
    return vc_total(vc) == 0 || shared_used < SharedDepth;
  endfunction

  function automatic bit marked(word_t word);
    return mark_valid[word.vc] && mark_serial[word.vc] == word.serial;
  endfunction

  task automatic fail(string reason);
    $display("FAIL %s: depth %0d, %0d lists per VC: %s", test_name, Depth, ListsPerVc, reason);
    $fatal(1);
  endtask

  // Compares the registered state with the model, after the falling edge.
  // The read port and the second-flit port are each pointed at one random
  // list.
  int unsigned data_reads = 0;
  int unsigned next_reads = 0;

  task automatic check_state();
    int unsigned sum = model_total();
    int          listed              [$];
    int          l;
    for (l = 0; l < NumLists; l++) begin
      if (head_valid[l] !== (queue[l].size() != 0))
        fail($sformatf("head_valid[%0d]=%0b", l, head_valid[l]));
      if (queue[l].size() != 0) begin
        if (head_meta[l].vc !== queue[l][0].vc || head_meta[l].list !== queue[l][0].list ||
            head_meta[l].serial !== queue[l][0].serial) begin
          fail($sformatf(
               "list %0d head serial %0d, expected %0d", l, head_meta[l].serial, queue[l][0].serial
               ));
        end
        if (head_open[l] !== marked(queue[l][0])) begin
          fail($sformatf("head_open[%0d]=%0b", l, head_open[l]));
        end
        open_heads += 32'(head_open[l]);
        listed.push_back(l);
      end else if (head_open[l] !== 1'b0) begin
        fail($sformatf("head_open[%0d] set on an empty list", l));
      end
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (32'(count[v]) != vc_total(v)) fail($sformatf("count[%0d]=%0d", v, count[v]));
      if (32'(occupancy[v]) != vc_total(v))
        fail($sformatf("mirror occupancy[%0d]=%0d", v, occupancy[v]));
      if (ok[v] !== model_ok(v)) fail($sformatf("mirror ok[%0d]=%0b", v, ok[v]));
    end

    // Second flit of a random list, often one that has one
    l = $urandom_range(NumLists - 1);
    if ($urandom_range(1) == 0) begin
      for (int n = 0; n < NumLists; n++) begin
        if (queue[(l+n)%NumLists].size() > 1) begin
          l = (l + n) % NumLists;
          break;
        end
      end
    end
    next_vc   = 3'(l / ListsPerVc);
    next_list = ListW'(l % ListsPerVc);
    #1;
    if (next_valid !== (queue[l].size() > 1)) fail($sformatf("list %0d next_valid_o", l));
    if (queue[l].size() > 1) begin
      if (next_meta.vc !== queue[l][1].vc || next_meta.serial !== queue[l][1].serial) begin
        fail($sformatf(
             "list %0d second serial %0d, expected %0d", l, next_meta.serial, queue[l][1].serial));
      end
      if (next_open !== marked(queue[l][1])) fail($sformatf("list %0d next_open_o", l));
      open_nexts += 32'(next_open);
      next_reads++;
    end else if (next_open !== 1'b0) begin
      fail($sformatf("list %0d next_open_o without a second flit", l));
    end

    if (listed.size() != 0) begin
      l            = listed[$urandom_range(listed.size()-1)];
      rd_data_vc   = 3'(l / ListsPerVc);
      rd_data_list = ListW'(l % ListsPerVc);
      #1;
      if (rd_data.serial !== queue[l][0].serial || rd_data.payload !== queue[l][0].payload) begin
        fail($sformatf(
             "list %0d read serial %0d, expected %0d", l, rd_data.serial, queue[l][0].serial));
      end
      data_reads++;
    end
    if (32'(total) != sum) fail($sformatf("mirror total %0d, model %0d", total, sum));
    if (empty !== (sum == 0)) fail("empty_o");
    if (sum == Depth) full_cycles++;
  endtask

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // write_percent and read_percent set the offered load of each cycle,
  // vc_limit narrows the written VCs. Packets are not framed here, so the
  // open and close marks of a write are random.
  function automatic word_t new_word(int vc, int list);
    serial++;
    return
    '{
        vc: 3'(vc),
        list: ListW'(list),
        open: $urandom_range(3) == 0,
        close: $urandom_range(3) == 0,
        serial: serial,
        payload: {$urandom, $urandom}
    }
    ;
  endfunction

  task automatic drive(int unsigned write_percent, int unsigned read_percent,
                       int unsigned vc_limit);
    int candidates[$];
    wr_valid = 1'b0;
    rd_valid = 1'b0;

    if ($urandom_range(99) < write_percent) begin
      int vc = $urandom_range(vc_limit - 1);
      int list = $urandom_range(ListsPerVc - 1);
      if (ok[vc]) begin
        wr_valid = 1'b1;
        wr_vc    = 3'(vc);
        wr_list  = ListW'(list);
        wr_data  = new_word(vc, list);
      end else begin
        refused++;
      end
    end

    for (int l = 0; l < NumLists; l++) if (queue[l].size() != 0) candidates.push_back(l);
    if (candidates.size() != 0 && $urandom_range(99) < read_percent) begin
      int l = candidates[$urandom_range(candidates.size()-1)];
      rd_valid = 1'b1;
      rd_vc    = 3'(l / ListsPerVc);
      rd_list  = ListW'(l % ListsPerVc);
    end
    if (wr_valid && rd_valid && wr_vc == rd_vc && wr_list == rd_list) same_list_both++;

    #1;
    if (clk_on !== (early || wr_valid || !empty)) fail("clk_on_o");
  endtask

  // Applies the driven operation to the model at the rising edge
  task automatic cycle_end();
    @(posedge clk);
    if (rd_valid) begin
      word_t word = queue[list_of(32'(rd_vc), 32'(rd_list))].pop_front();
      if (word.vc != rd_vc || word.list != rd_list) fail("model corrupt");
      if (marked(word)) mark_valid[word.vc] = 1'b0;
      reads++;
    end
    if (wr_valid) begin
      queue[list_of(32'(wr_vc), 32'(wr_list))].push_back(wr_data);
      if (wr_data.open) begin
        mark_valid[wr_vc]  = 1'b1;
        mark_serial[wr_vc] = wr_data.serial;
      end else if (wr_data.close) begin
        mark_valid[wr_vc] = 1'b0;
      end
      writes++;
    end
    @(negedge clk);
    check_state();
  endtask

  task automatic run(int unsigned steps, int unsigned write_percent, int unsigned read_percent,
                     int unsigned vc_limit);
    for (int unsigned n = 0; n < steps; n++) begin
      drive(write_percent, read_percent, vc_limit);
      cycle_end();
    end
  endtask

  task automatic drain();
    int guard = 0;
    while (model_total() != 0) begin
      drive(0, 100, NumVcs);
      cycle_end();
      guard++;
      if (guard > 4 * Depth) fail("drain did not finish");
    end
    wr_valid = 1'b0;
    rd_valid = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic push(int vc, int list = 0, bit open = 1'b0, bit close = 1'b0);
    wr_valid      = 1'b1;
    wr_vc         = 3'(vc);
    wr_list       = ListW'(list);
    wr_data       = new_word(vc, list);
    wr_data.open  = open;
    wr_data.close = close;
    rd_valid      = 1'b0;
  endtask

  task automatic pop(int vc, int list = 0);
    rd_valid = 1'b1;
    rd_vc    = 3'(vc);
    rd_list  = ListW'(list);
  endtask

  task automatic test_directed();
    int last = ListsPerVc - 1;

    // One flit visible in the next cycle
    push(3);
    cycle_end();
    wr_valid = 1'b0;
    cycle_end();

    // Write and read of the same list holding one flit
    push(3);
    pop(3);
    cycle_end();
    push(3);
    pop(3);
    cycle_end();
    wr_valid = 1'b0;
    pop(3);
    cycle_end();
    rd_valid = 1'b0;
    cycle_end();

    // An open packet behind an older one in the same list, then its first
    // flit at the head once the older one has left, and the close
    push(2, last);
    cycle_end();
    push(2, last, 1'b1);
    cycle_end();
    next_vc   = 3'd2;
    next_list = ListW'(last);
    #1;
    if (head_open[list_of(2, last)] || !next_open) fail("mark not behind the older flit");
    push(2, last);
    pop(2, last);
    cycle_end();
    wr_valid = 1'b0;
    rd_valid = 1'b0;
    cycle_end();
    if (!head_open[list_of(2, last)]) fail("mark not at the head");
    push(2, last, 1'b0, 1'b1);
    cycle_end();
    wr_valid = 1'b0;
    cycle_end();
    if (head_open[list_of(2, last)]) fail("mark kept after the close");
    drain();

    // Fill VC 0 up to its reserved entry plus the whole shared part, over
    // its lists
    for (int n = 0; n < SharedDepth + 1; n++) begin
      if (!ok[0]) fail("VC 0 refused below the shared limit");
      push(0, n % ListsPerVc);
      cycle_end();
    end
    wr_valid = 1'b0;
    cycle_end();
    if (ok[0]) fail("VC 0 still allowed with the shared part full");
    for (int v = 1; v < NumVcs; v++) if (!ok[v]) fail("reserved entry of an idle VC refused");

    // Every other VC takes its reserved entry, which fills the buffer
    for (int v = 1; v < NumVcs; v++) begin
      push(v, last);
      cycle_end();
    end
    wr_valid = 1'b0;
    cycle_end();
    if (model_total() != Depth) fail("buffer not full");
    if (ok != '0) fail("credit left with the buffer full");

    // Read and write in one cycle while full
    pop(5, last);
    cycle_end();
    rd_valid = 1'b0;
    push(5, 0);
    cycle_end();
    wr_valid = 1'b0;
    drain();
    if (writes == 0 || reads != writes) fail("directed traffic lost");
  endtask

  task automatic test_random();
    for (int phase = 0; phase < 40; phase++) begin
      int unsigned write_percent = $urandom_range(100);
      int unsigned read_percent = $urandom_range(100);
      int unsigned vc_limit = $urandom_range(2) == 0 ? $urandom_range(1, 3) : NumVcs;
      gate_en = $urandom_range(3) != 0;
      early   = $urandom_range(5) == 0;
      run(500, write_percent, read_percent, vc_limit);
    end
    drain();
    if (same_list_both == 0) fail("no cycle with write and read on one list");
  endtask

  task automatic test_fill();
    for (int round = 0; round < 30; round++) begin
      run(4 * Depth, 100, 0, $urandom_range(1, NumVcs));
      run(2 * Depth, 100, 100, NumVcs);
      run(Depth, 50, 100, NumVcs);
      drain();
    end
    if (full_cycles == 0) fail("buffer never full");
  endtask

  // One busy VC against occasional others
  task automatic test_single_vc();
    for (int n = 0; n < 10000; n++) begin
      if ($urandom_range(9) == 0) drive(100, 30, NumVcs);
      else drive(95, 30, 1);
      cycle_end();
    end
    drain();
    if (refused == 0) fail("credit rule never refused a write");
  endtask

  // The gated clock stops once the buffer is empty and idle
  task automatic test_gating();
    int unsigned edges;
    gate_en = 1'b1;
    early   = 1'b0;
    for (int round = 0; round < 50; round++) begin
      run($urandom_range(1, 40), 70, 50, NumVcs);
      drain();
      edges = 0;
      fork
        begin
          repeat (5) @(posedge clk);
        end
        begin
          forever begin
            @(posedge u_dut.gclk);
            edges++;
          end
        end
      join_any
      disable fork;
      if (edges != 0) fail("gated clock running while empty and idle");
      if (clk_on) fail("clk_on_o high while empty and idle");
      early = 1'b1;
      #1;
      if (!clk_on) fail("early_i did not turn the clock on");
      early   = 1'b0;
      gate_en = 1'b0;
      #1;
      if (clk_on) fail("gate_en_i low raised clk_on_o, which reports activity only");
      edges = 0;
      fork
        begin
          repeat (3) @(posedge clk);
        end
        begin
          forever begin
            @(posedge u_dut.gclk);
            edges++;
          end
        end
      join_any
      disable fork;
      if (edges < 2) fail("gate_en_i low did not force the gated clock on");
      gate_en = 1'b1;
      @(negedge clk);
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    done_o = 1'b0;
    wait (rst_n);
    void'($urandom(seed));
    @(negedge clk);
    check_state();

    case (test_name)
      "directed":  test_directed();
      "random":    test_random();
      "fill":      test_fill();
      "single_vc": test_single_vc();
      "gating":    test_gating();
      default:     fail("unknown test");
    endcase

    if (writes == 0 || reads != writes) fail($sformatf("%0d writes, %0d reads", writes, reads));
    if (data_reads == 0 || next_reads == 0) fail("read port or second-flit port never checked");
    if (test_name == "random" && (open_heads == 0 || open_nexts == 0)) fail("no marked flit seen");
    done_o = 1'b1;
  end

endmodule
