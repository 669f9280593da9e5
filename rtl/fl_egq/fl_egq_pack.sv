// ============================================================================
// fl_egq_pack.sv : segment queue and transmit beat packing
// ============================================================================

module fl_egq_pack #(
    parameter type seg_t = logic,
    parameter type tx_t  = fl_pkg::fl_line_beat_t
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // segments from assembly, up to two a cycle
    input  logic                 [                 1:0]      push_count,
    input  seg_t                 [                 1:0]      push_seg,
    output logic                                             room,
    // line transmit
    output logic                                             tx_valid,
    input  logic                                             tx_ready,
    output tx_t                                              tx,
    input  logic                 [fl_pkg::NumPorts-1:0]      tx_port_ready,
    output fl_pkg::fl_tx_event_t [                 1:0]      tx_events,
    // line bytes sent per segment lane, a cycle late
    output logic                 [                 1:0]      sent_valid,
    output fl_pkg::port_t        [                 1:0]      sent_port,
    output logic                 [                 1:0][6:0] sent_bytes
);

  import fl_pkg::*;

  localparam int SegSlots = 8;
  localparam int SegSlotW = 3;
  localparam int BankDepth = SegSlots / 2;
  localparam int BankAddrW = SegSlotW - 1;
  localparam int WireOverhead = 20;

  typedef logic [SegBits-1:0] seg_data_t;

  typedef struct packed {
    logic       sop;
    logic       eop;
    logic [5:0] empty;
    port_t      port;
    class_t     cls;
    card_t      src;
    len_t       len;
  } seg_ctrl_t;

  // Packet lengths and ports of a staged beat, beside the beat itself
  typedef struct packed {
    len_t [1:0]          len;
    logic [NumPorts-1:0] ports;
  } beat_side_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  seg_ctrl_t                  ctrl_q       [SegSlots];
  logic       [ SegSlotW-1:0] head_q;
  logic       [ SegSlotW-1:0] tail_q;
  logic       [   SegSlotW:0] count_q;
  logic       [   SegSlotW:0] visible_q;
  logic       [ SegSlotW-1:0] head_next;
  logic       [   SegSlotW:0] visible_next;

  logic       [          1:0] bank_write;
  logic       [          1:0] bank_read;
  logic       [BankAddrW-1:0] bank_waddr   [       2];
  logic       [BankAddrW-1:0] bank_raddr   [       2];
  seg_data_t  [          1:0] bank_wdata;
  seg_data_t  [          1:0] bank_rdata;

  logic       [          1:0] send;
  logic       [          1:0] offer;
  logic       [          1:0] pushed_q;
  seg_ctrl_t  [          1:0] pick_ctrl;
  seg_data_t  [          1:0] pick_data;
  logic       [ NumPorts-1:0] start_ok;
  logic       [          1:0] pick_ok;

  logic                       stage_ready;
  logic                       stage_push;
  tx_t                        stage_beat;
  beat_side_t                 stage_side;
  logic                       out_valid_q;
  tx_t                        out_beat_q;
  beat_side_t                 out_side_q;
  logic                       skid_valid_q;
  tx_t                        skid_beat_q;
  beat_side_t                 skid_side_q;
  logic                       out_load;
  logic                       taken;

  // ==========================================================================
  // Queue pointers
  // ==========================================================================

  // A segment written in one cycle is read in the next and staged in the
  // one after, so only the segments stored before the last edge are visible
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      visible_q <= '0;
      pushed_q  <= '0;
    end else begin
      tail_q    <= tail_q + SegSlotW'(push_count);
      head_q    <= head_next;
      count_q   <= count_q + (SegSlotW + 1)'(push_count) - (SegSlotW + 1)'(send);
      visible_q <= visible_next;
      pushed_q  <= {pushed_q[0], push_count != '0};
    end
  end

  assign head_next    = head_q + SegSlotW'(send);
  assign visible_next = count_q - (SegSlotW + 1)'(send);
  assign room         = count_q <= (SegSlotW + 1)'(SegSlots - 2);

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (2'(k) < push_count) begin
        ctrl_q[tail_q+SegSlotW'(k)] <= '{
            sop: push_seg[k].sop,
            eop: push_seg[k].eop,
            empty: push_seg[k].empty,
            port: push_seg[k].port,
            cls: push_seg[k].cls,
            src: push_seg[k].src,
            len: push_seg[k].len
        };
      end
    end
  end

  // ==========================================================================
  // Data banks by slot parity
  // ==========================================================================

  // Two pushes and two reads a cycle always fall in different banks, as
  // both pairs are neighbouring slots
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic write_lane;
      logic read_lane;
      write_lane    = tail_q[0] != 1'(b);
      read_lane     = head_next[0] != 1'(b);
      bank_write[b] = 2'(write_lane) < push_count;
      bank_waddr[b] = BankAddrW'((tail_q + SegSlotW'(write_lane)) >> 1);
      bank_wdata[b] = push_seg[write_lane].data;
      bank_read[b]  = (SegSlotW + 1)'(read_lane) < visible_next;
      bank_raddr[b] = BankAddrW'((head_next + SegSlotW'(read_lane)) >> 1);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    fl_ram_1r1w #(
        .Depth(BankDepth),
        .Width(SegBits)
    ) u_data (
        .clk  (clk),
        .we   (bank_write[b]),
        .waddr(bank_waddr[b]),
        .wdata(bank_wdata[b]),
        .re   (bank_read[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_rdata[b])
    );
  end

  // ==========================================================================
  // Packing
  // ==========================================================================

  always_comb begin
    pick_ctrl[0] = ctrl_q[head_q];
    pick_ctrl[1] = ctrl_q[head_q+1'b1];
    pick_data[0] = bank_rdata[head_q[0]];
    pick_data[1] = bank_rdata[!head_q[0]];
  end

  // The ports are sampled as a beat enters the output stage. A start waits
  // while the beat on the line holds bytes of its port, because those bytes
  // are not yet counted in the port's ready when the line takes them.
  always_comb begin
    start_ok = tx_port_ready & ~(out_valid_q ? out_side_q.ports : '0);
    for (int k = 0; k < 2; k++) begin
      pick_ok[k] = !pick_ctrl[k].sop || start_ok[pick_ctrl[k].port];
    end
  end

  // A packet never leaves a gap. A packet of one segment waits a cycle while
  // assembly is still pushing, so a beat carries two packets where it can.
  always_comb begin
    offer = '0;
    if (stage_ready && visible_q != '0 && pick_ok[0]) begin
      if (visible_q >= 2 && pick_ok[1]) begin
        offer = 2'd2;
      end else if (pick_ctrl[0].eop && !(pick_ctrl[0].sop && pushed_q[1])) begin
        offer = 2'd1;
      end
    end
    stage_push = offer != '0;
    send       = offer;
  end

  // Only the valid and delimiter flags wait for the offer. The other fields
  // of a segment that is not valid keep what was read, so the offer does not
  // fan out to every bit of the beat.
  always_comb begin
    stage_side.ports = '0;
    for (int k = 0; k < 2; k++) begin
      logic valid;
      valid                       = 2'(k) < offer;
      stage_beat.seg[k].valid     = valid;
      stage_beat.seg[k].sop       = valid && pick_ctrl[k].sop;
      stage_beat.seg[k].eop       = valid && pick_ctrl[k].eop;
      stage_beat.seg[k].empty     = pick_ctrl[k].empty;
      stage_beat.seg[k].user.card = pick_ctrl[k].src;
      stage_beat.seg[k].user.port = pick_ctrl[k].port;
      stage_beat.seg[k].user.cls  = pick_ctrl[k].cls;
      stage_beat.seg[k].data      = pick_data[k];
      stage_side.len[k]           = pick_ctrl[k].len;
      if (valid) begin
        stage_side.ports[pick_ctrl[k].port] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Output stage with one skid entry
  // ==========================================================================

  // The stage takes a beat whenever the skid entry is free, so the packing
  // logic never sees the line's ready
  assign stage_ready = !skid_valid_q;
  assign taken       = out_valid_q && tx_ready;
  assign out_load    = !out_valid_q || tx_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || stage_push;
      end
      if (out_load) begin
        skid_valid_q <= 1'b0;
      end else if (stage_push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_beat_q <= skid_valid_q ? skid_beat_q : stage_beat;
      out_side_q <= skid_valid_q ? skid_side_q : stage_side;
    end
    if (!out_load && stage_push) begin
      skid_beat_q <= stage_beat;
      skid_side_q <= stage_side;
    end
  end

  assign tx_valid = out_valid_q;
  assign tx       = out_beat_q;

  // ==========================================================================
  // Sent events
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_events  <= '0;
      sent_valid <= '0;
    end else begin
      for (int k = 0; k < 2; k++) begin
        tx_events[k].valid <= taken && out_beat_q.seg[k].valid && out_beat_q.seg[k].sop;
        tx_events[k].port  <= out_beat_q.seg[k].user.port;
        tx_events[k].cls   <= out_beat_q.seg[k].user.cls;
        tx_events[k].bytes <= out_side_q.len[k];
        sent_valid[k]      <= taken && out_beat_q.seg[k].valid;
      end
    end
  end

  // A start also carries the 20 bytes of preamble and gap the port spends
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      sent_port[k] <= out_beat_q.seg[k].user.port;
      sent_bytes[k] <= 7'(out_beat_q.seg[k].eop ? SegBytes - int'(out_beat_q.seg[k].empty) :
          SegBytes) + (out_beat_q.seg[k].sop ? 7'(WireOverhead) : 7'd0);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx
  ))
  else $error("transmit beat changed while waiting");

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) stage_push |-> !skid_valid_q)
  else $error("beat staged with the skid entry full");

  a_skid_behind_held :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q)
  else $error("skid entry full with nothing on the line");

  a_skid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      skid_valid_q && !tx_ready |=> skid_valid_q && $stable(
      skid_beat_q
  ))
  else $error("skid beat changed while waiting");

  for (genvar k = 0; k < 2; k++) begin : g_start_check
    a_start_port_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_push && stage_beat.seg[k].valid && stage_beat.seg[k].sop |->
        tx_port_ready[stage_beat.seg[k].user.port] &&
        !(out_valid_q && out_side_q.ports[stage_beat.seg[k].user.port]))
    else $error("packet start staged for a port not ready or still on the line");
  end

  a_beat_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid |-> tx.seg[0].valid && (tx.seg[1].valid || tx.seg[0].eop))
  else $error("transmit beat with an empty first segment or a gap");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= (SegSlotW + 1)'(SegSlots))
  else $error("segment queue overflow");

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_count != '0 |-> room)
  else $error("segments pushed without room");

  a_visible_stored :
  assert property (@(posedge clk) disable iff (!rst_n) visible_q <= count_q)
  else $error("more segments visible than stored");
`endif

endmodule
