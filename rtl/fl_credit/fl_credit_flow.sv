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
    output logic    drop_valid,
    output status_t drop_status,

    // reassembly steps
    input logic  open_valid,
    input open_t open,

    // operation sources
    input  logic             pick_valid,
    input  logic [FlowW-1:0] pick_flow,
    input  logic             pick_open,
    input  logic             pick_hold,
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

  typedef struct packed {
    card_t dst;
    fl_entry_t entry;
  } entry_item_t;

  function automatic stage_t stage_of(logic valid, op_e op, logic [FlowW-1:0] flow);
    stage_t stage;
    stage.valid = valid;
    stage.op    = op;
    stage.src   = card_t'(flow[FlowW-1-:SrcW]);
    stage.port  = flow[ClassW+:PortW];
    stage.cls   = flow[ClassW-1:0];
    return stage;
  endfunction

  function automatic logic needs_entry(logic valid, op_e op);
    return valid && (op == OP_GRANT || op == OP_REFRESH);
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
  // Stage registers
  // ===========================================================================

  stage_t                   a_q;
  stage_t                   d0_q;
  stage_t                   d1_q;
  stage_t                   d2_q;
  stage_t                   w_q;

  logic         [FlowW-1:0] a_flow;
  logic         [FlowW-1:0] d0_flow;
  logic         [FlowW-1:0] d1_flow;
  logic         [FlowW-1:0] d2_flow;
  logic         [FlowW-1:0] w_flow;

  flow_record_t             w_record_q;
  flow_record_t             w1_record_q;
  flow_record_t             d2_final;

  assign a_flow  = {a_q.src[SrcW-1:0], a_q.port, a_q.cls};
  assign d0_flow = {d0_q.src[SrcW-1:0], d0_q.port, d0_q.cls};
  assign d1_flow = {d1_q.src[SrcW-1:0], d1_q.port, d1_q.cls};
  assign d2_flow = {d2_q.src[SrcW-1:0], d2_q.port, d2_q.cls};
  assign w_flow  = {w_q.src[SrcW-1:0], w_q.port, w_q.cls};

  // ===========================================================================
  // Issue: one read of the flow state a cycle
  // ===========================================================================

  logic                    issue_valid;
  op_e                     issue_op;
  logic  [      FlowW-1:0] issue_flow;
  logic                    step_known;
  step_t                   step_rdata;
  logic                    entry_room;
  logic  [EntryCountW-1:0] entry_count;
  logic                    w_next_blocked;
  logic                    d2_bank;

  // An entry slot is reserved for every grant or refresh in flight
  always_comb begin
    int reserved;
    reserved = int'(entry_count);
    if (needs_entry(a_q.valid, a_q.op)) begin
      reserved++;
    end
    if (needs_entry(d0_q.valid, d0_q.op)) begin
      reserved++;
    end
    if (needs_entry(d1_q.valid, d1_q.op)) begin
      reserved++;
    end
    if (needs_entry(d2_q.valid, d2_q.op)) begin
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
      .pick_hold    (pick_hold),
      .pick_take    (pick_take),
      .clear_valid  (clear_valid),
      .clear_flow   (clear_flow),
      .clear_take   (clear_take),
      .refresh_valid(refresh_valid),
      .refresh_flow (refresh_flow),
      .refresh_take (refresh_take),
      .entry_room   (entry_room),
      .w_writes     (w_next_blocked),
      .w_bank       (d2_bank),
      .read_valid   (a_q.valid),
      .read_op      (a_q.op),
      .read_flow    (a_flow),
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
      a_q          <= StageIdle;
      a_open_q     <= 1'b0;
      a_demand_q   <= '0;
      a_sent_q     <= '0;
      a_returned_q <= '0;
      a_last_q     <= 1'b0;
    end else begin
      a_q          <= stage_of(issue_valid, issue_op, issue_flow);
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
      if (w_q.valid) begin
        known_q[w_flow] <= 1'b1;
      end
      d0_known_q <= known_q[a_flow];
    end
  end

  // ===========================================================================
  // Write buffer
  // ===========================================================================

  // A write that meets a read of its bank waits in a one-record buffer and
  // is written in a later cycle, when the read goes to the other bank or
  // there is none. A write of the buffered flow replaces it. When both
  // could be written, the buffer keeps the record whose bank differs from
  // the next write's, because a read of the bank that W and a full buffer
  // of another flow both hold must wait in R.
  logic                     buffer_valid_q;
  logic         [FlowW-1:0] buffer_flow_q;
  flow_record_t             buffer_record_q;
  logic                     buffer_stale;
  logic                     buffer_held;
  logic                     read_bank;
  logic                     w_free;
  logic                     buffer_free;
  logic                     swap;
  logic                     write_w;
  logic                     write_buffer;
  logic                     buffer_valid_next;
  logic         [FlowW-1:0] buffer_flow_next;
  logic                     ram_we;
  logic         [FlowW-1:0] ram_wflow;
  flow_record_t             ram_wdata;

  always_comb begin
    read_bank = bank_of(a_flow[ClassW+PortW:0]);
    buffer_stale = w_q.valid && buffer_flow_q == w_flow;
    buffer_held = buffer_valid_q && !buffer_stale;
    w_free = !a_q.valid || bank_of(w_flow[ClassW+PortW:0]) != read_bank;
    buffer_free = !a_q.valid || bank_of(buffer_flow_q[ClassW+PortW:0]) != read_bank;
    swap = buffer_held && buffer_free && d2_q.valid && bank_of(buffer_flow_q[ClassW+PortW:0]) ==
        d2_bank && bank_of(w_flow[ClassW+PortW:0]) != d2_bank;
    write_w = w_q.valid && w_free && !swap;
    write_buffer = buffer_held && !write_w && buffer_free;
    buffer_valid_next = (w_q.valid && !write_w) || (buffer_held && !write_buffer);
    buffer_flow_next = (w_q.valid && !write_w) ? w_flow : buffer_flow_q;
    ram_we = write_w || write_buffer;
    ram_wflow = write_w ? w_flow : buffer_flow_q;
    ram_wdata = write_w ? w_record_q : buffer_record_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q  <= 1'b0;
      buffer_flow_q   <= '0;
      buffer_record_q <= '0;
    end else begin
      buffer_valid_q <= buffer_valid_next;
      buffer_flow_q  <= buffer_flow_next;
      if (w_q.valid && !write_w) begin
        buffer_record_q <= w_record_q;
      end
    end
  end

  // The operation in D2 writes next cycle, so R holds back only a read of
  // its bank while the buffer keeps a record of another flow in that bank
  logic buffer_bank_next;

  assign buffer_bank_next = bank_of(buffer_flow_next[ClassW+PortW:0]);
  assign d2_bank = bank_of(d2_flow[ClassW+PortW:0]);
  assign w_next_blocked = d2_q.valid && buffer_valid_next && buffer_flow_next != d2_flow
                       && buffer_bank_next == d2_bank;

  flow_record_t ram_rdata;
  logic         a_hit_buffer;

  assign a_hit_buffer = buffer_valid_q && buffer_flow_q == a_flow;

  fl_ram_1r1w #(
      .Depth       (Flows),
      .Width       ($bits(flow_record_t)),
      .EvenOddBanks(1'b1)
  ) u_state_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(address_of(ram_wflow)),
      .wdata(ram_wdata),
      .re   (a_q.valid && known_q[a_flow] && !a_hit_buffer),
      .raddr(address_of(a_flow)),
      .rdata(ram_rdata)
  );

  // ===========================================================================
  // D0: read data registered
  // ===========================================================================

  logic d0_open_q;
  count_t d0_demand_q;
  count_t d0_sent_q;
  count_t d0_returned_q;
  logic d0_last_q;
  logic d0_hit_d2_q;
  logic d0_hit_w_q;
  logic d0_hit_w1_q;
  logic d0_hit_w2_q;
  logic d0_hit_buffer_q;
  flow_record_t d0_buffer_record_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d0_q               <= StageIdle;
      d0_open_q          <= 1'b0;
      d0_demand_q        <= '0;
      d0_sent_q          <= '0;
      d0_returned_q      <= '0;
      d0_last_q          <= 1'b0;
      d0_hit_d2_q        <= 1'b0;
      d0_hit_w_q         <= 1'b0;
      d0_hit_w1_q        <= 1'b0;
      d0_hit_w2_q        <= 1'b0;
      d0_hit_buffer_q    <= 1'b0;
      d0_buffer_record_q <= '0;
    end else begin
      d0_q               <= a_q;
      d0_open_q          <= a_open_q;
      d0_demand_q        <= a_demand_q;
      d0_sent_q          <= a_sent_q;
      d0_returned_q      <= a_returned_q;
      d0_last_q          <= a_last_q;
      d0_hit_d2_q        <= d0_q.valid && d0_flow == a_flow;
      d0_hit_w_q         <= d1_q.valid && d1_flow == a_flow;
      d0_hit_w1_q        <= d2_q.valid && d2_flow == a_flow;
      d0_hit_w2_q        <= w_q.valid && w_flow == a_flow;
      d0_hit_buffer_q    <= a_hit_buffer;
      d0_buffer_record_q <= buffer_record_q;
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

  // The youngest older writer wins. W, W1 and W2 are taken here, and D2 is
  // taken by the merge a cycle later.
  flow_record_t d0_record;

  always_comb begin
    if (d0_hit_w_q) begin
      d0_record = d2_final;
    end else if (d0_hit_w1_q) begin
      d0_record = w_record_q;
    end else if (d0_hit_w2_q) begin
      d0_record = w1_record_q;
    end else if (d0_hit_buffer_q) begin
      d0_record = d0_buffer_record_q;
    end else if (d0_known_q) begin
      d0_record = ram_rdata;
    end else begin
      d0_record = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_q            <= StageIdle;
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
      d1_q            <= d0_q;
      d1_open_q       <= d0_open_q;
      d1_demand_q     <= d0_demand_q;
      d1_sent_q       <= d0_sent_q;
      d1_returned_q   <= d0_returned_q;
      d1_last_q       <= d0_last_q;
      d1_rdata_q      <= d0_record;
      d1_step_known_q <= step_known;
      d1_step_q       <= step_rdata;
      d1_hit_d2_q     <= d0_hit_d2_q;
      d2_hit_w_q      <= d1_hit_d2_q;
    end
  end

  typedef struct packed {
    logic              open_old;
    flow_record_t      record;
    logic [OutW-1:0]   out_base;
    logic [WantW-1:0]  want;
    count_t            cover_old;
    count_t            cover_base;
    logic [DeltaW-1:0] returned_delta;
    logic              dropped;
  } merge_t;

  flow_record_t       d2_record_q;
  merge_t       [1:0] merge_by_hit;
  merge_t             merge;

  // The merge is built twice, from the read data and from D2's record, and
  // the hit on D2 picks the result. This keeps the hit's fan-out off the
  // compares and adders of the merge.
  for (genvar hit = 0; hit < 2; hit++) begin : g_merge
    fl_credit_merge u_merge (
        .now           (now_q),
        .expiry        (expiry_q),
        .op            (d1_q.op),
        .demand        (d1_demand_q),
        .sent          (d1_sent_q),
        .returned      (d1_returned_q),
        .rdata         (d1_rdata_q),
        .step_known    (d1_step_known_q),
        .step          (d1_step_q),
        .hit_d2        (1'(hit)),
        .d2_op         (d2_q.op),
        .d2_record     (d2_record_q),
        .open_old      (merge_by_hit[hit].open_old),
        .record        (merge_by_hit[hit].record),
        .out_base      (merge_by_hit[hit].out_base),
        .want          (merge_by_hit[hit].want),
        .cover_old     (merge_by_hit[hit].cover_old),
        .cover_base    (merge_by_hit[hit].cover_base),
        .returned_delta(merge_by_hit[hit].returned_delta),
        .dropped       (merge_by_hit[hit].dropped)
    );
  end

  assign merge = merge_by_hit[d1_hit_d2_q];

  // reservation of the source, corrected in D2
  logic [RsvW-1:0] d1_reserve;

  assign d1_reserve = reserve[d1_q.src[SrcW-1:0]];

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
  logic                d2_clear_last_q;
  logic                d2_dropped_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_q                <= StageIdle;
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
      d2_dropped_q        <= 1'b0;
    end else begin
      d2_q                <= d1_q;
      d2_open_q           <= d1_open_q;
      d2_open_old_q       <= merge.open_old;
      d2_record_q         <= merge.record;
      d2_out_base_q       <= merge.out_base;
      d2_want_q           <= merge.want;
      d2_cover_old_q      <= merge.cover_old;
      d2_cover_base_q     <= merge.cover_base;
      d2_returned_delta_q <= merge.returned_delta;
      d2_reserve_q        <= d1_reserve;
      d2_clear_last_q     <= d1_q.op == OP_CLEAR && d1_last_q;
      d2_dropped_q        <= merge.dropped;
    end
  end

  logic        [  SrcW-1:0] d2_src;
  port_t                    d2_port;
  class_t                   d2_cls;
  logic        [GrantW-1:0] w_cells_q;
  logic signed [  DeltaW:0] w_reserve_delta_q;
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

  assign d2_src  = d2_q.src[SrcW-1:0];
  assign d2_port = d2_q.port;
  assign d2_cls  = d2_q.cls;

  fl_credit_decide #(
      .CFG(CFG)
  ) u_decide (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs               (regs),
      .occ_q              (occ_q),
      .up                 (up),
      .d2_q               (d2_q),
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
      .w_src_q            (w_q.src[SrcW-1:0]),
      .w_reserve_delta_q  (w_reserve_delta_q),
      .w_port_q           (w_q.port),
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
  assign refused       = d2_q.valid && d2_q.op == OP_GRANT && !grant_commit;

  assign update_valid  = d2_q.valid;
  assign update_flow   = d2_flow;
  assign update_cover  = cover_left;
  assign update_sweep  = out_left || cover_left;
  assign update_open   = d2_final.open;
  assign update_clear  = d2_q.op == OP_CLEAR;

  assign clear_done    = d2_q.valid && d2_clear_last_q;

  // A dropped status hands the record's own counts back to the intake
  always_comb begin
    drop_status          = '0;
    drop_status.card     = d2_q.src;
    drop_status.port     = d2_port;
    drop_status.cls      = d2_cls;
    drop_status.demand   = d2_record_q.demand;
    drop_status.sent     = d2_record_q.sent;
    drop_status.returned = d2_record_q.returned;
  end

  assign drop_valid = d2_q.valid && d2_dropped_q;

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
      w_q                <= StageIdle;
      w_record_q         <= '0;
      w_cells_q          <= '0;
      w_reserve_delta_q  <= '0;
      w_port_delta_q     <= '0;
      w1_src_q           <= '0;
      w1_reserve_delta_q <= '0;
      w1_record_q        <= '0;
    end else begin
      w_q                <= d2_q;
      w_record_q         <= d2_final;
      w_cells_q          <= added;
      w_reserve_delta_q  <= reserve_delta;
      w_port_delta_q     <= port_delta;
      w1_src_q           <= w_q.src[SrcW-1:0];
      w1_reserve_delta_q <= w_reserve_delta_q;
      w1_record_q        <= w_record_q;
    end
  end

  assign w_src           = w_q.src[SrcW-1:0];
  assign w_reserve_delta = w_reserve_delta_q;
  assign w_port          = w_q.port;
  assign w_port_delta    = w_port_delta_q;

  always_comb begin
    release_port = '0;
    if (w_q.valid && w_q.op == OP_GRANT) begin
      release_port[w_q.port] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_held && w_q.valid && !write_w |-> write_buffer)
  else $error("flow record write with the write buffer full");

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_push |-> entry_fifo_ready)
  else $error("grant entry with the entry FIFO full");
`endif

endmodule
