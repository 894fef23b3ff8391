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
    localparam int unsigned   IdxW      = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   NumLists  = elh_pkg::NumVcs * T
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic          [        NumLists-1:0] head_valid_i[T],
    input  logic          [        NumLists-1:0] head_open_i [T],
    input  meta_t                                head_meta_i [T][NumLists],
    input  logic          [               T-1:0] next_valid_i,
    input  logic          [               T-1:0] next_open_i,
    input  meta_t                                next_meta_i [T],
    input  payload_t                             rd_data_i   [T],
    output logic                                 rd_valid_o  [T],
    output logic          [elh_pkg::VcWidth-1:0] rd_vc_o     [T],
    output logic          [            IdxW-1:0] rd_chan_o   [T],
    output logic                                 ch_valid_o  [T],
    output iflit_t                               ch_flit_o   [T],
    input  elh_pkg::crd_t                        ch_crd_i    [T]
);

  import elh_pkg::*;

  localparam int unsigned CrdW = $clog2(Cfg.col_buf_depth + 1);

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [AgeWidth-1:0] age_t;

  // List head offered to stage 1. The list of VC v toward channel j is
  // v x T + j.
  typedef struct packed {
    logic  valid;
    logic  ahead;
    vc_t   vc;
    meta_t meta;
  } offer_t;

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
  logic [T-1:0] prop_ok;

  assign prop_live = prop_valid_q;

  // --------------------------------------------------------------------------
  // Stage 1: each row buffer proposes one list head
  // --------------------------------------------------------------------------
  // Every channel picks the oldest of its eligible heads, leaving out the
  // list of the pending proposal, while a round-robin pick over the channels
  // runs beside these picks. In the channel of the pending proposal the
  // pick then meets one more head, the flit behind the proposal if it is
  // granted, or the proposal itself if it loses. A granted proposal lets its
  // list move a flit every cycle, also across a packet boundary, and a lost
  // one gives way to a channel other than its own where one has a head.
  //
  // Two heads of one row buffer have one age only when the ages have
  // wrapped, so the channels share one round-robin pointer over the VCs.
  logic   [NumVcs-1:0] vc_mask_q  [T];
  logic   [     T-1:0] chan_mask_q[T];
  logic   [NumVcs-1:0] shared_vc  [T];
  logic   [NumVcs-1:0] rest_req   [T] [T];
  offer_t              rest       [T] [T];
  offer_t              rest_own   [T];
  offer_t              chained    [T];
  offer_t              pending    [T];
  offer_t              go_own     [T];
  offer_t              stay_own   [T];
  logic   [     T-1:0] go_req     [T];
  logic   [     T-1:0] stay_req   [T];
  logic   [     T-1:0] base_chan  [T];

  // Heads with equal ages go by the round-robin pointer and then to the
  // lower VC, which left holds.
  function automatic offer_t older(offer_t left, offer_t right);
    age_t diff;
    logic right_older;
    diff = left.meta.age - right.meta.age;
    right_older = (diff != '0) && !diff[AgeWidth-1];
    if (right.valid && (!left.valid || right_older ||
                        ((diff == '0) && right.ahead && !left.ahead))) begin
      return right;
    end
    return left;
  endfunction

  function automatic offer_t oldest(offer_t leaf[NumVcs]);
    offer_t node[2*NumVcs-1];
    for (int k = 0; k < NumVcs; k++) begin
      node[NumVcs-1+k] = leaf[k];
    end
    for (int k = NumVcs - 2; k >= 0; k--) begin
      node[k] = older(node[2*k+1], node[2*k+2]);
    end
    return node[0];
  endfunction

  function automatic offer_t older_by_vc(offer_t one, offer_t other);
    return one.vc < other.vc ? older(one, other) : older(other, one);
  endfunction

  // First request at or after the pointer
  function automatic logic [T-1:0] round_robin(logic [T-1:0] req, logic [T-1:0] mask);
    logic [T-1:0] from;
    from = (|(req & mask)) ? req & mask : req;
    return from & (~from + 1'b1);
  endfunction

  always_comb begin
    for (int i = 0; i < T; i++) begin
      idx_t  own_chan;
      meta_t next;
      logic  next_owner;
      logic  next_ok;

      // A VC with flits in two lists holds another packet beside any list
      for (int v = 0; v < NumVcs; v++) begin
        logic [T-1:0] lists;
        lists = head_valid_i[i][v*T+:T];
        shared_vc[i][v] = (lists & (lists - 1'b1)) != '0;
      end

      // List heads. The head of an open packet waits while its VC has
      // another packet in the buffer.
      for (int j = 0; j < T; j++) begin
        offer_t leaf[NumVcs];
        for (int v = 0; v < NumVcs; v++) begin
          meta_t head;
          logic  head_owner;
          logic  head_ok;
          logic  base;

          head = head_meta_i[i][v*T+j];
          head_owner = owner_row_q[j][head.out_vc] == idx_t'(i) &&
              owner_vc_q[j][head.out_vc] == vc_t'(v);
          head_ok = head.head ? !held_q[j][head.out_vc] &&
                                !(head_open_i[i][v*T+j] && shared_vc[i][v])
                              : held_q[j][head.out_vc] && head_owner;
          base = head_valid_i[i][v*T+j] && head_ok && crd_ok[j][head.out_vc];
          rest_req[i][j][v] = base &&
              !(prop_live[i] && prop_chan_q[i] == idx_t'(j) && prop_vc_q[i] == vc_t'(v));
          leaf[v] = '{
              valid: rest_req[i][j][v],
              ahead: vc_mask_q[i][v],
              vc: vc_t'(v),
              meta: head
          };
        end
        rest[i][j] = oldest(leaf);
        base_chan[i][j] = |rest_req[i][j];
      end

      // Flit behind the pending proposal. A chained head may follow the tail
      // that frees its VC, a chained body flit follows the head that takes it.
      // Those checks assume the grant, and stage 2 repeats them exactly.
      own_chan = prop_chan_q[i];
      next = next_meta_i[i];
      next_owner = owner_row_q[own_chan][next.out_vc] == idx_t'(i) &&
          owner_vc_q[own_chan][next.out_vc] == prop_vc_q[i];
      next_ok = !next.head ||
          ((!held_q[own_chan][next.out_vc] || next_owner) &&
           !(next_open_i[i] && shared_vc[i][prop_vc_q[i]]));
      chained[i] = '{
          valid: prop_live[i] && next_valid_i[i] && next_ok && crd_ok[own_chan][next.out_vc],
          ahead: vc_mask_q[i][prop_vc_q[i]],
          vc: prop_vc_q[i],
          meta: next
      };
      pending[i] = '{
          valid: prop_ok[i],
          ahead: vc_mask_q[i][prop_vc_q[i]],
          vc: prop_vc_q[i],
          meta: '{
              age: prop_age_q[i],
              out_vc: prop_outvc_q[i],
              head: prop_head_q[i],
              tail: prop_tail_q[i]
          }
      };

      rest_own[i] = rest[i][own_chan];
      go_own[i] = older_by_vc(rest_own[i], chained[i]);
      stay_own[i] = older_by_vc(rest_own[i], pending[i]);

      // Channels with a head if the proposal is granted, and channels other
      // than its own for a proposal that loses
      go_req[i] = base_chan[i];
      stay_req[i] = base_chan[i];
      if (prop_live[i]) begin
        go_req[i][own_chan]   = go_own[i].valid;
        stay_req[i][own_chan] = 1'b0;
      end
    end
  end

  // The pending proposal lost stage 2
  logic   [T-1:0] retry;
  logic   [T-1:0] next_valid;
  idx_t           next_chan  [T];
  offer_t         next_prop  [T];

  always_comb begin
    for (int i = 0; i < T; i++) begin
      logic [T-1:0] go_pick;
      logic [T-1:0] stay_pick;
      idx_t         go_chan;
      idx_t         stay_chan;

      go_pick   = round_robin(go_req[i], chan_mask_q[i]);
      stay_pick = round_robin(stay_req[i], chan_mask_q[i]);
      go_chan   = '0;
      stay_chan = '0;
      for (int j = 0; j < T; j++) begin
        go_chan |= go_pick[j] ? idx_t'(j) : '0;
        stay_chan |= stay_pick[j] ? idx_t'(j) : '0;
      end

      retry[i] = prop_live[i] && !rd_valid_o[i];
      if (retry[i]) begin
        if (|stay_req[i]) begin
          next_chan[i] = stay_chan;
          next_prop[i] = rest[i][stay_chan];
        end else begin
          next_chan[i] = prop_chan_q[i];
          next_prop[i] = stay_own[i];
        end
      end else begin
        next_chan[i] = go_chan;
        if (prop_live[i] && go_chan == prop_chan_q[i]) begin
          next_prop[i] = go_own[i];
        end else begin
          next_prop[i] = rest[i][go_chan];
        end
      end
      next_valid[i] = next_prop[i].valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_valid_q <= '0;
      for (int i = 0; i < T; i++) begin
        vc_mask_q[i]   <= '1;
        chan_mask_q[i] <= '1;
      end
    end else begin
      prop_valid_q <= next_valid;
      // A replacement for a lost proposal leaves the channel pointer behind
      // the channel that lost, so the other channels take their turn first
      // and a row buffer does not alternate between a busy channel and a
      // free one.
      for (int i = 0; i < T; i++) begin
        if (next_valid[i]) begin
          vc_mask_q[i] <= ~((NumVcs'(2) << next_prop[i].vc) - 1'b1);
        end
        if (next_valid[i] && !retry[i]) begin
          chan_mask_q[i] <= ~((T'(2) << next_chan[i]) - 1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < T; i++) begin
      if (next_valid[i]) begin
        prop_vc_q[i]    <= next_prop[i].vc;
        prop_chan_q[i]  <= next_chan[i];
        prop_outvc_q[i] <= next_prop[i].meta.out_vc;
        prop_head_q[i]  <= next_prop[i].meta.head;
        prop_tail_q[i]  <= next_prop[i].meta.tail;
        prop_age_q[i]   <= next_prop[i].meta.age;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: each column channel picks one proposal
  // --------------------------------------------------------------------------
  // Credits and ownership are rechecked here against state that already holds
  // every earlier grant, so nothing is granted twice.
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
      rd_vc_o[i]   = prop_vc_q[i];
      rd_chan_o[i] = prop_chan_q[i];
    end
  end

  // --------------------------------------------------------------------------
  // Column channel outputs
  // --------------------------------------------------------------------------
  // The flit is rebuilt from the proposal registers and the payload that the
  // row buffer reads for the proposed list.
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
        ch_flit_o[j].pkt_credit  <= 1'b0;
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
    logic  [$clog2(NumLists)-1:0] prop_list;
    meta_t                        prop_meta;

    assign prop_list = {prop_vc_q[i], prop_chan_q[i]};
    assign prop_meta = head_meta_i[i][prop_list];

    // The live proposal describes the flit at the head of its list
    a_prop_head_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
        prop_live[i] |-> head_valid_i[i][prop_list]);
    a_prop_meta :
    assert property (@(posedge clk) disable iff (!rst_n)
        prop_live[i] |-> prop_meta.out_vc == prop_outvc_q[i] &&
                         prop_meta.head == prop_head_q[i] &&
                         prop_meta.tail == prop_tail_q[i] &&
                         prop_meta.age == prop_age_q[i]);
    // The head of an open packet is proposed only as the one packet of its VC
    a_prop_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        prop_live[i] && head_open_i[i][prop_list] |-> !shared_vc[i][prop_vc_q[i]]);
    a_read_live :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid_o[i] |-> prop_live[i]);
    a_retry_other :
    assert property (@(posedge clk) disable iff (!rst_n)
        retry[i] && (|stay_req[i]) |-> next_valid[i] && next_chan[i] != prop_chan_q[i]);
    a_pick_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        !prop_live[i] && (|base_chan[i]) |-> next_valid[i]);

    // A head flit that is not open, which includes every head with packet
    // credits, waits only for its column credit and its column VC. Nothing
    // else its input VC holds in the row buffer keeps it out of stage 1,
    // neither as a list head nor as the flit behind the pending proposal.
    logic [NumLists-1:0] closed_offered;
    logic                chained_offered;

    always_comb begin
      for (int unsigned l = 0; l < NumLists; l++) begin
        vc_t  outvc;
        idx_t chan;
        logic ready;
        outvc = head_meta_i[i][l].out_vc;
        chan = idx_t'(l % T);
        ready = head_valid_i[i][l] && head_meta_i[i][l].head && !head_open_i[i][l] &&
            !held_q[chan][outvc] && crd_ok[chan][outvc] && !(prop_live[i] && 32'(prop_list) == l);
        closed_offered[l] = !ready || rest_req[i][chan][l/T];
      end
      chained_offered = !(prop_live[i] && next_valid_i[i] && next_meta_i[i].head &&
                          !next_open_i[i] && !held_q[prop_chan_q[i]][next_meta_i[i].out_vc] &&
                          crd_ok[prop_chan_q[i]][next_meta_i[i].out_vc]) || chained[i].valid;
    end

    a_closed_offered :
    assert property (@(posedge clk) disable iff (!rst_n) &closed_offered);
    a_chained_offered :
    assert property (@(posedge clk) disable iff (!rst_n) chained_offered);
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

    logic [NumVcs-1:0] vc_credit_bound;
    logic [NumVcs-1:0] vc_owner_range;

    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_credit_bound[v] = 32'(crd_occ[j][v]) <= Cfg.col_buf_depth;
        vc_owner_range[v]  = !held_q[j][v] || 32'(owner_row_q[j][v]) < T;
      end
    end

    a_credit_vc_bound :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_credit_bound);
    a_owner_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_owner_range);
  end

  // A list owns at most one VC of its column channel. The check is one
  // assertion over every channel to keep the simulation model's scopes few.
  logic owner_single;

  always_comb begin
    owner_single = 1'b1;
    for (int j = 0; j < T; j++) begin
      for (int w = 0; w < NumVcs; w++) begin
        for (int x = w + 1; x < NumVcs; x++) begin
          if (held_q[j][w] && held_q[j][x] && owner_row_q[j][w] == owner_row_q[j][x] &&
              owner_vc_q[j][w] == owner_vc_q[j][x]) begin
            owner_single = 1'b0;
          end
        end
      end
    end
  end

  a_one_owned :
  assert property (@(posedge clk) disable iff (!rst_n) owner_single);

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
