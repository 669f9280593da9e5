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
  logic [N-1:0] upper_q;
  logic [N-1:0] upper_req;

  function automatic logic [IndexW-1:0] first_set(logic [N-1:0] bits);
    first_set = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (bits[i]) begin
        first_set = IndexW'(i);
      end
    end
  endfunction

  assign upper_req   = req & upper_q;
  assign any         = req != '0;
  assign grant_index = (upper_req != '0) ? first_set(upper_req) : first_set(req);

  // ===========================================================================
  // Pointer: moves past move_index
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= '1;
    end else if (move) begin
      for (int i = 0; i < N; i++) begin
        upper_q[i] <= (move_index == IndexW'(N - 1)) || (IndexW'(i) > move_index);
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
