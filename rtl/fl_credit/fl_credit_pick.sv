// =============================================================================
// fl_credit_pick.sv  Flow bitmaps, token buckets and grant picks
// =============================================================================

module fl_credit_pick #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int GrantW = 4,
    localparam int ActiveW = 11
) (
    input logic clk,
    input logic rst_n,
    input fl_pkg::fl_regs_t regs,

    // masks from the flow pipeline and the restart controller
    input logic [           Cards-1:0] source_ok,
    input logic [fl_pkg::NumPorts-1:0] port_open,
    input logic                        global_closed,
    input logic [fl_pkg::NumPorts-1:0] backlog_high,

    // bit updates from the flow pipeline
    input logic             flow_update_valid,
    input logic [FlowW-1:0] flow_update_flow,
    input logic             flow_update_eligible,
    input logic             flow_update_cover,
    input logic             flow_update_sweep,
    input logic             flow_update_open,
    input logic             flow_update_yield,
    input logic             flow_update_close_need,
    input logic             flow_update_leave,
    input logic             flow_update_clear,

    // grant commit from the flow pipeline
    input logic                                  flow_commit_valid,
    input fl_pkg::port_t                         flow_commit_port,
    input fl_pkg::class_t                        flow_commit_cls,
    input logic           [            SrcW-1:0] flow_commit_src,
    input logic           [          GrantW-1:0] flow_commit_cells,
    input logic                                  flow_commit_active,
    input logic           [fl_pkg::NumPorts-1:0] flow_release_port,

    // spare words of a cell taken by reassembly
    input logic              refund_valid,
    input fl_pkg::port_t     refund_port,
    input fl_pkg::word_idx_t refund_words,

    // coverage rows toward the refresh sweep
    input  logic [SrcW-1:0] row_src,
    output logic [    63:0] row_sweep,

    output logic [fl_pkg::NumPorts-1:0][ActiveW-1:0] active_count,
    output logic [fl_pkg::NumPorts-1:0][fl_pkg::NumClasses-1:0] give_way,

    // pick toward the flow pipeline
    output logic             pick_valid,
    input  logic             pick_take,
    output logic [FlowW-1:0] pick_flow,
    output logic             pick_open
);

  import fl_pkg::*;

  localparam int Ports = NumPorts;
  localparam int Classes = NumClasses;
  localparam int DrrClasses = 6;
  localparam int TokenW = 29;
  localparam int FillW = 26;
  localparam int ProductW = 31;
  localparam int FracBits = 16;
  localparam int CellPayload = 240;
  localparam logic [TokenW-1:0] FullGrantTokens = TokenW'(GrantCells * CellPayload) << FracBits;
  localparam logic [TokenW-1:0] TokenCap = FullGrantTokens << 1;
  localparam int DeficitW = 18;

  typedef logic [Cards-1:0] src_vec_t;

  // ===========================================================================
  // Updates and commits from the flow pipeline
  // ===========================================================================

  // Updates, commits and port releases are taken a cycle after D2 to keep
  // the grant decision off the bitmaps and arbiters. Their order is kept,
  // so the bitmaps and active counts stay exact, only a cycle later.
  logic                          update_valid;
  logic   [           FlowW-1:0] update_flow;
  logic                          update_eligible;
  logic                          update_cover;
  logic                          update_sweep;
  logic                          update_open;
  logic                          update_yield;
  logic                          update_close_need;
  logic                          update_leave;
  logic                          update_clear;
  logic                          commit_valid;
  port_t                         commit_port;
  class_t                        commit_cls;
  logic   [            SrcW-1:0] commit_src;
  logic   [          GrantW-1:0] commit_cells;
  logic                          commit_active;
  logic   [fl_pkg::NumPorts-1:0] release_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_valid      <= 1'b0;
      update_flow       <= '0;
      update_eligible   <= 1'b0;
      update_cover      <= 1'b0;
      update_sweep      <= 1'b0;
      update_open       <= 1'b0;
      update_yield      <= 1'b0;
      update_close_need <= 1'b0;
      update_leave      <= 1'b0;
      update_clear      <= 1'b0;
      commit_valid      <= 1'b0;
      commit_port       <= '0;
      commit_cls        <= '0;
      commit_src        <= '0;
      commit_cells      <= '0;
      commit_active     <= 1'b0;
      release_port      <= '0;
    end else begin
      update_valid      <= flow_update_valid;
      update_flow       <= flow_update_flow;
      update_eligible   <= flow_update_eligible;
      update_cover      <= flow_update_cover;
      update_sweep      <= flow_update_sweep;
      update_open       <= flow_update_open;
      update_yield      <= flow_update_yield;
      update_close_need <= flow_update_close_need;
      update_leave      <= flow_update_leave;
      update_clear      <= flow_update_clear;
      commit_valid      <= flow_commit_valid;
      commit_port       <= flow_commit_port;
      commit_cls        <= flow_commit_cls;
      commit_src        <= flow_commit_src;
      commit_cells      <= flow_commit_cells;
      commit_active     <= flow_commit_active;
      release_port      <= flow_release_port;
    end
  end

  // ===========================================================================
  // Flow bitmaps
  // ===========================================================================

  // A flow is active while it has an open packet or positive coverage.
  // Yield marks an active flow past ACTIVE_QUANTUM, close need an open
  // packet with more remaining cells than coverage. Sweep marks a flow with
  // outstanding credit or coverage: a lost status can leave outstanding
  // credit on a flow whose cells were all received.
  src_vec_t [Ports-1:0][Classes-1:0] eligible_q;
  src_vec_t [Ports-1:0][Classes-1:0] sweep_q;
  src_vec_t [Ports-1:0][Classes-1:0] cover_q;
  src_vec_t [Ports-1:0][Classes-1:0] open_q;
  src_vec_t [Ports-1:0][Classes-1:0] yield_q;
  src_vec_t [Ports-1:0][Classes-1:0] close_need_q;

  logic     [ SrcW-1:0]              update_src;
  port_t                             update_port;
  class_t                            update_cls;

  assign update_src  = update_flow[FlowW-1-:SrcW];
  assign update_port = update_flow[ClassW+:PortW];
  assign update_cls  = update_flow[ClassW-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q   <= '0;
      cover_q      <= '0;
      sweep_q      <= '0;
      open_q       <= '0;
      yield_q      <= '0;
      close_need_q <= '0;
    end else if (update_valid) begin
      eligible_q[update_port][update_cls][update_src]   <= update_eligible;
      cover_q[update_port][update_cls][update_src]      <= update_cover;
      sweep_q[update_port][update_cls][update_src]      <= update_sweep;
      open_q[update_port][update_cls][update_src]       <= update_open;
      yield_q[update_port][update_cls][update_src]      <= update_yield;
      close_need_q[update_port][update_cls][update_src] <= update_close_need;
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int c = 0; c < Classes; c++) begin
        row_sweep[p*Classes+c] = sweep_q[p][c][row_src];
      end
    end
  end

  // ===========================================================================
  // Active flows per port
  // ===========================================================================

  logic                            update_active_before;
  logic                            update_active_after;
  logic   [Ports-1:0][ActiveW-1:0] active_q;
  logic   [ SrcW-1:0]              ahead_src;
  port_t                           ahead_port;
  class_t                          ahead_cls;

  assign ahead_src           = flow_update_flow[FlowW-1-:SrcW];
  assign ahead_port          = flow_update_flow[ClassW+:PortW];
  assign ahead_cls           = flow_update_flow[ClassW-1:0];
  assign update_active_after = update_open || update_cover;

  // The bit before the update is read a cycle early, at the flow D2 holds,
  // with the update of that cycle forwarded. This keeps the read of the
  // bitmaps off the active counts and the hand-down flag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_active_before <= 1'b0;
    end else if (update_valid && update_flow == flow_update_flow) begin
      update_active_before <= update_active_after;
    end else begin
      update_active_before <= open_q[ahead_port][ahead_cls][ahead_src]
                           || cover_q[ahead_port][ahead_cls][ahead_src];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else if (update_valid) begin
      if (update_active_after && !update_active_before) begin
        active_q[update_port] <= active_q[update_port] + ActiveW'(1);
      end else if (!update_active_after && update_active_before) begin
        active_q[update_port] <= active_q[update_port] - ActiveW'(1);
      end
    end
  end

  assign active_count = active_q;

  // Active flows of classes 7 and 6
  logic [Ports-1:0][ActiveW-1:0] strict_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_active_q <= '0;
    end else if (update_valid && !(update_cls < ClassW'(DrrClasses))) begin
      if (update_active_after && !update_active_before) begin
        strict_active_q[update_port] <= strict_active_q[update_port] + ActiveW'(1);
      end else if (!update_active_after && update_active_before) begin
        strict_active_q[update_port] <= strict_active_q[update_port] - ActiveW'(1);
      end
    end
  end

  // ===========================================================================
  // Port conditions
  // ===========================================================================

  // A flow is shut out when it needs credit and is not active while its
  // port is at the limit. An active flow past its quantum gives way to a
  // shut-out flow of its own class or of a higher one, the deficit classes
  // counting as one.
  logic [Ports-1:0]              limit_now;
  logic [Ports-1:0][Classes-1:0] waiting_now;
  logic [Ports-1:0][Classes-1:0] shut_now;
  logic [Ports-1:0]              drr_shut;
  logic [Ports-1:0][Classes-1:0] shut_above;
  logic [Ports-1:0]              limit_reached_q;
  logic [Ports-1:0][Classes-1:0] waiting_q;
  logic [Ports-1:0][Classes-1:0] shut_q;
  logic [Ports-1:0][Classes-1:0] give_way_q;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      limit_now[p] = !(active_q[p] < regs.active_flow_limit);
      drr_shut[p]  = shut_q[p][DrrClasses-1:0] != '0;
      for (int c = 0; c < Classes; c++) begin
        waiting_now[p][c] = |(eligible_q[p][c] & ~open_q[p][c] & ~cover_q[p][c] & source_ok);
        shut_now[p][c] = limit_now[p] && waiting_now[p][c];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_reached_q <= '0;
      waiting_q       <= '0;
      shut_q          <= '0;
      give_way_q      <= '0;
    end else begin
      limit_reached_q <= limit_now;
      waiting_q       <= waiting_now;
      shut_q          <= shut_now;
      for (int p = 0; p < Ports; p++) begin
        for (int c = 0; c < Classes; c++) begin
          give_way_q[p][c] <= shut_q[p][c] || (c < DrrClasses && drr_shut[p]) || shut_above[p][c];
        end
      end
    end
  end

  assign give_way = give_way_q;

  // A class with a shut-out flow hands its freed places to entering flows
  // in their own order. The flag holds while inactive flows still request,
  // because the limit and the shut-out flags drop in the cycle a place
  // frees.
  logic [Ports-1:0][Classes-1:0] entry_first_q;
  logic [Ports-1:0][Classes-1:0] entry_waiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_first_q <= '0;
    end else begin
      entry_first_q <= shut_q | (entry_first_q & entry_waiting);
    end
  end

  // ===========================================================================
  // Places of classes 7 and 6
  // ===========================================================================

  // While a flow of classes 0 to 5 waits to enter, classes 7 and 6 leave it
  // one place (none at a limit of 1). A flow of class 7 or 6 that leaves
  // while a lower class has a shut-out flow hands its place down: inactive
  // flows of its class and above are held back until a lower class enters or
  // none of it waits. Of two such flows the lower class is kept.
  logic   [  Ports-1:0]              drr_waiting;
  logic   [  Ports-1:0]              strict_full_q;
  logic   [ActiveW-1:0]              strict_cap;
  logic   [  Ports-1:0]              hand_down_q;
  class_t [  Ports-1:0]              hand_class_q;
  logic   [  Ports-1:0][Classes-1:0] lower_shut;
  logic   [  Ports-1:0]              lower_waiting;
  logic   [  Ports-1:0]              lower_entered;
  logic   [  Ports-1:0]              strict_left;
  logic   [  Ports-1:0]              strict_full_next;
  logic   [  Ports-1:0]              hand_down_next;
  class_t [  Ports-1:0]              hand_class_next;
  logic   [  Ports-1:0][Classes-1:0] held_back_q;

  assign strict_cap = (regs.active_flow_limit > 11'd1) ? ActiveW'(regs.active_flow_limit - 11'd1)
                                                      : ActiveW'(1);

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      drr_waiting[p]   = waiting_q[p][DrrClasses-1:0] != '0;
      lower_waiting[p] = 1'b0;
      for (int c = 0; c < Classes; c++) begin
        lower_shut[p][c] = 1'b0;
        for (int k = 0; k < c; k++) begin
          lower_shut[p][c] |= shut_q[p][k] || entry_first_q[p][k];
        end
        if (ClassW'(c) < hand_class_q[p]) begin
          lower_waiting[p] |= waiting_q[p][c];
        end
      end
      lower_entered[p] = commit_valid && !commit_active && commit_port == PortW'(p)
                       && commit_cls < hand_class_q[p];
      strict_left[p] = update_valid && !update_clear && update_active_before
                     && !update_active_after && update_port == PortW'(p)
                     && !(update_cls < ClassW'(DrrClasses)) && lower_shut[p][update_cls];
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      strict_full_next[p] = drr_waiting[p] && !(strict_active_q[p] < strict_cap);
      hand_down_next[p]   = hand_down_q[p];
      hand_class_next[p]  = hand_class_q[p];
      if (strict_left[p]) begin
        hand_down_next[p] = 1'b1;
        if (!hand_down_q[p] || update_cls < hand_class_q[p]) begin
          hand_class_next[p] = update_cls;
        end
      end else if (lower_entered[p] || !lower_waiting[p]) begin
        hand_down_next[p] = 1'b0;
      end
    end
  end

  // The hold on classes 7 and 6 is registered from the next flags, which
  // keeps the class compare off the paths into the source arbiters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strict_full_q <= '0;
      hand_down_q   <= '0;
      hand_class_q  <= '0;
      held_back_q   <= '0;
    end else begin
      strict_full_q <= strict_full_next;
      hand_down_q   <= hand_down_next;
      hand_class_q  <= hand_class_next;
      for (int p = 0; p < Ports; p++) begin
        for (int c = 0; c < Classes; c++) begin
          held_back_q[p][c] <= c >= DrrClasses && (strict_full_next[p]
              || (hand_down_next[p] && !(ClassW'(c) < hand_class_next[p])));
        end
      end
    end
  end

  // Giving way to classes 7 and 6
  // A shut-out flow of class 7 or 6 makes lower classes give way only while
  // it could take the freed place. Held back by the limit on strict places or
  // by a hand-down, it would leave the place to the flow that gave way.
  logic [Ports-1:0] strict_room;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      strict_room[p] = strict_active_q[p] < strict_cap;
      for (int c = 0; c < Classes; c++) begin
        shut_above[p][c] = 1'b0;
        for (int k = DrrClasses; k < Classes; k++) begin
          if (k > c && (c >= DrrClasses || strict_room[p])
              && !(hand_down_q[p] && !(ClassW'(k) < hand_class_q[p]))) begin
            shut_above[p][c] |= shut_q[p][k];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Source arbiters per (port, class)
  // ===========================================================================

  logic [Ports-1:0][Classes-1:0]           class_any_q;
  logic [Ports-1:0][Classes-1:0][SrcW-1:0] class_src_q;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    for (genvar c = 0; c < Classes; c++) begin : g_class
      src_vec_t            masked;
      src_vec_t            active;
      logic                round_any;
      logic     [SrcW-1:0] round_index;
      logic                entry_any;
      logic     [SrcW-1:0] entry_index;
      logic                commit_here;
      logic                leave_here;

      assign commit_here = commit_valid && commit_port == PortW'(p) && commit_cls == ClassW'(c);
      assign leave_here  = update_valid && update_leave && update_port == PortW'(p)
                         && update_cls == ClassW'(c);
      assign active = open_q[p][c] | cover_q[p][c];
      assign entry_waiting[p][c] = entry_any;

      always_comb begin
        masked = eligible_q[p][c] & source_ok;
        if (limit_reached_q[p]) begin
          masked &= active;
        end
        if (held_back_q[p][c]) begin
          masked &= active;
        end
        if (give_way_q[p][c]) begin
          masked &= ~yield_q[p][c] | close_need_q[p][c];
        end
        if (global_closed) begin
          masked &= open_q[p][c];
        end
      end

      // Every flow of the class, active or entering, takes its turn on one
      // pointer that each grant moves. The entry pointer moves only on
      // grants to inactive flows and orders the entry of shut-out flows, so
      // a flow that gave way and left is behind every flow that waited.
      fl_credit_arb #(
          .N(Cards)
      ) u_round_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (masked),
          .move       (commit_here),
          .move_index (commit_src),
          .any        (round_any),
          .grant_index(round_index)
      );

      fl_credit_arb #(
          .N(Cards)
      ) u_entry_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (masked & ~active),
          .move       (commit_here && !commit_active),
          .move_index (commit_src),
          .any        (entry_any),
          .grant_index(entry_index)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          class_any_q[p][c] <= 1'b0;
          class_src_q[p][c] <= '0;
        end else begin
          class_any_q[p][c] <= !commit_here && !leave_here && round_any;
          class_src_q[p][c] <= (entry_first_q[p][c] && entry_any) ? entry_index : round_index;
        end
      end
    end
  end

  // ===========================================================================
  // Token buckets
  // ===========================================================================

  logic [ Ports-1:0][ProductW-1:0] margin_low_q;
  logic [ Ports-1:0][ProductW-1:0] margin_mid_q;
  logic [ Ports-1:0][ProductW-1:0] margin_high_q;
  logic [ Ports-1:0][ProductW-1:0] margin_part_q;
  logic [ Ports-1:0][ProductW-1:0] margin_sum_q;
  logic [ Ports-1:0][   FillW-1:0] low_fill_q;
  logic [ Ports-1:0][   FillW-1:0] held_fill_q;
  logic [ Ports-1:0][   FillW-1:0] fill_q;
  logic [ Ports-1:0][   FillW-1:0] gain_q;
  logic                            refund_q;
  logic [ PortW-1:0]               refund_port_q;
  logic [ FillW-1:0]               refund_tokens_q;
  logic [ Ports-1:0][  TokenW-1:0] tokens_q;
  logic [ Ports-1:0]               tokens_ready;
  logic [TokenW-1:0]               charge_q;

  logic [ Ports-1:0][ProductW-1:0] rate;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      rate[p] = ProductW'(regs.port_rate[p]);
    end
  end

  // The rate and margin are static, so the product is summed from two bits
  // of the margin at a time, one adder a cycle. At or above the backlog
  // target the low rate is scaled by 27/32, because the bucket counts record
  // bytes and a 64-byte packet takes 7/6 of its record on the line.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_low_q  <= '0;
      margin_mid_q  <= '0;
      margin_high_q <= '0;
      margin_part_q <= '0;
      margin_sum_q  <= '0;
      low_fill_q    <= '0;
      held_fill_q   <= '0;
      fill_q        <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        margin_low_q[p]  <= (regs.credit_margin[0] ? rate[p] : '0)
                          + (regs.credit_margin[1] ? rate[p] << 1 : '0);
        margin_mid_q[p]  <= (regs.credit_margin[2] ? rate[p] << 2 : '0)
                          + (regs.credit_margin[3] ? rate[p] << 3 : '0);
        margin_high_q[p] <= (regs.credit_margin[4] ? rate[p] << 4 : '0)
                          + (regs.credit_margin[5] ? rate[p] << 5 : '0);
        margin_part_q[p] <= margin_low_q[p] + margin_mid_q[p];
        margin_sum_q[p] <= margin_part_q[p] + margin_high_q[p];
        low_fill_q[p] <= FillW'(regs.port_rate[p]) - FillW'(margin_sum_q[p] >> 6);
        held_fill_q[p] <= low_fill_q[p] - (low_fill_q[p] >> 3) - (low_fill_q[p] >> 5);
        fill_q[p] <= backlog_high[p] ? held_fill_q[p]
                                     : FillW'(regs.port_rate[p]) + FillW'(margin_sum_q[p] >> 6);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charge_q <= '0;
    end else begin
      charge_q <= (TokenW'(flow_commit_cells) * TokenW'(CellPayload)) << FracBits;
    end
  end

  // A cell costs the bytes of its records. Grants pay whole cells ahead, and
  // the spare words come back once reassembly takes the cell. The refund
  // joins the gain a cycle early to keep the bucket's adder at three operands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refund_q        <= 1'b0;
      refund_port_q   <= '0;
      refund_tokens_q <= '0;
      gain_q          <= '0;
    end else begin
      refund_q        <= refund_valid && refund_words != '0;
      refund_port_q   <= refund_port;
      refund_tokens_q <= FillW'(refund_words) << (3 + FracBits);
      for (int p = 0; p < Ports; p++) begin
        gain_q[p] <= (refund_q && refund_port_q == PortW'(p)) ? fill_q[p] + refund_tokens_q
                                                               : fill_q[p];
      end
    end
  end

  logic [Ports-1:0][TokenW:0] tokens_next;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      tokens_next[p] = {1'b0, tokens_q[p]} + (TokenW + 1)'(gain_q[p]);
      if (commit_valid && commit_port == PortW'(p)) begin
        tokens_next[p] = tokens_next[p] - (TokenW + 1)'(charge_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        tokens_q[p] <= (tokens_next[p] > (TokenW + 1)'(TokenCap)) ? TokenCap
                                                                 : tokens_next[p][TokenW-1:0];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      tokens_ready[p] = tokens_q[p] >= FullGrantTokens;
    end
  end

  // ===========================================================================
  // Class choice: 7, then 6, then deficit round robin over 0 to 5
  // ===========================================================================

  logic   [Ports-1:0][           2:0]               drr_pointer_q;
  logic   [Ports-1:0][DrrClasses-1:0][DeficitW-1:0] deficit_q;
  logic   [Ports-1:0][DrrClasses-1:0]               deficit_positive;
  logic   [Ports-1:0]                               class_found;
  class_t [Ports-1:0]                               class_choice;
  logic   [Ports-1:0]                               class_new_visit;
  logic   [Ports-1:0][DrrClasses-1:0]               class_skipped;

  // The pointer only holds 0 to 5, so every read below selects by compare
  logic   [Ports-1:0]                               pointer_positive;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      pointer_positive[p] = 1'b0;
      for (int k = 0; k < DrrClasses; k++) begin
        deficit_positive[p][k] = !deficit_q[p][k][DeficitW-1] && (deficit_q[p][k] != '0);
        if (drr_pointer_q[p] == 3'(k)) begin
          pointer_positive[p] = deficit_positive[p][k];
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      logic [2:0] pointer;
      logic [2:0] k;
      logic [3:0] k_sum;
      logic       found;
      found              = 1'b0;
      k                  = '0;
      k_sum              = '0;
      pointer            = drr_pointer_q[p];
      class_found[p]     = 1'b0;
      class_choice[p]    = '0;
      class_new_visit[p] = 1'b0;
      class_skipped[p]   = '0;
      if (class_any_q[p][7]) begin
        class_found[p]  = 1'b1;
        class_choice[p] = 3'd7;
      end else if (class_any_q[p][6]) begin
        class_found[p]  = 1'b1;
        class_choice[p] = 3'd6;
      end else if (class_any_q[p][pointer] && pointer_positive[p]) begin
        class_found[p]  = 1'b1;
        class_choice[p] = pointer;
      end else begin
        // next class after the pointer with a request, the pointer last
        found = 1'b0;
        for (int step = 1; step <= DrrClasses; step++) begin
          k_sum = {1'b0, pointer} + 4'(step);
          if (k_sum >= 4'(DrrClasses)) begin
            k_sum = k_sum - 4'(DrrClasses);
          end
          k = k_sum[2:0];
          if (!found && class_any_q[p][k]) begin
            found              = 1'b1;
            class_found[p]     = 1'b1;
            class_choice[p]    = k;
            class_new_visit[p] = 1'b1;
          end else if (!found) begin
            class_skipped[p][k] = 1'b1;
          end
        end
        // the pointer class keeps a debt while it still has requests
        for (int d = 0; d < DrrClasses; d++) begin
          if (pointer == 3'(d)) begin
            class_skipped[p][d] = !class_any_q[p][d];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Port choice and the pick register
  // ===========================================================================

  logic [Ports-1:0]                 busy_q;
  logic [Ports-1:0]                 port_request;
  logic [Ports-1:0]                 port_grant;
  logic [PortW-1:0]                 port_index;
  logic                             pick_load;

  logic [Ports-1:0]                 pending_new_visit_q;
  logic [Ports-1:0][DrrClasses-1:0] pending_skipped_q;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      port_request[p] = !busy_q[p] && tokens_ready[p] && port_open[p] && class_found[p];
    end
  end

  assign pick_load = !pick_valid && (port_request != '0);

  fl_rr_arb #(
      .N(Ports)
  ) u_port_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (port_request),
      .accept     (pick_load),
      .grant      (port_grant),
      .grant_index(port_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_flow  <= '0;
      pick_open  <= 1'b0;
    end else if (pick_load) begin
      pick_valid <= 1'b1;
      pick_flow <= {
        class_src_q[port_index][class_choice[port_index]], port_index, class_choice[port_index]
      };
      pick_open <= global_closed;
    end else if (pick_take) begin
      pick_valid <= 1'b0;
    end
  end

  // A port stays busy from its pick until the pipeline releases it, so every
  // port has one decision in flight and its state needs no forwarding.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q              <= '0;
      pending_new_visit_q <= '0;
      pending_skipped_q   <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        if (pick_load && port_grant[p]) begin
          busy_q[p]              <= 1'b1;
          pending_new_visit_q[p] <= class_new_visit[p];
          pending_skipped_q[p]   <= class_skipped[p];
        end else if (release_port[p]) begin
          busy_q[p] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Deficit update on a committed grant
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drr_pointer_q <= '0;
      deficit_q     <= '0;
    end else if (commit_valid && commit_cls < ClassW'(DrrClasses)) begin
      for (int k = 0; k < DrrClasses; k++) begin
        if (pending_skipped_q[commit_port][k] && !deficit_q[commit_port][k][DeficitW-1]) begin
          deficit_q[commit_port][k] <= '0;
        end
      end
      if (pending_new_visit_q[commit_port]) begin
        drr_pointer_q[commit_port] <= commit_cls;
      end
      for (int k = 0; k < DrrClasses; k++) begin
        if (commit_cls == 3'(k)) begin
          if (pending_new_visit_q[commit_port]) begin
            deficit_q[commit_port][k] <= deficit_q[commit_port][k]
                + DeficitW'(regs.class_quantum[k]) - DeficitW'(commit_cells);
          end else begin
            deficit_q[commit_port][k] <= deficit_q[commit_port][k] - DeficitW'(commit_cells);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_pick_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid && !pick_take |=> pick_valid && $stable(
      pick_flow
  ))
  else $error("pick changed before it was taken");

  a_commit_busy :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |-> busy_q[commit_port])
  else $error("grant committed for a port with no decision in flight");

  a_commit_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> commit_cells != '0 && commit_cells <= GrantW'(GrantCells))
  else $error("grant size out of range");

  a_refund_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      refund_valid |-> refund_words <= word_idx_t'(PayloadWords))
  else $error("refund of more words than a cell holds");

  a_commit_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |->
      tokens_q[commit_port] >= (TokenW'(commit_cells) * TokenW'(CellPayload)) << FracBits)
  else $error("grant without the tokens for it");

  a_leave_not_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_leave |-> !commit_valid)
  else $error("flow left the active set in the cycle of a grant");

  a_active_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_active_before == (open_q[update_port][update_cls][update_src]
      || cover_q[update_port][update_cls][update_src]))
  else $error("active bit before the update differs from the bitmaps");

  a_active_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_clear |-> !update_open && !update_cover)
  else $error("cleared flow left active");

  for (genvar p = 0; p < Ports; p++) begin : g_port_check
    a_strict_active :
    assert property (@(posedge clk) disable iff (!rst_n) strict_active_q[p] <= active_q[p])
    else $error("port %0d counts more active flows of classes 7 and 6 than active flows", p);

    a_active_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(active_q[p]) <= Cards * Classes)
    else $error("active count of port %0d out of range", p);
  end

  // Hold formed from the flags
  logic [Ports-1:0][Classes-1:0] held_back_check;

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int c = 0; c < Classes; c++) begin
        held_back_check[p][c] = c >= DrrClasses
            && (strict_full_q[p] || (hand_down_q[p] && !(ClassW'(c) < hand_class_q[p])));
      end
    end
  end

  a_held_back :
  assert property (@(posedge clk) disable iff (!rst_n) held_back_q == held_back_check)
  else $error("hold of classes 7 and 6 differs from its flags");
`endif

endmodule
