// ============================================================================
// fl_credit_formal.sv : proof harness for the credit flow pipeline
// ============================================================================

module fl_credit_formal
  import fl_pkg::*;
#(
    localparam int Cards = 2,
    localparam int FlowW = 1 + PortW + ClassW
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input fl_regs_t                                   regs,
    input fl_egq_occ_t                                occ,
    input logic        [   Cards-1:0]                 up,
    input logic                                       status_valid,
    input fl_status_t                                 status,
    input logic                                       retire_valid,
    input fl_retire_t                                 retire,
    input logic                                       open_valid,
    input fl_open_t                                   open,
    input logic                                       pick_valid,
    input logic        [   FlowW-1:0]                 pick_flow,
    input logic                                       pick_open,
    input logic                                       refresh_valid,
    input logic        [   FlowW-1:0]                 refresh_flow,
    input logic        [NumPorts-1:0][NumClasses-1:0] give_way,
    input logic        [NumPorts-1:0][          10:0] active_count,
    input logic                                       entry_ready,
    input logic        [   FlowW-1:0]                 track_flow
);

  localparam int Window = 16;
  localparam int Cap = GrantCells;

  localparam fl_cfg_t Cfg = '{
      cards: Cards,
      ports: 8,
      classes: 8,
      links: 8,
      voqs: 128,
      ext_pages: 64,
      egq_pages: 64,
      egq_banks: 1,
      reseq_window: Window,
      reads_per_port: 4,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  // Flow records read as zero until first written, so the memories' initial
  // contents are free
  localparam int RsvW = $clog2(Window) + 2;
  localparam int TotalW = RsvW + 1;

  logic                                 status_ready;
  logic                                 pick_take;
  logic                                 clear_take;
  logic                                 clear_done;
  logic                                 refresh_take;
  logic        [   Cards-1:0]           source_ok;
  logic        [NumPorts-1:0]           port_open;
  logic                                 global_closed;
  fl_egq_occ_t                          occ_q;
  logic        [   Cards-1:0][RsvW-1:0] reserve;
  logic        [  TotalW-1:0]           total;
  logic        [NumPorts-1:0][    15:0] port_cover;
  logic                                 w_src;
  logic signed [         6:0]           w_reserve_delta;
  port_t                                w_port;
  logic signed [        13:0]           w_port_delta;
  logic                                 update_valid;
  logic        [   FlowW-1:0]           update_flow;
  logic                                 update_eligible;
  logic                                 update_cover;
  logic                                 update_open;
  logic                                 update_yield;
  logic                                 update_close_need;
  logic                                 update_leave;
  logic                                 update_clear;
  logic                                 commit_valid;
  port_t                                commit_port;
  class_t                               commit_cls;
  logic                                 commit_src;
  logic        [         3:0]           commit_cells;
  logic                                 commit_close;
  logic                                 refused;
  logic        [NumPorts-1:0]           release_port;
  logic                                 entry_valid;
  card_t                                entry_card;
  fl_entry_t                            entry;

  fl_credit_flow #(
      .CFG(Cfg)
  ) u_flow (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs),
      .occ              (occ),
      .up               (up),
      .status_valid     (status_valid),
      .status_ready     (status_ready),
      .status           (status),
      .open_valid       (open_valid),
      .open             (open),
      .pick_valid       (pick_valid),
      .pick_flow        (pick_flow),
      .pick_open        (pick_open),
      .pick_hold        (1'b0),
      .pick_take        (pick_take),
      .clear_valid      (1'b0),
      .clear_flow       ('0),
      .clear_last       (1'b0),
      .clear_take       (clear_take),
      .clear_done       (clear_done),
      .refresh_valid    (refresh_valid),
      .refresh_flow     (refresh_flow),
      .refresh_take     (refresh_take),
      .occ_q            (occ_q),
      .reserve          (reserve),
      .total            (total),
      .port_cover       (port_cover),
      .w_src            (w_src),
      .w_reserve_delta  (w_reserve_delta),
      .w_port           (w_port),
      .w_port_delta     (w_port_delta),
      .give_way         (give_way),
      .active_count     (active_count),
      .update_valid     (update_valid),
      .update_flow      (update_flow),
      .update_eligible  (update_eligible),
      .update_cover     (update_cover),
      .update_sweep     (update_sweep),
      .update_open      (update_open),
      .update_yield     (update_yield),
      .update_close_need(update_close_need),
      .update_leave     (update_leave),
      .update_clear     (update_clear),
      .commit_valid     (commit_valid),
      .commit_port      (commit_port),
      .commit_cls       (commit_cls),
      .commit_src       (commit_src),
      .commit_cells     (commit_cells),
      .commit_close     (commit_close),
      .refused          (refused),
      .release_port     (release_port),
      .entry_valid      (entry_valid),
      .entry_ready      (entry_ready),
      .entry_card       (entry_card),
      .entry            (entry)
  );

  fl_credit_totals #(
      .CFG(Cfg)
  ) u_totals (
      .clk            (clk),
      .rst_n          (rst_n),
      .regs           (regs),
      .occ_q          (occ_q),
      .up             (up),
      .w_src          (w_src),
      .w_reserve_delta(w_reserve_delta),
      .w_port         (w_port),
      .w_port_delta   (w_port_delta),
      .retire_valid   (retire_valid),
      .retire         (retire),
      .clear_done     (clear_done),
      .clear_src      (1'b0),
      .reserve        (reserve),
      .total          (total),
      .port_cover     (port_cover),
      .source_ok      (source_ok),
      .port_open      (port_open),
      .global_closed  (global_closed)
  );

  // ==========================================================================
  // Reset in the first cycle, registers steady after it
  // ==========================================================================

  logic       start_q = 1'b1;
  fl_regs_t   regs_q;
  logic       status_wait_q;
  fl_status_t status_q;

  always_ff @(posedge clk) begin
    start_q       <= 1'b0;
    regs_q        <= regs;
    status_wait_q <= rst_n && status_valid && !status_ready;
    status_q      <= status;
  end

  assume property (@(posedge clk) start_q == !rst_n);
  assume property (@(posedge clk) start_q || regs == regs_q);
  assume property (@(posedge clk) !status_wait_q || (status_valid && status == status_q));
  assume property (@(posedge clk) int'(retire.src) < Cards && int'(open.src) < Cards);

  // The picks hold one decision a port in flight, from the take until the
  // pipeline releases the port, as fl_credit_pick does
  logic [NumPorts-1:0] port_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (pick_take && pick_flow[ClassW+:PortW] == PortW'(p)) begin
          port_busy_q[p] <= 1'b1;
        end else if (release_port[p]) begin
          port_busy_q[p] <= 1'b0;
        end
      end
    end
  end

  assume property (@(posedge clk) !pick_valid || !port_busy_q[pick_flow[ClassW+:PortW]]);

  // ==========================================================================
  // Status of one tracked flow, never ahead of its grants
  // ==========================================================================

  logic   [FlowW-1:0] track_flow_q;
  count_t             granted_q;

  always_ff @(posedge clk) begin
    track_flow_q <= track_flow;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else if (commit_valid && {commit_src, commit_port, commit_cls} == track_flow) begin
      granted_q <= granted_q + count_t'(commit_cells);
    end
  end

  assume property (@(posedge clk) start_q || track_flow == track_flow_q);
  assume property (@(posedge clk)
      !status_valid || {status.card[0], status.port, status.cls} == track_flow);
  assume property (@(posedge clk) int'(status.card) < Cards);
  // A VOQ sends only against its balance, so sent plus returned never
  // passes the credit granted
  assume property (@(posedge clk)
      !status_valid || int'(status.sent) + int'(status.returned) <= int'(granted_q));

  // Statuses of the flow arrive in order
  count_t last_sent_q;
  count_t last_returned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_sent_q     <= '0;
      last_returned_q <= '0;
    end else if (status_valid && status_ready) begin
      last_sent_q     <= status.sent;
      last_returned_q <= status.returned;
    end
  end

  assume property (@(posedge clk) !status_valid || (!count_after(
      last_sent_q, status.sent
  ) && !count_after(
      last_returned_q, status.returned
  )));

  // The resequencer retires only cells that were sent, and every cell sent
  // or returned was granted. Grants are counted from the cycle after their
  // commit, because a cell cannot cross the fabric in less.
  logic [Cards-1:0][15:0] granted_src_q;
  logic [Cards-1:0][15:0] retired_src_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_src_q <= '0;
      retired_src_q <= '0;
    end else begin
      if (commit_valid) begin
        granted_src_q[commit_src] <= granted_src_q[commit_src] + 16'(commit_cells);
      end
      if (retire_valid) begin
        retired_src_q[retire.src[0]] <= retired_src_q[retire.src[0]] + 16'(retire.count);
      end
    end
  end

  // Checked with this cycle's retire and status both applied
  for (genvar c = 0; c < Cards; c++) begin : g_source_bound
    logic [15:0] retired_next;
    logic [15:0] returned_next;

    assign retired_next = retired_src_q[c]
        + ((retire_valid && retire.src[0] == c[0]) ? 16'(retire.count) : '0);
    assign returned_next = (track_flow[FlowW-1] != c[0]) ? '0
        : status_valid ? 16'(status.returned) : 16'(last_returned_q);

    assume property (@(posedge clk)
        int'(retired_next) + int'(returned_next) <= int'(granted_src_q[c]));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // outstanding credit of a flow after every update
  a_outstanding_cap :
  assert property (@(posedge clk)
      !rst_n || !u_flow.d2_q.valid || int'(u_flow.u_decide.out_new) <= Cap);

  // a grant stays inside the window of its source
  a_grant_window :
  assert property (@(posedge clk)
      !rst_n || !commit_valid || int'(u_flow.u_decide.reserve_now) + int'(commit_cells) <= Window);

  // a grant never above the cap of a flow
  a_grant_size :
  assert property (@(posedge clk) !rst_n || !commit_valid || int'(commit_cells) <= Cap);

  // a grant stays under the egress port limit, counting the delta still in W
  a_grant_port :
  assert property (@(posedge clk)
      !rst_n || !commit_valid
      || int'(u_flow.u_decide.occ_q.port_pages[u_flow.u_decide.d2_port])
         + int'(u_flow.u_decide.port_cover[u_flow.u_decide.d2_port])
         + ((u_flow.u_decide.w_port_q == u_flow.u_decide.d2_port)
            ? int'(u_flow.u_decide.w_port_delta_q) : 0)
         + int'(commit_cells) < int'(regs.egq_port_limit));

  // reachability of the checked events
  c_grant :
  cover property (@(posedge clk) rst_n && commit_valid);
  c_second_grant :
  cover property (@(posedge clk) rst_n && commit_valid && u_totals.port_cover_q[commit_port] != '0);

endmodule
