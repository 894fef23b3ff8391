// ============================================================================
// elh_pkg.sv : configuration, flit and interface types
// ============================================================================

package elh_pkg;

  // --------------------------------------------------------------------------
  // Fixed widths
  // --------------------------------------------------------------------------
  localparam int unsigned NumVcs = 8;
  localparam int unsigned VcWidth = 3;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned NumLevels = 4;
  localparam int unsigned LevelWidth = 2;
  localparam int unsigned MaxPacketFlits = 9;
  localparam int unsigned PortWidth = 6;
  localparam int unsigned GroupWidth = 10;
  localparam int unsigned RouterWidth = 5;
  localparam int unsigned EndpointWidth = 4;
  localparam int unsigned AgeWidth = 10;
  localparam int unsigned HintWidth = 3;
  localparam int unsigned BacklogWidth = 4;
  localparam int unsigned EntryWidth = 8;
  localparam int unsigned TableIdxWidth = 10;
  localparam int unsigned AllowWidth = 9;
  localparam int unsigned NumBanks = 4;

  // Data widths of the two flit families
  localparam int unsigned DataWidthFull = 256;
  localparam int unsigned DataWidthSmall = 64;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  typedef struct packed {
    int unsigned num_ports;
    int unsigned tiles_per_side;
    int unsigned num_groups;
    int unsigned routers_per_group;
    int unsigned endpoints_per_router;
    int unsigned bank_depth;
    int unsigned row_buf_depth;
    int unsigned col_buf_depth;
    int unsigned egress_fifo_depth;
    int unsigned far_buf_depth;
    int unsigned data_width;
    bit          en_nonminimal;
    bit          en_sleep;
    bit          en_counters;
  } cfg_t;

  localparam cfg_t CfgFull = '{
      num_ports: 64,
      tiles_per_side: 8,
      num_groups: 513,
      routers_per_group: 32,
      endpoints_per_router: 16,
      bank_depth: 96,
      row_buf_depth: 16,
      col_buf_depth: 16,
      egress_fifo_depth: 4,
      far_buf_depth: 384,
      data_width: DataWidthFull,
      en_nonminimal: 1'b1,
      en_sleep: 1'b1,
      en_counters: 1'b1
  };

  localparam cfg_t CfgMid = '{
      num_ports: 16,
      tiles_per_side: 4,
      num_groups: 513,
      routers_per_group: 32,
      endpoints_per_router: 16,
      bank_depth: 96,
      row_buf_depth: 16,
      col_buf_depth: 16,
      egress_fifo_depth: 4,
      far_buf_depth: 384,
      data_width: DataWidthFull,
      en_nonminimal: 1'b1,
      en_sleep: 1'b1,
      en_counters: 1'b1
  };

  localparam cfg_t CfgFormal = '{
      num_ports: 4,
      tiles_per_side: 2,
      num_groups: 5,
      routers_per_group: 4,
      endpoints_per_router: 4,
      bank_depth: 6,
      row_buf_depth: 10,
      col_buf_depth: 10,
      egress_fifo_depth: 2,
      far_buf_depth: 24,
      data_width: DataWidthSmall,
      en_nonminimal: 1'b1,
      en_sleep: 1'b1,
      en_counters: 1'b1
  };

  // Build selection: ELH_PRESET_FULL, ELH_PRESET_FORMAL or the mid preset,
  // and ELH_NO_NONMIN, ELH_NO_SLEEP, ELH_NO_COUNTERS for reduced builds
  function automatic cfg_t apply_switches(cfg_t base);
    cfg_t cfg;
    cfg = base;
`ifdef ELH_NO_NONMIN
    cfg.en_nonminimal = 1'b0;
`endif
`ifdef ELH_NO_SLEEP
    cfg.en_sleep = 1'b0;
`endif
`ifdef ELH_NO_COUNTERS
    cfg.en_counters = 1'b0;
`endif
    return cfg;
  endfunction

`ifdef ELH_PRESET_FULL
  localparam cfg_t CfgDefault = apply_switches(CfgFull);
`elsif ELH_PRESET_FORMAL
  localparam cfg_t CfgDefault = apply_switches(CfgFormal);
