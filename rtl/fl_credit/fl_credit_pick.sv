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

    // bit updates from the flow pipeline
    input logic             update_valid,
    input logic [FlowW-1:0] update_flow,
    input logic             update_eligible,
    input logic             update_credit,
    input logic             update_clear,

    // grant commit from the flow pipeline
    input logic                                  commit_valid,
    input fl_pkg::port_t                         commit_port,
    input fl_pkg::class_t                        commit_cls,
    input logic           [            SrcW-1:0] commit_src,
    input logic           [          GrantW-1:0] commit_cells,
    input logic           [fl_pkg::NumPorts-1:0] release_port,

    // open-packet events, already filtered
    input logic             open_valid,
    input logic [FlowW-1:0] open_flow,
    input logic             open_set,

    // bit reads
    input  logic [FlowW-1:0] read_flow,
    output logic             read_open,
    input  logic [ SrcW-1:0] row_src,
    output logic [     63:0] row_credit,

    output logic [fl_pkg::NumPorts-1:0][ActiveW-1:0] active_count,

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
  // Flow bitmaps
  // ===========================================================================

  src_vec_t [Ports-1:0][Classes-1:0] eligible_q;
  src_vec_t [Ports-1:0][Classes-1:0] credit_q;
  src_vec_t [Ports-1:0][Classes-1:0] open_q;

  logic     [ SrcW-1:0]              update_src;
  port_t                             update_port;
  class_t                            update_cls;
  logic     [ SrcW-1:0]              event_src;
  port_t                             event_port;
  class_t                            event_cls;
  logic                              same_flow;

  assign update_src  = update_flow[FlowW-1-:SrcW];
  assign update_port = update_flow[ClassW+:PortW];
  assign update_cls  = update_flow[ClassW-1:0];
  assign event_src   = open_flow[FlowW-1-:SrcW];
  assign event_port  = open_flow[ClassW+:PortW];
  assign event_cls   = open_flow[ClassW-1:0];
  assign same_flow   = update_valid && open_valid && (update_flow == open_flow);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_q <= '0;
      credit_q   <= '0;
      open_q     <= '0;
    end else begin
      if (open_valid) begin
        open_q[event_port][event_cls][event_src] <= open_set;
      end
      if (update_valid) begin
        eligible_q[update_port][update_cls][update_src] <= update_eligible;
        credit_q[update_port][update_cls][update_src]   <= update_credit;
        if (update_clear) begin
          open_q[update_port][update_cls][update_src] <= 1'b0;
        end
      end
    end
  end

  // bit reads
  assign read_open = open_q[read_flow[ClassW+:PortW]][read_flow[ClassW-1:0]][read_flow[FlowW-1-:SrcW]];

  always_comb begin
    for (int p = 0; p < Ports; p++) begin
      for (int c = 0; c < Classes; c++) begin
        row_credit[p*Classes+c] = credit_q[p][c][row_src];
      end
    end
  end

  // ===========================================================================
  // Active flows per port
  // ===========================================================================

  // An open event and a pipeline update of one flow in one cycle are folded
  // into one transition, so the count moves once.
  logic                          update_open_before;
  logic                          update_credit_before;
  logic                          event_open_before;
  logic                          event_credit_before;
  logic                          update_active_before;
  logic                          update_active_after;
  logic                          event_active_before;
  logic                          event_active_after;
  logic [Ports-1:0][ActiveW-1:0] active_q;

  assign update_open_before   = open_q[update_port][update_cls][update_src];
  assign update_credit_before = credit_q[update_port][update_cls][update_src];
  assign event_open_before    = open_q[event_port][event_cls][event_src];
  assign event_credit_before  = credit_q[event_port][event_cls][event_src];

  always_comb begin
    update_active_before = update_open_before || update_credit_before;
    if (update_clear) begin
      update_active_after = update_credit;
    end else if (same_flow) begin
      update_active_after = open_set || update_credit;
    end else begin
      update_active_after = update_open_before || update_credit;
    end
    event_active_before = event_open_before || event_credit_before;
    event_active_after  = open_set || event_credit_before;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        logic [ActiveW-1:0] next;
        next = active_q[p];
        if (update_valid && update_port == PortW'(p)) begin
          if (update_active_after && !update_active_before) begin
            next = next + ActiveW'(1);
          end else if (!update_active_after && update_active_before) begin
            next = next - ActiveW'(1);
          end
        end
        if (open_valid && !same_flow && event_port == PortW'(p)) begin
          if (event_active_after && !event_active_before) begin
            next = next + ActiveW'(1);
          end else if (!event_active_after && event_active_before) begin
            next = next - ActiveW'(1);
          end
        end
        active_q[p] <= next;
      end
    end
  end

  assign active_count = active_q;

  // ===========================================================================
  // Port conditions
  // ===========================================================================

  logic [Ports-1:0] limit_reached_q;
  logic [Ports-1:0] waiting_q;
  logic [Ports-1:0] only_open;

  // A port at its active limit with an inactive flow waiting serves open
  // packets only, so active flows drain and the waiting flow gets a place.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      limit_reached_q <= '0;
      waiting_q       <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        logic waiting;
        waiting = 1'b0;
        for (int c = 0; c < Classes; c++) begin
          waiting |= |(eligible_q[p][c] & ~open_q[p][c] & ~credit_q[p][c] & source_ok);
        end
        limit_reached_q[p] <= active_q[p] >= regs.active_flow_limit;
        waiting_q[p]       <= waiting && (active_q[p] >= regs.active_flow_limit);
      end
    end
  end

  assign only_open = waiting_q | {Ports{global_closed}};

  // ===========================================================================
  // Source arbiters per (port, class)
  // ===========================================================================

  logic [Ports-1:0][Classes-1:0]           class_any_q;
  logic [Ports-1:0][Classes-1:0][SrcW-1:0] class_src_q;

  for (genvar p = 0; p < Ports; p++) begin : g_port
    for (genvar c = 0; c < Classes; c++) begin : g_class
      src_vec_t            request;
      src_vec_t            masked;
      src_vec_t            grant;
      logic     [SrcW-1:0] grant_index;
      logic                commit_here;

      assign commit_here = commit_valid && commit_port == PortW'(p) && commit_cls == ClassW'(c);

      always_comb begin
        masked = eligible_q[p][c] & source_ok;
        if (limit_reached_q[p]) begin
          masked &= open_q[p][c] | credit_q[p][c];
        end
        if (only_open[p]) begin
          masked &= open_q[p][c];
        end
      end

      // The pointer moves on a committed grant, so the arbiter sees the
      // granted source alone in that cycle.
      assign request = commit_here ? (src_vec_t'(1) << commit_src) : masked;

      fl_rr_arb #(
          .N(Cards)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .req        (request),
          .accept     (commit_here),
          .grant      (grant),
          .grant_index(grant_index)
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          class_any_q[p][c] <= 1'b0;
          class_src_q[p][c] <= '0;
        end else begin
          class_any_q[p][c] <= !commit_here && (grant != '0);
          class_src_q[p][c] <= grant_index;
        end
      end
    end
  end

  // ===========================================================================
  // Token buckets
  // ===========================================================================

  logic [Ports-1:0][ FillW-1:0] margin_q;
  logic [Ports-1:0][ FillW-1:0] fill_q;
  logic [Ports-1:0][TokenW-1:0] tokens_q;
  logic [Ports-1:0]             tokens_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      margin_q <= '0;
      fill_q   <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        margin_q[p] <= FillW'((ProductW'(regs.port_rate[p]) * ProductW'(regs.credit_margin)) >> 6);
        fill_q[p]   <= FillW'(regs.port_rate[p]) + margin_q[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        logic [TokenW:0] next;
        next = {1'b0, tokens_q[p]} + (TokenW + 1)'(fill_q[p]);
        if (commit_valid && commit_port == PortW'(p)) begin
          next = next - ((TokenW + 1)'(commit_cells) * (TokenW + 1)'(CellPayload) << FracBits);
        end
        tokens_q[p] <= (next > (TokenW + 1)'(TokenCap)) ? TokenCap : next[TokenW-1:0];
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
      pick_open <= only_open[port_index];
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

  a_commit_tokens :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> tokens_q[commit_port] >= (TokenW'(commit_cells) * TokenW'(CellPayload)) << FracBits)
  else $error("grant without the tokens for it");

  a_update_not_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_valid && update_clear |-> !open_valid || open_flow != update_flow || !open_set)
  else $error("open event on a flow being cleared");

  for (genvar p = 0; p < Ports; p++) begin : g_port_check
    a_active_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(active_q[p]) <= Cards * Classes)
    else $error("active count of port %0d out of range", p);
  end
`endif

endmodule
