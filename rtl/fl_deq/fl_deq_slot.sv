// ============================================================================
// fl_deq_slot.sv : service slot holding one VOQ in flops
// ============================================================================

module fl_deq_slot #(
    // Sizes here follow the cell format, so the configuration goes unused
    // verilator lint_off UNUSEDPARAM
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type meta_t = fl_pkg::fl_page_meta_t,
    parameter type rd_req_t = fl_pkg::fl_rd_req_t
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // allocation by the picks
    input  logic                      alloc,
    input  fl_pkg::fl_voq_t           alloc_voq,
    output logic                      busy,
    output logic                      owned,
    output fl_pkg::fl_voq_t           voq,
    // load from the head table
    output logic                      load_req,
    input  logic                      load_grant,
    input  logic                      load_valid,
    input  fl_deq_pkg::deq_head_t     load_head,
    input  fl_deq_pkg::deq_tail_t     load_tail,
    input  fl_pkg::page_t             load_restart,
    input  logic                      load_owed,
    // events for the VOQ while it is held
    input  fl_deq_pkg::deq_cfwd_t     cfwd,
    input  logic                      grant_fwd,
    input  fl_pkg::count_t            grant_granted,
    input  logic                      grant_close,
    input  logic                      seal_fwd,
    input  logic                      seal_ok,
    input  fl_pkg::page_t             seal_page,
    input  logic                      clear_valid,
    input  fl_pkg::card_t             clear_card,
    input  logic                      dest_ok,
    input  logic                      waiting,
    // page metadata
    output logic                      meta_req,
    output fl_pkg::page_t             meta_page,
    input  logic                      meta_grant,
    input  logic                      meta_ret,
    input  meta_t                     meta_data,
    // cell decisions
    output logic                      send_req,
    output rd_req_t                   send_cell,
    input  logic                      send_grant,
    // write-back
    output logic                      wb_req,
    output fl_deq_pkg::deq_head_t     wb_head,
    output logic                      wb_data,
    output logic                      wb_ready,
    output logic                      wb_credit,
    output logic                      wb_owed,
    output logic                      wb_park,
    output fl_pkg::page_t             wb_park_page,
    input  logic                      wb_grant,
    // status of the held VOQ
    output logic                      stat_req,
    output fl_deq_pkg::deq_stat_raw_t stat_raw,
    input  logic                      stat_grant
);

  import fl_deq_pkg::deq_head_t;
  import fl_deq_pkg::deq_tail_t;

  localparam int QueueDepth = 4;
  localparam int QueuePtrW = $clog2(QueueDepth);
  localparam int QueueCountW = QueuePtrW + 1;
  localparam fl_pkg::word_idx_t FullWords = fl_pkg::word_idx_t'(fl_pkg::PayloadWords);

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_LOAD   = 2'd1,
    SLOT_ACTIVE = 2'd2,
    SLOT_LEAVE  = 2'd3
  } slot_state_e;

  typedef struct packed {
    fl_pkg::page_t     page;
    fl_pkg::word_idx_t first_off;
    fl_pkg::word_idx_t fill;
    logic              err;
    logic              sealed;
    logic              ends;
  } queued_page_t;

  // ==========================================================================
  // State
  // ==========================================================================

  slot_state_e                       state_q;
  fl_pkg::fl_voq_t                   voq_q;
  logic                              load_issued_q;

  // credit
  fl_pkg::count_t                    recv_q;
  logic                              close_q;
  fl_pkg::count_t                    sent_q;
  fl_pkg::count_t                    spent_q;
  fl_pkg::count_t                    bal_q;
  logic                              delta_valid_q;
  fl_pkg::count_t                    delta_q;
  fl_pkg::count_t                    visit_q;

  // queue position
  fl_pkg::count_t                    dpages_q;
  fl_pkg::fcc_t                      fcc_q;
  deq_tail_t                         tail_q;
  logic                              sealed_q;

  // page walk
  fl_pkg::page_t                     fetch_page_q;
  fl_pkg::count_t                    fetch_idx_q;
  logic                              fetch_known_q;
  logic                              wait_commit_q;
  logic            [            1:0] pending_q;
  queued_page_t                      queue_q       [QueueDepth];
  logic            [ QueueDepth-1:0] queue_meta_q;
  logic            [ QueueDepth-1:0] queue_link_q;
  logic            [ QueueDepth-1:0] queue_skip_q;
  logic            [  QueuePtrW-1:0] head_ptr_q;
  logic            [  QueuePtrW-1:0] tail_ptr_q;
  logic            [  QueuePtrW-1:0] ret_ptr_q;
  logic            [QueueCountW-1:0] count_q;

  // status and leave
  logic                              owed_q;
  logic                              idle_leave_q;
  logic                              unpark_q;

  // ==========================================================================
  // Event decode
  // ==========================================================================

  logic                              cmatch;
  logic                              clear_hit;
  logic                              held;

  assign held      = state_q != SLOT_FREE;
  assign cmatch    = cfwd.valid && held && (cfwd.voq == voq_q);
  assign clear_hit = clear_valid && held && (clear_card == voq_q.dst);
  assign busy      = held;
  assign owned     = held;
  assign voq       = voq_q;

  // ==========================================================================
  // Page walk and sends
  // ==========================================================================

  logic           active;
  logic           leaving;
  logic           space;
  logic           fetch_tail;
  logic           fetch_skip;
  logic           tail_complete;
  logic           fetchable;
  logic           chase;
  logic           chase_next;
  logic           chase_skip;
  logic           stash;
  fl_pkg::page_t  fetch_page_now;
  logic           credit;
  queued_page_t   head_entry;
  fl_pkg::count_t dpages_next_send;
  logic           send;
  logic           issue;
  logic           yield;
  logic           grant_newer;
  logic           closing;

  assign active = state_q == SLOT_ACTIVE;
  assign leaving = state_q == SLOT_LEAVE;
  assign space = count_q < QueueCountW'(QueueDepth);
  assign fetch_tail = (fetch_idx_q + 1'b1) == tail_q.cpages;
  assign tail_complete = (tail_q.tail_words == FullWords) || sealed_q;

  // The page after next of a page read now is valid when the next page is
  // already committed and not the tail, since its link was then in place
  assign fetch_skip = !fetch_tail && ((fetch_idx_q + fl_pkg::count_t'(2)) != tail_q.cpages);

  // A returning link is used in the cycle it arrives. The read of the newest
  // page gives the page to read now through its next link. With the page
  // after it already read, the page after next is the one to read now. A
  // newest page read with a valid page after next gives that page too, kept
  // for the next cycle, so a chain of pages is read one page a cycle.
  assign chase_next = meta_ret && queue_link_q[ret_ptr_q] && (pending_q == 2'd1);
  assign chase_skip = meta_ret && queue_skip_q[ret_ptr_q] && meta_data.next2_ok &&
                      (pending_q == 2'd2);
  assign chase = !fetch_known_q && (chase_next || chase_skip);
  assign stash = chase_next && issue && queue_skip_q[ret_ptr_q] && meta_data.next2_ok;
  assign fetch_page_now = !chase ? fetch_page_q : chase_next ? meta_data.next : meta_data.next2;
  assign fetchable = (fetch_known_q || chase) && (!fetch_tail || tail_complete);
  assign credit = (bal_q != '0) || delta_valid_q;

  fl_pkg::count_t bal_base;

  assign bal_base = bal_q + (delta_valid_q ? delta_q : '0);
  assign head_entry = queue_q[head_ptr_q];
  assign dpages_next_send = dpages_q + 1'b1;

  // Grants that arrive during a visit do not extend it while other VOQs wait
  // for a slot. The slot stops reading, sends what it holds and leaves, so a
  // VOQ that is granted as fast as it sends cannot keep its slot.
  assign yield = waiting && (visit_q == '0);

  assign meta_req = active && fetchable && space && credit && dest_ok && !yield;
  assign meta_page = fetch_page_now;
  assign issue = meta_req && meta_grant;

  assign send_req = active && (count_q != '0) && queue_meta_q[head_ptr_q] && (bal_q != '0) &&
                    dest_ok;
  assign send = send_req && send_grant;

  // Closing grant: the page that ends a packet is the last one sent, and the
  // rest of the balance goes back
  // A grant that came with the load is applied here, in the first active
  // cycle
  logic           late_grant_q;
  fl_pkg::count_t late_granted_q;
  logic           late_close_q;
  fl_pkg::count_t take_granted;
  logic           take_close;

  // Both compares and differences are formed before the forward selects one
  logic           newer_now;
  logic           newer_late;
  fl_pkg::count_t delta_now;
  fl_pkg::count_t delta_late;
  fl_pkg::count_t take_delta;

  assign newer_now  = fl_pkg::count_after(grant_granted, recv_q);
  assign newer_late = fl_pkg::count_after(late_granted_q, recv_q);
  assign delta_now  = grant_granted - recv_q;
  assign delta_late = late_granted_q - recv_q;

  // A grant forwarded in the first active cycle can be equal to or older
  // than the late one, since entries repeat and refresh, so the late grant
  // is taken unless the forwarded one is strictly newer
  logic fwd_over_late;
  logic take_late;

  assign fwd_over_late = fl_pkg::count_after(grant_granted, late_granted_q);
  assign take_late = late_grant_q && newer_late && !(grant_fwd && fwd_over_late);
  assign take_granted = take_late ? late_granted_q : grant_granted;
  assign take_close = take_late ? late_close_q : grant_close;
  assign take_delta = take_late ? delta_late : delta_now;
  assign grant_newer = take_late || (grant_fwd && newer_now);
  assign closing = send && close_q && (head_entry.ends || head_entry.sealed);

  assign send_cell.page = head_entry.page;
  assign send_cell.voq = voq_q;
  assign send_cell.fcc = fcc_q;
  assign send_cell.first_off = head_entry.first_off;
  assign send_cell.fill = head_entry.fill;
  assign send_cell.void_cell = head_entry.err;

  // ==========================================================================
  // Load merge
  // ==========================================================================

  deq_tail_t      merge_tail;
  fl_pkg::count_t merge_recv;
  logic           merge_close;
  fl_pkg::count_t merge_bal;
  logic           merge_known;
  fl_pkg::page_t  merge_head;
  logic           merge_sealed;
  logic           merge_owed;
  logic           merge_clear;

  fl_deq_slot_merge u_merge (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (state_q == SLOT_FREE && alloc),
      .loading      (state_q == SLOT_LOAD),
      .cmatch       (cmatch),
      .cfwd         (cfwd),
      .grant_fwd    (grant_fwd),
      .grant_granted(grant_granted),
      .grant_close  (grant_close),
      .seal_fwd     (seal_fwd),
      .seal_ok      (seal_ok),
      .seal_page    (seal_page),
      .clear_hit    (clear_hit),
      .load_head    (load_head),
      .load_tail    (load_tail),
      .load_restart (load_restart),
      .load_owed    (load_owed),
      .merge_tail   (merge_tail),
      .merge_recv   (merge_recv),
      .merge_close  (merge_close),
      .merge_bal    (merge_bal),
      .merge_known  (merge_known),
      .merge_head   (merge_head),
      .merge_sealed (merge_sealed),
      .merge_owed   (merge_owed),
      .merge_clear  (merge_clear)
  );

  // ==========================================================================
  // Write-back contents
  // ==========================================================================

  logic wb_return;
  logic wb_unpark;
  logic wb_became_busy;

  always_comb begin
    // Compares only, so a commit in this cycle adds no adder to the path
    wb_data = cmatch ? (cfwd.new_page || cfwd.cp_old != dpages_q) : (tail_q.cpages != dpages_q);
    wb_unpark = unpark_q || (cmatch && (cfwd.new_page || cfwd.tail.tail_words == FullWords));
    wb_park = wb_data && idle_leave_q && !wb_unpark;
    wb_return = !wb_data && (bal_q != '0);
    wb_became_busy = cmatch && (cfwd.cp_old == dpages_q);
    wb_ready = wb_data && !wb_park;
    wb_credit = wb_data && (bal_q != '0);
    wb_owed = owed_q || wb_return || wb_became_busy;
    wb_park_page = cmatch ? cfwd.tail.tail_page : tail_q.tail_page;

    wb_head.recv = recv_q;
    wb_head.close = close_q;
    wb_head.sent = sent_q;
    wb_head.spent = wb_return ? recv_q : spent_q;
    wb_head.dpages = dpages_q;
    wb_head.fcc = fcc_q;
    wb_head.seal_ok = sealed_q && !(cmatch && cfwd.new_page);
    wb_head.seal_page = tail_q.tail_page;
    wb_head.head_valid = 1'b1;
    wb_head.head_page = head_entry.page;
    if (count_q == '0) begin
      if (fetch_known_q) begin
        wb_head.head_page = fetch_page_q;
      end else if (cmatch && cfwd.new_page && wait_commit_q) begin
        wb_head.head_page = cfwd.first_page;
      end else begin
        wb_head.head_valid = 1'b0;
      end
    end
  end

  assign wb_req          = leaving && !delta_valid_q;

  assign stat_req        = (active || leaving) && owed_q;
  assign stat_raw.voq    = voq_q;
  assign stat_raw.sent   = sent_q;
  assign stat_raw.spent  = spent_q;
  assign stat_raw.cpages = tail_q.cpages;
  assign stat_raw.dpages = dpages_q;

  assign load_req        = (state_q == SLOT_LOAD) && !load_issued_q;

  // ==========================================================================
  // Leave decision
  // ==========================================================================

  logic idle;
  logic leave_now;

  assign idle = (count_q == '0) && !(fetchable && space);
  assign leave_now = active && (pending_q == '0) && !issue && !send &&
                     (!credit || !dest_ok || idle || (yield && count_q == '0));

  // ==========================================================================
  // State update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SLOT_FREE;
      load_issued_q <= 1'b0;
      delta_valid_q <= 1'b0;
      close_q       <= 1'b0;
      visit_q       <= '0;
      fetch_known_q <= 1'b0;
      wait_commit_q <= 1'b0;
      pending_q     <= '0;
      queue_meta_q  <= '0;
      queue_link_q  <= '0;
      queue_skip_q  <= '0;
      head_ptr_q    <= '0;
      tail_ptr_q    <= '0;
      ret_ptr_q     <= '0;
      count_q       <= '0;
      owed_q        <= 1'b0;
      idle_leave_q  <= 1'b0;
      unpark_q      <= 1'b0;
      sealed_q      <= 1'b0;
      late_grant_q  <= 1'b0;
    end else begin
      late_grant_q <= (state_q == SLOT_LOAD) && load_valid && grant_fwd && !clear_hit;
      case (state_q)
        SLOT_FREE: begin
          if (alloc) begin
            state_q       <= SLOT_LOAD;
            load_issued_q <= 1'b0;
            owed_q        <= 1'b0;
          end
        end

        SLOT_LOAD: begin
          if (load_grant) begin
            load_issued_q <= 1'b1;
          end
          if (load_valid) begin
            state_q       <= SLOT_ACTIVE;
            delta_valid_q <= 1'b0;
            close_q       <= merge_close && !merge_clear;
            visit_q       <= merge_clear ? '0 : merge_bal;
            fetch_known_q <= merge_known;
            wait_commit_q <= !merge_known;
            pending_q     <= '0;
            queue_meta_q  <= '0;
            head_ptr_q    <= '0;
            tail_ptr_q    <= '0;
            ret_ptr_q     <= '0;
            count_q       <= '0;
            owed_q        <= owed_q || merge_owed;
            idle_leave_q  <= 1'b0;
            unpark_q      <= 1'b0;
            sealed_q      <= merge_sealed;
          end else if (grant_fwd) begin
            owed_q <= 1'b1;
          end
        end

        default: begin
          // page walk
          if (chase) begin
            fetch_known_q <= 1'b1;
          end
          if (issue) begin
            fetch_known_q <= stash;
            wait_commit_q <= fetch_tail;
          end
          if (cmatch && cfwd.new_page && (wait_commit_q || (issue && fetch_tail))) begin
            fetch_known_q <= 1'b1;
            wait_commit_q <= 1'b0;
          end
          if (cmatch && cfwd.new_page) begin
            sealed_q <= 1'b0;
          end else if (send && dpages_next_send == tail_q.cpages) begin
            sealed_q <= 1'b0;
          end else if (seal_fwd && seal_ok && seal_page == tail_q.tail_page) begin
            sealed_q <= 1'b1;
          end
          if (issue != meta_ret) begin
            pending_q <= issue ? pending_q + 1'b1 : pending_q - 1'b1;
          end
          // a read of a page that is not the tail brings the next link
          if (issue) begin
            tail_ptr_q               <= tail_ptr_q + 1'b1;
            queue_link_q[tail_ptr_q] <= !fetch_tail;
            queue_skip_q[tail_ptr_q] <= fetch_skip;
          end
          if (meta_ret) begin
            ret_ptr_q               <= ret_ptr_q + 1'b1;
            queue_meta_q[ret_ptr_q] <= 1'b1;
          end
          if (send) begin
            head_ptr_q               <= head_ptr_q + 1'b1;
            queue_meta_q[head_ptr_q] <= 1'b0;
          end
          if (issue != send) begin
            count_q <= issue ? count_q + 1'b1 : count_q - 1'b1;
          end

          // credit held when the visit started
          if (clear_hit || closing) begin
            visit_q <= '0;
          end else if (send && visit_q != '0) begin
            visit_q <= visit_q - 1'b1;
          end

          // credit settles a cycle after a grant
          delta_valid_q <= 1'b0;
          if (grant_newer) begin
            delta_valid_q <= 1'b1;
            close_q       <= take_close;
          end
          if (clear_hit) begin
            delta_valid_q <= 1'b0;
            close_q       <= 1'b0;
          end

          // status triggers
          if (stat_grant) begin
            owed_q <= 1'b0;
          end
          if (grant_fwd || (cmatch && cfwd.cp_old == dpages_q)) begin
            owed_q <= 1'b1;
          end
          if (send && (dpages_next_send == tail_q.cpages || (bal_q == 1 && !delta_valid_q))) begin
            owed_q <= 1'b1;
          end
          if (closing) begin
            owed_q <= 1'b1;
          end

          // leave and write back
          if (leaving && cmatch && (cfwd.new_page || cfwd.tail.tail_words == FullWords)) begin
            unpark_q <= 1'b1;
          end
          if (leaving && seal_fwd && seal_ok) begin
            unpark_q <= 1'b1;
          end
          if (leave_now) begin
            state_q      <= SLOT_LEAVE;
            idle_leave_q <= idle && credit && dest_ok;
            unpark_q     <= 1'b0;
          end
          if (leaving && wb_grant) begin
            state_q <= SLOT_FREE;
          end
        end
      endcase
    end
  end

  // Datapath registers, no reset
  always_ff @(posedge clk) begin
    late_granted_q <= grant_granted;
    late_close_q   <= grant_close;

    case (state_q)
      SLOT_FREE: begin
        if (alloc) begin
          voq_q <= alloc_voq;
        end
      end

      SLOT_LOAD: begin
        if (load_valid) begin
          recv_q       <= merge_clear ? '0 : merge_recv;
          sent_q       <= merge_clear ? '0 : load_head.sent;
          spent_q      <= merge_clear ? '0 : load_head.spent;
          bal_q        <= merge_clear ? '0 : merge_bal;
          dpages_q     <= load_head.dpages;
          fcc_q        <= merge_clear ? '0 : load_head.fcc;
          tail_q       <= merge_tail;
          fetch_page_q <= merge_head;
          fetch_idx_q  <= load_head.dpages;
        end
      end

      default: begin
        if (cmatch) begin
          tail_q <= cfwd.tail;
        end
        if (issue) begin
          queue_q[tail_ptr_q].page   <= fetch_page_now;
          queue_q[tail_ptr_q].sealed <= fetch_tail && sealed_q;
          fetch_idx_q                <= fetch_idx_q + 1'b1;
        end
        if (meta_ret) begin
          queue_q[ret_ptr_q].first_off <= meta_data.first_off;
          queue_q[ret_ptr_q].fill      <= meta_data.fill;
          queue_q[ret_ptr_q].err       <= meta_data.err;
          queue_q[ret_ptr_q].ends      <= meta_data.ends_packet;
        end
        if (chase) begin
          fetch_page_q <= fetch_page_now;
        end
        if (stash) begin
          fetch_page_q <= meta_data.next2;
        end
        if (cmatch && cfwd.new_page && (wait_commit_q || (issue && fetch_tail))) begin
          fetch_page_q <= cfwd.first_page;
        end
        if (send) begin
          dpages_q <= dpages_next_send;
          sent_q   <= sent_q + 1'b1;
          fcc_q    <= fcc_q + 1'b1;
        end
        if (grant_newer) begin
          recv_q  <= take_granted;
          delta_q <= take_delta;
        end
        // both sums are formed before the send decision selects one
        spent_q <= send ? spent_q + 1'b1 : spent_q;
        bal_q   <= send ? bal_base - 1'b1 : bal_base;
        if (closing) begin
          spent_q <= recv_q;
          bal_q   <= '0;
        end
        if (clear_hit) begin
          recv_q  <= '0;
          sent_q  <= '0;
          spent_q <= '0;
          bal_q   <= '0;
          fcc_q   <= '0;
        end
      end
    endcase
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> state_q == SLOT_FREE)
  else $error("slot allocated while held");

  a_load_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid |-> state_q == SLOT_LOAD && load_issued_q)
  else $error("load data for a slot not loading");

  a_meta_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) meta_ret |-> pending_q != '0)
  else $error("metadata returned with no read in flight");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= QueueCountW'(QueueDepth))
  else $error("page queue overflow");

  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> bal_q != '0)
  else $error("cell sent without credit");

  a_balance_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) active && !delta_valid_q && !$past(
      clear_hit
  ) |-> bal_q == recv_q - spent_q)
  else $error("slot balance differs from recv - spent");

  a_balance_bound :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> !bal_q[fl_pkg::CountW-1])
  else $error("slot balance negative");

  a_visit_within_balance :
  assert property (@(posedge clk) disable iff (!rst_n) active |-> visit_q <= bal_q)
  else $error("visit budget above the balance");

  a_leave_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) leaving |-> pending_q == '0)
  else $error("slot left with metadata in flight");

  a_send_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) send |-> dpages_q != tail_q.cpages)
  else $error("cell sent past the committed tail");
`endif

endmodule
