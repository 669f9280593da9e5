// ============================================================================
// fl_ram_1p.sv : one-port RAM wrapper
// ============================================================================

module fl_ram_1p #(
    parameter int Depth,
    parameter int Width,
    parameter int MacroMaxDepth = 64,
    localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                en,
    input  logic                we,
    input  logic [AddrBits-1:0] addr,
    input  logic [   Width-1:0] wdata,
    output logic [   Width-1:0] rdata
);

  // Arrays up to this size stay in flops, as the flow refuses larger ones
  localparam int FlopMaxBits = 4096;

`ifdef FL_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif

  // Fewest macros, then least area, among the macros no deeper than
  // MacroMaxDepth. The default of 64 keeps only the 64x256 macro, as the
  // power rails of the others sit too close to their pins for the router.
  localparam int Choice = fl_pkg::ram_macro_pick(1'b0, Depth, Width, MacroMaxDepth);

  // The flop array is rounded up to a power of two in depth, and that size
  // decides
  localparam int FlopBits = (2 ** AddrBits) * Width;
  localparam bit UseMacros = MacrosEnabled && (FlopBits > FlopMaxBits);

  if (UseMacros) begin : g_macros

    localparam int MacroDepth = fl_pkg::RamMacroDepths[Choice];
    localparam int MacroWidth = fl_pkg::RamMacroWidths[Choice];
    localparam int MacroAddrBits = $clog2(MacroDepth);
    localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int WideAddrBits = AddrBits + MacroAddrBits;

    logic [   WideAddrBits-1:0] wide_addr;
    logic [  MacroAddrBits-1:0] macro_addr;
    logic [        RowBits-1:0] row;
    logic [        RowBits-1:0] read_row_q;
    logic [Cols*MacroWidth-1:0] wdata_padded;

    // Rows rounded up to a power of two, the spare rows reading zero, so the
    // row select never passes the end of the array
    localparam int SelectRows = 2 ** RowBits;

    logic [SelectRows-1:0][Cols*MacroWidth-1:0] row_rdata;

    if (SelectRows > Rows) begin : g_spare_rows
      assign row_rdata[SelectRows-1:Rows] = '0;
    end

    assign wide_addr  = WideAddrBits'(addr);
    assign macro_addr = wide_addr[MacroAddrBits-1:0];
    assign row        = RowBits'(wide_addr >> MacroAddrBits);

    // -------------------------------------------------------------------------
    // Macro array, rows by address, columns by data bits
    // -------------------------------------------------------------------------

    always_comb begin
      wdata_padded            = '0;
      wdata_padded[Width-1:0] = wdata;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_enable;

      assign row_enable = en && (row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Choice == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Choice == 1) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Choice == 2) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Choice == 3) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*MacroWidth+:MacroWidth]),
              .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // read row select
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_row_q <= row;
      end
    end

    assign rdata = row_rdata[read_row_q][Width-1:0];

  end else begin : g_array

    // -------------------------------------------------------------------------
    // Behavioral array, flops when small
    // -------------------------------------------------------------------------

    // Rounded up to a power of two, so an address past the depth still reads
    // a defined word in the netlist (the assertions keep callers in range)
    localparam int ArrayDepth = 2 ** AddrBits;

    logic [Width-1:0] mem[ArrayDepth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The first edge is not checked because a reset held from time zero gives
  // no negedge, so the caller's flops still hold their start values there
  bit past_first_edge = 1'b0;

  // One flag per word, to catch a read of a word never written. The flags
  // cover every address value, so an address past the depth indexes a flag
  // too (the range assertions report it).
  localparam int WrittenFlags = 2 ** AddrBits;

  bit written[WrittenFlags] = '{default: 1'b0};

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!past_first_edge) en |-> int'(addr) < Depth)
  else $error("address %0d past depth %0d", addr, Depth);

  // Read before write
  always @(posedge clk) begin
    if (past_first_edge && en && !we) begin
      a_read_after_write :
      assert (written[addr])
      else $error("read of address %0d before any write", addr);
    end
    if (past_first_edge && en && we) begin
      written[addr] = 1'b1;
    end
    past_first_edge = 1'b1;
  end
`endif

endmodule
