// ============================================================================
// elh_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module elh_rst_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

endmodule
