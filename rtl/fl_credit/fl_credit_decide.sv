// =============================================================================
// fl_credit_decide.sv  D2 grant decision, gates and new flow state
// =============================================================================

module fl_credit_decide
  import fl_credit_pkg::*;
#(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int GrantW = 4,
    localparam int ActiveW = 11,
    localparam int RsvW = $clog2(int'(CFG.reseq_window)) + 2,
    localparam int TotalW = RsvW + SrcW,
    localparam int PortCoverW = 16,
    localparam int DeltaW = 6,
    localparam int CoverW = 13,
    localparam int OutW = 5,
    localparam int WantW = 8
) (
    input logic                            clk,
    input logic                            rst_n,
    input fl_pkg::fl_regs_t                regs,
    input fl_pkg::fl_egq_occ_t             occ_q,
    input logic                [Cards-1:0] up,

    // D2 stage registers
    input stage_t                      d2_q,
    input logic                        d2_open_q,
    input logic                        d2_open_old_q,
    input flow_record_t                d2_record_q,
    input logic           [  OutW-1:0] d2_out_base_q,
    input logic           [ WantW-1:0] d2_want_q,
    input fl_pkg::count_t              d2_cover_old_q,
    input fl_pkg::count_t              d2_cover_base_q,
    input logic           [DeltaW-1:0] d2_returned_delta_q,
    input logic           [  RsvW-1:0] d2_reserve_q,
    input logic                        d2_hit_w_q,

    // W and W1 registers
    input logic          [ UsedW-1:0] w_used_q,
    input logic                       w_close_q,
    input logic          [GrantW-1:0] w_cells_q,
    input logic          [  SrcW-1:0] w_src_q,
    input logic signed   [  DeltaW:0] w_reserve_delta_q,
    input fl_pkg::port_t              w_port_q,
    input logic signed   [  CoverW:0] w_port_delta_q,
    input logic          [  SrcW-1:0] w1_src_q,
    input logic signed   [  DeltaW:0] w1_reserve_delta_q,

    // totals and port state
    input logic [          TotalW-1:0]                         total,
    input logic [fl_pkg::NumPorts-1:0][        PortCoverW-1:0] port_cover,
    input logic [fl_pkg::NumPorts-1:0][fl_pkg::NumClasses-1:0] give_way,
    input logic [fl_pkg::NumPorts-1:0][           ActiveW-1:0] active_count,

    // decision
    output logic                      grant_commit,
    output logic         [GrantW-1:0] grant_cells,
    output logic                      giving_way,
    output logic         [GrantW-1:0] added,
    output flow_record_t              d2_final,
    output logic         [CoverW-1:0] d2_cover_old,
    output logic                      active_before,
    output logic                      cover_left,
    output logic                      out_left,
    output logic                      entry_due,

    // bitmap updates
    output logic update_eligible,
    output logic update_yield,
    output logic update_close_need,
    output logic update_leave,

    // deltas toward the totals
    output logic signed [DeltaW:0] reserve_delta,
    output logic signed [CoverW:0] port_delta
);

  import fl_pkg::*;

  localparam int Window = int'(CFG.reseq_window);
  localparam int GateW = 20;
  localparam logic [OutW-1:0] FlowCap = OutW'(GrantCells);

  logic   [SrcW-1:0] d2_src;
  port_t             d2_port;
  class_t            d2_cls;

  assign d2_src  = d2_q.src[SrcW-1:0];
  assign d2_port = d2_q.port;
  assign d2_cls  = d2_q.cls;

  // ===========================================================================
  // Forwarding from W
  // ===========================================================================

  // The operation one stage ahead on this flow wrote its D2 fields last
  // cycle, after D1 read them, so they are taken from W here.
  logic   [GrantW-1:0] d2_granted_fix;
  count_t              d2_granted;
  logic   [ UsedW-1:0] d2_used;
  logic                d2_close;
  logic   [    OutW:0] d2_out_base;
  logic   [   WantW:0] d2_want;
  logic   [CoverW-1:0] d2_cover_base;
  logic                d2_active_old;
  logic                d2_active;

  always_comb begin
    d2_granted_fix = '0;
    d2_used        = d2_record_q.used;
    d2_close       = d2_record_q.close;
    if (d2_hit_w_q) begin
      d2_granted_fix = w_cells_q;
      d2_used        = w_used_q;
      d2_close       = w_close_q;
    end
    d2_granted = d2_record_q.granted + count_t'(d2_granted_fix);
    d2_out_base = {1'b0, d2_out_base_q} + (OutW + 1)'(d2_granted_fix);
    d2_want     = ({1'b0, d2_want_q} > (WantW + 1)'(d2_granted_fix))
                ? {1'b0, d2_want_q} - (WantW + 1)'(d2_granted_fix) : '0;
    d2_cover_old = CoverW'(clamp_count(d2_cover_old_q + count_t'(d2_granted_fix), CoverW));
    d2_cover_base = CoverW'(clamp_count(d2_cover_base_q + count_t'(d2_granted_fix), CoverW));
    d2_active_old = d2_open_old_q || d2_cover_old != '0;
    d2_active = d2_record_q.open || d2_cover_base != '0;
  end

  // ===========================================================================
  // Grant size and giving way
  // ===========================================================================

  logic [GrantW-1:0] room;
  logic              open_packet;
  logic              completes;

  // A grant is always the full min(8, need, 8 - outstanding), never cut to
  // the open packet. Completion only selects the global reserve.
  always_comb begin
    room = (d2_out_base >= (OutW + 1)'(FlowCap)) ? '0 : GrantW'(FlowCap - OutW'(d2_out_base));
    grant_cells = ((WantW + 1)'(room) < d2_want) ? room : GrantW'(d2_want);
    open_packet = short_of_cover(d2_record_q.open, d2_record_q.remaining, count_t'(d2_cover_base));
    completes = d2_record_q.open
              && ((CoverW + 1)'(d2_record_q.remaining)
                  <= (CoverW + 1)'(d2_cover_base) + (CoverW + 1)'(grant_cells));
    giving_way = d2_active && quantum_spent(d2_used, regs.active_quantum) &&
        give_way[d2_port][d2_cls];
  end

  // ===========================================================================
  // Gates
  // ===========================================================================

  logic [RsvW:0] reserve_now;
  logic          gate_window;
  logic          gate_port;
  logic          gate_global;
  logic          gate_active;
  logic          gate_give_way;
  logic          gate_open;

  // Totals take their deltas in W, a cycle after the decision, so the gates
  // add the deltas still on their way.
  always_comb begin
    logic signed [DeltaW:0] window_fix;
    logic signed [CoverW:0] port_fix;
    window_fix = '0;
    if (w_src_q == d2_src) begin
      window_fix = window_fix + w_reserve_delta_q;
    end
    if (w1_src_q == d2_src) begin
      window_fix = window_fix + w1_reserve_delta_q;
    end
    port_fix = (w_port_q == d2_port) ? w_port_delta_q : '0;
    reserve_now = (RsvW + 1)'(signed'({2'b0, d2_reserve_q}) + (RsvW + 2)'(window_fix));
    gate_window = (reserve_now + (RsvW + 1)'(grant_cells)) <= (RsvW + 1)'(Window);
    gate_port = (signed'(GateW'(occ_q.port_pages[d2_port])) + signed'(GateW'(port_cover[d2_port]))
                 + GateW'(port_fix) + signed'(GateW'(grant_cells)))
              < signed'(GateW'(regs.egq_port_limit));
    gate_global = (signed'(GateW'(occ_q.total_pages)) + signed'(GateW'(total))
                   + GateW'(w_reserve_delta_q) + signed'(GateW'(grant_cells)))
                < signed'(GateW'(regs.egq_global_limit)
                   + (completes ? GateW'(regs.egq_complete_reserve) : '0));
    gate_active = d2_active || (active_count[d2_port] < regs.active_flow_limit);
    gate_give_way = !giving_way || open_packet;
    gate_open = !d2_open_q || open_packet;
    grant_commit = d2_q.valid && d2_q.op == OP_GRANT && up[d2_src] && grant_cells != '0
                 && gate_window && gate_port && gate_global && gate_active && gate_give_way
                 && gate_open;
  end

  // ===========================================================================
  // New state of the flow
  // ===========================================================================

  // Both outcomes, without and with the grant, are formed beside the gates,
  // so the commit only selects between them at the end of the cycle.
  typedef struct packed {
    logic [OutW:0]          out;
    logic [WantW:0]         want;
    logic [CoverW-1:0]      coverage;
    logic                   active;
    logic [UsedW-1:0]       used;
    logic                   close;
    logic                   leave;
    logic signed [DeltaW:0] reserve_delta;
    logic signed [CoverW:0] port_delta;
  } outcome_t;

  outcome_t [1:0] outcomes;
  outcome_t       chosen;

  for (genvar take = 0; take < 2; take++) begin : g_outcome
    always_comb begin
      logic     [GrantW-1:0] cells;
      logic     [   UsedW:0] used_sum;
      outcome_t              result;
      cells = (take != 0) ? grant_cells : '0;
      used_sum = {1'b0, d2_used} + (UsedW + 1)'(grant_cells);
      result.out = d2_out_base + (OutW + 1)'(cells);
      result.want = (d2_want > (WantW + 1)'(cells)) ? d2_want - (WantW + 1)'(cells) : '0;
      result.coverage = CoverW
          '(clamp_count(d2_cover_base_q + count_t'(d2_granted_fix) + count_t'(cells), CoverW));
      result.active = d2_record_q.open || result.coverage != '0;
      result.used = d2_used;
      result.close = d2_close;
      if (take != 0) begin
        result.close = giving_way;
        if (!d2_active) begin
          result.used = UsedW'(grant_cells);
        end else begin
          result.used = used_sum[UsedW] ? '1 : used_sum[UsedW-1:0];
        end
      end
      if (!result.active) begin
        result.used = '0;
      end
      if (d2_q.op == OP_CLEAR) begin
        result.out    = '0;
        result.want   = '0;
        result.coverage  = '0;
        result.active = 1'b0;
        result.used   = '0;
        result.close  = 1'b0;
      end
      result.leave = d2_q.op != OP_CLEAR && d2_active_old && !result.active
                   && (d2_close || (quantum_spent(d2_used, regs.active_quantum) &&
          give_way[d2_port][d2_cls]));
      result.reserve_delta = '0;
      if (d2_q.valid && (d2_q.op == OP_GRANT || d2_q.op == OP_STATUS)) begin
        result.reserve_delta = signed'({1'b0, DeltaW'(cells)})
                             - signed'({1'b0, d2_returned_delta_q});
      end
      result.port_delta = '0;
      if (d2_q.valid) begin
        result.port_delta = signed'({1'b0, result.coverage}) - signed'({1'b0, d2_cover_old});
      end
      outcomes[take] = result;
    end
  end

  logic [OutW:0] out_new;

  assign chosen  = outcomes[grant_commit];
  assign out_new = chosen.out;
  assign added   = grant_commit ? grant_cells : '0;

  always_comb begin
    d2_final = d2_record_q;
    d2_final.granted = d2_granted + count_t'(added);
    d2_final.used = chosen.used;
    d2_final.close = chosen.close;
    if (d2_q.op == OP_CLEAR) begin
      d2_final = '0;
    end
  end

  assign active_before = d2_active;
  assign cover_left = chosen.coverage != '0;
  assign out_left = chosen.out != '0;
  assign entry_due = d2_q.valid && d2_q.op == OP_REFRESH && up[d2_src] && d2_out_base != '0;

  assign update_eligible = chosen.want != '0 && chosen.out < (OutW + 1)'(FlowCap);
  assign update_yield = chosen.active && quantum_spent(chosen.used, regs.active_quantum);
  assign update_close_need = short_of_cover(
      d2_final.open, d2_final.remaining, count_t'(chosen.coverage)
  );
  assign update_leave = chosen.leave;
  assign reserve_delta = chosen.reserve_delta;
  assign port_delta = chosen.port_delta;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_outstanding_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_q.valid |-> out_new <= (OutW + 1)'(FlowCap))
  else $error("outstanding credit of a flow above the cap");

  a_full_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> out_new == (OutW + 1)'(FlowCap) || chosen.want == '0)
  else $error("grant of flow %0h left both room and need", {d2_src, d2_port, d2_cls});

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> int'(reserve_now) + int'(grant_cells) <= Window)
  else $error("grant beyond the source window");

  a_close_only_giving_way :
  assert property (@(posedge clk) disable iff (!rst_n) grant_commit && giving_way |-> open_packet)
  else
    $error(
        "closing grant to flow %0h with no open packet short of credit", {d2_src, d2_port, d2_cls}
    );

  a_active_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit && !d2_active |-> active_count[d2_port] < regs.active_flow_limit)
  else $error("grant activates a flow of port %0d at its active limit", d2_port);
`endif

endmodule
