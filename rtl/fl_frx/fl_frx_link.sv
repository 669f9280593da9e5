// =============================================================================
// fl_frx_link.sv  Link delineation, cell assembly and CRC check
// =============================================================================

module fl_frx_link #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type cell_t = fl_pkg::fl_cell_t,
    parameter int Depth = 2
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  fl_pkg::card_t                        card_id,
    input  logic                                 link_up,
    input  logic                                 rx_valid,
    input  logic          [fl_pkg::LinkBits-1:0] rx_data,
    output logic                                 link_fc,
    output logic                                 out_valid,
    input  logic                                 out_ready,
    output cell_t                                out_cell,
    output logic                                 crc_drop,
    output logic                                 sync_lost
);

  import fl_pkg::*;

  localparam int LastBeat = BeatsPerCell - 1;
  localparam int TailBits = LinkBits - 8 * CrcBytes;
  localparam int CheckedBits = 8 * (HeaderBytes - 2);
  localparam logic [31:0] CrcSeed = 32'hFFFF_FFFF;

  // Delineation thresholds: correct headers needed in PRESYNC, and
  // consecutive incorrect headers that end SYNC
  localparam int SyncConfirm = 6;
  localparam int SyncLoss = 7;

  typedef enum logic [1:0] {
    HUNT    = 2'd0,
    PRESYNC = 2'd1,
    SYNC    = 2'd2
  } delin_e;

  typedef logic [$clog2(BeatsPerCell)-1:0] beat_t;
  typedef logic [2:0] tally_t;

  logic                                beat_valid_q;
  logic   [LinkBits-1:0]               beat_q;
  logic                                up_q;

  delin_e                              state_q;
  beat_t                               index_q;
  tally_t                              tally_q;
  logic                                accept_q;
  logic   [        31:0]               crc_q;
  logic   [LastBeat-1:0][LinkBits-1:0] assembly_q;
  logic                                fc_q;
  logic                                crc_drop_q;
  logic                                sync_lost_q;

  logic                                header_slot;
  logic   [        15:0]               hcs;
  logic                                hcs_ok;
  logic   [        31:0]               crc_base;
  logic   [        31:0]               crc_full;
  logic   [        31:0]               crc_tail;
  logic                                last_beat;
  logic                                crc_ok;
  logic                                check_q;
  logic                                crc_ok_q;
  logic   [TailBits-1:0]               tail_q;
  cell_t                               assembled;
  logic                                good_cell;
  logic                                keep_cell;
  logic                                queue_ready;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------

  // The link state is registered with the beat, so a cell whose last beat
  // was taken before link_up fell is still checked and queued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
      up_q         <= 1'b0;
    end else begin
      beat_valid_q <= rx_valid && link_up;
      up_q         <= link_up;
    end
  end

  always_ff @(posedge clk) begin
    if (rx_valid) begin
      beat_q <= rx_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Header check and CRC-32
  // ---------------------------------------------------------------------------

  fl_hcs16 u_hcs (
      .hdr(beat_q[CheckedBits-1:0]),
      .hcs(hcs)
  );

  assign hcs_ok      = hcs == beat_q[HeaderBits-1-:16];
  assign header_slot = (state_q == HUNT) || (index_q == '0);
  assign last_beat   = (state_q != HUNT) && (index_q == beat_t'(LastBeat));
  assign crc_base    = header_slot ? CrcSeed : crc_q;

  fl_crc32 #(
      .Bytes(LinkBits / 8)
  ) u_crc_beat (
      .crc_in (crc_base),
      .data   (beat_q),
      .crc_out(crc_full)
  );

  fl_crc32 #(
      .Bytes(TailBits / 8)
  ) u_crc_tail (
      .crc_in (crc_q),
      .data   (beat_q[TailBits-1:0]),
      .crc_out(crc_tail)
  );

  assign crc_ok = ~crc_tail == beat_q[LinkBits-1:TailBits];

  // ---------------------------------------------------------------------------
  // Delineation
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= HUNT;
      index_q     <= '0;
      tally_q     <= '0;
      accept_q    <= 1'b0;
      crc_q       <= '0;
      sync_lost_q <= 1'b0;
    end else begin
      sync_lost_q <= 1'b0;
      if (!up_q) begin
        state_q     <= HUNT;
        index_q     <= '0;
        tally_q     <= '0;
        accept_q    <= 1'b0;
        sync_lost_q <= state_q == SYNC;
      end else if (beat_valid_q) begin
        crc_q   <= crc_full;
        index_q <= index_q + beat_t'(1);
        unique case (state_q)
          HUNT: begin
            tally_q  <= '0;
            accept_q <= 1'b0;
            if (hcs_ok) begin
              state_q <= PRESYNC;
              index_q <= beat_t'(1);
            end else begin
              index_q <= '0;
            end
          end
          PRESYNC: begin
            if (header_slot) begin
              if (!hcs_ok) begin
                state_q <= HUNT;
                index_q <= '0;
              end else if (tally_q == tally_t'(SyncConfirm - 1)) begin
                state_q  <= SYNC;
                tally_q  <= '0;
                accept_q <= 1'b1;
              end else begin
                tally_q <= tally_q + tally_t'(1);
              end
            end
          end
          SYNC: begin
            if (header_slot) begin
              accept_q <= hcs_ok;
              if (hcs_ok) begin
                tally_q <= '0;
              end else if (tally_q == tally_t'(SyncLoss - 1)) begin
                state_q     <= HUNT;
                index_q     <= '0;
                tally_q     <= '0;
                sync_lost_q <= 1'b1;
              end else begin
                tally_q <= tally_q + tally_t'(1);
              end
            end
          end
          default: begin
            state_q <= HUNT;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assembly
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (beat_valid_q && !last_beat) begin
      for (int b = 0; b < LastBeat; b++) begin
        if (index_q == beat_t'(b)) begin
          assembly_q[b] <= beat_q;
        end
      end
    end
  end

  // The CRC-32 verdict is registered with the last beat and the cell is
  // queued a cycle later, which keeps the queue's write enables off the
  // CRC tree. The next cell's first beat is written only at the end of that
  // cycle, so the assembly is still whole.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= beat_valid_q && last_beat && accept_q;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_q && last_beat) begin
      crc_ok_q <= crc_ok;
      tail_q   <= beat_q[TailBits-1:0];
    end
  end

  assign assembled = cell_t'({tail_q, assembly_q});

  assign good_cell = check_q && crc_ok_q;

  // Idle cells only carry flow control. Cells for another card, or from a
  // card outside the build, are not ours to take.
  always_comb begin
    keep_cell = 1'b0;
    unique case (assembled.hdr.ctype)
      CELL_DATA, CELL_CTRL: begin
        keep_cell = (assembled.hdr.dst == card_id) && (int'(assembled.hdr.src) < CFG.cards);
      end
      CELL_REACH: keep_cell = 1'b1;
      default:    keep_cell = 1'b0;
    endcase
  end

  fl_fifo #(
      .T    (cell_t),
      .Depth(Depth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (good_cell && keep_cell && queue_ready),
      .in_ready (queue_ready),
      .in_data  (assembled),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_cell),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Flow control and drop events
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fc_q       <= 1'b0;
      crc_drop_q <= 1'b0;
    end else begin
      crc_drop_q <= beat_valid_q && (state_q == SYNC) &&
          ((header_slot && !hcs_ok) || (last_beat && accept_q && !crc_ok));
      if (!link_up) begin
        fc_q <= 1'b0;
      end else if (good_cell) begin
        fc_q <= assembled.hdr.fc;
      end
    end
  end

  assign link_fc   = fc_q;
  assign crc_drop  = crc_drop_q;
  assign sync_lost = sync_lost_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) good_cell && keep_cell |-> queue_ready)
  else $error("received cell lost to a full link queue");

  a_accept_in_sync :
  assert property (@(posedge clk) disable iff (!rst_n) good_cell |-> state_q == SYNC)
  else $error("cell accepted outside SYNC");

  a_down_hunts :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |=> !link_fc ##1 state_q == HUNT)
  else $error("link down did not return to HUNT");

  a_beat_while_up :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid_q |-> up_q)
  else $error("beat registered while the link was down");

  a_index_hunt :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == HUNT |-> index_q == '0)
  else $error("beat index kept in HUNT");

  a_cell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_cell
  ))
  else $error("link cell dropped or changed before it was taken");
`endif

endmodule