`else
  localparam cfg_t CfgDefault = apply_switches(CfgMid);
`endif

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------
  function automatic int unsigned in_buf_depth(int unsigned bank_depth);
    return NumBanks * bank_depth;
  endfunction

  function automatic int unsigned tile_row(int unsigned tiles, int unsigned port);
    return port / tiles;
  endfunction

  function automatic int unsigned tile_col(int unsigned tiles, int unsigned port);
    return port % tiles;
  endfunction

  // Input port at position idx of tile row row
  function automatic int unsigned row_port(int unsigned tiles, int unsigned row, int unsigned idx);
    return row * tiles + idx;
  endfunction

  // Output port at position idx of tile column col
  function automatic int unsigned col_port(int unsigned tiles, int unsigned col, int unsigned idx);
    return idx * tiles + col;
  endfunction

  // Check bits of an extended Hamming code over data_width bits
  function automatic int unsigned secded_check_bits(int unsigned data_width);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_width + r + 1) r++;
    return r + 1;
  endfunction

  // --------------------------------------------------------------------------
  // Port roles
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RoleUnused   = 2'd0,
    RoleEndpoint = 2'd1,
    RoleLocal    = 2'd2,
    RoleGlobal   = 2'd3
  } role_e;

  // --------------------------------------------------------------------------
  // Flits
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [VcWidth-1:0]       vc;
    logic                     head;
    logic                     tail;
    logic                     poison;
    logic [DataWidthFull-1:0] data;
  } flit_t;

  typedef struct packed {
    logic [VcWidth-1:0]        vc;
    logic                      head;
    logic                      tail;
    logic                      poison;
    logic [DataWidthSmall-1:0] data;
  } flit_small_t;

  // Header fields in the low bits of a head flit's data
  localparam int unsigned HdrEndpointLsb = 0;
  localparam int unsigned HdrRouterLsb = 4;
  localparam int unsigned HdrGroupLsb = 9;
  localparam int unsigned HdrReservedBit = 19;
  localparam int unsigned HdrClassBit = 20;
  localparam int unsigned HdrOrderedBit = 21;
  localparam int unsigned HdrNonminBit = 22;
  localparam int unsigned HdrInterLsb = 23;
  localparam int unsigned HdrWidth = 33;
  // Congestion marks, among the payload bits that the router carries
  localparam int unsigned HdrEctBit = 33;
  localparam int unsigned HdrCeBit = 34;

  typedef struct packed {
    logic [GroupWidth-1:0]    inter_group;
    logic                     nonmin;
    logic                     ordered;
    logic                     tclass;
    logic                     reserved;
    logic [GroupWidth-1:0]    group;
    logic [RouterWidth-1:0]   router;
    logic [EndpointWidth-1:0] endpoint;
  } hdr_t;

  // Flit inside the switch; flit.vc holds the output VC. pkt_credit marks a
  // head whose packet took the row credits of all its flits at its grant.
  typedef struct packed {
    logic                 pkt_credit;
    logic [AgeWidth-1:0]  age;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   in_vc;
    flit_t                flit;
  } iflit_t;

  typedef struct packed {
    logic                 pkt_credit;
    logic [AgeWidth-1:0]  age;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   in_vc;
    flit_small_t          flit;
  } iflit_small_t;

`ifdef ELH_PRESET_FORMAL
  typedef flit_small_t flit_default_t;
  typedef iflit_small_t iflit_default_t;
`else
  typedef flit_t flit_default_t;
  typedef iflit_t iflit_default_t;
