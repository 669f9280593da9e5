// ============================================================================
// fl_deq_flags.sv : per-VOQ flags and destination eligibility
// ============================================================================

module fl_deq_flags #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int PerCard = 1 << PcW,
    localparam int Voqs = Cards * PerCard,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  fl_pkg::fl_peer_t                                     peer,
    input  logic             [fl_pkg::MaxCards-1:0]              dst_reachable,
    input  logic                                                 clearing,
    input  fl_pkg::card_t                                        clearing_card,
    input  logic             [           Cards-1:0]              clear_hold,
    // write-back
    input  logic                                                 wb_op_valid,
    input  logic             [         VoqIdxW-1:0]              wb_op_index,
    input  logic                                                 wb_op_data,
    input  logic                                                 wb_op_ready,
    input  logic                                                 wb_op_credit,
    input  logic                                                 wb_op_owed,
    // picks
    input  logic                                                 mark_valid,
    input  logic             [        CardIdxW-1:0]              mark_dest,
    input  logic             [         PerCard-1:0]              mark_onehot,
    input  logic                                                 unmark_valid,
    input  logic             [         VoqIdxW-1:0]              unmark_index,
    // commits
    input  logic                                                 commit_set_data,
    input  logic                                                 commit_set_ready,
    input  logic                                                 commit_set_owed,
    input  logic             [         VoqIdxW-1:0]              commit_index,
    // grants and seals
    input  logic                                                 upd_valid,
    input  logic             [         VoqIdxW-1:0]              upd_index,
    input  logic                                                 upd_credit_valid,
    input  logic                                                 upd_credit,
    input  logic                                                 upd_ready,
    input  logic                                                 upd_owed,
    // status
    input  logic                                                 sweep,
    input  logic                                                 scan_done,
    input  logic             [         VoqIdxW-1:0]              scan_index,
    input  logic                                                 load_taken,
    input  logic             [         VoqIdxW-1:0]              load_index,
    input  logic                                                 written_valid,
    input  logic             [         VoqIdxW-1:0]              written_index,
    // write-back not yet in the flops
    output logic                                                 pend_valid,
    output logic             [         VoqIdxW-1:0]              pend_index,
    output logic                                                 pend_data,
    // flags
    output logic             [            Voqs-1:0]              data,
    output logic             [            Voqs-1:0]              ready,
    output logic             [            Voqs-1:0]              credit,
    output logic             [            Voqs-1:0]              busy,
    output logic             [            Voqs-1:0]              owed,
    output logic             [            Voqs-1:0]              written,
    output logic             [           Cards-1:0]              dest_ok,
    output logic             [           Cards-1:0]              dest_elig,
    output logic             [           Cards-1:0][PerCard-1:0] elig
);

  // ==========================================================================
  // VOQ state
  // ==========================================================================

  // data: pages queued, ready: a page may be sendable (not parked for a
  // seal), credit: positive balance, busy: held by a slot or a pick in
  // flight, owed: a status entry is due, written: the head table entry exists
  logic [Voqs-1:0] data_q;
  logic [Voqs-1:0] ready_q;
  logic [Voqs-1:0] credit_q;
  logic [Voqs-1:0] busy_q;
  logic [Voqs-1:0] owed_q;
  logic [Voqs-1:0] written_q;

  assign data    = data_q;
  assign ready   = ready_q;
  assign credit  = credit_q;
  assign busy    = busy_q;
  assign owed    = owed_q;
  assign written = written_q;

  // ==========================================================================
  // Destinations
  // ==========================================================================

  logic [Cards-1:0] dest_elig_q;
  logic [Cards-1:0] status_up;
  logic [Cards-1:0] status_up_q;
  logic [Cards-1:0] link_ok_q;

  // Card state from the ports is registered before any decision uses it. A
  // cell can then be decided a cycle after its card went down, which the
  // transmit side drops like the cells already in the read pipeline.
  always_comb begin
    for (int d = 0; d < Cards; d++) begin
      dest_ok[d] = link_ok_q[d] && !(clearing && int'(clearing_card) == d);
      elig[d]    = ready_q[d*PerCard+:PerCard] & credit_q[d*PerCard+:PerCard] &
                   ~busy_q[d*PerCard+:PerCard];
    end
  end

  assign dest_elig = dest_elig_q;

  // A card takes status entries once it is up and its clear has finished
  assign status_up = peer.up[Cards-1:0] & ~clear_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_elig_q <= '0;
      status_up_q <= '0;
      link_ok_q   <= '0;
    end else begin
      status_up_q <= status_up;
      link_ok_q   <= peer.up[Cards-1:0] & dst_reachable[Cards-1:0];
      for (int d = 0; d < Cards; d++) begin
        dest_elig_q[d] <= dest_ok[d] && (elig[d] != '0);
      end
    end
  end

  // ==========================================================================
  // Write-backs, a cycle late
  // ==========================================================================

  // A write-back is registered before it reaches the flags, so the slot and
  // the table select run into a flop and not into 8,192 enables. The VOQ
  // stays busy meanwhile, so no pick, scan or load sees the old flags. A
  // commit in that cycle reads the data flag through pend_data, and a peer
  // clear in the write-back's own cycle removes its credit.
  logic               wb_valid;
  logic [VoqIdxW-1:0] wb_index;
  logic               wb_set_data;
  logic               wb_set_ready;
  logic               wb_set_credit;
  logic               wb_set_owed;
  logic               wb_cleared;

  assign wb_cleared = peer.clear_valid && int'(peer.clear_card) < Cards &&
                      wb_op_index[VoqIdxW-1:PcW] == peer.clear_card[CardIdxW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid <= 1'b0;
    end else begin
      wb_valid <= wb_op_valid;
    end
  end

  always_ff @(posedge clk) begin
    wb_index      <= wb_op_index;
    wb_set_data   <= wb_op_data;
    wb_set_ready  <= wb_op_ready;
    wb_set_credit <= wb_op_credit && !wb_cleared;
    wb_set_owed   <= wb_op_owed;
  end

  assign pend_valid = wb_valid;
  assign pend_index = wb_index;
  assign pend_data  = wb_set_data;

  // ==========================================================================
  // Flop updates
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_q    <= '0;
      ready_q   <= '0;
      credit_q  <= '0;
      busy_q    <= '0;
      owed_q    <= '0;
      written_q <= '0;
    end else begin
      // write-back
      if (wb_valid) begin
        data_q[wb_index]   <= wb_set_data;
        ready_q[wb_index]  <= wb_set_ready;
        credit_q[wb_index] <= wb_set_credit;
        busy_q[wb_index]   <= 1'b0;
      end

      // picks
      // the pick's one-hot is used as it is, with no encode and decode
      for (int j = 0; j < PerCard; j++) begin
        if (mark_valid && mark_onehot[j]) begin
          busy_q[int'(mark_dest)*PerCard+j] <= 1'b1;
        end
      end
      if (unmark_valid) begin
        busy_q[unmark_index] <= 1'b0;
      end

      // commits
      if (commit_set_data) begin
        data_q[commit_index] <= 1'b1;
      end
      if (commit_set_ready) begin
        ready_q[commit_index] <= 1'b1;
      end

      // grants and seals
      if (upd_valid && upd_ready) begin
        ready_q[upd_index] <= 1'b1;
      end
      if (upd_valid && upd_credit_valid) begin
        credit_q[upd_index] <= upd_credit;
      end
      if (peer.clear_valid && int'(peer.clear_card) < Cards) begin
        credit_q[peer.clear_card[CardIdxW-1:0]*PerCard+:PerCard] <= '0;
      end

      // status, a new reason wins over a scan in the same cycle
      if (sweep) begin
        owed_q <= owed_q | data_q;
      end
      // entries dropped while a card was down or being cleared are owed
      // again when it takes status entries
      for (int d = 0; d < Cards; d++) begin
        if (status_up[d] && !status_up_q[d]) begin
          owed_q[d*PerCard+:PerCard] <= owed_q[d*PerCard+:PerCard] | data_q[d*PerCard+:PerCard];
        end
      end
      if (scan_done) begin
        owed_q[scan_index] <= 1'b0;
      end
      if (load_taken) begin
        owed_q[load_index] <= 1'b0;
      end
      if (wb_valid && wb_set_owed) begin
        owed_q[wb_index] <= 1'b1;
      end
      if (commit_set_owed) begin
        owed_q[commit_index] <= 1'b1;
      end
      if (upd_valid && upd_owed) begin
        owed_q[upd_index] <= 1'b1;
      end

      if (written_valid) begin
        written_q[written_index] <= 1'b1;
      end
    end
  end

endmodule
