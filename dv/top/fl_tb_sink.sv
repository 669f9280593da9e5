// ============================================================================
// fl_tb_sink.sv : egress ports drained at their configured rates
// ============================================================================

module fl_tb_sink #(
  parameter int FIC = 0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  line_tx_valid,
  output logic                  line_tx_ready,
  input  fl_pkg::fl_line_beat_t line_tx,
  output logic [7:0]            tx_port_ready
);

  import fl_tb_pkg::*;

  localparam int Ports = 8;
  localparam int SegBytes = 64;
  localparam int Overhead = 20;
  localparam real BucketCap = 9236.0;

  // ==========================================================================
  // State
  // ==========================================================================

  real          bucket      [Ports];
  real          rate        [Ports];
  byte unsigned pkt_bytes   [$];
  bit           pkt_open;
  int           pkt_port;
  int           pkt_src;
  int           pkt_cls;
  longint       pkt_start;

  longint       window_bits [Ports];
  longint       window_src  [Ports][128];
  int           tx_packets  [Ports];
  longint       tx_bytes    [Ports];
  int           delivered;

  // ==========================================================================
  // Packet end
  // ==========================================================================

  function automatic void deliver();
    byte unsigned data[9216];
    int           len = pkt_bytes.size();
    foreach (pkt_bytes[i]) if (i < 9216) data[i] = pkt_bytes[i];
    if (len < 64 || len > 9216)
      fl_tb_cfg::fail($sformatf("FIC %0d port %0d: %0d-byte packet on line transmit", FIC, pkt_port, len));
    void'(fl_model_deliver(FIC, pkt_port, pkt_src, pkt_cls, len, data, fl_tb_cfg::now));
    fl_tb_removal::left(FIC, pkt_src, pkt_port, pkt_cls, int'({data[3], data[2], data[1], data[0]}), pkt_start);
    fl_tb_removal::ended(FIC, pkt_port, pkt_cls);
    if (fl_tb_cfg::test == "strict_wait" && pkt_cls >= 6)
      fl_tb_strict::arrive(pkt_src, pkt_cls, int'({data[3], data[2], data[1], data[0]}));
    tx_packets[pkt_port]++;
    tx_bytes[pkt_port] += len;
    fl_tb_cfg::class_out[FIC][pkt_cls]++;
    if (fl_tb_cfg::first_at[FIC][pkt_src] < 0) fl_tb_cfg::first_at[FIC][pkt_src] = fl_tb_cfg::now;
    fl_tb_cfg::words_out[FIC] += 1 + (len + 7) / 8;
    delivered++;
    if (fl_tb_cfg::now < fl_tb_cfg::window_start) fl_tb_cfg::sent_early[FIC][pkt_port] += len + Overhead;
    if (fl_tb_cfg::now >= fl_tb_cfg::window_start && fl_tb_cfg::now < fl_tb_cfg::window_end) begin
      window_bits[pkt_port] += 8 * (len + Overhead);
      window_src[pkt_port][pkt_src] += len + Overhead;
    end
    pkt_bytes.delete();
    pkt_open = 1'b0;
  endfunction

  // ==========================================================================
  // Segment checks
  // ==========================================================================

  task automatic take_beat(fl_pkg::fl_line_beat_t beat);
    for (int s = 0; s < 2; s++) begin
      fl_pkg::fl_seg_t seg = beat.seg[s];
      int              count;
      if (!seg.valid) begin
        if (pkt_open) fl_tb_cfg::fail($sformatf("FIC %0d: empty segment %0d inside a packet", FIC, s));
        continue;
      end
      if (seg.sop) begin
        if (pkt_open) fl_tb_cfg::fail($sformatf("FIC %0d: packet start inside an open packet", FIC));
        pkt_open = 1'b1;
        pkt_port = int'(seg.user.port);
        pkt_src  = int'(seg.user.card);
        pkt_cls  = int'(seg.user.cls);
        pkt_start = fl_tb_cfg::now;
        pkt_bytes.delete();
        if (!tx_port_ready[pkt_port])
          fl_tb_cfg::fail($sformatf("FIC %0d: packet started on port %0d while tx_port_ready was low", FIC,
                                    pkt_port));
        bucket[pkt_port] -= real'(Overhead);
      end else if (!pkt_open) begin
        fl_tb_cfg::fail($sformatf("FIC %0d: segment %0d outside a packet", FIC, s));
        continue;
      end
      count = seg.eop ? SegBytes - int'(seg.empty) : SegBytes;
      if (!seg.eop && seg.empty != 0) fl_tb_cfg::fail($sformatf("FIC %0d: empty bytes before the end", FIC));
      for (int b = 0; b < count; b++) pkt_bytes.push_back(seg.data[8*b+:8]);
      bucket[pkt_port] -= real'(count);
      if (pkt_bytes.size() > 9216) begin
        fl_tb_cfg::fail($sformatf("FIC %0d port %0d: packet runs past 9,216 bytes", FIC, pkt_port));
        pkt_bytes.delete();
        pkt_open = 1'b0;
      end
      if (seg.eop && pkt_open) deliver();
    end
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_open = 1'b0;
      pkt_bytes.delete();
      line_tx_ready <= 1'b1;
    end else begin
      if (line_tx_valid && line_tx_ready) take_beat(line_tx);
      else if (pkt_open && !line_tx_valid) fl_tb_cfg::fail($sformatf("FIC %0d: gap inside a packet on line transmit", FIC));
      for (int p = 0; p < Ports; p++) fl_tb_removal::sample(FIC, p, !line_tx_valid && line_tx_ready && tx_port_ready[p]);
      line_tx_ready <= !(fl_tb_cfg::tx_stall > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::tx_stall);
    end
  end

  always @(posedge clk) begin
    for (int p = 0; p < Ports; p++) begin
      rate[p] = real'(fl_tb_cfg::port_rate) / 65536.0;
      bucket[p] += rate[p];
      if (bucket[p] > BucketCap) bucket[p] = BucketCap;
    end
  end

  // Ready follows the buckets after this cycle's debits
  always @(negedge clk) begin
    for (int p = 0; p < Ports; p++)
      tx_port_ready[p] <= bucket[p] >= 0.0 && !(p == fl_tb_cfg::hold_port && fl_tb_cfg::hold_release == 0);
  end

  initial begin
    pkt_open  = 1'b0;
    delivered = 0;

    for (int p = 0; p < Ports; p++) begin
      bucket[p]      = 0.0;
      rate[p]        = real'(fl_tb_cfg::port_rate) / 65536.0;
      window_bits[p] = 0;
      tx_packets[p]  = 0;
      tx_bytes[p]    = 0;
      for (int c = 0; c < 128; c++) window_src[p][c] = 0;
    end
    tx_port_ready = '0;
  end

endmodule
