// ============================================================================
// fl_mem_rr.sv : round robin of the release selection
// ============================================================================

module fl_mem_rr #(
    parameter int N = 16,
    localparam int IndexW = $clog2(N)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] req,
    input  logic [     N-1:0] taken,
    output logic [     N-1:0] grant,
    output logic [IndexW-1:0] grant_index
);

  // The pointer is kept as the mask of the positions at or after it, and
  // the first request is found by OR trees rather than an increment, so the
  // grant has no carry chain that synthesis could ripple. The pointer moves
  // past a grant in the cycle after it was taken, from the registered
  // one-hot position, which keeps the late accept off the pointer.
  logic [N-1:0] mask_q;
  logic [N-1:0] upper_req;
  logic [N-1:0] upper_below;
  logic [N-1:0] req_below;
  logic [N-1:0] taken_below;
  logic         upper_any;

  assign upper_req = req & mask_q;
  assign upper_any = |upper_req;

  // ==========================================================================
  // Requests below each position
  // ==========================================================================

  assign upper_below[0] = 1'b0;
  assign req_below[0] = 1'b0;
  assign taken_below[0] = 1'b0;

  for (genvar i = 1; i < N; i++) begin : g_below
    assign upper_below[i] = |upper_req[i-1:0];
    assign req_below[i]   = |req[i-1:0];
    assign taken_below[i] = |taken[i-1:0];
  end

  // ==========================================================================
  // Grant
  // ==========================================================================

  assign grant = upper_any ? (upper_req & ~upper_below) : (req & ~req_below);

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant[i] ? IndexW'(i) : '0;
    end
  end

  // ==========================================================================
  // Pointer
  // ==========================================================================

  // After a grant the positions above it come first. A grant of the last
  // position leaves an empty mask, which picks like a full one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (taken != '0) begin
      mask_q <= taken_below;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("grant not one-hot");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("grant without request");

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (req != '0) |-> (grant != '0))
  else $error("requests pending but no grant");

  a_mask_upper_run :
  assert property (@(posedge clk) disable iff (!rst_n) (N'(mask_q << 1) & ~mask_q) == '0)
  else $error("pointer mask not a run up to the top position");

  a_taken_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken))
  else $error("more than one position taken");
`endif

endmodule
