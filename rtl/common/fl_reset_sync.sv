// ============================================================================
// fl_reset_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

module fl_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic sync_rst_n
);

  localparam int SyncStages = 2;

  // ---------------------------------------------------------------------------
  // Synchronizer flops
  // ---------------------------------------------------------------------------

  // A library synchronizer cell replaces this pair in a hardened build, so
  // nothing else may be placed between the two flops.
  logic [SyncStages-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[SyncStages-2:0], 1'b1};
    end
  end

  assign sync_rst_n = sync_q[SyncStages-1];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_release_delay :
  assert property (@(posedge clk) $rose(sync_rst_n) |-> rst_n && $past(rst_n))
  else $error("reset released early");

  a_assert_async :
  assert property (@(posedge clk) !rst_n |-> !sync_rst_n)
  else $error("reset not asserted");
`endif

endmodule
