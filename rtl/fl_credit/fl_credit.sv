// =============================================================================
// fl_credit.sv  Egress credit scheduler and restart controller
// =============================================================================

module fl_credit #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type restart_t = fl_pkg::fl_restart_t,
    parameter type retire_t = fl_pkg::fl_retire_t,
    parameter type open_t = fl_pkg::fl_open_t,
    parameter type ctrl_cell_t = fl_pkg::fl_ctrl_cell_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  fl_pkg::card_t                                  card_id,
    input  fl_pkg::fl_regs_t                               regs,
    input  logic                                           status_valid,
    output logic                                           status_ready,
    input  status_t                                        status,
    input  logic                                           restart_valid,
    output logic                                           restart_ready,
    input  restart_t                                       restart,
    input  logic                                           retire_valid,
    input  retire_t                                        retire,
    input  logic                                           open_valid,
    input  open_t                                          open,
    input  fl_pkg::fl_egq_occ_t                            occ,
    input  logic                    [fl_pkg::MaxCards-1:0] card_reachable,
    output logic                                           credit_cell_valid,
    input  logic                                           credit_cell_ready,
    output ctrl_cell_t                                     credit_cell,
    output fl_pkg::fl_peer_t                               peer,
    output fl_pkg::fl_credit_stat_t                        stat
);

  import fl_pkg::*;

  localparam int Cards = int'(CFG.cards);
  localparam int SrcW = $clog2(Cards);
  localparam int FlowW = SrcW + PortW + ClassW;
  localparam int GrantW = 4;
  localparam int ActiveW = 11;

  // ===========================================================================
  // Interconnect
  // ===========================================================================

  localparam int RsvW = $clog2(int'(CFG.reseq_window)) + 2;
  localparam int TotalW = RsvW + SrcW;
  localparam int PortCoverW = 16;
  localparam int DeltaW = 6;
  localparam int CoverW = 13;

  fl_regs_t                                   regs_q;
  card_t                                      card_id_q;
  logic        [   Cards-1:0]                 up;

  logic        [   Cards-1:0]                 source_ok;
  logic        [NumPorts-1:0]                 port_open;
  logic                                       global_closed;
  logic        [NumPorts-1:0]                 backlog_high;
  fl_egq_occ_t                                occ_q;
  logic        [   Cards-1:0][      RsvW-1:0] reserve;
  logic        [  TotalW-1:0]                 total;
  logic        [NumPorts-1:0][PortCoverW-1:0] port_cover;
  logic        [    SrcW-1:0]                 w_src;
  logic signed [    DeltaW:0]                 w_reserve_delta;
  port_t                                      w_port;
  logic signed [    CoverW:0]                 w_port_delta;

  logic                                       update_valid;
  logic        [   FlowW-1:0]                 update_flow;
  logic                                       update_eligible;
  logic                                       update_cover;
  logic                                       update_sweep;
  logic                                       update_open;
  logic                                       update_yield;
  logic                                       update_close_need;
  logic                                       update_leave;
  logic                                       update_clear;
  logic                                       commit_valid;
  port_t                                      commit_port;
  class_t                                     commit_cls;
  logic        [    SrcW-1:0]                 commit_src;
  logic        [  GrantW-1:0]                 commit_cells;
  logic                                       commit_close;
  logic                                       commit_active;
  logic                                       refused;
  logic                                       restart_handled;
  logic        [NumPorts-1:0]                 release_port;
  logic        [    SrcW-1:0]                 row_src;
  logic        [        63:0]                 row_sweep;
  logic        [NumPorts-1:0][   ActiveW-1:0] active_count;
  logic        [NumPorts-1:0][NumClasses-1:0] give_way;
  logic                                       pick_valid;
  logic                                       pick_take;
  logic        [   FlowW-1:0]                 pick_flow;
  logic                                       pick_open;
  logic                                       pick_hold;

  logic                                       held_valid;
  logic                                       held_ready;
  status_t                                    held_status;
  logic                                       drop_valid;
  status_t                                    drop_status;

  logic                                       clear_req_valid;
  logic                                       clear_req_ready;
  logic        [    SrcW-1:0]                 clear_req_card;
  logic                                       clear_valid;
  logic        [   FlowW-1:0]                 clear_flow;
  logic                                       clear_last;
  logic                                       clear_take;
  logic                                       clear_done;
  logic                                       refresh_tick;
  logic                                       refresh_valid;
  logic        [   FlowW-1:0]                 refresh_flow;
  logic                                       refresh_take;

  logic                                       entry_valid;
  logic                                       entry_ready;
  card_t                                      entry_card;
  fl_entry_t                                  entry;
  logic                                       handshake_valid;
  card_t                                      handshake_card;
  restart_e                                   handshake_code;
  logic                                       handshake_take;

  // Configuration and the card number are static data, so their registers
  // have no reset. The clock runs in reset, so they hold the input values
  // before the first operation.
  always_ff @(posedge clk) begin
    regs_q    <= regs;
    card_id_q <= card_id;
  end

  // ===========================================================================
  // Units
  // ===========================================================================

  fl_credit_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .regs                  (regs_q),
      .source_ok             (source_ok),
      .port_open             (port_open),
      .global_closed         (global_closed),
      .backlog_high          (backlog_high),
      .flow_update_valid     (update_valid),
      .flow_update_flow      (update_flow),
      .flow_update_eligible  (update_eligible),
      .flow_update_cover     (update_cover),
      .flow_update_sweep     (update_sweep),
      .flow_update_open      (update_open),
      .flow_update_yield     (update_yield),
      .flow_update_close_need(update_close_need),
      .flow_update_leave     (update_leave),
      .flow_update_clear     (update_clear),
      .flow_commit_valid     (commit_valid),
      .flow_commit_port      (commit_port),
      .flow_commit_cls       (commit_cls),
      .flow_commit_src       (commit_src),
      .flow_commit_cells     (commit_cells),
      .flow_commit_active    (commit_active),
      .flow_release_port     (release_port),
      .refund_valid          (open_valid),
      .refund_port           (open.port),
      .refund_words          (open.spare),
      .row_src               (row_src),
      .row_sweep             (row_sweep),
      .active_count          (active_count),
      .give_way              (give_way),
      .pick_valid            (pick_valid),
      .pick_take             (pick_take),
      .pick_flow             (pick_flow),
      .pick_open             (pick_open)
  );

  fl_credit_intake #(
      .CFG     (CFG),
      .status_t(status_t)
  ) u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .up         (up),
      .in_valid   (status_valid),
      .in_ready   (status_ready),
      .in_status  (status),
      .out_valid  (held_valid),
      .out_ready  (held_ready),
      .out_status (held_status),
      .drop_valid (drop_valid),
      .drop_status(drop_status),
      .pick_valid (pick_valid),
      .pick_flow  (pick_flow),
      .pick_hold  (pick_hold)
  );

  fl_credit_flow #(
      .CFG     (CFG),
      .status_t(status_t),
      .open_t  (open_t)
  ) u_flow (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs_q),
      .occ              (occ),
      .up               (up),
      .status_valid     (held_valid),
      .status_ready     (held_ready),
      .status           (held_status),
      .drop_valid       (drop_valid),
      .drop_status      (drop_status),
      .open_valid       (open_valid),
      .open             (open),
      .pick_valid       (pick_valid),
      .pick_flow        (pick_flow),
      .pick_open        (pick_open),
      .pick_hold        (pick_hold),
      .pick_take        (pick_take),
      .clear_valid      (clear_valid),
      .clear_flow       (clear_flow),
      .clear_last       (clear_last),
      .clear_take       (clear_take),
      .clear_done       (clear_done),
      .refresh_valid    (refresh_valid),
      .refresh_flow     (refresh_flow),
      .refresh_take     (refresh_take),
      .occ_q            (occ_q),
      .reserve          (reserve),
      .total            (total),
      .port_cover       (port_cover),
      .w_src            (w_src),
      .w_reserve_delta  (w_reserve_delta),
      .w_port           (w_port),
      .w_port_delta     (w_port_delta),
      .give_way         (give_way),
      .active_count     (active_count),
      .update_valid     (update_valid),
      .update_flow      (update_flow),
      .update_eligible  (update_eligible),
      .update_cover     (update_cover),
      .update_sweep     (update_sweep),
      .update_open      (update_open),
      .update_yield     (update_yield),
      .update_close_need(update_close_need),
      .update_leave     (update_leave),
      .update_clear     (update_clear),
      .commit_valid     (commit_valid),
      .commit_port      (commit_port),
      .commit_cls       (commit_cls),
      .commit_src       (commit_src),
      .commit_cells     (commit_cells),
      .commit_close     (commit_close),
      .commit_active    (commit_active),
      .refused          (refused),
      .release_port     (release_port),
      .entry_valid      (entry_valid),
      .entry_ready      (entry_ready),
      .entry_card       (entry_card),
      .entry            (entry)
  );

  fl_credit_totals #(
      .CFG     (CFG),
      .retire_t(retire_t)
  ) u_totals (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs_q),
      .occ_q          (occ_q),
      .up             (up),
      .active_count   (active_count),
      .w_src          (w_src),
      .w_reserve_delta(w_reserve_delta),
      .w_port         (w_port),
      .w_port_delta   (w_port_delta),
      .retire_valid   (retire_valid),
      .retire         (retire),
      .clear_done     (clear_done),
      .clear_src      (clear_flow[FlowW-1-:SrcW]),
      .reserve        (reserve),
      .total          (total),
      .port_cover     (port_cover),
      .source_ok      (source_ok),
      .port_open      (port_open),
      .global_closed  (global_closed),
      .backlog_high   (backlog_high)
  );

  fl_credit_sweep #(
      .CFG(CFG)
  ) u_sweep (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs_q),
      .up             (up),
      .row_src        (row_src),
      .row_sweep      (row_sweep),
      .clear_req_valid(clear_req_valid),
      .clear_req_ready(clear_req_ready),
      .clear_req_card (clear_req_card),
      .clear_valid    (clear_valid),
      .clear_flow     (clear_flow),
      .clear_last     (clear_last),
      .clear_take     (clear_take),
      .clear_done     (clear_done),
      .refresh_tick   (refresh_tick),
      .refresh_valid  (refresh_valid),
      .refresh_flow   (refresh_flow),
      .refresh_take   (refresh_take)
  );

  logic [PeerDownW-1:0] peer_down;

  fl_credit_peer #(
      .CFG      (CFG),
      .restart_t(restart_t)
  ) u_peer (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs_q),
      .card_id        (card_id_q),
      .refresh_tick   (refresh_tick),
      .restart_valid  (restart_valid),
      .restart_ready  (restart_ready),
      .restart        (restart),
      .card_reachable (card_reachable),
      .clear_req_valid(clear_req_valid),
      .clear_req_ready(clear_req_ready),
      .clear_req_card (clear_req_card),
      .clear_done     (clear_done),
      .clear_done_card(clear_flow[FlowW-1-:SrcW]),
      .cell_valid     (handshake_valid),
      .cell_card      (handshake_card),
      .cell_code      (handshake_code),
      .cell_take      (handshake_take),
      .up             (up),
      .peer           (peer),
      .restart_handled(restart_handled),
      .peer_down      (peer_down)
  );

  fl_credit_cells #(
      .CFG        (CFG),
      .ctrl_cell_t(ctrl_cell_t)
  ) u_cells (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs_q),
      .up               (up),
      .entry_valid      (entry_valid),
      .entry_ready      (entry_ready),
      .entry_card       (entry_card),
      .entry            (entry),
      .restart_valid    (handshake_valid),
      .restart_card     (handshake_card),
      .restart_code     (handshake_code),
      .restart_take     (handshake_take),
      .credit_cell_valid(credit_cell_valid),
      .credit_cell_ready(credit_cell_ready),
      .credit_cell      (credit_cell)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat <= '0;
    end else begin
      stat.grant       <= commit_valid;
      stat.grant_port  <= commit_port;
      stat.grant_cls   <= commit_cls;
      stat.grant_cells <= commit_valid ? commit_cells : '0;
      stat.grant_close <= commit_valid && commit_close;
      stat.refused     <= refused;
      stat.restart     <= restart_handled;
      stat.peer_down   <= peer_down;
      stat.ctrl_cell   <= credit_cell_valid && credit_cell_ready;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_credit_cell_dst :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_cell_valid |-> int'(credit_cell.dst) < Cards)
  else $error("credit cell to card %0d outside the build", credit_cell.dst);

  a_no_grant_to_down_peer :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> up[commit_src])
  else $error("grant to a card that is not up");

  // The pick module applies an update a cycle after D2
  a_cover_bit_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) update_valid && !update_clear |=> $past(
      u_flow.d2_cover_old != '0
  ) == u_pick.cover_q[u_pick.update_port][u_pick.update_cls][u_pick.update_src] && $past(
      u_flow.d2_open_old_q
  ) == u_pick.open_q[u_pick.update_port][u_pick.update_cls][u_pick.update_src])
  else $error("coverage or open bit out of step with the flow state");

  a_card_id_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(card_id))
  else $error("card number changed out of reset");
`endif

endmodule
