// ============================================================================
// tb_ram_1p_check.sv : random traffic and model for a one-port RAM
// ============================================================================

module tb_ram_1p_check #(
    parameter int Depth = 64,
    parameter int Width = 32,
    parameter int MacroMaxDepth = 2048
) (
    input  logic clk,
    output int   operations
);

  localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                  en = 1'b0;
  logic                  we = 1'b0;
  logic   [AddrBits-1:0] addr = '0;
  logic   [   Width-1:0] wdata = '0;
  logic   [   Width-1:0] rdata;

  logic   [   Width-1:0] model               [Depth];
  bit                    written             [Depth];
  bit                    read_pending = 1'b0;
  logic   [   Width-1:0] read_expect;
  longint                now = 0;

  initial operations = 0;

  fl_ram_1p #(
      .Depth        (Depth),
      .Width        (Width),
      .MacroMaxDepth(MacroMaxDepth)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  // Edges of the array and of the macro rows are hit more often
  function automatic int random_address();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick == 1) return Depth - 1;
    if (pick == 2) return ($urandom_range(Depth / 64) * 64) % Depth;
    return $urandom_range(Depth - 1);
  endfunction

  always @(posedge clk) begin
    int a;
    now++;

    // read data of the last cycle
    if (read_pending && rdata !== read_expect) begin
      $display("FAIL: %m: read data %h, expected %h at cycle %0d", rdata, read_expect, now);
      $fatal(1, "one-port RAM read mismatch");
    end
    read_pending = 1'b0;

    // operation of this cycle
    if (en) begin
      operations++;
      if (we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else begin
        read_pending = 1'b1;
        read_expect  = model[addr];
      end
    end

    // next operation
    a = random_address();
    en    <= ($urandom_range(99) < 80);
    addr  <= AddrBits'(a);
    wdata <= random_word();
    we    <= !written[a] || ($urandom_range(99) < 40);
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(en)
    `FL_DIGEST(we)
    `FL_DIGEST(addr)
    `FL_DIGEST(wdata)
  end

endmodule