`endif

  // --------------------------------------------------------------------------
  // Credits, hints and status
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic               valid;
    logic [VcWidth-1:0] vc;
  } crd_t;

  typedef enum logic [1:0] {
    SleepAwake    = 2'd0,
    SleepEntering = 2'd1,
    SleepAsleep   = 2'd2,
    SleepWaking   = 2'd3
  } sleep_e;

  typedef struct packed {
    logic                    shed;
    sleep_e                  sleep;
    logic [HintWidth-1:0]    hint;
    logic [BacklogWidth-1:0] backlog;
  } status_t;

  // --------------------------------------------------------------------------
  // Route tables
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    TableGroup    = 2'd0,
    TableRouter   = 2'd1,
    TableEndpoint = 2'd2
  } table_e;

  typedef struct packed {
    logic                 valid;
    logic                 reserved;
    logic [PortWidth-1:0] port;
  } entry_t;

  typedef struct packed {
    logic                     valid;
    table_e                   tbl;
    logic [TableIdxWidth-1:0] index;
    entry_t                   entry;
  } tbl_wr_t;

  typedef struct packed {
    logic                     valid;
    logic                     active;
    table_e                   tbl;
    logic [TableIdxWidth-1:0] index;
  } tbl_rd_req_t;

  typedef struct packed {
    logic   valid;
    entry_t entry;
  } tbl_rd_rsp_t;

  // Router-wide settings from the register file
  typedef struct packed {
    logic [GroupWidth-1:0]  own_group;
    logic [RouterWidth-1:0] own_router;
  } own_cfg_t;

  typedef struct packed {
    role_e                 role;
    logic [GroupWidth-1:0] far_group;
    logic [AllowWidth-1:0] allowance;
  } port_cfg_t;

  // --------------------------------------------------------------------------
  // Adaptive routing
  // --------------------------------------------------------------------------
  localparam int unsigned CostWidth = 8;
  // Every sum the choice compares is at most 750
  localparam int unsigned CostSumWidth = 10;

  // A non-minimal candidate as elh_route offers it to elh_adapt
  typedef struct packed {
    logic                  valid;
    logic [PortWidth-1:0]  port;
    logic [VcWidth-1:0]    vc;
    logic [GroupWidth-1:0] inter_group;
  } cand_t;

  typedef struct packed {
    logic [3:0]           hint_weight;
    logic [CostWidth-1:0] divert_threshold;
    logic [CostWidth-1:0] return_threshold;
    logic [CostWidth-1:0] wake_cost;
  } adapt_cfg_t;

  localparam adapt_cfg_t AdaptCfgReset = '{
      hint_weight: 4'd2,
      divert_threshold: 8'd1,
      return_threshold: 8'd2,
      wake_cost: 8'd6
  };

  // Committed count of an output port and the commit limit
  localparam int unsigned CommitWidth = 16;

  // Cost fields of one output port, formed once in the status network for
  // every input port
  typedef struct packed {
    logic                    full;
    logic                    awake;
    logic                    hold_clear;
    logic                    restore;
    logic [CostSumWidth-1:0] cost;
    logic [CostSumWidth-1:0] divert_limit;
    logic [CostSumWidth-1:0] hold_limit;
  } port_cost_t;

  // Fields of an all-zero status word under AdaptCfgReset
  localparam port_cost_t PortCostReset = '{
      full: 1'b0,
      awake: 1'b1,
      hold_clear: AdaptCfgReset.return_threshold != '0,
      restore: 1'b0,
      cost: '0,
      divert_limit: CostSumWidth'(AdaptCfgReset.divert_threshold),
      hold_limit: CostSumWidth'(AdaptCfgReset.divert_threshold)
  };

  // --------------------------------------------------------------------------
  // Power
  // --------------------------------------------------------------------------
  // Global ports are shed by offset class, the group offset modulo GlobalSlots
  localparam int unsigned GlobalSlots = 16;
  localparam int unsigned IdleWidth = 16;
  localparam int unsigned WindowWidth = 16;
  localparam int unsigned MarginWidth = 8;

  typedef struct packed {
    logic [IdleWidth-1:0]   idle_time;
    logic [WindowWidth-1:0] window;
    logic [WindowWidth-1:0] shed_below;
    logic [WindowWidth-1:0] restore_above;
    logic [PortWidth-1:0]   awake_global_min;
    logic [MarginWidth-1:0] bank_margin;
  } pwr_cfg_t;

  localparam pwr_cfg_t PwrCfgReset = '{
      idle_time: 16'd4000,
      window: 16'd1024,
      shed_below: 16'd1536,
      restore_above: 16'd2560,
      awake_global_min: 6'd8,
      bank_margin: 8'd24
  };

  // Output port chosen for a packet at the input, reported to elh_pwr
  typedef struct packed {
    logic                 valid;
    logic [PortWidth-1:0] port;
  } sel_t;

  // --------------------------------------------------------------------------
  // Congestion marking
  // --------------------------------------------------------------------------
  localparam int unsigned MarkQueueWidth = 8;
  localparam int unsigned MarkSlopeWidth = 16;
  localparam int unsigned MarkDrawWidth = 24;
  localparam int unsigned NumMarkRoles = 3;

  // One register set per port role, selected by role - 1
  typedef struct packed {
    logic                      enable;
    logic [MarkQueueWidth-1:0] kmin;
    logic [MarkQueueWidth-1:0] kmax;
    logic [MarkSlopeWidth-1:0] slope;
  } mark_cfg_t;

  localparam mark_cfg_t MarkCfgReset = '{enable: 1'b0, kmin: '0, kmax: '0, slope: '0};

  // --------------------------------------------------------------------------
  // Input port events
  // --------------------------------------------------------------------------
  // route_bad marks a head whose lookup failed, with its destination; the
  // drop itself is reported later, when the head reaches the queue front.
  typedef struct packed {
    logic                     flit_in;
    logic                     packet_in;
    logic                     nonmin;
    logic                     drop_malformed;
    logic                     drop_headless;
    logic                     drop_overlong;
    logic                     drop_no_credit;
    logic                     drop_route_miss;
    logic                     drop_level;
    logic                     ecc_corrected;
    logic                     ecc_uncorrected;
    logic [1:0]               ecc_bank;
    logic [6:0]               ecc_addr;
    logic                     route_bad;
    logic                     route_bad_level;
    logic [GroupWidth-1:0]    bad_group;
    logic [RouterWidth-1:0]   bad_router;
    logic [EndpointWidth-1:0] bad_endpoint;
  } in_event_t;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  localparam int unsigned NumCounters = 16;
  localparam int unsigned CounterWidth = 64;

  typedef enum int unsigned {
    CntPacketsIn      = 0,
    CntFlitsIn        = 1,
    CntPacketsOut     = 2,
    CntFlitsOut       = 3,
    CntDropMalformed  = 4,
    CntDropHeadless   = 5,
    CntDropOverlong   = 6,
    CntDropNoCredit   = 7,
    CntRouteMiss      = 8,
    CntLevelError     = 9,
    CntEccCorrected   = 10,
    CntEccUncorrected = 11,
    CntNonmin         = 12,
    CntSleepEntries   = 13,
    CntCyclesAsleep   = 14,
    CntMarked         = 15
  } counter_e;

  // One increment bit per counter of a port, indexed by counter_e
  typedef logic [NumCounters-1:0] cnt_inc_t;

  // --------------------------------------------------------------------------
  // Error block
  // --------------------------------------------------------------------------
  localparam int unsigned NumCauses = 5;
  localparam int unsigned WdLimitWidth = 8;
  localparam int unsigned WdShiftWidth = 5;

  typedef enum int unsigned {
    CauseEccCorrected   = 0,
    CauseEccUncorrected = 1,
    CauseRouteDrop      = 2,
    CauseIngressDrop    = 3,
    CauseWatchdog       = 4
  } cause_e;

  typedef struct packed {
    logic [NumCauses-1:0]    irq_enable;
    logic [WdLimitWidth-1:0] wd_limit;
    logic [WdShiftWidth-1:0] wd_shift;
  } err_cfg_t;

  localparam err_cfg_t ErrCfgReset = '{irq_enable: '0, wd_limit: 8'd255, wd_shift: 5'd12};

  // First event of a kind, held until its cause bit is cleared
  typedef struct packed {
    logic                 valid;
    logic [PortWidth-1:0] port;
    logic [1:0]           bank;
    logic [6:0]           addr;
  } ecc_capture_t;

  typedef struct packed {
    logic                     valid;
    logic                     level;
    logic [PortWidth-1:0]     port;
    logic [GroupWidth-1:0]    group;
    logic [RouterWidth-1:0]   router;
    logic [EndpointWidth-1:0] endpoint;
  } route_capture_t;

  // Tile column of an input queue, wide enough for every preset
  localparam int unsigned ColumnWidth = 3;

  // A stuck output VC, or a stuck queue (vc, column) of an input port
  typedef struct packed {
    logic                   valid;
    logic                   input_queue;
    logic [PortWidth-1:0]   port;
    logic [VcWidth-1:0]     vc;
    logic [ColumnWidth-1:0] column;
  } wd_capture_t;

  // Queue under the watchdog scan of an input port, each cycle
  typedef struct packed {
    logic                   waiting;
    logic                   step;
    logic [VcWidth-1:0]     vc;
    logic [ColumnWidth-1:0] column;
  } in_scan_t;

  typedef struct packed {
    logic [NumCauses-1:0] cause;
    ecc_capture_t         corrected;
    ecc_capture_t         uncorrected;
    route_capture_t       route;
    wd_capture_t          watchdog;
  } err_status_t;

  // --------------------------------------------------------------------------
  // APB4
  // --------------------------------------------------------------------------
  localparam int unsigned ApbAddrWidth = 16;
  localparam int unsigned ApbDataWidth = 32;

  typedef struct packed {
    logic                      psel;
    logic                      penable;
    logic                      pwrite;
    logic [ApbAddrWidth-1:0]   paddr;
    logic [ApbDataWidth-1:0]   pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0]                pprot;
  } apb_req_t;

  typedef struct packed {
    logic                    pready;
    logic [ApbDataWidth-1:0] prdata;
    logic                    pslverr;
  } apb_rsp_t;

endpackage
