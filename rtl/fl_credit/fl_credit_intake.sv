// =============================================================================
// fl_credit_intake.sv  Status intake and repeat filter
// =============================================================================

module fl_credit_intake
  import fl_credit_pkg::*;
#(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Flows = Cards * fl_pkg::NumPorts * fl_pkg::NumClasses
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Cards-1:0] up,
    input logic [Flows-1:0] known,

    // receive side
    input  logic    status_valid,
    output logic    status_ready,
    input  status_t status,

    // counts of every flow record write
    input logic                write_valid,
    input logic    [FlowW-1:0] write_flow,
    input counts_t             write_counts,

    // toward the choice of operation
    output logic    queue_valid,
    input  logic    queue_ready,
    output status_t queue_status,

    // the picked flow has a status in the queue
    input  logic [FlowW-1:0] pick_flow,
    output logic             pick_hold
);

  import fl_pkg::*;

  localparam int QueueDepth = 8;
  localparam int QueuePtrW = $clog2(QueueDepth);
  localparam int QueueCountW = $clog2(QueueDepth + 1);

  function automatic logic [FlowW-1:0] flow_of(logic [SrcW-1:0] src, port_t port, class_t cls);
    return {src, port, cls};
  endfunction

  // live_q is low in reset, so nothing is taken until reset ends
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Take: one status a cycle
  // ===========================================================================

  // Every status in the two stages below has a queue place kept for it, so
  // a status that passes never waits for room
  logic                      s0_valid_q;
  status_t                   s0_status_q;
  logic                      s1_valid_q;
  status_t                   s1_status_q;
  logic                      s1_known_q;
  logic                      s1_collide_q;
  logic    [QueueCountW-1:0] queue_count;
  logic                      take;
  logic                      keep;

  always_comb begin
    int held;
    held = int'(queue_count) + int'(s0_valid_q) + int'(s1_valid_q);
    status_ready = live_q && held < QueueDepth;
  end

  // statuses of a card that is not up are dropped here
  assign take = status_valid && status_ready;
  assign keep = take && (int'(status.card) < Cards) && up[SrcW'(status.card)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q  <= 1'b0;
      s0_status_q <= '0;
    end else begin
      s0_valid_q <= keep;
      if (keep) begin
        s0_status_q <= status;
      end
    end
  end

  // ===========================================================================
  // Shadow of the record counts
  // ===========================================================================

  // The shadow holds the demand, sent and returned counts of every record
  // write, so it is never ahead of the flow state RAM. A flow not yet
  // written is not read, and a read that meets a write of its flow is not
  // trusted, because the register file does not define that case.
  logic    [FlowW-1:0] s0_flow;
  logic                s0_known;
  counts_t             shadow_rdata;

  assign s0_flow  = flow_of(SrcW'(s0_status_q.card), s0_status_q.port, s0_status_q.cls);
  assign s0_known = known[s0_flow];

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width($bits(counts_t))
  ) u_shadow_ram (
      .clk  (clk),
      .we   (write_valid),
      .waddr(write_flow),
      .wdata(write_counts),
      .re   (s0_valid_q && s0_known),
      .raddr(s0_flow),
      .rdata(shadow_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_status_q  <= '0;
      s1_known_q   <= 1'b0;
      s1_collide_q <= 1'b0;
    end else begin
      s1_valid_q   <= s0_valid_q;
      s1_status_q  <= s0_status_q;
      s1_known_q   <= s0_known;
      s1_collide_q <= write_valid && write_flow == s0_flow;
    end
  end

  // ===========================================================================
  // Filter
  // ===========================================================================

  // A status with no count newer than the record would change nothing in
  // it, so it is dropped here instead of taking a slot of the flow
  // pipeline. Most refresh entries are such repeats.
  logic newer;
  logic pass;

  always_comb begin
    newer = count_after(s1_status_q.demand, shadow_rdata.demand) ||
        count_after(s1_status_q.sent, shadow_rdata.sent) ||
        count_after(s1_status_q.returned, shadow_rdata.returned);
    pass = s1_valid_q && (!s1_known_q || s1_collide_q || newer);
  end

  // ===========================================================================
  // Status queue
  // ===========================================================================

  // A grant of a flow whose status waits here is held until the status has
  // entered the pipeline, so a grant is never decided on a status older than
  // one taken three cycles before it
  logic    [ QueueDepth-1:0] slot_valid_q;
  status_t [ QueueDepth-1:0] slot_q;
  logic    [  QueuePtrW-1:0] head_q;
  logic    [  QueuePtrW-1:0] tail_q;
  logic    [QueueCountW-1:0] count_q;
  logic                      pop;
  logic    [ QueueDepth-1:0] slot_match;

  assign pop          = queue_valid && queue_ready;
  assign queue_valid  = count_q != '0;
  assign queue_status = slot_q[head_q];
  assign queue_count  = count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      if (pass) begin
        slot_valid_q[tail_q] <= 1'b1;
        tail_q               <= tail_q + QueuePtrW'(1);
      end
      if (pop) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + QueuePtrW'(1);
      end
      if (pass && !pop) begin
        count_q <= count_q + QueueCountW'(1);
      end else if (pop && !pass) begin
        count_q <= count_q - QueueCountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass) begin
      slot_q[tail_q] <= s1_status_q;
    end
  end

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      slot_match[e] = slot_valid_q[e] &&
          flow_of(SrcW'(slot_q[e].card), slot_q[e].port, slot_q[e].cls) == pick_flow;
    end
    pick_hold = slot_match != '0;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) pass |-> count_q != QueueCountW'(QueueDepth))
  else $error("status passed the filter with the queue full");

  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) queue_ready |-> queue_valid)
  else $error("status taken from an empty queue");

  a_status_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      status_valid && !status_ready |=> status_valid && $stable(
      status
  ))
  else $error("status dropped or changed before it was taken");
`endif

endmodule
