// =============================================================================
// fl_spray_link.sv  Link cell queue and beat serializer
// =============================================================================

module fl_spray_link #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type cell_t = fl_pkg::fl_cell_t,
    parameter int Depth = 2,
    localparam int CountBits = $clog2(Depth + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         link_up,
    input  logic                         link_enabled,
    input  logic                         link_fc,
    input  logic  [       CFG.cards-1:0] reach_map,
    input  logic  [       CFG.cards-1:0] peer_up,
    input  logic                         push_valid,
    output logic                         push_ready,
    input  cell_t                        push_cell,
    output logic  [       CountBits-1:0] backlog,
    output logic                         respray_request,
    input  logic                         respray_pop,
    output cell_t                        head_cell,
    output logic                         tx_valid,
    input  logic                         tx_ready,
    output logic  [fl_pkg::LinkBits-1:0] tx_data
);

  import fl_pkg::*;

  localparam int LastBeat = BeatsPerCell - 1;
  localparam int BodyBits = HeaderBits + PayloadBits;
  localparam int TailBits = LinkBits - 8 * CrcBytes;
  localparam int CheckedBits = 8 * (HeaderBytes - 2);
  localparam logic [31:0] CrcSeed = 32'hFFFF_FFFF;
  localparam int CardIdxW = (CFG.cards > 1) ? $clog2(CFG.cards) : 1;

  typedef logic [$clog2(BeatsPerCell)-1:0] beat_t;

  logic                               head_valid;
  logic                               head_pop;
  logic                               head_reaches;
  logic                               head_allowed;
  logic                               head_sendable;
  logic                               sending_head;
  logic                               start_head;
  logic                               current_real;
  logic                               load;
  logic                               abort;
  logic                               untaken;

  beat_t                              beat_q;
  logic                               real_q;
  logic  [        31:0]               crc_q;
  logic                               out_valid_q;
  logic  [LinkBits-1:0]               out_data_q;

  logic  [         1:0][LinkBits-1:0] source_beat;
  logic  [         1:0][LinkBits-1:0] source_data;
  logic  [         1:0][        31:0] source_crc;
  logic  [LinkBits-1:0]               beat_data;
  logic  [        31:0]               crc_next;
  logic  [        31:0]               crc_base;

  // ---------------------------------------------------------------------------
  // Cell queue
  // ---------------------------------------------------------------------------

  fl_fifo #(
      .T    (cell_t),
      .Depth(Depth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_cell),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_cell),
      .count    (backlog)
  );

  // ---------------------------------------------------------------------------
  // Head disposition
  // ---------------------------------------------------------------------------

  assign head_reaches = (int'(head_cell.hdr.dst) < CFG.cards) ?
      reach_map[CardIdxW'(head_cell.hdr.dst)] : 1'b0;
  // A data cell to a card that is not up goes back and is dropped there
  assign head_allowed = (head_cell.hdr.ctype != CELL_DATA) ||
      ((int'(head_cell.hdr.dst) < CFG.cards) && peer_up[CardIdxW'(head_cell.hdr.dst)]);
  assign head_sendable = link_up && link_enabled && head_reaches && head_allowed;
  assign sending_head = real_q && (beat_q != '0);

  // A head that this link can no longer carry goes back to be placed again
  assign respray_request = head_valid && !sending_head && !head_sendable;

  assign load = !out_valid_q || tx_ready;
  assign abort = !link_up && sending_head;

  // A cell whose first beat the PCS has not taken when its link falls stays
  // queued, so it is placed again with its number. The held beat still
  // leaves as a lone header, which no receiver accepts as a cell.
  assign untaken = (beat_q == beat_t'(1)) && !tx_ready;

  assign start_head = (beat_q == '0) && head_valid && head_sendable && !link_fc;
  assign current_real = (beat_q == '0) ? start_head : real_q;

  assign head_pop = (abort && !untaken) || (load && sending_head && (beat_q == beat_t'(LastBeat))) ||
      respray_pop;

  // ---------------------------------------------------------------------------
  // Beats and CRC-32 of the head cell and of an idle cell
  // ---------------------------------------------------------------------------

  // Both are computed and the start decision only selects between them,
  // which keeps the link choice off the path through the checks. Source 0
  // is the idle cell, all zero apart from its checks, so it folds to
  // constants and a CRC update from crc_q alone.
  assign crc_base = (beat_q == '0) ? CrcSeed : crc_q;

  for (genvar s = 0; s < 2; s++) begin : g_source
    fl_hdr_t                hdr;
    logic    [        15:0] hcs;
    logic    [BodyBits-1:0] body;
    logic    [        31:0] crc_tail;

    fl_hcs16 u_hcs (
        .hdr((s == 1) ? head_cell.hdr[CheckedBits-1:0] : '0),
        .hcs(hcs)
    );

    always_comb begin
      hdr     = (s == 1) ? head_cell.hdr : '0;
      hdr.hcs = hcs;
      body    = {((s == 1) ? head_cell.payload : '0), hdr};
    end

    always_comb begin
      source_beat[s] = '0;
      for (int b = 0; b < LastBeat; b++) begin
        if (beat_q == beat_t'(b)) begin
          source_beat[s] = body[b*LinkBits+:LinkBits];
        end
      end
      if (beat_q == beat_t'(LastBeat)) begin
        source_beat[s][TailBits-1:0] = body[LastBeat*LinkBits+:TailBits];
      end
    end

    fl_crc32 #(
        .Bytes(LinkBits / 8)
    ) u_crc_beat (
        .crc_in (crc_base),
        .data   (source_beat[s]),
        .crc_out(source_crc[s])
    );

    fl_crc32 #(
        .Bytes(TailBits / 8)
    ) u_crc_tail (
        .crc_in (crc_q),
        .data   (source_beat[s][TailBits-1:0]),
        .crc_out(crc_tail)
    );

    always_comb begin
      source_data[s] = source_beat[s];
      if (beat_q == beat_t'(LastBeat)) begin
        source_data[s][LinkBits-1:TailBits] = ~crc_tail;
      end
    end
  end

  assign beat_data = current_real ? source_data[1] : source_data[0];
  assign crc_next  = current_real ? source_crc[1] : source_crc[0];

  // ---------------------------------------------------------------------------
  // Serializer state and output register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      real_q      <= 1'b0;
      crc_q       <= '0;
      out_valid_q <= 1'b0;
    end else if (abort) begin
      beat_q      <= '0;
      real_q      <= 1'b0;
      out_valid_q <= out_valid_q && !tx_ready;
    end else if (load) begin
      beat_q      <= beat_q + beat_t'(1);
      real_q      <= current_real;
      crc_q       <= crc_next;
      out_valid_q <= 1'b1;
    end
  end

  // An abort leaves the word unused, so it is loaded without looking at
  // abort to keep the enable one gate behind tx_ready
  always_ff @(posedge clk) begin
    if (load) begin
      out_data_q <= beat_data;
    end
  end

  assign tx_valid = out_valid_q;
  assign tx_data  = out_data_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_data
  ))
  else $error("link beat dropped or changed before the PCS took it");

  a_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready)
  else $error("cell pushed into a full link queue");

  a_respray_requested :
  assert property (@(posedge clk) disable iff (!rst_n) respray_pop |-> respray_request)
  else $error("head taken back without a request");

  a_head_not_split :
  assert property (@(posedge clk) disable iff (!rst_n) respray_pop |-> !start_head && !sending_head)
  else $error("head taken back while the serializer uses it");

  a_untaken_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort && untaken |=> head_valid && !sending_head && $stable(
      head_cell
  ))
  else $error("cell with no beat taken left its queue at link down");

  a_sending_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) sending_head |-> head_valid)
  else $error("serializer sending without a queued cell");

  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      load && !abort && (beat_q != '0) && !real_q |-> source_beat[0] == '0 && !current_real)
  else $error("idle cell beat not zero");
`endif

endmodule
