// =============================================================================
// fl_credit_intake.sv  Status intake with counts kept per flow
// =============================================================================

module fl_credit_intake
  import fl_credit_pkg::*;
#(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW
) (
    input logic             clk,
    input logic             rst_n,
    input logic [Cards-1:0] up,

    // receive side
    input  logic    in_valid,
    output logic    in_ready,
    input  status_t in_status,

    // toward the choice of operation
    output logic    out_valid,
    input  logic    out_ready,
    output status_t out_status,

    // a status the flow record dropped, with the record's own counts
    input logic    drop_valid,
    input status_t drop_status,

    // the picked flow has a status held here
    input  logic             pick_valid,
    input  logic [FlowW-1:0] pick_flow,
    output logic             pick_hold
);

  import fl_pkg::*;

  localparam int Flows = Cards * NumPorts * NumClasses;
  localparam int RowW = NumPorts * NumClasses;
  localparam int RowIndexW = $clog2(RowW);
  localparam int InDepth = 2;
  localparam int OutDepth = 3;
  localparam int OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    count_t demand;
    count_t sent;
    count_t returned;
  } counts_t;

  function automatic logic [FlowW-1:0] flow_of(logic [SrcW-1:0] src, port_t port, class_t cls);
    return {src, port, cls};
  endfunction

  // Each count is kept only if newer, as the flow record merges them
  function automatic counts_t newest(counts_t held, counts_t fresh);
    counts_t result;
    result.demand   = count_after(fresh.demand, held.demand) ? fresh.demand : held.demand;
    result.sent     = count_after(fresh.sent, held.sent) ? fresh.sent : held.sent;
    result.returned = count_after(fresh.returned, held.returned) ? fresh.returned : held.returned;
    return result;
  endfunction

  // ===========================================================================
  // Held flags and counts
  // ===========================================================================

  // The count RAM holds the newest counts taken for every known flow: those
  // passed on to the flow record, or newer ones held here until they are.
  // The flags of a card that is not up are cleared, as its records are only
  // cleared then, so no count of an old session is compared or merged.
  logic    [Flows-1:0] known_q;
  logic    [Flows-1:0] held_q;
  logic    [Cards-1:0] card_held_q;

  logic                ram_read;
  logic    [FlowW-1:0] ram_raddr;
  counts_t             ram_rdata;
  logic                ram_write;
  logic    [FlowW-1:0] ram_waddr;
  counts_t             ram_wdata;

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width($bits(counts_t))
  ) u_count_ram (
      .clk  (clk),
      .we   (ram_write),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_read),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // Arrival: A1 reads the counts, A2 registers them, A3 merges, A4 writes
  // ===========================================================================

  // A status that the flow record drops as a protocol error was merged here
  // first, and later statuses would merge with its counts. The record's
  // counts therefore replace the kept ones. The replacement takes the A2 slot
  // in the cycle after the drop, as a status of an unknown flow, so it is
  // written as it is and orders with the arrivals of its flow.
  logic                fix_valid_q;
  status_t             fix_q;
  logic    [FlowW-1:0] fix_flow;
  counts_t             fix_counts;
  logic                fix_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_valid_q <= 1'b0;
      fix_q       <= '0;
    end else begin
      fix_valid_q <= drop_valid;
      fix_q       <= drop_status;
    end
  end

  assign fix_flow   = flow_of(SrcW'(fix_q.card), fix_q.port, fix_q.cls);
  assign fix_counts = '{demand: fix_q.demand, sent: fix_q.sent, returned: fix_q.returned};
  assign fix_take   = fix_valid_q && up[SrcW'(fix_q.card)];

  logic                  a1_valid;
  status_t               a1_status;
  logic                  a1_pop;
  logic    [  FlowW-1:0] a1_flow;
  counts_t               a1_counts;
  logic                  a1_keep;
  logic                  a1_known;
  logic                  a1_block;
  logic                  arrival_wants;
  logic                  arrival_read;

  logic                  a2_valid_q;
  logic    [  FlowW-1:0] a2_flow_q;
  counts_t               a2_counts_q;
  logic                  a2_known_q;

  logic                  a3_valid_q;
  logic    [  FlowW-1:0] a3_flow_q;
  counts_t               a3_counts_q;
  logic                  a3_known_q;
  counts_t               a3_old_q;
  counts_t               a3_merged;
  logic                  a3_news;

  logic                  a4_valid_q;
  logic    [  FlowW-1:0] a4_flow_q;
  counts_t               a4_counts_q;

  // Statuses of a card that is not up when they are taken are dropped. Two
  // input slots with a registered ready keep the receive side off the
  // checks below.
  logic                  in_keep;
  logic                  in_take;
  logic                  in_ready_q;
  logic    [InDepth-1:0] in_valid_q;
  status_t [InDepth-1:0] in_q;
  logic    [InDepth-1:0] in_valid_next;
  status_t [InDepth-1:0] in_next;

  assign in_keep   = (int'(in_status.card) < Cards) && up[SrcW'(in_status.card)];
  assign in_ready  = in_ready_q;
  assign in_take   = in_valid && in_ready_q && in_keep;
  assign a1_valid  = in_valid_q[0];
  assign a1_status = in_q[0];

  always_comb begin
    logic placed;
    in_valid_next = in_valid_q;
    in_next       = in_q;
    if (a1_pop) begin
      for (int e = 0; e < InDepth - 1; e++) begin
        in_valid_next[e] = in_valid_q[e+1];
        in_next[e]       = in_q[e+1];
      end
      in_valid_next[InDepth-1] = 1'b0;
    end
    placed = 1'b0;
    for (int e = 0; e < InDepth; e++) begin
      if (in_take && !placed && !in_valid_next[e]) begin
        in_valid_next[e] = 1'b1;
        in_next[e]       = in_status;
        placed           = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q <= 1'b0;
      in_valid_q <= '0;
      in_q       <= '0;
    end else begin
      in_ready_q <= !in_valid_next[InDepth-1];
      in_valid_q <= in_valid_next;
      in_q       <= in_next;
    end
  end

  // A status of a flow still on its way to the RAM waits, so each merge
  // reads the counts of the arrival before it. A card that went down since
  // drops its statuses here.
  assign a1_flow = flow_of(SrcW'(a1_status.card), a1_status.port, a1_status.cls);
  assign a1_counts = '{
          demand: a1_status.demand,
          sent: a1_status.sent,
          returned: a1_status.returned
      };
  assign a1_keep = up[SrcW'(a1_status.card)];
  assign a1_known = known_q[a1_flow];
  assign a1_block = (a2_valid_q && a2_flow_q == a1_flow) || (a3_valid_q && a3_flow_q == a1_flow)
                 || (a4_valid_q && a4_flow_q == a1_flow);
  assign arrival_wants = a1_valid && a1_keep && !a1_block && a1_known && !fix_valid_q;

  // A status with no count newer than those taken before would change
  // nothing in the flow record, so it is dropped here instead of taking a
  // slot of the flow pipeline. Most refresh statuses are such repeats.
  always_comb begin
    a3_merged = a3_counts_q;
    a3_news   = 1'b1;
    if (a3_known_q) begin
      a3_merged = newest(a3_old_q, a3_counts_q);
      a3_news = count_after(a3_counts_q.demand, a3_old_q.demand) || count_after(
          a3_counts_q.sent, a3_old_q.sent) || count_after(a3_counts_q.returned, a3_old_q.returned);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a2_valid_q  <= 1'b0;
      a2_flow_q   <= '0;
      a2_counts_q <= '0;
      a2_known_q  <= 1'b0;
      a3_valid_q  <= 1'b0;
      a3_flow_q   <= '0;
      a3_counts_q <= '0;
      a3_known_q  <= 1'b0;
      a3_old_q    <= '0;
      a4_valid_q  <= 1'b0;
      a4_flow_q   <= '0;
      a4_counts_q <= '0;
    end else begin
      a2_valid_q <= (a1_pop && a1_keep) || fix_take;
      a2_flow_q <= fix_valid_q ? fix_flow : a1_flow;
      a2_counts_q <= fix_valid_q ? fix_counts : a1_counts;
      a2_known_q <= a1_known && !fix_valid_q;
      a3_valid_q <= a2_valid_q;
      a3_flow_q <= a2_flow_q;
      a3_counts_q <= a2_counts_q;
      a3_known_q <= a2_known_q;
      a3_old_q <= ram_rdata;
      a4_valid_q <= a3_valid_q && a3_news;
      a4_flow_q <= a3_flow_q;
      a4_counts_q <= a3_merged;
    end
  end

  assign ram_write = a4_valid_q;
  assign ram_waddr = a4_flow_q;
  assign ram_wdata = a4_counts_q;

  // ===========================================================================
  // Service: held flows a card row at a time, the picked flow first
  // ===========================================================================

  logic                    next_valid_q;
  logic    [     SrcW-1:0] next_card_q;
  logic    [    Cards-1:0] card_request;
  logic    [     SrcW-1:0] card_index;

  logic    [     RowW-1:0] row_q;
  logic    [     SrcW-1:0] row_card_q;
  logic                    row_empty;
  logic                    row_load;
  logic    [RowIndexW-1:0] row_index;
  logic    [    FlowW-1:0] row_flow;

  logic                    pull_valid_q;
  logic    [    FlowW-1:0] pull_flow_q;
  logic    [     SrcW-1:0] pull_card;
  logic                    pull_row;

  logic                    serve_want;
  logic    [    FlowW-1:0] serve_flow;
  logic                    serve_ok;
  logic                    serve_wins;
  logic                    serve_take;
  logic                    prefer_serve_q;

  logic                    s1_valid_q;
  logic    [    FlowW-1:0] s1_flow_q;
  logic                    s1_direct_q;
  counts_t                 s1_counts_q;
  logic                    direct_want;
  logic                    direct_take;
  logic                    a4_waiting;

  logic    [ OutDepth-1:0] out_valid_q;
  status_t [ OutDepth-1:0] out_q;
  logic    [OutCountW-1:0] out_count;
  logic                    out_room;

  // The next card is chosen while the current row is served
  assign card_request = card_held_q & up;

  fl_credit_arb #(
      .N(Cards)
  ) u_card_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (card_request),
      .move       (!next_valid_q && card_request != '0),
      .move_index (card_index),
      .any        (),
      .grant_index(card_index)
  );

  assign row_empty = row_q == '0 || !up[row_card_q];
  assign row_load  = row_empty && next_valid_q;

  // First held flow of the row, by a binary tree of pairs rather than a
  // scan, which synthesis builds as a chain over the 64 flows
  always_comb begin
    logic [RowW-1:0]                node_any;
    logic [RowW-1:0][RowIndexW-1:0] node_index;
    node_any   = row_q;
    node_index = '0;
    for (int level = 0; level < RowIndexW; level++) begin
      for (int i = 0; i < (RowW >> (level + 1)); i++) begin
        node_index[i] = node_any[2*i] ? node_index[2*i] : node_index[2*i+1];
        node_index[i][level] = !node_any[2*i] && node_any[2*i+1];
        node_any[i] = node_any[2*i] || node_any[2*i+1];
      end
    end
    row_index = node_index[0];
  end

  assign row_flow  = {row_card_q, row_index};
  assign pull_card = pull_flow_q[FlowW-1-:SrcW];
  assign pull_row  = pull_card == row_card_q;

  // The read port goes to a merge or a service, taking turns when both wait.
  // A service never reads the flow that A4 writes in the same cycle.
  always_comb begin
    out_count = '0;
    for (int e = 0; e < OutDepth; e++) begin
      out_count += OutCountW'(out_valid_q[e]);
    end
    out_room = int'(out_count) + int'(s1_valid_q) < OutDepth;
  end

  // A status written in A4 for a flow that is not held, and not already on
  // its way out, goes to S1 directly with its merged counts, so it costs no
  // second read of the count RAM. The picked flow's service goes first, and
  // a row service and a direct status take turns.
  always_comb begin
    a4_waiting = s1_valid_q && s1_flow_q == a4_flow_q;
    for (int e = 0; e < OutDepth; e++) begin
      a4_waiting |= out_valid_q[e] &&
          flow_of(SrcW'(out_q[e].card), out_q[e].port, out_q[e].cls) == a4_flow_q;
    end
  end

  assign direct_want = a4_valid_q && up[a4_flow_q[FlowW-1-:SrcW]] && !held_q[a4_flow_q]
                    && !a4_waiting && out_room;
  assign serve_flow = pull_valid_q ? pull_flow_q : row_flow;
  assign serve_want = pull_valid_q ? up[pull_card] : !row_empty;
  assign direct_take = direct_want && !(serve_want && (pull_valid_q || prefer_serve_q));
  assign serve_ok = serve_want && out_room && !direct_take
                 && !(a4_valid_q && a4_flow_q == serve_flow);
  assign serve_wins = serve_ok && (prefer_serve_q || !arrival_wants);
  assign serve_take = serve_wins;
  assign arrival_read = arrival_wants && !serve_wins;
  assign a1_pop = a1_valid
      && (!a1_keep || (!a1_block && ((!a1_known && !fix_valid_q) || arrival_read)));

  assign ram_read = arrival_read || serve_take;
  assign ram_raddr = arrival_read ? a1_flow : serve_flow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q   <= 1'b0;
      next_card_q    <= '0;
      row_q          <= '0;
      row_card_q     <= '0;
      pull_valid_q   <= 1'b0;
      pull_flow_q    <= '0;
      prefer_serve_q <= 1'b0;
      s1_valid_q     <= 1'b0;
      s1_flow_q      <= '0;
      s1_direct_q    <= 1'b0;
      s1_counts_q    <= '0;
    end else begin
      if (!next_valid_q && card_request != '0) begin
        next_valid_q <= 1'b1;
        next_card_q  <= card_index;
      end else if (row_load) begin
        next_valid_q <= 1'b0;
      end

      if (row_load) begin
        row_q      <= held_q[next_card_q*RowW+:RowW];
        row_card_q <= next_card_q;
        if (serve_take && pull_valid_q && pull_card == next_card_q) begin
          row_q[pull_flow_q[RowIndexW-1:0]] <= 1'b0;
        end
      end else if (!up[row_card_q]) begin
        row_q <= '0;
      end else if (serve_take && (!pull_valid_q || pull_row)) begin
        row_q[serve_flow[RowIndexW-1:0]] <= 1'b0;
      end

      pull_valid_q <= pick_valid && held_q[pick_flow] && !(serve_take && serve_flow == pick_flow);
      pull_flow_q  <= pick_flow;

      if ((serve_ok && arrival_wants) || (direct_want && serve_want && !pull_valid_q)) begin
        prefer_serve_q <= !prefer_serve_q;
      end

      s1_valid_q  <= serve_take || direct_take;
      s1_flow_q   <= direct_take ? a4_flow_q : serve_flow;
      s1_direct_q <= direct_take;
      s1_counts_q <= a4_counts_q;
    end
  end

  // ===========================================================================
  // Flag updates
  // ===========================================================================

  logic [Flows-1:0] held_next;

  always_comb begin
    held_next = held_q;
    if (serve_take) begin
      held_next[serve_flow] = 1'b0;
    end
    if (a4_valid_q && !direct_take) begin
      held_next[a4_flow_q] = 1'b1;
    end
    for (int c = 0; c < Cards; c++) begin
      if (!up[c]) begin
        held_next[c*RowW+:RowW] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q     <= '0;
      held_q      <= '0;
      card_held_q <= '0;
    end else begin
      for (int c = 0; c < Cards; c++) begin
        known_q[c*RowW+:RowW] <= up[c] ? known_q[c*RowW+:RowW] : '0;
      end
      if (a4_valid_q && up[a4_flow_q[FlowW-1-:SrcW]]) begin
        known_q[a4_flow_q] <= 1'b1;
      end
      held_q <= held_next;
      for (int c = 0; c < Cards; c++) begin
        card_held_q[c] <= held_q[c*RowW+:RowW] != '0;
      end
    end
  end

  // ===========================================================================
  // Output slots
  // ===========================================================================

  // The counts read in S1 go to the output slots, oldest first. The room
  // for a read is judged from registers alone, so three slots keep one
  // status a cycle going out.
  logic    out_pop;
  status_t s1_status;

  always_comb begin
    s1_status          = '0;
    s1_status.card     = card_t'(s1_flow_q[FlowW-1-:SrcW]);
    s1_status.port     = s1_flow_q[ClassW+:PortW];
    s1_status.cls      = s1_flow_q[ClassW-1:0];
    s1_status.demand   = s1_direct_q ? s1_counts_q.demand : ram_rdata.demand;
    s1_status.sent     = s1_direct_q ? s1_counts_q.sent : ram_rdata.sent;
    s1_status.returned = s1_direct_q ? s1_counts_q.returned : ram_rdata.returned;
  end

  assign out_pop    = out_valid_q[0] && out_ready;
  assign out_valid  = out_valid_q[0];
  assign out_status = out_q[0];

  logic    [OutDepth-1:0] out_valid_next;
  status_t [OutDepth-1:0] out_next;

  always_comb begin
    logic placed;
    out_valid_next = out_valid_q;
    out_next       = out_q;
    if (out_pop) begin
      for (int e = 0; e < OutDepth - 1; e++) begin
        out_valid_next[e] = out_valid_q[e+1];
        out_next[e]       = out_q[e+1];
      end
      out_valid_next[OutDepth-1] = 1'b0;
    end
    placed = 1'b0;
    for (int e = 0; e < OutDepth; e++) begin
      if (s1_valid_q && !placed && !out_valid_next[e]) begin
        out_valid_next[e] = 1'b1;
        out_next[e]       = s1_status;
        placed            = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
      out_q       <= '0;
    end else begin
      out_valid_q <= out_valid_next;
      out_q       <= out_next;
    end
  end

  // ===========================================================================
  // Grant hold
  // ===========================================================================

  // A grant waits while a status of its flow is held or on its way, so it is
  // never decided on counts older than those taken here
  always_comb begin
    logic waiting;
    waiting = held_q[pick_flow];
    for (int e = 0; e < InDepth; e++) begin
      waiting |= in_valid_q[e] &&
          flow_of(SrcW'(in_q[e].card), in_q[e].port, in_q[e].cls) == pick_flow;
    end
    waiting |= a2_valid_q && a2_flow_q == pick_flow;
    waiting |= a3_valid_q && a3_flow_q == pick_flow;
    waiting |= a4_valid_q && a4_flow_q == pick_flow;
    waiting |= s1_valid_q && s1_flow_q == pick_flow;
    for (int e = 0; e < OutDepth; e++) begin
      waiting |= out_valid_q[e] &&
          flow_of(SrcW'(out_q[e].card), out_q[e].port, out_q[e].cls) == pick_flow;
    end
    pick_hold = pick_valid && waiting;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(arrival_read && serve_take))
  else $error("merge and service read the count RAM in one cycle");

  a_read_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read && ram_write |-> ram_raddr != ram_waddr)
  else $error("count RAM read and written at one address in one cycle");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q |-> !out_valid_q[OutDepth-1] || out_pop)
  else $error("status read with the output slots full");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_status
  ))
  else $error("status changed before it was taken");

  a_fix_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fix_valid_q |-> !(a1_pop && a1_keep))
  else $error("arrival and count replacement in A2 at once");

  a_served_known :
  assert property (@(posedge clk) disable iff (!rst_n) serve_take |-> known_q[serve_flow])
  else $error("service read of a flow with no counts");
`endif

endmodule
