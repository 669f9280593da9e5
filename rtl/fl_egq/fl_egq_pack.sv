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

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  seg_ctrl_t                 ctrl_q       [SegSlots];
  logic      [ SegSlotW-1:0] head_q;
  logic      [ SegSlotW-1:0] tail_q;
  logic      [   SegSlotW:0] count_q;
  logic      [   SegSlotW:0] visible_q;
  logic      [ SegSlotW-1:0] head_next;
  logic      [   SegSlotW:0] visible_next;

  logic      [          1:0] bank_write;
  logic      [          1:0] bank_read;
  logic      [BankAddrW-1:0] bank_waddr   [       2];
  logic      [BankAddrW-1:0] bank_raddr   [       2];
  seg_data_t [          1:0] bank_wdata;
  seg_data_t [          1:0] bank_rdata;

  logic      [          1:0] send;
  logic      [          1:0] offer;
  logic                      hold_q;
  logic      [          1:0] pushed_q;
  logic      [          1:0] hold_count_q;
  seg_ctrl_t [          1:0] pick_ctrl;
  seg_data_t [          1:0] pick_data;

  // ==========================================================================
  // Queue pointers
  // ==========================================================================

  // A segment written in one cycle is read in the next and offered in the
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

  // The ports are sampled when a beat is first offered, and an offered beat
  // is then held as it is until taken. A packet never leaves a gap. A packet
  // of one segment waits a cycle while assembly is still pushing, so a beat
  // carries two packets where it can.
  always_comb begin
    offer = '0;
    if (hold_q) begin
      offer = hold_count_q;
    end else if (visible_q != '0 && (!pick_ctrl[0].sop || tx_port_ready[pick_ctrl[0].port])) begin
      if (visible_q >= 2 && (!pick_ctrl[1].sop || tx_port_ready[pick_ctrl[1].port])) begin
        offer = 2'd2;
      end else if (pick_ctrl[0].eop && !(pick_ctrl[0].sop && pushed_q[1])) begin
        offer = 2'd1;
      end
    end
    tx_valid = offer != '0;
    send     = (tx_valid && tx_ready) ? offer : 2'd0;
  end

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      tx.seg[k] = '0;
      if (2'(k) < offer) begin
        tx.seg[k].valid     = 1'b1;
        tx.seg[k].sop       = pick_ctrl[k].sop;
        tx.seg[k].eop       = pick_ctrl[k].eop;
        tx.seg[k].empty     = pick_ctrl[k].empty;
        tx.seg[k].user.card = pick_ctrl[k].src;
        tx.seg[k].user.port = pick_ctrl[k].port;
        tx.seg[k].user.cls  = pick_ctrl[k].cls;
        tx.seg[k].data      = pick_data[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      hold_count_q <= '0;
      tx_events    <= '0;
      sent_valid   <= '0;
    end else begin
      hold_q       <= tx_valid && !tx_ready;
      hold_count_q <= offer;
      for (int k = 0; k < 2; k++) begin
        tx_events[k].valid <= tx_valid && tx_ready && tx.seg[k].valid && tx.seg[k].sop;
        tx_events[k].port  <= pick_ctrl[k].port;
        tx_events[k].cls   <= pick_ctrl[k].cls;
        tx_events[k].bytes <= pick_ctrl[k].len;
        sent_valid[k]      <= send > 2'(k);
      end
    end
  end

  // A start also carries the 20 bytes of preamble and gap the port spends
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      sent_port[k] <= pick_ctrl[k].port;
      sent_bytes[k] <= 7'(pick_ctrl[k].eop ? SegBytes - int'(pick_ctrl[k].empty) : SegBytes) +
          (pick_ctrl[k].sop ? 7'(WireOverhead) : 7'd0);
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
