// ============================================================================
// elh_col.sv : column channels, column buffers, output arbiter
// ============================================================================

module elh_col #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           flit_t  = elh_pkg::flit_default_t,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    localparam int unsigned   T       = Cfg.tiles_per_side,
    localparam int unsigned   SrcW    = T > 1 ? $clog2(T) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                gate_en_i,
    input  logic                                ch_valid_i     [              T],
    input  iflit_t                              ch_flit_i      [              T],
    output elh_pkg::crd_t                       ch_crd_o       [              T],
    output logic                                grant_valid_o,
    output flit_t                               grant_flit_o,
    output logic          [           SrcW-1:0] grant_src_o,
    input  logic          [elh_pkg::NumVcs-1:0] vc_held_i,
    input  logic          [           SrcW-1:0] vc_owner_i     [elh_pkg::NumVcs],
    input  logic          [elh_pkg::NumVcs-1:0] vc_credit_ok_i,
    input  logic                                egress_ready_i,
    output logic          [                7:0] occupancy_o,
    output logic                                busy_o,
    output logic          [elh_pkg::NumVcs-1:0] vc_queued_o,
    output logic                                colbuf_clk_on_o[              T]
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------
  localparam int unsigned BufDepth = Cfg.col_buf_depth;
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned OccW = $clog2(T * BufDepth + 1);
  localparam int unsigned DataW = $bits(flit_t) - VcWidth - 3;
  localparam int unsigned OccMax = 255;

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [SrcW-1:0] src_t;

  // Column channel stage
  typedef struct packed {
    logic [AgeWidth-1:0] age;
    flit_t               flit;
  } entry_t;

  // Column buffer entry, listed by output VC
  typedef struct packed {
    logic [AgeWidth-1:0] age;
    logic                head;
    logic                tail;
  } meta_t;

  typedef struct packed {
    logic             poison;
    logic [DataW-1:0] data;
  } payload_t;

  // --------------------------------------------------------------------------
  // Column channels
  // --------------------------------------------------------------------------
  logic   [T-1:0] stage1_valid_q;
  logic   [T-1:0] stage2_valid_q;
  entry_t         stage1_entry_q [T];
  entry_t         stage2_entry_q [T];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_valid_q <= '0;
      stage2_valid_q <= '0;
    end else begin
      for (int r = 0; r < T; r++) begin
        stage1_valid_q[r] <= ch_valid_i[r];
      end
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < T; r++) begin
      if (ch_valid_i[r]) begin
        stage1_entry_q[r].age  <= ch_flit_i[r].age;
        stage1_entry_q[r].flit <= ch_flit_i[r].flit;
      end
      if (stage1_valid_q[r]) begin
        stage2_entry_q[r] <= stage1_entry_q[r];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column buffers
  // --------------------------------------------------------------------------
  logic     [NumVcs-1:0] head_valid   [T];
  meta_t                 head_meta    [T] [NumVcs];
  meta_t                 next_meta    [T];
  logic     [CountW-1:0] vc_count     [T] [NumVcs];
  payload_t              rd_data      [T];
  meta_t                 wr_meta      [T];
  logic     [     T-1:0] buf_empty;
  logic     [     T-1:0] read_valid;
  logic     [     T-1:0] early;
  crd_t                  crd_stage1_q [T];
  crd_t                  crd_stage2_q [T];
  logic                  grant_valid;
  logic                  pick_valid_q;
  vc_t                   pick_vc_q;
  src_t                  pick_src_q;
  logic                  pick_head_q;
  logic                  pick_tail_q;

  for (genvar r = 0; r < T; r++) begin : g_buf
    payload_t wr_data;

    assign read_valid[r] = grant_valid && (T == 1 || pick_src_q == src_t'(r));

    // Pending credit returns hold the buffer clock on, as in the row buffers
    assign early[r] = stage1_valid_q[r] || crd_stage1_q[r].valid || crd_stage2_q[r].valid;

    assign wr_meta[r] = '{
            age: stage2_entry_q[r].age,
            head: stage2_entry_q[r].flit.head,
            tail: stage2_entry_q[r].flit.tail
        };
    assign wr_data = '{poison: stage2_entry_q[r].flit.poison, data: stage2_entry_q[r].flit.data};

    // The column lists take whole packets in order, so they need neither
    // the second list level nor the open-packet marks.
    /* verilator lint_off PINCONNECTEMPTY */
    elh_vc_buf #(
        .Depth (BufDepth),
        .NumVcs(NumVcs),
        .meta_t(meta_t),
        .data_t(payload_t)
    ) u_buf (
        .clk           (clk),
        .rst_n         (rst_n),
        .gate_en_i     (gate_en_i),
        .early_i       (early[r]),
        .wr_valid_i    (stage2_valid_q[r]),
        .wr_vc_i       (stage2_entry_q[r].flit.vc),
        .wr_list_i     ('0),
        .wr_open_i     (1'b0),
        .wr_close_i    (1'b0),
        .wr_meta_i     (wr_meta[r]),
        .wr_data_i     (wr_data),
        .rd_valid_i    (read_valid[r]),
        .rd_vc_i       (pick_vc_q),
        .rd_list_i     ('0),
        .rd_data_vc_i  (pick_vc_q),
        .rd_data_list_i('0),
        .rd_data_o     (rd_data[r]),
        .next_vc_i     (pick_vc_q),
        .next_list_i   ('0),
        .next_valid_o  (),
        .next_open_o   (),
        .next_meta_o   (next_meta[r]),
        .head_valid_o  (head_valid[r]),
        .head_open_o   (),
        .head_meta_o   (head_meta[r]),
        .count_o       (vc_count[r]),
        .empty_o       (buf_empty[r]),
        .clk_on_o      (colbuf_clk_on_o[r])
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Credit returns
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        crd_stage1_q[r] <= '0;
        crd_stage2_q[r] <= '0;
      end else begin
        crd_stage1_q[r].valid <= read_valid[r];
        crd_stage1_q[r].vc    <= pick_vc_q;
        crd_stage2_q[r]       <= crd_stage1_q[r];
      end
    end

    assign ch_crd_o[r] = crd_stage2_q[r];
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  // The flit picked in the previous cycle leaves when the egress FIFO has
  // room and its VC still has a downstream credit. These two are the only
  // live inputs of the grant, so they pass a few gates to the outputs and
  // to the list pointers. The credit view of the pick is two cycles old and
  // misses the last grants, so the credit is checked again here.
  assign grant_valid = pick_valid_q && egress_ready_i && vc_credit_ok_i[pick_vc_q];

  assign grant_valid_o = grant_valid;
  assign grant_flit_o = '{
          vc: pick_vc_q,
          head: pick_head_q,
          tail: pick_tail_q,
          poison: rd_data[pick_src_q].poison,
          data: rd_data[pick_src_q].data
      };
  assign grant_src_o = pick_src_q;

  // --------------------------------------------------------------------------
  // Output VC view
  // --------------------------------------------------------------------------
  // The sampled VC state lags by the grant of the previous cycle, which is
  // applied on top to give the current state. The pick under grant is then
  // applied as well, for a pick that follows it.
  logic [NumVcs-1:0] held_q;
  src_t              owner_q      [NumVcs];
  logic [NumVcs-1:0] credit_ok_q;
  logic              sent_valid_q;
  vc_t               sent_vc_q;
  src_t              sent_src_q;
  logic              sent_head_q;
  logic              sent_tail_q;
  logic [NumVcs-1:0] held_now;
  src_t              owner_now    [NumVcs];
  logic [NumVcs-1:0] held_next;
  src_t              owner_next   [NumVcs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q       <= '0;
      owner_q      <= '{default: '0};
      credit_ok_q  <= '0;
      sent_valid_q <= 1'b0;
      sent_vc_q    <= '0;
      sent_src_q   <= '0;
      sent_head_q  <= 1'b0;
      sent_tail_q  <= 1'b0;
    end else begin
      held_q       <= vc_held_i;
      owner_q      <= vc_owner_i;
      credit_ok_q  <= vc_credit_ok_i;
      sent_valid_q <= grant_valid;
      sent_vc_q    <= pick_vc_q;
      sent_src_q   <= pick_src_q;
      sent_head_q  <= pick_head_q;
      sent_tail_q  <= pick_tail_q;
    end
  end

  always_comb begin
    held_now  = held_q;
    owner_now = owner_q;
    if (sent_valid_q) begin
      if (sent_head_q && !sent_tail_q) begin
        held_now[sent_vc_q]  = 1'b1;
        owner_now[sent_vc_q] = sent_src_q;
      end else if (!sent_head_q && sent_tail_q) begin
        held_now[sent_vc_q] = 1'b0;
      end
    end

    held_next  = held_now;
    owner_next = owner_now;
    if (pick_valid_q) begin
      if (pick_head_q && !pick_tail_q) begin
        held_next[pick_vc_q]  = 1'b1;
        owner_next[pick_vc_q] = pick_src_q;
      end else if (!pick_head_q && pick_tail_q) begin
        held_next[pick_vc_q] = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Candidates
  // --------------------------------------------------------------------------
  // Each list offers the flit at its head in the next cycle. That is the
  // flit written now when the list is empty, and the flit behind the head
  // when the head is the pick under grant. Two sets are built, one for a
  // pick that stays because it was not granted and one for a pick that
  // leaves, and the grant chooses between them at the end.
  logic [  NumVcs-1:0] stay_request[T];
  logic [AgeWidth-1:0] stay_age    [T] [NumVcs];
  logic [  NumVcs-1:0] stay_head   [T];
  logic [  NumVcs-1:0] stay_tail   [T];
  logic [  NumVcs-1:0] go_request  [T];
  logic [AgeWidth-1:0] go_age      [T] [NumVcs];
  logic [  NumVcs-1:0] go_head     [T];
  logic [  NumVcs-1:0] go_tail     [T];

  for (genvar r = 0; r < T; r++) begin : g_row
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      logic  write_hit;
      logic  under_pick;
      logic  stay_valid;
      meta_t stay_meta;
      logic  stay_open;
      logic  go_valid;
      meta_t go_meta;
      logic  go_open;

      assign write_hit = stage2_valid_q[r] && (stage2_entry_q[r].flit.vc == vc_t'(v));
      assign under_pick = pick_valid_q && (T == 1 || pick_src_q == src_t'(r))
                       && (pick_vc_q == vc_t'(v));

      // Pick stays
      assign stay_valid = head_valid[r][v] || write_hit;
      assign stay_meta = head_valid[r][v] ? head_meta[r][v] : wr_meta[r];
      assign stay_open = stay_meta.head ? !held_now[v]
                       : held_now[v] && (T == 1 || owner_now[v] == src_t'(r));

      assign stay_request[r][v] = stay_valid && credit_ok_q[v] && stay_open;
      assign stay_age[r][v] = stay_meta.age;
      assign stay_head[r][v] = stay_meta.head;
      assign stay_tail[r][v] = stay_meta.tail;

      // Pick leaves
      always_comb begin
        go_valid = stay_valid;
        go_meta  = stay_meta;
        if (under_pick) begin
          go_valid = (vc_count[r][v] > CountW'(1)) || write_hit;
          go_meta  = (vc_count[r][v] > CountW'(1)) ? next_meta[r] : wr_meta[r];
        end
      end

      assign go_open = go_meta.head ? !held_next[v]
                     : held_next[v] && (T == 1 || owner_next[v] == src_t'(r));

      assign go_request[r][v] = go_valid && credit_ok_q[v] && go_open;
      assign go_age[r][v] = go_meta.age;
      assign go_head[r][v] = go_meta.head;
      assign go_tail[r][v] = go_meta.tail;
    end
  end

  // --------------------------------------------------------------------------
  // Output arbiter
  // --------------------------------------------------------------------------
  // Oldest first over every list head, ties round-robin over the VCs of a
  // column buffer and then over the buffers. The round-robin order moves on
  // a grant, and the leaving set sees it moved already.
  logic [NumVcs-1:0] vc_mask_q      [T];
  logic [     T-1:0] row_mask_q;
  logic [NumVcs-1:0] vc_mask_next   [T];
  logic [     T-1:0] row_mask_next;
  logic              stay_valid;
  src_t              stay_src;
  vc_t               stay_vc;
  logic              stay_pick_head;
  logic              stay_pick_tail;
  logic              go_valid;
  src_t              go_src;
  vc_t               go_vc;
  logic              go_pick_head;
  logic              go_pick_tail;

  function automatic logic [31:0] above(int unsigned index);
    return ~((32'd2 << index) - 32'd1);
  endfunction

  for (genvar r = 0; r < T; r++) begin : g_mask
    assign vc_mask_next[r] = pick_valid_q && (T == 1 || pick_src_q == src_t'(r)) ? NumVcs'(above(
        32'(pick_vc_q)
    )) : vc_mask_q[r];
  end

  assign row_mask_next = pick_valid_q ? T'(above(32'(pick_src_q))) : row_mask_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_mask_q  <= '{default: '1};
      row_mask_q <= '1;
    end else if (grant_valid) begin
      vc_mask_q  <= vc_mask_next;
      row_mask_q <= row_mask_next;
    end
  end

  elh_col_arb #(
      .T(T)
  ) u_stay_arb (
      .request_i (stay_request),
      .age_i     (stay_age),
      .head_i    (stay_head),
      .tail_i    (stay_tail),
      .vc_mask_i (vc_mask_q),
      .row_mask_i(row_mask_q),
      .valid_o   (stay_valid),
      .src_o     (stay_src),
      .vc_o      (stay_vc),
      .head_o    (stay_pick_head),
      .tail_o    (stay_pick_tail)
  );

  elh_col_arb #(
      .T(T)
  ) u_go_arb (
      .request_i (go_request),
      .age_i     (go_age),
      .head_i    (go_head),
      .tail_i    (go_tail),
      .vc_mask_i (vc_mask_next),
      .row_mask_i(row_mask_next),
      .valid_o   (go_valid),
      .src_o     (go_src),
      .vc_o      (go_vc),
      .head_o    (go_pick_head),
      .tail_o    (go_pick_tail)
  );

  // Both sets are equal while no pick is held, so the grant alone chooses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_src_q   <= '0;
      pick_vc_q    <= '0;
      pick_head_q  <= 1'b0;
      pick_tail_q  <= 1'b0;
    end else if (grant_valid) begin
      pick_valid_q <= go_valid;
      pick_src_q   <= go_src;
      pick_vc_q    <= go_vc;
      pick_head_q  <= go_pick_head;
      pick_tail_q  <= go_pick_tail;
    end else begin
      pick_valid_q <= stay_valid;
      pick_src_q   <= stay_src;
      pick_vc_q    <= stay_vc;
      pick_head_q  <= stay_pick_head;
      pick_tail_q  <= stay_pick_tail;
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------
  logic [OccW-1:0] occupancy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupancy_q <= '0;
    end else begin
      occupancy_q <= occupancy_q + OccW'($countones(stage2_valid_q)) - OccW'(grant_valid);
    end
  end

  always_comb begin
    if (32'(occupancy_q) > OccMax) begin
      occupancy_o = 8'(OccMax);
    end else begin
      occupancy_o = 8'(occupancy_q);
    end
  end

  // A flit of the output VC waits at some list head, for the watchdog
  always_comb begin
    vc_queued_o = '0;
    for (int r = 0; r < T; r++) begin
      vc_queued_o |= head_valid[r];
    end
  end

  assign busy_o = (|stage1_valid_q) || (|stage2_valid_q) || !(&buf_empty);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [T-1:0] crd_valid_vector;

  always_comb begin
    for (int r = 0; r < T; r++) begin
      crd_valid_vector[r] = ch_crd_o[r].valid;
    end
  end

  initial begin
    assert (T >= 1)
    else $fatal(1, "%m: no tiles");
  end

  a_pick_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q |-> head_valid[pick_src_q][pick_vc_q]
      && head_meta[pick_src_q][pick_vc_q].head == pick_head_q
      && head_meta[pick_src_q][pick_vc_q].tail == pick_tail_q);

  a_view_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_now == vc_held_i);

  for (genvar v = 0; v < NumVcs; v++) begin : g_assert_owner
    a_view_owner :
    assert property (@(posedge clk) disable iff (!rst_n)
      vc_held_i[v] |-> owner_now[v] == vc_owner_i[v]);
  end

  a_grant_head_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && grant_flit_o.head |-> !vc_held_i[pick_vc_q]);

  a_grant_body_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && !grant_flit_o.head |-> vc_held_i[pick_vc_q] && vc_owner_i[pick_vc_q] == pick_src_q);

  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> vc_credit_ok_i[pick_vc_q] && egress_ready_i);

  a_grant_from_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |-> occupancy_q != '0 && !buf_empty[pick_src_q]);

  a_occupancy_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q) <= T * BufDepth);

  a_one_credit_return :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(crd_valid_vector));

  // Clock enables follow held flits, flits one stage away and pending
  // credit returns, and rise a cycle ahead of every write
  for (genvar r = 0; r < T; r++) begin : g_assert_clock
    logic clk_on_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        clk_on_q <= 1'b0;
      end else begin
        clk_on_q <= colbuf_clk_on_o[r];
      end
    end

    a_clock_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
      colbuf_clk_on_o[r] == (!buf_empty[r] || early[r] || stage2_valid_q[r]));
    a_clock_ahead :
    assert property (@(posedge clk) disable iff (!rst_n) stage2_valid_q[r] |-> clk_on_q);
    a_clock_off_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      !colbuf_clk_on_o[r] |-> buf_empty[r] && !stage2_valid_q[r] && !read_valid[r]);
  end

  a_channel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      stage2_valid_q
  ) && !$isunknown(
      grant_valid
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
