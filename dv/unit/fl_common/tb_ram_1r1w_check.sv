// ============================================================================
// tb_ram_1r1w_check.sv : random traffic and model for a 1R1W RAM
// ============================================================================

module tb_ram_1r1w_check #(
    parameter int Depth = 64,
    parameter int Width = 32,
    parameter bit EvenOddBanks = 1'b0,
    parameter int RegfileMaxDepth = 128
) (
    input  logic clk,
    output int   operations,
    output int   collisions
);

  localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1;

  logic                  we = 1'b0;
  logic   [AddrBits-1:0] waddr = '0;
  logic   [   Width-1:0] wdata = '0;
  logic                  re = 1'b0;
  logic   [AddrBits-1:0] raddr = '0;
  logic   [   Width-1:0] rdata;

  logic   [   Width-1:0] model               [Depth];
  bit                    written             [Depth];
  int                    written_list        [    $];
  bit                    read_pending = 1'b0;
  logic   [   Width-1:0] read_expect;
  longint                now = 0;

  initial begin
    operations = 0;
    collisions = 0;
  end

  fl_ram_1r1w #(
      .Depth          (Depth),
      .Width          (Width),
      .EvenOddBanks   (EvenOddBanks),
      .RegfileMaxDepth(RegfileMaxDepth)
  ) u_dut (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  function automatic logic [Width-1:0] random_word();
    logic [Width+31:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word[i+:32] = $urandom;
    end
    return word[Width-1:0];
  endfunction

  function automatic int random_address();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return 0;
    if (pick == 1) return Depth - 1;
    if (pick == 2) return ($urandom_range(Depth / 64) * 64) % Depth;
    return $urandom_range(Depth - 1);
  endfunction

  always @(posedge clk) begin
    int write_address;
    int read_address;
    bit do_write;
    bit do_read;
    now++;

    // read data of the last cycle
    if (read_pending && rdata !== read_expect) begin
      $display("FAIL: %m: read data %h, expected %h at cycle %0d", rdata, read_expect, now);
      $fatal(1, "1R1W RAM read mismatch");
    end
    read_pending = 1'b0;

    // the read sees the word as it was before this cycle's write
    if (re) begin
      operations++;
      read_pending = 1'b1;
      read_expect  = model[raddr];
      if (we && waddr == raddr) begin
        collisions++;
      end
    end
    if (we) begin
      operations++;
      model[waddr] = wdata;
      if (!written[waddr]) begin
        written[waddr] = 1'b1;
        written_list.push_back(int'(waddr));
      end
    end

    // next operations
    write_address = random_address();
    do_write      = ($urandom_range(99) < 60);
    do_read       = ($urandom_range(99) < 60) && (written_list.size() > 0);
    read_address  = 0;
    if (do_read) begin
      read_address = written_list[$urandom_range(written_list.size()-1)];
      if (do_write && $urandom_range(9) == 0) begin
        write_address = read_address;
      end
      if (EvenOddBanks && do_write && ((write_address % 2) == (read_address % 2))) begin
        write_address = (write_address + 1) % Depth;
        if ((write_address % 2) == (read_address % 2)) begin
          do_write = 1'b0;
        end
      end
    end
    we    <= do_write;
    waddr <= AddrBits'(write_address);
    wdata <= random_word();
    re    <= do_read;
    raddr <= AddrBits'(read_address);
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(we)
    `FL_DIGEST(waddr)
    `FL_DIGEST(wdata)
    `FL_DIGEST(re)
    `FL_DIGEST(raddr)
  end

endmodule
