// ============================================================================
// fl_tb_cover.sv : cover points on a condition or an event count
// ============================================================================

// A condition sampled on the rising edge
module fl_tb_cover_point #(
  parameter string NAME  = "",
  parameter int    INDEX = -1
) (
  input logic clk,
  input logic cond
);

  import fl_tb_pkg::*;

  string name;

  initial begin
    name = INDEX < 0 ? NAME : $sformatf("%s[%0d]", NAME, INDEX);
    fl_tb_cover::declare(name);
  end

  c_point : cover property (@(posedge clk) cond);

  always @(posedge clk) if (cond) fl_tb_cover::hit(name);

endmodule

// An event counted by a testbench model, sampled on the falling edge after
// the model's own cycle
module fl_tb_cover_event #(
  parameter string NAME = ""
) (
  input logic clk,
  input int   count
);

  import fl_tb_pkg::*;

  int seen = 0;

  initial fl_tb_cover::declare(NAME);

  c_event : cover property (@(negedge clk) count != seen);

  always @(negedge clk) begin
    if (count != seen) fl_tb_cover::hit(NAME, count - seen);
    seen <= count;
  end

endmodule
