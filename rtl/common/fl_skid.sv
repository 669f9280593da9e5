// ============================================================================
// fl_skid.sv : two-entry skid buffer with registered ready
// ============================================================================

module fl_skid #(
    parameter type T = logic
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic in_ready_q;
  logic push;
  logic out_free;

  assign in_ready  = in_ready_q;
  assign push      = in_valid && in_ready_q;
  assign out_free  = !out_valid_q || out_ready;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  // ---------------------------------------------------------------------------
  // Output and skid registers
  // ---------------------------------------------------------------------------

  // Ready is low in reset and otherwise tracks an empty skid entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
    end else begin
      in_ready_q <= out_free || (!skid_valid_q && !push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q  <= skid_valid_q || push;
      skid_valid_q <= 1'b0;
    end else if (push) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (!out_free && push) begin
      skid_data_q <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_means_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !skid_valid_q)
  else $error("ready with the skid entry full");

  a_skid_needs_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q)
  else $error("skid entry held while the output is empty");

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("output dropped or changed before it was taken");

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("input dropped or changed before it was taken");
`endif

endmodule
