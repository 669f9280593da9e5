// =============================================================================
// fl_credit_flow.sv  Flow state RAM, merge and write-back
// =============================================================================

module fl_credit_flow
  import fl_credit_pkg::*;
#(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type open_t = fl_pkg::fl_open_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int GrantW = 4,
    localparam int ActiveW = 11,
    localparam int RsvW = $clog2(int'(CFG.reseq_window)) + 2,
    localparam int TotalW = RsvW + SrcW,
    localparam int PortCoverW = 16,
    localparam int DeltaW = 6,
    localparam int CoverW = 13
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

    // reassembly steps
    input logic  open_valid,
    input open_t open,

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

    // totals
    output fl_pkg::fl_egq_occ_t                                        occ_q,
    input  logic                [           Cards-1:0][      RsvW-1:0] reserve,
    input  logic                [          TotalW-1:0]                 total,
    input  logic                [fl_pkg::NumPorts-1:0][PortCoverW-1:0] port_cover,
    output logic                [            SrcW-1:0]                 w_src,
    output logic signed         [            DeltaW:0]                 w_reserve_delta,
    output fl_pkg::port_t                                              w_port,
    output logic signed         [            CoverW:0]                 w_port_delta,

    // bitmap updates and picks
    input  logic           [fl_pkg::NumPorts-1:0][fl_pkg::NumClasses-1:0] give_way,
    input  logic           [fl_pkg::NumPorts-1:0][           ActiveW-1:0] active_count,
    output logic                                                          update_valid,
    output logic           [           FlowW-1:0]                         update_flow,
    output logic                                                          update_eligible,
    output logic                                                          update_cover,
    output logic                                                          update_sweep,
    output logic                                                          update_open,
    output logic                                                          update_yield,
    output logic                                                          update_close_need,
    output logic                                                          update_leave,
    output logic                                                          update_clear,
    output logic                                                          commit_valid,
    output fl_pkg::port_t                                                 commit_port,
    output fl_pkg::class_t                                                commit_cls,
    output logic           [            SrcW-1:0]                         commit_src,
    output logic           [          GrantW-1:0]                         commit_cells,
    output logic                                                          commit_close,
    output logic                                                          commit_active,
    output logic                                                          refused,
    output logic           [fl_pkg::NumPorts-1:0]                         release_port,

    // grant entries toward the cell builder
    output logic              entry_valid,
    input  logic              entry_ready,
    output fl_pkg::card_t     entry_card,
    output fl_pkg::fl_entry_t entry
);

  import fl_pkg::*;

  localparam int Flows = Cards * NumPorts * NumClasses;
  localparam int OutW = 5;
  localparam int WantW = 8;
  localparam int EntryDepth = 8;
  localparam int EntryCountW = $clog2(EntryDepth + 1);
  localparam count_t FullVoq = count_t'(1 << PageW);

  typedef struct packed {
    card_t dst;
    fl_entry_t entry;
  } entry_item_t;

  function automatic logic [FlowW-1:0] flow_of(logic [SrcW-1:0] src, port_t port, class_t cls);
    return {src, port, cls};
  endfunction

  function automatic logic [FlowW-1:0] address_of(logic [FlowW-1:0] flow);
    return {flow[FlowW-1:1], bank_of(flow[ClassW+PortW:0])};
  endfunction

  // ===========================================================================
  // Input registers and time base
  // ===========================================================================

  time_t now_q;
  time_t expiry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ_q    <= '0;
      now_q    <= '0;
      expiry_q <= '0;
    end else begin
      occ_q    <= occ;
      now_q    <= now_q + time_t'(1);
      expiry_q <= time_t'(regs.cell_lifetime) + (time_t'(regs.cell_lifetime) << 1);
    end
  end

  // ===========================================================================
  // Issue: one read of the flow state a cycle
  // ===========================================================================

  logic                           issue_valid;
  op_e                            issue_op;
  logic         [      FlowW-1:0] issue_flow;
  logic                           step_known;
  step_t                          step_rdata;
  logic                           entry_room;
  logic         [EntryCountW-1:0] entry_count;

  // Later stage registers, declared here for the issue rules
  logic                           a_valid_q;
  op_e                            a_op_q;
  logic         [      FlowW-1:0] a_flow_q;
  logic                           d0_valid_q;
  op_e                            d0_op_q;
  logic         [      FlowW-1:0] d0_flow_q;
  logic                           d1_valid_q;
  op_e                            d1_op_q;
  logic         [      FlowW-1:0] d1_flow_q;
  logic                           d2_valid_q;
  op_e                            d2_op_q;
  logic         [      FlowW-1:0] d2_flow_q;
  logic                           w_valid_q;
  op_e                            w_op_q;
  logic         [      FlowW-1:0] w_flow_q;
  flow_record_t                   w_record_q;
  flow_record_t                   w1_record_q;
  flow_record_t                   d2_final;
  logic                           w_writes;

  assign w_writes = w_valid_q;

  // An entry slot is reserved for every grant or refresh in flight
  always_comb begin
    int reserved;
    reserved = int'(entry_count);
    if (a_valid_q && (a_op_q == OP_GRANT || a_op_q == OP_REFRESH)) begin
      reserved++;
    end
    if (d0_valid_q && (d0_op_q == OP_GRANT || d0_op_q == OP_REFRESH)) begin
      reserved++;
    end
    if (d1_valid_q && (d1_op_q == OP_GRANT || d1_op_q == OP_REFRESH)) begin
      reserved++;
    end
    if (d2_valid_q && (d2_op_q == OP_GRANT || d2_op_q == OP_REFRESH)) begin
      reserved++;
    end
    entry_room = reserved < EntryDepth;
  end

  fl_credit_issue #(
      .CFG     (CFG),
      .status_t(status_t),
      .open_t  (open_t)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .up           (up),
      .open_valid   (open_valid),
      .open         (open),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .pick_valid   (pick_valid),
      .pick_flow    (pick_flow),
      .pick_take    (pick_take),
      .clear_valid  (clear_valid),
      .clear_flow   (clear_flow),
      .clear_take   (clear_take),
      .refresh_valid(refresh_valid),
      .refresh_flow (refresh_flow),
      .refresh_take (refresh_take),
      .entry_room   (entry_room),
      .w_writes     (d2_valid_q),
      .w_bank       (bank_of(d2_flow_q[ClassW+PortW:0])),
      .read_valid   (a_valid_q),
      .read_op      (a_op_q),
      .read_flow    (a_flow_q),
      .issue_valid  (issue_valid),
      .issue_op     (issue_op),
      .issue_flow   (issue_flow),
      .step_known   (step_known),
      .step_rdata   (step_rdata)
  );

  // ===========================================================================
  // A: flow state read
  // ===========================================================================

  // The RAM is read a cycle after the choice, from registers, and its data
  // is registered in D0 before the merge. An operation reaches D1 three
  // cycles after its choice, so D1 forwards from D2, W, W1 and W2. The
  // flow compares are made in A against the operations that will be
  // ahead of it in D1.
  logic   a_open_q;
  count_t a_demand_q;
  count_t a_sent_q;
  count_t a_returned_q;
  logic   a_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q    <= 1'b0;
      a_op_q       <= OP_REFRESH;
      a_flow_q     <= '0;
      a_open_q     <= 1'b0;
      a_demand_q   <= '0;
      a_sent_q     <= '0;
      a_returned_q <= '0;
      a_last_q     <= 1'b0;
    end else begin
      a_valid_q    <= issue_valid;
      a_op_q       <= issue_op;
      a_flow_q     <= issue_flow;
      a_open_q     <= pick_open;
      a_demand_q   <= status.demand;
      a_sent_q     <= status.sent;
      a_returned_q <= status.returned;
      a_last_q     <= clear_last;
    end
  end

  // A flow record counts as zero until its first write, so reset needs no
  // sweep of the RAM, and an unwritten address is never read
  logic [Flows-1:0] known_q;
  logic             d0_known_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q    <= '0;
      d0_known_q <= 1'b0;
    end else begin
      if (w_writes) begin
        known_q[w_flow_q] <= 1'b1;
      end
      d0_known_q <= known_q[a_flow_q];
    end
  end

  flow_record_t ram_rdata;

  fl_ram_1r1w #(
      .Depth       (Flows),
      .Width       ($bits(flow_record_t)),
      .EvenOddBanks(1'b1)
  ) u_state_ram (
      .clk  (clk),
      .we   (w_writes),
      .waddr(address_of(w_flow_q)),
      .wdata(w_record_q),
      .re   (a_valid_q && known_q[a_flow_q]),
      .raddr(address_of(a_flow_q)),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // D0: read data registered
  // ===========================================================================

  logic   d0_open_q;
  count_t d0_demand_q;
  count_t d0_sent_q;
  count_t d0_returned_q;
  logic   d0_last_q;
  logic   d0_hit_d2_q;
  logic   d0_hit_w_q;
  logic   d0_hit_w1_q;
  logic   d0_hit_w2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_valid_q    <= 1'b0;
      d0_op_q       <= OP_REFRESH;
      d0_flow_q     <= '0;
      d0_open_q     <= 1'b0;
      d0_demand_q   <= '0;
      d0_sent_q     <= '0;
      d0_returned_q <= '0;
      d0_last_q     <= 1'b0;
      d0_hit_d2_q   <= 1'b0;
      d0_hit_w_q    <= 1'b0;
      d0_hit_w1_q   <= 1'b0;
      d0_hit_w2_q   <= 1'b0;
    end else begin
      d0_valid_q    <= a_valid_q;
      d0_op_q       <= a_op_q;
      d0_flow_q     <= a_flow_q;
      d0_open_q     <= a_open_q;
      d0_demand_q   <= a_demand_q;
      d0_sent_q     <= a_sent_q;
      d0_returned_q <= a_returned_q;
      d0_last_q     <= a_last_q;
      d0_hit_d2_q   <= d0_valid_q && d0_flow_q == a_flow_q;
      d0_hit_w_q    <= d1_valid_q && d1_flow_q == a_flow_q;
      d0_hit_w1_q   <= d2_valid_q && d2_flow_q == a_flow_q;
      d0_hit_w2_q   <= w_valid_q && w_flow_q == a_flow_q;
    end
  end

  // ===========================================================================
  // D1: forwarding and merge
  // ===========================================================================

  logic         d1_open_q;
  count_t       d1_demand_q;
  count_t       d1_sent_q;
  count_t       d1_returned_q;
  logic         d1_last_q;
  flow_record_t d1_rdata_q;
  logic         d1_step_known_q;
  step_t        d1_step_q;
  logic         d1_hit_d2_q;
  logic         d2_hit_w_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q      <= 1'b0;
      d1_op_q         <= OP_REFRESH;
      d1_flow_q       <= '0;
      d1_open_q       <= 1'b0;
      d1_demand_q     <= '0;
      d1_sent_q       <= '0;
      d1_returned_q   <= '0;
      d1_last_q       <= 1'b0;
      d1_rdata_q      <= '0;
      d1_step_known_q <= 1'b0;
      d1_step_q       <= '0;
      d1_hit_d2_q     <= 1'b0;
      d2_hit_w_q      <= 1'b0;
    end else begin
      d1_valid_q <= d0_valid_q;
      d1_op_q <= d0_op_q;
      d1_flow_q <= d0_flow_q;
      d1_open_q <= d0_open_q;
      d1_demand_q <= d0_demand_q;
      d1_sent_q <= d0_sent_q;
      d1_returned_q <= d0_returned_q;
      d1_last_q <= d0_last_q;
      d1_rdata_q      <= d0_hit_w_q ? d2_final : d0_hit_w1_q ? w_record_q
                       : d0_hit_w2_q ? w1_record_q : d0_known_q ? ram_rdata : '0;
      d1_step_known_q <= step_known;
      d1_step_q <= step_rdata;
      d1_hit_d2_q <= d0_hit_d2_q;
      d2_hit_w_q <= d1_hit_d2_q;
    end
  end

  logic         d2_clear_last_q;
  flow_record_t d2_record_q;

  flow_record_t d1_current;
  flow_record_t d1_merged;
  logic         d1_bogus;
  logic         d1_expired;
  time_t        d1_age;
  count_t       d1_ahead;
  count_t       d1_out_old;
  count_t       d1_out_base;
  count_t       d1_want_base;
  count_t       d1_cover_old;
  count_t       d1_cover_base;
  count_t       d1_want_old;
  count_t       d1_cover_stepped;

  // Youngest older writer first. W, W1 and W2 were merged into the read
  // data in D0, W from the record D2 was finishing then. The D2 fields of
  // the operation one stage ahead are not final yet: D2 takes them from W,
  // except after a clear.
  always_comb begin
    d1_current = d1_rdata_q;
    if (d1_hit_d2_q) begin
      d1_current.demand    = d2_record_q.demand;
      d1_current.sent      = d2_record_q.sent;
      d1_current.returned  = d2_record_q.returned;
      d1_current.received  = d2_record_q.received;
      d1_current.mark      = d2_record_q.mark;
      d1_current.mark_time = d2_record_q.mark_time;
      d1_current.marked    = d2_record_q.marked;
      d1_current.open      = d2_record_q.open;
      d1_current.remaining = d2_record_q.remaining;
      if (d2_op_q == OP_CLEAR) begin
        d1_current.granted = '0;
        d1_current.used    = '0;
        d1_current.close   = 1'b0;
      end
    end
  end

  // Expiry: a marked sent count held for 3 x CELL_LIFETIME is taken as
  // received, and the pass that clears a mark takes the next one at once
  always_comb begin
    d1_age     = now_q - d1_current.mark_time;
    d1_expired = d1_current.marked && !(d1_age < expiry_q);
  end

  // Every operation but a clear takes the newest reassembly step. A step
  // behind a count that expiry raised is ignored whole.
  flow_record_t d1_stepped;
  logic         d1_step_behind;

  logic         d1_newer_demand;
  logic         d1_newer_sent;
  logic         d1_newer_returned;

  // The step and the status are compared against each source of the record
  // at once, and the forwarding then selects the result
  always_comb begin
    d1_step_behind    = count_after(d1_rdata_q.received, d1_step_q.received);
    d1_newer_demand   = count_after(d1_demand_q, d1_rdata_q.demand);
    d1_newer_sent     = count_after(d1_sent_q, d1_rdata_q.sent);
    d1_newer_returned = count_after(d1_returned_q, d1_rdata_q.returned);
    if (d1_hit_d2_q) begin
      d1_step_behind    = count_after(d2_record_q.received, d1_step_q.received);
      d1_newer_demand   = count_after(d1_demand_q, d2_record_q.demand);
      d1_newer_sent     = count_after(d1_sent_q, d2_record_q.sent);
      d1_newer_returned = count_after(d1_returned_q, d2_record_q.returned);
    end
  end

  always_comb begin
    d1_stepped = d1_current;
    if (d1_step_known_q && !d1_step_behind) begin
      d1_stepped.received  = d1_step_q.received;
      d1_stepped.open      = d1_step_q.open;
      d1_stepped.remaining = d1_step_q.remaining;
    end
  end

  always_comb begin
    d1_merged = d1_stepped;
    d1_bogus  = 1'b0;
    case (d1_op_q)
      OP_STATUS: begin
        d1_merged.demand   = d1_newer_demand ? d1_demand_q : d1_current.demand;
        d1_merged.sent     = d1_newer_sent ? d1_sent_q : d1_current.sent;
        d1_merged.returned = d1_newer_returned ? d1_returned_q : d1_current.returned;
      end
      OP_REFRESH: begin
        if (d1_expired) begin
          if (count_after(d1_current.mark, d1_stepped.received)) begin
            d1_merged.received  = d1_current.mark;
            d1_merged.open      = 1'b0;
            d1_merged.remaining = '0;
          end
          d1_merged.marked    = count_after(d1_current.sent, d1_merged.received);
          d1_merged.mark      = d1_current.sent;
          d1_merged.mark_time = now_q;
        end else if (!d1_current.marked && count_after(d1_current.sent, d1_stepped.received)) begin
          d1_merged.marked    = 1'b1;
          d1_merged.mark      = d1_current.sent;
          d1_merged.mark_time = now_q;
        end
      end
      OP_CLEAR: begin
        d1_merged = '0;
      end
      default: begin
      end
    endcase
    d1_out_old = d1_current.granted - d1_current.sent - d1_current.returned;
    d1_out_base = d1_merged.granted - d1_merged.sent - d1_merged.returned;
    d1_want_base = d1_merged.demand - d1_merged.granted + d1_merged.returned;
    d1_cover_old = d1_current.granted - d1_current.returned - d1_current.received;
    d1_cover_base = d1_merged.granted - d1_merged.returned - d1_merged.received;
    // A status claiming more than was granted, or a demand more than a full
    // VOQ ahead of sent, is dropped whole. The check runs beside the merge
    // and the D2 registers pick the old values after the clamps.
    d1_ahead = d1_merged.demand - d1_merged.sent;
    d1_bogus     = d1_op_q == OP_STATUS
                 && (d1_out_base[CountW-1] || (!d1_ahead[CountW-1] && d1_ahead > FullVoq));
    d1_want_old = d1_current.demand - d1_current.granted + d1_current.returned;
    d1_cover_stepped = d1_stepped.granted - d1_stepped.returned - d1_stepped.received;
  end

  // reservation of the source, corrected in D2
  logic [RsvW-1:0] d1_reserve;

  assign d1_reserve = reserve[d1_flow_q[FlowW-1-:SrcW]];

  // ===========================================================================
  // D2: grant decision and gates
  // ===========================================================================

  logic                d2_open_q;
  logic                d2_open_old_q;
  logic   [  OutW-1:0] d2_out_base_q;
  logic   [ WantW-1:0] d2_want_q;
  count_t              d2_cover_old_q;
  count_t              d2_cover_base_q;
  logic   [DeltaW-1:0] d2_returned_delta_q;
  logic   [  RsvW-1:0] d2_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q          <= 1'b0;
      d2_op_q             <= OP_REFRESH;
      d2_flow_q           <= '0;
      d2_open_q           <= 1'b0;
      d2_open_old_q       <= 1'b0;
      d2_record_q         <= '0;
      d2_out_base_q       <= '0;
      d2_want_q           <= '0;
      d2_cover_old_q      <= '0;
      d2_cover_base_q     <= '0;
      d2_returned_delta_q <= '0;
      d2_reserve_q        <= '0;
      d2_clear_last_q     <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
      d2_op_q <= d1_op_q;
      d2_flow_q <= d1_flow_q;
      d2_open_q <= d1_open_q;
      d2_open_old_q <= d1_current.open;
      d2_record_q <= d1_bogus ? d1_stepped : d1_merged;
      d2_out_base_q <= d1_bogus ? OutW'(clamp_count(
          d1_out_old, OutW
      )) : OutW'(clamp_count(
          d1_out_base, OutW
      ));
      d2_want_q <= d1_bogus ? WantW'(clamp_count(
          d1_want_old, WantW
      )) : WantW'(clamp_count(
          d1_want_base, WantW
      ));
      d2_cover_old_q <= d1_cover_old;
      d2_cover_base_q <= d1_bogus ? d1_cover_stepped : d1_cover_base;
      d2_returned_delta_q <= d1_bogus ? '0 : DeltaW'(d1_merged.returned - d1_current.returned);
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
  port_t                    w_port_q;
  logic signed [  CoverW:0] w_port_delta_q;
  logic        [  SrcW-1:0] w1_src_q;
  logic signed [  DeltaW:0] w1_reserve_delta_q;

  logic                     grant_commit;
  logic        [GrantW-1:0] grant_cells;
  logic                     giving_way;
  logic                     active_before;
  logic        [GrantW-1:0] added;
  logic        [CoverW-1:0] d2_cover_old;
  logic                     cover_left;
  logic                     out_left;
  logic                     entry_due;
  logic signed [  DeltaW:0] reserve_delta;
  logic signed [  CoverW:0] port_delta;

  assign d2_src  = d2_flow_q[FlowW-1-:SrcW];
  assign d2_port = d2_flow_q[ClassW+:PortW];
  assign d2_cls  = d2_flow_q[ClassW-1:0];

  fl_credit_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs               (regs),
      .occ_q              (occ_q),
      .up                 (up),
      .d2_valid_q         (d2_valid_q),
      .d2_op_q            (d2_op_q),
      .d2_flow_q          (d2_flow_q),
      .d2_open_q          (d2_open_q),
      .d2_open_old_q      (d2_open_old_q),
      .d2_record_q        (d2_record_q),
      .d2_out_base_q      (d2_out_base_q),
      .d2_want_q          (d2_want_q),
      .d2_cover_old_q     (d2_cover_old_q),
      .d2_cover_base_q    (d2_cover_base_q),
      .d2_returned_delta_q(d2_returned_delta_q),
      .d2_reserve_q       (d2_reserve_q),
      .d2_hit_w_q         (d2_hit_w_q),
      .w_used_q           (w_record_q.used),
      .w_close_q          (w_record_q.close),
      .w_cells_q          (w_cells_q),
      .w_src_q            (w_src_q),
      .w_reserve_delta_q  (w_reserve_delta_q),
      .w_port_q           (w_port_q),
      .w_port_delta_q     (w_port_delta_q),
      .w1_src_q           (w1_src_q),
      .w1_reserve_delta_q (w1_reserve_delta_q),
      .total              (total),
      .port_cover         (port_cover),
      .give_way           (give_way),
      .active_count       (active_count),
      .grant_commit       (grant_commit),
      .grant_cells        (grant_cells),
      .giving_way         (giving_way),
      .added              (added),
      .d2_final           (d2_final),
      .d2_cover_old       (d2_cover_old),
      .active_before      (active_before),
      .cover_left         (cover_left),
      .out_left           (out_left),
      .entry_due          (entry_due),
      .update_eligible    (update_eligible),
      .update_yield       (update_yield),
      .update_close_need  (update_close_need),
      .update_leave       (update_leave),
      .reserve_delta      (reserve_delta),
      .port_delta         (port_delta)
  );

  assign commit_valid  = grant_commit;
  assign commit_port   = d2_port;
  assign commit_cls    = d2_cls;
  assign commit_src    = d2_src;
  assign commit_cells  = grant_cells;
  assign commit_close  = giving_way;
  assign commit_active = active_before;
  assign refused       = d2_valid_q && d2_op_q == OP_GRANT && !grant_commit;

  assign update_valid  = d2_valid_q;
  assign update_flow   = d2_flow_q;
  assign update_cover  = cover_left;
  assign update_sweep  = out_left || cover_left;
  assign update_open   = d2_final.open;
  assign update_clear  = d2_op_q == OP_CLEAR;

  assign clear_done    = d2_valid_q && d2_clear_last_q;

  // ===========================================================================
  // Grant entries
  // ===========================================================================

  entry_item_t entry_item;
  entry_item_t entry_head;
  logic        entry_push;
  logic        entry_fifo_ready;

  // the close flag is bit 0 of field b
  always_comb begin
    entry_item = '0;
    entry_item.dst = card_t'(d2_src);
    entry_item.entry.etype = ENTRY_GRANT;
    entry_item.entry.port = d2_port;
    entry_item.entry.cls = d2_cls;
    entry_item.entry.a = d2_final.granted;
    entry_item.entry.b = count_t'(d2_final.close);
    entry_push = grant_commit || entry_due;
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

  assign w_src           = w_src_q;
  assign w_reserve_delta = w_reserve_delta_q;
  assign w_port          = w_port_q;
  assign w_port_delta    = w_port_delta_q;

  always_comb begin
    release_port = '0;
    if (w_valid_q && w_op_q == OP_GRANT) begin
      release_port[w_port_q] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_fifo_ready)
  else $error("grant entry with the entry FIFO full");
`endif

endmodule
