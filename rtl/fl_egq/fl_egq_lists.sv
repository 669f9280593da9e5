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
  logic [   Lists-1:0][FlowW-1:0] list_before_tail_q;
  logic [   Lists-1:0]            list_single_q;
  logic [   ListW-1:0]            append_list;
  logic [   PortW-1:0]            pop_port;
  logic [   ListW-1:0]            pop_list;
  logic                           pop_last;
  logic [   FlowW-1:0]            next_flow_rdata;
  logic [NumPorts-1:0][FlowW-1:0] head_flow;
  logic [NumPorts-1:0]            head_last;
  logic                           append_emptied;
  logic [   Lists-1:0]            list_emptied;
  logic [   Lists-1:0]            head_write;
  logic [   FlowW-1:0]            pending_flow_q;
  logic                           pending_single;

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
  // only an eight-way choice follows the grant. Whether the head is also the
  // tail is kept in a flag per list, so no compare of the selected head and
  // tail lies between the class choice and the head writes.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      head_flow[p] = list_head_q[{PortW'(p), class_pick[p]}];
      head_last[p] = list_single_q[{PortW'(p), class_pick[p]}];
    end
  end

  assign pop_valid = pop_req != '0;
  assign pop_list  = {pop_port, class_pick[pop_port]};
  assign pop_flow  = head_flow[pop_port];
  assign pop_last  = head_last[pop_port];

  // Pops that take the last flow of a list, and appends that write the head
  // of an empty or emptied list, are worked out for every list. The append's
  // list then only enables its own, and no select over the list state
  // follows it.
  always_comb begin
    for (int l = 0; l < Lists; l++) begin
      logic [PortW-1:0] port;
      port = PortW'(l >> ClassW);
      list_emptied[l] = pop_grant[port] && class_pick[port] == ClassW'(l) && head_last[port];
      head_write[l] = append_valid && append_list == ListW'(l) &&
          (!list_nonempty[l] || list_emptied[l]);
    end
  end

  assign append_emptied = list_emptied[append_list];
  // The flow before the tail is kept per list, so a pop that leaves one flow
  // is found from registers. Comparing the new head with the tail put the
  // compare behind the link read.
  assign pending_single = pending_flow_q == list_before_tail_q[pending_list];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_nonempty <= '0;
      list_single_q <= '0;
      pending_head  <= 1'b0;
    end else begin
      pending_head <= pop_valid && !pop_last;
      for (int l = 0; l < Lists; l++) begin
        if (list_emptied[l]) begin
          list_nonempty[l] <= 1'b0;
        end
        if (append_valid && append_list == ListW'(l)) begin
          list_nonempty[l] <= 1'b1;
          list_single_q[l] <= head_write[l];
        end else if (pending_head && pending_list == ListW'(l)) begin
          list_single_q[l] <= pending_single;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop_valid) begin
      pending_list   <= pop_list;
      pending_flow_q <= pop_flow;
    end
    if (append_valid) begin
      list_tail_q[append_list]        <= append_flow;
      list_before_tail_q[append_list] <= list_tail_q[append_list];
    end
    for (int l = 0; l < Lists; l++) begin
      if (head_write[l]) begin
        list_head_q[l] <= append_flow;
      end else if (pending_head && pending_list == ListW'(l)) begin
        list_head_q[l] <= next_flow_rdata;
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

  for (genvar l = 0; l < Lists; l++) begin : g_single_check
    a_single_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        list_nonempty[l] |-> list_single_q[l] == (list_head_q[l] == list_tail_q[l]))
    else $error("list %0d single flag does not match its head and tail", l);
  end

  a_one_pop_per_list :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_valid && pending_head |-> pop_list != pending_list)
  else $error("list popped while its head is being read");
`endif

endmodule
