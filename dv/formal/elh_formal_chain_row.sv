// ============================================================================
// elh_formal_chain_row.sv : row bus link of the delivery chain
// ============================================================================

module elh_formal_chain_row #(
    parameter int unsigned DataBits = 2,
    localparam elh_pkg::cfg_t Cfg = elh_pkg::CfgFormal,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned FlitBits = elh_pkg::VcWidth + 3 + DataBits,
    localparam int unsigned   InBits   = elh_pkg::AgeWidth + elh_pkg::PortWidth +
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

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  typedef struct packed {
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
  // end for the sender that chain_sub assumes at its row buffer inputs.
  logic [NumVcs-1:0] near_ok   [T][T];
  logic [  CntW-1:0] near_occ  [T][T] [NumVcs];
  logic [  CntW-1:0] near_total[T][T];
  logic [NumVcs-1:0] far_ok    [T][T];
  logic [  CntW-1:0] far_occ   [T][T] [NumVcs];
  logic [  CntW-1:0] far_total [T][T];
  logic              take      [T][T];

  for (genvar i = 0; i < T; i++) begin : g_input
    for (genvar c = 0; c < T; c++) begin : g_tile
      assign take[i][c] = in_valid[i] && in_flit[i].out_port[IdxW-1:0] == idx_t'(c);

      elh_credit_mirror #(
          .Depth (Depth),
          .NumVcs(NumVcs)
      ) u_near (
          .clk        (clk),
          .rst_n      (rst_n),
          .take_i     (take[i][c]),
          .take_vc_i  (in_flit[i].in_vc),
          .free_i     (in_crd[i][c].valid),
          .free_vc_i  (in_crd[i][c].vc),
          .ok_o       (near_ok[i][c]),
          .occupancy_o(near_occ[i][c]),
          .total_o    (near_total[i][c])
      );

      elh_formal_mirror_check #(
          .Depth (Depth),
          .NumVcs(NumVcs)
      ) u_near_check (
          .rst_n      (rst_n),
          .ok         (near_ok[i][c]),
          .occupancy  (near_occ[i][c]),
          .idle       (u_near.idle_q),
          .total      (near_total[i][c]),
          .shared_used(u_near.shared_used_q),
          .shared_room(u_near.shared_room_q)
      );

      elh_credit_mirror #(
          .Depth (Depth),
          .NumVcs(NumVcs)
      ) u_far (
          .clk        (clk),
          .rst_n      (rst_n),
          .take_i     (tile_valid[c][i]),
          .take_vc_i  (tile_flit[c][i].in_vc),
          .free_i     (tile_crd[c][i].valid),
          .free_vc_i  (tile_crd[c][i].vc),
          .ok_o       (far_ok[i][c]),
          .occupancy_o(far_occ[i][c]),
          .total_o    (far_total[i][c])
      );

      elh_formal_mirror_check #(
          .Depth (Depth),
          .NumVcs(NumVcs)
      ) u_far_check (
          .rst_n      (rst_n),
          .ok         (far_ok[i][c]),
          .occupancy  (far_occ[i][c]),
          .idle       (u_far.idle_q),
          .total      (far_total[i][c]),
          .shared_used(u_far.shared_used_q),
          .shared_room(u_far.shared_room_q)
      );

      // The input port sends under its mirror (a_row_credit of elh_in_port),
      // the subswitch returns credits only for held entries (chain_sub).
      always_comb begin
        if (rst_n) begin
          if (take[i][c]) begin
            assume (near_ok[i][c][in_flit[i].in_vc]);
          end
          if (tile_crd[c][i].valid) begin
            assume (far_occ[i][c][tile_crd[c][i].vc] != '0);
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
            assert (near_occ[i][c][v] == far_occ[i][c][v] +
                    CntW'(u_row.bus_valid_q[i] && u_row.bus_flit_q[i].out_port[IdxW-1:0] == idx_t'(c) &&
                          u_row.bus_flit_q[i].in_vc == vc_t'(v)) +
                    CntW'(tile_valid[c][i] && tile_flit[c][i].in_vc == vc_t'(v)) +
                    CntW'(u_row.crd_near_q[i][c].valid && u_row.crd_near_q[i][c].vc == vc_t'(v)) +
                    CntW'(u_row.crd_far_q[i][c].valid && u_row.crd_far_q[i][c].vc == vc_t'(v)));
          end
          if (tile_valid[c][i]) begin
            assert (tile_flit[c][i].out_port[IdxW-1:0] == idx_t'(c));
            assert (32'(tile_flit[c][i].out_port) < Cfg.num_ports);
            assert (far_ok[i][c][tile_flit[c][i].in_vc]);
          end
          assert (!in_crd[i][c].valid || near_occ[i][c][in_crd[i][c].vc] != '0);
          if (tile_valid[c][i] && tile_flit[c][i].flit.data[0]) begin
            assert (tracked_q && idx_t'(i) == watch_in_q && age_q == 2'd1);
          end
        end
        if (u_row.bus_valid_q[i]) begin
          assert (32'(u_row.bus_flit_q[i].out_port) < Cfg.num_ports);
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
      c_stall : cover (!near_ok[0][0][0] && far_occ[0][0][0] != '0);
      c_returned : cover (in_crd[0][0].valid && near_occ[0][0][in_crd[0][0].vc] > CntW'(1));
    end
  end

endmodule
