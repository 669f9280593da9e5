// ============================================================================
// tb_fl_common.sv : testbench of the common cells
// ============================================================================

module tb_fl_common;

  timeunit 1ns; timeprecision 1ps;

  import "DPI-C" function int unsigned tb_zlib_crc32(
    input int unsigned crc,
    input bit [255:0] data,
    input int bytes
  );

  import "DPI-C" function int unsigned tb_crc16_ccitt(
    input bit [255:0] data,
    input int bytes
  );

  localparam int RunCycles = 30000;
  localparam int WatchdogCycles = 40000;
  localparam int CrcTrials = 3000;

  typedef struct packed {
    logic [7:0]  tag;
    logic [31:0] value;
  } item_t;

  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  int     seed;
  longint cycle = 0;
  bit     combinational_done = 1'b0;

  always #5 clk = ~clk;

  // Reset falls just after time zero so the flops see its edge
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // FIFOs and skid buffer
  // ==========================================================================

  localparam int FifoCount = 8;
  localparam int FifoDepths[FifoCount] = '{1, 2, 4, 6, 16, 17, 40, 64};

  int fifo_transfers[FifoCount];

  for (genvar k = 0; k < FifoCount; k++) begin : g_fifo
    localparam int Depth = FifoDepths[k];
    localparam int CountBits = $clog2(Depth + 1);

    logic                  in_valid;
    logic                  in_ready;
    item_t                 in_data;
    logic                  out_valid;
    logic                  out_ready;
    item_t                 out_data;
    logic  [CountBits-1:0] count;

    fl_fifo #(
        .T    (item_t),
        .Depth(Depth)
    ) u_dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );

    tb_stream_check #(
        .T         (item_t),
        .Capacity  (Depth),
        .Latency   ((Depth > 16) ? 3 : 1),
        .CheckCount(1'b1),
        .CheckRate (Depth > 1)
    ) u_check (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (int'(count)),
        .transfers(fifo_transfers[k])
    );
  end

  logic  skid_in_valid;
  logic  skid_in_ready;
  item_t skid_in_data;
  logic  skid_out_valid;
  logic  skid_out_ready;
  item_t skid_out_data;
  int    skid_transfers;

  fl_skid #(
      .T(item_t)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data)
  );

  tb_stream_check #(
      .T         (item_t),
      .Capacity  (2),
      .Latency   (1),
      .CheckCount(1'b0),
      .CheckRate (1'b1)
  ) u_skid_check (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (skid_in_valid),
      .in_ready (skid_in_ready),
      .in_data  (skid_in_data),
      .out_valid(skid_out_valid),
      .out_ready(skid_out_ready),
      .out_data (skid_out_data),
      .count    (0),
      .transfers(skid_transfers)
  );

  // ==========================================================================
  // Round-robin arbiters
  // ==========================================================================

  localparam int ArbCount = 3;
  localparam int ArbSizes[ArbCount] = '{4, 5, 1};

  int arb_accepts[ArbCount];

  for (genvar k = 0; k < ArbCount; k++) begin : g_arb
    localparam int N = ArbSizes[k];
    localparam int IndexBits = (N > 1) ? $clog2(N) : 1;

    logic [        N-1:0] req = '0;
    logic                 accept = 1'b0;
    logic [        N-1:0] grant;
    logic [IndexBits-1:0] grant_index;
    int                   pointer = 0;
    int                   density = 50;

    initial arb_accepts[k] = 0;

    fl_rr_arb #(
        .N(N)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .accept     (accept),
        .grant      (grant),
        .grant_index(grant_index)
    );

    always @(posedge clk) begin
      int expected;
      if (!rst_n) begin
        pointer = 0;
      end else begin

        // first requester at or after the pointer
        expected = -1;
        for (int step = 0; step < N; step++) begin
          if (expected < 0 && req[(pointer+step)%N]) begin
            expected = (pointer + step) % N;
          end
        end
        if (expected < 0) begin
          if (grant != '0) begin
            $display("FAIL: %m: grant %b without request at cycle %0d", grant, cycle);
            $fatal(1, "arbiter grant without request");
          end
        end else begin
          if (grant != N'(1) << expected || int'(grant_index) != expected) begin
            $display("FAIL: %m: grant %b index %0d, expected %0d at cycle %0d", grant, grant_index,
                     expected, cycle);
            $fatal(1, "arbiter grant mismatch");
          end
          if (accept) begin
            pointer = (expected + 1) % N;
            arb_accepts[k]++;
          end
        end
      end

      if ($urandom_range(499) == 0) begin
        density = $urandom_range(100);
      end
      for (int i = 0; i < N; i++) begin
        req[i] <= ($urandom_range(99) < density);
      end
      accept <= ($urandom_range(99) < 70);
    end
  end

  // ==========================================================================
  // Rotators
  // ==========================================================================

  localparam int RotCount = 6;
  localparam int RotWords[RotCount] = '{16, 16, 16, 16, 6, 4};
  localparam int RotWordBits[RotCount] = '{64, 64, 64, 64, 8, 32};
  localparam int RotStages[RotCount] = '{0, 1, 2, 4, 2, 3};

  int rot_checked[RotCount];

  for (genvar k = 0; k < RotCount; k++) begin : g_rot
    tb_rotate_check #(
        .Words   (RotWords[k]),
        .WordBits(RotWordBits[k]),
        .Stages  (RotStages[k])
    ) u_check (
        .clk    (clk),
        .rst_n  (rst_n),
        .checked(rot_checked[k])
    );
  end

  // ==========================================================================
  // RAM wrappers
  // ==========================================================================

  // Sizes reach most macros of the catalogue when macros are built. The
  // one-port 128x64 and 256x32 and the 32x46 register file need a lower
  // depth limit, which tb_fl_common_macros sets.
  localparam int Ram1pCount = 7;
  localparam int Ram1pDepths[Ram1pCount] = '{64, 512, 256, 4000, 64, 300, 100};
  localparam int Ram1pWidths[Ram1pCount] = '{32, 64, 256, 39, 512, 32, 300};

  localparam int Ram2pCount = 10;
  localparam int Ram2pDepths[Ram2pCount] = '{32, 128, 200, 40, 64, 100, 2048, 4096, 1024, 64};
  localparam int Ram2pWidths[Ram2pCount] = '{46, 64, 64, 100, 140, 64, 64, 64, 64, 128};
  localparam bit Ram2pBanks[Ram2pCount] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 0};

  int ram1p_operations[Ram1pCount];
  int ram2p_operations[Ram2pCount];
  int ram2p_collisions[Ram2pCount];

  for (genvar k = 0; k < Ram1pCount; k++) begin : g_ram1p
    tb_ram_1p_check #(
        .Depth(Ram1pDepths[k]),
        .Width(Ram1pWidths[k])
    ) u_check (
        .clk       (clk),
        .operations(ram1p_operations[k])
    );
  end

  for (genvar k = 0; k < Ram2pCount; k++) begin : g_ram2p
    tb_ram_1r1w_check #(
        .Depth       (Ram2pDepths[k]),
        .Width       (Ram2pWidths[k]),
        .EvenOddBanks(Ram2pBanks[k])
    ) u_check (
        .clk       (clk),
        .operations(ram2p_operations[k]),
        .collisions(ram2p_collisions[k])
    );
  end

