// ============================================================================
// elh_csr_table.sv : route table access and shadow swap
// ============================================================================

module elh_csr_table #(
    parameter  elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault,
    localparam int unsigned   P   = Cfg.num_ports
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                 [elh_pkg::ApbAddrWidth-1:0] addr_i,
    input  logic                                             write_i,
    input  logic                 [elh_pkg::ApbDataWidth-1:0] wdata_i,
    input  logic                                             decode_i,
    input  logic                                             commit_i,
    input  logic                                             wait_copy_i,
    input  logic                                             wait_read_i,
    output logic                                             hit_o,
    output logic                                             err_o,
    output logic                 [elh_pkg::ApbDataWidth-1:0] rdata_o,
    output logic                                             update_o,
    output logic                                             read_o,
    output logic                                             copy_busy_o,
    output logic                                             copy_idle_o,
    output logic                                             active_copy_o,
    output logic                                             read_done_o,
    output logic                 [elh_pkg::ApbDataWidth-1:0] read_data_o,
    output elh_pkg::tbl_wr_t                                 tbl_wr_o,
    output logic                                             tbl_swap_o,
    output elh_pkg::tbl_rd_req_t                             tbl_rd_req_o [P],
    input  elh_pkg::tbl_rd_rsp_t                             tbl_rd_rsp_i [P],
    input  logic                                             copy_busy_i  [P]
);

  import elh_pkg::*;

  localparam int unsigned AddrW = ApbAddrWidth;
  localparam int unsigned DataW = ApbDataWidth;
  localparam int unsigned PortW = PortWidth;
  localparam int unsigned SelW = P > 1 ? $clog2(P) : 1;

  localparam int unsigned GroupEntries = Cfg.num_groups - 1;
  localparam int unsigned RouterEntries = Cfg.routers_per_group;
  localparam int unsigned EndpointEntries = Cfg.endpoints_per_router;

  typedef enum logic [1:0] {
    OpNone,
    OpSwap,
    OpTableWrite,
    OpTableRead
  } op_e;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam logic [AddrW-1:0] AddrSwap = 16'h0018;
  localparam logic [AddrW-1:0] AddrTblIndex = 16'h0020;
  localparam logic [AddrW-1:0] AddrTblData = 16'h0024;

  // --------------------------------------------------------------------------
  // Copy busy level
  // --------------------------------------------------------------------------
  logic any_copy_busy;
  logic copy_busy_q;

  always_comb begin
    any_copy_busy = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      any_copy_busy |= copy_busy_i[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_busy_q <= 1'b0;
    end else begin
      copy_busy_q <= any_copy_busy;
    end
  end

  assign copy_busy_o = copy_busy_q;
  assign copy_idle_o = !copy_busy_q && !any_copy_busy;

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  logic   [TableIdxWidth-1:0] tbl_index_q;
  table_e                     tbl_select_q;
  logic                       tbl_read_active_q;
  logic   [        PortW-1:0] tbl_read_port_q;
  logic                       active_copy_q;

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  logic                       index_valid;
  logic                       read_port_valid;
  logic   [         SelW-1:0] read_port_sel;
  logic                       wr_tbl_index;
  op_e                        dec_op;

  assign read_port_valid = 32'(tbl_read_port_q) < P;
  assign read_port_sel   = SelW'(tbl_read_port_q);

  always_comb begin
    unique case (tbl_select_q)
      TableGroup:    index_valid = 32'(tbl_index_q) < GroupEntries;
      TableRouter:   index_valid = 32'(tbl_index_q) < RouterEntries;
      TableEndpoint: index_valid = 32'(tbl_index_q) < EndpointEntries;
      default:       index_valid = 1'b0;
    endcase
  end

  always_comb begin
    hit_o        = 1'b1;
    err_o        = 1'b0;
    rdata_o      = '0;
    dec_op       = OpNone;
    wr_tbl_index = 1'b0;

    unique case (addr_i)
      AddrSwap: begin
        dec_op = (write_i && wdata_i[0]) ? OpSwap : OpNone;
      end
      AddrTblIndex: begin
        wr_tbl_index = write_i;
        rdata_o[TableIdxWidth-1:0] = tbl_index_q;
        rdata_o[13:12] = tbl_select_q;
        rdata_o[16] = tbl_read_active_q;
        rdata_o[24+:PortW] = tbl_read_port_q;
      end
      AddrTblData: begin
        if (!index_valid || (!write_i && !read_port_valid)) begin
          err_o = 1'b1;
        end else begin
          dec_op = write_i ? OpTableWrite : OpTableRead;
        end
      end
      default: hit_o = 1'b0;
    endcase
  end

  assign update_o = dec_op == OpSwap || dec_op == OpTableWrite;
  assign read_o   = dec_op == OpTableRead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_index_q       <= '0;
      tbl_select_q      <= TableGroup;
      tbl_read_active_q <= 1'b0;
      tbl_read_port_q   <= '0;
    end else if (commit_i && wr_tbl_index) begin
      tbl_index_q       <= wdata_i[TableIdxWidth-1:0];
      tbl_select_q      <= table_e'(wdata_i[13:12]);
      tbl_read_active_q <= wdata_i[16];
      tbl_read_port_q   <= wdata_i[24+:PortW];
    end
  end

  // --------------------------------------------------------------------------
  // Access sequence
  // --------------------------------------------------------------------------
  op_e                    op_q;
  logic        [SelW-1:0] rd_port_q;
  tbl_rd_rsp_t            rd_rsp;
  logic                   rd_rsp_valid_q;
  entry_t                 rd_rsp_entry_q;
  logic                   commit_copy_op;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q      <= OpNone;
      rd_port_q <= '0;
    end else if (decode_i) begin
      op_q      <= commit_i ? dec_op : OpNone;
      rd_port_q <= read_port_sel;
    end
  end

  assign rd_rsp = tbl_rd_rsp_i[rd_port_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rsp_valid_q <= 1'b0;
      rd_rsp_entry_q <= '0;
    end else begin
      rd_rsp_valid_q <= wait_read_i && rd_rsp.valid;
      rd_rsp_entry_q <= rd_rsp.entry;
    end
  end

  assign read_done_o    = rd_rsp_valid_q;
  assign read_data_o    = DataW'({rd_rsp_entry_q.valid, 1'b0, rd_rsp_entry_q.port});
  assign commit_copy_op = wait_copy_i && copy_idle_o;

  // --------------------------------------------------------------------------
  // Table commands
  // --------------------------------------------------------------------------
  tbl_wr_t                tbl_wr_q;
  logic                   tbl_swap_q;
  tbl_rd_req_t            tbl_rd_req_q;
  logic        [SelW-1:0] tbl_rd_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_wr_q      <= '0;
      tbl_swap_q    <= 1'b0;
      tbl_rd_req_q  <= '0;
      tbl_rd_port_q <= '0;
      active_copy_q <= 1'b0;
    end else begin
      tbl_wr_q.valid          <= commit_copy_op && op_q == OpTableWrite;
      tbl_wr_q.tbl            <= tbl_select_q;
      tbl_wr_q.index          <= tbl_index_q;
      tbl_wr_q.entry.valid    <= wdata_i[7];
      tbl_wr_q.entry.reserved <= 1'b0;
      tbl_wr_q.entry.port     <= wdata_i[PortW-1:0];

      tbl_swap_q              <= commit_copy_op && op_q == OpSwap;
      if (commit_copy_op && op_q == OpSwap) begin
        active_copy_q <= !active_copy_q;
      end

      tbl_rd_req_q.valid  <= commit_i && dec_op == OpTableRead;
      tbl_rd_req_q.active <= tbl_read_active_q;
      tbl_rd_req_q.tbl    <= tbl_select_q;
      tbl_rd_req_q.index  <= tbl_index_q;
      tbl_rd_port_q       <= read_port_sel;
    end
  end

  assign tbl_wr_o      = tbl_wr_q;
  assign tbl_swap_o    = tbl_swap_q;
  assign active_copy_o = active_copy_q;

  for (genvar p = 0; p < P; p++) begin : g_port_rd
    always_comb begin
      tbl_rd_req_o[p]       = tbl_rd_req_q;
      tbl_rd_req_o[p].valid = tbl_rd_req_q.valid && 32'(tbl_rd_port_q) == p;
    end
  end

  // --------------------------------------------------------------------------
  // Unused inputs
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the decoded fields of a write are stored.
  logic unused_bits;
  assign unused_bits = ^{wdata_i, rd_rsp_entry_q.reserved};
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_wr_not_copying :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_wr_o.valid |-> !copy_busy_q);
  a_swap_not_copying :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_swap_o |-> !copy_busy_q);
  a_wr_swap_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(tbl_wr_o.valid && tbl_swap_o));
  a_rd_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rsp.valid |-> wait_read_i);
  a_rd_req_waits :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_req_q.valid |-> wait_read_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
