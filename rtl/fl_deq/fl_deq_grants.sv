// ============================================================================
// fl_deq_grants.sv : grant queue and peer clear walk
// ============================================================================

module fl_deq_grants #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type grant_t = fl_pkg::fl_grant_t,
    localparam int Cards = CFG.cards,
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  fl_pkg::fl_peer_t           peer,
    // grants from the fabric
    input  logic                       grant_valid,
    output logic                       grant_ready,
    input  grant_t                     grant,
    // grant for a table operation
    output logic                       apply_valid,
    output grant_t                     apply_grant,
    input  logic                       apply_take,
    // table walk of a peer clear
    output logic                       clearing,
    output fl_pkg::card_t              clearing_card,
    output logic             [PcW-1:0] clear_pc,
    input  logic                       clear_take,
    output logic                       clear_pending
);

  // ==========================================================================
  // Grants, dropped here when the card is not up
  // ==========================================================================

  logic             out_valid;
  logic             card_up;
  logic             hold;
  logic             clear_queue_valid;
  logic             clearing_q;
  logic [Cards-1:0] up_q;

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
      .out_ready(apply_take || !card_up),
      .out_data (apply_grant),
      .count    ()
  );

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

  assign apply_valid = out_valid && card_up && !hold;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clearing_q <= 1'b0;
      clear_pc_q <= '0;
    end else if (!clearing_q) begin
      clearing_q <= clear_queue_valid;
      clear_pc_q <= '0;
    end else if (clear_take) begin
      clear_pc_q <= clear_pc_q + 1'b1;
      if (clear_pc_q == '1) begin
        clearing_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!clearing_q && clear_queue_valid) begin
      clearing_card_q <= clear_queue_card;
    end
  end

  assign clearing      = clearing_q;
  assign clearing_card = clearing_card_q;
  assign clear_pc      = clear_pc_q;
  assign clear_pending = clear_queue_valid;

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
