// ============================================================================
// elh_sub_alloc.sv : two-stage subswitch allocator
// ============================================================================

module elh_sub_alloc #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  type           iflit_t   = elh_pkg::iflit_default_t,
    parameter  type           meta_t    = logic,
    parameter  type           payload_t = logic,
    parameter  int unsigned   Col       = 0,
    localparam int unsigned   T         = Cfg.tiles_per_side,
    localparam int unsigned   IdxW      = T > 1 ? $clog2(T) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic          [ elh_pkg::NumVcs-1:0] head_valid_i[T],
    input  logic          [ elh_pkg::NumVcs-1:0] head_more_i [T],
    input  meta_t                                head_meta_i [T][elh_pkg::NumVcs],
    input  meta_t                                next_meta_i [T],
    input  payload_t                             rd_data_i   [T],
    output logic                                 rd_valid_o  [T],
    output logic          [elh_pkg::VcWidth-1:0] rd_vc_o     [T],
    output logic                                 ch_valid_o  [T],
    output iflit_t                               ch_flit_o   [T],
    input  elh_pkg::crd_t                        ch_crd_i    [T]
);

  import elh_pkg::*;

  localparam int unsigned CrdW = $clog2(Cfg.col_buf_depth + 1);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [AgeWidth-1:0] age_t;

  // --------------------------------------------------------------------------
  // Column buffer credits and VC ownership
  // --------------------------------------------------------------------------
  logic [NumVcs-1:0] crd_ok     [T];
  logic [  CrdW-1:0] crd_occ    [T] [NumVcs];
  logic [  CrdW-1:0] crd_total  [T];
  logic [NumVcs-1:0] held_q     [T];
  idx_t              owner_row_q[T] [NumVcs];
  vc_t               owner_vc_q [T] [NumVcs];

  logic [     T-1:0] gnt_any;
  idx_t              gnt_idx    [T];
  vc_t               gnt_outvc  [T];
  logic              gnt_head   [T];
  logic              gnt_tail   [T];

  for (genvar j = 0; j < T; j++) begin : g_mirror
    elh_credit_mirror #(
        .Depth (Cfg.col_buf_depth),
        .NumVcs(NumVcs)
    ) u_mirror (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (gnt_any[j]),
        .take_vc_i  (gnt_outvc[j]),
        .free_i     (ch_crd_i[j].valid),
        .free_vc_i  (ch_crd_i[j].vc),
        .ok_o       (crd_ok[j]),
        .occupancy_o(crd_occ[j]),
        .total_o    (crd_total[j])
    );
  end

  // A granted head without tail takes the VC, the granted tail frees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < T; j++) begin
        held_q[j] <= '0;
        for (int v = 0; v < NumVcs; v++) begin
          owner_row_q[j][v] <= '0;
          owner_vc_q[j][v]  <= '0;
        end
      end
    end else begin
      for (int j = 0; j < T; j++) begin
        if (gnt_any[j]) begin
          if (gnt_head[j] && !gnt_tail[j]) begin
            held_q[j][gnt_outvc[j]]      <= 1'b1;
            owner_row_q[j][gnt_outvc[j]] <= gnt_idx[j];
            owner_vc_q[j][gnt_outvc[j]]  <= rd_vc_o[gnt_idx[j]];
          end else if (gnt_tail[j]) begin
            held_q[j][gnt_outvc[j]] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Proposal registers
  // --------------------------------------------------------------------------
  logic [T-1:0] prop_valid_q;
  vc_t          prop_vc_q    [T];
  idx_t         prop_chan_q  [T];
  vc_t          prop_outvc_q [T];
  logic [T-1:0] prop_head_q;
  logic [T-1:0] prop_tail_q;
  age_t         prop_age_q   [T];
  logic [T-1:0] prop_live;

  assign prop_live = prop_valid_q;

  // --------------------------------------------------------------------------
  // Stage 1: each row buffer proposes one VC head
  // --------------------------------------------------------------------------
  // Two picks are made while the pending proposal is in stage 2, and its
  // grant selects one. If it is granted, the candidate of its VC is the
  // second flit of the list, so a list moves a flit every cycle, also across
  // a packet boundary. Those checks assume the grant, and stage 2 repeats
  // them exactly. If it loses, the other pick prefers a channel other than
  // the one just lost, so the row buffer does not idle behind a busy channel.
  logic  [NumVcs-1:0] base_req    [T];
  logic  [NumVcs-1:0] cand_req    [T];
  logic  [NumVcs-1:0] cand_chained[T];
  meta_t              cand_meta   [T] [NumVcs];
  age_t               cand_age    [T] [NumVcs];
  logic  [     T-1:0] chained_req;
  logic  [NumVcs-1:0] other_req   [T];
  logic  [NumVcs-1:0] retry_req   [T];
  age_t               head_age    [T] [NumVcs];
  /* verilator lint_off UNUSEDSIGNAL */
  // The index outputs are used, the one-hot grants are not
  logic  [NumVcs-1:0] pick        [T];
  logic  [NumVcs-1:0] retry_pick  [T];
  /* verilator lint_on UNUSEDSIGNAL */
  vc_t                pick_vc     [T];
  vc_t                retry_vc    [T];

  always_comb begin
    for (int i = 0; i < T; i++) begin
      meta_t next;
      logic  next_owner;
      logic  next_ok;

      // Flit behind the pending proposal. A chained head may follow the tail
      // that frees its VC, a chained body flit follows the head that takes it.
      next = next_meta_i[i];
      next_owner = owner_row_q[next.chan][next.out_vc] == idx_t'(i) &&
          owner_vc_q[next.chan][next.out_vc] == prop_vc_q[i];
      next_ok = !next.head || !held_q[next.chan][next.out_vc] || next_owner;
      chained_req[i] = head_more_i[i][prop_vc_q[i]] && next_ok && crd_ok[next.chan][next.out_vc];

      for (int v = 0; v < NumVcs; v++) begin
        meta_t head;
        logic  head_owner;
        logic  head_ok;

        // List heads
        head = head_meta_i[i][v];
        head_owner = owner_row_q[head.chan][head.out_vc] == idx_t'(i) &&
            owner_vc_q[head.chan][head.out_vc] == vc_t'(v);
        head_ok = head.head ? !held_q[head.chan][head.out_vc]
                            : held_q[head.chan][head.out_vc] && head_owner;
        base_req[i][v] = head_valid_i[i][v] && head_ok && crd_ok[head.chan][head.out_vc];
        other_req[i][v] = base_req[i][v] && (!prop_live[i] || head.chan != prop_chan_q[i]);
        head_age[i][v] = head.age;

        // Candidates if the pending proposal is granted
        cand_chained[i][v] = prop_live[i] && (prop_vc_q[i] == vc_t'(v));
        if (cand_chained[i][v]) begin
          cand_meta[i][v] = next;
          cand_req[i][v]  = chained_req[i];
        end else begin
          cand_meta[i][v] = head;
          cand_req[i][v]  = base_req[i][v];
        end
        cand_age[i][v] = cand_meta[i][v].age;
      end

      retry_req[i] = (|other_req[i]) ? other_req[i] : base_req[i];
    end
  end

  for (genvar i = 0; i < T; i++) begin : g_stage1
    elh_arb_age #(
        .N   (NumVcs),
        .AgeW(AgeWidth)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_i    (cand_req[i]),
        .age_i    (cand_age[i]),
        .advance_i(1'b1),
        .gnt_o    (pick[i]),
        .gnt_idx_o(pick_vc[i])
    );

    elh_arb_age #(
        .N   (NumVcs),
        .AgeW(AgeWidth)
    ) u_retry_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_i    (retry_req[i]),
        .age_i    (head_age[i]),
        .advance_i(1'b1),
        .gnt_o    (retry_pick[i]),
        .gnt_idx_o(retry_vc[i])
    );
  end

  // The retry pick is taken when the pending proposal loses stage 2
  logic  [T-1:0] retry;
  logic  [T-1:0] next_valid;
  vc_t           next_vc    [T];
  meta_t         next_prop  [T];

  always_comb begin
    for (int i = 0; i < T; i++) begin
      retry[i] = prop_live[i] && !rd_valid_o[i];
      if (retry[i]) begin
        next_valid[i] = |retry_req[i];
        next_vc[i]    = retry_vc[i];
        next_prop[i]  = head_meta_i[i][retry_vc[i]];
      end else begin
        next_valid[i] = |cand_req[i];
        next_vc[i]    = pick_vc[i];
        next_prop[i]  = cand_meta[i][pick_vc[i]];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_valid_q <= '0;
    end else begin
      prop_valid_q <= next_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < T; i++) begin
      if (next_valid[i]) begin
        prop_vc_q[i]    <= next_vc[i];
        prop_chan_q[i]  <= next_prop[i].chan;
        prop_outvc_q[i] <= next_prop[i].out_vc;
        prop_head_q[i]  <= next_prop[i].head;
        prop_tail_q[i]  <= next_prop[i].tail;
        prop_age_q[i]   <= next_prop[i].age;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: each column channel picks one proposal
  // --------------------------------------------------------------------------
  // Credits and ownership are rechecked here against state that already holds
  // every earlier grant, so nothing is granted twice.
  logic [T-1:0] prop_ok;
  logic [T-1:0] chan_req[T];
  logic [T-1:0] chan_gnt[T];

  always_comb begin
    for (int i = 0; i < T; i++) begin
      idx_t chan;
      vc_t  outvc;
      logic own_ok;

      chan = prop_chan_q[i];
      outvc = prop_outvc_q[i];
      own_ok = prop_head_q[i] ? !held_q[chan][outvc]
                              : held_q[chan][outvc] &&
                                owner_row_q[chan][outvc] == idx_t'(i) &&
                                owner_vc_q[chan][outvc] == prop_vc_q[i];
      prop_ok[i] = prop_live[i] && own_ok && crd_ok[chan][outvc];
    end

    for (int j = 0; j < T; j++) begin
      for (int i = 0; i < T; i++) begin
        chan_req[j][i] = prop_ok[i] && prop_chan_q[i] == idx_t'(j);
      end
    end
  end

  for (genvar j = 0; j < T; j++) begin : g_stage2
    elh_arb_age #(
        .N   (T),
        .AgeW(AgeWidth)
    ) u_arb (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_i    (chan_req[j]),
        .age_i    (prop_age_q),
        .advance_i(1'b1),
        .gnt_o    (chan_gnt[j]),
        .gnt_idx_o(gnt_idx[j])
    );

    assign gnt_any[j]   = |chan_req[j];
    assign gnt_outvc[j] = prop_outvc_q[gnt_idx[j]];
    assign gnt_head[j]  = prop_head_q[gnt_idx[j]];
    assign gnt_tail[j]  = prop_tail_q[gnt_idx[j]];
  end

  always_comb begin
    for (int i = 0; i < T; i++) begin
      rd_valid_o[i] = 1'b0;
      for (int j = 0; j < T; j++) begin
        rd_valid_o[i] |= chan_gnt[j][i];
      end
      rd_vc_o[i] = prop_vc_q[i];
    end
  end

  // --------------------------------------------------------------------------
  // Column channel outputs
  // --------------------------------------------------------------------------
  // The flit is rebuilt from the proposal registers and the payload that the
  // row buffer reads for the proposed VC.
  logic [T-1:0] ch_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ch_valid_q <= '0;
    end else begin
      ch_valid_q <= gnt_any;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < T; j++) begin
      if (gnt_any[j]) begin
        ch_flit_o[j].age         <= prop_age_q[gnt_idx[j]];
        ch_flit_o[j].out_port    <= PortWidth'({idx_t'(j), idx_t'(Col)});
        ch_flit_o[j].in_vc       <= prop_vc_q[gnt_idx[j]];
        ch_flit_o[j].flit.vc     <= prop_outvc_q[gnt_idx[j]];
        ch_flit_o[j].flit.head   <= prop_head_q[gnt_idx[j]];
        ch_flit_o[j].flit.tail   <= prop_tail_q[gnt_idx[j]];
        ch_flit_o[j].flit.poison <= rd_data_i[gnt_idx[j]].poison;
        ch_flit_o[j].flit.data   <= rd_data_i[gnt_idx[j]].data;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < T; j++) begin
      ch_valid_o[j] = ch_valid_q[j];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (T >= 2 && (T & (T - 1)) == 0 && T * T == Cfg.num_ports)
    else $fatal(1, "elh_sub_alloc: needs T a power of two and T * T ports");
  end

  for (genvar i = 0; i < T; i++) begin : g_assert_row
    meta_t prop_meta;

    assign prop_meta = head_meta_i[i][prop_vc_q[i]];

    // The live proposal describes the flit at the head of its list
    a_prop_head_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        prop_live[i] |-> head_valid_i[i][prop_vc_q[i]]);
    a_prop_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        prop_live[i] |-> prop_meta.chan == prop_chan_q[i] &&
                         prop_meta.out_vc == prop_outvc_q[i] &&
                         prop_meta.head == prop_head_q[i] &&
                         prop_meta.tail == prop_tail_q[i] &&
                         prop_meta.age == prop_age_q[i]);
    a_read_live :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid_o[i] |-> prop_live[i]);
    a_retry_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        retry[i] && (|other_req[i]) && next_valid[i] |-> next_prop[i].chan != prop_chan_q[i]);
  end

  for (genvar j = 0; j < T; j++) begin : g_assert_chan
    a_one_grant :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(chan_gnt[j]));
    a_grant_credit :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_any[j] |-> crd_ok[j][gnt_outvc[j]]);
    a_head_free_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt_any[j] && gnt_head[j] |-> !held_q[j][gnt_outvc[j]]);
    a_body_own_vc :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt_any[j] && !gnt_head[j] |->
        held_q[j][gnt_outvc[j]] &&
        owner_row_q[j][gnt_outvc[j]] == gnt_idx[j] &&
        owner_vc_q[j][gnt_outvc[j]] == prop_vc_q[gnt_idx[j]]);
    a_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(crd_total[j]) <= Cfg.col_buf_depth);

    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      a_credit_vc_bound :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(crd_occ[j][v]) <= Cfg.col_buf_depth);
      a_owner_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          held_q[j][v] |-> 32'(owner_row_q[j][v]) < T);
    end
  end

  // A row buffer list owns at most one column channel VC
  for (genvar i = 0; i < T; i++) begin : g_assert_owner
    for (genvar v = 0; v < NumVcs; v++) begin : g_vc
      int unsigned owned;

      always_comb begin
        owned = 0;
        for (int j = 0; j < T; j++) begin
          for (int w = 0; w < NumVcs; w++) begin
            if (held_q[j][w] && owner_row_q[j][w] == idx_t'(i) && owner_vc_q[j][w] == vc_t'(v)) begin
              owned++;
            end
          end
        end
      end

      a_one_owned :
      assert property (@(posedge clk) disable iff (!rst_n) owned <= 1);
    end
  end

  // A row buffer reads at most one flit a cycle
  for (genvar i = 0; i < T; i++) begin : g_assert_read
    logic [T-1:0] reads;
    for (genvar j = 0; j < T; j++) begin : g_chan
      assign reads[j] = chan_gnt[j][i];
    end
    a_read_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(reads));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
