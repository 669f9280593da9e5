// ============================================================================
// fl_rx.sv : line receive framing checks
// ============================================================================

module fl_rx #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type in_t = fl_pkg::fl_line_beat_t,
    parameter type out_t = fl_pkg::fl_rx_beat_t
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    output logic                in_ready,
    input  in_t                 in,
    output logic                out_valid,
    input  logic                out_ready,
    output out_t                out,
    output fl_pkg::fl_rx_stat_t stat
);

  import fl_pkg::*;

  localparam int Segs = 2;
  localparam int Slots = Segs + 1;
  localparam int SegCountW = 8;
  localparam int MaxSegs = (CFG.max_packet + SegBytes - 1) / SegBytes;
  localparam int BytesW = 7;

  // ==========================================================================
  // Input skid buffer
  // ==========================================================================

  logic beat_valid;
  logic beat_ready;
  in_t  beat;

  fl_skid #(
      .T(in_t)
  ) u_in_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  // ==========================================================================
  // Framing state
  // ==========================================================================

  // The newest segment of an open packet is kept back in held_q until the
  // next segment arrives, so a sop inside the packet can still mark it as
  // the errored end.
  logic                        open_q;
  logic                        discard_q;
  logic        [SegCountW-1:0] seg_count_q;
  fl_rx_seg_t                  held_q;
  logic                        out_valid_q;
  out_t                        out_q;
  fl_rx_stat_t                 stat_q;

  logic                        step;
  logic                        open_d;
  logic                        discard_d;
  logic        [SegCountW-1:0] seg_count_d;
  fl_rx_seg_t                  held_d;
  out_t                        out_d;
  logic                        out_valid_d;
  fl_rx_stat_t                 stat_d;

  fl_rx_seg_t                  slot        [Slots];
  fl_rx_seg_t                  seg_in;
  logic        [   BytesW-1:0] seg_bytes;
  logic        [          1:0] newest;
  int                          slots_used;
  int                          emit_count;
  logic                        keep_newest;

  assign step       = !out_valid_q || out_ready;
  assign beat_ready = step;

  // ==========================================================================
  // Segment classification
  // ==========================================================================

  always_comb begin
    open_d      = open_q;
    discard_d   = discard_q;
    seg_count_d = seg_count_q;
    stat_d      = '0;
    newest      = 2'd0;
    seg_in      = '0;
    seg_bytes   = '0;

    // slot 0 is the segment held back from earlier beats
    slot[0]     = held_q;
    for (int s = 1; s < Slots; s++) begin
      slot[s] = '0;
    end

    for (int i = 0; i < Segs; i++) begin
      if (beat_valid && beat.seg[i].valid) begin
        seg_bytes    = 7'(SegBytes) - {1'b0, beat.seg[i].empty};
        seg_in       = '0;
        seg_in.valid = 1'b1;
        seg_in.data  = beat.seg[i].data;
        seg_in.user  = beat.seg[i].user;
        seg_in.bytes = beat.seg[i].eop ? seg_bytes : 7'(SegBytes);

        if (beat.seg[i].sop) begin
          stat_d.packet[i] = 1'b1;
          discard_d        = 1'b0;

          // sop inside a packet ends the open one as errored
          if (open_d) begin
            slot[newest].eop = 1'b1;
            slot[newest].err = 1'b1;
            open_d           = 1'b0;
          end

          if (beat.seg[i].eop && (int'(seg_bytes) < int'(CFG.min_packet))) begin
            stat_d.malformed[i] = 1'b1;
          end else begin
            seg_in.sop  = 1'b1;
            seg_in.eop  = beat.seg[i].eop;
            slot[i+1]   = seg_in;
            newest      = 2'(i + 1);
            open_d      = !beat.seg[i].eop;
            seg_count_d = SegCountW'(1);
          end
        end else if (open_d) begin
          seg_count_d = seg_count_d + SegCountW'(1);
          slot[i+1]   = seg_in;
          newest      = 2'(i + 1);
          if (beat.seg[i].eop) begin
            slot[i+1].eop = 1'b1;
            open_d        = 1'b0;
          end else if (int'(seg_count_d) >= MaxSegs) begin
            // cut at the size limit, the rest of the packet is discarded
            slot[i+1].eop       = 1'b1;
            slot[i+1].err       = 1'b1;
            open_d              = 1'b0;
            discard_d           = 1'b1;
            stat_d.truncated[i] = 1'b1;
          end
        end else if (discard_d) begin
          if (beat.seg[i].eop) begin
            discard_d = 1'b0;
          end
        end else begin
          stat_d.malformed[i] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Output packing
  // ==========================================================================

  always_comb begin
    slots_used = 0;
    for (int s = 0; s < Slots; s++) begin
      slots_used += int'(slot[s].valid);
    end

    // Keep the newest segment while its packet is open, or when three are due
    keep_newest = open_d || (slots_used == Slots);
    emit_count  = keep_newest ? slots_used - 1 : slots_used;

    out_d       = '0;
    held_d      = '0;
    begin
      int placed;
      placed = 0;
      for (int s = 0; s < Slots; s++) begin
        if (slot[s].valid) begin
          if (placed < emit_count) begin
            out_d.seg[placed[0]] = slot[s];
          end else begin
            held_d = slot[s];
          end
          placed++;
        end
      end
    end
    out_valid_d = emit_count != 0;
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      discard_q   <= 1'b0;
      seg_count_q <= '0;
      held_q      <= '0;
      out_valid_q <= 1'b0;
      stat_q      <= '0;
    end else begin
      stat_q <= '0;
      if (step) begin
        open_q      <= open_d;
        discard_q   <= discard_d;
        seg_count_q <= seg_count_d;
        held_q      <= held_d;
        out_valid_q <= out_valid_d;
        if (beat_valid) begin
          stat_q <= stat_d;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      out_q <= out_d;
    end
  end

  assign out_valid = out_valid_q;
  assign out       = out_q;
  assign stat      = stat_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [1:0] starts;
  assign starts = {out_q.seg[1].valid && out_q.seg[1].sop, out_q.seg[0].valid && out_q.seg[0].sop};

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out
  ))
  else $error("output beat dropped or changed before it was taken");

  a_out_packed :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out.seg[0].valid)
  else $error("output beat with an empty first segment");

  a_bytes_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (!out.seg[0].valid || (out.seg[0].bytes >= BytesW'(1) &&
                                           out.seg[0].bytes <= BytesW'(SegBytes))) &&
                    (!out.seg[1].valid || (out.seg[1].bytes >= BytesW'(1) &&
                                           out.seg[1].bytes <= BytesW'(SegBytes))))
  else $error("segment byte count out of range");

  a_full_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (!out.seg[0].valid || out.seg[0].eop || out.seg[0].bytes == BytesW'(SegBytes)) &&
                    (!out.seg[1].valid || out.seg[1].eop || out.seg[1].bytes == BytesW'(SegBytes)))
  else $error("segment before the end of a packet is not full");

  a_held_is_newest :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> held_q.valid && !held_q.eop)
  else $error("open packet without its newest segment held");

  a_no_discard_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) !(open_q && discard_q))
  else $error("discarding and open at once");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) open_q |-> int'(seg_count_q) < MaxSegs)
  else $error("open packet past the segment limit");

  a_two_starts :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $countones(starts) <= 2)
  else $error("more than two starts in a beat");
`endif

endmodule
