// ============================================================================
// tb_fl_rx.sv : testbench of the line receive framing
// ============================================================================

module tb_fl_rx;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int MaxSegs = CFG.max_packet / SegBytes;
  localparam longint WatchdogCycles = 300000;

  // ==========================================================================
  // Clock, reset and failure
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic          in_valid;
  logic          in_ready;
  fl_line_beat_t in_beat;
  logic          out_valid;
  logic          out_ready;
  fl_rx_beat_t   out_beat;
  fl_rx_stat_t   stat;

  fl_rx #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in       (in_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out_beat),
      .stat     (stat)
  );

  // ==========================================================================
  // Segment stream
  // ==========================================================================

  typedef struct {
    bit       valid;
    bit       sop;
    bit       eop;
    int       bytes;
    fl_user_t user;
    byte      data[64];
  } seg_t;

  typedef struct {
    fl_user_t user;
    bit       err;
    byte      data[$];
  } packet_t;

  seg_t segs[$];

  function automatic fl_user_t random_user();
    fl_user_t user;
    user.card = 7'($urandom);
    user.port = 3'($urandom);
    user.cls  = 3'($urandom);
    return user;
  endfunction

  // A packet of len bytes; cut_after > 0 leaves it without its end
  function automatic void add_packet(int len, int cut_after = 0);
    fl_user_t user = random_user();
    int       count = (len + SegBytes - 1) / SegBytes;
    for (int k = 0; k < count; k++) begin
      seg_t seg;
      if (cut_after != 0 && k == cut_after) return;
      seg.valid = 1;
      seg.sop   = k == 0;
      seg.eop   = k == count - 1;
      seg.bytes = seg.eop ? len - k * SegBytes : SegBytes;
      seg.user  = (k == 0) ? user : random_user();
      foreach (seg.data[b]) seg.data[b] = byte'($urandom);
      segs.push_back(seg);
    end
  endfunction

  function automatic void add_stray(bit eop);
    seg_t seg;
    seg.valid = 1;
    seg.sop   = 0;
    seg.eop   = eop;
    seg.bytes = eop ? 1 + $urandom % SegBytes : SegBytes;
    seg.user  = random_user();
    foreach (seg.data[b]) seg.data[b] = byte'($urandom);
    segs.push_back(seg);
  endfunction

  function automatic void add_gap();
    seg_t seg;
    seg.valid = 0;
    segs.push_back(seg);
  endfunction

  // ==========================================================================
  // Reference model of the framing rules
  // ==========================================================================

  packet_t expected        [$];
  bit      model_open;
  bit      model_discard;
  int      model_segs;
  packet_t model_current;
  int      model_packets;
  int      model_malformed;
  int      model_truncated;

  function automatic void model_clear();
    model_open      = 0;
    model_discard   = 0;
    model_segs      = 0;
    model_packets   = 0;
    model_malformed = 0;
    model_truncated = 0;
  endfunction

  function automatic void model_segment(seg_t seg);
    if (!seg.valid) return;
    if (seg.sop) begin
      model_packets++;
      if (model_open) begin
        model_current.err = 1;
        expected.push_back(model_current);
        model_open = 0;
      end
      model_discard = 0;
      if (seg.eop && seg.bytes < CFG.min_packet) begin
        model_malformed++;
        return;
      end
      model_current.user = seg.user;
      model_current.err  = 0;
      model_current.data.delete();
      for (int b = 0; b < seg.bytes; b++) model_current.data.push_back(seg.data[b]);
      model_segs = 1;
      if (seg.eop) expected.push_back(model_current);
      else model_open = 1;
    end else if (model_open) begin
      model_segs++;
      for (int b = 0; b < seg.bytes; b++) model_current.data.push_back(seg.data[b]);
      if (seg.eop) begin
        expected.push_back(model_current);
        model_open = 0;
      end else if (model_segs >= MaxSegs) begin
        model_current.err = 1;
        expected.push_back(model_current);
        model_open    = 0;
        model_discard = 1;
        model_truncated++;
      end
    end else if (model_discard) begin
      if (seg.eop) model_discard = 0;
    end else begin
      model_malformed++;
    end
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  int idle_percent = 0;
  int ready_percent = 100;
  seg_t beat_segs[2];
  bit reset_pending = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        model_segment(beat_segs[0]);
        model_segment(beat_segs[1]);
      end
      if (!in_valid || in_ready) begin
        fl_line_beat_t beat;
        beat = '0;
        if (segs.size() != 0 && ($urandom % 100) >= idle_percent) begin
          for (int s = 0; s < 2; s++) begin
            beat_segs[s].valid = 0;
            if (segs.size() != 0) begin
              beat_segs[s]      = segs.pop_front();
              beat.seg[s].valid = beat_segs[s].valid;
              beat.seg[s].sop   = beat_segs[s].sop;
              beat.seg[s].eop   = beat_segs[s].eop;
              beat.seg[s].empty = 6'(SegBytes - beat_segs[s].bytes);
              beat.seg[s].user  = beat_segs[s].user;
              for (int b = 0; b < SegBytes; b++) begin
                beat.seg[s].data[8*b+:8] = beat_segs[s].data[b];
              end
              if (!beat_segs[s].valid) beat.seg[s] = '0;
            end
          end
          in_valid <= 1'b1;
          in_beat  <= beat;
        end else begin
          in_valid <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Output checker and statistics
  // ==========================================================================

  bit      out_open;
  packet_t got;
  int      packets_checked;
  int      stat_packets;
  int      stat_malformed;
  int      stat_truncated;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_ready <= 1'b0;
      out_open = 0;
    end else begin
      out_ready <= ($urandom % 100) < ready_percent;
      for (int s = 0; s < 2; s++) begin
        stat_packets += int'(stat.packet[s]);
        stat_malformed += int'(stat.malformed[s]);
        stat_truncated += int'(stat.truncated[s]);
      end
      if (out_valid && out_ready) begin
        if (!out_beat.seg[0].valid && out_beat.seg[1].valid) fail("output beat not packed");
        for (int s = 0; s < 2; s++) begin
          fl_rx_seg_t seg;
          seg = out_beat.seg[s];
          if (seg.valid) begin
            if (seg.bytes < 1 || seg.bytes > SegBytes) fail("byte count out of range");
            if (!seg.eop && seg.bytes != SegBytes) fail("short segment before the end");
            if (seg.err && !seg.eop) fail("error flag on a segment that is not the end");
            if (seg.sop) begin
              if (out_open) fail("start inside an open output packet");
              out_open = 1;
              got.user = seg.user;
              got.data.delete();
            end else if (!out_open) begin
              fail("segment outside a packet on the output");
            end
            for (int b = 0; b < seg.bytes; b++) got.data.push_back(byte'(seg.data[8*b+:8]));
            if (seg.eop) begin
              packet_t exp;
              got.err  = seg.err;
              out_open = 0;
              if (expected.size() == 0) fail("packet out that the model does not expect");
              exp = expected.pop_front();
              if (exp.user != got.user) fail("user field differs");
              if (exp.err != got.err) begin
                fail($sformatf("error flag %0b, expected %0b", got.err, exp.err));
              end
              if (exp.data.size() != got.data.size()) begin
                fail($sformatf("packet of %0d bytes, expected %0d", got.data.size(), exp.data.size()
                     ));
              end
              foreach (exp.data[b]) begin
                if (exp.data[b] != got.data[b]) fail($sformatf("byte %0d differs", b));
              end
              packets_checked++;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    segs.delete();
    expected.delete();
    model_clear();
    stat_packets   = 0;
    stat_malformed = 0;
    stat_truncated = 0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic drain(string where);
    int waited = 0;
    while (segs.size() != 0 || in_valid || expected.size() != 0) begin
      @(posedge clk);
      if (++waited > 100000) begin
        fail($sformatf("%s: %0d packets never came out", where, expected.size()));
      end
    end
    repeat (10) @(posedge clk);
    if (model_open) begin
      // the open packet is still held back; close it with a start to flush it
      add_packet(64);
      waited = 0;
      while (segs.size() != 0 || in_valid || expected.size() != 0) begin
        @(posedge clk);
        if (++waited > 1000) fail($sformatf("%s: held segment not released", where));
      end
      repeat (10) @(posedge clk);
    end
    if (stat_packets != model_packets || stat_malformed != model_malformed ||
        stat_truncated != model_truncated) begin
      fail($sformatf(
           "%s: counts %0d/%0d/%0d, expected %0d/%0d/%0d",
           where,
           stat_packets,
           stat_malformed,
           stat_truncated,
           model_packets,
           model_malformed,
           model_truncated
           ));
    end
  endtask

  task automatic random_mix(int count);
    for (int i = 0; i < count; i++) begin
      int kind = $urandom % 100;
      if (kind < 50) add_packet(64 + $urandom % 200);
      else if (kind < 62) add_packet(64);
      else if (kind < 72) add_packet(1 + $urandom % 63);
      else if (kind < 80) add_packet(200 + $urandom % 2000);
      else if (kind < 84) add_packet(65 + $urandom % 700, 1 + $urandom % 3);
      else if (kind < 90) add_stray($urandom % 2);
      else if (kind < 95) add_gap();
      else if (kind < 98) add_packet(9000 + $urandom % 400);
      else add_packet(9216 + 64 * ($urandom % 4) + $urandom % 64);
    end
  endtask

  initial begin
    longint start;
    int     accepted;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    in_valid  = 1'b0;
    in_beat   = '0;
    out_ready = 1'b0;
    apply_reset(5);

    // runts, oversize and the exact limit
    add_packet(63);
    add_packet(1);
    add_packet(64);
    add_packet(9216);
    add_packet(9217);
    add_packet(9280);
    add_packet(20000);
    add_packet(65);
    drain("limits");

    // sop inside a packet, in either segment, and stray segments
    add_packet(300, 2);
    add_packet(128, 1);
    add_packet(64);
    add_gap();
    add_packet(500, 3);
    add_packet(100);
    add_stray(0);
    add_stray(1);
    add_gap();
    add_stray(1);
    add_packet(64);
    add_packet(200, 1);
    add_packet(1 + $urandom % 63);
    add_packet(64);
    drain("framing errors");

    // 64-byte packets back to back, two starts a beat, no backpressure
    ready_percent = 100;
    idle_percent  = 0;
    repeat (4000) add_packet(64);
    start    = cycle;
    accepted = 0;
    while (segs.size() != 0) begin
      @(posedge clk);
      if (in_valid && in_ready) accepted++;
      else if (in_valid) fail("line pushed back at full rate with the output ready");
    end
    $display("64-byte run: %0d beats in %0d cycles", accepted, cycle - start);
    drain("full rate");

    // random mix with backpressure and idle cycles
    ready_percent = 60;
    idle_percent  = 20;
    random_mix(3000);
    drain("random mix");

    // reset in mid-traffic, then a beat in the first cycle after it
    random_mix(2000);
    repeat (500) @(posedge clk);
    idle_percent = 0;
    apply_reset(3);
    add_packet(64);
    add_packet(70);
    @(posedge clk);
    #1 if (!in_valid || !in_ready) fail("no transfer in the first cycle after reset");
    idle_percent = 20;
    random_mix(1500);
    drain("after reset");

    $display("%0d packets checked", packets_checked);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(in_valid)
    `FL_DIGEST(in_beat)
    `FL_DIGEST(out_ready)
  end

endmodule
