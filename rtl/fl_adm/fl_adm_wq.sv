// ============================================================================
// fl_adm_wq.sv : flop queue with several pushes a cycle
// ============================================================================

module fl_adm_wq #(
    parameter type T = logic,
    parameter int Depth = 8,
    parameter int Pushes = 3,
    localparam int CountW = $clog2(Depth + 1),
    localparam int PushW = $clog2(Pushes + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [ PushW-1:0] push_count,
    input  T     [Pushes-1:0] push_data,
    output logic              out_valid,
    input  logic              out_ready,
    output T                  out_data,
    output logic [CountW-1:0] count,
    output T     [ Depth-1:0] entries,
    output logic [ Depth-1:0] occupied
);

  localparam int PtrW = $clog2(Depth);

  T     [ Depth-1:0] entry_q;
  logic [  PtrW-1:0] read_q;
  logic [  PtrW-1:0] write_q;
  logic [CountW-1:0] count_q;
  logic              pop;

  assign pop       = out_valid && out_ready;
  assign out_valid = count_q != '0;
  assign out_data  = entry_q[read_q];
  assign count     = count_q;

  // Distance of each entry from the head, wrapped by a compare, not a modulo
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      int distance;
      distance = i - int'(read_q);
      if (distance < 0) begin
        distance += Depth;
      end
      entries[i]  = entry_q[i];
      occupied[i] = distance < int'(count_q);
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr, int step);
    int sum;
    sum = int'(ptr) + step;
    if (sum >= Depth) begin
      sum -= Depth;
    end
    return PtrW'(sum);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q  <= '0;
      write_q <= '0;
      count_q <= '0;
    end else begin
      if (pop) begin
        read_q <= advance(read_q, 1);
      end
      write_q <= advance(write_q, int'(push_count));
      count_q <= count_q + CountW'(push_count) - CountW'(pop);
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Each entry picks its own push, so the entries stay registers
  always_ff @(posedge clk) begin
    for (int e = 0; e < Depth; e++) begin
      for (int i = 0; i < Pushes; i++) begin
        if ((i < int'(push_count)) && (int'(advance(write_q, i)) == e)) begin
          entry_q[e] <= push_data[i];
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count_q) + int'(push_count) - int'(pop) <= Depth)
  else $error("write queue overflow");

  a_push_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(push_count) <= Pushes)
  else $error("more pushes than push ports");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("queue head changed before it was taken");
`endif

endmodule