`ifdef FL_MACROS
  // Elaboration stops here if a wrapper did not build the expected macros
  initial begin
    $display(
        "macro widths: %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d",
        $bits(g_ram1p[1].u_check.u_dut.g_macros.g_row[1].g_col[0].g_256x256.u_macro.rd_out),
        $bits(g_ram1p[2].u_check.u_dut.g_macros.g_row[0].g_col[0].g_256x256.u_macro.rd_out),
        $bits(g_ram1p[3].u_check.u_dut.g_macros.g_row[1].g_col[0].g_2048x39.u_macro.rd_out),
        $bits(g_ram1p[4].u_check.u_dut.g_macros.g_row[0].g_col[1].g_64x256.u_macro.rd_out),
        $bits(g_ram1p[5].u_check.u_dut.g_macros.g_row[0].g_col[0].g_2048x39.u_macro.rd_out),
        $bits(g_ram2p[1].u_check.u_dut.g_regfiles.g_row[0].g_col[0].g_128x64.u_macro.rdata_out),
        $bits(g_ram2p[4].u_check.u_dut.g_regfiles.g_row[0].g_col[2].g_64x64.u_macro.rdata_out),
        $bits(g_ram2p[6].u_check.u_dut.g_regfiles.g_row[15].g_col[0].g_128x64.u_macro.rdata_out),
        $bits(
            g_ram2p[8].u_check.u_dut.g_banks.g_bank[1].u_bank.g_macros.g_row[7].g_col[0].g_64x256.u_macro.rd_out),
        $bits(g_ram2p[9].u_check.u_dut.g_regfiles.g_row[0].g_col[1].g_64x64.u_macro.rdata_out));
  end
`endif

  // ==========================================================================
  // Reset synchronizer
  // ==========================================================================

  logic async_rst_n = 1'b1;
  logic sync_rst_n;
  int   sync_releases = 0;

  fl_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (async_rst_n),
      .sync_rst_n(sync_rst_n)
  );

  // Releases land 2 ns before a rising edge, asserts anywhere between edges
  initial begin
    #1 async_rst_n = 1'b0;
    repeat (20) begin
      int edges;
      repeat ($urandom_range(20, 2)) @(posedge clk);
      #8;
      async_rst_n = 1'b1;
      edges = 0;
      while (!sync_rst_n && edges <= 2) begin
        @(posedge clk);
        #1;
        edges++;
      end
      if (edges != 2) begin
        $display("FAIL: reset released after %0d edges, expected 2", edges);
        $fatal(1, "reset synchronizer release");
      end
      sync_releases++;
      repeat ($urandom_range(20, 2)) @(posedge clk);
      repeat ($urandom_range(9, 1)) #1;
      async_rst_n = 1'b0;
      #0.1;
      if (sync_rst_n !== 1'b0) begin
        $display("FAIL: synchronized reset not asserted at once");
        $fatal(1, "reset synchronizer assert");
      end
    end
  end

  // ==========================================================================
  // CRC-32 and header check against the C references
  // ==========================================================================

  logic [ 31:0] crc32_in;
  logic [255:0] crc32_data;
  logic [ 31:0] crc32_out;
  logic [ 31:0] crc8_in;
  logic [  7:0] crc8_data;
  logic [ 31:0] crc8_out;
  logic [ 79:0] hcs_hdr;
  logic [ 15:0] hcs_out;

  fl_crc32 #(
      .Bytes(32)
  ) u_crc32 (
      .crc_in (crc32_in),
      .data   (crc32_data),
      .crc_out(crc32_out)
  );

  fl_crc32 #(
      .Bytes(1)
  ) u_crc8 (
      .crc_in (crc8_in),
      .data   (crc8_data),
      .crc_out(crc8_out)
  );

  fl_hcs16 u_hcs (
      .hdr(hcs_hdr),
      .hcs(hcs_out)
  );

  function automatic logic [255:0] pack_string(string text);
    logic [255:0] packed_bytes;
    packed_bytes = '0;
    for (int k = 0; k < text.len(); k++) begin
      packed_bytes[8*k+:8] = text[k];
    end
    return packed_bytes;
  endfunction

  task automatic check_crcs();
    string         digits;
    logic  [255:0] ten_digits;
    logic  [ 31:0] running;
    logic  [ 31:0] expected;

    // reference values of the standard check string
    digits = "123456789";
    if (tb_zlib_crc32(0, pack_string(digits), 9) != 32'hCBF4_3926) begin
      $display("FAIL: zlib CRC-32 check value wrong");
      $fatal(1, "zlib check");
    end
    if (tb_crc16_ccitt(pack_string(digits), 9) != 32'h29B1) begin
      $display("FAIL: C CRC-16 check value wrong");
      $fatal(1, "CRC-16 reference check");
    end
    if (tb_crc16_ccitt(pack_string("1234567890"), 10) != 32'h3218) begin
      $display("FAIL: C CRC-16 value of ten digits wrong");
      $fatal(1, "CRC-16 reference check");
    end

    // byte-wide instance over the check string
    running = 32'hFFFF_FFFF;
    for (int k = 0; k < digits.len(); k++) begin
      crc8_in   = running;
      crc8_data = digits[k];
      #1;
      running = crc8_out;
    end
    if (~running != 32'hCBF4_3926) begin
      $display("FAIL: CRC-32 of the check string %h", ~running);
      $fatal(1, "CRC-32 check value");
    end

    // header check of ten digits
    ten_digits = pack_string("1234567890");
    hcs_hdr    = ten_digits[79:0];
    #1;
    if (hcs_out != 16'h3218) begin
      $display("FAIL: header check of ten digits %h, expected 3218", hcs_out);
      $fatal(1, "header check value");
    end

    // random words and headers
    for (int trial = 0; trial < CrcTrials; trial++) begin
      crc32_in = $urandom;
      for (int k = 0; k < 8; k++) begin
        crc32_data[32*k+:32] = $urandom;
      end
      crc8_in   = $urandom;
      crc8_data = 8'($urandom);
      for (int k = 0; k < 3; k++) begin
        hcs_hdr[32*k+:32] = (k == 2) ? 32'($urandom & 32'hFFFF) : $urandom;
      end
      `FL_DIGEST({crc32_in, crc32_data, crc8_in, crc8_data, hcs_hdr})
      #1;
      expected = ~tb_zlib_crc32(~crc32_in, crc32_data, 32);
      if (crc32_out != expected) begin
        $display("FAIL: CRC-32 %h, zlib gives %h", crc32_out, expected);
        $fatal(1, "CRC-32 mismatch");
      end
      expected = ~tb_zlib_crc32(~crc8_in, {248'b0, crc8_data}, 1);
      if (crc8_out != expected) begin
        $display("FAIL: byte CRC-32 %h, zlib gives %h", crc8_out, expected);
        $fatal(1, "byte CRC-32 mismatch");
      end
      expected = tb_crc16_ccitt({176'b0, hcs_hdr}, 10);
      if (32'(hcs_out) != expected) begin
        $display("FAIL: header check %h, C model gives %h", hcs_out, expected);
        $fatal(1, "header check mismatch");
      end
    end
    combinational_done = 1'b1;
  endtask

  // ==========================================================================
  // Sequence: resets in mid-traffic, then the tally
  // ==========================================================================

  task automatic reset_for(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic require(bit condition, string what);
    if (!condition) begin
      $display("FAIL: %s", what);
      $fatal(1, what);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    process::self().srandom(seed);
    $display("tb_fl_common: seed %0d", seed);

    fork
      check_crcs();
    join_none

    reset_for(4);
    repeat (RunCycles / 3) @(posedge clk);
    reset_for($urandom_range(5, 1));
    repeat (RunCycles / 3) @(posedge clk);
    reset_for(1);
    repeat (RunCycles / 3) @(posedge clk);

    // every check must have seen traffic
    for (int k = 0; k < FifoCount; k++) begin
      require(fifo_transfers[k] > 1000, $sformatf("FIFO %0d moved %0d entries", k, fifo_transfers[k]
              ));
    end
    require(skid_transfers > 1000, "skid buffer moved too few entries");
    for (int k = 0; k < ArbCount; k++) begin
      require(arb_accepts[k] > 1000, $sformatf("arbiter %0d accepted %0d", k, arb_accepts[k]));
    end
    for (int k = 0; k < RotCount; k++) begin
      require(rot_checked[k] > 1000, $sformatf("rotator %0d checked %0d", k, rot_checked[k]));
    end
    for (int k = 0; k < Ram1pCount; k++) begin
      require(ram1p_operations[k] > 1000, $sformatf(
              "1P RAM %0d ran %0d operations", k, ram1p_operations[k]));
    end
    for (int k = 0; k < Ram2pCount; k++) begin
      require(ram2p_operations[k] > 1000, $sformatf(
              "1R1W RAM %0d ran %0d operations", k, ram2p_operations[k]));
      require(ram2p_collisions[k] > 0 || Ram2pBanks[k], $sformatf(
              "1R1W RAM %0d saw no read beside a write of one address", k));
    end
    require(sync_releases > 0, "reset synchronizer never released");
    require(combinational_done, "CRC checks did not finish");

    $display("transfers: fifo %p skid %0d", fifo_transfers, skid_transfers);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
  end

  for (genvar k = 0; k < ArbCount; k++) begin : g_arb_digest
    always @(posedge clk) begin
      `FL_DIGEST(g_arb[k].req)
      `FL_DIGEST(g_arb[k].accept)
    end
  end

endmodule
