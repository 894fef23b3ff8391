// ============================================================================
// tb_top.sv : router top-level testbench
// ============================================================================

// The router netlist test (ELH_TB_NETLIST) and the testbench alone
// (ELH_TB_NO_DUT) have no design internals to read.
`ifdef ELH_TB_NETLIST
`define ELH_TB_NO_PEEK
`endif
`ifdef ELH_TB_NO_DUT
`define ELH_TB_NO_PEEK
`endif

module tb_top;

  import elh_pkg::*;
  import elh_tb_pkg::*;

  typedef elh_pkg::iflit_t iflit_t;

  localparam int ReadyNum = 10;
  localparam int ReadyDen = 17;

  // --------------------------------------------------------------------------
  // Clocks and resets
  // --------------------------------------------------------------------------
  logic clk;
  logic pclk;
  logic rst_n;
  logic presetn;

  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #1100;
    forever #(PclkPeriod / 2) pclk = ~pclk;
  end

  // --------------------------------------------------------------------------
  // Pins
  // --------------------------------------------------------------------------
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic  [         15:0] paddr;
  logic  [         31:0] pwdata;
  logic  [          3:0] pstrb;
  logic  [          2:0] pprot;
  logic                  pready;
  logic  [         31:0] prdata;
  logic                  pslverr;
  logic                  irq;

  logic                  in_valid     [P];
  logic                  in_ready     [P];
  flit_t                 in_flit      [P];
  logic                  in_crd_valid [P];
  logic  [  VcWidth-1:0] in_crd_vc    [P];
  logic  [HintWidth-1:0] in_hint      [P];
  logic                  out_valid    [P];
  logic                  out_ready    [P];
  flit_t                 out_flit     [P];
  logic                  out_crd_valid[P];
  logic  [  VcWidth-1:0] out_crd_vc   [P];
  logic  [HintWidth-1:0] out_hint     [P];
  logic                  out_sleep_req[P];
  logic                  out_sleep_ack[P];

  // --------------------------------------------------------------------------
  // Router
  // --------------------------------------------------------------------------
`ifndef ELH_TB_NO_DUT
  elh_top #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .PSEL         (psel),
      .PENABLE      (penable),
      .PWRITE       (pwrite),
      .PADDR        (paddr),
      .PWDATA       (pwdata),
      .PSTRB        (pstrb),
      .PPROT        (pprot),
      .PREADY       (pready),
      .PRDATA       (prdata),
      .PSLVERR      (pslverr),
      .irq          (irq),
      .in_valid     (in_valid),
      .in_ready     (in_ready),
      .in_flit      (in_flit),
      .in_crd_valid (in_crd_valid),
      .in_crd_vc    (in_crd_vc),
      .in_hint      (in_hint),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_flit     (out_flit),
      .out_crd_valid(out_crd_valid),
      .out_crd_vc   (out_crd_vc),
      .out_hint     (out_hint),
      .out_sleep_req(out_sleep_req),
      .out_sleep_ack(out_sleep_ack)
  );
`else
  // Testbench alone: pins idle
  assign pready  = 1'b1;
  assign prdata  = '0;
  assign pslverr = 1'b1;
  assign irq     = 1'b0;
  for (genvar p = 0; p < P; p++) begin : g_idle
    assign in_ready[p]      = 1'b0;
    assign in_crd_valid[p]  = 1'b0;
    assign in_crd_vc[p]     = '0;
    assign in_hint[p]       = '0;
    assign out_valid[p]     = 1'b0;
    assign out_flit[p]      = '0;
    assign out_sleep_req[p] = 1'b0;
  end
