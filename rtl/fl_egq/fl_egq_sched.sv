// ============================================================================
// fl_egq_sched.sv : class choice and port deficit round robin
// ============================================================================

module fl_egq_sched #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Lists = fl_pkg::NumPorts * fl_pkg::NumClasses,
    localparam int ListW = fl_pkg::PortW + fl_pkg::ClassW
) (
    input  logic                                                        clk,
    input  logic                                                        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The scheduler reads the rate and quantum registers only
    input  fl_pkg::fl_regs_t                                            regs,
    // verilator lint_on UNUSEDSIGNAL
    // list state
    input  logic             [           Lists-1:0]                     list_nonempty,
    input  logic                                                        pending_head,
    input  logic             [           ListW-1:0]                     pending_list,
    // class of the next visit per port
    input  logic             [fl_pkg::NumPorts-1:0]                     port_idle,
    input  logic             [fl_pkg::NumPorts-1:0]                     visit_over,
    input  logic             [fl_pkg::NumPorts-1:0]                     pop_grant,
    output logic             [fl_pkg::NumPorts-1:0]                     class_pick_valid,
    output logic             [fl_pkg::NumPorts-1:0][fl_pkg::ClassW-1:0] class_pick,
    // one packet a cycle among the ports in a visit
    input  logic             [fl_pkg::NumPorts-1:0]                     port_ready,
    input  logic             [fl_pkg::NumPorts-1:0]                     port_busy,
    input  logic             [fl_pkg::NumPorts-1:0]                     tx_port_ready,
    input  logic                                                        job_ready,
    input  logic             [fl_pkg::NumPorts-1:0][fl_pkg::ClassW-1:0] visit_class,
    input  fl_pkg::len_t     [fl_pkg::NumPorts-1:0]                     port_len,
    output logic                                                        pick,
    output fl_pkg::port_t                                               pick_port,
    output logic             [fl_pkg::NumPorts-1:0]                     class_spent,
    // line bytes sent, per segment lane
    input  logic             [                 1:0]                     sent_valid,
    input  fl_pkg::port_t    [                 1:0]                     sent_port,
    input  logic             [                 1:0][               6:0] sent_bytes
);

  import fl_pkg::*;

  localparam int DrrClasses = 6;
  localparam int WireOverhead = 20;
  localparam int DeficitW = 26;
  localparam int PendingW = 14;
  localparam int InFlightLimit = 256;

  typedef logic signed [DeficitW-1:0] deficit_t;

  // Classes 6 and 7 keep no deficit. Their entries stay at zero so a 3-bit
  // class indexes the array without reading past its end.
  deficit_t [  NumPorts-1:0][NumClasses-1:0] class_deficit_q;
  logic     [  NumPorts-1:0][           2:0] class_pointer_q;
  logic     [  NumPorts-1:0]                 class_round;
  logic     [  NumPorts-1:0]                 choice_valid;
  logic     [  NumPorts-1:0][    ClassW-1:0] choice;
  logic     [  NumPorts-1:0]                 choice_spent;

  deficit_t [  NumPorts-1:0]                 port_deficit_q;
  logic     [  NumPorts-1:0]                 port_grant;
  deficit_t [DrrClasses-1:0]                 class_refill_q;
  deficit_t [  NumPorts-1:0]                 port_quantum_q;
  logic     [  NumPorts-1:0]                 port_eligible;
  logic                                      port_round;
  logic     [  NumPorts-1:0][  PendingW-1:0] pending_q;
  logic     [  NumPorts-1:0]                 port_room;

  // ==========================================================================
  // Quanta from the registers, a cycle late
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_refill_q <= '0;
      port_quantum_q <= '0;
    end else begin
      for (int c = 0; c < DrrClasses; c++) begin
        class_refill_q[c] <= deficit_t'({regs.class_quantum[c], 8'd0}) -
            deficit_t'({regs.class_quantum[c], 4'd0});
      end
      for (int p = 0; p < NumPorts; p++) begin
        port_quantum_q[p] <= deficit_t'(regs.port_rate[p][23:6]);
      end
    end
  end

  // ==========================================================================
  // Class choice per port: 7, then 6, then DRR over 0 to 5
  // ==========================================================================

  // The choice is registered before the pop uses it. Only the port itself
  // pops its lists, and it is not idle in the cycle after a pop, so the list
  // it names is still backlogged. A flow appended meanwhile is seen a cycle
  // late.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic [NumClasses-1:0] ready;
      logic [NumClasses-1:0] positive;
      logic                  found;
      logic [           3:0] sum;
      logic [           2:0] turn;
      ready    = '0;
      positive = '0;
      found    = 1'b0;
      sum      = '0;
      turn     = '0;
      for (int c = 0; c < NumClasses; c++) begin
        ready[c] = list_nonempty[p*NumClasses+c] &&
            !(pending_head && pending_list == ListW'(p * NumClasses + c));
      end
      for (int c = 0; c < DrrClasses; c++) begin
        positive[c] = list_nonempty[p*NumClasses+c] && (class_deficit_q[p][c] > 0);
      end
      choice_valid[p] = 1'b0;
      choice[p]       = '0;
      class_round[p]  = 1'b0;
      if (ready[7]) begin
        choice_valid[p] = 1'b1;
        choice[p]       = 3'd7;
      end else if (ready[6]) begin
        choice_valid[p] = 1'b1;
        choice[p]       = 3'd6;
      end else if (positive != '0) begin
        for (int k = 0; k < DrrClasses; k++) begin
          sum  = {1'b0, class_pointer_q[p]} + 4'(k);
          turn = (sum >= 4'(DrrClasses)) ? 3'(sum - 4'(DrrClasses)) : 3'(sum);
          if (!found && positive[turn]) begin
            found           = 1'b1;
            choice_valid[p] = ready[turn];
            choice[p]       = turn;
          end
        end
      end else if (list_nonempty[p*NumClasses+:DrrClasses] != '0) begin
        class_round[p] = 1'b1;
      end
    end
  end

  // A pick that spends its class's deficit also ends the visit, and the port
  // can be idle in the next cycle. A choice of that class made beside the
  // pick is dropped, as it would give the class another visit on a spent
  // deficit.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      choice_spent[p] = port_grant[p] && class_spent[p] && visit_class[p] == choice[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_pick_valid <= '0;
      class_pick       <= '0;
    end else begin
      class_pick_valid <= choice_valid & ~choice_spent;
      class_pick       <= choice;
    end
  end

  // Rounds refill every backlogged class and clear the idle ones, and a pick
  // charges its class. A round is taken as soon as the visit is over, while
  // its flow is still being appended, so the next choice is ready when the
  // port turns idle. A visit moves the pointer to its class, and a round
  // moves it one class on, as the class visited last has had its turn. The
  // charged deficit is worked out beside the port pick, which only selects it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_deficit_q <= '0;
      class_pointer_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        deficit_t charged;
        charged = class_deficit_q[p][visit_class[p]] - deficit_t'(port_len[p]);
        if (visit_over[p] && class_round[p]) begin
          for (int c = 0; c < DrrClasses; c++) begin
            if (list_nonempty[p*NumClasses+c]) begin
              class_deficit_q[p][c] <= class_deficit_q[p][c] + class_refill_q[c];
            end else begin
              class_deficit_q[p][c] <= '0;
            end
          end
        end
        if (port_grant[p] && visit_class[p] < 3'(DrrClasses)) begin
          class_deficit_q[p][visit_class[p]] <= charged;
        end
        if (port_idle[p] && pop_grant[p] && class_pick[p] < 3'(DrrClasses)) begin
          class_pointer_q[p] <= class_pick[p];
        end else if (visit_over[p] && class_round[p]) begin
          class_pointer_q[p] <= (class_pointer_q[p] == 3'(DrrClasses - 1)) ? '0 :
                                                                              class_pointer_q[p] + 1'b1;
        end
      end
    end
  end

  // A visit also ends when its class has spent its deficit. Every port works
  // this out for its own next packet, so the pick only selects.
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      class_spent[p] = visit_class[p] < 3'(DrrClasses) &&
          class_deficit_q[p][visit_class[p]] <= deficit_t'(port_len[p]);
    end
  end

  // ==========================================================================
  // Bytes picked and not yet on the line
  // ==========================================================================

  // A port's readiness is seen only at a packet start, and a packet that
  // reaches the line while its port is not ready stops every port behind
  // it. A port is therefore picked only while fewer than 256 of its bytes
  // are picked and not yet sent, which keeps such a stop short.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [PendingW-1:0] sent;
        logic [PendingW-1:0] left;
        logic [PendingW-1:0] added;
        sent = '0;
        for (int k = 0; k < 2; k++) begin
          if (sent_valid[k] && sent_port[k] == PortW'(p)) begin
            sent += PendingW'(sent_bytes[k]);
          end
        end
        left  = pending_q[p] - sent;
        added = left + PendingW'(port_len[p]) + PendingW'(WireOverhead);
        pending_q[p] <= port_grant[p] ? added : left;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_room[p] = pending_q[p] < PendingW'(InFlightLimit);
    end
  end

  // ==========================================================================
  // Port DRR weighted by rate, one packet a cycle
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_eligible[p] = port_ready[p] && port_deficit_q[p] > 0 && job_ready && port_room[p];
    end
  end

  fl_rr_arb #(
      .N(NumPorts)
  ) u_port_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (port_eligible),
      .accept     (1'b1),
      .grant      (port_grant),
      .grant_index(pick_port)
  );

  // A new round starts only when no backlogged and ready port has deficit
  // left, so a port between two batches keeps its turn
  always_comb begin
    logic waiting;
    waiting = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      waiting |= port_busy[p] && tx_port_ready[p] && port_deficit_q[p] > 0;
    end
    pick       = port_eligible != '0;
    port_round = !pick && !waiting && (port_ready != '0) && job_ready;
  end

  // The charged and refilled deficits are worked out beside the pick, so the
  // grant only selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_deficit_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        deficit_t charged;
        deficit_t refilled;
        charged = port_deficit_q[p] - deficit_t'(port_len[p]) - deficit_t'(WireOverhead);
        // A round refills every backlogged port, ready or not, as a port
        // that is not ready when rounds start would lose its share. A port
        // that kept deficit while not ready is topped up to one quantum
        // only, so it cannot bank rounds and hold the next one back.
        if (port_deficit_q[p] > 0) begin
          refilled = port_quantum_q[p];
        end else begin
          refilled = port_deficit_q[p] + port_quantum_q[p];
        end
        // A port whose queue empties keeps its deficit up to one quantum,
        // so a gap of a few cycles in its backlog does not cost it the rest
        // of the round. An overdraft is kept as well.
        if (port_grant[p]) begin
          port_deficit_q[p] <= charged;
        end else if (!port_busy[p] && port_deficit_q[p] > port_quantum_q[p]) begin
          port_deficit_q[p] <= port_quantum_q[p];
        end else if (port_busy[p] && port_round) begin
          port_deficit_q[p] <= refilled;
        end
      end
    end
  end

  function automatic int max_packet_bytes();
    return CFG.max_packet;
  endfunction

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar p = 0; p < NumPorts; p++) begin : g_pending_check
    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        int'(pending_q[p]) < InFlightLimit + max_packet_bytes() + WireOverhead)
    else $error("port %0d has %0d bytes in flight", p, pending_q[p]);

    a_kept_deficit :
    assert property (@(posedge clk) disable iff (!rst_n)
        !port_busy[p] |=> port_deficit_q[p] <= $past(
        port_quantum_q[p]
    ))
    else $error("idle port %0d kept more than one quantum", p);
  end
`endif

endmodule
