// ============================================================================
// sub_track.sv : tagged flit from row bus to subswitch channel
// ============================================================================

module sub_track #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    localparam int unsigned   T       = Cfg.tiles_per_side,
    localparam int unsigned   P       = Cfg.num_ports
) (
    input logic   clk,
    input logic   rst_n,
    input logic   in_valid[T],
    input iflit_t in_flit [T],
    input logic   ch_valid[T][T],
    input iflit_t ch_flit [T][T]
);

  import elh_pkg::*;

  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned RowPtrW = $clog2(RowDepth);
  localparam int unsigned IdxW = $clog2(T);
  localparam int unsigned SeqLsb = 8;
  localparam int unsigned SeqW = 24;

  typedef logic [SeqW-1:0] seq_t;
  typedef logic [$clog2(P)-1:0] port_t;
  typedef logic [IdxW-1:0] idx_t;

  // --------------------------------------------------------------------------
  // Stream of a flit
  // --------------------------------------------------------------------------
  // The testbench keeps the source input in data[7:0] and a unique sequence
  // number in data[31:8]. A stream is one input, input VC, output port and
  // output VC. The tagged flit is found again by its sequence number.
  int unsigned flight        [T][NumVcs][P][NumVcs];
  logic        tracked_q;
  int unsigned watch_in;
  int unsigned watch_vc;
  int unsigned watch_port;
  int unsigned watch_outvc;
  seq_t        tagged_seq_q;
  iflit_t      tagged_q;
  int unsigned ahead_q;
  int unsigned watched_q;
  int unsigned arm_q;
  int unsigned tracked_total;
  logic        watching_q;

  function automatic seq_t seq_of(iflit_t flit);
    return flit.flit.data[SeqLsb+:SeqW];
  endfunction

  function automatic logic in_watched(int unsigned input_idx, iflit_t flit);
    return watching_q && input_idx == watch_in && 32'(flit.in_vc) == watch_vc &&
        32'(flit.out_port) == watch_port && 32'(flit.flit.vc) == watch_outvc;
  endfunction

  function automatic logic out_watched(iflit_t flit);
    return in_watched(32'(flit.flit.data[7:0]), flit);
  endfunction

  // --------------------------------------------------------------------------
  // Inputs and outputs of one cycle
  // --------------------------------------------------------------------------
  logic   tag_in;
  int     tag_input;
  logic   stream_in;
  logic   stream_out;
  logic   tag_out;
  iflit_t out_flit;

  always_comb begin
    tag_in    = 1'b0;
    tag_input = 0;
    if (!tracked_q && arm_q == 0) begin
      for (int i = 0; i < T; i++) begin
        if (in_valid[i] && !tag_in) begin
          tag_in    = 1'b1;
          tag_input = i;
        end
      end
    end
    stream_in = 1'b0;
    for (int i = 0; i < T; i++) begin
      if (in_valid[i] && in_watched(i, in_flit[i])) stream_in = 1'b1;
    end
    stream_out = 1'b0;
    tag_out    = 1'b0;
    out_flit   = '0;
    for (int c = 0; c < T; c++) begin
      for (int j = 0; j < T; j++) begin
        if (ch_valid[c][j]) begin
          if (out_watched(ch_flit[c][j])) begin
            stream_out = 1'b1;
            out_flit   = ch_flit[c][j];
          end
          if (watching_q && seq_of(ch_flit[c][j]) == tagged_seq_q) begin
            tag_out  = 1'b1;
            out_flit = ch_flit[c][j];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tracking
  // --------------------------------------------------------------------------
  // A new flit is tagged some cycles after the previous one has left, so
  // every test tracks a series of flits with varied traffic ahead of them.
  // The flight counts of every stream are updated in place, because an
  // input and an output of one stream can meet in a cycle. The assertions
  // read only the registered count of the watched stream.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (flight[i, v, p, w]) flight[i][v][p][w] = 0;
      tracked_q     <= 1'b0;
      watching_q    <= 1'b0;
      watch_in      <= 0;
      watch_vc      <= 0;
      watch_port    <= 0;
      watch_outvc   <= 0;
      tagged_seq_q  <= '0;
      tagged_q      <= '0;
      ahead_q       <= 0;
      watched_q     <= 0;
      arm_q         <= 16;
      tracked_total <= 0;
    end else begin
      if (arm_q != 0) arm_q <= arm_q - 1;

      // New tag, behind the stream flits still inside
      if (tag_in) begin
        iflit_t      flit;
        int unsigned leaving;
        flit    = in_flit[tag_input];
        leaving = 0;
        // The channel does not carry the packet-credit mark
        flit.pkt_credit = 1'b0;
        for (int c = 0; c < T; c++) begin
          for (int j = 0; j < T; j++) begin
            if (ch_valid[c][j] && 32'(ch_flit[c][j].flit.data[7:0]) == tag_input &&
                ch_flit[c][j].in_vc == flit.in_vc && ch_flit[c][j].out_port == flit.out_port &&
                ch_flit[c][j].flit.vc == flit.flit.vc) begin
              leaving++;
            end
          end
        end
        tracked_q <= 1'b1;
        watching_q <= 1'b1;
        watch_in <= tag_input;
        watch_vc <= 32'(flit.in_vc);
        watch_port <= 32'(flit.out_port);
        watch_outvc <= 32'(flit.flit.vc);
        tagged_seq_q <= seq_of(flit);
        tagged_q <= flit;
        ahead_q <= flight[tag_input][flit.in_vc][port_t'(flit.out_port)][flit.flit.vc] - leaving;
        watched_q     <= flight[tag_input][flit.in_vc][port_t'(flit.out_port)][flit.flit.vc] -
            leaving + 1;
        tracked_total <= tracked_total + 1;
      end else if (watching_q) begin
        watched_q <= watched_q + 32'(stream_in) - 32'(stream_out);
      end
      if (tracked_q && stream_out && !tag_out && ahead_q != 0) begin
        ahead_q <= ahead_q - 1;
      end
      if (tracked_q && tag_out) begin
        tracked_q <= 1'b0;
        arm_q     <= 1 + $urandom % 64;
      end

      // Flight counts
      for (int i = 0; i < T; i++) begin
        if (in_valid[i]) begin
          flight[i][in_flit[i].in_vc][port_t'(in_flit[i].out_port)][in_flit[i].flit.vc]++;
        end
      end
      for (int c = 0; c < T; c++) begin
        for (int j = 0; j < T; j++) begin
          if (ch_valid[c][j] && 32'(ch_flit[c][j].flit.data[7:0]) < T) begin
            flight[idx_t'(ch_flit[c][j].flit.data[7:0])][ch_flit[c][j].in_vc]
                [port_t'(ch_flit[c][j].out_port)][ch_flit[c][j].flit.vc]--;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stream flits held on the path
  // --------------------------------------------------------------------------
  // The row bus stages and the list of the watched input VC and channel in
  // each row buffer are searched, the list by its own pointers.
  int unsigned held_count[T][T];
  int unsigned held_tags [T][T];

  for (genvar c = 0; c < T; c++) begin : g_tile
    for (genvar i = 0; i < T; i++) begin : g_in
      always_comb begin
        logic        [RowPtrW-1:0] entry;
        int unsigned               list;
        iflit_t                    flit;
        flit             = '0;
        held_count[c][i] = 0;
        held_tags[c][i]  = 0;
        if (c == 0 && tb_sub.u_row.bus_valid_q[i] && in_watched(
                i, tb_sub.u_row.bus_flit_q[i]
            )) begin
          held_count[c][i]++;
          if (tracked_q && seq_of(tb_sub.u_row.bus_flit_q[i]) == tagged_seq_q) held_tags[c][i]++;
        end
        if (tb_sub.tile_valid[c][i] && in_watched(i, tb_sub.tile_flit[c][i])) begin
          held_count[c][i]++;
          if (tracked_q && seq_of(tb_sub.tile_flit[c][i]) == tagged_seq_q) held_tags[c][i]++;
        end

        list  = watch_vc * T + watch_port / T;
        entry = tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.head_q[list];
        if (tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.valid_q[list]) begin
          for (int n = 0; n < RowDepth; n++) begin
            flit = '0;
            flit.in_vc = VcWidth'(watch_vc);
            flit.out_port = PortWidth'({idx_t'(watch_port / T), IdxW'(c)});
            flit.flit.vc = tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.meta_q[entry].out_vc;
            flit.flit.data = tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.data_q[entry].data;
            if (in_watched(i, flit)) begin
              held_count[c][i]++;
              if (tracked_q && seq_of(flit) == tagged_seq_q) held_tags[c][i]++;
            end
            if (entry == tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.tail_q[list]) break;
            entry = tb_sub.g_tile[c].u_sub.g_rowbuf[i].u_buf.next_q[entry];
          end
        end
      end
    end
  end

  int unsigned held_total;
  int unsigned tags_total;
  int unsigned flight_watched;

  // The channel register is the last stage, and a flit in it is counted out
  // at the end of the cycle
  always_comb begin
    held_total = 32'(stream_out);
    tags_total = 32'(tag_out && tracked_q);
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        held_total += held_count[c][i];
        tags_total += held_tags[c][i];
      end
    end
    flight_watched = watched_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // Properties of the formal path proof, with the subswitch channel as the
  // end of the path
  a_track_known :
  assert property (@(posedge clk) disable iff (!rst_n) stream_out |-> flight_watched != 0);
  a_track_stream :
  assert property (@(posedge clk) disable iff (!rst_n) tag_out |-> stream_out);
  a_track_once :
  assert property (@(posedge clk) disable iff (!rst_n) tag_out |-> tracked_q);
  a_track_order :
  assert property (@(posedge clk) disable iff (!rst_n) tag_out |-> ahead_q == 0);
  a_track_not_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_out && tracked_q && ahead_q == 0 |-> tag_out);
  a_track_intact :
  assert property (@(posedge clk) disable iff (!rst_n) tag_out |-> out_flit == tagged_q);
  a_track_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_total == flight_watched);
  a_track_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) tags_total == 32'(tracked_q));
  a_track_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) tracked_q |-> ahead_q < flight_watched);

endmodule
