// ============================================================================
// fl_deq_slot_merge.sv : events of a loading slot merged into its entry
// ============================================================================

module fl_deq_slot_merge (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  loading,
    // events for the VOQ while its entry is read, and the entry; only some
    // fields of the commit and of the entry are merged here
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  cmatch,
    input  fl_deq_pkg::deq_cfwd_t cfwd,
    input  logic                  grant_fwd,
    input  fl_pkg::count_t        grant_granted,
    input  logic                  grant_close,
    input  logic                  seal_fwd,
    input  logic                  seal_ok,
    input  fl_pkg::page_t         seal_page,
    input  logic                  clear_hit,
    input  fl_deq_pkg::deq_head_t load_head,
    input  fl_deq_pkg::deq_tail_t load_tail,
    input  fl_pkg::page_t         load_restart,
    input  logic                  load_owed,
    // verilator lint_on UNUSEDSIGNAL
    // merged state
    output fl_deq_pkg::deq_tail_t merge_tail,
    output fl_pkg::count_t        merge_recv,
    output logic                  merge_close,
    output fl_pkg::count_t        merge_bal,
    output logic                  merge_known,
    output fl_pkg::page_t         merge_head,
    output logic                  merge_sealed,
    output logic                  merge_owed,
    output logic                  merge_clear
);

  import fl_deq_pkg::deq_tail_t;

  // ==========================================================================
  // Events seen while the load is in flight
  // ==========================================================================

  logic           fwd_tail_valid_q;
  deq_tail_t      fwd_tail_q;
  logic           fwd_first_valid_q;
  fl_pkg::page_t  fwd_first_page_q;
  fl_pkg::count_t fwd_first_cp_old_q;
  logic           fwd_recv_valid_q;
  fl_pkg::count_t fwd_recv_q;
  logic           fwd_close_q;
  logic           fwd_seal_valid_q;
  logic           fwd_seal_ok_q;
  fl_pkg::page_t  fwd_seal_page_q;
  logic           fwd_clear_q;

  logic           fwd_tail_valid_n;
  deq_tail_t      fwd_tail_n;
  logic           fwd_first_valid_n;
  fl_pkg::page_t  fwd_first_page_n;
  fl_pkg::count_t fwd_first_cp_old_n;
  logic           fwd_recv_valid_n;
  fl_pkg::count_t fwd_recv_n;
  logic           fwd_close_n;
  logic           fwd_seal_valid_n;
  logic           fwd_seal_ok_n;
  fl_pkg::page_t  fwd_seal_page_n;
  logic           fwd_clear_n;

  always_comb begin
    fwd_tail_valid_n   = fwd_tail_valid_q || cmatch;
    fwd_tail_n         = cmatch ? cfwd.tail : fwd_tail_q;
    fwd_first_valid_n  = fwd_first_valid_q || cmatch;
    fwd_first_page_n   = fwd_first_page_q;
    fwd_first_cp_old_n = fwd_first_cp_old_q;
    if (cmatch && !fwd_first_valid_q) begin
      fwd_first_page_n   = cfwd.first_page;
      fwd_first_cp_old_n = cfwd.cp_old;
    end
    fwd_recv_valid_n = fwd_recv_valid_q;
    fwd_recv_n       = fwd_recv_q;
    fwd_close_n      = fwd_close_q;
    if (grant_fwd && (!fwd_recv_valid_q || fl_pkg::count_after(grant_granted, fwd_recv_q))) begin
      fwd_recv_valid_n = 1'b1;
      fwd_recv_n       = grant_granted;
      fwd_close_n      = grant_close;
    end
    fwd_seal_valid_n = fwd_seal_valid_q || seal_fwd;
    fwd_seal_ok_n    = seal_fwd ? seal_ok : fwd_seal_ok_q;
    fwd_seal_page_n  = seal_fwd ? seal_page : fwd_seal_page_q;
    fwd_clear_n      = fwd_clear_q || clear_hit;
    if (clear_hit) begin
      fwd_recv_valid_n = 1'b0;
    end
  end

  logic merge_newer;

  // A grant in the cycle the entry arrives is not merged here but applied by
  // the slot a cycle later, to keep the grant queue off the balance subtract
  always_comb begin
    merge_tail = fwd_tail_valid_n ? fwd_tail_n : load_tail;
    merge_newer = fwd_recv_valid_q && !clear_hit && fl_pkg::count_after(fwd_recv_q, load_head.recv);
    merge_recv = merge_newer ? fwd_recv_q : load_head.recv;
    merge_close = merge_newer ? fwd_close_q : load_head.close;
    merge_bal = merge_newer ? (fwd_recv_q - load_head.spent) : (load_head.recv - load_head.spent);
    merge_known = 1'b1;
    merge_head = load_head.head_page;
    if (!load_head.head_valid) begin
      if (fwd_first_valid_n) begin
        merge_head = (fwd_first_cp_old_n == load_head.dpages) ? fwd_first_page_n : load_restart;
      end else if (load_tail.cpages != load_head.dpages) begin
        merge_head = load_restart;
      end else begin
        merge_known = 1'b0;
      end
    end
    merge_sealed = fwd_seal_valid_n ?
        (fwd_seal_ok_n && fwd_seal_page_n == merge_tail.tail_page) :
        (load_head.seal_ok && load_head.seal_page == merge_tail.tail_page);
    merge_owed = load_owed || fwd_recv_valid_n || grant_fwd ||
                 (fwd_first_valid_n && fwd_first_cp_old_n == load_head.dpages);
  end

  assign merge_clear = fwd_clear_n;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_tail_valid_q  <= 1'b0;
      fwd_first_valid_q <= 1'b0;
      fwd_recv_valid_q  <= 1'b0;
      fwd_seal_valid_q  <= 1'b0;
      fwd_clear_q       <= 1'b0;
    end else if (start) begin
      fwd_tail_valid_q  <= 1'b0;
      fwd_first_valid_q <= 1'b0;
      fwd_recv_valid_q  <= 1'b0;
      fwd_seal_valid_q  <= 1'b0;
      fwd_clear_q       <= 1'b0;
    end else if (loading) begin
      fwd_tail_valid_q  <= fwd_tail_valid_n;
      fwd_first_valid_q <= fwd_first_valid_n;
      fwd_recv_valid_q  <= fwd_recv_valid_n;
      fwd_seal_valid_q  <= fwd_seal_valid_n;
      fwd_clear_q       <= fwd_clear_n;
    end
  end

  // Datapath registers, no reset
  always_ff @(posedge clk) begin
    if (loading) begin
      fwd_tail_q         <= fwd_tail_n;
      fwd_first_page_q   <= fwd_first_page_n;
      fwd_first_cp_old_q <= fwd_first_cp_old_n;
      fwd_recv_q         <= fwd_recv_n;
      fwd_close_q        <= fwd_close_n;
      fwd_seal_ok_q      <= fwd_seal_ok_n;
      fwd_seal_page_q    <= fwd_seal_page_n;
    end
  end

endmodule
