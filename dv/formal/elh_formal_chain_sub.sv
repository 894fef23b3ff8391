// ============================================================================
// elh_formal_chain_sub.sv : subswitch link of the delivery chain
// ============================================================================

module elh_formal_chain_sub #(
    parameter int unsigned DataBits = 3,
    localparam elh_pkg::cfg_t Cfg = elh_pkg::CfgFormal,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned FlitBits = elh_pkg::VcWidth + 3 + DataBits,
    localparam int unsigned   InBits   = 1 + elh_pkg::AgeWidth + elh_pkg::PortWidth +
                                         elh_pkg::VcWidth + FlitBits
) (
    input logic                        clk,
    input logic                        gate_en,
    input logic                        in_early [T],
    input logic                        in_valid [T],
    input logic [          InBits-1:0] in_bits  [T],
    input logic [                 3:0] in_length[T],
    input logic [            IdxW-1:0] watch_in,
    input logic                        tag,
    input logic                        crd_valid[T],
    input logic [elh_pkg::VcWidth-1:0] crd_vc   [T]
);

  import elh_pkg::*;

  // Data bit 0 is the tag, the bits above it the source input and the mark
  // of a flit sent under packet credits
  localparam int unsigned SrcLsb = 1;
  localparam int unsigned ResBit = SrcLsb + IdxW;
  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned Slots = Depth - NumVcs + 1;
  localparam int unsigned FlightW = 5;
  localparam int unsigned SumW = CntW + 3;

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
  // Row buffer inputs
  // --------------------------------------------------------------------------
  // Every input sends only to this column and follows the row credit rule as
  // the input port does. A head with pkt_credit takes the credits of all
  // in_length flits of its packet, and the rest of that packet follows on
  // its VC and channel without credits. Any other flit takes one credit.
  logic              tracked_q;
  logic              delivered_q;
  logic              write_tagged;
  iflit_t            in_flit      [T];
  crd_t              row_crd      [T];
  logic   [CntW-1:0] row_occ      [T] [NumVcs];
  logic   [     3:0] row_left     [T] [NumVcs];
  idx_t              row_chan     [T] [NumVcs];
  logic   [SumW-1:0] row_shared   [T];
  logic   [   T-1:0] in_reserved;

  assign write_tagged = tag && !tracked_q && !delivered_q && in_valid[watch_in_q];

  for (genvar i = 0; i < T; i++) begin : g_in
    vc_t  in_vc;
    idx_t in_chan;

    assign in_vc = in_flit[i].in_vc;
    assign in_chan = in_flit[i].out_port[IdxW+:IdxW];
    assign in_reserved[i] = in_valid[i] &&
        (row_left[i][in_vc] != '0 || (in_flit[i].flit.head && in_flit[i].pkt_credit));

    always_comb begin
      in_flit[i] = iflit_t'(in_bits[i]);
      in_flit[i].flit.data[0] = write_tagged && idx_t'(i) == watch_in_q;
      in_flit[i].flit.data[SrcLsb+:IdxW] = idx_t'(i);
      in_flit[i].flit.data[ResBit] = row_left[i][in_flit[i].in_vc] != '0 ||
          (in_flit[i].flit.head && in_flit[i].pkt_credit);
    end

    always_comb begin
      row_shared[i] = '0;
      for (int v = 0; v < NumVcs; v++) begin
        if (row_occ[i][v] > CntW'(1)) row_shared[i] += SumW'(row_occ[i][v]) - 1'b1;
      end
    end

    // Mirror of the row credits
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int v = 0; v < NumVcs; v++) begin
          row_occ[i][v]  <= '0;
          row_left[i][v] <= '0;
          row_chan[i][v] <= '0;
        end
      end else begin
        for (int v = 0; v < NumVcs; v++) begin
          logic [CntW-1:0] take;
          take = '0;
          if (in_valid[i] && in_vc == vc_t'(v)) begin
            if (row_left[i][v] != '0) begin
              row_left[i][v] <= row_left[i][v] - 1'b1;
            end else if (in_flit[i].flit.head && in_flit[i].pkt_credit) begin
              take = CntW'(in_length[i]);
              row_left[i][v] <= in_length[i] - 1'b1;
              row_chan[i][v] <= in_chan;
            end else begin
              take = CntW'(1);
            end
          end
          row_occ[i][v] <= row_occ[i][v] + take - CntW'(row_crd[i].valid && row_crd[i].vc == vc_t'(v));
        end
      end
    end

    always_comb begin
      if (rst_n && in_valid[i]) begin
        assume (in_flit[i].out_port == PortWidth'(0) || in_flit[i].out_port == PortWidth'(2));
        if (row_left[i][in_vc] != '0) begin
          assume (!in_flit[i].flit.head && !in_flit[i].pkt_credit && in_chan == row_chan[i][in_vc]);
          assume (in_flit[i].flit.tail == (row_left[i][in_vc] == 4'd1));
        end else if (in_flit[i].flit.head && in_flit[i].pkt_credit) begin
          assume (in_length[i] >= 4'd1 && 32'(in_length[i]) <= MaxPacketFlits);
          assume (in_flit[i].flit.tail == (in_length[i] == 4'd1));
          if (row_occ[i][in_vc] == '0) begin
            assume (row_shared[i] + SumW'(in_length[i]) - 1'b1 <= SumW'(Depth - NumVcs));
          end else begin
            assume (row_shared[i] + SumW'(in_length[i]) <= SumW'(Depth - NumVcs));
          end
        end else begin
          assume (!in_flit[i].pkt_credit);
          assume (row_occ[i][in_vc] == '0 || row_shared[i] < SumW'(Depth - NumVcs));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Subswitch (0, 0)
  // --------------------------------------------------------------------------
  logic   ch_valid     [T];
  iflit_t ch_flit      [T];
  crd_t   ch_crd       [T];
  logic   rowbuf_clk_on[T];

  elh_sub #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t),
      .Col    (0)
  ) u_sub (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (gate_en),
      .in_valid_i     (in_valid),
      .in_flit_i      (in_flit),
      .in_early_i     (in_early),
      .in_crd_o       (row_crd),
      .ch_valid_o     (ch_valid),
      .ch_flit_o      (ch_flit),
      .ch_crd_i       (ch_crd),
      .rowbuf_clk_on_o(rowbuf_clk_on)
  );

  // Each column returns a credit only for a flit that it holds (chain_col)
  for (genvar j = 0; j < T; j++) begin : g_chan
    assign ch_crd[j].valid = crd_valid[j];
    assign ch_crd[j].vc    = crd_vc[j];

    always_comb begin
      if (rst_n && crd_valid[j]) begin
        assume (u_sub.u_alloc.g_mirror[j].u_mirror.occupancy_q[crd_vc[j]] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flits held in the subswitch
  // --------------------------------------------------------------------------
  // A flit is held from its row buffer write until it is on the channel
  // output, in its list or in the channel register. The list of input VC v
  // toward channel j is v x T + j.
  localparam int unsigned NumLists = NumVcs * T;

  logic [    CntW-1:0] list_count [T][NumLists];
  logic                list_head  [T][NumLists] [Slots];
  logic                list_tail  [T][NumLists] [Slots];
  logic                list_mark  [T][NumLists] [Slots];
  logic [ VcWidth-1:0] list_outvc [T][NumLists] [Slots];
  logic [AgeWidth-1:0] list_age   [T][NumLists] [Slots];
  logic                list_poison[T][NumLists] [Slots];
  logic [DataBits-1:0] list_data  [T][NumLists] [Slots];

  for (genvar i = 0; i < T; i++) begin : g_list
    always_comb begin
      for (int l = 0; l < NumLists; l++) begin
        list_count[i][l] = u_sub.g_rowbuf[i].u_buf.count_q[l];
        for (int s = 0; s < Slots; s++) begin
          list_head[i][l][s]   = u_sub.g_rowbuf[i].u_buf.meta_q[l][s].head;
          list_tail[i][l][s]   = u_sub.g_rowbuf[i].u_buf.meta_q[l][s].tail;
          list_mark[i][l][s]   = u_sub.g_rowbuf[i].u_buf.mark_q[l][s];
          list_outvc[i][l][s]  = u_sub.g_rowbuf[i].u_buf.meta_q[l][s].out_vc;
          list_age[i][l][s]    = u_sub.g_rowbuf[i].u_buf.meta_q[l][s].age;
          list_poison[i][l][s] = u_sub.g_rowbuf[i].u_buf.data_q[l][s].poison;
          list_data[i][l][s]   = u_sub.g_rowbuf[i].u_buf.data_q[l][s].data;
        end
      end
    end
  end

  function automatic logic on_stream(iflit_t flit, idx_t src, vc_t vc, idx_t chan);
    return flit.in_vc == vc && flit.flit.data[SrcLsb+:IdxW] == src &&
        flit.out_port[IdxW+:IdxW] == chan;
  endfunction

  function automatic int unsigned list_of(iflit_t flit);
    return 32'(flit.in_vc) * T + 32'(flit.out_port[IdxW+:IdxW]);
  endfunction

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // A stream is one input, input VC and channel, the flits of one list.
  // ahead_q counts the flits of the tagged stream that entered before the
  // tagged flit and have not left.
  logic                 stream_out;
  logic                 tag_out;
  logic   [FlightW-1:0] ahead_q;
  iflit_t               tagged_q;
  vc_t                  tagged_vc;
  idx_t                 tagged_chan;
  logic                 behind_q;
  logic   [FlightW-1:0] held_tags;
  logic   [FlightW-1:0] tag_place;
  logic   [FlightW-1:0] out_count;

  // The channel does not carry the packet-credit mark
  iflit_t               tag_flit;

  always_comb begin
    tag_flit            = in_flit[watch_in_q];
    tag_flit.pkt_credit = 1'b0;
  end

  assign tagged_vc   = tagged_q.in_vc;
  assign tagged_chan = tagged_q.out_port[IdxW+:IdxW];

  always_comb begin
    stream_out = 1'b0;
    tag_out    = 1'b0;
    out_count  = '0;
    for (int j = 0; j < T; j++) begin
      if (ch_valid[j] && on_stream(ch_flit[j], watch_in_q, tagged_vc, tagged_chan)) begin
        stream_out = 1'b1;
        out_count += 1'b1;
      end
      if (ch_valid[j] && ch_flit[j].flit.data[0]) begin
        tag_out = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      delivered_q <= 1'b0;
      ahead_q     <= '0;
      tagged_q    <= '0;
      behind_q    <= 1'b0;
    end else begin
      if (write_tagged) begin
        tracked_q <= 1'b1;
        tagged_q  <= tag_flit;
        ahead_q   <= FlightW'(list_count[watch_in_q][list_of(in_flit[watch_in_q])]);
        behind_q  <= list_count[watch_in_q][list_of(in_flit[watch_in_q])] != '0;
      end else if (tracked_q && stream_out && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_q && tag_out) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  always_comb begin
    held_tags = '0;
    tag_place = '0;
    for (int i = 0; i < T; i++) begin
      for (int l = 0; l < NumLists; l++) begin
        for (int s = 0; s < Slots; s++) begin
          if (CntW'(s) < list_count[i][l] && list_data[i][l][s][0]) begin
            held_tags += 1'b1;
            tag_place = FlightW'(s) + out_count;
          end
        end
      end
    end
    for (int j = 0; j < T; j++) begin
      if (ch_valid[j] && ch_flit[j].flit.data[0]) begin
        held_tags += 1'b1;
        tag_place = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Framing
  // --------------------------------------------------------------------------
  // framed_q stays set while every input sends the flits of each VC as whole
  // packets, one at a time and each to one channel. The open-packet rule of
  // the row buffers rests on this, the other properties do not.
  logic [NumVcs-1:0] open_in_q  [T];
  idx_t              open_chan_q[T] [NumVcs];
  logic              framed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      framed_q <= 1'b1;
      for (int i = 0; i < T; i++) begin
        open_in_q[i] <= '0;
        for (int v = 0; v < NumVcs; v++) begin
          open_chan_q[i][v] <= '0;
        end
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        if (in_valid[i]) begin
          vc_t  vc;
          idx_t chan;
          vc   = in_flit[i].in_vc;
          chan = in_flit[i].out_port[IdxW+:IdxW];
          if (in_flit[i].flit.head == open_in_q[i][vc] ||
              (!in_flit[i].flit.head && chan != open_chan_q[i][vc])) begin
            framed_q <= 1'b0;
          end
          open_in_q[i][vc]   <= !in_flit[i].flit.tail;
          open_chan_q[i][vc] <= chan;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // The row credit loop, the proposals against their list heads, the source
  // of every listed flit and the place and fields of the tagged flit
  logic [CntW-1:0] vc_count[T][NumVcs];

  always_comb begin
    for (int i = 0; i < T; i++) begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_count[i][v] = '0;
        for (int j = 0; j < T; j++) begin
          vc_count[i][v] += list_count[i][v*T+j];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < T; i++) begin
        for (int v = 0; v < NumVcs; v++) begin
          assert (row_occ[i][v] == vc_count[i][v] + CntW'(row_left[i][v]) +
                  CntW'(u_sub.crd_q[i].valid && u_sub.crd_q[i].vc == vc_t'(v)));
          assert (32'(row_occ[i][v]) <= Depth && row_left[i][v] < 4'(MaxPacketFlits));
          if (row_left[i][v] != '0) begin
            assert (open_in_q[i][v] && open_chan_q[i][v] == row_chan[i][v]);
          end
        end
        assert (row_shared[i] <= SumW'(Depth - NumVcs));
        for (int l = 0; l < NumLists; l++) begin
          for (int s = 0; s < Slots; s++) begin
            if (CntW'(s) < list_count[i][l]) begin
              assert (list_data[i][l][s][SrcLsb+:IdxW] == idx_t'(i));
              if (list_data[i][l][s][0]) begin
                assert (tracked_q && idx_t'(i) == watch_in_q && 32'(l) == list_of(tagged_q));
                assert (list_age[i][l][s] == tagged_q.age &&
                        list_outvc[i][l][s] == tagged_q.flit.vc &&
                        list_head[i][l][s] == tagged_q.flit.head &&
                        list_tail[i][l][s] == tagged_q.flit.tail &&
                        list_poison[i][l][s] == tagged_q.flit.poison &&
                        list_data[i][l][s] == tagged_q.flit.data);
              end
            end
          end
        end
        // One marked head flit per VC, in the list of the open packet
        for (int v = 0; v < NumVcs; v++) begin
          logic [2:0] marks;
          marks = '0;
          for (int j = 0; j < T; j++) begin
            for (int s = 0; s < Slots; s++) begin
              if (CntW'(s) < list_count[i][v*T+j] && list_mark[i][v*T+j][s]) begin
                marks += 1'b1;
                assert (list_head[i][v*T+j][s] && !list_tail[i][v*T+j][s]);
                assert (!list_data[i][v*T+j][s][ResBit]);
                if (framed_q) begin
                  assert (open_in_q[i][v] && open_chan_q[i][v] == idx_t'(j));
                end
              end
            end
          end
          assert (marks <= 3'd1);
        end
        if (u_sub.u_alloc.prop_valid_q[i]) begin
          logic [$clog2(NumLists)-1:0] prop_list;
          prop_list = {u_sub.u_alloc.prop_vc_q[i], u_sub.u_alloc.prop_chan_q[i]};
          assert (list_count[i][prop_list] != '0);
          if (framed_q && list_mark[i][prop_list][0]) begin
            assert (vc_count[i][u_sub.u_alloc.prop_vc_q[i]] == list_count[i][prop_list]);
          end
          assert (list_outvc[i][prop_list][0] == u_sub.u_alloc.prop_outvc_q[i]);
          assert (list_head[i][prop_list][0] == u_sub.u_alloc.prop_head_q[i]);
          assert (list_tail[i][prop_list][0] == u_sub.u_alloc.prop_tail_q[i]);
          assert (list_age[i][prop_list][0] == u_sub.u_alloc.prop_age_q[i]);
        end
      end
      for (int j = 0; j < T; j++) begin
        if (ch_valid[j]) begin
          assert (ch_flit[j].out_port == PortWidth'(j * T));
        end
        if (ch_valid[j] && ch_flit[j].flit.data[0]) begin
          assert (tracked_q && ch_flit[j].flit.data[SrcLsb+:IdxW] == watch_in_q);
        end
      end
      if (tracked_q) begin
        assert (tag_place == ahead_q);
        assert (tagged_q.out_port == PortWidth'(0) || tagged_q.out_port == PortWidth'(2));
        assert (tagged_q.flit.data[0] && tagged_q.flit.data[SrcLsb+:IdxW] == watch_in_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The tagged flit is held exactly once until it is on its channel, and
  // leaves once, unchanged, after every flit of its stream that entered
  // before it. Row credits return only for held entries, and every channel
  // flit takes a column credit. The head of a packet whose tail is not yet
  // in the row buffer leaves only as the one packet of its VC there, which
  // holds while the inputs frame their packets as the input port does, or
  // when it was sent under packet credits. The row buffer model checks that
  // every write, also one without a credit of its own, finds its room.
  logic [T-1:0] read_open;
  logic [T-1:0] read_alone;
  logic [T-1:0] read_early;

  for (genvar i = 0; i < T; i++) begin : g_read
    logic [$clog2(NumLists)-1:0] prop_list;
    vc_t                         prop_vc;

    assign prop_vc = u_sub.u_alloc.prop_vc_q[i];
    assign prop_list = {prop_vc, u_sub.u_alloc.prop_chan_q[i]};
    assign read_open[i] = u_sub.rd_valid[i] && list_mark[i][prop_list][0];
    assign read_alone[i] = vc_count[i][prop_vc] == list_count[i][prop_list];
    // A marked head read before its tail is written, past an older packet of
    // its VC. A list without a tail holds only the packet still to be
    // completed.
    logic tail_listed;

    always_comb begin
      tail_listed = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (CntW'(s) < list_count[i][prop_list] && list_tail[i][prop_list][s]) tail_listed = 1'b1;
      end
    end

    assign read_early[i] = u_sub.rd_valid[i] && row_left[i][prop_vc] != '0 &&
        u_sub.u_alloc.prop_chan_q[i] == row_chan[i][prop_vc] && list_head[i][prop_list][0] &&
        list_data[i][prop_list][0][ResBit] && !tail_listed && !read_alone[i];
  end

  // The older packet passed by an early read keeps waiting until the tail
  // of the marked packet is on its channel
  logic [NumVcs-1:0] passing_q       [T];
  idx_t              passing_chan_q  [T] [NumVcs];
  logic [     T-1:0] reserved_passed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < T; i++) begin
        passing_q[i] <= '0;
        for (int v = 0; v < NumVcs; v++) passing_chan_q[i][v] <= '0;
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        vc_t vc;
        vc = u_sub.u_alloc.prop_vc_q[i];
        if (read_early[i]) begin
          passing_q[i][vc]      <= 1'b1;
          passing_chan_q[i][vc] <= u_sub.u_alloc.prop_chan_q[i];
        end else if (u_sub.rd_valid[i] && u_sub.u_alloc.prop_chan_q[i] != passing_chan_q[i][vc]) begin
          passing_q[i][vc] <= 1'b0;
        end
      end
    end
  end

  for (genvar j = 0; j < T; j++) begin : g_passed
    idx_t src;
    vc_t  vc;

    assign src = ch_flit[j].flit.data[SrcLsb+:IdxW];
    assign vc = ch_flit[j].in_vc;
    assign reserved_passed[j] = ch_valid[j] && ch_flit[j].flit.tail &&
        ch_flit[j].flit.data[ResBit] && passing_q[src][vc] && passing_chan_q[src][vc] == idx_t'(j) &&
        vc_count[src][vc] != '0;
  end

  // A flit of input 0 on VC 0 leaves on channel 1 past an older flit of
  // that VC for channel 0
  logic [AgeWidth-1:0] pass_gap;
  logic                passed;

  assign pass_gap = ch_flit[1].age - list_age[0][0][0];
  assign passed = ch_valid[1] && ch_flit[1].in_vc == '0 &&
      ch_flit[1].flit.data[SrcLsb+:IdxW] == '0 && list_count[0][0] != '0 &&
      pass_gap != '0 && !pass_gap[AgeWidth-1];

  always_comb begin
    if (rst_n) begin
      p_one_copy : assert (held_tags == FlightW'(tracked_q));
      p_once : assert (!tag_out || tracked_q);
      p_order : assert (!tag_out || ahead_q == '0);
      p_not_passed : assert (!(stream_out && tracked_q && ahead_q == '0) || tag_out);
      p_one_out : assert (out_count <= FlightW'(1));
      for (int j = 0; j < T; j++) begin
        assert (!(ch_valid[j] && ch_flit[j].flit.data[0]) || ch_flit[j] == tagged_q);
        assert (!u_sub.u_alloc.gnt_any[j] || u_sub.u_alloc.crd_ok[j][u_sub.u_alloc.gnt_outvc[j]]);
      end
      for (int i = 0; i < T; i++) begin
        assert (!row_crd[i].valid || row_occ[i][row_crd[i].vc] > CntW'(row_left[i][row_crd[i].vc]));
        assert (!framed_q || !read_open[i] || read_alone[i]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (tracked_q && tag_out);
      c_delivered_behind : cover (tracked_q && tag_out && behind_q);
      c_stall :
      cover (row_occ[0][0] != '0 && row_shared[0] == SumW'(Depth - NumVcs) &&
             list_count[0][0] != '0);
      c_vc_full : cover (32'(list_count[0][0]) == Slots);
      c_passed : cover (passed);
      c_open_alone : cover (read_open[0]);
      c_reserved_early : cover (|read_early);
      c_reserved_passed : cover (|reserved_passed);
    end
  end

endmodule
