// ============================================================================
// elh_formal_chain_row.sv : row bus link of the delivery chain
// ============================================================================

module elh_formal_chain_row #(
    parameter int unsigned DataBits = 2,
    localparam elh_pkg::cfg_t Cfg = elh_pkg::CfgFormal,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned FlitBits = elh_pkg::VcWidth + 3 + DataBits,
    localparam int unsigned   InBits   = 5 + elh_pkg::AgeWidth + elh_pkg::PortWidth +
                                         elh_pkg::VcWidth + FlitBits
) (
    input logic                        clk,
    input logic                        in_valid [T],
    input logic [          InBits-1:0] in_bits  [T],
    input logic [            IdxW-1:0] watch_in,
    input logic                        tag,
    input logic                        crd_valid[T][T],
    input logic [elh_pkg::VcWidth-1:0] crd_vc   [T][T]
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SumW = CntW + 3;
  localparam int unsigned SharedDepth = Depth - NumVcs;

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  // The formal flit also carries the length of a packet under packet
  // credits, so that the tile end of the loop can take the same credits as
  // the input end
  typedef struct packed {
    logic [3:0]           length;
    logic                 pkt_credit;
    logic [AgeWidth-1:0]  age;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   in_vc;
    flit_t                flit;
  } iflit_t;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  idx_t watch_in_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_in_q <= watch_in;
    end
  end

  // --------------------------------------------------------------------------
  // Row bus of tile row 0
  // --------------------------------------------------------------------------
  logic   tracked_q;
  logic   delivered_q;
  logic   write_tagged;
  iflit_t in_flit      [T];
  crd_t   in_crd       [T] [T];
  logic   tile_valid   [T] [T];
  iflit_t tile_flit    [T] [T];
  logic   tile_early   [T] [T];
  crd_t   tile_crd     [T] [T];

  assign write_tagged = tag && !tracked_q && !delivered_q && in_valid[watch_in_q];

  for (genvar i = 0; i < T; i++) begin : g_in
    always_comb begin
      in_flit[i] = iflit_t'(in_bits[i]);
      in_flit[i].flit.data[0] = write_tagged && idx_t'(i) == watch_in_q;
    end
  end

  for (genvar c = 0; c < T; c++) begin : g_tile_crd
    for (genvar i = 0; i < T; i++) begin : g_in
      assign tile_crd[c][i].valid = crd_valid[c][i];
      assign tile_crd[c][i].vc    = crd_vc[c][i];
    end
  end

  elh_row #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (in_valid),
      .in_flit_i   (in_flit),
      .in_crd_o    (in_crd),
      .tile_valid_o(tile_valid),
      .tile_flit_o (tile_flit),
      .tile_early_o(tile_early),
      .tile_crd_i  (tile_crd)
  );

  // --------------------------------------------------------------------------
  // Credit mirrors at both ends of the bus
  // --------------------------------------------------------------------------
  // The input end stands for the row credit mirror of elh_in_port, the tile
  // end for the sender that chain_sub assumes at its row buffer inputs. A
  // head with pkt_credit takes the credits of all its flits, the rest of its
  // packet takes none, and every other flit takes one.
  typedef struct packed {
    logic [CntW-1:0] occ;
    logic [3:0]      left;
  } side_t;

  function automatic side_t pass(side_t side, iflit_t flit);
    side_t next;
    next = side;
    if (side.left != '0) begin
      next.left = side.left - 1'b1;
    end else if (flit.flit.head && flit.pkt_credit) begin
      next.occ  = side.occ + CntW'(flit.length);
      next.left = flit.length - 1'b1;
    end else begin
      next.occ = side.occ + 1'b1;
    end
    return next;
  endfunction

  function automatic logic [SumW-1:0] shared_of(side_t sides[NumVcs]);
    logic [SumW-1:0] sum;
    sum = '0;
    for (int v = 0; v < NumVcs; v++) begin
      if (sides[v].occ > CntW'(1)) sum += SumW'(sides[v].occ) - 1'b1;
    end
    return sum;
  endfunction

  // The packet rule for a marked head, the credit rule for any other flit
  // that takes a credit
  function automatic logic rule_ok(side_t sides[NumVcs], iflit_t flit);
    side_t            side;
    logic  [SumW-1:0] shared;
    side   = sides[flit.in_vc];
    shared = shared_of(sides);
    if (side.left != '0)
      return !flit.flit.head && !flit.pkt_credit && flit.flit.tail == (side.left == 4'd1);
    if (flit.flit.head && flit.pkt_credit) begin
      if (flit.length == '0 || 32'(flit.length) > MaxPacketFlits) return 1'b0;
      if (flit.flit.tail != (flit.length == 4'd1)) return 1'b0;
      if (side.occ == '0) return shared + SumW'(flit.length) - 1'b1 <= SumW'(SharedDepth);
      return shared + SumW'(flit.length) <= SumW'(SharedDepth);
    end
    return !flit.pkt_credit && (side.occ == '0 || shared < SumW'(SharedDepth));
  endfunction

  side_t near_q[T][T][NumVcs];
  side_t far_q [T][T][NumVcs];
  side_t mid   [T][T][NumVcs];
  side_t due   [T][T][NumVcs];
  logic  take  [T][T];

  for (genvar i = 0; i < T; i++) begin : g_input
    for (genvar c = 0; c < T; c++) begin : g_tile
      assign take[i][c] = in_valid[i] && in_flit[i].out_port[IdxW-1:0] == idx_t'(c);

      always_ff @(posedge clk) begin
        for (int v = 0; v < NumVcs; v++) begin
          side_t near;
          side_t far;
          near = near_q[i][c][v];
          far  = far_q[i][c][v];
          if (take[i][c] && in_flit[i].in_vc == vc_t'(v)) near = pass(near, in_flit[i]);
          if (in_crd[i][c].valid && in_crd[i][c].vc == vc_t'(v)) near.occ = near.occ - 1'b1;
          if (tile_valid[c][i] && tile_flit[c][i].in_vc == vc_t'(v))
            far = pass(far, tile_flit[c][i]);
          if (tile_crd[c][i].valid && tile_crd[c][i].vc == vc_t'(v)) far.occ = far.occ - 1'b1;
          near_q[i][c][v] <= rst_n ? near : '0;
          far_q[i][c][v]  <= rst_n ? far : '0;
        end
      end

      // Tile end after the flits now on the bus, oldest first
      always_comb begin
        for (int v = 0; v < NumVcs; v++) begin
          due[i][c][v] = far_q[i][c][v];
          if (tile_valid[c][i] && tile_flit[c][i].in_vc == vc_t'(v)) begin
            due[i][c][v] = pass(due[i][c][v], tile_flit[c][i]);
          end
          mid[i][c][v] = due[i][c][v];
          if (u_row.bus_valid_q[i] && u_row.bus_flit_q[i].out_port[IdxW-1:0] == idx_t'(c) &&
              u_row.bus_flit_q[i].in_vc == vc_t'(v)) begin
            due[i][c][v] = pass(due[i][c][v], u_row.bus_flit_q[i]);
          end
        end
      end

      // The input port sends under its mirror (a_row_credit of elh_in_port),
      // the subswitch returns credits only for held entries (chain_sub).
      always_comb begin
        if (rst_n) begin
          if (take[i][c]) begin
            assume (rule_ok(near_q[i][c], in_flit[i]));
          end
          if (tile_crd[c][i].valid) begin
            assume (far_q[i][c][tile_crd[c][i].vc].occ >
                    CntW'(far_q[i][c][tile_crd[c][i].vc].left));
          end
        end
      end
    end

    // The flits of a packet under packet credits stay on its VC and tile
    always_comb begin
      if (rst_n && in_valid[i]) begin
        for (int c = 0; c < T; c++) begin
          if (near_q[i][c][in_flit[i].in_vc].left != '0) begin
            assume (in_flit[i].out_port[IdxW-1:0] == idx_t'(c));
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < T; i++) begin
        if (in_valid[i]) begin
          assume (32'(in_flit[i].out_port) < Cfg.num_ports);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  iflit_t       tagged_q;
  logic   [1:0] age_q;
  logic         tag_out;
  idx_t         tag_tile;
  idx_t         tag_input;

  always_comb begin
    tag_out   = 1'b0;
    tag_tile  = '0;
    tag_input = '0;
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        if (tile_valid[c][i] && tile_flit[c][i].flit.data[0]) begin
          tag_out   = 1'b1;
          tag_tile  = idx_t'(c);
          tag_input = idx_t'(i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      delivered_q <= 1'b0;
      tagged_q    <= '0;
      age_q       <= '0;
    end else begin
      if (write_tagged) begin
        tracked_q <= 1'b1;
        tagged_q  <= in_flit[watch_in_q];
        age_q     <= '0;
      end else if (tracked_q) begin
        age_q <= age_q + 1'b1;
      end
      if (tracked_q && tag_out) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  // Flits and credits on the bus, per input, tile and VC
  logic [3:0] held_tags;

  always_comb begin
    held_tags = '0;
    for (int i = 0; i < T; i++) begin
      if (u_row.bus_valid_q[i] && u_row.bus_flit_q[i].flit.data[0]) begin
        held_tags += 1'b1;
      end
      for (int c = 0; c < T; c++) begin
        if (tile_valid[c][i] && tile_flit[c][i].flit.data[0]) begin
          held_tags += 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants and properties
  // --------------------------------------------------------------------------
  // Every flit reaches the tile of its output port two cycles after it
  // entered, unchanged, with the early flag one cycle ahead. Across the bus
  // the input mirror counts the tile mirror, the flits on the bus and the
  // credits on their way back, so every arrival meets the credit rule of the
  // row buffer and every returned credit is for a flit that was sent.
  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < T; i++) begin
        for (int c = 0; c < T; c++) begin
          for (int v = 0; v < NumVcs; v++) begin
            assert (near_q[i][c][v].occ == due[i][c][v].occ +
                    CntW'(u_row.crd_near_q[i][c].valid && u_row.crd_near_q[i][c].vc == vc_t'(v)) +
                    CntW'(u_row.crd_far_q[i][c].valid && u_row.crd_far_q[i][c].vc == vc_t'(v)));
            assert (near_q[i][c][v].left == due[i][c][v].left);
            assert (32'(near_q[i][c][v].occ) <= Depth && 32'(near_q[i][c][v].left) < MaxPacketFlits);
            assert (far_q[i][c][v].occ >= CntW'(far_q[i][c][v].left));
            if (near_q[i][c][v].left != '0) begin
              for (int d = 0; d < T; d++) begin
                if (d != c) assert (near_q[i][d][v].left == '0);
              end
            end
          end
          assert (shared_of(near_q[i][c]) <= SumW'(SharedDepth));
          if (tile_valid[c][i]) begin
            assert (tile_flit[c][i].out_port[IdxW-1:0] == idx_t'(c));
            assert (32'(tile_flit[c][i].out_port) < Cfg.num_ports);
            assert (rule_ok(far_q[i][c], tile_flit[c][i]));
          end
          assert (!in_crd[i][c].valid ||
                  near_q[i][c][in_crd[i][c].vc].occ > CntW'(near_q[i][c][in_crd[i][c].vc].left));
          if (tile_valid[c][i] && tile_flit[c][i].flit.data[0]) begin
            assert (tracked_q && idx_t'(i) == watch_in_q && age_q == 2'd1);
          end
        end
        if (u_row.bus_valid_q[i]) begin
          assert (32'(u_row.bus_flit_q[i].out_port) < Cfg.num_ports);
          assert (rule_ok(mid[i][u_row.bus_flit_q[i].out_port[IdxW-1:0]], u_row.bus_flit_q[i]));
          if (u_row.bus_flit_q[i].flit.data[0]) begin
            assert (tracked_q && idx_t'(i) == watch_in_q && age_q == 2'd0);
            assert (u_row.bus_flit_q[i] == tagged_q);
          end
        end
      end
      if (tracked_q) begin
        assert (tagged_q.flit.data[0] && age_q <= 2'd1);
      end

      p_one_copy : assert (held_tags == 4'(tracked_q));
      p_once : assert (!tag_out || tracked_q);
      p_latency : assert (!tag_out || age_q == 2'd1);
      p_intact : assert (!tag_out || tile_flit[tag_tile][tag_input] == tagged_q);
      p_tile : assert (!tag_out || tag_tile == tagged_q.out_port[IdxW-1:0]);
    end
  end

  // Early flag a cycle ahead of every arrival
  logic early_q[T][T];

  always_ff @(posedge clk) begin
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        early_q[c][i] <= rst_n && tile_early[c][i];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < T; c++) begin
        for (int i = 0; i < T; i++) begin
          assert (early_q[c][i] == tile_valid[c][i]);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (tracked_q && tag_out);
      c_stall :
      cover (near_q[0][0][0].occ != '0 && shared_of(
          near_q[0][0]
      ) == SumW'(SharedDepth) && far_q[0][0][0].occ != '0);
      c_returned : cover (in_crd[0][0].valid && near_q[0][0][in_crd[0][0].vc].occ > CntW'(1));
      c_packet_taken :
      cover (tile_valid[0][0] && tile_flit[0][0].flit.head && tile_flit[0][0].pkt_credit &&
             tile_flit[0][0].length == 4'd3);
      c_packet_body : cover (tile_valid[0][0] && far_q[0][0][tile_flit[0][0].in_vc].left == 4'd1);
    end
  end

endmodule
