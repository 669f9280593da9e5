// ============================================================================
// tb_fl_common_macros.sv : common cell testbench on macro models
// ============================================================================

module tb_fl_common_macros;

  tb_fl_common u_tb ();

endmodule
