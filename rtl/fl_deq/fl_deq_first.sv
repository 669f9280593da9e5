// ============================================================================
// fl_deq_first.sv : first set bit at or after a pointer
// ============================================================================

module fl_deq_first #(
    parameter int N = 64,
    localparam int IndexW = $clog2(N)
) (
    input  logic [     N-1:0] bits,
    input  logic [     N-1:0] upper,
    output logic              found,
    output logic [     N-1:0] onehot,
    output logic [IndexW-1:0] index
);

  // The bits below each position are ORed in log2(N) steps, so the search is
  // a tree and not a chain through every position
  function automatic logic [N-1:0] lowest(logic [N-1:0] value);
    logic [N-1:0] below;
    below = value << 1;
    for (int step = 1; step < N; step = step * 2) begin
      below = below | (below << step);
    end
    return value & ~below;
  endfunction

  function automatic logic [IndexW-1:0] encode(logic [N-1:0] onehot_bits);
    logic [IndexW-1:0] position;
    position = '0;
    for (int i = 0; i < N; i++) begin
      position |= onehot_bits[i] ? IndexW'(i) : '0;
    end
    return position;
  endfunction

  logic [N-1:0] upper_bits;
  logic         upper_found;
  logic [N-1:0] upper_first;
  logic [N-1:0] any_first;

  assign upper_bits  = bits & upper;
  assign upper_found = upper_bits != '0;
  assign upper_first = lowest(upper_bits);
  assign any_first   = lowest(bits);
  assign found       = bits != '0;
  assign onehot      = upper_found ? upper_first : any_first;

  // Both searches are encoded before the choice, so the choice drives a few
  // index bits rather than every position
  assign index       = upper_found ? encode(upper_first) : encode(any_first);

endmodule
