// =============================================================================
// fl_credit_peer.sv  Restart handshake and peer state
// =============================================================================

module fl_credit_peer #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type restart_t = fl_pkg::fl_restart_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards)
) (
    input logic             clk,
    input logic             rst_n,
    input fl_pkg::fl_regs_t regs,
    input fl_pkg::card_t    card_id,
    input logic             refresh_tick,

    input  logic     restart_valid,
    output logic     restart_ready,
    input  restart_t restart,

    input logic [fl_pkg::MaxCards-1:0] card_reachable,

    // card clear through the flow pipeline
    output logic            clear_req_valid,
    input  logic            clear_req_ready,
    output logic [SrcW-1:0] clear_req_card,
    input  logic            clear_done,
    input  logic [SrcW-1:0] clear_done_card,

    // handshake cells
    output logic             cell_valid,
    output fl_pkg::card_t    cell_card,
    output fl_pkg::restart_e cell_code,
    input  logic             cell_take,

    output logic             [            Cards-1:0] up,
    output fl_pkg::fl_peer_t                         peer,
    output logic                                     restart_handled,
    output logic             [fl_pkg::PeerDownW-1:0] peer_down
);

  import fl_pkg::*;

  localparam int TimeW = 24;
  localparam int WatchW = $bits(regs.cell_lifetime) + 2;

  // The clear sweep of a card takes one cycle a flow, so the quarantine
  // timer ends that much early and the clear completes as the quarantine
  // of L + T ends. The lead comes out of the refresh interval, never out
  // of the lifetime.
  localparam int ClearCycles = fl_pkg::NumPorts * fl_pkg::NumClasses;
  localparam int Lanes = (Cards < 8) ? Cards : 8;
  localparam int GroupW = (Cards > Lanes) ? $clog2(Cards / Lanes) : 1;
  localparam int LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [WatchW-1:0] watch_t;

  typedef enum logic [2:0] {
    PH_NONE       = 3'd0,
    PH_QUARANTINE = 3'd1,
    PH_CLEAR_WAIT = 3'd2,
    PH_CLEARING   = 3'd3,
    PH_GRACE      = 3'd4
  } phase_e;

  // ===========================================================================
  // Time base
  // ===========================================================================

  // Low in reset, so the restart input takes nothing until reset ends
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  time_t now_q;
  time_t clear_lead;
  time_t life_q;
  time_t quarantine_q;
  time_t grace_q;
  time_t holdoff_end_q;
  logic  holdoff_q;

  // Every time register is one step from the registers, so a request taken
  // in the first cycle after reset already sees its full quarantine
  assign clear_lead = (time_t'(regs.refresh_interval) > time_t'(ClearCycles))
                    ? time_t'(regs.refresh_interval) - time_t'(ClearCycles) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q         <= '0;
      life_q        <= '0;
      quarantine_q  <= '0;
      grace_q       <= '0;
      holdoff_end_q <= '1;
    end else begin
      now_q <= now_q + time_t'(1);
      life_q <= time_t'(regs.cell_lifetime);
      quarantine_q <= time_t'(regs.cell_lifetime) + clear_lead;
      grace_q <= (time_t'(regs.cell_lifetime) << 1) + time_t'(regs.refresh_interval);
      holdoff_end_q <= time_t'(regs.cell_lifetime) + (time_t'(regs.cell_lifetime) << 1)
                     + (time_t'(regs.refresh_interval) << 1);
    end
  end

  // Deadlines of the waits that start in a cycle, formed a cycle ahead so
  // that no adder sits before the 128 deadline registers
  watch_t life_end_q;
  time_t  quarantine_end_q;
  time_t  grace_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      life_end_q       <= '0;
      quarantine_end_q <= '0;
      grace_end_q      <= '0;
    end else begin
      life_end_q       <= watch_t'(now_q + time_t'(1) + life_q);
      quarantine_end_q <= now_q + time_t'(1) + quarantine_q;
      grace_end_q      <= now_q + time_t'(1) + grace_q;
    end
  end

  // Acknowledgements from before our own reset may still be in the fabric,
  // so requests and acknowledgements wait three lifetimes and two refresh
  // intervals after reset. The flag clears once and stays clear.
  // The first requests go out as the silence ends, not at the next tick
  logic holdoff_ending;

  assign holdoff_ending = holdoff_q && !(now_q < holdoff_end_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_q <= 1'b1;
    end else if (holdoff_ending) begin
      holdoff_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Peer state
  // ===========================================================================

  phase_e   [   Cards-1:0] phase_q;
  time_t    [   Cards-1:0] deadline_q;
  logic     [   Cards-1:0] up_q;
  logic     [   Cards-1:0] requesting_q;
  logic     [   Cards-1:0] answer_q;
  logic     [   Cards-1:0] ack_pending_q;
  logic     [   Cards-1:0] request_pending_q;
  logic     [  GroupW-1:0] group_q;

  // The unreachable watch runs beside the phase, because a card that is up
  // can be in its window. Its deadline is never more than one lifetime
  // ahead, so it is held in two bits more than the lifetime register.
  logic     [   Cards-1:0] unreach_q;
  watch_t   [   Cards-1:0] unreach_end_q;

  logic     [   Cards-1:0] cell_wanted;
  logic                    cell_any;
  logic     [    SrcW-1:0] cell_src;
  logic                    cell_load;
  logic                    cell_valid_q;
  logic     [    SrcW-1:0] cell_src_q;
  restart_e                cell_code_q;

  logic     [    SrcW-1:0] own;
  logic                    event_take;
  logic     [    SrcW-1:0] event_card;
  logic                    event_in_range;
  logic                    event_own;
  logic     [MaxCards-1:0] up_wide;

  // Restart events come from another unit late in the cycle and pass a
  // register slice before they reach the peer state
  logic                    restart_slice_valid;
  logic                    restart_slice_ready;
  restart_t                restart_slice;

  fl_skid #(
      .T(restart_t)
  ) u_restart_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (restart_valid),
      .in_ready (restart_ready),
      .in_data  (restart),
      .out_valid(restart_slice_valid),
      .out_ready(restart_slice_ready),
      .out_data (restart_slice)
  );

  assign own = SrcW'(card_id);
  assign event_in_range = int'(restart_slice.card) < Cards;
  assign event_card = SrcW'(restart_slice.card);
  assign event_own = event_card == own;
  assign restart_slice_ready = live_q && !(clear_done && clear_done_card == event_card);
  assign event_take = restart_slice_valid && restart_slice_ready && event_in_range && !event_own;

  // The event is decoded per card, so each card's update reads its own
  // phase and never a phase selected by the event's card number
  logic [Cards-1:0] event_request;
  logic [Cards-1:0] event_ack;

  always_comb begin
    for (int s = 0; s < Cards; s++) begin
      event_request[s] = event_take && event_card == SrcW'(s)
                       && restart_slice.code == RESTART_REQUEST;
      event_ack[s] = event_take && event_card == SrcW'(s) && restart_slice.code == RESTART_ACK;
    end
  end

  // Timers are checked for one group of peers a cycle, so a wait ends at
  // most one round of Cards / Lanes cycles after its deadline. A group is
  // read in one cycle and acted on in the next, so the read compares the
  // deadline with the next cycle's time. A card with an event or a clear
  // in either cycle is skipped for that round.
  logic   [Lanes-1:0][SrcW-1:0] lane_card;
  logic   [Lanes-1:0]           lane_event;
  logic   [Lanes-1:0][SrcW-1:0] lane_card_q;
  logic   [Lanes-1:0]           lane_due_q;
  logic   [Lanes-1:0]           lane_reachable_q;
  logic   [Lanes-1:0]           lane_up_q;
  phase_e [Lanes-1:0]           lane_phase_q;
  logic   [Lanes-1:0]           lane_event_q;
  logic   [Lanes-1:0]           lane_busy;
  logic   [Lanes-1:0]           lane_unreach_q;
  logic   [Lanes-1:0]           lane_unreach_due_q;
  logic   [Lanes-1:0]           lane_lost;
  logic   [Lanes-1:0]           lane_unreach_start;

  time_t  [Lanes-1:0]           lane_late;
  watch_t [Lanes-1:0]           lane_unreach_late;
  card_t  [Lanes-1:0]           lane_wide;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_card[k] = SrcW'({group_q, LaneW'(k)});
      lane_late[k] = now_q + time_t'(1) - deadline_q[lane_card[k]];
      lane_unreach_late[k] = watch_t'(now_q + time_t'(1)) - unreach_end_q[lane_card[k]];
      lane_wide[k] = '0;
      lane_wide[k][SrcW-1:0] = lane_card[k];
      lane_event[k] = (event_take && event_card == lane_card[k])
                    || (clear_done && clear_done_card == lane_card[k]);
      lane_busy[k]  = lane_event_q[k] || (event_take && event_card == lane_card_q[k])
                    || (clear_done && clear_done_card == lane_card_q[k])
                    || lane_card_q[k] == own;
      lane_unreach_start[k] = lane_up_q[k] && !lane_reachable_q[k] && !lane_unreach_q[k];
      lane_lost[k] = lane_up_q[k] && !lane_reachable_q[k] && lane_unreach_q[k]
                   && lane_unreach_due_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q            <= '0;
      lane_card_q        <= '0;
      lane_due_q         <= '0;
      lane_reachable_q   <= '0;
      lane_up_q          <= '0;
      lane_phase_q       <= {Lanes{PH_NONE}};
      lane_event_q       <= '0;
      lane_unreach_q     <= '0;
      lane_unreach_due_q <= '0;
    end else begin
      group_q <= group_q + GroupW'(1);
      for (int k = 0; k < Lanes; k++) begin
        lane_card_q[k]        <= lane_card[k];
        lane_due_q[k]         <= !lane_late[k][TimeW-1];
        lane_reachable_q[k]   <= card_reachable[lane_wide[k]];
        lane_up_q[k]          <= up_q[lane_card[k]];
        lane_phase_q[k]       <= phase_q[lane_card[k]];
        lane_event_q[k]       <= lane_event[k];
        lane_unreach_q[k]     <= unreach_q[lane_card[k]];
        lane_unreach_due_q[k] <= !lane_unreach_late[k][WatchW-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q           <= {Cards{PH_NONE}};
      deadline_q        <= '0;
      up_q              <= '0;
      requesting_q      <= '1;
      answer_q          <= '0;
      ack_pending_q     <= '0;
      request_pending_q <= '0;
      unreach_q         <= '0;
      unreach_end_q     <= '0;
    end else begin

      // timers, one group of peers a cycle
      for (int k = 0; k < Lanes; k++) begin
        if (!lane_busy[k]) begin
          if (lane_lost[k]) begin
            // a card gone for a lifetime is cleared, then asked to restart
            phase_q[lane_card_q[k]]      <= PH_QUARANTINE;
            deadline_q[lane_card_q[k]]   <= quarantine_end_q;
            up_q[lane_card_q[k]]         <= 1'b0;
            requesting_q[lane_card_q[k]] <= 1'b1;
            answer_q[lane_card_q[k]]     <= 1'b0;
          end else begin
            case (lane_phase_q[k])
              PH_QUARANTINE: begin
                if (lane_due_q[k]) begin
                  phase_q[lane_card_q[k]] <= PH_CLEAR_WAIT;
                end
              end
              PH_GRACE: begin
                if (lane_due_q[k]) begin
                  phase_q[lane_card_q[k]] <= PH_NONE;
                end
              end
              default: begin
              end
            endcase
          end

          // unreachable watch while up
          unreach_q[lane_card_q[k]] <= lane_up_q[k] && !lane_reachable_q[k] && !lane_lost[k];
          if (lane_unreach_start[k]) begin
            unreach_end_q[lane_card_q[k]] <= life_end_q;
          end
        end
      end

      // the own card needs no handshake and comes up when the silence ends
      requesting_q[own] <= 1'b0;
      if (!holdoff_q) begin
        up_q[own] <= 1'b1;
      end

      // clear start and completion
      if (clear_req_valid && clear_req_ready) begin
        phase_q[clear_req_card] <= PH_CLEARING;
      end
      if (clear_done) begin
        up_q[clear_done_card] <= !requesting_q[clear_done_card];
        if (answer_q[clear_done_card]) begin
          phase_q[clear_done_card]       <= PH_GRACE;
          deadline_q[clear_done_card]    <= grace_end_q;
          ack_pending_q[clear_done_card] <= 1'b1;
        end else begin
          phase_q[clear_done_card] <= PH_NONE;
        end
      end

      // restart requests and acknowledgements
      for (int s = 0; s < Cards; s++) begin
        if (event_request[s]) begin
          case (phase_q[s])
            PH_QUARANTINE, PH_CLEAR_WAIT, PH_CLEARING: begin
              answer_q[s] <= 1'b1;
            end
            PH_GRACE: begin
              ack_pending_q[s] <= 1'b1;
              deadline_q[s]    <= grace_end_q;
            end
            default: begin
              phase_q[s]    <= PH_QUARANTINE;
              deadline_q[s] <= quarantine_end_q;
              up_q[s]       <= 1'b0;
              answer_q[s]   <= 1'b1;
            end
          endcase
        end
        if (event_ack[s] && requesting_q[s] && !holdoff_q) begin
          requesting_q[s] <= 1'b0;
          if (phase_q[s] != PH_QUARANTINE && phase_q[s] != PH_CLEAR_WAIT
              && phase_q[s] != PH_CLEARING) begin
            up_q[s] <= 1'b1;
          end
        end
      end

      // request cells every refresh interval to reachable peers
      if ((refresh_tick && !holdoff_q) || holdoff_ending) begin
        for (int s = 0; s < Cards; s++) begin
          if (requesting_q[s] && card_reachable[s] && SrcW'(s) != own) begin
            request_pending_q[s] <= 1'b1;
          end
        end
      end
      if (cell_take) begin
        if (cell_code == RESTART_ACK) begin
          ack_pending_q[cell_src_q] <= 1'b0;
        end else begin
          request_pending_q[cell_src_q] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Clear requests
  // ===========================================================================

  logic [Cards-1:0] clear_wanted;
  logic             clear_any;
  logic [ SrcW-1:0] clear_index;

  // Registered, leaving out the card whose request is being taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_wanted <= '0;
    end else begin
      for (int s = 0; s < Cards; s++) begin
        clear_wanted[s] <= phase_q[s] == PH_CLEAR_WAIT
                         && !(clear_req_valid && clear_req_card == SrcW'(s));
      end
    end
  end

  fl_credit_arb #(
      .N(Cards)
  ) u_clear_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (clear_wanted),
      .move       (!clear_req_valid && clear_any),
      .move_index (clear_index),
      .any        (clear_any),
      .grant_index(clear_index)
  );

  // held in a register so the request stays stable until it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_req_valid <= 1'b0;
      clear_req_card  <= '0;
    end else if (!clear_req_valid) begin
      clear_req_valid <= clear_any;
      clear_req_card  <= clear_index;
    end else if (clear_req_ready) begin
      clear_req_valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Handshake cells
  // ===========================================================================

  // The chosen cell waits in a register, to keep the arbiter off the cell
  // builder's paths. The card it holds is left out of the next choice.
  always_comb begin
    cell_wanted = ack_pending_q | request_pending_q;
    if (cell_valid_q) begin
      cell_wanted[cell_src_q] = 1'b0;
    end
  end

  assign cell_load = !cell_valid_q || cell_take;

  fl_credit_arb #(
      .N(Cards)
  ) u_cell_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cell_wanted),
      .move       (cell_load && cell_any),
      .move_index (cell_src),
      .any        (cell_any),
      .grant_index(cell_src)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_valid_q <= 1'b0;
      cell_src_q   <= '0;
      cell_code_q  <= RESTART_NONE;
    end else if (cell_load) begin
      cell_valid_q <= cell_any;
      cell_src_q   <= cell_src;
      cell_code_q  <= ack_pending_q[cell_src] ? RESTART_ACK : RESTART_REQUEST;
    end
  end

  assign cell_valid = cell_valid_q;
  assign cell_card  = card_t'(cell_src_q);
  assign cell_code  = cell_code_q;

  // ===========================================================================
  // Peer outputs
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer <= '0;
    end else begin
      peer.up          <= up_wide;
      peer.clear_valid <= clear_done;
      peer.clear_card  <= card_t'(clear_done_card);
    end
  end

  assign up = up_q;
  assign restart_handled = event_take && restart_slice.code == RESTART_REQUEST;

  // Cards taken down, counted from the same conditions as the peer state
  // writes: each lane of the timer round that finds a card lost, and a
  // request of a card that is up outside its window
  logic [Lanes-1:0] lane_down;
  logic             request_down;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_down[k] = !lane_busy[k] && lane_lost[k];
    end
    request_down = 1'b0;
    for (int s = 0; s < Cards; s++) begin
      request_down |= event_request[s] && up_q[s] && phase_q[s] == PH_NONE;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_down <= '0;
    end else begin
      peer_down <= PeerDownW'($countones(lane_down)) + PeerDownW'(request_down);
    end
  end

  always_comb begin
    up_wide            = '0;
    up_wide[Cards-1:0] = up_q;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_restart_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_slice_valid && !restart_slice_ready |=> restart_slice_valid && $stable(
      restart_slice
  ))
  else $error("restart event dropped or changed before it was taken");

  a_clear_request_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_req_valid |-> phase_q[clear_req_card] == PH_CLEAR_WAIT)
  else $error("clear requested for a card not waiting for it");

  a_clear_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_done |-> phase_q[clear_done_card] == PH_CLEARING)
  else $error("clear completed for a card not being cleared");

  for (genvar s = 0; s < Cards; s++) begin : g_up_phase
    a_up_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        up_q[s] |-> phase_q[s] == PH_NONE || phase_q[s] == PH_GRACE)
    else $error("card up outside its normal phase or window");
  end

  a_down_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(peer_down) == $countones(
      peer.up[Cards-1:0] & ~up_q
  ))
  else
    $error(
        "%0d cards counted down, %0d went down", peer_down, $countones(peer.up[Cards-1:0] & ~up_q)
    );

  a_down_while_clearing :
  assert property (@(posedge clk) disable iff (!rst_n) clear_req_valid |-> !up_q[clear_req_card])
  else $error("card cleared while up");
`endif

endmodule
