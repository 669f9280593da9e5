// ============================================================================
// fl_egq_queue.sv : flow queues, flow lists and output scheduling
// ============================================================================

module fl_egq_queue #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type job_t = fl_pkg::fl_egq_job_t,
    localparam int Pages = CFG.egq_pages,
    localparam int PageIdxW = $clog2(Pages),
    localparam int SrcW = $clog2(CFG.cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Flows = 1 << FlowW
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // The scheduler reads the rate and quantum registers only
    input  fl_pkg::fl_regs_t                                    regs,
    // verilator lint_on UNUSEDSIGNAL
    // completed packets of one reassembly step
    input  logic                                                enq_valid,
    input  logic                [               FlowW-1:0]      enq_flow,
    input  fl_pkg::egq_page_t                                   enq_batch,
    input  logic                [                     2:0]      enq_count,
    input  fl_pkg::fl_egq_pkt_t [fl_pkg::EgqBatchPkts-1:0]      enq_pkts,
    // packets toward transmission
    output logic                                                job_valid,
    input  logic                                                job_ready,
    output job_t                                                job,
    input  logic                [    fl_pkg::NumPorts-1:0]      tx_port_ready,
    output logic                [    fl_pkg::NumPorts-1:0]      port_busy,
    // line bytes sent, per segment lane
    input  logic                [                     1:0]      sent_valid,
    input  fl_pkg::port_t       [                     1:0]      sent_port,
    input  logic                [                     1:0][6:0] sent_bytes
);

  import fl_pkg::*;

  localparam int Lists = NumPorts * NumClasses;
  localparam int ListW = PortW + ClassW;
  localparam int SlotW = 2;

  typedef struct packed {
    logic [2:0]                     count;
    fl_egq_pkt_t [EgqBatchPkts-1:0] pkts;
  } batch_t;

  typedef struct packed {
    egq_page_t        batch;
    logic [SlotW-1:0] index;
  } head_t;

  typedef enum logic [3:0] {
    P_IDLE,
    P_HEAD,
    P_BATCH_REQ,
    P_BATCH_DATA,
    P_ACTIVE,
    P_WAIT,
    P_APPEND
  } port_state_e;

  typedef enum logic [2:0] {
    F_IDLE,
    F_LINK,
    F_LINK_DATA,
    F_BATCH,
    F_BATCH_DATA,
    F_READY
  } fetch_state_e;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  logic         [   Flows-1:0]             member_q;

  logic                                    e0_valid_q;
  logic         [   FlowW-1:0]             e0_flow_q;
  egq_page_t                               e0_batch_q;
  batch_t                                  e0_data_q;
  logic                                    e1_valid_q;
  logic         [   FlowW-1:0]             e1_flow_q;
  egq_page_t                               e1_batch_q;
  batch_t                                  e1_data_q;
  logic                                    e1_member;
  logic                                    e1_member_q;
  logic                                    e1_link;
  logic                                    e1_append;
  logic                                    e2_valid_q;
  logic                                    e2_link_q;
  logic         [   FlowW-1:0]             e2_flow_q;
  egq_page_t                               e2_batch_q;
  logic                                    last_valid_q;
  logic         [   FlowW-1:0]             last_flow_q;
  egq_page_t                               last_batch_q;
  logic                                    tail_read;
  egq_page_t                               tail_a_rdata;
  // verilator lint_off UNUSEDSIGNAL
  // Page numbers keep their full width in the reduced build
  egq_page_t                               e2_tail;
  // verilator lint_on UNUSEDSIGNAL

  logic         [   Lists-1:0]             list_nonempty_q;
  logic         [   Lists-1:0]             list_backlog;
  logic                                    pending_head_q;
  logic         [   ListW-1:0]             pending_list_q;

  logic                                    append_valid;
  logic         [   FlowW-1:0]             append_flow;
  head_t                                   append_head;

  logic                                    pop_valid;
  logic         [NumPorts-1:0]             pop_req;
  logic         [NumPorts-1:0]             pop_grant;
  logic         [   FlowW-1:0]             pop_flow;
  head_t                                   head_rdata;
  egq_page_t                               tail_b_rdata;

  logic         [NumPorts-1:0]             batch_req;
  logic         [NumPorts-1:0]             batch_grant;
  logic         [   PortW-1:0]             batch_port;
  logic                                    batch_read;
  batch_t                                  batch_rdata;
  logic         [NumPorts-1:0]             link_req;
  logic         [NumPorts-1:0]             link_grant;
  logic         [   PortW-1:0]             link_port;
  logic                                    link_read;
  egq_page_t                               link_rdata;
  logic         [NumPorts-1:0]             reappend_req;
  logic         [   PortW-1:0]             reappend_port;
  logic                                    reappend_load;
  logic                                    reappend_done;
  logic                                    reappend_valid_q;
  logic         [   PortW-1:0]             reappend_port_q;
  logic         [   FlowW-1:0]             reappend_flow_q;
  head_t                                   reappend_head_q;

  port_state_e  [NumPorts-1:0]             state_q;
  logic         [NumPorts-1:0][ FlowW-1:0] flow_q;
  egq_page_t    [NumPorts-1:0]             batch_q;
  logic         [NumPorts-1:0][       2:0] index_q;
  batch_t       [NumPorts-1:0]             data_q;
  egq_page_t    [NumPorts-1:0]             tail_q;
  logic         [NumPorts-1:0]             snooped_q;
  logic         [NumPorts-1:0][      16:0] bytes_q;
  logic         [NumPorts-1:0]             append_after_q;
  fetch_state_e [NumPorts-1:0]             fetch_q;
  egq_page_t    [NumPorts-1:0]             next_batch_q;
  batch_t       [NumPorts-1:0]             next_data_q;
  logic         [NumPorts-1:0]             swap;
  // verilator lint_off UNUSEDSIGNAL
  // Page numbers keep their full width in the reduced build
  egq_page_t                               batch_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic         [NumPorts-1:0]             snoop;
  logic         [NumPorts-1:0]             snoop_serving;

  logic         [NumPorts-1:0]             class_pick_valid;
  logic         [NumPorts-1:0][ClassW-1:0] class_pick;
  logic         [NumPorts-1:0]             port_idle;
  logic         [NumPorts-1:0]             visit_over;
  logic         [NumPorts-1:0]             port_ready;
  logic         [NumPorts-1:0][ClassW-1:0] visit_class;
  logic         [   PortW-1:0]             pick_port;
  logic                                    pick;
  logic         [NumPorts-1:0]             class_spent;
  fl_egq_pkt_t  [NumPorts-1:0]             port_pkt;
  len_t         [NumPorts-1:0]             port_len;
  logic                                    leave_valid;
  logic         [NumPorts-1:0]             port_open_q;
  logic         [        15:0]             flow_quantum_q;
  logic         [   FlowW-1:0]             leave_flow;
  logic                                    leave_q;
  logic         [   FlowW-1:0]             leave_flow_q;
  fl_egq_pkt_t                             pick_pkt;

  // ==========================================================================
  // Intake: completed packets join their flow's batch chain
  // ==========================================================================

  // A step is registered before its membership lookup, as the 8,192-way
  // select does not fit behind the port's input delay. The flow's old tail is
  // read once the lookup is registered and links the batch a cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid_q   <= 1'b0;
      e1_valid_q   <= 1'b0;
      e2_valid_q   <= 1'b0;
      e2_link_q    <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      e0_valid_q   <= enq_valid;
      e1_valid_q   <= e0_valid_q;
      e2_valid_q   <= e1_valid_q;
      e2_link_q    <= e1_link;
      last_valid_q <= e2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      e0_flow_q       <= enq_flow;
      e0_batch_q      <= enq_batch;
      e0_data_q.count <= enq_count;
      e0_data_q.pkts  <= enq_pkts;
    end
  end

  // Membership of the step's flow as it will stand in the next cycle
  always_ff @(posedge clk) begin
    if (e0_valid_q) begin
      if (e1_append && e1_flow_q == e0_flow_q) begin
        e1_member_q <= 1'b1;
      end else if (leave_valid && leave_flow == e0_flow_q) begin
        e1_member_q <= 1'b0;
      end else if (leave_q && leave_flow_q == e0_flow_q) begin
        e1_member_q <= 1'b0;
      end else begin
        e1_member_q <= member_q[e0_flow_q];
      end
      e1_flow_q  <= e0_flow_q;
      e1_batch_q <= e0_batch_q;
      e1_data_q  <= e0_data_q;
    end
    if (e1_valid_q) begin
      e2_flow_q  <= e1_flow_q;
      e2_batch_q <= e1_batch_q;
    end
    if (e2_valid_q) begin
      last_flow_q  <= e2_flow_q;
      last_batch_q <= e2_batch_q;
    end
  end

  assign e1_member = e1_member_q;
  assign e1_link   = e1_valid_q && e1_member;
  assign e1_append = e1_valid_q && !e1_member;

  // A tail that the step one ahead is writing comes from the bypass below,
  // so the word is not read, as a newly appended flow has none yet
  assign tail_read = e1_link && !(e2_valid_q && e2_flow_q == e1_flow_q);

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width(EgqPageW)
  ) u_tail_a (
      .clk  (clk),
      .we   (e2_valid_q),
      .waddr(e2_flow_q),
      .wdata(e2_batch_q),
      .re   (tail_read),
      .raddr(e1_flow_q),
      .rdata(tail_a_rdata)
  );

  assign e2_tail = (last_valid_q && last_flow_q == e2_flow_q) ? last_batch_q : tail_a_rdata;

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width($bits(batch_t))
  ) u_batch (
      .clk  (clk),
      .we   (e1_valid_q),
      .waddr(PageIdxW'(e1_batch_q)),
      .wdata(e1_data_q),
      .re   (batch_read),
      .raddr(PageIdxW'(batch_addr)),
      .rdata(batch_rdata)
  );

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(EgqPageW)
  ) u_batch_link (
      .clk  (clk),
      .we   (e2_link_q),
      .waddr(PageIdxW'(e2_tail)),
      .wdata(e2_batch_q),
      .re   (link_read),
      .raddr(PageIdxW'(batch_q[link_port])),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Flow lists per (port, class)
  // ==========================================================================

  // Appends: a newly backlogged flow first, else a flow back from its visit.
  // A returning flow is chosen a cycle ahead and held in a register, as the
  // choice among the ports does not fit before the list tail lookup. Its
  // port stays in the append state until the append is made, so the port
  // never looks idle with its flow in no list.
  always_comb begin
    append_valid = e1_append || reappend_valid_q;
    append_flow  = e1_append ? e1_flow_q : reappend_flow_q;
    append_head  = e1_append ? '{batch: e1_batch_q, index: '0} : reappend_head_q;
  end

  assign reappend_done = reappend_valid_q && !e1_append;
  assign reappend_load = (reappend_req != '0) && (!reappend_valid_q || reappend_done);

  fl_rr_arb #(
      .N(NumPorts)
  ) u_reappend_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (reappend_req),
      .accept     (reappend_load),
      .grant      (),
      .grant_index(reappend_port)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reappend_valid_q <= 1'b0;
    end else begin
      reappend_valid_q <= reappend_load || (reappend_valid_q && !reappend_done);
    end
  end

  always_ff @(posedge clk) begin
    if (reappend_load) begin
      reappend_port_q <= reappend_port;
      reappend_flow_q <= flow_q[reappend_port];
      reappend_head_q <= '{batch: batch_q[reappend_port], index: SlotW'(index_q[reappend_port])};
    end
  end

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width(EgqPageW)
  ) u_tail_b (
      .clk  (clk),
      .we   (e1_valid_q),
      .waddr(e1_flow_q),
      .wdata(e1_batch_q),
      .re   (pop_valid),
      .raddr(pop_flow),
      .rdata(tail_b_rdata)
  );

  fl_egq_lists #(
      .CFG   (CFG),
      .head_t(head_t)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .append_valid (append_valid),
      .append_flow  (append_flow),
      .append_head  (append_head),
      .pop_req      (pop_req),
      .class_pick   (class_pick),
      .pop_grant    (pop_grant),
      .pop_valid    (pop_valid),
      .pop_flow     (pop_flow),
      .head_rdata   (head_rdata),
      .list_nonempty(list_nonempty_q),
      .pending_head (pending_head_q),
      .pending_list (pending_list_q)
  );

  // ==========================================================================
  // Flow membership: in a list or in a visit
  // ==========================================================================

  // Only the picked port can end its flow's membership, so one decoder
  // serves all ports
  always_comb begin
    leave_valid = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (pick_port == PortW'(p)) begin
        leave_valid = pick && state_q[p] == P_ACTIVE && index_q[p] + 1'b1 >= data_q[p].count &&
            batch_q[p] == (snoop_serving[p] ? e1_batch_q : tail_q[p]);
      end
    end
    leave_flow = flow_q[pick_port];
  end

  // A leave reaches the membership bits a cycle late, as the picked port's
  // flow would otherwise drive 8,192 write enables in the pick cycle. The
  // intake read covers the cycle in between.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      leave_q <= 1'b0;
    end else begin
      leave_q <= leave_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (leave_valid) begin
      leave_flow_q <= leave_flow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      if (leave_q) begin
        member_q[leave_flow_q] <= 1'b0;
      end
      if (e1_append) begin
        member_q[e1_flow_q] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Class choice and port DRR
  // ==========================================================================

  // The port readiness and the flow quantum are taken a cycle late. The line
  // side checks readiness again when it offers a packet start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q    <= '0;
      flow_quantum_q <= '0;
    end else begin
      port_open_q    <= tx_port_ready;
      flow_quantum_q <= regs.flow_quantum;
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_idle[p] = state_q[p] == P_IDLE;
      visit_over[p]  = port_idle[p] ||
          (state_q[p] == P_APPEND && reappend_valid_q && reappend_port_q == PortW'(p));
      pop_req[p] = port_idle[p] && class_pick_valid[p];
      port_ready[p] = state_q[p] == P_ACTIVE && index_q[p] < data_q[p].count && port_open_q[p];
      visit_class[p] = ClassW'(flow_q[p]);
    end
  end

  // The class choice is registered, and a port is idle in the cycle after
  // its flow's append. The flow being appended therefore counts for its list
  // already, so a lower class is not chosen while that flow waits.
  always_comb begin
    list_backlog = list_nonempty_q;
    if (reappend_valid_q) begin
      list_backlog[ListW'(reappend_flow_q)] = 1'b1;
    end
  end

  fl_egq_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs            (regs),
      .list_nonempty   (list_backlog),
      .pending_head    (pending_head_q),
      .pending_list    (pending_list_q),
      .port_idle       (port_idle),
      .visit_over      (visit_over),
      .pop_grant       (pop_grant),
      .class_pick_valid(class_pick_valid),
      .class_pick      (class_pick),
      .port_ready      (port_ready),
      .port_busy       (port_busy),
      .tx_port_ready   (port_open_q),
      .job_ready       (job_ready),
      .visit_class     (visit_class),
      .port_len        (port_len),
      .pick            (pick),
      .pick_port       (pick_port),
      .class_spent     (class_spent),
      .sent_valid      (sent_valid),
      .sent_port       (sent_port),
      .sent_bytes      (sent_bytes)
  );

  // Each port's next packet comes straight from its registers, so the
  // updates of a pick need no more than the pick's own port decode
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_pkt[p] = data_q[p].pkts[index_q[p][SlotW-1:0]];
      port_len[p] = port_pkt[p].len;
    end
  end

  assign pick_pkt  = port_pkt[pick_port];

  assign job_valid = pick;
  assign job.src   = card_t'(flow_q[pick_port] >> (PortW + ClassW));
  assign job.port  = pick_port;
  assign job.cls   = ClassW'(flow_q[pick_port]);
  assign job.pkt   = pick_pkt;

  // ==========================================================================
  // RAM read ports shared by the ports
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      batch_req[p] = state_q[p] == P_BATCH_REQ || fetch_q[p] == F_BATCH;
      link_req[p] = fetch_q[p] == F_LINK;
      reappend_req[p] = state_q[p] == P_APPEND &&
          !(reappend_valid_q && reappend_port_q == PortW'(p));
    end
  end

  fl_rr_arb #(
      .N(NumPorts)
  ) u_batch_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (batch_req),
      .accept     (1'b1),
      .grant      (batch_grant),
      .grant_index(batch_port)
  );

  fl_rr_arb #(
      .N(NumPorts)
  ) u_link_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (link_req),
      .accept     (1'b1),
      .grant      (link_grant),
      .grant_index(link_port)
  );

  assign batch_read = batch_req != '0;
  assign link_read = link_req != '0;
  assign batch_addr = (state_q[batch_port] == P_BATCH_REQ) ? batch_q[batch_port] :
                                                             next_batch_q[batch_port];

  // ==========================================================================
  // Port visits
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      logic serving;
      logic more_in_batch;
      serving = state_q[p] != P_IDLE && flow_q[p] == e1_flow_q;
      snoop[p] = e1_link && (serving || (pop_grant[p] && pop_flow == e1_flow_q));

      // A port in a visit is never granted a pop, so the tail checks of a
      // visit leave the pop out and stay off the class choice
      snoop_serving[p] = e1_link && serving;

      // the batch runs out with this packet and the next one is at hand
      more_in_batch = index_q[p] + 1'b1 < data_q[p].count;
      swap[p] = fetch_q[p] == F_READY &&
          ((state_q[p] == P_WAIT) ||
           (state_q[p] == P_ACTIVE && pick && pick_port == PortW'(p) && !more_in_batch));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= '{default: P_IDLE};
      fetch_q        <= '{default: F_IDLE};
      snooped_q      <= '0;
      append_after_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (snoop[p]) begin
          snooped_q[p] <= 1'b1;
        end

        case (state_q[p])
          P_IDLE: begin
            if (pop_grant[p]) begin
              state_q[p]   <= P_HEAD;
              snooped_q[p] <= snoop[p];
            end
          end
          P_HEAD:       state_q[p] <= P_BATCH_REQ;
          P_BATCH_REQ:  if (batch_grant[p]) state_q[p] <= P_BATCH_DATA;
          P_BATCH_DATA: state_q[p] <= P_ACTIVE;
          P_ACTIVE: begin
            if (pick && pick_port == PortW'(p)) begin
              logic more_in_batch;
              logic at_tail;
              logic quantum_done;
              more_in_batch = index_q[p] + 1'b1 < data_q[p].count;
              at_tail = batch_q[p] == (snoop_serving[p] ? e1_batch_q : tail_q[p]);
              quantum_done = bytes_q[p] + 17'(port_len[p]) >= 17'(flow_quantum_q) || class_spent[p];
              if (!more_in_batch && at_tail) begin
                state_q[p] <= P_IDLE;
              end else if (quantum_done && (more_in_batch || swap[p])) begin
                state_q[p] <= P_APPEND;
              end else if (!more_in_batch && !swap[p]) begin
                state_q[p] <= P_WAIT;
              end
              append_after_q[p] <= quantum_done;
            end
          end
          P_WAIT: begin
            if (swap[p]) begin
              state_q[p] <= append_after_q[p] ? P_APPEND : P_ACTIVE;
            end
          end
          P_APPEND: begin
            if (reappend_done && reappend_port_q == PortW'(p)) begin
              state_q[p] <= P_IDLE;
            end
          end
          default:      state_q[p] <= P_IDLE;
        endcase

        // next batch of the flow, read while the current one is sent
        if (swap[p] || !(state_q[p] inside {P_ACTIVE, P_WAIT})) begin
          fetch_q[p] <= F_IDLE;
        end else begin
          case (fetch_q[p])
            F_IDLE:       if (batch_q[p] != tail_q[p]) fetch_q[p] <= F_LINK;
            F_LINK:       if (link_grant[p]) fetch_q[p] <= F_LINK_DATA;
            F_LINK_DATA:  fetch_q[p] <= F_BATCH;
            F_BATCH:      if (batch_grant[p]) fetch_q[p] <= F_BATCH_DATA;
            F_BATCH_DATA: fetch_q[p] <= F_READY;
            default:      ;
          endcase
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (snoop[p]) begin
        tail_q[p] <= e1_batch_q;
      end
      if (fetch_q[p] == F_LINK_DATA) begin
        next_batch_q[p] <= link_rdata;
      end
      if (fetch_q[p] == F_BATCH_DATA) begin
        next_data_q[p] <= batch_rdata;
      end
      case (state_q[p])
        P_IDLE: begin
          if (pop_grant[p]) begin
            flow_q[p]  <= pop_flow;
            bytes_q[p] <= '0;
          end
        end
        P_HEAD: begin
          batch_q[p] <= head_rdata.batch;
          index_q[p] <= 3'(head_rdata.index);
          if (!snooped_q[p] && !snoop[p]) begin
            tail_q[p] <= tail_b_rdata;
          end
        end
        P_BATCH_DATA: data_q[p] <= batch_rdata;
        P_ACTIVE: begin
          if (pick && pick_port == PortW'(p)) begin
            index_q[p] <= index_q[p] + 1'b1;
            bytes_q[p] <= bytes_q[p] + 17'(port_len[p]);
          end
        end
        default: ;
      endcase
      if (swap[p]) begin
        batch_q[p] <= next_batch_q[p];
        data_q[p]  <= next_data_q[p];
        index_q[p] <= '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_busy[p] = state_q[p] != P_IDLE || list_nonempty_q[p*NumClasses+:NumClasses] != '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> job_ready)
  else $error("job offered without room");

  a_batch_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> enq_count != '0 && enq_count <= 3'(EgqBatchPkts))
  else $error("batch of %0d packets", enq_count);

  a_member_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      e1_valid_q |-> e1_member_q == (member_q[e1_flow_q] && !(leave_q && leave_flow_q == e1_flow_q)))
  else $error("membership of flow %0d read early is stale", e1_flow_q);

  a_pop_member :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> member_q[pop_flow])
  else $error("flow %0d in a list without membership", pop_flow);

  a_active_has_packet :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> state_q[pick_port] == P_ACTIVE)
  else $error("packet picked from a port without a visit");

`endif

endmodule
