// ============================================================================
// fl_deq.sv : dequeue scheduler over credited VOQs
// ============================================================================

module fl_deq #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter type meta_t = fl_pkg::fl_page_meta_t,
    parameter type seal_req_t = fl_pkg::fl_seal_req_t,
    parameter type seal_rsp_t = fl_pkg::fl_seal_rsp_t,
    parameter type grant_t = fl_pkg::fl_grant_t,
    parameter type rd_req_t = fl_pkg::fl_rd_req_t,
    parameter type ctrl_cell_t = fl_pkg::fl_ctrl_cell_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // The card number is not needed here, and only the dequeue registers are
    // read from the register struct
    // verilator lint_off UNUSEDSIGNAL
    input  fl_pkg::card_t                           card_id,
    input  fl_pkg::fl_regs_t                        regs,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::fl_peer_t                        peer,
    input  logic             [fl_pkg::MaxCards-1:0] dst_reachable,
    input  logic                                    commit_valid,
    input  commit_t                                 commit,
    output logic                                    meta_rd_valid,
    output fl_pkg::page_t                           meta_rd_page,
    input  meta_t                                   meta_rd_data,
    output logic                                    seal_req_valid,
    input  logic                                    seal_req_ready,
    output seal_req_t                               seal_req,
    input  logic                                    seal_rsp_valid,
    input  seal_rsp_t                               seal_rsp,
    input  logic                                    grant_valid,
    output logic                                    grant_ready,
    input  grant_t                                  grant,
    output logic                                    rd_req_valid,
    input  logic                                    rd_req_ready,
    output rd_req_t                                 rd_req,
    output logic                                    status_cell_valid,
    input  logic                                    status_cell_ready,
    output ctrl_cell_t                              status_cell
);

  import fl_deq_pkg::deq_head_t;
  import fl_deq_pkg::deq_tail_t;
  import fl_deq_pkg::deq_cfwd_t;
  import fl_deq_pkg::deq_stat_raw_t;

  localparam int Slots = fl_deq_pkg::SlotCount;
  localparam int Cards = CFG.cards;
  localparam int CardIdxW = $clog2(Cards);
  localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW;
  localparam int PerCard = 1 << PcW;
  localparam int Voqs = Cards * PerCard;
  localparam int VoqIdxW = CardIdxW + PcW;

  // Cycles from meta_rd_valid to meta_rd_data, fixed by fl_adm
  localparam int MetaLatency = 2;

  typedef logic [VoqIdxW-1:0] vidx_t;

  function automatic vidx_t index_of(fl_pkg::fl_voq_t voq);
    return {voq.dst[CardIdxW-1:0], voq.port, voq.cls};
  endfunction

  // ==========================================================================
  // Register settings
  // ==========================================================================

  // The settings are static in operation. They are registered on entry, so
  // the port delay does not add to the sweep and timer paths.
  logic [15:0] seal_wait_q;
  logic [15:0] ctrl_wait_q;
  logic [19:0] refresh_interval_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_wait_q        <= '0;
      ctrl_wait_q        <= '0;
      refresh_interval_q <= '0;
    end else begin
      seal_wait_q        <= regs.seal_wait;
      ctrl_wait_q        <= regs.ctrl_wait;
      refresh_interval_q <= regs.refresh_interval;
    end
  end

  // ==========================================================================
  // VOQ state in flops
  // ==========================================================================

  logic            [ Voqs-1:0]              voq_data;
  logic            [ Voqs-1:0]              voq_ready;
  logic            [ Voqs-1:0]              voq_credit;
  logic            [ Voqs-1:0]              voq_busy;
  logic            [ Voqs-1:0]              voq_owed;
  logic            [ Voqs-1:0]              voq_written;
  logic                                     written_valid;
  vidx_t                                    written_index;
  logic                                     clearing;
  fl_pkg::card_t                            clearing_card;
  logic                                     clear_pending;
  logic            [Cards-1:0]              clear_hold;
  logic                                     entries_idle;
  logic            [Cards-1:0]              dest_ok;
  logic            [Cards-1:0]              dest_elig;
  logic            [Cards-1:0][PerCard-1:0] elig;

  // ==========================================================================
  // Commits
  // ==========================================================================

  logic            [Slots-1:0]              slot_owned;
  fl_pkg::fl_voq_t [Slots-1:0]              slot_voq;
  deq_cfwd_t                                cfwd;
  logic                                     commit_set_data;
  logic                                     commit_set_ready;
  logic                                     commit_set_owed;
  vidx_t                                    commit_index;
  logic                                     tail_rd_valid;
  vidx_t                                    tail_rd_index;
  logic                                     tail_rd_init;
  logic                                     wb_pend_valid;
  vidx_t                                    wb_pend_index;
  logic                                     wb_pend_data;
  logic            [ Voqs-1:0]              voq_committed;
  deq_tail_t                                tail_rd_tail;
  fl_pkg::page_t                            tail_rd_restart;

  fl_deq_commit #(
      .CFG     (CFG),
      .commit_t(commit_t)
  ) u_commit (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_valid(commit_valid),
      .commit      (commit),
      .has_data    (voq_data),
      .pend_valid  (wb_pend_valid),
      .pend_index  (wb_pend_index),
      .pend_data   (wb_pend_data),
      .slot_owned  (slot_owned),
      .slot_voq    (slot_voq),
      .cfwd        (cfwd),
      .set_data    (commit_set_data),
      .set_ready   (commit_set_ready),
      .set_owed    (commit_set_owed),
      .set_index   (commit_index),
      .rd_valid    (tail_rd_valid),
      .rd_index    (tail_rd_index),
      .rd_init     (tail_rd_init),
      .rd_tail     (tail_rd_tail),
      .rd_restart  (tail_rd_restart),
      .committed   (voq_committed)
  );

  // ==========================================================================
  // Picks and slot allocation
  // ==========================================================================

  logic            [   Slots-1:0] slot_busy;
  logic                           mark_valid;
  vidx_t                          mark_index;
  logic            [CardIdxW-1:0] mark_dest;
  logic            [ PerCard-1:0] mark_onehot;
  logic                           unmark_valid;
  vidx_t                          unmark_index;
  logic            [   Slots-1:0] alloc;
  fl_pkg::fl_voq_t                pick_voq;
  logic                           waiting;
  logic            [   Slots-1:0] slot_written;
  logic            [   Slots-1:0] slot_committed;

  fl_deq_alloc #(
      .CFG(CFG)
  ) u_alloc (
      .clk           (clk),
      .rst_n         (rst_n),
      .dest_elig     (dest_elig),
      .dest_ok       (dest_ok),
      .clear_pending (clear_pending),
      .elig          (elig),
      .ready         (voq_ready),
      .credit        (voq_credit),
      .slot_busy     (slot_busy),
      .slot_voq      (slot_voq),
      .alloc         (alloc),
      .alloc_voq     (pick_voq),
      .waiting       (waiting),
      .mark_valid    (mark_valid),
      .mark_index    (mark_index),
      .mark_dest     (mark_dest),
      .mark_onehot   (mark_onehot),
      .unmark_valid  (unmark_valid),
      .unmark_index  (unmark_index),
      .written       (voq_written),
      .written_valid (written_valid),
      .written_index (written_index),
      .committed     (voq_committed),
      .commit_valid  (cfwd.valid),
      .commit_voq    (cfwd.voq),
      .slot_written  (slot_written),
      .slot_committed(slot_committed)
  );

  // ==========================================================================
  // Slots and their arbiters
  // ==========================================================================

  logic          [Slots-1:0] load_req;
  logic          [Slots-1:0] load_grant;
  logic          [Slots-1:0] load_valid;
  deq_head_t                 load_head;
  deq_tail_t                 load_tail;
  fl_pkg::page_t             load_restart;
  logic                      load_taken;
  vidx_t                     load_index;
  logic                      load_owed;
  logic          [Slots-1:0] grant_fwd;
  logic          [Slots-1:0] seal_fwd;
  logic          [Slots-1:0] wb_req;
  deq_head_t     [Slots-1:0] wb_head;
  logic          [Slots-1:0] wb_data;
  logic          [Slots-1:0] wb_ready;
  logic          [Slots-1:0] wb_credit;
  logic          [Slots-1:0] wb_owed;
  logic          [Slots-1:0] wb_park;
  fl_pkg::page_t [Slots-1:0] wb_park_page;
  logic          [Slots-1:0] wb_grant;
  logic          [Slots-1:0] stat_req;
  deq_stat_raw_t [Slots-1:0] stat_raw;
  logic          [Slots-1:0] stat_grant;
  logic                      grant_out_valid;
  grant_t                    grant_out;
  seal_rsp_t                 seal_op_rsp;
  logic                      decide_valid;
  fl_pkg::card_t             decide_card;

  fl_deq_slots #(
      .CFG        (CFG),
      .meta_t     (meta_t),
      .rd_req_t   (rd_req_t),
      .MetaLatency(MetaLatency)
  ) u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc        (alloc),
      .alloc_voq    (pick_voq),
      .slot_busy    (slot_busy),
      .slot_owned   (slot_owned),
      .slot_voq     (slot_voq),
      .dest_ok      (dest_ok),
      .waiting      (waiting),
      .load_req     (load_req),
      .load_grant   (load_grant),
      .load_valid   (load_valid),
      .load_head    (load_head),
      .load_tail    (load_tail),
      .load_restart (load_restart),
      .load_owed    (load_owed),
      .cfwd         (cfwd),
      .grant_fwd    (grant_fwd),
      .grant_granted(grant_out.granted),
      .grant_close  (grant_out.close),
      .seal_fwd     (seal_fwd),
      .seal_ok      (seal_op_rsp.ok),
      .seal_page    (seal_op_rsp.page),
      .clear_valid  (peer.clear_valid),
      .clear_card   (peer.clear_card),
      .meta_rd_valid(meta_rd_valid),
      .meta_rd_page (meta_rd_page),
      .meta_rd_data (meta_rd_data),
      .decide_valid (decide_valid),
      .decide_card  (decide_card),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .wb_req       (wb_req),
      .wb_head      (wb_head),
      .wb_data      (wb_data),
      .wb_ready     (wb_ready),
      .wb_credit    (wb_credit),
      .wb_owed      (wb_owed),
      .wb_park      (wb_park),
      .wb_park_page (wb_park_page),
      .wb_grant     (wb_grant),
      .stat_req     (stat_req),
      .stat_raw     (stat_raw),
      .stat_grant   (stat_grant)
  );

  // ==========================================================================
  // Grants and peer clears
  // ==========================================================================

  logic           grant_take;
  logic           grant_out_written;
  logic           clear_take;
  logic [PcW-1:0] clear_pc;
  logic           clear_written;

  fl_deq_grants #(
      .CFG    (CFG),
      .grant_t(grant_t)
  ) u_grants (
      .clk          (clk),
      .rst_n        (rst_n),
      .peer         (peer),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant        (grant),
      .apply_valid  (grant_out_valid),
      .apply_grant  (grant_out),
      .apply_written(grant_out_written),
      .apply_take   (grant_take),
      .written      (voq_written),
      .written_valid(written_valid),
      .written_index(written_index),
      .clearing     (clearing),
      .clearing_card(clearing_card),
      .clear_pc     (clear_pc),
      .clear_written(clear_written),
      .clear_take   (clear_take),
      .clear_pending(clear_pending),
      .entries_idle (entries_idle),
      .clear_hold   (clear_hold)
  );

  // ==========================================================================
  // Seal timers
  // ==========================================================================

  logic            park_valid;
  logic            park_room;
  fl_pkg::fl_voq_t park_voq;
  fl_pkg::page_t   park_page;
  fl_pkg::fl_voq_t check_voq;
  logic            seal_op_valid;
  logic            seal_take;

  fl_deq_seal #(
      .CFG       (CFG),
      .seal_req_t(seal_req_t),
      .seal_rsp_t(seal_rsp_t)
  ) u_seal (
      .clk           (clk),
      .rst_n         (rst_n),
      .seal_wait     (seal_wait_q),
      .park_valid    (park_valid),
      .park_room     (park_room),
      .park_voq      (park_voq),
      .park_page     (park_page),
      .check_voq     (check_voq),
      .check_parked  (voq_data[index_of(check_voq)] && !voq_ready[index_of(check_voq)]),
      .seal_req_valid(seal_req_valid),
      .seal_req_ready(seal_req_ready),
      .seal_req      (seal_req),
      .seal_rsp_valid(seal_rsp_valid),
      .seal_rsp      (seal_rsp),
      .op_valid      (seal_op_valid),
      .op_grant      (seal_take),
      .op_rsp        (seal_op_rsp)
  );

  // ==========================================================================
  // Status scan and refresh sweep
  // ==========================================================================

  logic  scan_valid;
  vidx_t scan_index;
  logic  scan_busy;
  logic  scan_take;
  logic  scan_done;
  logic  sweep;

  fl_deq_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .refresh_interval(refresh_interval_q),
      .owed            (voq_owed),
      .busy            (voq_busy),
      .scan_valid      (scan_valid),
      .scan_index      (scan_index),
      .scan_busy       (scan_busy),
      .scan_take       (scan_take),
      .sweep           (sweep)
  );

  // ==========================================================================
  // Head and credit table
  // ==========================================================================

  logic                    wb_valid;
  vidx_t                   wb_index;
  logic                    wb_set_data;
  logic                    wb_set_ready;
  logic                    wb_set_credit;
  logic                    wb_set_owed;
  logic                    upd_valid;
  vidx_t                   upd_index;
  logic                    upd_credit_valid;
  logic                    upd_credit;
  logic                    upd_ready;
  logic                    upd_owed;
  logic                    entry_valid;
  logic                    entry_ready;
  fl_deq_pkg::deq_status_t entry;

  fl_deq_table #(
      .CFG       (CFG),
      .grant_t   (grant_t),
      .seal_rsp_t(seal_rsp_t)
  ) u_table (
      .clk             (clk),
      .rst_n           (rst_n),
      .slot_owned      (slot_owned),
      .slot_voq        (slot_voq),
      .wb_req          (wb_req),
      .wb_head         (wb_head),
      .wb_data         (wb_data),
      .wb_ready        (wb_ready),
      .wb_credit       (wb_credit),
      .wb_owed         (wb_owed),
      .wb_park         (wb_park),
      .wb_park_page    (wb_park_page),
      .wb_grant        (wb_grant),
      .load_req        (load_req),
      .load_grant      (load_grant),
      .load_valid      (load_valid),
      .load_head       (load_head),
      .load_tail       (load_tail),
      .load_restart    (load_restart),
      .load_taken      (load_taken),
      .load_index      (load_index),
      .stat_req        (stat_req),
      .stat_raw        (stat_raw),
      .stat_grant      (stat_grant),
      .grant_fwd       (grant_fwd),
      .seal_fwd        (seal_fwd),
      .clear_valid     (clearing),
      .clear_index     ({clearing_card[CardIdxW-1:0], clear_pc}),
      .clear_written   (clear_written),
      .clear_take      (clear_take),
      .seal_valid      (seal_op_valid),
      .seal_rsp        (seal_op_rsp),
      .seal_take       (seal_take),
      .grant_valid     (grant_out_valid),
      .grant           (grant_out),
      .grant_written   (grant_out_written),
      .grant_take      (grant_take),
      .scan_valid      (scan_valid),
      .scan_index      (scan_index),
      .scan_busy       (scan_busy),
      .scan_take       (scan_take),
      .scan_done       (scan_done),
      .has_data        (voq_data),
      .park_room       (park_room),
      .tail_rd_valid   (tail_rd_valid),
      .tail_rd_index   (tail_rd_index),
      .tail_rd_init    (tail_rd_init),
      .committed       (voq_committed),
      .slot_written    (slot_written),
      .slot_committed  (slot_committed),
      .tail_rd_tail    (tail_rd_tail),
      .tail_rd_restart (tail_rd_restart),
      .wb_valid        (wb_valid),
      .wb_index        (wb_index),
      .wb_set_data     (wb_set_data),
      .wb_set_ready    (wb_set_ready),
      .wb_set_credit   (wb_set_credit),
      .wb_set_owed     (wb_set_owed),
      .park_valid      (park_valid),
      .park_voq        (park_voq),
      .park_page       (park_page),
      .upd_valid       (upd_valid),
      .upd_index       (upd_index),
      .upd_credit_valid(upd_credit_valid),
      .upd_credit      (upd_credit),
      .upd_ready       (upd_ready),
      .upd_owed        (upd_owed),
      .written_valid   (written_valid),
      .written_index   (written_index),
      .written         (voq_written),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry           (entry),
      .entries_idle    (entries_idle)
  );

  // A status owed when the VOQ is loaded moves into the slot. A grant flag
  // update is applied a cycle late and may not be in the flops yet.
  assign load_owed = voq_owed[load_index] || (upd_valid && upd_owed && upd_index == load_index);

  // ==========================================================================
  // Flag updates
  // ==========================================================================

  fl_deq_flags #(
      .CFG(CFG)
  ) u_flags (
      .clk             (clk),
      .rst_n           (rst_n),
      .peer            (peer),
      .dst_reachable   (dst_reachable),
      .clearing        (clearing),
      .clearing_card   (clearing_card),
      .clear_hold      (clear_hold),
      .wb_op_valid     (wb_valid),
      .wb_op_index     (wb_index),
      .wb_op_data      (wb_set_data),
      .wb_op_ready     (wb_set_ready),
      .wb_op_credit    (wb_set_credit),
      .wb_op_owed      (wb_set_owed),
      .mark_valid      (mark_valid),
      .mark_dest       (mark_dest),
      .mark_onehot     (mark_onehot),
      .unmark_valid    (unmark_valid),
      .unmark_index    (unmark_index),
      .commit_set_data (commit_set_data),
      .commit_set_ready(commit_set_ready),
      .commit_set_owed (commit_set_owed),
      .commit_index    (commit_index),
      .upd_valid       (upd_valid),
      .upd_index       (upd_index),
      .upd_credit_valid(upd_credit_valid),
      .upd_credit      (upd_credit),
      .upd_ready       (upd_ready),
      .upd_owed        (upd_owed),
      .sweep           (sweep),
      .scan_done       (scan_done),
      .scan_index      (scan_index),
      .load_taken      (load_taken),
      .load_index      (load_index),
      .written_valid   (written_valid),
      .written_index   (written_index),
      .pend_valid      (wb_pend_valid),
      .pend_index      (wb_pend_index),
      .pend_data       (wb_pend_data),
      .data            (voq_data),
      .ready           (voq_ready),
      .credit          (voq_credit),
      .busy            (voq_busy),
      .owed            (voq_owed),
      .written         (voq_written),
      .dest_ok         (dest_ok),
      .dest_elig       (dest_elig),
      .elig            (elig)
  );

  // ==========================================================================
  // Status cells
  // ==========================================================================

  logic [fl_pkg::MaxCards-1:0] status_hold;

  always_comb begin
    status_hold            = '0;
    status_hold[Cards-1:0] = clear_hold;
  end

  fl_deq_status #(
      .CFG        (CFG),
      .ctrl_cell_t(ctrl_cell_t)
  ) u_status (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctrl_wait (ctrl_wait_q),
      .peer_up   (peer.up),
      .clear_hold(status_hold),
      .in_valid  (entry_valid),
      .in_ready  (entry_ready),
      .in_entry  (entry),
      .out_valid (status_cell_valid),
      .out_ready (status_cell_ready),
      .out_cell  (status_cell)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rd_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("read request changed before it was taken");

  a_grant_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !grant_ready |=> grant_valid && $stable(
      grant
  ))
  else $error("grant changed before it was taken");

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_cell_valid && !status_cell_ready |=> status_cell_valid && $stable(
      status_cell
  ))
  else $error("status cell changed before it was taken");

  a_seal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_req_valid && !seal_req_ready |=> seal_req_valid && $stable(
      seal_req
  ))
  else $error("seal request changed before it was taken");

  // Flow cell count per VOQ, from 0 after reset and after the card's clear
  logic                    rd_taken;
  vidx_t                   rd_index;
  logic         [Voqs-1:0] fcc_seen_q;
  fl_pkg::fcc_t            fcc_last_q [Voqs];
  logic                    fcc_seen;
  fl_pkg::fcc_t            fcc_last;
  fl_pkg::fcc_t            fcc_expect;

  assign rd_taken   = rd_req_valid && rd_req_ready;
  assign rd_index   = index_of(rd_req.voq);

  // The assertion reads the indexed entries, because the simulator copies
  // every variable that a concurrent assertion names at each time step
  assign fcc_seen   = fcc_seen_q[rd_index];
  assign fcc_last   = fcc_last_q[rd_index];
  assign fcc_expect = fcc_seen ? fl_pkg::fcc_t'(fcc_last + 1'b1) : '0;

  // A cell taken in the cycle of its card's clear was decided before it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fcc_seen_q <= '0;
    end else begin
      if (rd_taken) begin
        fcc_seen_q[rd_index] <= 1'b1;
      end
      if (peer.clear_valid && int'(peer.clear_card) < Cards) begin
        fcc_seen_q[peer.clear_card[CardIdxW-1:0]*PerCard+:PerCard] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_taken) begin
      fcc_last_q[rd_index] <= rd_req.fcc;
    end
  end

  a_fcc_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) rd_taken |-> rd_req.fcc == fcc_expect)
  else $error("VOQ %0h sent flow cell count %0d, expected %0d", rd_req.voq, rd_req.fcc, fcc_expect);

  // First status after reset or the card's clear: sent and returned of zero
  // for a VOQ that no grant has reached since
  logic  [Voqs-1:0] restarted_q;
  vidx_t            grant_index;

  assign grant_index = {grant_out.card[CardIdxW-1:0], grant_out.port, grant_out.cls};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= '1;
    end else begin
      if (status_cell_valid && status_cell_ready) begin
        for (int i = 0; i < fl_pkg::CtrlEntries; i++) begin
          if (i < int'(status_cell.count)) begin
            vidx_t status_index;
            status_index = {
              status_cell.dst[CardIdxW-1:0], status_cell.entries[i].port, status_cell.entries[i].cls
            };
            if (restarted_q[status_index]) begin
              a_restart_status_zero :
              assert (status_cell.entries[i].b == '0 && status_cell.entries[i].c == '0)
              else
                $error(
                    "VOQ %0h first status after reset or a clear reports sent %0d returned %0d",
                    status_index,
                    status_cell.entries[i].b,
                    status_cell.entries[i].c
                );
            end
            restarted_q[status_index] <= 1'b0;
          end
        end
      end
      if (grant_take) begin
        restarted_q[grant_index] <= 1'b0;
      end
      if (peer.clear_valid && int'(peer.clear_card) < Cards) begin
        restarted_q[peer.clear_card[CardIdxW-1:0]*PerCard+:PerCard] <= '1;
      end
    end
  end

  a_mark_free :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> !voq_busy[mark_index])
  else $error("pick of a VOQ already held or in flight");

  // A decision sees the card state of two cycles before
  logic [fl_pkg::MaxCards-1:0] usable_d1;
  logic [fl_pkg::MaxCards-1:0] usable_d2;

  always_ff @(posedge clk) begin
    usable_d1 <= peer.up & dst_reachable;
    usable_d2 <= usable_d1;
  end

  a_send_card_up :
  assert property (@(posedge clk) disable iff (!rst_n) decide_valid |-> usable_d2[decide_card])
  else $error("cell decided for a card that was down or unreachable");

  for (genvar a = 0; a < Slots; a++) begin : g_slot_pairs
    for (genvar b = a + 1; b < Slots; b++) begin : g_other
      a_distinct_voqs :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_busy[a] && slot_busy[b] |-> slot_voq[a] != slot_voq[b])
      else $error("one VOQ held by slots %0d and %0d", a, b);
    end
  end
`endif

endmodule
