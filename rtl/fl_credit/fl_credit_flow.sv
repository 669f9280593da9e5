// =============================================================================
// fl_credit_flow.sv  Flow state pipeline, gates and reservations
// =============================================================================

module fl_credit_flow #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type retire_t = fl_pkg::fl_retire_t,
    parameter type open_t = fl_pkg::fl_open_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int GrantW = 4,
    localparam int ActiveW = 11
) (
    input logic                            clk,
    input logic                            rst_n,
    input fl_pkg::fl_regs_t                regs,
    input fl_pkg::fl_egq_occ_t             occ,
    input logic                [Cards-1:0] up,

    // status intake
    input  logic    status_valid,
    output logic    status_ready,
    input  status_t status,

    // resequencer events
    input logic    retire_valid,
    input retire_t retire,
    input logic    open_valid,
    input open_t   open,

    // operation sources
    input  logic             pick_valid,
    input  logic [FlowW-1:0] pick_flow,
    input  logic             pick_open,
    output logic             pick_take,
    input  logic             clear_valid,
    input  logic [FlowW-1:0] clear_flow,
    input  logic             clear_last,
    output logic             clear_take,
    output logic             clear_done,
    input  logic             refresh_valid,
    input  logic [FlowW-1:0] refresh_flow,
    output logic             refresh_take,

    // bitmaps and picks
    output logic           [           Cards-1:0]              source_ok,
    output logic           [fl_pkg::NumPorts-1:0]              port_open,
    output logic                                               global_closed,
    output logic                                               update_valid,
    output logic           [           FlowW-1:0]              update_flow,
    output logic                                               update_eligible,
    output logic                                               update_credit,
    output logic                                               update_clear,
    output logic                                               commit_valid,
    output fl_pkg::port_t                                      commit_port,
    output fl_pkg::class_t                                     commit_cls,
    output logic           [            SrcW-1:0]              commit_src,
    output logic           [          GrantW-1:0]              commit_cells,
    output logic                                               commit_close,
    output logic                                               refused,
    output logic           [fl_pkg::NumPorts-1:0]              release_port,
    output logic                                               event_valid,
    output logic           [           FlowW-1:0]              event_flow,
    output logic                                               event_open,
    output logic           [           FlowW-1:0]              read_flow,
    input  logic                                               read_open,
    input  logic           [fl_pkg::NumPorts-1:0][ActiveW-1:0] active_count,

    // grant entries toward the cell builder
    output logic              entry_valid,
    input  logic              entry_ready,
    output fl_pkg::card_t     entry_card,
    output fl_pkg::fl_entry_t entry
);

  import fl_pkg::*;

  localparam int Flows = Cards * NumPorts * NumClasses;
  localparam int Window = int'(CFG.reseq_window);
  localparam int RsvW = $clog2(Window) + 2;
  localparam int TotalW = RsvW + SrcW;
  localparam int PortOutW = $clog2(Cards * NumClasses * GrantCells) + 1;
  localparam int GateW = 20;
  localparam int OutW = 5;
  localparam int WantW = 8;
  localparam int RemainW = 6;
  localparam int DeltaW = 6;
  localparam int EntryDepth = 8;
  localparam int EntryCountW = $clog2(EntryDepth + 1);
  localparam logic [OutW-1:0] FlowCap = OutW'(GrantCells);
  localparam count_t FullVoq = count_t'(1 << PageW);

  typedef enum logic [2:0] {
    OP_GRANT   = 3'd0,
    OP_STATUS  = 3'd1,
    OP_REFRESH = 3'd2,
    OP_CLEAR   = 3'd3
  } op_e;

  typedef struct packed {
    count_t granted;
    count_t demand;
    count_t sent;
    count_t returned;
  } record_t;

  typedef struct packed {
    card_t dst;
    fl_entry_t entry;
  } entry_item_t;

  function automatic logic [FlowW-1:0] flow_of(logic [SrcW-1:0] src, port_t port, class_t cls);
    return {src, port, cls};
  endfunction

  function automatic count_t newest(count_t a, count_t b);
    return count_after(a, b) ? a : b;
  endfunction

  // Signed 18-bit difference, clamped to a small unsigned range
  function automatic logic [OutW-1:0] clamp_out(count_t value);
    if (value[CountW-1]) begin
      return '0;
    end else if (value > count_t'((1 << OutW) - 1)) begin
      return '1;
    end
    return OutW'(value);
  endfunction

  function automatic logic [WantW-1:0] clamp_want(count_t value);
    if (value[CountW-1]) begin
      return '0;
    end else if (value > count_t'((1 << WantW) - 1)) begin
      return '1;
    end
    return WantW'(value);
  endfunction

  // ===========================================================================
  // Input registers
  // ===========================================================================

  fl_egq_occ_t occ_q;
  logic        live_q;

  // live_q is low in reset, so the status input takes nothing until reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q  <= '0;
      live_q <= 1'b0;
    end else begin
      occ_q  <= occ;
      live_q <= 1'b1;
    end
  end

  // Open events take effect one cycle after they arrive, and the pipeline
  // forwards them from that stage on.
  logic               event_prev_valid_q;
  logic [  FlowW-1:0] event_prev_flow_q;
  logic [RemainW-1:0] event_prev_remaining_q;
  logic [RemainW-1:0] event_remaining;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid            <= 1'b0;
      event_flow             <= '0;
      event_open             <= 1'b0;
      event_remaining        <= '0;
      event_prev_valid_q     <= 1'b0;
      event_prev_flow_q      <= '0;
      event_prev_remaining_q <= '0;
    end else begin
      event_valid <= open_valid && (int'(open.src) < Cards) && up[SrcW'(open.src)];
      event_flow <= flow_of(SrcW'(open.src), open.port, open.cls);
      event_open <= open.open;
      event_remaining <= open.open ? open.remaining : '0;
      event_prev_valid_q <= event_valid;
      event_prev_flow_q <= event_flow;
      event_prev_remaining_q <= event_remaining;
    end
  end

  // ===========================================================================
  // Issue: one read of the flow state a cycle
  // ===========================================================================

  logic                      status_drop;
  logic                      status_request;
  logic                      grant_request;
  logic                      entry_room;
  logic                      prefer_status_q;
  logic                      issue_valid;
  op_e                       issue_op;
  logic    [      FlowW-1:0] issue_flow;
  logic    [EntryCountW-1:0] entry_count;

  // Later stage registers, declared here for the issue rules
  logic                      w_valid_q;
  op_e                       w_op_q;
  logic    [      FlowW-1:0] w_flow_q;
  record_t                   w_record_q;
  logic                      d1_valid_q;
  op_e                       d1_op_q;
  logic                      d2_valid_q;
  op_e                       d2_op_q;

  assign status_drop = !(int'(status.card) < Cards) || !up[SrcW'(status.card)];

  // An entry slot is reserved for every grant or refresh in flight
  always_comb begin
    int reserved;
    reserved = int'(entry_count);
    if (d1_valid_q && (d1_op_q == OP_GRANT || d1_op_q == OP_REFRESH)) begin
      reserved++;
    end
    if (d2_valid_q && (d2_op_q == OP_GRANT || d2_op_q == OP_REFRESH)) begin
      reserved++;
    end
    entry_room = reserved < EntryDepth;
  end

  // Both RAMs are two one-port banks by address parity. An operation may not
  // read the bank that W writes in the same cycle, and a grant may not read
  // the open-packet bank that an open event writes, so such an operation
  // waits a cycle. Sweeps step one flow a cycle and never wait on themselves.
  logic             w_writes;
  logic [FlowW-1:0] status_flow;
  logic             status_bank_ok;
  logic             grant_bank_ok;
  logic             clear_bank_ok;
  logic             refresh_bank_ok;

  assign w_writes = w_valid_q && w_op_q != OP_REFRESH;
  assign status_flow = flow_of(SrcW'(status.card), status.port, status.cls);
  assign status_bank_ok = !w_writes || status_flow[0] != w_flow_q[0];
  assign grant_bank_ok   = (!w_writes || pick_flow[0] != w_flow_q[0])
                         && (!event_valid || pick_flow[0] != event_flow[0]);
  assign clear_bank_ok = !w_writes || clear_flow[0] != w_flow_q[0];
  assign refresh_bank_ok = !w_writes || refresh_flow[0] != w_flow_q[0];

  assign status_request = live_q && !clear_valid && status_valid && !status_drop && status_bank_ok;
  assign grant_request = !clear_valid && pick_valid && entry_room && grant_bank_ok;

  always_comb begin
    pick_take    = 1'b0;
    refresh_take = 1'b0;
    clear_take   = 1'b0;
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
    end else if (status_request && (prefer_status_q || !grant_request)) begin
      issue_valid  = 1'b1;
      issue_op     = OP_STATUS;
      issue_flow   = status_flow;
      status_ready = 1'b1;
    end else if (grant_request) begin
      issue_valid = 1'b1;
      issue_op    = OP_GRANT;
      issue_flow  = pick_flow;
      pick_take   = 1'b1;
    end else if (refresh_valid && entry_room && refresh_bank_ok) begin
      issue_valid  = 1'b1;
      issue_op     = OP_REFRESH;
      issue_flow   = refresh_flow;
      refresh_take = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_status_q <= 1'b1;
    end else if (status_request && grant_request) begin
      prefer_status_q <= !prefer_status_q;
    end
  end

  // ===========================================================================
  // Flow state and open-packet RAMs
  // ===========================================================================

  // A flow record counts as zero until its first write, so reset needs no
  // sweep of the RAMs, and an unwritten address is never read
  logic [Flows-1:0] known_q;
  logic [Flows-1:0] remain_known_q;
  logic             d1_known_q;
  logic             d1_remain_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q           <= '0;
      remain_known_q    <= '0;
      d1_known_q        <= 1'b0;
      d1_remain_known_q <= 1'b0;
    end else begin
      if (w_writes) begin
        known_q[w_flow_q] <= 1'b1;
      end
      if (event_valid) begin
        remain_known_q[event_flow] <= 1'b1;
      end
      d1_known_q        <= known_q[issue_flow];
      d1_remain_known_q <= remain_known_q[issue_flow];
    end
  end


  record_t               ram_rdata;
  logic    [RemainW-1:0] remain_rdata;

  fl_ram_1r1w #(
      .Depth       (Flows),
      .Width       ($bits(record_t)),
      .EvenOddBanks(1'b1)
  ) u_state_ram (
      .clk  (clk),
      .we   (w_valid_q && w_op_q != OP_REFRESH),
      .waddr(w_flow_q),
      .wdata(w_record_q),
      .re   (issue_valid && known_q[issue_flow]),
      .raddr(issue_flow),
      .rdata(ram_rdata)
  );

  // Written by open events only
  fl_ram_1r1w #(
      .Depth       (Flows),
      .Width       (RemainW),
      .EvenOddBanks(1'b1)
  ) u_remain_ram (
      .clk  (clk),
      .we   (event_valid),
      .waddr(event_flow),
      .wdata(event_remaining),
      .re   (issue_valid && issue_op == OP_GRANT && remain_known_q[issue_flow]),
      .raddr(issue_flow),
      .rdata(remain_rdata)
  );

  // ===========================================================================
  // D1: forwarding and status merge
  // ===========================================================================

  logic   [FlowW-1:0] d1_flow_q;
  logic               d1_open_q;
  count_t             d1_demand_q;
  count_t             d1_sent_q;
  count_t             d1_returned_q;
  logic               d1_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_op_q    <= OP_REFRESH;
      d1_flow_q  <= '0;
      d1_open_q  <= 1'b0;
      d1_demand_q <= '0;
      d1_sent_q   <= '0;
      d1_returned_q <= '0;
      d1_last_q  <= 1'b0;
    end else begin
      d1_valid_q    <= issue_valid;
      d1_op_q       <= issue_op;
      d1_flow_q     <= issue_flow;
      d1_open_q     <= pick_open;
      d1_demand_q   <= status.demand;
      d1_sent_q     <= status.sent;
      d1_returned_q <= status.returned;
      d1_last_q     <= clear_last;
    end
  end

  logic                  d2_clear_last_q;
  logic    [  FlowW-1:0] d2_flow_q;
  record_t               d2_record_q;
  record_t               w1_record_q;

  record_t               d1_current;
  record_t               d1_merged;
  logic                  d1_bogus;
  count_t                d1_ahead;
  count_t                d1_out_old;
  count_t                d1_out_base;
  count_t                d1_want_base;
  logic    [RemainW-1:0] d1_remaining;

  // The flow compares for forwarding are made in R against the operations
  // that will be one stage ahead, to keep them off the D1 adders.
  logic                  d1_hit_d2_q;
  logic                  d1_hit_w_q;
  logic                  d1_hit_w1_q;
  logic                  d2_hit_w_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_hit_d2_q <= 1'b0;
      d1_hit_w_q  <= 1'b0;
      d1_hit_w1_q <= 1'b0;
      d2_hit_w_q  <= 1'b0;
    end else begin
      d1_hit_d2_q <= d1_valid_q && d1_flow_q == issue_flow && d1_op_q != OP_REFRESH;
      d1_hit_w_q  <= d2_valid_q && d2_flow_q == issue_flow && d2_op_q != OP_REFRESH;
      d1_hit_w1_q <= w_valid_q && w_flow_q == issue_flow && w_op_q != OP_REFRESH;
      d2_hit_w_q  <= d1_hit_d2_q && d2_op_q == OP_GRANT && d1_op_q != OP_GRANT;
    end
  end

  // Youngest older writer first. Counts other than granted are final once an
  // operation leaves D1; granted is final only after D2, except for a clear.
  always_comb begin
    d1_current = d1_known_q ? ram_rdata : '0;
    if (d1_hit_w1_q) begin
      d1_current = w1_record_q;
    end
    if (d1_hit_w_q) begin
      d1_current = w_record_q;
    end
    if (d1_hit_d2_q) begin
      d1_current.demand   = d2_record_q.demand;
      d1_current.sent     = d2_record_q.sent;
      d1_current.returned = d2_record_q.returned;
      if (d2_op_q == OP_CLEAR) begin
        d1_current.granted = '0;
      end
    end
  end

  always_comb begin
    d1_merged = d1_current;
    d1_bogus  = 1'b0;
    if (d1_op_q == OP_STATUS) begin
      d1_merged.demand   = newest(d1_demand_q, d1_current.demand);
      d1_merged.sent     = newest(d1_sent_q, d1_current.sent);
      d1_merged.returned = newest(d1_returned_q, d1_current.returned);
    end else if (d1_op_q == OP_CLEAR) begin
      d1_merged = '0;
    end
    d1_out_old = d1_current.granted - d1_current.sent - d1_current.returned;
    d1_out_base = d1_merged.granted - d1_merged.sent - d1_merged.returned;
    d1_want_base = d1_merged.demand - d1_merged.granted + d1_merged.returned;
    // A status claiming more than was granted, or a demand more than a full
    // VOQ ahead of sent, is dropped whole. The check runs beside the merge
    // and picks the old values after it.
    d1_ahead = d1_merged.demand - d1_merged.sent;
    d1_bogus     = d1_op_q == OP_STATUS
                 && (d1_out_base[CountW-1] || (!d1_ahead[CountW-1] && d1_ahead > FullVoq));
    if (d1_bogus) begin
      d1_merged    = d1_current;
      d1_out_base  = d1_out_old;
      d1_want_base = d1_current.demand - d1_current.granted + d1_current.returned;
    end
  end

  always_comb begin
    d1_remaining = d1_remain_known_q ? remain_rdata : '0;
    if (event_prev_valid_q && event_prev_flow_q == d1_flow_q) begin
      d1_remaining = event_prev_remaining_q;
    end
    if (event_valid && event_flow == d1_flow_q) begin
      d1_remaining = event_remaining;
    end
  end

  // reservation of the source, corrected in D2
  logic [Cards-1:0][RsvW-1:0] reserve_q;
  logic [ RsvW-1:0]           d1_reserve;

  assign d1_reserve = reserve_q[d1_flow_q[FlowW-1-:SrcW]];

  // ===========================================================================
  // D2: grant decision, gates and bitmap update
  // ===========================================================================

  logic               d2_open_q;
  logic [   OutW-1:0] d2_out_old_q;
  logic [   OutW-1:0] d2_out_base_q;
  logic [  WantW-1:0] d2_want_q;
  logic [ DeltaW-1:0] d2_returned_delta_q;
  logic [RemainW-1:0] d2_remaining_q;
  logic [   RsvW-1:0] d2_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q          <= 1'b0;
      d2_op_q             <= OP_REFRESH;
      d2_flow_q           <= '0;
      d2_open_q           <= 1'b0;
      d2_record_q         <= '0;
      d2_out_old_q        <= '0;
      d2_out_base_q       <= '0;
      d2_want_q           <= '0;
      d2_returned_delta_q <= '0;
      d2_remaining_q      <= '0;
      d2_reserve_q        <= '0;
      d2_clear_last_q     <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
      d2_op_q <= d1_op_q;
      d2_flow_q <= d1_flow_q;
      d2_open_q <= d1_open_q;
      d2_record_q <= d1_merged;
      d2_out_old_q <= clamp_out(d1_out_old);
      d2_out_base_q <= clamp_out(d1_out_base);
      d2_want_q <= clamp_want(d1_want_base);
      d2_returned_delta_q <= DeltaW'(d1_merged.returned - d1_current.returned);
      d2_remaining_q <= (event_valid && event_flow == d1_flow_q) ? event_remaining : d1_remaining;
      d2_reserve_q <= d1_reserve;
      d2_clear_last_q <= d1_op_q == OP_CLEAR && d1_last_q;
    end
  end

  logic        [  SrcW-1:0] d2_src;
  port_t                    d2_port;
  class_t                   d2_cls;
  logic        [GrantW-1:0] w_cells_q;
  logic        [  SrcW-1:0] w_src_q;
  logic signed [  DeltaW:0] w_reserve_delta_q;

  assign d2_src = d2_flow_q[FlowW-1-:SrcW];
  assign d2_port = d2_flow_q[ClassW+:PortW];
  assign d2_cls = d2_flow_q[ClassW-1:0];
  assign read_flow = d2_flow_q;

  // A grant that committed last cycle to this flow is added here, because
  // D1 could not see it.
  logic   [ GrantW-1:0] d2_granted_fix;
  count_t               d2_granted;
  logic   [     OutW:0] d2_out_old;
  logic   [     OutW:0] d2_out_base;
  logic   [    WantW:0] d2_want;
  logic                 d2_open_now;
  logic   [RemainW-1:0] d2_remaining;

  always_comb begin
    d2_granted_fix = '0;
    if (d2_hit_w_q) begin
      d2_granted_fix = w_cells_q;
    end
    d2_granted = d2_record_q.granted + count_t'(d2_granted_fix);
    d2_out_old = {1'b0, d2_out_old_q} + (OutW + 1)'(d2_granted_fix);
    d2_out_base = {1'b0, d2_out_base_q} + (OutW + 1)'(d2_granted_fix);
    d2_want     = ({1'b0, d2_want_q} > (WantW + 1)'(d2_granted_fix))
                ? {1'b0, d2_want_q} - (WantW + 1)'(d2_granted_fix) : '0;
    d2_open_now = read_open;
    d2_remaining = d2_remaining_q;
    if (event_valid && event_flow == d2_flow_q) begin
      d2_open_now  = event_open;
      d2_remaining = event_remaining;
    end
  end

  // grant size
  logic [GrantW-1:0] room;
  logic [GrantW-1:0] grant_cells;
  logic              open_packet;
  logic              completes;

  // A grant is always the full min(8, need, 8 - outstanding), never cut to
  // the open packet. Completion only selects the global reserve.
  always_comb begin
    room = (d2_out_base >= (OutW + 1)'(FlowCap)) ? '0 : GrantW'(FlowCap - OutW'(d2_out_base));
    grant_cells = ((WantW + 1)'(room) < d2_want) ? room : GrantW'(d2_want);
    open_packet = d2_open_now && ((RemainW + 1)'(d2_remaining) > (RemainW + 1)'(d2_out_base));
    completes = d2_open_now
              && ((RemainW + 1)'(d2_remaining) <= (RemainW + 1)'(d2_out_base) + (RemainW + 1)'(grant_cells));
  end

  // gates
  logic        [      RsvW:0] reserve_now;
  logic                       gate_window;
  logic                       gate_port;
  logic                       gate_global;
  logic                       gate_active;
  logic                       gate_open;
  logic                       grant_commit;
  logic        [PortOutW-1:0] port_out_q         [NumPorts];
  logic        [  TotalW-1:0] total_q;

  port_t                      w_port_q;
  logic signed [    DeltaW:0] w_port_delta_q;
  logic        [    SrcW-1:0] w1_src_q;
  logic signed [    DeltaW:0] w1_reserve_delta_q;

  // Totals take their deltas in W, a cycle after the decision, so the gates
  // add the deltas still on their way.
  always_comb begin
    logic signed [DeltaW:0] window_fix;
    logic signed [DeltaW:0] port_fix;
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
    gate_port = (signed'(GateW'(occ_q.port_pages[d2_port])) + signed'(GateW'(port_out_q[d2_port]))
                 + GateW'(port_fix) + signed'(GateW'(grant_cells)))
              < signed'(GateW'(regs.egq_port_limit));
    gate_global = (signed'(GateW'(occ_q.total_pages)) + signed'(GateW'(total_q))
                   + GateW'(w_reserve_delta_q) + signed'(GateW'(grant_cells)))
                < signed'(GateW'(regs.egq_global_limit)
                   + (completes ? GateW'(regs.egq_complete_reserve) : '0));
    gate_active = (d2_out_old != '0) || d2_open_now
                || (active_count[d2_port] < regs.active_flow_limit);
    gate_open = !d2_open_q || open_packet;
    grant_commit = d2_valid_q && d2_op_q == OP_GRANT && up[d2_src] && grant_cells != '0
                 && gate_window && gate_port && gate_global && gate_active && gate_open;
  end

  assign commit_valid = grant_commit;
  assign commit_port  = d2_port;
  assign commit_cls   = d2_cls;
  assign commit_src   = d2_src;
  assign commit_cells = grant_cells;
  assign commit_close = 1'b0;
  assign refused      = d2_valid_q && d2_op_q == OP_GRANT && !grant_commit;

  logic signed [  DeltaW:0] reserve_delta;
  logic signed [  DeltaW:0] port_delta;
  logic                     retire_hit;
  logic        [  SrcW-1:0] retire_src;
  logic        [  RsvW-1:0] retire_amount;
  logic        [  SrcW-1:0] clear_src;

  // new state of the flow
  record_t                  d2_final;
  logic        [    OutW:0] out_new;
  logic        [   WantW:0] want_new;
  logic        [GrantW-1:0] added;

  always_comb begin
    added = grant_commit ? grant_cells : '0;
    d2_final = d2_record_q;
    d2_final.granted = d2_granted + count_t'(added);
    out_new = d2_out_base + (OutW + 1)'(added);
    want_new = (d2_want > (WantW + 1)'(added)) ? d2_want - (WantW + 1)'(added) : '0;
    if (d2_op_q == OP_CLEAR) begin
      d2_final = '0;
      out_new  = '0;
      want_new = '0;
    end
  end

  assign update_valid    = d2_valid_q && d2_op_q != OP_REFRESH;
  assign update_flow     = d2_flow_q;
  assign update_eligible = want_new != '0 && out_new < (OutW + 1)'(FlowCap);
  assign update_credit   = out_new != '0;
  assign update_clear    = d2_op_q == OP_CLEAR;

  // ===========================================================================
  // Grant entries
  // ===========================================================================

  entry_item_t entry_item;
  entry_item_t entry_head;
  logic        entry_push;
  logic        entry_fifo_ready;

  always_comb begin
    entry_item = '0;
    entry_item.dst = card_t'(d2_src);
    entry_item.entry.etype = ENTRY_GRANT;
    entry_item.entry.port = d2_port;
    entry_item.entry.cls = d2_cls;
    entry_item.entry.a = d2_final.granted;
    entry_push = grant_commit
               || (d2_valid_q && d2_op_q == OP_REFRESH && up[d2_src] && d2_out_base != '0);
  end

  fl_fifo #(
      .T    (entry_item_t),
      .Depth(EntryDepth)
  ) u_entry_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_push),
      .in_ready (entry_fifo_ready),
      .in_data  (entry_item),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry_head),
      .count    (entry_count)
  );

  assign entry_card = entry_head.dst;
  assign entry      = entry_head.entry;

  // ===========================================================================
  // W and W1: write-back and forwarding history
  // ===========================================================================


  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid_q          <= 1'b0;
      w_op_q             <= OP_REFRESH;
      w_flow_q           <= '0;
      w_record_q         <= '0;
      w_cells_q          <= '0;
      w_src_q            <= '0;
      w_port_q           <= '0;
      w_reserve_delta_q  <= '0;
      w_port_delta_q     <= '0;
      w1_src_q           <= '0;
      w1_reserve_delta_q <= '0;
      w1_record_q        <= '0;
    end else begin
      w_valid_q          <= d2_valid_q;
      w_op_q             <= d2_op_q;
      w_flow_q           <= d2_flow_q;
      w_record_q         <= d2_final;
      w_cells_q          <= added;
      w_src_q            <= d2_src;
      w_port_q           <= d2_port;
      w_reserve_delta_q  <= reserve_delta;
      w_port_delta_q     <= port_delta;
      w1_src_q           <= w_src_q;
      w1_reserve_delta_q <= w_reserve_delta_q;
      w1_record_q        <= w_record_q;
    end
  end

  always_comb begin
    release_port = '0;
    if (w_valid_q && w_op_q == OP_GRANT) begin
      release_port[w_port_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Reservations and outstanding credit
  // ===========================================================================


  assign clear_done = d2_valid_q && d2_clear_last_q;
  assign clear_src = d2_src;
  assign retire_src = SrcW'(retire.src);
  assign retire_hit = retire_valid && (int'(retire.src) < Cards)
                    && !(clear_done && clear_src == retire_src);

  always_comb begin
    reserve_delta = '0;
    if (d2_valid_q && (d2_op_q == OP_GRANT || d2_op_q == OP_STATUS)) begin
      reserve_delta = signed'({1'b0, (DeltaW)'(added)}) - signed'({1'b0, d2_returned_delta_q});
    end
    port_delta = '0;
    if (d2_valid_q && d2_op_q != OP_REFRESH) begin
      port_delta = signed'((DeltaW + 1)'(out_new)) - signed'((DeltaW + 1)'(d2_out_old));
    end
    retire_amount = (RsvW'(retire.count) > reserve_q[retire_src]) ? reserve_q[retire_src]
                  : RsvW'(retire.count);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= '0;
      total_q   <= '0;
    end else begin
      logic signed [TotalW+1:0] total_next;
      total_next = signed'({2'b0, total_q}) + (TotalW + 2)'(w_reserve_delta_q);
      for (int s = 0; s < Cards; s++) begin
        logic signed [RsvW+1:0] next;
        next = signed'({2'b0, reserve_q[s]});
        if (w_src_q == SrcW'(s)) begin
          next = next + (RsvW + 2)'(w_reserve_delta_q);
        end
        if (retire_hit && retire_src == SrcW'(s)) begin
          next = next - signed'({2'b0, retire_amount});
        end
        if (clear_done && clear_src == SrcW'(s)) begin
          next = '0;
        end
        reserve_q[s] <= next[RsvW+1] ? '0 : RsvW'(next);
      end
      if (retire_hit) begin
        total_next = total_next - signed'({2'b0, TotalW'(retire_amount)});
      end
      if (clear_done) begin
        total_next = total_next - signed'({2'b0, TotalW'(reserve_q[clear_src])});
      end
      total_q <= total_next[TotalW+1] ? '0 : TotalW'(total_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumPorts; p++) begin
        port_out_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (w_port_q == PortW'(p)) begin
          port_out_q[p] <= PortOutW'(signed'({1'b0, port_out_q[p]}) + w_port_delta_q);
        end
      end
    end
  end

  // ===========================================================================
  // Masks toward the picks
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_ok     <= '0;
      port_open     <= '0;
      global_closed <= 1'b1;
    end else begin
      for (int s = 0; s < Cards; s++) begin
        source_ok[s] <= up[s] && (int'(reserve_q[s]) + GrantCells <= Window);
      end
      for (int p = 0; p < NumPorts; p++) begin
        port_open[p] <= (GateW'(occ_q.port_pages[p]) + GateW'(port_out_q[p]) + GateW'(1))
                      < GateW'(regs.egq_port_limit);
      end
      global_closed <= (GateW'(occ_q.total_pages) + GateW'(total_q) + GateW'(1))
                     >= GateW'(regs.egq_global_limit);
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

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_fifo_ready)
  else $error("grant entry with the entry FIFO full");

  a_outstanding_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      d2_valid_q |-> out_new <= (OutW + 1)'(FlowCap))
  else $error("outstanding credit of a flow above the cap");

  a_full_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> out_new == (OutW + 1)'(FlowCap) || want_new == '0)
  else $error("grant of flow %0h left both room and need", d2_flow_q);

  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> int'(reserve_now) + int'(grant_cells) <= Window)
  else $error("grant beyond the source window");

  a_reserve_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_hit |-> int'(retire.count) <= int'(reserve_q[retire_src])
                     + ((w_src_q == retire_src) ? int'(w_reserve_delta_q) : 0))
  else $error("retire of more cells than reserved for source %0d", retire.src);

  a_port_credit_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(port_out_q[w_port_q]) + int'(w_port_delta_q) >= 0)
  else $error("outstanding credit of port %0d below zero", w_port_q);

  a_total_reserve_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_done |-> int'(total_q) >= int'(reserve_q[d2_src]))
  else $error("reservation of a source above the total");

`endif

endmodule
