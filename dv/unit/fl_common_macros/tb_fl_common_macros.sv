// ============================================================================
// tb_fl_common_macros.sv : common cells and RAM wrappers on macro models
// ============================================================================

module tb_fl_common_macros;

  tb_fl_common u_tb ();

  // ---------------------------------------------------------------------------
  // One RAM per mapping of the wrappers
  // ---------------------------------------------------------------------------

  // Each size is chosen so the wrapper picks one mapping. The references to
  // the macro instances below fail the build when the wrapper picks another.
  localparam int OnePortCount = 10;
  localparam int OnePortDepths[OnePortCount] = '{512, 64, 4000, 128, 300, 600, 64, 100, 300, 300};
  localparam int OnePortWidths[OnePortCount] = '{256, 512, 39, 64, 32, 32, 32, 32, 32, 32};

  // The 256x32 macro only wins below the depth of the 2048x39 one, which
  // covers those arrays in one macro. The ninth RAM keeps the default limit
  // of 64 words.
  localparam int OnePortMaxDepths[OnePortCount] = '{
      2048, 2048, 2048, 2048, 256, 256, 2048, 2048, 64, 2048
  };

  localparam int TwoPortCount = 12;
  localparam int TwoPortDepths[TwoPortCount] = '{
      4096, 64, 32, 96, 8192, 1024, 60, 160, 2048, 60, 128, 1024
  };
  localparam int TwoPortWidths[TwoPortCount] = '{64, 100, 140, 46, 1, 64, 8, 30, 64, 67, 100, 17};
  localparam bit TwoPortBanks[TwoPortCount] = '{0, 0, 0, 0, 0, 1, 0, 0, 0, 0, 0, 0};

  // The 32x46 register file never needs fewer macros than the 64x64 one
  // over 4,096 bits, so its RAMs are limited to 32 words. The last two keep
  // the default limit of 64 words.
  localparam int TwoPortMaxDepths[TwoPortCount] = '{
      128, 128, 32, 32, 128, 128, 128, 32, 128, 32, 64, 64
  };

  int one_port_operations[OnePortCount];
  int two_port_operations[TwoPortCount];
  int two_port_collisions[TwoPortCount];

  for (genvar k = 0; k < OnePortCount; k++) begin : g_one_port
    tb_ram_1p_check #(
        .Depth        (OnePortDepths[k]),
        .Width        (OnePortWidths[k]),
        .MacroMaxDepth(OnePortMaxDepths[k])
    ) u_check (
        .clk       (u_tb.clk),
        .operations(one_port_operations[k])
    );
  end

  for (genvar k = 0; k < TwoPortCount; k++) begin : g_two_port
    tb_ram_1r1w_check #(
        .Depth          (TwoPortDepths[k]),
        .Width          (TwoPortWidths[k]),
        .EvenOddBanks   (TwoPortBanks[k]),
        .RegfileMaxDepth(TwoPortMaxDepths[k])
    ) u_check (
        .clk       (u_tb.clk),
        .operations(two_port_operations[k]),
        .collisions(two_port_collisions[k])
    );
  end

  // ---------------------------------------------------------------------------
  // Expected mappings
  // ---------------------------------------------------------------------------

  // One-port macros, flops for small arrays
  wire one_port_256x256 = g_one_port[0].u_check.u_dut.g_macros.g_row[1].g_col[0].g_256x256.u_macro.ce_in;
  wire one_port_64x256 = g_one_port[1].u_check.u_dut.g_macros.g_row[0].g_col[1].g_64x256.u_macro.ce_in;
  wire one_port_2048x39 = g_one_port[2].u_check.u_dut.g_macros.g_row[1].g_col[0].g_2048x39.u_macro.ce_in;
  wire one_port_128x64 = g_one_port[3].u_check.u_dut.g_macros.g_row[0].g_col[0].g_128x64.u_macro.ce_in;
  wire one_port_256x32 = g_one_port[4].u_check.u_dut.g_macros.g_row[1].g_col[0].g_256x32.u_macro.ce_in;
  wire one_port_spare_row = g_one_port[5].u_check.u_dut.g_macros.g_row[2].g_col[0].g_256x32.u_macro.ce_in;
  wire [31:0] one_port_flops = g_one_port[6].u_check.u_dut.g_array.mem[63];
  wire [31:0] one_port_padded = g_one_port[7].u_check.u_dut.g_array.mem[127];
  wire one_port_shallow = g_one_port[8].u_check.u_dut.g_macros.g_row[4].g_col[0].g_64x256.u_macro.ce_in;
  wire one_port_fewest = g_one_port[9].u_check.u_dut.g_macros.g_row[0].g_col[0].g_2048x39.u_macro.ce_in;

  // Register files, one-port banks, flops for small arrays
  wire two_port_128x64 = g_two_port[0].u_check.u_dut.g_regfiles.g_row[31].g_col[0].g_128x64.u_macro.wen_in;
  wire two_port_64x64 = g_two_port[1].u_check.u_dut.g_regfiles.g_row[0].g_col[1].g_64x64.u_macro.wen_in;
  wire two_port_32x46 = g_two_port[2].u_check.u_dut.g_regfiles.g_row[0].g_col[3].g_32x46.u_macro.wen_in;
  wire two_port_spare_row = g_two_port[3].u_check.u_dut.g_regfiles.g_row[2].g_col[0].g_32x46.u_macro.wen_in;
  wire two_port_deep = g_two_port[4].u_check.u_dut.g_regfiles.g_row[63].g_col[0].g_128x64.u_macro.wen_in;
  wire two_port_banks =
      g_two_port[5].u_check.u_dut.g_banks.g_bank[1].u_bank.g_macros.g_row[7].g_col[0].g_64x256.u_macro.ce_in;
  wire [7:0] two_port_flops = g_two_port[6].u_check.u_dut.g_array.mem[63];
  wire two_port_five_rows = g_two_port[7].u_check.u_dut.g_regfiles.g_row[4].g_col[0].g_32x46.u_macro.wen_in;
  wire two_port_sixteen = g_two_port[8].u_check.u_dut.g_regfiles.g_row[15].g_col[0].g_128x64.u_macro.wen_in;
  wire two_port_rounded = g_two_port[9].u_check.u_dut.g_regfiles.g_row[1].g_col[1].g_32x46.u_macro.wen_in;
  wire two_port_shallow = g_two_port[10].u_check.u_dut.g_regfiles.g_row[1].g_col[1].g_64x64.u_macro.wen_in;
  wire two_port_fewest = g_two_port[11].u_check.u_dut.g_regfiles.g_row[15].g_col[0].g_64x64.u_macro.wen_in;

  // ---------------------------------------------------------------------------
  // Traffic check
  // ---------------------------------------------------------------------------

  // Runs after the common bench has printed its result, so a miss here is
  // the last line of the log
  final begin
    string failures;
    failures = "";
    for (int k = 0; k < OnePortCount; k++) begin
      if (one_port_operations[k] <= 1000) begin
        failures = {failures, $sformatf(" one-port RAM %0d ran %0d operations;", k,
                                        one_port_operations[k])};
      end
    end
    for (int k = 0; k < TwoPortCount; k++) begin
      if (two_port_operations[k] <= 1000) begin
        failures = {failures, $sformatf(" 1R1W RAM %0d ran %0d operations;", k,
                                        two_port_operations[k])};
      end
      if (two_port_collisions[k] == 0 && !TwoPortBanks[k]) begin
        failures = {failures, $sformatf(" 1R1W RAM %0d saw no read beside a write;", k)};
      end
    end
    if (failures != "") begin
      $display("FAIL: macro mappings:%s", failures);
    end else begin
      $display("macro mappings: %0d one-port and %0d 1R1W RAMs checked", OnePortCount,
               TwoPortCount);
      $display("PASS");
    end
  end

endmodule
