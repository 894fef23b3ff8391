// ============================================================================
// elh_formal_path.sv : one tagged flit from subswitch to column output
// ============================================================================

module elh_formal_path #(
    parameter int unsigned DataBits = 8,
    localparam elh_pkg::cfg_t Cfg = elh_pkg::CfgFormal,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned FlitBits = elh_pkg::VcWidth + 3 + DataBits,
    localparam int unsigned   InBits   = elh_pkg::AgeWidth + elh_pkg::PortWidth +
                                         elh_pkg::VcWidth + FlitBits
) (
    input logic                        clk,
    input logic                        gate_en,
    input logic                        in_early     [T],
    input logic                        in_valid     [T],
    input logic [          InBits-1:0] in_bits      [T],
    input logic [            IdxW-1:0] watch_in,
    input logic [elh_pkg::VcWidth-1:0] watch_vc,
    input logic [elh_pkg::VcWidth-1:0] watch_outvc,
    input logic                        tag,
    input logic                        other_valid,
    input logic [          InBits-1:0] other_bits,
    input logic                        far_crd_valid,
    input logic [elh_pkg::VcWidth-1:0] far_crd_vc,
    input logic [ elh_pkg::NumVcs-1:0] vc_credit_ok,
    input logic                        egress_ready
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Flit types
  // --------------------------------------------------------------------------
  // The data carries the tag in bit 0 and the source input and input VC
  // above it. The rest of the data stays free. No unit on the path reads
  // the data, so these bits stand for the whole payload.
  localparam int unsigned TagBit = 0;
  localparam int unsigned SrcLsb = 1;
  localparam int unsigned VcLsb = SrcLsb + IdxW;
  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned ColDepth = Cfg.col_buf_depth;
  localparam int unsigned RowCntW = $clog2(RowDepth + 1);
  localparam int unsigned ColCntW = $clog2(ColDepth + 1);
  localparam int unsigned RowPtrW = $clog2(RowDepth);
  localparam int unsigned ColPtrW = $clog2(ColDepth);
  localparam int unsigned FlightW = 6;

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  // Flit-by-flit traffic only, so the packet-credit mark stays clear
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
  // The solver starts every other register at a free value.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Watched stream
  // --------------------------------------------------------------------------
  // The input, input VC and output VC of the stream whose flits are counted
  // are free in the reset cycle and never change. The tag picks one flit of
  // the stream. They are loaded in reset, because Yosys removes a register
  // that only holds its free initial value and leaves a new value each step.
  idx_t watch_in_q;
  vc_t  watch_vc_q;
  vc_t  watch_outvc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_in_q    <= watch_in;
      watch_vc_q    <= watch_vc;
      watch_outvc_q <= watch_outvc;
    end
  end

  function automatic logic in_stream(iflit_t flit);
    return flit.in_vc == watch_vc_q && flit.flit.vc == watch_outvc_q && flit.out_port == '0;
  endfunction

  function automatic logic out_stream(flit_t flit);
    return flit.vc == watch_outvc_q && flit.data[SrcLsb+:IdxW] == watch_in_q &&
        flit.data[VcLsb+:VcWidth] == watch_vc_q;
  endfunction

  // --------------------------------------------------------------------------
  // Row buffer inputs
  // --------------------------------------------------------------------------
  logic   tracked_q;
  logic   delivered_q;
  logic   write_tagged;
  logic   stream_in;
  iflit_t in_flit      [T];

  for (genvar i = 0; i < T; i++) begin : g_in
    always_comb begin
      in_flit[i]                           = iflit_t'({1'b0, in_bits[i]});
      in_flit[i].flit.data[TagBit]         = write_tagged && idx_t'(i) == watch_in_q;
      in_flit[i].flit.data[SrcLsb+:IdxW]   = idx_t'(i);
      in_flit[i].flit.data[VcLsb+:VcWidth] = in_flit[i].in_vc;
    end
  end

  always_comb begin
    stream_in = 1'b0;
    for (int i = 0; i < T; i++) begin
      if (idx_t'(i) == watch_in_q) begin
        stream_in = in_valid[i] && in_stream(in_flit[i]);
      end
    end
  end

  assign write_tagged = tag && stream_in && !tracked_q && !delivered_q;

  // --------------------------------------------------------------------------
  // Subswitch (0, 0) and column of port 0
  // --------------------------------------------------------------------------
  // The row buffers take their inputs straight from the solver, one cycle
  // after the early flag as the row bus drives them.
  crd_t   row_crd      [T];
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

  // Column of port 0: channel 0 of this subswitch and free traffic from the
  // subswitch of row 1
  logic                col_valid    [     T];
  iflit_t              col_flit     [     T];
  crd_t                col_crd      [     T];
  logic                grant_valid;
  flit_t               grant_flit;
  idx_t                grant_src;
  logic   [NumVcs-1:0] vc_held_q;
  idx_t                vc_owner_q   [NumVcs];
  logic   [       7:0] occupancy;
  logic                busy;
  logic   [NumVcs-1:0] vc_queued;
  logic                colbuf_clk_on[     T];
  iflit_t              other_flit;

  always_comb begin
    other_flit                   = iflit_t'({1'b0, other_bits});
    other_flit.flit.data[TagBit] = 1'b0;
  end

  assign col_valid[0] = ch_valid[0];
  assign col_flit[0]  = ch_flit[0];
  assign col_valid[1] = other_valid;
  assign col_flit[1]  = other_flit;

  elh_col #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t)
  ) u_col (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (gate_en),
      .ch_valid_i     (col_valid),
      .ch_flit_i      (col_flit),
      .ch_crd_o       (col_crd),
      .grant_valid_o  (grant_valid),
      .grant_flit_o   (grant_flit),
      .grant_src_o    (grant_src),
      .vc_held_i      (vc_held_q),
      .vc_owner_i     (vc_owner_q),
      .vc_credit_ok_i (vc_credit_ok),
      .egress_ready_i (egress_ready),
      .occupancy_o    (occupancy),
      .busy_o         (busy),
      .vc_queued_o    (vc_queued),
      .colbuf_clk_on_o(colbuf_clk_on)
  );

  assign ch_crd[0]       = col_crd[0];
  assign ch_crd[1].valid = far_crd_valid;
  assign ch_crd[1].vc    = far_crd_vc;

  // Output VC state, as elh_out_port keeps it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_held_q  <= '0;
      vc_owner_q <= '{default: '0};
    end else if (grant_valid) begin
      if (grant_flit.head && !grant_flit.tail) begin
        vc_held_q[grant_flit.vc]  <= 1'b1;
        vc_owner_q[grant_flit.vc] <= grant_src;
      end else if (!grant_flit.head && grant_flit.tail) begin
        vc_held_q[grant_flit.vc] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Senders
  // --------------------------------------------------------------------------
  // The row buffer inputs follow the credit rule of the row buffer, as
  // elh_in_row_credit does, and the row 1 channel that of the column buffer.
  // Packets do not interleave on an input VC, nor on an output VC of a
  // channel.
  logic [ NumVcs-1:0] row_ok         [     T];
  logic [RowCntW-1:0] row_occupancy  [     T] [NumVcs];
  logic [RowCntW-1:0] row_total      [     T];
  logic [ NumVcs-1:0] other_ok;
  logic [ColCntW-1:0] other_occupancy[NumVcs];
  logic [ColCntW-1:0] other_total;

  for (genvar i = 0; i < T; i++) begin : g_row_mirror
    elh_credit_mirror #(
        .Depth (RowDepth),
        .NumVcs(NumVcs)
    ) u_mirror (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (in_valid[i]),
        .take_vc_i  (in_flit[i].in_vc),
        .free_i     (row_crd[i].valid),
        .free_vc_i  (row_crd[i].vc),
        .ok_o       (row_ok[i]),
        .occupancy_o(row_occupancy[i]),
        .total_o    (row_total[i])
    );
  end

  elh_credit_mirror #(
      .Depth (ColDepth),
      .NumVcs(NumVcs)
  ) u_other_mirror (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (other_valid),
      .take_vc_i  (other_flit.flit.vc),
      .free_i     (col_crd[1].valid),
      .free_vc_i  (col_crd[1].vc),
      .ok_o       (other_ok),
      .occupancy_o(other_occupancy),
      .total_o    (other_total)
  );

  logic [NumVcs-1:0] in_open_q    [T];
  logic              in_chan_q    [T] [NumVcs];
  vc_t               in_outvc_q   [T] [NumVcs];
  logic [NumVcs-1:0] other_open_q;
  logic              early_q      [T];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < T; i++) begin
        in_open_q[i] <= '0;
        for (int v = 0; v < NumVcs; v++) begin
          in_chan_q[i][v]  <= 1'b0;
          in_outvc_q[i][v] <= '0;
        end
      end
      other_open_q <= '0;
      for (int i = 0; i < T; i++) begin
        early_q[i] <= 1'b0;
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        early_q[i] <= in_early[i];
      end
      for (int i = 0; i < T; i++) begin
        if (in_valid[i]) begin
          in_open_q[i][in_flit[i].in_vc]  <= !in_flit[i].flit.tail;
          in_chan_q[i][in_flit[i].in_vc]  <= in_flit[i].out_port[1];
          in_outvc_q[i][in_flit[i].in_vc] <= in_flit[i].flit.vc;
        end
      end
      if (other_valid) begin
        other_open_q[other_flit.flit.vc] <= !other_flit.flit.tail;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int i = 0; i < T; i++) begin
        if (in_valid[i]) begin
          assume (early_q[i]);
          assume (in_flit[i].out_port == PortWidth'(0) || in_flit[i].out_port == PortWidth'(2));
          assume (row_ok[i][in_flit[i].in_vc]);
          assume (in_flit[i].flit.head == !in_open_q[i][in_flit[i].in_vc]);
          if (in_open_q[i][in_flit[i].in_vc]) begin
            assume (in_flit[i].out_port[1] == in_chan_q[i][in_flit[i].in_vc]);
            assume (in_flit[i].flit.vc == in_outvc_q[i][in_flit[i].in_vc]);
          end
        end
      end
      if (other_valid) begin
        assume (other_ok[other_flit.flit.vc]);
        assume (other_flit.flit.head == !other_open_q[other_flit.flit.vc]);
      end
      // Port 2 returns a credit only for a flit it holds
      if (far_crd_valid) begin
        assume (u_sub.u_alloc.crd_occ[1][ch_crd[1].vc] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit and its stream
  // --------------------------------------------------------------------------
  // flight_q counts the stream's flits between the row buffer input and the
  // column output, ahead_q those of them written before the tagged flit.
  logic                stream_out;
  logic                tag_out;
  logic  [FlightW-1:0] flight_q;
  logic  [FlightW-1:0] ahead_q;
  flit_t               tagged_q;
  flit_t               tagged_in;

  assign stream_out = grant_valid && grant_src == idx_t'(0) && out_stream(grant_flit);
  assign tag_out    = grant_valid && grant_flit.data[TagBit];

  always_comb begin
    tagged_in = '0;
    for (int i = 0; i < T; i++) begin
      if (idx_t'(i) == watch_in_q) begin
        tagged_in = in_flit[i].flit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      delivered_q <= 1'b0;
      flight_q    <= '0;
      ahead_q     <= '0;
      tagged_q    <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(stream_in) - FlightW'(stream_out);
      if (write_tagged) begin
        tracked_q <= 1'b1;
        ahead_q   <= flight_q - FlightW'(stream_out);
        tagged_q  <= tagged_in;
      end
      if (tracked_q && stream_out && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_q && tag_out) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream flits held on the path
  // --------------------------------------------------------------------------
  // Each stage and each list that can hold a stream flit is searched, the
  // lists by walking their own pointers, so a flit that the path dropped or
  // copied shows as a count that differs from flight_q.
  logic [FlightW-1:0] row_count[T];
  logic [FlightW-1:0] row_tags[T];
  logic [FlightW-1:0] col_count;
  logic [FlightW-1:0] col_tags;
  logic [FlightW-1:0] held_count;
  logic [FlightW-1:0] held_tags;

  // Row buffer list of the input VC toward channel 0
  for (genvar i = 0; i < T; i++) begin : g_row_walk
    always_comb begin
      logic [RowPtrW-1:0] entry;
      logic [$clog2(NumVcs*T)-1:0] list;
      logic walking;
      row_count[i] = '0;
      row_tags[i] = '0;
      list = {watch_vc_q, idx_t'(0)};
      entry = u_sub.g_rowbuf[i].u_buf.head_q[list];
      walking = u_sub.g_rowbuf[i].u_buf.valid_q[list];
      for (int n = 0; n < RowDepth; n++) begin
        if (walking) begin
          if (u_sub.g_rowbuf[i].u_buf.meta_q[entry].out_vc == watch_outvc_q) begin
            row_count[i] += 1'b1;
            row_tags[i] += FlightW'(u_sub.g_rowbuf[i].u_buf.data_q[entry].data[TagBit]);
          end
          walking = entry != u_sub.g_rowbuf[i].u_buf.tail_q[list];
          entry   = u_sub.g_rowbuf[i].u_buf.next_q[entry];
        end
      end
    end
  end

  // Column channel stages and column buffer list of the output VC
  always_comb begin
    logic [ColPtrW-1:0] entry;
    col_count = '0;
    col_tags  = '0;
    if (ch_valid[0] && out_stream(ch_flit[0].flit)) begin
      col_count += 1'b1;
      col_tags += FlightW'(ch_flit[0].flit.data[TagBit]);
    end
    if (u_col.stage1_valid_q[0] && out_stream(u_col.stage1_entry_q[0].flit)) begin
      col_count += 1'b1;
      col_tags += FlightW'(u_col.stage1_entry_q[0].flit.data[TagBit]);
    end
    if (u_col.stage2_valid_q[0] && out_stream(u_col.stage2_entry_q[0].flit)) begin
      col_count += 1'b1;
      col_tags += FlightW'(u_col.stage2_entry_q[0].flit.data[TagBit]);
    end

    entry = u_col.g_buf[0].u_buf.head_q[watch_outvc_q];
    for (int n = 0; n < ColDepth; n++) begin
      if (ColCntW'(n) < u_col.g_buf[0].u_buf.count_q[watch_outvc_q]) begin
        if (out_stream(
                flit_t'({watch_outvc_q, 3'b000, u_col.g_buf[0].u_buf.data_q[entry].data})
            )) begin
          col_count += 1'b1;
          col_tags += FlightW'(u_col.g_buf[0].u_buf.data_q[entry].data[TagBit]);
        end
        entry = u_col.g_buf[0].u_buf.next_q[entry];
      end
    end
  end

  always_comb begin
    held_count = col_count;
    held_tags  = col_tags;
    for (int i = 0; i < T; i++) begin
      if (idx_t'(i) == watch_in_q) begin
        held_count += row_count[i];
        held_tags += row_tags[i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The tagged flit leaves once, with its own fields, after every earlier
  // flit of its stream and before every later one. While it is inside,
  // exactly one copy of it is held and no stream flit is lost or doubled.
  always_comb begin
    if (rst_n) begin
      p_known : assert (!stream_out || flight_q != '0);
      p_tag_stream : assert (!tag_out || stream_out);
      p_once : assert (!tag_out || tracked_q);
      p_order : assert (!tag_out || ahead_q == '0);
      p_not_passed : assert (!(stream_out && tracked_q && ahead_q == '0) || tag_out);
      p_intact : assert (!tag_out || grant_flit == tagged_q);
      p_held : assert (held_count == flight_q);
      p_one_copy : assert (held_tags == FlightW'(tracked_q));
      p_ahead : assert (!tracked_q || ahead_q < flight_q);
    end
  end

  // Stream flits that were ahead of the tagged flit when it was written
  logic [FlightW-1:0] behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_q <= '0;
    end else if (write_tagged) begin
      behind_q <= flight_q - FlightW'(stream_out);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (tracked_q && tag_out);
      c_behind_stream : cover (tracked_q && tag_out && behind_q != '0);
      c_beside_other : cover (tracked_q && tag_out && u_col.g_buf[1].u_buf.total_q != '0);
    end
  end

endmodule
