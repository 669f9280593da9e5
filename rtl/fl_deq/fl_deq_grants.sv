// ============================================================================
// fl_deq_grants.sv : grant queue and peer clear walk
// ============================================================================

module fl_deq_grants #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type grant_t = fl_pkg::fl_grant_t,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Voqs = Cards << PcW,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  fl_pkg::fl_peer_t               peer,
    // grants from the fabric
    input  logic                           grant_valid,
    output logic                           grant_ready,
    input  grant_t                         grant,
    // grant for a table operation
    output logic                           apply_valid,
    output grant_t                         apply_grant,
    output logic                           apply_written,
    input  logic                           apply_take,
    // head table entries written so far, and the one written now
    input  logic             [   Voqs-1:0] written,
    input  logic                           written_valid,
    input  logic             [VoqIdxW-1:0] written_index,
    // table walk of a peer clear
    output logic                           clearing,
    output fl_pkg::card_t                  clearing_card,
    output logic             [    PcW-1:0] clear_pc,
    output logic                           clear_written,
    input  logic                           clear_take,
    output logic                           clear_pending,
    // status entries toward a card are held from its clear to the walk's end
    input  logic                           entries_idle,
    output logic             [  Cards-1:0] clear_hold
);

  // ==========================================================================
  // Grants, dropped here when the card is not up
  // ==========================================================================

  logic               out_valid;
  logic               out_ready;
  grant_t             out_grant;
  logic               card_up;
  logic               hold;
  logic               clear_queue_valid;
  logic               clearing_q;
  logic   [Cards-1:0] up_q;

  fl_fifo #(
      .T    (grant_t),
      .Depth(4)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (grant_ready),
      .in_data  (grant),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_grant),
      .count    ()
  );

  // ==========================================================================
  // Grant stage, with the entry's written bit looked up ahead
  // ==========================================================================

  // The head grant waits in a register, and the written bit of its VOQ is
  // kept current beside it. The table read then does not start from an
  // 8,192-way lookup on the grant.
  logic                 stage_valid_q;
  grant_t               stage_q;
  logic                 stage_written_q;
  logic                 stage_leave;
  logic   [VoqIdxW-1:0] out_index;
  logic   [VoqIdxW-1:0] stage_index;

  assign out_index   = {out_grant.card[CardIdxW-1:0], out_grant.port, out_grant.cls};
  assign stage_index = {stage_q.card[CardIdxW-1:0], stage_q.port, stage_q.cls};
  assign stage_leave = apply_take || !card_up;
  assign out_ready   = !stage_valid_q || stage_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else if (out_ready) begin
      stage_valid_q <= out_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_ready) begin
      stage_q         <= out_grant;
      stage_written_q <= written[out_index] || (written_valid && written_index == out_index);
    end else begin
      stage_written_q <= stage_written_q || (written_valid && written_index == stage_index);
    end
  end

  assign apply_grant   = stage_q;
  assign apply_written = stage_written_q;

  // The card state is taken from a flop to keep the port off the table
  // operation select. A grant can then be applied a cycle after its card went
  // down, and the clear at the end of the card's quarantine zeroes it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_q <= '0;
    end else begin
      up_q <= peer.up[Cards-1:0];
    end
  end

  assign card_up = int'(apply_grant.card) < Cards && up_q[apply_grant.card[$clog2(Cards)-1:0]];

  // A card may come up with its clear, so a grant behind a clear is from the
  // new session. Grants wait while a clear is queued or running, because the
  // walk would zero a grant applied ahead of it.
  assign hold = clearing_q || clear_queue_valid;

  assign apply_valid = stage_valid_q && card_up && !hold;

  // ==========================================================================
  // Peer clear: the slots apply it at once, the table one VOQ a cycle
  // ==========================================================================

  logic          [PcW-1:0] clear_pc_q;
  fl_pkg::card_t           clear_queue_card;
  fl_pkg::card_t           clearing_card_q;

  fl_fifo #(
      .T    (fl_pkg::card_t),
      .Depth(4)
  ) u_clears (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (peer.clear_valid),
      .in_ready (),
      .in_data  (peer.clear_card),
      .out_valid(clear_queue_valid),
      .out_ready(!clearing_q && clear_queue_valid),
      .out_data (clear_queue_card),
      .count    ()
  );

  // The walk repeats its last step until no status entry is queued or being
  // formed. No entry is formed while the walk runs, so every entry read
  // before the walk has then left, and none is taken after the hold ends.
  logic walk_end;

  assign walk_end = clearing_q && clear_take && clear_pc_q == '1 && entries_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q <= 1'b0;
      clear_pc_q <= '0;
    end else if (!clearing_q) begin
      clearing_q <= clear_queue_valid;
      clear_pc_q <= '0;
    end else if (walk_end) begin
      clearing_q <= 1'b0;
    end else if (clear_take && clear_pc_q != '1) begin
      clear_pc_q <= clear_pc_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!clearing_q && clear_queue_valid) begin
      clearing_card_q <= clear_queue_card;
    end
  end

  // The written bit of the VOQ the walk reaches next is looked up a cycle
  // ahead, with the table write landing at that edge, for the same reason as
  // the grant's
  logic [VoqIdxW-1:0] walk_next;
  logic               walk_written_q;

  always_comb begin
    walk_next = {clearing_card_q[CardIdxW-1:0], clear_pc_q};
    if (!clearing_q) begin
      walk_next = {clear_queue_card[CardIdxW-1:0], PcW'(0)};
    end else if (clear_take && clear_pc_q != '1) begin
      walk_next = {clearing_card_q[CardIdxW-1:0], clear_pc_q + 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    walk_written_q <= written[walk_next] || (written_valid && written_index == walk_next);
  end

  assign clear_written = walk_written_q;
  assign clearing      = clearing_q;
  assign clearing_card = clearing_card_q;
  assign clear_pc      = clear_pc_q;
  assign clear_pending = clear_queue_valid;

  // ==========================================================================
  // Status hold per card, from the clear to the end of its walk
  // ==========================================================================

  // A card may come up with its clear, while its table entries still hold
  // the old session. The hold covers the cycle of the clear itself, and a
  // clear in the cycle its card's earlier walk ends keeps the hold.
  logic [Cards-1:0] clear_hold_q;
  logic [Cards-1:0] clear_now;

  always_comb begin
    clear_now = '0;
    if (peer.clear_valid && int'(peer.clear_card) < Cards) begin
      clear_now[peer.clear_card[CardIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_hold_q <= '0;
    end else begin
      if (walk_end) begin
        clear_hold_q[clearing_card_q[CardIdxW-1:0]] <= 1'b0;
      end
      if (clear_now != '0) begin
        clear_hold_q[peer.clear_card[CardIdxW-1:0]] <= 1'b1;
      end
    end
  end

  assign clear_hold = clear_hold_q | clear_now;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) apply_take |-> apply_valid)
  else $error("grant taken while none was offered");

  a_walk_takes_clear :
  assert property (@(posedge clk) disable iff (!rst_n) clear_take |-> clearing_q)
  else $error("clear step taken with no walk running");
`endif

endmodule
