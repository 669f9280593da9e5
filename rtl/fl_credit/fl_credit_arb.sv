// =============================================================================
// fl_credit_arb.sv  Source round robin with a movable pointer
// =============================================================================

module fl_credit_arb #(
    parameter int N = 128,
    localparam int IndexW = (N > 1) ? $clog2(N) : 1
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [     N-1:0] req,
    input  logic              move,
    input  logic [IndexW-1:0] move_index,
    output logic              any,
    output logic [IndexW-1:0] grant_index
);

  // ===========================================================================
  // Choice: first request at or after the pointer, else the first request
  // ===========================================================================

  // The pointer is kept as a mask of the sources at or after it, so the
  // choice needs no compare
  localparam int Leaves = 2 ** IndexW;

  logic [N-1:0] upper_q;
  logic [N-1:0] upper_req;

  // Lowest set bit, found by a binary tree of pairs rather than a scan, so
  // the depth grows with log2 N. Each pair keeps the lower half's index when
  // it has a bit set, and gives index 0 when neither has.
  function automatic logic [IndexW-1:0] first_set(logic [N-1:0] bits);
    logic [Leaves-1:0]             node_any;
    logic [Leaves-1:0][IndexW-1:0] node_index;
    node_any   = Leaves'(bits);
    node_index = '0;
    for (int level = 0; level < IndexW; level++) begin
      for (int i = 0; i < (Leaves >> (level + 1)); i++) begin
        node_index[i] = node_any[2*i] ? node_index[2*i] : node_index[2*i+1];
        node_index[i][level] = !node_any[2*i] && node_any[2*i+1];
        node_any[i] = node_any[2*i] || node_any[2*i+1];
      end
    end
    return node_index[0];
  endfunction

  assign upper_req   = req & upper_q;
  assign any         = req != '0;
  assign grant_index = (upper_req != '0) ? first_set(upper_req) : first_set(req);

  // ===========================================================================
  // Pointer: moves past move_index
  // ===========================================================================

  // A move to the last source leaves the mask empty. The choice then falls
  // to the first request, as with a full mask, so the mask needs no wrap
  // term, which would drive every one of its enables.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= '1;
    end else if (move) begin
      for (int i = 0; i < N; i++) begin
        upper_q[i] <= IndexW'(i) > move_index;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) any |-> req[grant_index])
  else $error("grant without request");

  a_first_after_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req & upper_q) != '0 |-> upper_q[grant_index])
  else $error("grant before the pointer with a request after it");

  a_move_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) move |-> int'(move_index) < N)
  else $error("pointer moved outside the sources");
`endif

endmodule
