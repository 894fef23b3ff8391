// ============================================================================
// tb_in_port_pkg.sv : input port reference model types and rules
// ============================================================================

package tb_in_port_pkg;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;

  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned G = Cfg.num_groups;
  localparam int unsigned R = Cfg.routers_per_group;
  localparam int unsigned E = Cfg.endpoints_per_router;
  localparam int unsigned DataW = Cfg.data_width;
  localparam int unsigned BankDepth = Cfg.bank_depth;
  localparam int unsigned InDepth = in_buf_depth(Cfg.bank_depth);
  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned CheckBits = secded_check_bits(DataW);
  localparam int unsigned WordW = DataW + 1 + CheckBits;
  localparam int unsigned SerialW = 20;
  localparam int unsigned AgeMod = 1 << AgeWidth;

  // Port under test sits in tile column 2 (mid, full) or 1 (formal)
  localparam int unsigned Port = (P > 4) ? 6 : 1;

  typedef logic [DataW-1:0] data_t;
  typedef logic [WordW-1:0] word_t;

  // --------------------------------------------------------------------------
  // Model records
  // --------------------------------------------------------------------------
  typedef enum int {
    OutDeliver,
    OutMalformed,
    OutMiss,
    OutLevel
  } outcome_e;

  typedef struct {
    outcome_e           kind;
    int                 port;
    logic [VcWidth-1:0] vc;
    data_t              data;
  } route_t;

  // One flit the row bus must carry, in the order of its input VC and column
  typedef struct {
    int                 pkt;
    int                 index;
    int                 port;
    logic [VcWidth-1:0] vc;
    bit                 alt;
    int                 alt_port;
    logic [VcWidth-1:0] alt_vc;
    logic               head;
    logic               tail;
    logic               poison;
    bit                 poison_any;
    bit                 data_any;
    data_t              data;
    longint             taken;
    longint             arrived;
    bit                 eligible;
    bit                 rebuilt;
    bit                 failing;
  } expect_t;

  // Open-packet state of one link VC
  typedef struct {
    bit                 open;
    bit                 discard;
    bit                 overlong;
    bit                 poison_tail;
    bit                 tail_lost;
    int                 count;
    int                 pkt;
    int                 port;
    logic [VcWidth-1:0] vc;
    bit                 alt;
    int                 alt_port;
    logic [VcWidth-1:0] alt_vc;
    longint             taken;
    bit                 eligible;
    bit                 committed;
  } vc_state_t;

  // A flit whose commit is due, or a committed flit that must be dropped
  typedef struct {
    longint due;
    int     pkt;
    int     index;
    longint arrived;
  } commit_t;

  typedef enum int {
    EvMalformed,
    EvHeadless,
    EvOverlong,
    EvNoCredit,
    EvRouteMiss,
    EvLevel,
    EvCorrected,
    EvUncorrected,
    EvCount
  } event_e;

  // --------------------------------------------------------------------------
  // Credit rule
  // --------------------------------------------------------------------------
  function automatic bit credit_ok(int occupancy[NumVcs], int depth, int vc);
    int shared;
    shared = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (occupancy[v] > 1) shared += occupancy[v] - 1;
    end
    return occupancy[vc] == 0 || shared < depth - int'(NumVcs);
  endfunction

  // Packet credits: every flit of a packet of the given length finds room
  function automatic bit packet_fits(int occupancy[NumVcs], int depth, int vc, int length);
    int shared;
    shared = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (occupancy[v] > 1) shared += occupancy[v] - 1;
    end
    return shared + length - int'(occupancy[vc] == 0) <= depth - int'(NumVcs);
  endfunction

  // --------------------------------------------------------------------------
  // Header rules
  // --------------------------------------------------------------------------
  function automatic hdr_t header_of(data_t data);
    return hdr_t'(data[HdrWidth-1:0]);
  endfunction

  function automatic bit level_allowed(role_e role, int level);
    case (role)
      RoleEndpoint: return level == 0;
      RoleLocal:    return 1'b1;
      RoleGlobal:   return level != 0;
      default:      return 1'b0;
    endcase
  endfunction

  function automatic bit header_malformed(data_t data, logic [VcWidth-1:0] vc, role_e role);
    hdr_t header;
    header = header_of(data);
    return int'(header.group) >= int'(G) || int'(header.router) >= int'(R) ||
        int'(header.endpoint) >= int'(E) || header.tclass != vc[2] ||
        !level_allowed(
        role, int'(vc[1:0])
    );
  endfunction

  function automatic int group_index(int group, int own_group);
    int index;
    index = group - own_group - 1;
    if (index < 0) index += G;
    return index;
  endfunction

  // Forwarded head data: only the nonmin bit changes under minimal routing
  function automatic data_t rewrite_head(data_t data, int own_group);
    hdr_t  header;
    data_t result;
    header = header_of(data);
    result = data;
    if (header.nonmin && int'(header.inter_group) == own_group) result[HdrNonminBit] = 1'b0;
    return result;
  endfunction

  // Header rebuilt after a double-bit error, from a rewritten header. The
  // congestion marks above the header are kept.
  function automatic data_t rebuild_head(data_t rewritten);
    hdr_t  header;
    data_t result;
    header               = header_of(rewritten);
    header.reserved      = 1'b0;
    result               = '0;
    result[HdrWidth-1:0] = header;
    result[HdrEctBit]    = rewritten[HdrEctBit];
    result[HdrCeBit]     = rewritten[HdrCeBit];
    return result;
  endfunction

  function automatic string event_name(int kind);
    case (kind)
      EvMalformed:   return "drop_malformed";
      EvHeadless:    return "drop_headless";
      EvOverlong:    return "drop_overlong";
      EvNoCredit:    return "drop_no_credit";
      EvRouteMiss:   return "drop_route_miss";
      EvLevel:       return "drop_level";
      EvCorrected:   return "ecc_corrected";
      EvUncorrected: return "ecc_uncorrected";
      default:       return "unknown";
    endcase
  endfunction

endpackage
