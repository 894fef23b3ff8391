// ============================================================================
// tb_secded.sv : testbench for elh_secded_enc and elh_secded_dec
// ============================================================================

module tb_secded;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam int unsigned WideData = 257;
  localparam int unsigned NarrowData = 65;
  localparam int unsigned WideCheck = elh_pkg::secded_check_bits(WideData);
  localparam int unsigned NarrowCheck = elh_pkg::secded_check_bits(NarrowData);
  localparam int unsigned WideCode = WideData + WideCheck;
  localparam int unsigned NarrowCode = NarrowData + NarrowCheck;
  localparam int unsigned DoubleSamples = 40000;

  // --------------------------------------------------------------------------
  // DUTs
  // --------------------------------------------------------------------------
  logic [  WideData-1:0] wide_data;
  logic [  WideCode-1:0] wide_code;
  logic [  WideCode-1:0] wide_received;
  logic [  WideData-1:0] wide_corrected;
  logic                  wide_sbe;
  logic                  wide_dbe;

  logic [NarrowData-1:0] narrow_data;
  logic [NarrowCode-1:0] narrow_code;
  logic [NarrowCode-1:0] narrow_received;
  logic [NarrowData-1:0] narrow_corrected;
  logic                  narrow_sbe;
  logic                  narrow_dbe;

  elh_secded_enc #(
      .DataWidth(WideData)
  ) u_wide_enc (
      .data_i(wide_data),
      .code_o(wide_code)
  );

  elh_secded_dec #(
      .DataWidth(WideData)
  ) u_wide_dec (
      .code_i(wide_received),
      .data_o(wide_corrected),
      .sbe_o (wide_sbe),
      .dbe_o (wide_dbe)
  );

  elh_secded_enc #(
      .DataWidth(NarrowData)
  ) u_narrow_enc (
      .data_i(narrow_data),
      .code_o(narrow_code)
  );

  elh_secded_dec #(
      .DataWidth(NarrowData)
  ) u_narrow_dec (
      .code_i(narrow_received),
      .data_o(narrow_corrected),
      .sbe_o (narrow_sbe),
      .dbe_o (narrow_dbe)
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  string       test_name;
  int unsigned seed;
  int unsigned checks = 0;

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1);
  endtask

  // --------------------------------------------------------------------------
  // Reference code
  // --------------------------------------------------------------------------
  // Hamming positions 1, 2, 4, ... hold the check bits and data bit i sits at
  // the i-th remaining position. The syndrome of a word is the XOR of the
  // positions of its set bits. The code word is {overall parity, check bits
  // 0 upward, data}.
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 0;
    int unsigned seen = 0;
    forever begin
      position++;
      if ((position & (position - 1)) != 0) begin
        if (seen == index) return position;
        seen++;
      end
    end
  endfunction

  int unsigned wide_position  [  WideData];
  int unsigned narrow_position[NarrowData];

  function automatic logic [WideCode-1:0] wide_reference(logic [WideData-1:0] data);
    int unsigned syndrome = 0;
    logic [WideCode-1:0] code;
    for (int unsigned i = 0; i < WideData; i++) if (data[i]) syndrome ^= wide_position[i];
    code = '0;
    code[WideData-1:0] = data;
    for (int unsigned j = 0; j < WideCheck - 1; j++) code[WideData+j] = syndrome[j];
    code[WideCode-1] = ^code[WideCode-2:0];
    return code;
  endfunction

  function automatic logic [NarrowCode-1:0] narrow_reference(logic [NarrowData-1:0] data);
    int unsigned syndrome = 0;
    logic [NarrowCode-1:0] code;
    for (int unsigned i = 0; i < NarrowData; i++) if (data[i]) syndrome ^= narrow_position[i];
    code = '0;
    code[NarrowData-1:0] = data;
    for (int unsigned j = 0; j < NarrowCheck - 1; j++) code[NarrowData+j] = syndrome[j];
    code[NarrowCode-1] = ^code[NarrowCode-2:0];
    return code;
  endfunction

  function automatic logic [WideData-1:0] random_wide();
    logic [287:0] word;
    for (int b = 0; b < 288; b += 32) word[b+:32] = $urandom;
    return word[WideData-1:0];
  endfunction

  function automatic logic [NarrowData-1:0] random_narrow();
    logic [95:0] word;
    for (int b = 0; b < 96; b += 32) word[b+:32] = $urandom;
    return word[NarrowData-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Applies the data, checks the code word against the reference and returns it
  task automatic encode_both(output logic [WideCode-1:0] wide_word,
                             output logic [NarrowCode-1:0] narrow_word);
    wide_data   = random_wide();
    narrow_data = random_narrow();
    #1;
    if (wide_code !== wide_reference(wide_data)) fail("wide code word differs from the reference");
    if (narrow_code !== narrow_reference(narrow_data))
      fail("narrow code word differs from the reference");
    if (wide_code[WideData-1:0] !== wide_data) fail("wide code not systematic");
    if (narrow_code[NarrowData-1:0] !== narrow_data) fail("narrow code not systematic");
    wide_word   = wide_code;
    narrow_word = narrow_code;
  endtask

  task automatic decode_wide(logic [WideCode-1:0] word, logic [WideCode-1:0] errors,
                             int unsigned flips, string what);
    wide_received = word ^ errors;
    #1;
    checks++;
    case (flips)
      0: begin
        if (wide_sbe || wide_dbe) fail($sformatf("wide %s: flags on a clean word", what));
        if (wide_corrected !== word[WideData-1:0]) fail($sformatf("wide %s: data changed", what));
      end
      1: begin
        if (!wide_sbe || wide_dbe)
          fail($sformatf("wide %s: sbe=%0b dbe=%0b", what, wide_sbe, wide_dbe));
        if (wide_corrected !== word[WideData-1:0]) fail($sformatf("wide %s: not corrected", what));
      end
      2: begin
        if (wide_sbe || !wide_dbe)
          fail($sformatf("wide %s: sbe=%0b dbe=%0b", what, wide_sbe, wide_dbe));
      end
      default: begin
        if (wide_sbe && wide_dbe) fail($sformatf("wide %s: both flags", what));
        if (!wide_sbe && !wide_dbe) fail($sformatf("wide %s: odd error count unflagged", what));
      end
    endcase
  endtask

  task automatic decode_narrow(logic [NarrowCode-1:0] word, logic [NarrowCode-1:0] errors,
                               int unsigned flips, string what);
    narrow_received = word ^ errors;
    #1;
    checks++;
    case (flips)
      0: begin
        if (narrow_sbe || narrow_dbe) fail($sformatf("narrow %s: flags on a clean word", what));
        if (narrow_corrected !== word[NarrowData-1:0])
          fail($sformatf("narrow %s: data changed", what));
      end
      1: begin
        if (!narrow_sbe || narrow_dbe) begin
          fail($sformatf("narrow %s: sbe=%0b dbe=%0b", what, narrow_sbe, narrow_dbe));
        end
        if (narrow_corrected !== word[NarrowData-1:0])
          fail($sformatf("narrow %s: not corrected", what));
      end
      2: begin
        if (narrow_sbe || !narrow_dbe) begin
          fail($sformatf("narrow %s: sbe=%0b dbe=%0b", what, narrow_sbe, narrow_dbe));
        end
      end
      default: begin
        if (narrow_sbe && narrow_dbe) fail($sformatf("narrow %s: both flags", what));
        if (!narrow_sbe && !narrow_dbe)
          fail($sformatf("narrow %s: odd error count unflagged", what));
      end
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_clean();
    logic [  WideCode-1:0] wide_word;
    logic [NarrowCode-1:0] narrow_word;
    for (int n = 0; n < 5000; n++) begin
      encode_both(wide_word, narrow_word);
      decode_wide(wide_word, '0, 0, "clean");
      decode_narrow(narrow_word, '0, 0, "clean");
    end

    // All-zero and all-one data
    wide_data   = '0;
    narrow_data = '1;
    #1;
    if (wide_code !== wide_reference(wide_data)) fail("all-zero code word");
    if (narrow_code !== narrow_reference(narrow_data)) fail("all-one code word");
    decode_wide(wide_code, '0, 0, "all zero");
    decode_narrow(narrow_code, '0, 0, "all one");
  endtask

  // Every position of the code word, on several data words
  task automatic test_single();
    logic [  WideCode-1:0] wide_word;
    logic [NarrowCode-1:0] narrow_word;
    for (int n = 0; n < 8; n++) begin
      encode_both(wide_word, narrow_word);
      for (int unsigned b = 0; b < WideCode; b++) begin
        decode_wide(wide_word, WideCode'(1) << b, 1, $sformatf("bit %0d", b));
      end
      for (int unsigned b = 0; b < NarrowCode; b++) begin
        decode_narrow(narrow_word, NarrowCode'(1) << b, 1, $sformatf("bit %0d", b));
      end
    end
  endtask

  task automatic test_double();
    logic [  WideCode-1:0] wide_word;
    logic [NarrowCode-1:0] narrow_word;
    for (int n = 0; n < DoubleSamples; n++) begin
      int unsigned first;
      int unsigned second;
      if (n % 64 == 0) encode_both(wide_word, narrow_word);

      first  = $urandom_range(WideCode - 1);
      second = $urandom_range(WideCode - 2);
      if (second >= first) second++;
      decode_wide(wide_word, (WideCode'(1) << first) | (WideCode'(1) << second), 2, $sformatf(
                  "bits %0d and %0d", first, second));

      first  = $urandom_range(NarrowCode - 1);
      second = $urandom_range(NarrowCode - 2);
      if (second >= first) second++;
      decode_narrow(narrow_word, (NarrowCode'(1) << first) | (NarrowCode'(1) << second), 2,
                    $sformatf("bits %0d and %0d", first, second));
    end

    // Every pair in the narrow code
    encode_both(wide_word, narrow_word);
    for (int unsigned first = 0; first < NarrowCode; first++) begin
      for (int unsigned second = first + 1; second < NarrowCode; second++) begin
        decode_narrow(narrow_word, (NarrowCode'(1) << first) | (NarrowCode'(1) << second), 2,
                      $sformatf("pair %0d %0d", first, second));
      end
    end
  endtask

  // Odd error counts are never silent
  task automatic test_triple();
    logic [  WideCode-1:0] wide_word;
    logic [NarrowCode-1:0] narrow_word;
    for (int n = 0; n < 10000; n++) begin
      logic [  WideCode-1:0] wide_errors;
      logic [NarrowCode-1:0] narrow_errors;
      if (n % 64 == 0) encode_both(wide_word, narrow_word);
      wide_errors   = '0;
      narrow_errors = '0;
      while ($countones(wide_errors) < 3) wide_errors[$urandom_range(WideCode-1)] = 1'b1;
      while ($countones(narrow_errors) < 3) narrow_errors[$urandom_range(NarrowCode-1)] = 1'b1;
      decode_wide(wide_word, wide_errors, 3, "triple");
      decode_narrow(narrow_word, narrow_errors, 3, "triple");
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    if (WideCheck != 10 || NarrowCheck != 8) fail("unexpected check bit count");
    for (int unsigned i = 0; i < WideData; i++) wide_position[i] = data_position(i);
    for (int unsigned i = 0; i < NarrowData; i++) narrow_position[i] = data_position(i);

    case (test_name)
      "clean":  test_clean();
      "single": test_single();
      "double": test_double();
      "triple": test_triple();
      default:  fail("unknown test");
    endcase

    if (checks == 0) fail("nothing checked");
    $display("PASS %s (%0d decodes)", test_name, checks);
    $finish;
  end

endmodule
