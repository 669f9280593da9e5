// ============================================================================
// fl_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module fl_ram_1r1w #(
    parameter int Depth,
    parameter int Width,
    parameter bit EvenOddBanks = 1'b0,
    parameter int RegfileMaxDepth = 64,
    localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                we,
    input  logic [AddrBits-1:0] waddr,
    input  logic [   Width-1:0] wdata,
    input  logic                re,
    input  logic [AddrBits-1:0] raddr,
    output logic [   Width-1:0] rdata
);

  // Arrays up to this size stay in flops, as the flow refuses larger ones
  localparam int FlopMaxBits = 4096;

  // Fewest register files, then least area, among those no deeper than
  // RegfileMaxDepth. The default of 64 leaves out the 128x64 register file,
  // whose power rails sit too close to its pins for the router.
  localparam int Pick = fl_pkg::ram_macro_pick(1'b1, Depth, Width, RegfileMaxDepth);
  localparam int Choice = Pick - fl_pkg::RamFirstRegfile;
  localparam int MacroDepth = fl_pkg::RamMacroDepths[Pick];
  localparam int MacroWidth = fl_pkg::RamMacroWidths[Pick];
  localparam int Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int Cols = (Width + MacroWidth - 1) / MacroWidth;

  localparam int BuildArray = 0;
  localparam int BuildBanks = 1;
  localparam int BuildRegfiles = 2;

`ifdef FL_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif

  // The flop array is rounded up to a power of two in depth, and that size
  // decides
  localparam int FlopBits = (2 ** AddrBits) * Width;

  localparam int Build = (!MacrosEnabled || (FlopBits <= FlopMaxBits)) ? BuildArray :
                         EvenOddBanks                                       ? BuildBanks :
                                                                              BuildRegfiles;

  if (Build == BuildBanks) begin : g_banks

    // -------------------------------------------------------------------------
    // Two one-port banks by address parity
    // -------------------------------------------------------------------------

    // Stall-free only because the caller never reads and writes the same
    // parity in one cycle; the assertion below holds it to that.
    localparam int BankDepth = (Depth + 1) / 2;
    localparam int BankAddrBits = (BankDepth > 1) ? $clog2(BankDepth) : 1;

    logic [1:0][Width-1:0] bank_rdata;
    logic                  read_bank_q;

    for (genvar b = 0; b < 2; b++) begin : g_bank
      logic                    bank_write;
      logic                    bank_read;
      logic [BankAddrBits-1:0] bank_addr;

      assign bank_write = we && (waddr[0] == 1'(b));
      assign bank_read  = re && (raddr[0] == 1'(b));
      assign bank_addr  = bank_write ? BankAddrBits'(waddr >> 1) : BankAddrBits'(raddr >> 1);

      fl_ram_1p #(
          .Depth(BankDepth),
          .Width(Width)
      ) u_bank (
          .clk  (clk),
          .en   (bank_write || bank_read),
          .we   (bank_write),
          .addr (bank_addr),
          .wdata(wdata),
          .rdata(bank_rdata[b])
      );
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_bank_q <= raddr[0];
      end
    end

    assign rdata = bank_rdata[read_bank_q];

  end else if (Build == BuildRegfiles) begin : g_regfiles

    // -------------------------------------------------------------------------
    // Register-file macros, rows by address, columns by data bits
    // -------------------------------------------------------------------------

    localparam int MacroAddrBits = $clog2(MacroDepth);
    localparam int RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int WideAddrBits = AddrBits + MacroAddrBits;

    logic [   WideAddrBits-1:0] wide_waddr;
    logic [   WideAddrBits-1:0] wide_raddr;
    logic [        RowBits-1:0] write_row;
    logic [        RowBits-1:0] read_row;
    logic [        RowBits-1:0] read_row_q;
    logic [Cols*MacroWidth-1:0] wdata_padded;

    // Rows rounded up to a power of two, the spare rows reading zero, so the
    // row select never passes the end of the array
    localparam int SelectRows = 2 ** RowBits;

    logic [SelectRows-1:0][Cols*MacroWidth-1:0] row_rdata;

    if (SelectRows > Rows) begin : g_spare_rows
      assign row_rdata[SelectRows-1:Rows] = '0;
    end

    assign wide_waddr = WideAddrBits'(waddr);
    assign wide_raddr = WideAddrBits'(raddr);
    assign write_row  = RowBits'(wide_waddr >> MacroAddrBits);
    assign read_row   = RowBits'(wide_raddr >> MacroAddrBits);

    always_comb begin
      wdata_padded            = '0;
      wdata_padded[Width-1:0] = wdata;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = we && (write_row == RowBits'(r));
      assign row_read  = re && (read_row == RowBits'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        if (Choice == 0) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (wide_waddr[MacroAddrBits-1:0]),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (wide_raddr[MacroAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else if (Choice == 1) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (wide_waddr[MacroAddrBits-1:0]),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (wide_raddr[MacroAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_write),
              .waddr_in (wide_waddr[MacroAddrBits-1:0]),
              .wdata_in (wdata_padded[c*MacroWidth+:MacroWidth]),
              .wmask_in ({MacroWidth{1'b1}}),
              .rclk     (clk),
              .ren_in   (row_read),
              .raddr_in (wide_raddr[MacroAddrBits-1:0]),
              .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        read_row_q <= read_row;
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
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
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

  a_waddr_in_range :
  assert property (@(posedge clk) disable iff (!past_first_edge) we |-> int'(waddr) < Depth)
  else $error("write address %0d past depth %0d", waddr, Depth);

  a_raddr_in_range :
  assert property (@(posedge clk) disable iff (!past_first_edge) re |-> int'(raddr) < Depth)
  else $error("read address %0d past depth %0d", raddr, Depth);

  // Read before write
  always @(posedge clk) begin
    if (past_first_edge && re) begin
      a_read_after_write :
      assert (written[raddr])
      else $error("read of address %0d before any write", raddr);
    end
    if (past_first_edge && we) begin
      written[waddr] = 1'b1;
    end
    past_first_edge = 1'b1;
  end

  if (EvenOddBanks) begin : g_bank_rule
    a_banks_apart :
    assert property (@(posedge clk) disable iff (!past_first_edge) we && re |-> waddr[0] != raddr[0])
    else $error("read and write of one bank in one cycle");
  end
`endif

endmodule