`endif

  // --------------------------------------------------------------------------
  // Link partners and APB master
  // --------------------------------------------------------------------------
  // A test can override the neighbour hint of a port; -1 passes the link's own
  logic [HintWidth-1:0] link_hint [P];
  int                   hint_force[P];

  initial foreach (hint_force[p]) hint_force[p] = -1;

  for (genvar p = 0; p < P; p++) begin : g_link
    assign out_hint[p] = hint_force[p] < 0 ? link_hint[p] : HintWidth'(hint_force[p]);

    elh_tb_link #(
        .Port(p)
    ) u_link (
        .clk          (clk),
        .rst_n        (rst_n),
        .in_valid     (in_valid[p]),
        .in_ready     (in_ready[p]),
        .in_flit      (in_flit[p]),
        .in_crd_valid (in_crd_valid[p]),
        .in_crd_vc    (in_crd_vc[p]),
        .in_hint      (in_hint[p]),
        .out_valid    (out_valid[p]),
        .out_ready    (out_ready[p]),
        .out_flit     (out_flit[p]),
        .out_crd_valid(out_crd_valid[p]),
        .out_crd_vc   (out_crd_vc[p]),
        .out_hint     (link_hint[p]),
        .out_sleep_req(out_sleep_req[p]),
        .out_sleep_ack(out_sleep_ack[p])
    );
  end

  elh_tb_apb u_apb (
      .pclk   (pclk),
      .presetn(presetn),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  // --------------------------------------------------------------------------
  // Input buffer fault hooks
  // --------------------------------------------------------------------------
  logic             hook_go;
  int               hook_port;
  logic [DataW-1:0] hook_data;
  logic [WordW-1:0] hook_flip;
  int               hook_hits [P][NumBanks];
  int               hook_addr [P][NumBanks];

  initial hook_go = 1'b0;

`ifndef ELH_TB_NO_PEEK
  for (genvar p = 0; p < P; p++) begin : g_hook_port
    for (genvar b = 0; b < NumBanks; b++) begin : g_hook_bank
      always @(posedge clk) begin
        logic [WordW-1:0] word;
        if (hook_go && hook_port == p) begin
          hook_hits[p][b] = 0;
          hook_addr[p][b] = -1;
          for (int a = 0; a < BankDepth; a++) begin
            word = u_dut.g_port[p].u_in_port.g_bank[b].u_ram.peek(a);
            if (word[DataW-1:0] == hook_data) begin
              hook_hits[p][b]++;
              hook_addr[p][b] = a;
              if (hook_flip != '0)
                u_dut.g_port[p].u_in_port.g_bank[b].u_ram.poke(a, word ^ hook_flip);
            end
          end
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Traffic generator and pin checks
  // --------------------------------------------------------------------------
  longint watchdog_cycles;
  bit     ready_seen      [P];
  int     reset_edges;

  always @(posedge clk) begin
    if (env != null) begin
      for (int p = 0; p < P; p++) begin
        if (env.generate_on[p] && env.queued_flits(p) < 2 * MaxPacketFlits) env.generate_one(p);
      end
      check_irq_pin();
      // A reset flop that starts from a random value with its reset already
      // low sees no edge until the first clock, so the check starts one
      // clock into the reset.
      reset_edges = rst_n ? 0 : reset_edges + 1;
      for (int p = 0; p < P; p++) begin
        if (!rst_n) begin
          ready_seen[p] = 1'b0;
          if (reset_edges > 1 && in_ready[p] !== 1'b0) begin
            env.fail($sformatf("port %0d: in_ready high in reset", p));
          end
        end else if (in_ready[p] === 1'b1) begin
          ready_seen[p] = 1'b1;
        end else if (ready_seen[p]) begin
          env.fail($sformatf("port %0d: in_ready fell after the sweep", p));
        end
      end
      if ($time / ClkPeriod > watchdog_cycles) env.fail("watchdog expired");
    end
  end

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  function automatic int reg_addr(reg_id_e id, int port = 0);
    return elh_regs_offset(int'(id)) + port * elh_regs_offset(int'(RegPortStride));
  endfunction

  function automatic int fld(fld_id_e id);
    return elh_regs_field(int'(id));
  endfunction

  task automatic apb_read(input int addr, output logic [31:0] data, output bit err);
    bit aborted;
    u_apb.transfer(1'b0, 16'(addr), '0, 4'h0, 1'b0, data, err, aborted);
    if (aborted) env.fail($sformatf("read of %04h abandoned", addr));
  endtask

  task automatic apb_write(input int addr, input logic [31:0] data, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit aborted;
    u_apb.transfer(1'b1, 16'(addr), data, strb, 1'b0, unused, err, aborted);
    if (aborted) env.fail($sformatf("write of %04h abandoned", addr));
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit err;
    apb_read(addr, data, err);
    if (err != expect_err)
      env.fail($sformatf("read of %04h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data, input bit expect_err = 1'b0,
                           input logic [3:0] strb = 4'hF);
    bit err;
    apb_write(addr, data, err, strb);
    if (err != expect_err)
      env.fail($sformatf("write of %04h: PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  task automatic reg_expect(input int addr, input logic [31:0] expected, input string what);
    logic [31:0] data;
    reg_read(addr, data);
    if (data !== expected)
      env.fail($sformatf("%s reads %08h, expected %08h", what, data, expected));
  endtask

  // --------------------------------------------------------------------------
  // Committed counts
  // --------------------------------------------------------------------------
  function automatic int commit_addr(int port);
    return elh_regs_offset(int'(RegCommit)) + port * elh_regs_offset(int'(RegCommitStride));
  endfunction

  // COMMIT[port] with the core cycles at the start and the end of the access,
  // between which the count was sampled
  task automatic commit_read(input int port, output int count, output int peak,
                             output longint first, output longint last);
    logic [31:0] data;
    first = $time / ClkPeriod;
    reg_read(commit_addr(port), data);
    last  = $time / ClkPeriod;
    count = int'((data & spec_mask(FldCommitCount)) >> fld(FldCommitCount));
    peak  = int'((data & spec_mask(FldCommitPeak)) >> fld(FldCommitPeak));
  endtask

  // Once traffic has drained every committed flit has been granted or dropped
  task automatic check_commit_idle(string where);
    int count;
    int peak;
    longint first;
    longint last;
    for (int p = 0; p < P; p++) begin
      if (env.role[p] == RoleUnused) continue;
      commit_read(p, count, peak, first, last);
      if (count != 0)
        env.fail($sformatf(
                 "%s: COMMIT[%0d] count %0d with the router drained (read in cycles %0d to %0d)",
                 where,
                 p,
                 count,
                 first,
                 last
                 ));
    end
  endtask

  // Poll until accesses are accepted again after reset and sweep
  task automatic wait_core_ready();
    logic [31:0] data;
    bit err;
    int tries;
    tries = 0;
    do begin
      apb_read(reg_addr(RegId), data, err);
      tries++;
      if (tries > 400) env.fail("core never became ready for APB accesses");
    end while (err);
    if (data !== IdValue) env.fail($sformatf("ID reads %08h", data));
  endtask

  task automatic table_write(int tbl, int index, logic [7:0] entry);
    reg_write(reg_addr(RegTblIndex), (32'(tbl) << fld(FldTable)) | (32'(index) << fld(FldIndex)));
    reg_write(reg_addr(RegTblData), 32'(entry));
    env.table_write(tbl, index, entry);
  endtask

  task automatic table_read(input int port, input int tbl, input int index, input bit active,
                            output logic [31:0] data);
    reg_write(reg_addr(RegTblIndex), (32'(tbl) << fld(FldTable)) | (32'(index) << fld(FldIndex
              )) | (32'(active) << fld(FldReadCopy)) | (32'(port) << fld(FldReadPort)));
    reg_read(reg_addr(RegTblData), data);
  endtask

  task automatic swap();
    logic [31:0] unused;
    bit err;
    bit aborted;
    u_apb.transfer(1'b1, 16'(reg_addr(RegSwap)), 32'h1, 4'hF, 1'b1, unused, err, aborted);
    if (err || aborted) env.fail("SWAP access failed");
  endtask

  function automatic logic [7:0] entry_of(int port);
    return 8'h80 | 8'(port);
  endfunction

  // --------------------------------------------------------------------------
  // Register map of the C header against the specification
  // --------------------------------------------------------------------------
  task automatic check_register_map();
    for (int id = 0; id < int'(NumRegIds); id++) begin
      if (elh_regs_offset(id) != spec_offset(reg_id_e'(id))) begin
        env.fail($sformatf(
                 "register header offset %0d is %04h, specified %04h",
                 id,
                 elh_regs_offset(
                     id
                 ),
                 spec_offset(
                     reg_id_e'(id)
                 )
                 ));
      end
      // The header gives no commit limit reset, which depends on the preset
      if (id >= int'(RegAdapt) && id <= int'(RegPwrClock) && 32'(elh_regs_reset(
              id
          )) != spec_reset(
              reg_id_e'(id)
          )) begin
        env.fail($sformatf(
                 "register header reset value %0d is %08h, specified %08h",
                 id,
                 elh_regs_reset(
                     id
                 ),
                 spec_reset(
                     reg_id_e'(id)
                 )
                 ));
      end
    end
    for (int id = 0; id < int'(NumFldIds); id++) begin
      if (elh_regs_field(
              id
          ) != spec_field(
              fld_id_e'(id)
          ) || 32'(elh_regs_mask(
              id
          )) != spec_mask(
              fld_id_e'(id)
          )) begin
        env.fail($sformatf(
                 "register header field %0d at bit %0d mask %08h, specified bit %0d mask %08h",
                 id,
                 elh_regs_field(
                     id
                 ),
                 elh_regs_mask(
                     id
                 ),
                 spec_field(
                     fld_id_e'(id)
                 ),
                 spec_mask(
                     fld_id_e'(id)
                 )
                 ));
      end
    end
    if (32'(elh_regs_id_value()) != IdValue) env.fail("register header ID value differs");
    if (32'(elh_regs_limit_reset(P, RowDepth)) != spec_reset(RegAdaptLimit))
      env.fail($sformatf(
               "register header commit limit reset is %08h, specified %08h",
               elh_regs_limit_reset(
                   P, RowDepth
               ),
               spec_reset(
                   RegAdaptLimit
               )
               ));
  endtask

  // --------------------------------------------------------------------------
  // Reset and programming
  // --------------------------------------------------------------------------
  // The delay is never zero, but Verilator cannot see that
  task automatic random_delay(int span);
    int amount;
    amount = int'($urandom_range(1, span - 1));
    /* verilator lint_off ZERODLY */
    #(amount);
    /* verilator lint_on ZERODLY */
  endtask

  task automatic reset_all();
    rst_n   = 1'b0;
    presetn = 1'b0;
    env.core_reset();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge pclk);
    presetn <= 1'b1;
  endtask

  task automatic core_reset_async(int hold_cycles);
    random_delay(int'(ClkPeriod));
    rst_n = 1'b0;
    env.core_reset();
    repeat (hold_cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  function automatic void ports_of(role_e role, ref int ports[$]);
    ports.delete();
    for (int p = 0; p < P; p++) if (env.role[p] == role) ports.push_back(p);
  endfunction

  // An unused group-table index, away from the indices kept for route misses
  function automatic int free_index(ref bit used[int]);
    int index;
    do
    index = env.rand_range(0, GroupEntries - 1);
    while (used.exists(
        index
    ) || index % 97 == 5 || index == 102);
    used[index] = 1'b1;
    return index;
  endfunction

  // Roles, far groups and tables. Every global port faces its own remote group
  // and the group table leads there; further groups go to global and local
  // ports, and fill raises the number of valid group entries toward every group.
  // With dragonfly set, the global ports face group offsets 17 to 32 in falling order, one
  // offset class each, and the group table leads to a global port only for its own far group.
  // The programming runs in one process, so its code is compiled once and not
  // into every boot of every test.
  bit    router_request;
  int    router_own_group;
  int    router_fill;
  role_e router_spare_role;
  bit    router_dragonfly;
  event  router_done;

  task automatic program_router(int own_group = -1, int fill = 0, role_e spare_role = RoleUnused,
                                bit dragonfly = 1'b0);
    router_own_group  = own_group;
    router_fill       = fill;
    router_spare_role = spare_role;
    router_dragonfly  = dragonfly;
    router_request    = 1'b1;
    @(router_done);
  endtask

  initial begin : router_process
    forever begin
      wait (router_request);
      router_request = 1'b0;
      program_router_body(router_own_group, router_fill, router_spare_role, router_dragonfly);
      ->router_done;
    end
  end

  task automatic program_router_body(int own_group, int fill, role_e spare_role, bit dragonfly);
    int endpoint_ports[$];
    int local_ports[$];
    int global_ports[$];
    int onward[$];
    bit used[int];
    int index;
    int valid;
    int wanted;
    int rank;
    logic [31:0] data;

    env.own_group  = own_group >= 0 ? own_group : env.rand_range(0, NumGroups - 1);
    env.own_router = env.rand_range(0, NumRouters - 1);
    reg_write(reg_addr(RegOwn), (32'(env.own_group) << fld(FldOwnGroup
              )) | (32'(env.own_router) << fld(FldOwnRouter)));
    for (int p = 0; p < P; p++) begin
      env.role[p]      = p == P - 1 ? spare_role : default_role(p);
      env.allowance[p] = env.rand_range(0, 383);
    end

    // +global_ports=N turns local ports into global ones, from the highest, until N are global
    if ($value$plusargs("global_ports=%d", wanted)) begin
      ports_of(RoleGlobal, global_ports);
      for (int p = P - 1; p >= 0 && global_ports.size() < wanted; p--) begin
        if (env.role[p] != RoleLocal) continue;
        env.role[p] = RoleGlobal;
        global_ports.push_back(p);
      end
    end
    ports_of(RoleEndpoint, endpoint_ports);
    ports_of(RoleLocal, local_ports);
    ports_of(RoleGlobal, global_ports);
    used[env.group_index(env.own_group)] = 1'b1;
    rank = 0;
    for (int p = 0; p < P; p++) begin
      if (env.role[p] == RoleGlobal && dragonfly) begin
        index = GlobalSlots + GlobalSlots - 1 - rank % GlobalSlots;
        used[index] = 1'b1;
        env.far_group[p] = env.index_group(index);
        rank++;
      end else if (env.role[p] == RoleGlobal) begin
        env.far_group[p] = env.index_group(free_index(used));
      end else begin
        env.far_group[p] = env.rand_range(0, NumGroups - 1);
      end
      reg_write(reg_addr(RegPortCfg, p), (32'(env.role[p]) << fld(FldRole
                )) | (32'(env.allowance[p]) << fld(FldAllowance)));
      reg_write(reg_addr(RegPortFar, p), 32'(env.far_group[p]) << fld(FldFarGroup));
    end

    // Endpoints and other routers
    for (int e = 0; e < NumEndpoints; e++)
      table_write(2, e, entry_of(endpoint_ports[e%endpoint_ports.size()]));
    for (int r = 0; r < NumRouters; r++) begin
      if (r != env.own_router) table_write(1, r, entry_of(local_ports[r%local_ports.size()]));
    end

    // Groups: the far group of each global port, then more through global and local ports.
    // A dragonfly reaches every other group through the router that holds its link.
    foreach (global_ports[g])
      table_write(0, env.group_index(env.far_group[global_ports[g]]), entry_of(global_ports[g]));
    for (int g = 0; g < global_ports.size() * 2; g++) begin
      if (dragonfly) table_write(0, free_index(used), entry_of(local_ports[g%local_ports.size()]));
      else table_write(0, free_index(used), entry_of(global_ports[g%global_ports.size()]));
    end
    for (int g = 0; g < global_ports.size() * 3; g++)
      table_write(0, free_index(used), entry_of(local_ports[g%local_ports.size()]));
    valid  = global_ports.size() * 6;
    onward = local_ports;
    foreach (global_ports[g]) onward.push_back(global_ports[g]);
    for (int i = 0; i < GroupEntries && valid < fill; i++) begin
      if (used.exists(i) || i % 97 == 5 || i == 102) continue;
      used[i] = 1'b1;
      table_write(0, i, entry_of(onward[valid%onward.size()]));
      valid++;
    end

    // Misses: a valid entry toward the spare port and one beyond the last port,
    // where the group table has those indices
    if (GroupEntries > 5) table_write(0, 5, entry_of(P - 1));
    if (P < 64 && GroupEntries > 102) table_write(0, 102, entry_of(P + 3));
    swap();
    env.build_dests();

    // Read back one entry of each table from a random port
    table_read(env.rand_range(0, P - 1), 2, 3, 1'b1, data);
    if (data !== 32'(env.versions[$].endpoint_entry[3]))
      env.fail($sformatf("endpoint entry 3 reads %08h", data));
    table_read(env.rand_range(0, P - 1), 0, 5 % GroupEntries, 1'b1, data);
    if (data !== 32'(env.versions[$].group_entry[5%GroupEntries]))
      env.fail($sformatf("group entry %0d reads %08h", 5 % GroupEntries, data));
  endtask

  // BUILD decides whether the model allows non-minimal routes; +expect_minimal forbids them
  task automatic read_build();
    logic [31:0] data;
    reg_read(reg_addr(RegBuild), data);
    if (data[fld(FldBuildNonmin)] !== Cfg.en_nonminimal)
      env.fail($sformatf(
               "BUILD %08h, the build has non-minimal routing %0d", data, Cfg.en_nonminimal));
    env.nonmin_allowed = data[fld(FldBuildNonmin)] && !$test$plusargs("expect_minimal");
  endtask

  task automatic boot(int own_group = -1, int fill = 0, role_e spare_role = RoleUnused,
                      bit dragonfly = 1'b0);
    reset_all();
    wait_core_ready();
    read_build();
    program_router(own_group, fill, spare_role, dragonfly);
  endtask

  // Ports stay awake for the whole test, so neither latency nor the adaptive
  // cost sees a wake. Without PWR_IDLE in the header the idle time keeps its
  // reset value.
  task automatic boot_awake(int own_group = -1, int fill = 0, role_e spare_role = RoleUnused);
    reset_all();
    wait_core_ready();
    read_build();
    if (elh_regs_offset(int'(RegPwrIdle)) >= 0)
      reg_write(reg_addr(RegPwrIdle), 32'hFFFF << fld(FldIdleTime));
    program_router(own_group, fill, spare_role);
  endtask

  // --------------------------------------------------------------------------
  // Traffic control
  // --------------------------------------------------------------------------
  task automatic set_line_rate();
    for (int p = 0; p < P; p++) begin
      env.inject_num[p] = ReadyNum;
      env.inject_den[p] = ReadyDen;
      env.ready_num[p]  = ReadyNum;
      env.ready_den[p]  = ReadyDen;
      env.drain_num[p]  = 1;
      env.drain_den[p]  = 1;
    end
  endtask

  task automatic set_backpressure();
    for (int p = 0; p < P; p++) begin
      env.ready_num[p]  = env.rand_range(4, ReadyNum);
      env.ready_den[p]  = ReadyDen;
      env.drain_num[p]  = env.rand_range(2, 7);
      env.drain_den[p]  = 17;
      env.cable_up[p]   = env.rand_range(1, 170);
      env.cable_down[p] = env.rand_range(1, 170);
    end
    env.cable_up[env.rand_range(0, P-1)]   = 170;
    env.cable_down[env.rand_range(0, P-1)] = 170;
  endtask

  // Equal cables on every port, each allowance set to the credits in flight at line rate
  task automatic set_cables(int delay);
    for (int p = 0; p < P; p++) begin
      env.cable_up[p]   = delay;
      env.cable_down[p] = delay;
      env.allowance[p]  = ((2 * delay + 10) * ReadyNum) / ReadyDen;
      reg_write(reg_addr(RegPortCfg, p), (32'(env.role[p]) << fld(FldRole
                )) | (32'(env.allowance[p]) << fld(FldAllowance)));
    end
  endtask

  task automatic generate_all(bit on);
    for (int p = 0; p < P; p++) env.generate_on[p] = on && env.role[p] != RoleUnused;
  endtask

  task automatic run_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    forever begin
      repeat (16) @(posedge clk);
      waited += 16;
      if (env.owed() == 0 && env.links_idle()) break;
      if (waited > limit) env.fail({"traffic did not drain:", env.describe_owed()});
    end
    repeat (16) @(posedge clk);
    check_commit_idle("quiet point");
  endtask

  task automatic wait_done(elh_tb_packet pkt, int limit);
    int waited;
    waited = 0;
    while (!pkt.done) begin
      @(posedge clk);
      waited++;
      if (waited > limit)
        env.fail($sformatf("packet %0d from port %0d not delivered", pkt.id, pkt.src));
    end
  endtask

  function automatic void discard(elh_tb_packet pkt);
    pkt.malformed = 1'b1;
    env.live.delete(pkt.id);
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_regs();
    logic [31:0] data;
    logic [31:0] own_value;
    int port;
    int ports;
    reset_all();
    wait_core_ready();

    // Reset values
    reg_expect(reg_addr(RegConfig), (32'(P) << fld(FldCfgPorts)) | (32'(T) << fld(FldCfgTiles
               )) | (32'(NumGroups) << fld(FldCfgGroups)), "CONFIG");
    reg_expect(reg_addr(RegBuild), (32'(Cfg.en_nonminimal) << fld(FldBuildNonmin
               )) | (32'(Cfg.en_sleep) << fld(FldBuildSleep)) | (32'(Cfg.en_counters) << fld(
               FldBuildCounters)), "BUILD");
    reg_expect(reg_addr(RegOwn), 32'h0, "OWN");
    reg_expect(reg_addr(RegStatus), 32'h0, "STATUS");
    reg_expect(reg_addr(RegSwap), 32'h0, "SWAP");
    reg_expect(reg_addr(RegTblIndex), 32'h0, "TBL_INDEX");
    for (int p = 0; p < P; p++) begin
      reg_expect(reg_addr(RegPortCfg, p), 32'h0, "PORT_CFG");
      reg_expect(reg_addr(RegPortFar, p), 32'h0, "PORT_FAR");
    end

    // Read and write back
    own_value = (32'(env.rand_range(0, NumGroups - 1)) << fld(FldOwnGroup)) |
        (32'(env.rand_range(0, 31)) << fld(FldOwnRouter));
    reg_write(reg_addr(RegOwn), own_value);
    reg_expect(reg_addr(RegOwn), own_value, "OWN");
    port = env.rand_range(0, P - 1);
    reg_write(reg_addr(RegPortCfg, port), 32'h0155_0002);
    reg_expect(reg_addr(RegPortCfg, port), 32'h0155_0002, "PORT_CFG");
    reg_write(reg_addr(RegPortFar, port), 32'h0000_01A5);
    reg_expect(reg_addr(RegPortFar, port), 32'h0000_01A5, "PORT_FAR");

    // Access errors leave no effect
    reg_read(reg_addr(RegOwn) + 2, data, 1'b1);
    reg_write(reg_addr(RegOwn) + 1, 32'h0, 1'b1);
    reg_write(reg_addr(RegOwn), 32'h0, 1'b1, 4'h7);
    reg_write(reg_addr(RegOwn), 32'h0, 1'b1, 4'h0);
    reg_expect(reg_addr(RegOwn), own_value, "OWN after refused writes");
    reg_read('h000C, data, 1'b1);
    reg_read('h001C, data, 1'b1);
    reg_read('h0028, data, 1'b1);
    reg_read('h0038, data, 1'b1);
    reg_read('h0814, data, 1'b1);
    reg_read('h09FC, data, 1'b1);
    reg_read(reg_addr(RegPortCfg, P), data, 1'b1);
    reg_write(reg_addr(RegPortFar, P), 32'h1, 1'b1);
    reg_write(reg_addr(RegId), 32'h0, 1'b1);
    reg_write(reg_addr(RegConfig), 32'h0, 1'b1);
    reg_write(reg_addr(RegBuild), 32'h0, 1'b1);
    reg_write(reg_addr(RegStatus), 32'h7, 1'b1);
    reg_expect(reg_addr(RegId), IdValue, "ID after a refused write");
    reg_read('h0FFC, data, 1'b1);
    reg_write(reg_addr(RegReservedErr) + 'h40, 32'h1, 1'b1);
    // Offset +0x7C of a port's counter block is the high word of counter 15
    reg_read(reg_addr(RegReservedCounter) + 'h20 * (P - 1) + 4 * 7, data, !Cfg.en_counters);
    reg_write(reg_addr(RegReservedCounter) + 4, 32'h1, 1'b1);

    // Adaptive and power registers
    reg_expect(reg_addr(RegAdapt), spec_reset(RegAdapt), "ADAPT");
    reg_expect(reg_addr(RegPwrIdle), spec_reset(RegPwrIdle), "PWR_IDLE");
    reg_expect(reg_addr(RegPwrWindow), spec_reset(RegPwrWindow), "PWR_WINDOW");
    reg_expect(reg_addr(RegPwrShed), spec_reset(RegPwrShed), "PWR_SHED");
    reg_expect(reg_addr(RegPwrAwake), spec_reset(RegPwrAwake), "PWR_AWAKE");
    data = $urandom;
    reg_write(reg_addr(RegAdapt), data);
    reg_expect(reg_addr(RegAdapt), data & (spec_mask(FldHintWeight) | spec_mask(FldDivert
               ) | spec_mask(FldReturn) | spec_mask(FldWakeCost)), "ADAPT");
    // The link models check sleep requests against the programmed idle time
    data = $urandom;
    if (int'(data & spec_mask(FldIdleTime)) < elh_tb_sleep_pkg::idle_time)
      elh_tb_sleep_pkg::idle_time = int'(data & spec_mask(FldIdleTime));
    reg_write(reg_addr(RegPwrIdle), data);
    elh_tb_sleep_pkg::idle_time = int'(data & spec_mask(FldIdleTime));
    reg_expect(reg_addr(RegPwrIdle), data & spec_mask(FldIdleTime), "PWR_IDLE");
    data = $urandom;
    reg_write(reg_addr(RegPwrWindow), data);
    reg_expect(reg_addr(RegPwrWindow), data & spec_mask(FldWindow), "PWR_WINDOW");
    data = $urandom;
    reg_write(reg_addr(RegPwrShed), data);
    reg_expect(reg_addr(RegPwrShed), data & (spec_mask(FldShedBelow) | spec_mask(FldRestoreAbove)),
               "PWR_SHED");
    data = $urandom;
    reg_write(reg_addr(RegPwrAwake), data);
    reg_expect(reg_addr(RegPwrAwake), data & (spec_mask(FldAwakeMin) | spec_mask(FldBankMargin)),
               "PWR_AWAKE");

    // Commit limit: a quarter of one tile column's row buffers, by CONFIG
    reg_read(reg_addr(RegConfig), data);
    ports = int'((data & spec_mask(FldCfgPorts)) >> fld(FldCfgPorts));
    reg_expect(reg_addr(RegAdaptLimit), 32'(ports * RowDepth / 4), "ADAPT_LIMIT");
    if (32'(ports * RowDepth / 4) != spec_reset(RegAdaptLimit))
      env.fail($sformatf("CONFIG gives %0d ports, the build %0d", ports, P));
    for (int round = 0; round < 4; round++) begin
      data = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : $urandom;
      reg_write(reg_addr(RegAdaptLimit), data);
      reg_expect(reg_addr(RegAdaptLimit), data & spec_mask(FldCommitLimit), "ADAPT_LIMIT");
    end
    reg_write(reg_addr(RegAdaptLimit), 32'h1234, 1'b1, 4'h3);
    reg_write(reg_addr(RegAdaptLimit) + 2, 32'h1234, 1'b1);
    reg_expect(reg_addr(RegAdaptLimit), data & spec_mask(FldCommitLimit),
               "ADAPT_LIMIT after refused writes");

    // Committed counts: zero at reset, read-only, none beyond the last port
    for (int p = 0; p < P; p++) reg_expect(commit_addr(p), 32'h0, "COMMIT");
    for (int round = 0; round < 3; round++) begin
      port = round == 0 ? 0 : round == 1 ? P - 1 : env.rand_range(0, P - 1);
      reg_write(commit_addr(port), 32'h0003_0003, 1'b1);
      reg_write(commit_addr(port), $urandom, 1'b1);
      reg_expect(commit_addr(port), 32'h0, "COMMIT after a refused write");
    end
    reg_read(commit_addr(0) + 1, data, 1'b1);
    for (int p = P; p < 64; p++) begin
      reg_read(commit_addr(p), data, 1'b1);
      reg_write(commit_addr(p), 32'h1, 1'b1);
    end
    reg_read(commit_addr(64), data, 1'b1);

    // Table selects and indices out of range
    reg_write(reg_addr(RegTblIndex), 32'h3 << fld(FldTable));
    reg_write(reg_addr(RegTblData), 32'h81, 1'b1);
    reg_read(reg_addr(RegTblData), data, 1'b1);
    reg_write(reg_addr(RegTblIndex), 32'(GroupEntries) << fld(FldIndex));
    reg_write(reg_addr(RegTblData), 32'h81, 1'b1);
    reg_write(reg_addr(RegTblIndex), (32'h1 << fld(FldTable)) | 32'(NumRouters));
    reg_write(reg_addr(RegTblData), 32'h81, 1'b1);
    reg_write(reg_addr(RegTblIndex), (32'h2 << fld(FldTable)) | 32'(NumEndpoints));
    reg_write(reg_addr(RegTblData), 32'h81, 1'b1);
    reg_read(reg_addr(RegTblData), data, 1'b1);
    if (P < 64) begin
      reg_write(reg_addr(RegTblIndex), (32'h2 << fld(FldTable)) | (32'(P) << fld(FldReadPort)));
      reg_read(reg_addr(RegTblData), data, 1'b1);
    end

    // Shadow write, swap, active read, background copy
    table_write(2, 7, 8'h85);
    table_read(P - 1, 2, 7, 1'b0, data);
    if (data !== 32'h85) env.fail($sformatf("shadow endpoint entry reads %08h", data));
    table_read(0, 2, 7, 1'b1, data);
    if (data !== 32'h00)
      env.fail($sformatf("active endpoint entry reads %08h before the swap", data));
    swap();
    reg_read(reg_addr(RegStatus), data);
    if (data[fld(FldStatusActive)] !== 1'b1)
      env.fail($sformatf("STATUS %08h after one swap", data));
    table_read(0, 2, 7, 1'b1, data);
    if (data !== 32'h85)
      env.fail($sformatf("active endpoint entry reads %08h after the swap", data));
    table_write(0, GroupEntries - 1, 8'hBF);
    table_read(1, 2, 7, 1'b0, data);
    if (data !== 32'h85)
      env.fail($sformatf("shadow endpoint entry reads %08h after the copy", data));
    table_read(1, 0, GroupEntries - 1, 1'b0, data);
    if (data !== 32'hBF) env.fail($sformatf("shadow group entry reads %08h", data));
    swap();
    reg_read(reg_addr(RegStatus), data);
    if (data[fld(FldStatusActive)] !== 1'b0)
      env.fail($sformatf("STATUS %08h after two swaps", data));
    table_read(P - 1, 0, GroupEntries - 1, 1'b1, data);
    if (data !== 32'hBF) env.fail($sformatf("active group entry reads %08h", data));
  endtask

  // One packet between every pair of roles, every input level
  task automatic test_pairs();
    role_e roles[4] = '{RoleEndpoint, RoleLocal, RoleGlobal, RoleUnused};
    int src;
    int dst;
    int candidates[$];
    elh_tb_packet pkt;
    dest_t dest;
    int count;
    boot();
    count = 0;
    foreach (roles[i]) begin
      ports_of(roles[i], candidates);
      src = candidates[$urandom%candidates.size()];
      foreach (roles[j]) begin
        ports_of(roles[j], candidates);
        dst = candidates[$urandom%candidates.size()];
        for (int level = 0; level < NumLevels; level++) begin
          if (roles[i] != RoleUnused && !level_allowed(roles[i], level)) continue;
          if (roles[i] == RoleUnused && level > 0) continue;
          for (int tclass = 0; tclass < 2; tclass++) begin
            if (roles[j] == RoleUnused) begin
              dest = env.miss_dests[$urandom%env.miss_dests.size()];
              pkt = env.make_packet(src, tclass * 4 + level, env.header_data(dest, tclass),
                                    env.rand_range(1, 9));
            end else begin
              pkt = env.packet_to(src, dst, env.rand_range(1, 9), level, tclass);
            end
            count++;
            wait_quiet(3000);
          end
        end
      end
    end
    if (count < 40) env.fail($sformatf("only %0d packets sent", count));
  endtask

  task automatic test_random(int cycles);
    boot();
    env.interleave = 1'b1;
    set_line_rate();
    set_backpressure();
    generate_all(1'b1);
    run_cycles(cycles);
    generate_all(1'b0);
    wait_quiet(60000);
    $display("routes: %0d minimal, %0d diverted", env.minimal_count, env.diverted_count);
    if (env.flits_out < longint'(cycles))
      env.fail($sformatf("only %0d flits delivered", env.flits_out));
    check_counters();
  endtask

  task automatic test_route_miss();
    int src;
    int dst;
    int sources[$];
    elh_tb_packet pkt;
    dest_t dest;
    int tclass;
    elh_tb_packet dropped[$];
    boot();
    env.interleave = 1'b1;
    ports_of(RoleLocal, sources);
    for (int round = 0; round < 40; round++) begin
      src    = sources[$urandom%sources.size()];
      tclass = int'($urandom % 2);
      case (round % 3)
        0: begin
          dest = env.miss_dests[$urandom%env.miss_dests.size()];
          pkt = env.make_packet(
              src,
              tclass * 4 + env.rand_range(
                  0, 3
              ),
              env.header_data(
                  dest, tclass
              ),
              env.rand_range(
                  1, 9)
          );
        end
        1: begin
          // Level error: level 3 toward a global port
          do dst = env.pick_output(); while (env.role[dst] != RoleGlobal);
          pkt = env.packet_to(src, dst, env.rand_range(1, 9), 3, tclass);
        end
        default: begin
          dest = env.miss_dests[$urandom%env.miss_dests.size()];
          dest.nonmin = 1'b1;
          dest.inter_group = dest.group;
          dest.group = env.rand_range(0, NumGroups - 1);
          pkt =
              env.make_packet(src, tclass * 4, env.header_data(dest, tclass), env.rand_range(1, 9));
        end
      endcase
      dropped.push_back(pkt);
      // A good packet behind it on the same VC
      dst = env.pick_output();
      if (env.role[dst] == RoleGlobal && pkt.in_vc % 4 == 3) dst = sources[0];
      pkt = env.packet_to(src, dst, env.rand_range(1, 9), pkt.in_vc % 4, pkt.in_vc / 4);
      if (round % 8 == 7) wait_quiet(5000);
    end
    wait_quiet(10000);
    foreach (dropped[i]) begin
      if (dropped[i].delivered_head || !dropped[i].head_taken || !env.may_drop(dropped[i])) begin
        env.fail($sformatf(
                 "packet %0d was not dropped as a route miss or level error", dropped[i].id));
      end
    end
    if (dropped.size() != 40) env.fail("route miss cases missing");
  endtask

  task automatic test_malformed();
    int endpoint_ports[$];
    int global_ports[$];
    int local_ports[$];
    int src;
    elh_tb_packet first;
    elh_tb_packet second;
    elh_tb_packet pkt;
    dest_t dest;
    boot();
    ports_of(RoleEndpoint, endpoint_ports);
    ports_of(RoleGlobal, global_ports);
    ports_of(RoleLocal, local_ports);
    for (int round = 0; round < 6; round++) begin
      // Group beyond the last
      src = local_ports[$urandom%local_ports.size()];
      dest = env.pick_dest(env.pick_output());
      dest.group = env.rand_range(NumGroups, 1023);
      dest.nonmin = 1'b0;
      pkt = env.make_packet(src, 1, env.header_data(dest, 0), env.rand_range(1, 9));
      void'(env.packet_to(src, endpoint_ports[0], env.rand_range(1, 9), 1, 0));

      // Class differs from vc[2]
      dest = env.pick_dest(env.pick_output());
      pkt  = env.make_packet(src, 4 + 0, env.header_data(dest, 0), env.rand_range(1, 9));
      pkt  = env.make_packet(src, 0 + 2, env.header_data(dest, 1), env.rand_range(1, 9));
      void'(env.packet_to(src, endpoint_ports[0], env.rand_range(1, 9), 0, 1));

      // Level not allowed for the arriving role
      src = endpoint_ports[$urandom%endpoint_ports.size()];
      pkt = env.make_packet(
          src,
          env.rand_range(
              1, 3
          ),
          env.header_data(
              env.pick_dest(local_ports[0]), 0
          ),
          env.rand_range(
              1, 9)
      );
      void'(env.packet_to(src, local_ports[0], env.rand_range(1, 9)));
      src = global_ports[$urandom%global_ports.size()];
      pkt = env.make_packet(src, 4, env.header_data(env.pick_dest(endpoint_ports[0]), 1),
                            env.rand_range(1, 9));
      void'(env.packet_to(src, endpoint_ports[0], env.rand_range(1, 9)));

      // Spare port: every packet is malformed
      pkt = env.make_packet(P - 1, 1, env.header_data(env.pick_dest(endpoint_ports[0]), 0),
                            env.rand_range(1, 9));

      // Head on an open VC: the flits behind it extend the open packet
      src = local_ports[$urandom%local_ports.size()];
      first = env.packet_to(src, endpoint_ports[0], 4, 0, 0, 1'b0);
      second = env.packet_to(src, endpoint_ports[1%endpoint_ports.size()], 3, 0, 0, 1'b0);
      for (int i = 0; i < 3; i++) env.tx_q[src][0].push_back(first.sent[i]);
      for (int i = 0; i < 3; i++) env.tx_q[src][0].push_back(second.sent[i]);
      void'(env.packet_to(src, endpoint_ports[0], env.rand_range(1, 9), 0, 0));

      // Body and tail without a head
      pkt = env.packet_to(src, endpoint_ports[0], 3, 0, 0, 1'b0);
      env.tx_q[src][0].push_back(pkt.sent[1]);
      env.tx_q[src][0].push_back(pkt.sent[2]);
      discard(pkt);
      void'(env.packet_to(src, endpoint_ports[0], env.rand_range(1, 9), 0, 0));
      wait_quiet(5000);
      if (!first.done || first.taken.size() != 5)
        env.fail("packet behind a dropped head was not extended");
    end
  endtask

  task automatic test_overlong();
    int local_ports[$];
    int src;
    int dst;
    elh_tb_packet pkt;
    elh_tb_packet longer[$];
    boot();
    env.interleave = 1'b1;
    ports_of(RoleLocal, local_ports);
    for (int round = 0; round < 12; round++) begin
      src = local_ports[$urandom%local_ports.size()];
      dst = env.pick_output();
      pkt = env.packet_to(src, dst, round == 0 ? 9 : env.rand_range(10, 20));
      longer.push_back(pkt);
      void'(env.packet_to(src, dst, env.rand_range(1, 9), pkt.in_vc % 4, pkt.in_vc / 4));
      void'(env.packet_to(src, env.pick_output(), env.rand_range(1, 9)));
    end
    wait_quiet(10000);
    foreach (longer[i]) begin
      if (!longer[i].done || longer[i].taken.size() != 9 || longer[i].overlong != (longer[i].sent.size() > 9)) begin
        env.fail($sformatf(
                 "packet %0d of %0d flits not cut at nine", longer[i].id, longer[i].sent.size()));
      end
    end
  endtask

  task automatic test_swap_flow();
    int endpoint_ports[$];
    int local_ports[$];
    int src;
    int old_port;
    int new_port;
    int endpoint;
    dest_t dest;
    elh_tb_packet earlier;
    elh_tb_packet later;
    elh_tb_packet stream[$];
    boot();
    ports_of(RoleEndpoint, endpoint_ports);
    ports_of(RoleLocal, local_ports);
    src      = local_ports[0];
    endpoint = env.rand_range(0, NumEndpoints - 1);
    old_port = int'(env.versions[$].endpoint_entry[endpoint][5:0]);
    new_port = endpoint_ports[(endpoint+1)%endpoint_ports.size()];
    dest     = '{env.own_group, env.own_router, endpoint, 1'b0, 0};

    // Delivered earlier the swap, routed later it
    earlier  = env.make_packet(src, 0, env.header_data(dest, 0), 5);
    wait_quiet(3000);
    table_write(2, endpoint, entry_of(new_port));
    swap();
    later = env.make_packet(src, 0, env.header_data(dest, 0), 5);
    wait_quiet(3000);
    if (earlier.out_port != old_port || later.out_port != new_port) begin
      env.fail($sformatf(
               "flow left on ports %0d and %0d, expected %0d and %0d",
               earlier.out_port,
               later.out_port,
               old_port,
               new_port
               ));
    end

    // The same flow streaming across a swap back
    table_write(2, endpoint, entry_of(old_port));
    for (int i = 0; i < 40; i++)
      stream.push_back(env.make_packet(src, 0, env.header_data(dest, 0), 3));
    run_cycles(60);
    swap();
    wait_quiet(5000);
    if (stream[0].version != env.versions.size() - 2 || stream[$].version != env.versions.size() - 1) begin
      env.fail("stream did not straddle the swap");
    end
  endtask

  task automatic test_swap_traffic();
    int endpoint_ports[$];
    int global_ports[$];
    int endpoint;
    int index;
    int count[int];
    boot();
    env.interleave = 1'b1;
    set_line_rate();
    for (int p = 0; p < P; p++) env.inject_num[p] = 5;
    ports_of(RoleEndpoint, endpoint_ports);
    ports_of(RoleGlobal, global_ports);
    generate_all(1'b1);
    run_cycles(800);

    // Move one endpoint
    endpoint = env.rand_range(0, NumEndpoints - 1);
    table_write(2, endpoint, entry_of(endpoint_ports[(endpoint+1)%endpoint_ports.size()]));
    swap();
    run_cycles(800);

    // Move one group
    do
      index = env.rand_range(0, GroupEntries - 1);
    while (!env.versions[$].group_entry[index][7] || index == 5);
    table_write(0, index, entry_of(global_ports[env.rand_range(0, global_ports.size()-1)]));
    swap();
    run_cycles(800);
    generate_all(1'b0);
    wait_quiet(20000);
    foreach (env.pkts[id]) if (env.pkts[id].done) count[env.pkts[id].version]++;
    for (int v = 1; v < env.versions.size(); v++) begin
      if (!count.exists(v)) env.fail($sformatf("no packet was routed by table version %0d", v));
    end
  endtask

  task automatic test_core_reset();
    logic [31:0] data;
    logic [31:0] limit;
    bit err;
    int src;
    longint reset_time;
    int local_ports[$];
    dest_t dest;
    elh_tb_packet first;
    boot();
    env.interleave = 1'b1;
    set_line_rate();
    limit = spec_reset(RegAdaptLimit) + 32'(env.rand_range(1, 1000));
    reg_write(reg_addr(RegAdaptLimit), limit);
    generate_all(1'b1);
    run_cycles(1500);
    generate_all(1'b0);
    ports_of(RoleLocal, local_ports);
    src  = local_ports[0];
    dest = env.pick_dest(src);

    // Core reset alone, in mid-traffic and with an APB access under way
    fork
      core_reset_async(40);
      begin
        run_cycles(10);
        apb_read(reg_addr(RegOwn), data, err);
        if (!err) env.fail("access during core reset completed without PSLVERR");
      end
    join

    // Access in the first pclk cycle later the release, sweep still running
    apb_read(reg_addr(RegId), data, err);
    if (!err) env.fail("access during the sweep completed without PSLVERR");

    // Packet presented when in_ready rises, access right later the sweep
    first = env.make_packet(src, 0, env.header_data(dest, 0), 1);
    @(posedge in_ready[src]);
    apb_read(reg_addr(RegId), data, err);
    if (err || data !== IdValue)
      env.fail($sformatf("first access after the sweep: PSLVERR %0d ID %08h", err, data));
    if (env.first_take_time[src] != env.first_ready_time[src]) begin
      env.fail($sformatf(
               "flit presented at the rise of in_ready taken at %0t, ready at %0t",
               env.first_take_time[src],
               env.first_ready_time[src]
               ));
    end
    if (!first.malformed) env.fail("packet taken on an unused port was not dropped");

    // Registers back at reset values
    reg_expect(reg_addr(RegOwn), 32'h0, "OWN after core reset");
    reg_expect(reg_addr(RegStatus), 32'h0, "STATUS after core reset");
    reg_expect(reg_addr(RegPortCfg, src), 32'h0, "PORT_CFG after core reset");
    reg_expect(reg_addr(RegAdaptLimit), spec_reset(RegAdaptLimit), "ADAPT_LIMIT after core reset");
    for (int p = 0; p < P; p++) reg_expect(commit_addr(p), 32'h0, "COMMIT after core reset");

    // Programmed again, traffic again
    program_router();
    generate_all(1'b1);
    run_cycles(1500);
    generate_all(1'b0);
    wait_quiet(20000);

    // Core reset half a pclk period before the completing edge of an ID read.
    // That edge is the first after the fall, so the read keeps its response.
    generate_all(1'b1);
    run_cycles(300);
    fork
      apb_read(reg_addr(RegId), data, err);
      begin
        wait (psel && penable && pready);
        @(negedge pclk);
        generate_all(1'b0);
        rst_n = 1'b0;
        env.core_reset();
        reset_time = $time;
        $display("core_reset: rst_n falls at %0t in the last pclk cycle of an ID read", reset_time);
        run_cycles(40);
        rst_n <= 1'b1;
      end
    join
    if (err || data !== IdValue)
      env.fail($sformatf("ID read met by a late core reset: PSLVERR %0d ID %08h", err, data));
    if (u_apb.last_end != reset_time + PclkPeriod / 2) begin
      env.fail($sformatf(
               "ID read met by a core reset at %0t completed at %0t, expected %0t",
               reset_time,
               u_apb.last_end,
               reset_time + PclkPeriod / 2
               ));
    end

    // Back from the reset
    if (in_ready[0] !== 1'b1) @(posedge in_ready[0]);
    reg_expect(reg_addr(RegId), IdValue, "ID after the late core reset");
    reg_expect(reg_addr(RegOwn), 32'h0, "OWN after the late core reset");
  endtask

  task automatic test_apb_reset();
    logic [31:0] data;
    logic [31:0] limit;
    logic [31:0] old_value;
    logic [31:0] new_value;
    bit err;
    bit aborted;
    int port;
    elh_tb_packet pkt;
    boot();
    env.interleave = 1'b1;
    set_line_rate();
    for (int p = 0; p < P; p++) env.inject_num[p] = 6;
    limit = spec_reset(RegAdaptLimit) + 32'(env.rand_range(1, 1000));
    reg_write(reg_addr(RegAdaptLimit), limit);
    generate_all(1'b1);
    run_cycles(500);
    for (int round = 0; round < 4; round++) begin
      port = env.rand_range(0, P - 1);
      reg_read(reg_addr(RegPortFar, port), old_value);
      new_value = old_value ^ 32'h155;

      // Packets routed while the abandoned write may land can see either far group
      if (round % 2 == 0) env.far_alt[port] = int'(new_value[9:0]);

      // Abandoned access
      fork
        begin
          if (round % 2 == 0)
            u_apb.transfer(1'b1, 16'(reg_addr(RegPortFar, port)), new_value, 4'hF, 1'b0, data, err,
                           aborted);
          else u_apb.transfer(1'b0, 16'(reg_addr(RegStatus)), '0, 4'h0, 1'b0, data, err, aborted);
        end
        begin
          repeat (env.rand_range(1, 6)) @(posedge pclk);
          random_delay(int'(PclkPeriod));
          presetn = 1'b0;
        end
      join
      repeat (3) @(posedge pclk);

      // Release and an access in the first pclk cycle later it
      fork
        begin
          @(posedge pclk);
          presetn <= 1'b1;
        end
        begin
          @(posedge clk);
          pkt = env.packet_to(env.rand_range(0, P - 2), env.pick_output(), env.rand_range(1, 9));
        end
      join_none
      apb_read(reg_addr(RegId), data, err);
      if (err || data !== IdValue)
        env.fail($sformatf("first access after APB reset: PSLVERR %0d data %08h", err, data));
      reg_read(reg_addr(RegPortFar, port), data);
      if (data !== old_value && !(round % 2 == 0 && data === new_value)) begin
        env.fail($sformatf("PORT_FAR[%0d] reads %08h after the abandoned write", port, data));
      end
      if (data !== old_value) begin
        env.far_alt[port]   = env.far_group[port];
        env.far_group[port] = int'(data[9:0]);
      end
      reg_expect(reg_addr(RegAdaptLimit), limit, "ADAPT_LIMIT after APB reset");
      run_cycles(200);
    end
    generate_all(1'b0);
    wait_quiet(20000);
  endtask

  task automatic test_apb_reset_copy();
    logic [31:0] data;
    logic [31:0] index_value;
    logic [31:0] other;
    bit err;
    bit aborted;
    int endpoint_ports[$];
    int local_ports[$];
    int router;
    int endpoint;
    boot();
    env.interleave = 1'b1;
    set_line_rate();
    for (int p = 0; p < P; p++) env.inject_num[p] = 6;
    ports_of(RoleEndpoint, endpoint_ports);
    ports_of(RoleLocal, local_ports);
    generate_all(1'b1);
    run_cycles(400);

    endpoint = env.rand_range(0, NumEndpoints - 1);
    table_write(2, endpoint, entry_of(endpoint_ports[(endpoint+1)%endpoint_ports.size()]));
    swap();

    // Table write held behind the copy, abandoned by an APB reset
    router = (env.own_router + 1) % NumRouters;
    index_value = (32'h1 << fld(FldTable)) | (32'(router) << fld(FldIndex));
    reg_write(reg_addr(RegTblIndex), index_value);
    fork
      u_apb.transfer(1'b1, 16'(reg_addr(RegTblData)), 32'(entry_of(local_ports[$])), 4'hF, 1'b0,
                     data, err, aborted);
      begin
        repeat (6) @(posedge pclk);
        random_delay(int'(PclkPeriod));
        presetn = 1'b0;
      end
    join
    if (!aborted) env.fail("table write completed before the copy ended");
    repeat (2) @(posedge pclk);
    fork
      begin
        @(posedge pclk);
        presetn <= 1'b1;
      end
    join_none
    apb_read(reg_addr(RegTblIndex), data, err);
    if (err || data !== index_value) begin
      env.fail($sformatf(
               "first access after APB reset: PSLVERR %0d TBL_INDEX %08h, expected %08h",
               err,
               data,
               index_value
               ));
    end

    // The abandoned write took effect everywhere or nowhere
    table_read(0, 1, router, 1'b0, data);
    table_read(P - 1, 1, router, 1'b0, other);
    if (data !== other)
      env.fail($sformatf("shadow router entry differs between ports: %08h %08h", data, other));
    if (data !== 32'(env.shadow.router_entry[router]) && data !== 32'(entry_of(
            local_ports[$]
        ))) begin
      env.fail($sformatf("shadow router entry reads %08h", data));
    end
    env.table_write(1, router, data[7:0]);
    swap();
    run_cycles(600);
    generate_all(1'b0);
    wait_quiet(20000);
  endtask

  task automatic test_deadlock();
    int first_port;
    int second_port;
    int endpoint_port;
    int global_port;
    bit found;
    boot();
    found = 1'b0;
    for (int r = 0; r < T && !found; r++) begin
      first_port  = -1;
      second_port = -1;
      for (int i = 0; i < T; i++) begin
        if (env.role[r*T+i] != RoleLocal) continue;
        if (first_port < 0) first_port = r * T + i;
        else if (second_port < 0) second_port = r * T + i;
      end
      found = second_port >= 0;
    end
    if (!found) env.fail("role plan has no tile row with two local ports");
    found = 1'b0;
    for (int c = 0; c < T && !found; c++) begin
      endpoint_port = -1;
      global_port   = -1;
      for (int j = 0; j < T; j++) begin
        if (env.role[j*T+c] == RoleEndpoint) endpoint_port = j * T + c;
        if (env.role[j*T+c] == RoleGlobal) global_port = j * T + c;
      end
      found = endpoint_port >= 0 && global_port >= 0;
    end
    if (!found) env.fail("role plan has no tile column with an endpoint and a global port");
    $display("deadlock case: inputs %0d %0d, outputs %0d (global) %0d (endpoint)", first_port,
             second_port, global_port, endpoint_port);
    env.interleave = 1'b1;
    for (int round = 0; round < 6; round++) begin
      env.ready_hold[endpoint_port] = 1'b1;
      env.ready_hold[global_port]   = 1'b1;
      for (int k = 0; k < 6; k++) begin
        void'(env.packet_to(first_port, global_port, 9, 0, round % 2));
        void'(env.packet_to(first_port, endpoint_port, 9, 1, round % 2));
        void'(env.packet_to(second_port, endpoint_port, 9, 1, round % 2));
        void'(env.packet_to(second_port, global_port, 9, 0, round % 2));
      end
      run_cycles(env.rand_range(200, 600));
      env.ready_hold[endpoint_port] = 1'b0;
      run_cycles(env.rand_range(0, 200));
      env.ready_hold[global_port] = 1'b0;
      wait_quiet(8000);
    end
  endtask

  // Faults in a held packet: kind, flit index, packet length
  task automatic ecc_case(int src, int dst, int kind, int index, int len, bit follow);
    elh_tb_packet target;
    elh_tb_packet next;
    logic [WordW-1:0] flip;
    int bit_a;
    int bit_b;
    int hits;
    env.ready_hold[dst] = 1'b1;
    for (int k = 0; k < 10; k++) void'(env.packet_to(src, dst, 8, 0, 0));
    target = env.packet_to(src, dst, len, 0, 0);
    if (follow) next = env.packet_to(src, dst, 4, 0, 0);
    run_cycles(400);
    if (target.taken.size() != len) env.fail("held packet was not taken whole");

    bit_a = env.rand_range(0, DataW);
    do bit_b = env.rand_range(0, DataW); while (bit_b == bit_a);
    flip = '0;
    flip[bit_a] = 1'b1;
    if (kind == EccDouble) flip[bit_b] = 1'b1;
    @(negedge clk);
    hook_port = src;
    hook_data = target.sent[index].data;
    hook_flip = flip;
    hook_go   = 1'b1;
    @(negedge clk);
    hook_go = 1'b0;
    hits = 0;
    for (int b = 0; b < NumBanks; b++) hits += hook_hits[src][b];
    if (hits != 1)
      env.fail($sformatf(
               "flit %0d of packet %0d found %0d times in the input buffer", index, target.id, hits
               ));
    target.ecc_kind = kind;
    target.ecc_index = index;
    env.ready_hold[dst] = 1'b0;
    wait_quiet(6000);
    if (!target.done)
      env.fail($sformatf("packet %0d with an ECC fault did not complete", target.id));
    if (follow && !next.done) env.fail("packet behind a double-bit error did not arrive whole");
  endtask

  task automatic test_ecc();
    int local_ports[$];
    int endpoint_ports[$];
    int src;
    int dst;
    boot();
    ports_of(RoleLocal, local_ports);
    ports_of(RoleEndpoint, endpoint_ports);
    src = local_ports[$urandom%local_ports.size()];
    dst = endpoint_ports[$urandom%endpoint_ports.size()];
    ecc_case(src, dst, EccSingle, 0, 5, 1'b0);
    ecc_case(src, dst, EccSingle, 2, 5, 1'b0);
    ecc_case(src, dst, EccSingle, 4, 5, 1'b0);
    ecc_case(src, dst, EccDouble, 0, 5, 1'b0);
    ecc_case(src, dst, EccDouble, 2, 5, 1'b0);
    ecc_case(src, dst, EccDouble, 4, 5, 1'b1);
    ecc_case(src, dst, EccDouble, 0, 1, 1'b1);
  endtask

  `include "dv/top/tb_errors.svh"

  task automatic test_latency(int pairs);
    int sources[$];
    int src;
    int dst;
    int level;
    elh_tb_packet pkt;
    boot_awake();
    env.latency_check = 1'b1;
    for (int p = 0; p < P; p++) if (env.role[p] != RoleUnused) sources.push_back(p);
    for (int i = 0; i < sources.size(); i++) begin
      for (int j = 0; j < sources.size(); j++) begin
        if (pairs > 0 && $urandom % (sources.size() * sources.size()) >= pairs) continue;
        src   = sources[i];
        dst   = sources[j];
        level = env.pick_level(env.role[src], env.role[dst]);
        if (level < 0) continue;
        pkt = env.packet_to(src, dst, env.rand_range(1, 9), level);
        wait_done(pkt, 500);
        run_cycles(12);
      end
    end
    wait_quiet(2000);
    $display("MEASURE latency_max_cycles %0d", env.latency_max);
    $display("MEASURE latency_nonmin_max_cycles %0d (%0d non-minimal packets)",
             env.latency_nonmin_max, env.diverted_count);
    if (env.latency_max > LatencyLimit) env.fail($sformatf("latency %0d cycles", env.latency_max));
    if (env.latency_nonmin_max > LatencyLimitNonmin)
      env.fail($sformatf("non-minimal latency %0d cycles", env.latency_nonmin_max));
  endtask

  // --------------------------------------------------------------------------
  // Adaptive routing
  // --------------------------------------------------------------------------
  function automatic dest_t group_dest(int group);
    return
    '{group, env.rand_range(0, NumRouters - 1), env.rand_range(0, NumEndpoints - 1), 1'b0, 0}
    ;
  endfunction

  function automatic logic [DataW-1:0] flow_header(dest_t dest, int tclass, bit ordered);
    logic [DataW-1:0] bits;
    dest.nonmin = 1'b0;
    bits = env.header_data(dest, tclass);
    bits[HdrOrderedBit] = ordered;
    return bits;
  endfunction

  // Ordered packet to a destination that the tables map to dst, so it takes exactly dst
  function automatic elh_tb_packet fixed_packet(int src, int dst, int in_vc, int len);
    dest_t choices[$];
    foreach (env.dests[dst][i]) if (!env.dests[dst][i].nonmin) choices.push_back(env.dests[dst][i]);
    if (choices.size() == 0) env.fail($sformatf("no destination maps to port %0d", dst));
    return env.make_packet(
        src, in_vc, flow_header(choices[$urandom%choices.size()], in_vc / NumLevels, 1'b1), len
    );
  endfunction

  // Exactly fills the far buffer share of one VC: its reserved entry, plus the
  // whole shared part when shared is set
  task automatic fill_vc(int dst, int in_vc, bit shared, ref int sources[$],
                         ref elh_tb_packet filler[$]);
    int flits;
    int len;
    int src;
    flits = shared ? FarDepth - NumVcs + 1 : 1;
    while (flits > 0) begin
      len = flits < MaxPacketFlits ? flits : MaxPacketFlits;
      do src = sources[$urandom%sources.size()]; while (src == dst);
      filler.push_back(fixed_packet(src, dst, in_vc, len));
      flits -= len;
    end
  endtask

  task automatic wait_all(ref elh_tb_packet pkts[$], input int limit, input string what);
    int waited;
    int left;
    waited = 0;
    forever begin
      left = 0;
      foreach (pkts[i]) if (!pkts[i].done) left++;
      if (left == 0) break;
      if (waited > limit) env.fail($sformatf("%0d %s packets not delivered", left, what));
      run_cycles(16);
      waited += 16;
    end
  endtask

  // Every VC a diverted packet could take is full while the minimal port crawls
  task automatic test_nonmin_full();
    int local_ports[$];
    int global_ports[$];
    int endpoint_ports[$];
    int sources[$];
    int minimal;
    int group;
    int src;
    int on_minimal;
    elh_tb_packet filler[$];
    elh_tb_packet flow[$];
    boot(-1, 64);
    ports_of(RoleLocal, local_ports);
    ports_of(RoleGlobal, global_ports);
    ports_of(RoleEndpoint, endpoint_ports);
    sources = local_ports;
    foreach (endpoint_ports[i]) sources.push_back(endpoint_ports[i]);
    minimal = global_ports[$urandom%global_ports.size()];
    group = env.far_group[minimal];
    env.interleave = 1'b1;

    // Far buffers of every other local and global port stop draining and fill up
    foreach (local_ports[i]) begin
      env.drain_num[local_ports[i]] = 0;
      fill_vc(local_ports[i], 0, 1'b1, sources, filler);
      fill_vc(local_ports[i], 1, 1'b0, local_ports, filler);
    end
    foreach (global_ports[i]) begin
      if (global_ports[i] == minimal) continue;
      env.drain_num[global_ports[i]] = 0;
      fill_vc(global_ports[i], 0, 1'b1, sources, filler);
    end
    wait_all(filler, 20000, "filler");

    // A stopped link model may still drain up to two flits on saved tokens, so
    // once the fill is in, three more flits go on level 2 from global ports,
    // off the flow's input VC, and take whatever room those tokens made.
    foreach (local_ports[i]) begin
      for (int k = 0; k < 3; k++) begin
        void'(fixed_packet(global_ports[k%global_ports.size()], local_ports[i], 2, 1));
      end
    end
    foreach (global_ports[i]) begin
      if (global_ports[i] == minimal) continue;
      for (int k = 0; k < 3; k++) void'(fixed_packet(minimal, global_ports[i], 1, 1));
    end
    run_cycles(200);

    // Minimal port congested: full, then draining at a quarter of line rate
    env.drain_num[minimal] = 0;
    filler.delete();
    fill_vc(minimal, 0, 1'b1, sources, filler);
    wait_all(filler, 5000, "filler");
    env.drain_num[minimal] = ReadyNum;
    env.drain_den[minimal] = 4 * ReadyDen;

    for (int k = 0; k < 48; k++) begin
      src = sources[$urandom%sources.size()];
      flow.push_back(env.make_packet(
                     src, 0, flow_header(group_dest(group), 0, 1'b0), env.rand_range(1, 4)));
    end
    run_cycles(2500);
    on_minimal = 0;
    foreach (flow[i]) begin
      if (!flow[i].delivered_head) continue;
      if (flow[i].out_port != minimal)
        env.fail($sformatf(
                 "packet %0d left on port %0d, whose VC had no credit", flow[i].id, flow[i].out_port
                 ));
      on_minimal++;
    end
    $display("nonmin_full: %0d of %0d packets left on minimal port %0d while the rest waited",
             on_minimal, flow.size(), minimal);

    // Release: everything drains, nothing lost
    for (int p = 0; p < P; p++) begin
      env.drain_num[p] = 1;
      env.drain_den[p] = 1;
    end
    wait_quiet(30000);
    $display("routes: %0d minimal, %0d diverted", env.minimal_count, env.diverted_count);
  endtask

  // A table swap between two packets of one flow that has non-minimal candidates
  task automatic test_swap_nonmin();
    int local_ports[$];
    int global_ports[$];
    int onward[$];
    int src;
    int old_port;
    int new_port;
    int group;
    int old_version;
    int port;
    logic [7:0] old_entries[GroupEntries];
    dest_t dest;
    elh_tb_packet earlier;
    elh_tb_packet later;
    elh_tb_packet stream[$];
    boot_awake(-1, 64);
    ports_of(RoleLocal, local_ports);
    ports_of(RoleGlobal, global_ports);
    onward = local_ports;
    foreach (global_ports[i]) onward.push_back(global_ports[i]);
    src      = local_ports[0];
    old_port = global_ports[$urandom%global_ports.size()];
    group    = env.far_group[old_port];
    new_port = local_ports[1+$urandom%(local_ports.size()-1)];
    dest     = group_dest(group);

    // A high hint on both minimal ports pushes the flow onto its candidates
    foreach (hint_force[p]) hint_force[p] = 0;
    hint_force[old_port] = 7;
    hint_force[new_port] = 7;
    run_cycles(8);

    earlier = env.make_packet(src, 0, flow_header(dest, 0, 1'b0), 5);
    wait_quiet(3000);
    old_version = env.versions.size() - 1;
    old_entries = env.versions[old_version].group_entry;

    // New version: the flow's group and every other routed group move
    for (int i = 0; i < GroupEntries; i++) begin
      if (!old_entries[i][7] || i % 97 == 5 || i == 102) continue;
      port = int'(old_entries[i][5:0]);
      foreach (onward[k]) begin
        if (onward[k] == port) begin
          table_write(0, i, entry_of(onward[(k+1)%onward.size()]));
          break;
        end
      end
    end
    table_write(0, env.group_index(group), entry_of(new_port));
    swap();
    later = env.make_packet(src, 0, flow_header(dest, 0, 1'b0), 5);
    wait_quiet(3000);
    if (earlier.version != old_version || later.version != old_version + 1)
      env.fail($sformatf(
               "flow routed by versions %0d and %0d, expected %0d and %0d",
               earlier.version,
               later.version,
               old_version,
               old_version + 1
               ));

    // The flow streaming across the swap back
    for (int i = 0; i < GroupEntries; i++) begin
      if (env.versions[$].group_entry[i] != old_entries[i]) table_write(0, i, old_entries[i]);
    end
    for (int i = 0; i < 40; i++)
      stream.push_back(env.make_packet(src, 0, flow_header(dest, 0, 1'b0), 3));
    run_cycles(60);
    swap();
    wait_quiet(5000);
    foreach (hint_force[p]) hint_force[p] = -1;
    if (stream[0].version != env.versions.size() - 2 || stream[$].version != env.versions.size() - 1)
      env.fail("stream did not straddle the swap");
    $display("routes: %0d minimal, %0d diverted", env.minimal_count, env.diverted_count);
  endtask

  // A hint change on an idle port moves the choice away and back
  task automatic test_hint_move();
    localparam int Count = 24;
    int local_ports[$];
    int global_ports[$];
    int src;
    int minimal;
    int group;
    int tclass;
    int on_minimal[3];
    elh_tb_packet pkt;
    boot_awake(-1, 128);
    ports_of(RoleLocal, local_ports);
    ports_of(RoleGlobal, global_ports);
    src     = local_ports[$urandom%local_ports.size()];
    minimal = global_ports[$urandom%global_ports.size()];
    group   = env.far_group[minimal];
    foreach (hint_force[p]) hint_force[p] = 0;
    for (int phase = 0; phase < 3; phase++) begin
      hint_force[minimal] = phase == 1 ? 7 : 0;
      run_cycles(8);
      on_minimal[phase] = 0;
      for (int k = 0; k < Count; k++) begin
        tclass = int'($urandom % 2);
        pkt = env.make_packet(
            src,
            tclass * NumLevels,
            flow_header(
                group_dest(group), tclass, 1'b0
            ),
            env.rand_range(
                1, 9)
        );
        wait_done(pkt, 500);
        if (pkt.out_port == minimal) on_minimal[phase]++;
      end
    end
    foreach (hint_force[p]) hint_force[p] = -1;
    wait_quiet(3000);
    $display("hint_move: port %0d took %0d, %0d and %0d of %0d packets (hint 0, 7, 0)", minimal,
             on_minimal[0], on_minimal[1], on_minimal[2], Count);
    if (on_minimal[0] != Count)
      env.fail($sformatf(
               "with every hint at 0, %0d of %0d packets took minimal port %0d",
               on_minimal[0],
               Count,
               minimal
               ));
    if (on_minimal[1] > Count / 2)
      env.fail($sformatf(
               "with hint 7 on minimal port %0d, %0d of %0d packets still took it",
               minimal,
               on_minimal[1],
               Count
               ));
    if (on_minimal[2] != Count)
      env.fail($sformatf(
               "after the hint of port %0d fell to 0, %0d of %0d packets took it",
               minimal,
               on_minimal[2],
               Count
               ));
  endtask

  // --------------------------------------------------------------------------
  // Group-table ends
  // --------------------------------------------------------------------------
  // Own group and destination at the first and last group-table entries, sent
  // from every port of the last tile row on VC 4 and VC 0
  task automatic test_group_ends();
    int own_groups[3] = '{0, NumGroups - 1, NumGroups - 1};
    int dest_groups[3] = '{NumGroups - 1, 0, NumGroups - 2};
    int global_ports[$];
    int index;
    int out;
    int level;
    int waited;
    logic [31:0] data;
    elh_tb_packet pkt;
    for (int c = 0; c < 3; c++) begin
      boot(own_groups[c], 0, RoleEndpoint);
      ports_of(RoleGlobal, global_ports);
      index = env.group_index(dest_groups[c]);
      out   = global_ports[c%global_ports.size()];
      table_write(0, index, entry_of(out));
      swap();
      env.build_dests();
      table_read(P - 1, 0, index, 1'b1, data);
      if (data !== 32'(entry_of(out)))
        env.fail($sformatf("port %0d reads group entry %0d as %08h", P - 1, index, data));
      for (int src = (T - 1) * T; src < P; src++) begin
        level = env.role[src] == RoleGlobal ? 1 : 0;
        for (int tclass = 1; tclass >= 0; tclass--) begin
          pkt = env.make_packet(
              src,
              tclass * NumLevels + level,
              env.header_data(
                  group_dest(dest_groups[c]), tclass
              ),
              env.rand_range(
                  1, 9)
          );
          waited = 0;
          while (!pkt.done) begin
            run_cycles(1);
            waited++;
            if (waited > 500) begin
              env.fail($sformatf(
                       "own group %0d: packet %0d from port %0d vc %0d to group %0d (entry %0d, port %0d) taken %0d, not delivered",
                       own_groups[c],
                       pkt.id,
                       src,
                       pkt.in_vc,
                       dest_groups[c],
                       index,
                       out,
                       pkt.head_taken
                       ));
            end
          end
        end
      end
      wait_quiet(3000);
    end
  endtask

  `include "dv/top/tb_loss.svh"

  task automatic test_throughput(int len, int target_permille, int cable);
    localparam int Warmup = 1500;
    localparam int Window = 4000;
    string suffix;
    real   offered;
    real   accepted;
    boot();
    env.interleave  = 1'b1;
    env.gen_len_min = len;
    env.gen_len_max = len;
    set_line_rate();
    set_cables(cable);
    loss_start();
    generate_all(1'b1);
    run_cycles(Warmup);
    env.window_on = 1'b1;
    run_cycles(Window);
    env.window_on = 1'b0;
    generate_all(1'b0);
    offered  = real'(env.active_count()) * real'(Window) * real'(ReadyNum) / real'(ReadyDen);
    accepted = 100.0 * real'(env.flits_out_window) / offered;
    suffix   = cable > 100 ? "_long" : "";
    $display("MEASURE throughput_%0dflit%s_percent %0.2f", len, suffix, accepted);
    $display("routes: %0d minimal, %0d diverted", env.minimal_count, env.diverted_count);
    loss_report();
    wait_quiet(40000);
    if (accepted * 10.0 < real'(target_permille)) begin
      env.fail($sformatf(
               "accepted throughput %0.2f%% with %0d-flit packets, target %0.1f%%",
               accepted,
               len,
               real'(target_permille) / 10.0
               ));
    end
  endtask

  `include "dv/top/tb_power.svh"
  `include "dv/top/tb_latency.svh"
  `include "dv/top/tb_adaptive.svh"
  `include "dv/top/tb_cover.svh"
  `include "dv/top/tb_queues.svh"
  `include "dv/top/tb_marking.svh"

  // --------------------------------------------------------------------------
  // Included tests
  // --------------------------------------------------------------------------
  // The tests of the included files run in a process of their own. Verilator
  // compiles every test that one process calls into one C++ function, and with
  // all of them in the sequencer that file grew past 10 MB and its compile was
  // killed for memory on a shared host.
  string included_name;
  bit    included_request;
  event  included_done;

  initial begin : included_process
    bit found;
    forever begin
      wait (included_request);
      included_request = 1'b0;
      run_error_test(included_name, found);
      if (!found) run_adaptive_test(included_name, found);
      if (!found) run_queue_test(included_name, found);
      if (!found) run_marking_test(included_name, found);
      if (!found) run_power_test(included_name);
      ->included_done;
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  initial begin
    string test_name;
    int seed;
    int cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 4000;
    void'($urandom(seed));
    watchdog_cycles = 400000;
    env = new(test_name);
    env.verbose = $test$plusargs("verbose");
    void'($value$plusargs("ect_permille=%d", env.gen_ect_permille));
    void'($value$plusargs("ce_permille=%d", env.gen_ce_permille));

    // Diagnostic only: order owed to ordered packets alone, as in the architecture
    env.order_all = !$test$plusargs("order_ordered_only");

    // Assert both resets as edges, because the flops start from random
    // values and their asynchronous reset acts on an edge in simulation
    rst_n = 1'b1;
    presetn = 1'b1;
    #1;
    rst_n   = 1'b0;
    presetn = 1'b0;
    check_register_map();
    case (test_name)
      "regs":             test_regs();
      "pairs":            test_pairs();
      "random":           test_random(cycles);
      "route_miss":       test_route_miss();
      "malformed":        test_malformed();
      "overlong":         test_overlong();
      "swap_flow":        test_swap_flow();
      "swap_traffic":     test_swap_traffic();
      "core_reset":       test_core_reset();
      "apb_reset":        test_apb_reset();
      "apb_reset_copy":   test_apb_reset_copy();
      "deadlock":         test_deadlock();
      "ecc":              test_ecc();
      "latency":          test_latency(0);
      "latency_sample":   test_latency(96);
      "latency_nonmin":   test_latency_nonmin();
      "latency_paced":    test_latency_paced();
      "throughput4":      test_throughput(4, 950, 20);
      "throughput9":      test_throughput(9, 920, 20);
      "throughput4_long": test_throughput(4, 950, 170);
      "throughput9_long": test_throughput(9, 920, 170);
      "nonmin_full":      test_nonmin_full();
      "swap_nonmin":      test_swap_nonmin();
      "hint_move":        test_hint_move();
      "group_ends":       test_group_ends();
      default: begin
        included_name    = test_name;
        included_request = 1'b1;
        @(included_done);
      end
    endcase
    env.final_check();
    if (rst_n) check_commit_idle("end of test");
    if (rst_n) check_marked_counters("end of test");
    env.pass();
    $finish;
  end

endmodule
