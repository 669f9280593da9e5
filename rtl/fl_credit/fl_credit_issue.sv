// =============================================================================
// fl_credit_issue.sv  Reassembly steps and the choice of operation
// =============================================================================

module fl_credit_issue
  import fl_credit_pkg::*;
#(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type open_t = fl_pkg::fl_open_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Cards-1:0] up,

    // reassembly steps
    input logic  open_valid,
    input open_t open,

    // operation sources
    input  logic                status_valid,
    output logic                status_ready,
    input  status_t             status,
    input  logic                pick_valid,
    input  logic    [FlowW-1:0] pick_flow,
    input  logic                pick_hold,
    output logic                pick_take,
    input  logic                clear_valid,
    input  logic    [FlowW-1:0] clear_flow,
    output logic                clear_take,
    input  logic                refresh_valid,
    input  logic    [FlowW-1:0] refresh_flow,
    output logic                refresh_take,

    // pipeline state
    input logic entry_room,
    input logic w_writes,
    input logic w_bank,

    // read stage, a cycle after the choice
    input logic             read_valid,
    input op_e              read_op,
    input logic [FlowW-1:0] read_flow,

    output logic              issue_valid,
    output op_e               issue_op,
    output logic  [FlowW-1:0] issue_flow,
    output logic              step_known,
    output step_t             step_rdata
);

  import fl_pkg::*;

  localparam int Flows = Cards * NumPorts * NumClasses;
  localparam int VisitDepth = 32;
  localparam int VisitPtrW = $clog2(VisitDepth);

  function automatic logic [FlowW-1:0] flow_of(logic [SrcW-1:0] src, port_t port, class_t cls);
    return {src, port, cls};
  endfunction

  // live_q is low in reset, so the status input takes nothing until reset ends
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Reassembly steps
  // ===========================================================================

  // Steps are registered on arrival, off the step RAM address
  logic  open_valid_q;
  open_t open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_q       <= '0;
    end else begin
      open_valid_q <= open_valid;
      open_q       <= open;
    end
  end

  // Every step carries the flow's whole reassembly state and has no ready,
  // so it is written straight into the step RAM and the flow is queued for
  // a visit that merges it into the record. A visit that finds the queue
  // full is dropped: the record then keeps an older received count, which
  // only overstates coverage until the flow's next step or refresh pass.
  // A visit for the flow at the tail of the queue is already there.
  logic  [     FlowW-1:0]            step_flow;
  step_t                             step_in;
  logic                              step_write;
  logic  [VisitDepth-1:0][FlowW-1:0] visit_q;
  logic  [ VisitPtrW-1:0]            visit_head_q;
  logic  [ VisitPtrW-1:0]            visit_tail_q;
  logic  [ VisitPtrW-1:0]            visit_last;
  logic  [   VisitPtrW:0]            visit_count_q;
  logic  [     FlowW-1:0]            visit_flow;
  logic                              visit_valid;
  logic                              visit_merge;
  logic                              visit_append;
  logic                              visit_pop;

  always_comb begin
    step_flow         = flow_of(SrcW'(open_q.src), open_q.port, open_q.cls);
    step_in.received  = open_q.received;
    step_in.open      = open_q.open;
    step_in.remaining = open_q.open ? open_q.remaining : '0;
    step_write        = open_valid_q && (int'(open_q.src) < Cards) && up[SrcW'(open_q.src)];
  end

  assign visit_last = visit_tail_q - VisitPtrW'(1);
  assign visit_valid = visit_count_q != '0;
  assign visit_flow = visit_q[visit_head_q];
  assign visit_merge  = step_write && visit_valid && visit_q[visit_last] == step_flow
                      && !(visit_pop && visit_count_q == (VisitPtrW + 1)'(1));
  assign visit_append = step_write && !visit_merge && visit_count_q != (VisitPtrW + 1)'(VisitDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_head_q  <= '0;
      visit_tail_q  <= '0;
      visit_count_q <= '0;
    end else begin
      if (visit_append) begin
        visit_tail_q <= visit_tail_q + VisitPtrW'(1);
      end
      if (visit_pop) begin
        visit_head_q <= visit_head_q + VisitPtrW'(1);
      end
      if (visit_append && !visit_pop) begin
        visit_count_q <= visit_count_q + (VisitPtrW + 1)'(1);
      end else if (!visit_append && visit_pop) begin
        visit_count_q <= visit_count_q - (VisitPtrW + 1)'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (visit_append) begin
      visit_q[visit_tail_q] <= step_flow;
    end
  end

  // ===========================================================================
  // Step RAM
  // ===========================================================================

  // The step RAM reads as empty until the flow's first step after reset or
  // after its card was cleared
  logic [Flows-1:0] step_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_known_q <= '0;
      step_known   <= 1'b0;
    end else begin
      if (clear_take) begin
        step_known_q[clear_flow] <= 1'b0;
      end
      if (step_write) begin
        step_known_q[step_flow] <= 1'b1;
      end
      step_known <= step_known_q[read_flow] && !(read_valid && read_op == OP_CLEAR);
    end
  end

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width($bits(step_t))
  ) u_step_ram (
      .clk  (clk),
      .we   (step_write),
      .waddr(step_flow),
      .wdata(step_in),
      .re   (read_valid && step_known_q[read_flow]),
      .raddr(read_flow),
      .rdata(step_rdata)
  );

  // ===========================================================================
  // Issue: one read of the flow state a cycle
  // ===========================================================================

  logic status_drop;
  logic status_request;
  logic grant_request;
  logic visit_request;
  logic prefer_visit_q;

  assign status_drop = !(int'(status.card) < Cards) || !up[SrcW'(status.card)];

  // The flow state RAM is two one-port banks by bank_of(). An operation
  // reads a cycle after its choice and may not read the bank that W writes
  // then, so it waits a cycle when the operation now in D2 uses its bank.
  logic [FlowW-1:0] status_flow;
  logic             status_bank_ok;
  logic             grant_bank_ok;
  logic             clear_bank_ok;
  logic             refresh_bank_ok;
  logic             visit_bank_ok;

  assign status_flow = flow_of(SrcW'(status.card), status.port, status.cls);
  assign status_bank_ok = !w_writes || bank_of(status_flow[ClassW+PortW:0]) != w_bank;
  assign grant_bank_ok = !w_writes || bank_of(pick_flow[ClassW+PortW:0]) != w_bank;
  assign clear_bank_ok = !w_writes || bank_of(clear_flow[ClassW+PortW:0]) != w_bank;
  assign refresh_bank_ok = !w_writes || bank_of(refresh_flow[ClassW+PortW:0]) != w_bank;
  assign visit_bank_ok = !w_writes || bank_of(visit_flow[ClassW+PortW:0]) != w_bank;

  // Visits take every other slot while statuses or grants wait. A grant
  // goes ahead of a status, because the pick register serves every port, so
  // a pick that waits here holds back the grants of all ports. Statuses
  // merge while their flow is held, so a status that waits costs no slot.
  assign visit_request  = !clear_valid && visit_valid && up[visit_flow[FlowW-1-:SrcW]]
                        && visit_bank_ok;
  assign status_request = live_q && !clear_valid && status_valid && !status_drop && status_bank_ok;
  assign grant_request = !clear_valid && pick_valid && !pick_hold && entry_room && grant_bank_ok;

  always_comb begin
    pick_take    = 1'b0;
    refresh_take = 1'b0;
    clear_take   = 1'b0;
    visit_pop    = visit_valid && !up[visit_flow[FlowW-1-:SrcW]];
    status_ready = live_q && status_valid && status_drop;
    issue_valid  = 1'b0;
    issue_op     = OP_REFRESH;
    issue_flow   = refresh_flow;
    if (clear_valid) begin
      if (clear_bank_ok) begin
        issue_valid = 1'b1;
        issue_op    = OP_CLEAR;
        issue_flow  = clear_flow;
        clear_take  = 1'b1;
      end
    end else if (visit_request && (prefer_visit_q || !(status_request || grant_request))) begin
      issue_valid = 1'b1;
      issue_op    = OP_VISIT;
      issue_flow  = visit_flow;
      visit_pop   = 1'b1;
    end else if (grant_request) begin
      issue_valid = 1'b1;
      issue_op    = OP_GRANT;
      issue_flow  = pick_flow;
      pick_take   = 1'b1;
    end else if (status_request) begin
      issue_valid  = 1'b1;
      issue_op     = OP_STATUS;
      issue_flow   = status_flow;
      status_ready = 1'b1;
    end else if (refresh_valid && entry_room && refresh_bank_ok) begin
      issue_valid  = 1'b1;
      issue_op     = OP_REFRESH;
      issue_flow   = refresh_flow;
      refresh_take = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_visit_q <= 1'b1;
    end else if (visit_request && (status_request || grant_request)) begin
      prefer_visit_q <= !prefer_visit_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status
  ))
  else $error("status dropped or changed before it was taken");

  a_visit_pop :
  assert property (@(posedge clk) disable iff (!rst_n) visit_pop |-> visit_valid)
  else $error("visit taken from an empty queue");

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {pick_take, clear_take, refresh_take, status_ready && !status_drop}
  ))
  else $error("more than one operation taken in a cycle");
`endif

endmodule
