// =============================================================================
// fl_spray.sv  Fabric transmit: stamping, link choice, serialization
// =============================================================================

module fl_spray #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type dcell_t = fl_pkg::fl_dcell_t,
    parameter type ctrl_cell_t = fl_pkg::fl_ctrl_cell_t,
    parameter type reach_t = fl_pkg::fl_reach_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  fl_pkg::card_t                                        card_id,
    input  fl_pkg::fl_regs_t                                     regs,
    input  fl_pkg::fl_peer_t                                     peer,
    input  logic                   [                 7:0]        link_up,
    input  logic                                                 dcell_valid,
    output logic                                                 dcell_ready,
    input  dcell_t                                               dcell,
    input  logic                                                 status_cell_valid,
    output logic                                                 status_cell_ready,
    input  ctrl_cell_t                                           status_cell,
    input  logic                                                 credit_cell_valid,
    output logic                                                 credit_cell_ready,
    input  ctrl_cell_t                                           credit_cell,
    input  logic                   [                 7:0]        link_fc,
    input  logic                                                 reach_valid,
    input  reach_t                                               reach,
    output logic                   [fl_pkg::MaxCards-1:0]        dst_reachable,
    output logic                   [                 7:0]        link_tx_valid,
    input  logic                   [                 7:0]        link_tx_ready,
    output logic                   [                 7:0][255:0] link_tx_data,
    output fl_pkg::fl_spray_stat_t                               stat
);

  import fl_pkg::*;

  // Two cells a link: the one on the wire and the next, which is enough for
  // eight links to drain one cell a cycle without an idle cell between.
  localparam int LinkDepth = 2;
  localparam int BacklogBits = $clog2(LinkDepth + 1);
  localparam int CardIdxW = (CFG.cards > 1) ? $clog2(CFG.cards) : 1;

  // Room for every cell the link queues hold and the one in the place
  // stage. A new cell enters the place stage only while no taken-back cell
  // waits, so the queue of taken-back cells can never fill, and a take-back
  // never waits for the place stage, which may itself wait for that link.
  localparam int RespraySlots = NumLinks * LinkDepth + 1;
  localparam int RespraySlotBits = $clog2(RespraySlots + 1);

  typedef struct packed {
    logic [PayloadBits-1:0] payload;
    fl_hdr_t                hdr;
  } link_cell_t;

  typedef struct packed {
    logic   prev_valid;
    port_t  prev_port;
    class_t prev_cls;
    fcc_t   prev_fcc;
    logic   prev2_valid;
    port_t  prev2_port;
    class_t prev2_cls;
    seq_t   next_seq;
  } dst_state_t;

  // ===========================================================================
  // Link state inputs
  // ===========================================================================

  // Link state, flow control and the link mask are registered on entry,
  // because they fan out to every link, the respray arbiter and the place
  // stage. Flow control then acts one cycle later, which adds at most one
  // cell to what a link has in flight.
  logic [ NumLinks-1:0] link_up_q;
  logic [ NumLinks-1:0] link_mask_q;
  logic [ NumLinks-1:0] link_fc_q;
  logic [CFG.cards-1:0] peer_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q   <= '0;
      link_mask_q <= '0;
      link_fc_q   <= '0;
      peer_up_q   <= '0;
    end else begin
      link_up_q   <= link_up;
      link_mask_q <= regs.link_mask;
      link_fc_q   <= link_fc;
      peer_up_q   <= peer.up[CFG.cards-1:0];
    end
  end

  // ===========================================================================
  // New cells: control ahead of data
  // ===========================================================================

  logic       [1:0] ctrl_request;
  logic       [1:0] ctrl_grant;
  logic             ctrl_grant_index;
  logic             ctrl_any;
  link_cell_t       status_new;
  link_cell_t       credit_new;
  link_cell_t       data_new;
  link_cell_t       new_cell;
  logic             new_in_valid;
  logic             new_in_ready;
  logic             new_out_valid;
  logic             new_out_ready;
  link_cell_t       new_out;

  assign ctrl_request = {credit_cell_valid, status_cell_valid};
  assign ctrl_any     = |ctrl_request;

  fl_rr_arb #(
      .N(2)
  ) u_ctrl_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ctrl_request),
      .accept     (new_in_ready),
      .grant      (ctrl_grant),
      .grant_index(ctrl_grant_index)
  );

  // Every source is built into a cell of its own and the arbiter picks one
  // at the end, to keep the valids off the payload clear.
  function automatic link_cell_t ctrl_to_cell(ctrl_cell_t source, card_t src);
    link_cell_t built;
    built             = '0;
    built.hdr.ctype   = CELL_CTRL;
    built.hdr.src     = src;
    built.hdr.dst     = source.dst;
    built.hdr.fill    = source.count;
    built.hdr.restart = source.restart;
    built.payload     = PayloadBits'(source.entries);
    for (int w = 0; w < PayloadWords; w++) begin
      if (word_idx_t'(w) >= source.count) begin
        built.payload[w*WordBits+:WordBits] = '0;
      end
    end
    return built;
  endfunction

  assign status_new = ctrl_to_cell(status_cell, card_id);
  assign credit_new = ctrl_to_cell(credit_cell, card_id);
  assign new_cell   = !ctrl_any ? data_new : ctrl_grant_index ? credit_new : status_new;

  always_comb begin
    data_new               = '0;
    data_new.hdr.ctype     = CELL_DATA;
    data_new.hdr.src       = card_id;
    data_new.hdr.dst       = dcell.voq.dst;
    data_new.hdr.port      = dcell.voq.port;
    data_new.hdr.cls       = dcell.voq.cls;
    data_new.hdr.fcc       = dcell.fcc;
    data_new.hdr.first_off = dcell.first_off;
    data_new.hdr.fill      = dcell.fill;
    data_new.hdr.void_cell = dcell.void_cell;
    data_new.payload       = dcell.payload;
    // words past the fill leave as zero
    for (int w = 0; w < PayloadWords; w++) begin
      if (word_idx_t'(w) >= dcell.fill) begin
        data_new.payload[w*WordBits+:WordBits] = '0;
      end
    end
  end

  // Valid is offered only with ready, so a control cell arriving during a
  // stall can still overtake the data cell that was waiting.
  assign new_in_valid      = (ctrl_any || dcell_valid) && new_in_ready;
  assign status_cell_ready = new_in_ready && ctrl_grant[0];
  assign credit_cell_ready = new_in_ready && ctrl_grant[1];
  assign dcell_ready       = new_in_ready && !ctrl_any;

  fl_skid #(
      .T(link_cell_t)
  ) u_new_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (new_in_valid),
      .in_ready (new_in_ready),
      .in_data  (new_cell),
      .out_valid(new_out_valid),
      .out_ready(new_out_ready),
      .out_data (new_out)
  );

  // ===========================================================================
  // Reachability
  // ===========================================================================

  logic [NumLinks-1:0][CFG.cards-1:0] reach_map;

  fl_spray_reach #(
      .CFG    (CFG),
      .reach_t(reach_t)
  ) u_reach (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (link_up_q),
      .link_mask    (link_mask_q),
      .reach_aging  (regs.reach_aging),
      .reach_valid  (reach_valid),
      .reach        (reach),
      .reach_map    (reach_map),
      .dst_reachable(dst_reachable)
  );

  // ===========================================================================
  // Cells taken back from links that can no longer carry them
  // ===========================================================================

  logic       [       NumLinks-1:0] respray_request;
  logic       [       NumLinks-1:0] respray_grant;
  logic       [       LinkIdxW-1:0] respray_index;
  logic       [       NumLinks-1:0] respray_pop;
  link_cell_t [       NumLinks-1:0] head_cell;
  logic                             respray_in_valid;
  logic                             respray_in_ready;
  logic                             respray_out_valid;
  logic                             respray_out_ready;
  link_cell_t                       respray_out;
  logic       [RespraySlotBits-1:0] respray_count;
  logic                             respray_empty;
  logic                             respray_chosen_q;
  logic       [       NumLinks-1:0] respray_grant_q;
  logic       [       LinkIdxW-1:0] respray_index_q;
  logic                             respray_choose;
  logic                             respray_take;

  // A head is chosen in one cycle and taken in the next, so the wide cell
  // select runs from a register. It is taken only if its link may still
  // give it back, because the head may have become sendable in between.
  assign respray_take   = respray_chosen_q && respray_in_ready;
  assign respray_choose = (|respray_request) && (!respray_chosen_q || respray_in_ready);

  fl_rr_arb #(
      .N(NumLinks)
  ) u_respray_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (respray_request),
      .accept     (respray_choose),
      .grant      (respray_grant),
      .grant_index(respray_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      respray_chosen_q <= 1'b0;
      respray_grant_q  <= '0;
      respray_index_q  <= '0;
    end else if (respray_choose) begin
      respray_chosen_q <= 1'b1;
      respray_grant_q  <= respray_grant;
      respray_index_q  <= respray_index;
    end else if (respray_take) begin
      respray_chosen_q <= 1'b0;
    end
  end

  // Each link checks its own request, which keeps the select by the chosen
  // index off the links' pop enables
  assign respray_pop      = (respray_take ? respray_grant_q : '0) & respray_request;
  assign respray_in_valid = respray_pop != '0;

  fl_fifo #(
      .T    (link_cell_t),
      .Depth(RespraySlots)
  ) u_respray_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (respray_in_valid),
      .in_ready (respray_in_ready),
      .in_data  (head_cell[respray_index_q]),
      .out_valid(respray_out_valid),
      .out_ready(respray_out_ready),
      .out_data (respray_out),
      .count    (respray_count)
  );

  assign respray_empty = respray_count == '0;

  // ===========================================================================
  // Lookup stage: resprayed cells first
  // ===========================================================================

  link_cell_t                candidate;
  logic       [NumLinks-1:0] candidate_reach;
  logic                      candidate_peer_up;
  logic       [NumLinks-1:0] held_reach;
  logic                      held_peer_up;
  logic                      place_ready;

  logic                      place_valid_q;
  link_cell_t                place_cell_q;
  logic                      place_new_q;
  logic       [NumLinks-1:0] place_reach_q;
  logic                      place_peer_up_q;

  assign candidate         = respray_out_valid ? respray_out : new_out;
  assign respray_out_ready = place_ready;
  assign new_out_ready     = place_ready && respray_empty;

  always_comb begin
    candidate_reach   = '0;
    candidate_peer_up = peer.up[candidate.hdr.dst];
    if (int'(candidate.hdr.dst) < CFG.cards) begin
      for (int l = 0; l < NumLinks; l++) begin
        candidate_reach[l] = reach_map[l][CardIdxW'(candidate.hdr.dst)];
      end
    end
  end

  // A cell waiting in the place stage reads its card's bits again every
  // cycle, so it sees a card lost or taken down one cycle later.
  always_comb begin
    held_reach   = '0;
    held_peer_up = peer.up[place_cell_q.hdr.dst];
    if (int'(place_cell_q.hdr.dst) < CFG.cards) begin
      for (int l = 0; l < NumLinks; l++) begin
        held_reach[l] = reach_map[l][CardIdxW'(place_cell_q.hdr.dst)];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_valid_q <= 1'b0;
    end else if (place_ready) begin
      place_valid_q <= respray_out_valid || (new_out_valid && respray_empty);
    end
  end

  always_ff @(posedge clk) begin
    if (place_ready) begin
      place_cell_q <= candidate;
      place_new_q  <= !respray_out_valid;
    end
  end

  always_ff @(posedge clk) begin
    place_reach_q   <= place_ready ? candidate_reach : held_reach;
    place_peer_up_q <= place_ready ? candidate_peer_up : held_peer_up;
  end

  // ===========================================================================
  // Place stage: stamp, choose the link, push
  // ===========================================================================

  logic                                        place_data;
  logic                                        place_in_range;
  logic       [ NumLinks-1:0]                  reach_now;
  logic       [ NumLinks-1:0]                  eligible;
  logic       [ NumLinks-1:0]                  least;
  logic       [ NumLinks-1:0]                  link_request;
  logic       [ NumLinks-1:0]                  link_grant;
  logic       [ LinkIdxW-1:0]                  link_index;
  logic       [ NumLinks-1:0]                  push_ready;
  logic       [ NumLinks-1:0]                  push_valid;
  logic       [ NumLinks-1:0][BacklogBits-1:0] backlog;
  logic                                        drop_peer_down;
  logic                                        discard;
  logic                                        place;
  logic                                        place_done;
  logic                                        take_seq;
  link_cell_t                                  stamped;

  dst_state_t [CFG.cards-1:0]                  state_q;
  dst_state_t                                  state_read;
  logic                                        clear_hit;
  logic                                        update_hit;
  logic                                        update_valid_q;
  card_t                                       update_card_q;
  dst_state_t                                  update_q;
  dst_state_t                                  update_next;

  assign place_data = place_cell_q.hdr.ctype == CELL_DATA;
  assign place_in_range = int'(place_cell_q.hdr.dst) < CFG.cards;

  assign reach_now = place_reach_q & link_up_q & link_mask_q;
  assign eligible = reach_now & ~link_fc_q & push_ready;

  assign drop_peer_down = place_data && !place_peer_up_q;
  assign discard = !drop_peer_down && (reach_now == '0);
  assign place = place_valid_q && !drop_peer_down && (eligible != '0);
  assign place_done = place_valid_q && (drop_peer_down || discard || place);
  assign place_ready = !place_valid_q || place_done;

  // An unreachable data cell still takes its number, so the receiver
  // retires it as a hole.
  assign take_seq = place_valid_q && place_new_q && place_data && place_in_range &&
      !drop_peer_down && (place || discard);

  // least backlogged among the eligible links
  always_comb begin
    least = eligible;
    for (int k = LinkDepth; k >= 0; k--) begin
      logic [NumLinks-1:0] at_most;
      for (int l = 0; l < NumLinks; l++) begin
        at_most[l] = eligible[l] && (backlog[l] <= BacklogBits'(k));
      end
      if (at_most != '0) begin
        least = at_most;
      end
    end
  end

  // Links are requested only for a cell in the place stage. An empty stage
  // holds the reach bits of whatever the idle input showed, which is
  // undefined after reset and whenever no cell is offered.
  assign link_request = place_valid_q ? least : '0;

  fl_rr_arb #(
      .N(NumLinks)
  ) u_link_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (link_request),
      .accept     (place),
      .grant      (link_grant),
      .grant_index(link_index)
  );

  assign push_valid = place ? link_grant : '0;

  // sequence state of the destination, a clear in this cycle applied first
  assign clear_hit  = peer.clear_valid && (peer.clear_card == place_cell_q.hdr.dst);

  // The state of a taken number reaches the table a cycle later, to keep the
  // link choice off the table's write enables. A place to the same card in
  // that cycle reads the pending state instead.
  assign update_hit = update_valid_q && (update_card_q == place_cell_q.hdr.dst);

  always_comb begin
    update_next          = update_q;
    update_next.next_seq = update_q.next_seq + seq_t'(1);
  end

  always_comb begin
    state_read = '0;
    if (place_in_range && !clear_hit) begin
      state_read = update_hit ? update_next : state_q[CardIdxW'(place_cell_q.hdr.dst)];
    end
  end

  always_comb begin
    stamped = place_cell_q;
    if (place_new_q) begin
      stamped.hdr.seq         = state_read.next_seq;
      stamped.hdr.prev_valid  = state_read.prev_valid;
      stamped.hdr.prev_port   = state_read.prev_port;
      stamped.hdr.prev_cls    = state_read.prev_cls;
      stamped.hdr.prev_fcc    = state_read.prev_fcc;
      stamped.hdr.prev2_valid = state_read.prev2_valid;
      stamped.hdr.prev2_port  = state_read.prev2_port;
      stamped.hdr.prev2_cls   = state_read.prev2_cls;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid_q <= 1'b0;
    end else begin
      update_valid_q <= take_seq;
    end
  end

  always_ff @(posedge clk) begin
    if (take_seq) begin
      update_card_q        <= place_cell_q.hdr.dst;
      update_q.next_seq    <= state_read.next_seq;
      update_q.prev_valid  <= 1'b1;
      update_q.prev_port   <= place_cell_q.hdr.port;
      update_q.prev_cls    <= place_cell_q.hdr.cls;
      update_q.prev_fcc    <= place_cell_q.hdr.fcc;
      update_q.prev2_valid <= state_read.prev_valid;
      update_q.prev2_port  <= state_read.prev_port;
      update_q.prev2_cls   <= state_read.prev_cls;
    end
  end

  // A clear in the cycle of the write came after the take, so it wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      for (int c = 0; c < CFG.cards; c++) begin
        if (peer.clear_valid && (peer.clear_card == card_t'(c))) begin
          state_q[c] <= '0;
        end else if (update_valid_q && (update_card_q == card_t'(c))) begin
          state_q[c] <= update_next;
        end
      end
    end
  end

  // ===========================================================================
  // Links
  // ===========================================================================

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    fl_spray_link #(
        .CFG   (CFG),
        .cell_t(link_cell_t),
        .Depth (LinkDepth)
    ) u_link (
        .clk            (clk),
        .rst_n          (rst_n),
        .link_up        (link_up_q[l]),
        .link_enabled   (link_mask_q[l]),
        .link_fc        (link_fc_q[l]),
        .reach_map      (reach_map[l]),
        .peer_up        (peer_up_q),
        .push_valid     (push_valid[l]),
        .push_ready     (push_ready[l]),
        .push_cell      (stamped),
        .backlog        (backlog[l]),
        .respray_request(respray_request[l]),
        .respray_pop    (respray_pop[l]),
        .head_cell      (head_cell[l]),
        .tx_valid       (link_tx_valid[l]),
        .tx_ready       (link_tx_ready[l]),
        .tx_data        (link_tx_data[l])
    );
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat <= '0;
    end else begin
      stat.data_cell        <= place && place_new_q && place_data;
      stat.ctrl_cell        <= place && place_new_q && !place_data;
      stat.unreachable_drop <= place_valid_q && place_data && discard;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_dcell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcell_valid && !dcell_ready |=> dcell_valid && $stable(
      dcell
  ))
  else $error("data cell dropped or changed before it was taken");

  a_status_cell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_cell_valid && !status_cell_ready |=> status_cell_valid && $stable(
      status_cell
  ))
  else $error("status cell dropped or changed before it was taken");

  a_credit_cell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_cell_valid && !credit_cell_ready |=> credit_cell_valid && $stable(
      credit_cell
  ))
  else $error("credit cell dropped or changed before it was taken");

  a_control_first :
  assert property (@(posedge clk) disable iff (!rst_n) dcell_ready |-> !ctrl_any)
  else $error("data cell taken while a control cell waits");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) place_valid_q |-> $onehot0(
      {place, discard && !place, drop_peer_down}
  ))
  else $error("cell both placed and dropped");

  a_push_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      (push_valid & ~(link_up_q & link_mask_q & ~link_fc_q)) == '0)
  else $error("cell placed on a link that is down, masked or flow controlled");

  for (genvar l = 0; l < NumLinks; l++) begin : g_least_check
    a_push_least :
    assert property (@(posedge clk) disable iff (!rst_n)
        place && eligible[l] |-> backlog[link_index] <= backlog[l])
    else $error("cell placed past the less backlogged link %0d", l);
  end

  a_respray_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) place && !place_new_q |-> stamped == place_cell_q)
  else $error("resprayed cell stamped again");

  // Cells enter the link queues, the taken-back queue and the place stage
  // only as new cells through the place stage, and only while no cell is
  // taken back, which bounds them to the room of the queues and one more.
  int cells_held;

  always_comb begin
    cells_held = int'(respray_count) + int'(place_valid_q);
    for (int l = 0; l < NumLinks; l++) begin
      cells_held += int'(backlog[l]);
    end
  end

  a_cells_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) cells_held <= RespraySlots)
  else $error("%0d cells held past the room of the taken-back queue", cells_held);

  a_respray_room :
  assert property (@(posedge clk) disable iff (!rst_n) respray_chosen_q |-> respray_in_ready)
  else $error("taken-back head waits for room");

  a_data_needs_peer :
  assert property (@(posedge clk) disable iff (!rst_n) place && place_data |-> place_peer_up_q)
  else $error("data cell sent to a card that is not up");

  logic                check_take_q;
  logic [CardIdxW-1:0] check_dst_q;
  seq_t                check_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_take_q <= 1'b0;
      check_dst_q  <= '0;
      check_seq_q  <= '0;
    end else begin
      check_take_q <= update_valid_q && !peer.clear_valid;
      check_dst_q  <= CardIdxW'(update_card_q);
      check_seq_q  <= update_q.next_seq;
    end
  end

  a_seq_advances :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_take_q |-> state_q[check_dst_q].next_seq == check_seq_q + seq_t'(1))
  else $error("sequence number did not advance by one");
`endif

endmodule
