// ============================================================================
// fl_egq_lists.sv : flow lists per port and class
// ============================================================================

module fl_egq_lists #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type head_t = logic,
    localparam int SrcW = $clog2(CFG.cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Flows = 1 << FlowW,
    localparam int Lists = fl_pkg::NumPorts * fl_pkg::NumClasses,
    localparam int ListW = fl_pkg::PortW + fl_pkg::ClassW
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // flow appended to the tail of its list
    input  logic                                             append_valid,
    input  logic  [           FlowW-1:0]                     append_flow,
    input  head_t                                            append_head,
    // head flow taken from the list of each port's chosen class
    input  logic  [fl_pkg::NumPorts-1:0]                     pop_req,
    input  logic  [fl_pkg::NumPorts-1:0][fl_pkg::ClassW-1:0] class_pick,
    output logic  [fl_pkg::NumPorts-1:0]                     pop_grant,
    output logic                                             pop_valid,
    output logic  [           FlowW-1:0]                     pop_flow,
    output head_t                                            head_rdata,
    // list state
    output logic  [           Lists-1:0]                     list_nonempty,
    output logic                                             pending_head,
    output logic  [           ListW-1:0]                     pending_list
);

  import fl_pkg::*;

  logic [   Lists-1:0][FlowW-1:0] list_head_q;
  logic [   Lists-1:0][FlowW-1:0] list_tail_q;
  logic [   ListW-1:0]            append_list;
  logic [   PortW-1:0]            pop_port;
  logic [   ListW-1:0]            pop_list;
  logic                           pop_last;
  logic [   FlowW-1:0]            next_flow_rdata;
  logic [NumPorts-1:0][FlowW-1:0] head_flow;
  logic [NumPorts-1:0]            head_last;
  logic                           append_emptied;

  assign append_list = ListW'(append_flow);

  // ==========================================================================
  // Flow heads and links
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width($bits(head_t))
  ) u_flow_head (
      .clk  (clk),
      .we   (append_valid),
      .waddr(append_flow),
      .wdata(append_head),
      .re   (pop_valid),
      .raddr(pop_flow),
      .rdata(head_rdata)
  );

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width(FlowW)
  ) u_flow_next (
      .clk(clk),
      .we   (append_valid && list_nonempty[append_list] && !append_emptied),
      .waddr(list_tail_q[append_list]),
      .wdata(append_flow),
      .re(pop_valid && !pop_last),
      .raddr(pop_flow),
      .rdata(next_flow_rdata)
  );

  // ==========================================================================
  // Pops: one a cycle, a list not popped again until its next head is read
  // ==========================================================================

  fl_rr_arb #(
      .N(NumPorts)
  ) u_pop_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pop_req),
      .accept     (1'b1),
      .grant      (pop_grant),
      .grant_index(pop_port)
  );

  // Each port looks up the head of its chosen list beside the arbiter, so
  // only an eight-way choice follows the grant
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_flow[p] = list_head_q[{PortW'(p), class_pick[p]}];
      head_last[p] = head_flow[p] == list_tail_q[{PortW'(p), class_pick[p]}];
    end
  end

  assign pop_valid = pop_req != '0;
  assign pop_list  = {pop_port, class_pick[pop_port]};
  assign pop_flow  = head_flow[pop_port];
  assign pop_last  = head_last[pop_port];

  // A pop that takes the last flow of the list being appended to. The port
  // of the append is known ahead of the grant, so the grant only selects.
  always_comb begin
    logic [PortW-1:0] port;
    port = PortW'(append_list >> ClassW);
    append_emptied = pop_grant[port] && class_pick[port] == ClassW'(append_list) && head_last[port];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty <= '0;
      pending_head  <= 1'b0;
    end else begin
      pending_head <= pop_valid && !pop_last;
      for (int p = 0; p < NumPorts; p++) begin
        if (pop_grant[p] && head_last[p]) begin
          list_nonempty[{PortW'(p), class_pick[p]}] <= 1'b0;
        end
      end
      if (append_valid) begin
        list_nonempty[append_list] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pending_list <= pop_list;
    end
    if (pending_head) begin
      list_head_q[pending_list] <= next_flow_rdata;
    end
    if (append_valid) begin
      list_tail_q[append_list] <= append_flow;
      if (!list_nonempty[append_list] || append_emptied) begin
        list_head_q[append_list] <= append_flow;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> list_nonempty[pop_list])
  else $error("pop of an empty list");

  a_one_pop_per_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pending_head |-> pop_list != pending_list)
  else $error("list popped while its head is being read");
`endif

endmodule
