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
  localparam int SlotW = fl_deq_pkg::SlotW;
  localparam int Cards = CFG.cards;
  localparam int CardIdxW = $clog2(Cards);
  localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW;
  localparam int PerCard = 1 << PcW;
  localparam int Voqs = Cards * PerCard;
  localparam int VoqIdxW = CardIdxW + PcW;

  // Cycles from meta_rd_valid to meta_rd_data, fixed by fl_adm. A single VOQ
  // sends one cell every MetaLatency cycles, since each link is read in turn.
  localparam int MetaLatency = 2;

  typedef logic [VoqIdxW-1:0] vidx_t;

  function automatic vidx_t index_of(fl_pkg::fl_voq_t voq);
    return {voq.dst[CardIdxW-1:0], voq.port, voq.cls};
  endfunction

  // ==========================================================================
  // VOQ state in flops
  // ==========================================================================

  // data: pages queued, ready: a page may be sendable (not parked for a
  // seal), credit: positive balance, busy: held by a slot or a pick in
  // flight, owed: a status entry is due, written: the head table entry exists
  logic          [ Voqs-1:0]              data_q;
  logic          [ Voqs-1:0]              ready_q;
  logic          [ Voqs-1:0]              credit_q;
  logic          [ Voqs-1:0]              busy_q;
  logic          [ Voqs-1:0]              owed_q;
  logic          [ Voqs-1:0]              written_q;

  // ==========================================================================
  // Destinations
  // ==========================================================================

  logic                                   clearing_q;
  fl_pkg::card_t                          clearing_card_q;
  logic          [Cards-1:0]              dest_ok;
  logic          [Cards-1:0]              dest_elig_q;
  logic          [Cards-1:0]              up_q;
  logic          [Cards-1:0][PerCard-1:0] elig;

  always_comb begin
    for (int d = 0; d < Cards; d++) begin
      dest_ok[d] = peer.up[d] && dst_reachable[d] && !(clearing_q && int'(clearing_card_q) == d);
      elig[d]    = ready_q[d*PerCard+:PerCard] & credit_q[d*PerCard+:PerCard] &
                   ~busy_q[d*PerCard+:PerCard];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dest_elig_q <= '0;
      up_q        <= '0;
    end else begin
      up_q <= peer.up[Cards-1:0];
      for (int d = 0; d < Cards; d++) begin
        dest_elig_q[d] <= dest_ok[d] && (elig[d] != '0);
      end
    end
  end

  // ==========================================================================
  // Commits
  // ==========================================================================

  logic            [Slots-1:0] slot_owned;
  fl_pkg::fl_voq_t [Slots-1:0] slot_voq;
  deq_cfwd_t                   cfwd;
  logic                        commit_set_data;
  logic                        commit_set_ready;
  logic                        commit_set_owed;
  vidx_t                       commit_index;
  logic                        tail_rd_valid;
  vidx_t                       tail_rd_index;
  deq_tail_t                   tail_rd_tail;
  fl_pkg::page_t               tail_rd_restart;

  fl_deq_commit #(
      .CFG     (CFG),
      .commit_t(commit_t)
  ) u_commit (
      .clk         (clk),
      .rst_n       (rst_n),
      .commit_valid(commit_valid),
      .commit      (commit),
      .has_data    (data_q),
      .slot_owned  (slot_owned),
      .slot_voq    (slot_voq),
      .cfwd        (cfwd),
      .set_data    (commit_set_data),
      .set_ready   (commit_set_ready),
      .set_owed    (commit_set_owed),
      .set_index   (commit_index),
      .rd_valid    (tail_rd_valid),
      .rd_index    (tail_rd_index),
      .rd_tail     (tail_rd_tail),
      .rd_restart  (tail_rd_restart)
  );

  // ==========================================================================
  // Picks
  // ==========================================================================

  logic            [Slots-1:0] slot_busy;
  logic            [      2:0] free_slots;
  logic                        mark_valid;
  vidx_t                       mark_index;
  logic                        unmark_valid;
  vidx_t                       unmark_index;
  logic                        pick_valid;
  vidx_t                       pick_index;
  logic            [Slots-1:0] alloc;
  fl_pkg::fl_voq_t             pick_voq;

  always_comb begin
    free_slots = '0;
    for (int s = 0; s < Slots; s++) begin
      free_slots += 3'(!slot_busy[s]);
    end
  end

  // Eligible VOQs wait while every slot is held
  logic waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= (dest_elig_q != '0) && (free_slots == '0);
    end
  end

  fl_deq_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .dest_elig   (dest_elig_q),
      .dest_ok     (dest_ok),
      .elig        (elig),
      .ready       (ready_q),
      .credit      (credit_q),
      .free_slots  (free_slots),
      .mark_valid  (mark_valid),
      .mark_index  (mark_index),
      .unmark_valid(unmark_valid),
      .unmark_index(unmark_index),
      .pick_valid  (pick_valid),
      .pick_index  (pick_index)
  );

  assign pick_voq.dst  = fl_pkg::card_t'(pick_index[VoqIdxW-1:PcW]);
  assign pick_voq.port = pick_index[PcW-1:fl_pkg::ClassW];
  assign pick_voq.cls  = pick_index[fl_pkg::ClassW-1:0];

  always_comb begin
    alloc = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        alloc = '0;
        alloc[s] = pick_valid;
      end
    end
  end

  // ==========================================================================
  // Slots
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
  logic          [Slots-1:0] slot_dest_ok;
  logic          [Slots-1:0] meta_req;
  fl_pkg::page_t [Slots-1:0] meta_page;
  logic          [Slots-1:0] meta_grant;
  logic          [Slots-1:0] meta_ret;
  logic          [Slots-1:0] send_req;
  rd_req_t       [Slots-1:0] send_cell;
  logic          [Slots-1:0] send_grant;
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

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    assign slot_dest_ok[s] = dest_ok[slot_voq[s].dst[CardIdxW-1:0]];

    fl_deq_slot #(
        .CFG     (CFG),
        .meta_t  (meta_t),
        .rd_req_t(rd_req_t)
    ) u_slot (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (alloc[s]),
        .alloc_voq    (pick_voq),
        .busy         (slot_busy[s]),
        .owned        (slot_owned[s]),
        .voq          (slot_voq[s]),
        .load_req     (load_req[s]),
        .load_grant   (load_grant[s]),
        .load_valid   (load_valid[s]),
        .load_head    (load_head),
        .load_tail    (load_tail),
        .load_restart (load_restart),
        .load_owed    (load_owed),
        .cfwd         (cfwd),
        .grant_fwd    (grant_fwd[s]),
        .grant_granted(grant_out.granted),
        .grant_close  (grant_out.close),
        .seal_fwd     (seal_fwd[s]),
        .seal_ok      (seal_op_rsp.ok),
        .seal_page    (seal_op_rsp.page),
        .clear_valid  (peer.clear_valid),
        .clear_card   (peer.clear_card),
        .dest_ok      (slot_dest_ok[s]),
        .waiting      (waiting_q),
        .meta_req     (meta_req[s]),
        .meta_page    (meta_page[s]),
        .meta_grant   (meta_grant[s]),
        .meta_ret     (meta_ret[s]),
        .meta_data    (meta_rd_data),
        .send_req     (send_req[s]),
        .send_cell    (send_cell[s]),
        .send_grant   (send_grant[s]),
        .wb_req       (wb_req[s]),
        .wb_head      (wb_head[s]),
        .wb_data      (wb_data[s]),
        .wb_ready     (wb_ready[s]),
        .wb_credit    (wb_credit[s]),
        .wb_owed      (wb_owed[s]),
        .wb_park      (wb_park[s]),
        .wb_park_page (wb_park_page[s]),
        .wb_grant     (wb_grant[s]),
        .stat_req     (stat_req[s]),
        .stat_raw     (stat_raw[s]),
        .stat_grant   (stat_grant[s])
    );
  end

  // A status owed when the VOQ is loaded moves into the slot
  assign load_owed = owed_q[load_index];

  // ==========================================================================
  // Cell decisions, one a cycle over the slots
  // ==========================================================================

  logic [SlotW-1:0] send_turn_q;
  logic [SlotW-1:0] send_pick;
  logic             send_any;
  logic             rd_in_ready;

  always_comb begin
    send_any  = 1'b0;
    send_pick = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (send_req[send_turn_q+SlotW'(k)]) begin
        send_any  = 1'b1;
        send_pick = send_turn_q + SlotW'(k);
      end
    end
    send_grant = '0;
    send_grant[send_pick] = send_any && rd_in_ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_turn_q <= '0;
    end else if (send_any && rd_in_ready) begin
      send_turn_q <= send_pick + 1'b1;
    end
  end

  fl_skid #(
      .T(rd_req_t)
  ) u_rd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_any && rd_in_ready),
      .in_ready (rd_in_ready),
      .in_data  (send_cell[send_pick]),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data (rd_req)
  );

  // ==========================================================================
  // Metadata reads, one a cycle over the slots
  // ==========================================================================

  logic [      SlotW-1:0] meta_turn_q;
  logic [      SlotW-1:0] meta_pick;
  logic                   meta_any;
  logic [MetaLatency-1:0] ret_valid_q;
  logic [      SlotW-1:0] ret_slot_q  [MetaLatency];

  always_comb begin
    meta_any  = 1'b0;
    meta_pick = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (meta_req[meta_turn_q+SlotW'(k)]) begin
        meta_any  = 1'b1;
        meta_pick = meta_turn_q + SlotW'(k);
      end
    end
    meta_grant = '0;
    meta_grant[meta_pick] = meta_any;
    meta_ret = '0;
    meta_ret[ret_slot_q[MetaLatency-1]] = ret_valid_q[MetaLatency-1];
  end

  assign meta_rd_valid = meta_any;
  assign meta_rd_page  = meta_page[meta_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_turn_q <= '0;
      ret_valid_q <= '0;
    end else begin
      if (meta_any) begin
        meta_turn_q <= meta_pick + 1'b1;
      end
      ret_valid_q <= MetaLatency'({ret_valid_q, meta_any});
    end
  end

  always_ff @(posedge clk) begin
    ret_slot_q[0] <= meta_pick;
    for (int i = 1; i < MetaLatency; i++) begin
      ret_slot_q[i] <= ret_slot_q[i-1];
    end
  end

  // ==========================================================================
  // Grants, dropped here when the card is not up
  // ==========================================================================

  logic grant_take;
  logic grant_card_up;
  logic grant_hold;
  logic clear_queue_valid;

  fl_fifo #(
      .T    (grant_t),
      .Depth(4)
  ) u_grants (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (grant_ready),
      .in_data  (grant),
      .out_valid(grant_out_valid),
      .out_ready(grant_take || !grant_card_up),
      .out_data (grant_out),
      .count    ()
  );

  assign grant_card_up = int'(grant_out.card) < Cards && peer.up[grant_out.card];

  // A card may come up with its clear, so a grant behind a clear is from the
  // new session. Grants wait while a clear is queued or running, because the
  // walk would zero a grant applied ahead of it.
  assign grant_hold = clearing_q || clear_queue_valid;

  // ==========================================================================
  // Peer clear: the slots apply it at once, the table one VOQ a cycle
  // ==========================================================================

  logic                    clear_take;
  logic          [PcW-1:0] clear_pc_q;
  fl_pkg::card_t           clear_queue_card;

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
      .seal_wait     (regs.seal_wait),
      .park_valid    (park_valid),
      .park_room     (park_room),
      .park_voq      (park_voq),
      .park_page     (park_page),
      .check_voq     (check_voq),
      .check_parked  (data_q[index_of(check_voq)] && !ready_q[index_of(check_voq)]),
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
  logic  scan_take;
  logic  scan_done;
  logic  sweep;

  fl_deq_scan #(
      .CFG(CFG)
  ) u_scan (
      .clk             (clk),
      .rst_n           (rst_n),
      .refresh_interval(regs.refresh_interval),
      .owed            (owed_q),
      .busy            (busy_q),
      .scan_valid      (scan_valid),
      .scan_index      (scan_index),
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
  logic                    written_valid;
  vidx_t                   written_index;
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
      .clear_valid     (clearing_q),
      .clear_index     ({clearing_card_q[CardIdxW-1:0], clear_pc_q}),
      .clear_take      (clear_take),
      .seal_valid      (seal_op_valid),
      .seal_rsp        (seal_op_rsp),
      .seal_take       (seal_take),
      .grant_valid     (grant_out_valid && grant_card_up && !grant_hold),
      .grant           (grant_out),
      .grant_take      (grant_take),
      .scan_valid      (scan_valid),
      .scan_index      (scan_index),
      .scan_take       (scan_take),
      .scan_done       (scan_done),
      .has_data        (data_q),
      .busy            (busy_q),
      .park_room       (park_room),
      .tail_rd_valid   (tail_rd_valid),
      .tail_rd_index   (tail_rd_index),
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
      .written         (written_q),
      .entry_valid     (entry_valid),
      .entry_ready     (entry_ready),
      .entry           (entry)
  );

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
      if (mark_valid) begin
        busy_q[mark_index] <= 1'b1;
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
      // entries dropped while a card was down are owed again when it comes up
      for (int d = 0; d < Cards; d++) begin
        if (peer.up[d] && !up_q[d]) begin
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

  // ==========================================================================
  // Status cells
  // ==========================================================================

  fl_deq_status #(
      .CFG        (CFG),
      .ctrl_cell_t(ctrl_cell_t)
  ) u_status (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl_wait(regs.ctrl_wait),
      .peer_up  (peer.up),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_entry (entry),
      .out_valid(status_cell_valid),
      .out_ready(status_cell_ready),
      .out_cell (status_cell)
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

  a_mark_free :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> !busy_q[mark_index])
  else $error("pick of a VOQ already held or in flight");

  a_alloc_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> alloc != '0)
  else $error("pick accepted with no free slot");

  a_send_card_up :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_any && rd_in_ready |-> peer.up[send_cell[send_pick].voq.dst] &&
      dst_reachable[send_cell[send_pick].voq.dst])
  else $error("cell decided for a card that is down or unreachable");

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
