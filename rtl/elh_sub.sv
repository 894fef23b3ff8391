// ============================================================================
// elh_sub.sv : subswitch of one tile
// ============================================================================

module elh_sub #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    parameter  int unsigned   Col     = 0,
    localparam int unsigned   T       = Cfg.tiles_per_side
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          gate_en_i,
    input  logic          in_valid_i     [T],
    input  iflit_t        in_flit_i      [T],
    input  logic          in_early_i     [T],
    output elh_pkg::crd_t in_crd_o       [T],
    output logic          ch_valid_o     [T],
    output iflit_t        ch_flit_o      [T],
    input  elh_pkg::crd_t ch_crd_i       [T],
    output logic          rowbuf_clk_on_o[T]
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1;
  localparam int unsigned NumLists = NumVcs * T;
  localparam int unsigned DataW = $bits(iflit_t) - AgeWidth - PortWidth - 2 * VcWidth - 4;

  // --------------------------------------------------------------------------
  // Row buffer entry
  // --------------------------------------------------------------------------
  // The allocator sees the fields below for the head of every list and for
  // the flit behind the proposed head, and reads the payload of one list a
  // cycle. The list gives the input VC and the channel, so neither is stored.
  typedef struct packed {
    logic [AgeWidth-1:0] age;
    logic [VcWidth-1:0]  out_vc;
    logic                head;
    logic                tail;
  } meta_t;

  typedef struct packed {
    logic             poison;
    logic [DataW-1:0] data;
  } payload_t;

  // --------------------------------------------------------------------------
  // Row buffers, one per input of the row, lists by input VC and channel
  // --------------------------------------------------------------------------
  logic     [NumLists-1:0] head_valid [T];
  logic     [NumLists-1:0] head_open  [T];
  meta_t                   head_meta  [T] [NumLists];
  logic     [       T-1:0] next_valid;
  logic     [       T-1:0] next_open;
  meta_t                   next_meta  [T];
  payload_t                rd_data    [T];
  logic     [  CountW-1:0] count      [T] [  NumVcs];
  logic     [       T-1:0] empty;
  logic                    rd_valid   [T];
  logic     [ VcWidth-1:0] rd_vc      [T];
  logic     [    IdxW-1:0] rd_chan    [T];
  meta_t                   wr_meta    [T];
  payload_t                wr_data    [T];
  logic     [       T-1:0] wr_open;
  crd_t                    crd_q      [T];

  for (genvar i = 0; i < T; i++) begin : g_rowbuf
    assign wr_meta[i] = '{
            age: in_flit_i[i].age,
            out_vc: in_flit_i[i].flit.vc,
            head: in_flit_i[i].flit.head,
            tail: in_flit_i[i].flit.tail
        };
    assign wr_data[i] = '{poison: in_flit_i[i].flit.poison, data: in_flit_i[i].flit.data};

    // A head with packet credits is never marked open, so the tail rule of
    // the allocator passes it as soon as it is written.
    assign wr_open[i] = in_flit_i[i].flit.head && !in_flit_i[i].flit.tail &&
        !in_flit_i[i].pkt_credit;

    elh_vc_buf #(
        .Depth     (Depth),
        .NumVcs    (NumVcs),
        .ListsPerVc(T),
        .meta_t    (meta_t),
        .data_t    (payload_t)
    ) u_buf (
        .clk           (clk),
        .rst_n         (rst_n),
        .gate_en_i     (gate_en_i),
        .early_i       (in_early_i[i] || crd_q[i].valid),
        .wr_valid_i    (in_valid_i[i]),
        .wr_vc_i       (in_flit_i[i].in_vc),
        .wr_list_i     (in_flit_i[i].out_port[IdxW+:IdxW]),
        .wr_open_i     (wr_open[i]),
        .wr_close_i    (in_flit_i[i].flit.tail),
        .wr_meta_i     (wr_meta[i]),
        .wr_data_i     (wr_data[i]),
        .rd_valid_i    (rd_valid[i]),
        .rd_vc_i       (rd_vc[i]),
        .rd_list_i     (rd_chan[i]),
        .rd_data_vc_i  (rd_vc[i]),
        .rd_data_list_i(rd_chan[i]),
        .rd_data_o     (rd_data[i]),
        .next_vc_i     (rd_vc[i]),
        .next_list_i   (rd_chan[i]),
        .next_valid_o  (next_valid[i]),
        .next_open_o   (next_open[i]),
        .next_meta_o   (next_meta[i]),
        .head_valid_o  (head_valid[i]),
        .head_open_o   (head_open[i]),
        .head_meta_o   (head_meta[i]),
        .count_o       (count[i]),
        .empty_o       (empty[i]),
        .clk_on_o      (rowbuf_clk_on_o[i])
    );
  end

  // --------------------------------------------------------------------------
  // Allocation
  // --------------------------------------------------------------------------
  elh_sub_alloc #(
      .Cfg      (Cfg),
      .iflit_t  (iflit_t),
      .meta_t   (meta_t),
      .payload_t(payload_t),
      .Col      (Col)
  ) u_alloc (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid_i(head_valid),
      .head_open_i (head_open),
      .head_meta_i (head_meta),
      .next_valid_i(next_valid),
      .next_open_i (next_open),
      .next_meta_i (next_meta),
      .rd_data_i   (rd_data),
      .rd_valid_o  (rd_valid),
      .rd_vc_o     (rd_vc),
      .rd_chan_o   (rd_chan),
      .ch_valid_o  (ch_valid_o),
      .ch_flit_o   (ch_flit_o),
      .ch_crd_i    (ch_crd_i)
  );

  // --------------------------------------------------------------------------
  // Row buffer credit returns
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < T; i++) begin
        crd_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < T; i++) begin
        crd_q[i].valid <= rd_valid[i];
        crd_q[i].vc    <= rd_vc[i];
      end
    end
  end

  assign in_crd_o = crd_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Col < T)
    else $fatal(1, "elh_sub: tile index out of range");
  end

  for (genvar i = 0; i < T; i++) begin : g_assert
    int unsigned                total;
    logic                       early_q;
    logic                       clk_on_q;
    logic        [  NumVcs-1:0] vc_count_match;
    logic        [NumLists-1:0] list_open_q;
    logic        [NumLists-1:0] list_packet;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        early_q     <= 1'b0;
        clk_on_q    <= 1'b0;
        list_open_q <= '0;
      end else begin
        early_q  <= in_early_i[i];
        clk_on_q <= rowbuf_clk_on_o[i];
        for (int unsigned l = 0; l < NumLists; l++) begin
          list_open_q[l] <= rd_valid[i] && 32'({rd_vc[i], rd_chan[i]}) == l &&
              !head_meta[i][l].tail;
        end
      end
    end

    // Checks per VC and list are folded into one assertion each to keep the
    // simulation model's scopes few. A list never holds a new head behind
    // the body of an unfinished packet.
    always_comb begin
      total = 0;
      for (int v = 0; v < NumVcs; v++) begin
        total += 32'(count[i][v]);
        vc_count_match[v] = (|head_valid[i][v*T+:T]) == (count[i][v] != '0);
      end
      for (int unsigned l = 0; l < NumLists; l++) begin
        list_packet[l] = !(list_open_q[l] && head_valid[i][l]) || !head_meta[i][l].head;
      end
    end

    a_in_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid_i[i] |-> 32'(in_flit_i[i].out_port) % T == Col &&
                          32'(in_flit_i[i].out_port) < Cfg.num_ports);
    a_early_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[i] |-> early_q);
    a_read_head :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[i] |-> head_valid[i][{
      rd_vc[i], rd_chan[i]
    }]);
    a_fill_bound :
    assert property (@(posedge clk) disable iff (!rst_n) total <= Depth);
    a_empty :
    assert property (@(posedge clk) disable iff (!rst_n) empty[i] == (total == 0));

    // The enable is high exactly while the buffer holds flits, a flit is one
    // stage away or a credit return is pending. It rises a cycle ahead of
    // every arrival, so a registered gate enable misses none.
    a_clock_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        rowbuf_clk_on_o[i] == (!empty[i] || in_early_i[i] || in_valid_i[i] || crd_q[i].valid));
    a_clock_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid_i[i] |-> clk_on_q);
    a_clock_off_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !rowbuf_clk_on_o[i] |-> empty[i] && !in_valid_i[i] && !rd_valid[i]);

    a_head_count :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_count_match);
    a_list_packet :
    assert property (@(posedge clk) disable iff (!rst_n) &list_packet);

    // Open marks against the flits written to each list. A list head is
    // marked exactly when it is a head without packet credits whose tail is
    // not yet written, so a head with packet credits is eligible as soon as
    // it is written and any other head keeps the tail rule.
    typedef struct packed {
      logic head;
      logic tail;
      logic reserved;
    } listed_t;

    listed_t                listed_q      [NumLists][$];
    listed_t                written;
    logic    [NumLists-1:0] open_match;
    logic    [NumLists-1:0] reserved_open;

    assign written.head     = in_flit_i[i].flit.head;
    assign written.tail     = in_flit_i[i].flit.tail;
    assign written.reserved = in_flit_i[i].flit.head && in_flit_i[i].pkt_credit;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned l = 0; l < NumLists; l++) begin
          listed_q[l].delete();
        end
      end else begin
        if (rd_valid[i] && listed_q[{rd_vc[i], rd_chan[i]}].size() != 0) begin
          void'(listed_q[{rd_vc[i], rd_chan[i]}].pop_front());
        end
        if (in_valid_i[i]) begin
          listed_q[{in_flit_i[i].in_vc, in_flit_i[i].out_port[IdxW+:IdxW]}].push_back(written);
        end
      end
    end

    always_comb begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        logic front_head;
        logic front_reserved;
        logic tail_written;
        front_head     = listed_q[l].size() != 0 && listed_q[l][0].head;
        front_reserved = front_head && listed_q[l][0].reserved;
        tail_written   = 1'b0;
        for (int n = 0; n < listed_q[l].size(); n++) begin
          if (listed_q[l][n].tail) tail_written = 1'b1;
        end
        open_match[l]    = head_open[i][l] == (front_head && !front_reserved && !tail_written);
        reserved_open[l] = !(front_reserved && head_open[i][l]);
      end
    end

    a_open_rule :
    assert property (@(posedge clk) disable iff (!rst_n) &open_match);
    a_reserved_not_open :
    assert property (@(posedge clk) disable iff (!rst_n) &reserved_open);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
