// ============================================================================
// tb_ram_1p.sv : testbench for elh_ram_1p
// ============================================================================

module tb_ram_1p;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam int unsigned BankDepth = 96;
  localparam int unsigned BankWidth = 267;
  localparam int unsigned BankWake = 16;
  localparam int unsigned ByteDepth = 512;
  localparam int unsigned ByteWidth = 8;
  localparam int unsigned ByteWake = 5;
  localparam int unsigned WatchdogCycles = 200000;

  typedef logic [BankWidth-1:0] bank_word_t;
  typedef logic [ByteWidth-1:0] byte_word_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUTs
  // --------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic             bank_shutdown = 1'b0;
  logic             bank_awake;
  logic             bank_req = 1'b0;
  logic             bank_we = 1'b0;
  logic       [6:0] bank_addr = '0;
  bank_word_t       bank_wdata = '0;
  bank_word_t       bank_rdata;

  logic             byte_shutdown = 1'b0;
  logic             byte_awake;
  logic             byte_req = 1'b0;
  logic             byte_we = 1'b0;
  logic       [8:0] byte_addr = '0;
  byte_word_t       byte_wdata = '0;
  byte_word_t       byte_rdata;

  elh_ram_1p #(
      .Depth     (BankDepth),
      .Width     (BankWidth),
      .WakeCycles(BankWake)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .shutdown_i(bank_shutdown),
      .awake_o   (bank_awake),
      .req_i     (bank_req),
      .we_i      (bank_we),
      .addr_i    (bank_addr),
      .wdata_i   (bank_wdata),
      .rdata_o   (bank_rdata)
  );

  elh_ram_1p #(
      .Depth     (ByteDepth),
      .Width     (ByteWidth),
      .WakeCycles(ByteWake)
  ) u_byte (
      .clk       (clk),
      .rst_n     (rst_n),
      .shutdown_i(byte_shutdown),
      .awake_o   (byte_awake),
      .req_i     (byte_req),
      .we_i      (byte_we),
      .addr_i    (byte_addr),
      .wdata_i   (byte_wdata),
      .rdata_o   (byte_rdata)
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  `include "dv/common/tb_verdict.svh"

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  // Inputs change after the falling edge and are sampled at the next rising edge.
  function automatic bank_word_t random_bank_word();
    bank_word_t word;
    for (int b = 0; b < BankWidth; b += 32) word[b+:32] = $urandom;
    return word;
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic bank_access(logic write, int addr, bank_word_t data);
    @(negedge clk);
    bank_req   = 1'b1;
    bank_we    = write;
    bank_addr  = 7'(addr);
    bank_wdata = data;
    @(negedge clk);
    bank_req = 1'b0;
    bank_we  = 1'b0;
  endtask

  task automatic byte_access(logic write, int addr, byte_word_t data);
    @(negedge clk);
    byte_req   = 1'b1;
    byte_we    = write;
    byte_addr  = 9'(addr);
    byte_wdata = data;
    @(negedge clk);
    byte_req = 1'b0;
    byte_we  = 1'b0;
  endtask

  task automatic wait_awake();
    int guard = 0;
    while (!(bank_awake && byte_awake)) begin
      @(negedge clk);
      guard++;
      if (guard > 100) fail("RAM never woke");
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_read_after_write();
    bank_word_t bank_model[BankDepth];
    byte_word_t byte_model[ByteDepth];
    for (int a = 0; a < BankDepth; a++) begin
      bank_model[a] = random_bank_word();
      bank_access(1'b1, a, bank_model[a]);
    end
    for (int a = 0; a < ByteDepth; a++) begin
      byte_model[a] = 8'($urandom);
      byte_access(1'b1, a, byte_model[a]);
    end
    for (int a = BankDepth - 1; a >= 0; a--) begin
      bank_access(1'b0, a, '0);
      if (bank_rdata !== bank_model[a]) fail($sformatf("bank address %0d read back wrong", a));
    end
    for (int a = 0; a < ByteDepth; a++) begin
      byte_access(1'b0, a, '0);
      if (byte_rdata !== byte_model[a]) begin
        fail($sformatf("byte address %0d read %h, expected %h", a, byte_rdata, byte_model[a]));
      end
    end

    // Back-to-back write then read of the same word
    for (int n = 0; n < 50; n++) begin
      int a = $urandom_range(BankDepth - 1);
      bank_word_t word = random_bank_word();
      @(negedge clk);
      bank_req = 1'b1;
      bank_we = 1'b1;
      bank_addr = 7'(a);
      bank_wdata = word;
      @(negedge clk);
      bank_we = 1'b0;
      @(negedge clk);
      bank_req = 1'b0;
      if (bank_rdata !== word) fail("back-to-back read after write");
    end
  endtask

  task automatic test_hold();
    bank_word_t first = random_bank_word();
    bank_word_t second = random_bank_word();
    bank_access(1'b1, 3, first);
    bank_access(1'b1, 4, second);
    bank_access(1'b0, 3, '0);
    if (bank_rdata !== first) fail("first read");

    // Writes and idle cycles leave the read word in place
    bank_access(1'b1, 3, second);
    idle_cycles(7);
    bank_access(1'b1, 5, first);
    if (bank_rdata !== first) fail("read data moved without a read");
    bank_access(1'b0, 4, '0);
    if (bank_rdata !== second) fail("second read");
    bank_access(1'b0, 3, '0);
    if (bank_rdata !== second) fail("overwritten word");
  endtask

  task automatic test_hooks();
    bank_word_t word = random_bank_word();
    u_bank.poke(17, word);
    bank_access(1'b0, 17, '0);
    if (bank_rdata !== word) fail("poke not seen by a read");
    word = random_bank_word();
    bank_access(1'b1, 40, word);
    if (u_bank.peek(40) !== word) fail("peek does not see a write");

    // Single-bit fault injection
    word[200] = ~word[200];
    u_bank.poke(40, word);
    bank_access(1'b0, 40, '0);
    if (bank_rdata !== word) fail("injected fault not read back");
    u_byte.poke(511, 8'h3C);
    byte_access(1'b0, 511, '0);
    if (byte_rdata !== 8'h3C) fail("byte poke");
    if (u_byte.peek(511) !== 8'h3C) fail("byte peek");
  endtask

  task automatic test_shutdown();
    bank_word_t bank_model[BankDepth];
    byte_word_t byte_model[ByteDepth];
    int unchanged;
    for (int a = 0; a < BankDepth; a++) begin
      bank_model[a] = random_bank_word();
      bank_access(1'b1, a, bank_model[a]);
    end
    for (int a = 0; a < ByteDepth; a++) begin
      byte_model[a] = 8'($urandom);
      byte_access(1'b1, a, byte_model[a]);
    end

    @(negedge clk);
    bank_shutdown = 1'b1;
    byte_shutdown = 1'b1;
    idle_cycles(3);
    if (bank_awake || byte_awake) fail("awake while shut down");
    bank_shutdown = 1'b0;
    byte_shutdown = 1'b0;
    wait_awake();

    for (int a = 0; a < BankDepth; a++) begin
      bank_access(1'b0, a, '0);
      if (bank_rdata === bank_model[a]) fail($sformatf("bank address %0d kept its word", a));
    end

    // An 8-bit word can match the fill by chance, so only most must differ
    unchanged = 0;
    for (int a = 0; a < ByteDepth; a++) begin
      byte_access(1'b0, a, '0);
      if (byte_rdata === byte_model[a]) unchanged++;
    end
    if (unchanged > ByteDepth / 16) fail($sformatf("%0d byte words survived shutdown", unchanged));

    // Usable again after the wake
    bank_model[9] = random_bank_word();
    bank_access(1'b1, 9, bank_model[9]);
    bank_access(1'b0, 9, '0);
    if (bank_rdata !== bank_model[9]) fail("write after wake");
  endtask

  // Counts the rising edges with shutdown low before awake_o rises
  task automatic test_wake();
    for (int trial = 0; trial < 6; trial++) begin
      int hold = 1 + trial * 3;
      int edges;
      @(negedge clk);
      bank_shutdown = 1'b1;
      byte_shutdown = 1'b1;
      #1;
      if (bank_awake || byte_awake) fail("awake_o high in the cycle shutdown_i rises");
      idle_cycles(hold);
      bank_shutdown = 1'b0;
      byte_shutdown = 1'b0;
      edges = 0;
      for (int n = 0; n < BankWake + 4; n++) begin
        #1;
        if (byte_awake != (edges >= ByteWake)) begin
          fail($sformatf("byte RAM awake_o=%0b after %0d edges", byte_awake, edges));
        end
        if (bank_awake != (edges >= BankWake)) begin
          fail($sformatf("bank RAM awake_o=%0b after %0d edges", bank_awake, edges));
        end
        @(negedge clk);
        edges++;
      end
    end

    // A short pulse restarts the wake time
    @(negedge clk);
    bank_shutdown = 1'b1;
    @(negedge clk);
    bank_shutdown = 1'b0;
    idle_cycles(BankWake - 2);
    bank_shutdown = 1'b1;
    @(negedge clk);
    bank_shutdown = 1'b0;
    idle_cycles(BankWake - 1);
    if (bank_awake) fail("wake time not restarted");
    @(negedge clk);
    if (!bank_awake) fail("not awake after the restarted wake time");
  endtask

  task automatic test_wake_from_reset();
    // Shutdown held through reset: the full wake time applies
    @(negedge clk);
    rst_n = 1'b0;
    bank_shutdown = 1'b1;
    idle_cycles(2);
    if (bank_awake) fail("awake in reset with shutdown_i high");
    if (!byte_awake) fail("not awake in reset with shutdown_i low");
    rst_n = 1'b1;
    idle_cycles(2);
    if (bank_awake) fail("awake with shutdown_i high after reset");
    if (!byte_awake) fail("not awake at once after reset");
    bank_shutdown = 1'b0;
    idle_cycles(BankWake - 1);
    if (bank_awake) fail("woke early after reset");
    @(negedge clk);
    if (!bank_awake) fail("not awake after the wake time");
  endtask

  task automatic test_random();
    bank_word_t  bank_model            [BankDepth];
    logic        bank_known            [BankDepth];
    bank_word_t  bank_expect = '0;
    logic        bank_expect_ok = 1'b0;
    byte_word_t  byte_model            [ByteDepth];
    logic        byte_known            [ByteDepth];
    byte_word_t  byte_expect = '0;
    logic        byte_expect_ok = 1'b0;
    int unsigned bank_wake_left = 0;
    int unsigned byte_wake_left = 0;
    int          reads = 0;

    for (int a = 0; a < BankDepth; a++) bank_known[a] = 1'b0;
    for (int a = 0; a < ByteDepth; a++) byte_known[a] = 1'b0;

    for (int n = 0; n < 20000; n++) begin
      @(negedge clk);
      if (!bank_shutdown && bank_wake_left != 0) bank_wake_left--;
      if (!byte_shutdown && byte_wake_left != 0) byte_wake_left--;

      // Check the previous cycle's results
      if (bank_expect_ok && bank_rdata !== bank_expect) fail($sformatf("bank read at step %0d", n));
      if (byte_expect_ok && byte_rdata !== byte_expect) fail($sformatf("byte read at step %0d", n));
      if (bank_awake != (!bank_shutdown && bank_wake_left == 0)) fail("bank awake_o");
      if (byte_awake != (!byte_shutdown && byte_wake_left == 0)) fail("byte awake_o");

      // Bank RAM
      bank_req = 1'b0;
      bank_we  = 1'b0;
      if (bank_shutdown) begin
        if ($urandom_range(3) == 0) begin
          bank_shutdown  = 1'b0;
          bank_wake_left = BankWake;
        end
      end else if (bank_wake_left != 0) begin
        bank_req = 1'b0;
      end else if ($urandom_range(199) == 0) begin
        bank_shutdown = 1'b1;
        for (int a = 0; a < BankDepth; a++) bank_known[a] = 1'b0;
      end else if ($urandom_range(3) != 0) begin
        bank_req  = 1'b1;
        bank_we   = 1'($urandom_range(1));
        bank_addr = 7'($urandom_range(BankDepth - 1));
        if (bank_we) begin
          bank_wdata = random_bank_word();
          bank_model[bank_addr] = bank_wdata;
          bank_known[bank_addr] = 1'b1;
        end else begin
          bank_expect = bank_model[bank_addr];
          bank_expect_ok = bank_known[bank_addr];
          reads++;
        end
      end

      // Byte RAM
      byte_req = 1'b0;
      byte_we  = 1'b0;
      if (byte_shutdown) begin
        if ($urandom_range(3) == 0) begin
          byte_shutdown  = 1'b0;
          byte_wake_left = ByteWake;
        end
      end else if (byte_wake_left != 0) begin
        byte_req = 1'b0;
      end else if ($urandom_range(199) == 0) begin
        byte_shutdown = 1'b1;
        for (int a = 0; a < ByteDepth; a++) byte_known[a] = 1'b0;
      end else if ($urandom_range(3) != 0) begin
        byte_req  = 1'b1;
        byte_we   = 1'($urandom_range(1));
        byte_addr = 9'($urandom_range(ByteDepth - 1));
        if (byte_we) begin
          byte_wdata = 8'($urandom);
          byte_model[byte_addr] = byte_wdata;
          byte_known[byte_addr] = 1'b1;
        end else begin
          byte_expect = byte_model[byte_addr];
          byte_expect_ok = byte_known[byte_addr];
          reads++;
        end
      end
    end
    if (reads < 5000) fail("too few reads");
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    read_plusargs("read_after_write");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!bank_awake || !byte_awake) fail("not awake out of reset");

    case (test_name)
      "read_after_write": test_read_after_write();
      "hold":             test_hold();
      "hooks":            test_hooks();
      "shutdown":         test_shutdown();
      "wake":             test_wake();
      "wake_from_reset":  test_wake_from_reset();
      "random":           test_random();
      default:            fail("unknown test");
    endcase

    $display("PASS %s", test_name);
    $finish;
  end

endmodule
