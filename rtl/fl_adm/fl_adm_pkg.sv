// ============================================================================
// fl_adm_pkg.sv : buffer manager internal formats
// ============================================================================

package fl_adm_pkg;

  import fl_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int TagCount = 1 << CommitTagW;
  localparam int PageCountW = PageW + 1;
  localparam int BeatWords = MemBits / WordBits;
  localparam int LastBeatWords = PayloadWords - BeatWords;
  localparam int SegWords = SegBits / WordBits;
  localparam int LaneW = $clog2(BeatWords);
  localparam int LaneWordsW = $clog2(SegWords + 2);
  localparam int Lanes = 2;
  localparam int OutstandingW = 8;
  localparam int MaxEmits = 3;
  localparam int PadPages = 32;
  localparam int SinceW = $clog2(PadPages + 1);

  typedef logic [PageCountW-1:0] page_count_t;
  typedef logic [VoqW-1:0] voq_idx_t;
  typedef logic [LaneWordsW-1:0] lane_words_t;
  typedef logic [SinceW-1:0] since_t;

  // ==========================================================================
  // VOQ tail entry
  // ==========================================================================

  typedef struct packed {
    page_t       page;
    word_idx_t   word;
    word_idx_t   first_off;
    page_count_t allocated;
    commit_tag_t last_tag;
    since_t      since;
  } tail_t;

  // ==========================================================================
  // Open packet on the line
  // ==========================================================================

  typedef struct packed {
    logic        active;
    logic        write;
    voq_idx_t    voq;
    logic        bank;
    commit_tag_t tag;
    page_t       page;
    word_idx_t   word;
    word_idx_t   first_off;
    page_count_t alloc;
    len_t        len;
    logic [5:0]  new_pages;
    page_t       first_page;
    logic        first_done;
    logic        first_carried;
    since_t      since;
  } open_pkt_t;

  // ==========================================================================
  // Page table events, written in order
  // ==========================================================================

  typedef struct packed {
    page_t     next;
    word_idx_t first_off;
    word_idx_t fill;
    logic      ends_packet;
  } link_t;

  // Page after next, with the page between as it was when written. A read
  // compares that page with the link to reject an entry that a late close
  // left behind after the page was freed and taken again.
  typedef struct packed {
    page_t via;
    page_t next2;
  } skip_t;

  typedef struct packed {
    logic         close;
    page_t        close_page;
    link_t        link;
    logic         own;
    page_t        own_page;
    voq_idx_t     own_voq;
    logic         seal;
    fl_seal_rsp_t seal_rsp;
    logic         has_tag;
    commit_tag_t  tag;
  } page_event_t;

  // ==========================================================================
  // Write plan of one segment lane
  // ==========================================================================

  typedef struct packed {
    logic                            valid;
    logic                            sop;
    logic                            eop;
    logic [SegWords:0][WordBits-1:0] words;
    page_t                           page;
    word_idx_t                       word;
    page_t                           next_page;
    lane_words_t                     count;
    lane_words_t                     spill;
    logic                            complete;
    logic                            page_cross;
    logic                            to_held;
    logic                            emit_done;
    logic                            emit_acc;
    logic                            emit_held;
    logic                            carry;
    commit_tag_t                     tag;
    fl_delim_t                       delim;
  } lane_plan_t;

  // ==========================================================================
  // Lane chain: resources taken, lane results and the tail forward
  // ==========================================================================

  typedef struct packed {
    logic [1:0]      pages;
    logic [1:0]      events;
    logic [1:0]      tags;
    logic [1:0]      emits;
    logic [1:0][1:0] port;
  } lane_use_t;

  typedef struct packed {
    logic                  emit_acc;
    page_count_t           alloc;
    logic [1:0]            extra;
    logic                  pad;
    logic [NumClasses-1:0] cls;
  } lane_prior_t;

  typedef struct packed {
    logic     we;
    voq_idx_t voq;
    logic     bank;
    tail_t    data;
  } tail_fwd_t;

  // Words a segment adds to its record, the delimiter counted at a start
  function automatic lane_words_t segment_words(logic sop, logic eop, logic [6:0] bytes);
    return lane_words_t'(sop) + (eop ? lane_words_t'((bytes + 7'd7) >> 3) : lane_words_t'(SegWords));
  endfunction

  // ==========================================================================
  // Memory beat toward a port queue
  // ==========================================================================

  typedef struct packed {
    logic [MemBits-1:0]  data;
    logic [MemBytes-1:0] strb;
    page_t               page;
    logic                half;
    commit_tag_t         tag;
  } beat_t;

endpackage
