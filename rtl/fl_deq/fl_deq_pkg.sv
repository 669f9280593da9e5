// ============================================================================
// fl_deq_pkg.sv : dequeue scheduler internal types
// ============================================================================

package fl_deq_pkg;

  localparam int SlotCount = 4;
  localparam int SlotW = $clog2(SlotCount);

  // ==========================================================================
  // Head and credit state of a VOQ (one table entry)
  // ==========================================================================

  // spent = sent + returned, so a grant or a return needs no adder chain.
  // close is the close flag of the newest grant taken.
  typedef struct packed {
    fl_pkg::count_t recv;
    logic           close;
    fl_pkg::count_t sent;
    fl_pkg::count_t spent;
    fl_pkg::count_t dpages;
    fl_pkg::page_t  head_page;
    logic           head_valid;
    fl_pkg::fcc_t   fcc;
    logic           seal_ok;
    fl_pkg::page_t  seal_page;
  } deq_head_t;

  // ==========================================================================
  // Committed tail of a VOQ, as seen in the commit stream
  // ==========================================================================

  typedef struct packed {
    fl_pkg::count_t    cpages;
    fl_pkg::page_t     tail_page;
    fl_pkg::word_idx_t tail_words;
  } deq_tail_t;

  // Commit applied in the commit pipeline, offered to the slots
  typedef struct packed {
    logic            valid;
    fl_pkg::fl_voq_t voq;
    fl_pkg::count_t  cp_old;
    deq_tail_t       tail;
    fl_pkg::page_t   first_page;
    logic            new_page;
  } deq_cfwd_t;

  // Counters behind one status entry
  typedef struct packed {
    fl_pkg::fl_voq_t voq;
    fl_pkg::count_t  sent;
    fl_pkg::count_t  spent;
    fl_pkg::count_t  cpages;
    fl_pkg::count_t  dpages;
  } deq_stat_raw_t;

  // Status entry on its way to the batching buffers
  typedef struct packed {
    fl_pkg::card_t     dst;
    fl_pkg::fl_entry_t entry;
  } deq_status_t;

endpackage
