// ============================================================================
// fl_rr_arb.sv : round-robin arbiter, pointer moves on accept
// ============================================================================

module fl_rr_arb #(
    parameter int N = 4,
    localparam int IndexBits = (N > 1) ? $clog2(N) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [        N-1:0] req,
    input  logic                 accept,
    output logic [        N-1:0] grant,
    output logic [IndexBits-1:0] grant_index
);

  logic [IndexBits-1:0] pointer_q;
  logic [        N-1:0] upper_mask;
  logic [        N-1:0] upper_req;
  logic [        N-1:0] upper_grant;
  logic [        N-1:0] any_grant;

  // ---------------------------------------------------------------------------
  // Grant: first request at or after the pointer, else the first request
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = IndexBits'(i) >= pointer_q;
    end
  end

  assign upper_req   = req & upper_mask;
  assign upper_grant = upper_req & (~upper_req + N'(1));
  assign any_grant   = req & (~req + N'(1));
  assign grant       = (upper_req != '0) ? upper_grant : any_grant;

  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      grant_index |= grant[i] ? IndexBits'(i) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (accept && (req != '0)) begin
      pointer_q <= (grant_index == IndexBits'(N - 1)) ? '0 : grant_index + IndexBits'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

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

  if ((2 ** IndexBits) != N) begin : g_range_check
    a_pointer_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) pointer_q <= IndexBits'(N - 1))
    else $error("pointer out of range");
  end

  a_pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> $stable(pointer_q))
  else $error("pointer moved without accept");
`endif

endmodule
