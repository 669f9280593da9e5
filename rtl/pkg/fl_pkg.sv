// ============================================================================
// fl_pkg.sv : configuration, cell formats and unit interfaces
// ============================================================================

package fl_pkg;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  typedef struct packed {
    int unsigned cards;
    int unsigned ports;
    int unsigned classes;
    int unsigned links;
    int unsigned voqs;
    int unsigned ext_pages;
    int unsigned egq_pages;
    int unsigned egq_banks;
    int unsigned reseq_window;
    int unsigned reads_per_port;
    int unsigned credit_cells;
    int unsigned min_packet;
    int unsigned max_packet;
  } fl_cfg_t;

  localparam fl_cfg_t FL_CFG_FULL = '{
      cards: 128,
      ports: 8,
      classes: 8,
      links: 8,
      voqs: 8192,
      ext_pages: 65536,
      egq_pages: 4096,
      egq_banks: 4,
      reseq_window: 1024,
      reads_per_port: 128,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

  localparam fl_cfg_t FL_CFG_REDUCED = '{
      cards: 16,
      ports: 8,
      classes: 8,
      links: 8,
      voqs: 1024,
      ext_pages: 4096,
      egq_pages: 1024,
      egq_banks: 4,
      reseq_window: 1024,
      reads_per_port: 128,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

`ifdef FL_BUILD_REDUCED
  localparam fl_cfg_t FL_CFG = FL_CFG_REDUCED;
`else
  localparam fl_cfg_t FL_CFG = FL_CFG_FULL;
`endif

  // ==========================================================================
  // Field widths (fixed by the cell format, the same in every build)
  // ==========================================================================

  localparam int CardW = 7;
  localparam int PortW = 3;
  localparam int ClassW = 3;
  localparam int SeqW = 14;
  localparam int FccW = 8;
  localparam int WordIdxW = 5;
  localparam int LenW = 14;
  localparam int CountW = 18;
  localparam int PageW = 16;
  localparam int EgqPageW = 12;
  localparam int VoqW = CardW + PortW + ClassW;
  localparam int LinkIdxW = 3;
  localparam int CommitTagW = 7;
  localparam int MaxCards = 1 << CardW;

  localparam int NumPorts = 8;
  localparam int NumClasses = 8;
  localparam int NumLinks = 8;

  localparam int CellBytes = 256;
  localparam int CellBits = CellBytes * 8;
  localparam int HeaderBytes = 12;
  localparam int HeaderBits = HeaderBytes * 8;
  localparam int WordBits = 64;
  localparam int PayloadWords = 30;
  localparam int PayloadBits = PayloadWords * WordBits;
  localparam int CrcBytes = 4;
  localparam int LinkBits = 256;
  localparam int BeatsPerCell = CellBits / LinkBits;
  localparam int SegBits = 512;
  localparam int SegBytes = SegBits / 8;
  localparam int LineBits = 2 * SegBits;
  localparam int MemBits = 1024;
  localparam int MemBytes = MemBits / 8;
  localparam int PageBytes = 256;
  localparam int MaxRecStarts = 4;
  localparam int CtrlEntries = 30;
  localparam int AxiIdW = 7;
  localparam int AxiAddrW = 32;
  localparam int GrantCells = 8;

  // External memory and register port signals
  localparam int MemPorts = 2;
  localparam int AxiLenW = 8;
  localparam int AxiSizeW = 3;
  localparam int AxiBurstW = 2;
  localparam int AxiRespW = 2;
  localparam int ApbAddrW = 16;
  localparam int ApbDataW = 32;
  localparam int ApbStrbW = ApbDataW / 8;
  localparam int ApbProtW = 3;

  // First record offset code when no record starts in the cell
  localparam logic [WordIdxW-1:0] NoRecord = 5'd31;

  // Delimiter check pattern, XORed with {1'b0, err, length}
  localparam logic [15:0] DelimCheck = 16'hD1E5;

  typedef logic [CardW-1:0] card_t;
  typedef logic [PortW-1:0] port_t;
  typedef logic [ClassW-1:0] class_t;
  typedef logic [SeqW-1:0] seq_t;
  typedef logic [FccW-1:0] fcc_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [LenW-1:0] len_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [PageW-1:0] page_t;
  typedef logic [EgqPageW-1:0] egq_page_t;
  typedef logic [CommitTagW-1:0] commit_tag_t;

  // ==========================================================================
  // Cell header (bit 0 is bit 0 of cell byte 0)
  // ==========================================================================

  typedef enum logic [1:0] {
    CELL_IDLE  = 2'd0,
    CELL_DATA  = 2'd1,
    CELL_CTRL  = 2'd2,
    CELL_REACH = 2'd3
  } cell_type_e;

  typedef enum logic [1:0] {
    RESTART_NONE    = 2'd0,
    RESTART_REQUEST = 2'd1,
    RESTART_ACK     = 2'd2
  } restart_e;

  typedef struct packed {
    logic [15:0] hcs;          // [95:80]
    logic        prev2_valid;  // [79]
    class_t      prev2_cls;    // [78:76]
    port_t       prev2_port;   // [75:73]
    logic        fc;           // [72]
    restart_e    restart;      // [71:70]
    logic        void_cell;    // [69]
    logic        prev_valid;   // [68]
    fcc_t        prev_fcc;     // [67:60]
    class_t      prev_cls;     // [59:57]
    port_t       prev_port;    // [56:54]
    word_idx_t   fill;         // [53:49]
    word_idx_t   first_off;    // [48:44]
    fcc_t        fcc;          // [43:36]
    class_t      cls;          // [35:33]
    port_t       port;         // [32:30]
    seq_t        seq;          // [29:16]
    card_t       dst;          // [15:9]
    card_t       src;          // [8:2]
    cell_type_e  ctype;        // [1:0]
  } fl_hdr_t;

  typedef struct packed {
    logic [31:0]            crc;
    logic [PayloadBits-1:0] payload;
    fl_hdr_t                hdr;
  } fl_cell_t;

  // ==========================================================================
  // Record delimiter
  // ==========================================================================

  typedef struct packed {
    logic [15:0] check;     // DelimCheck ^ {1'b0, err, len}
    logic [32:0] reserved;
    logic        err;
    len_t        len;
  } fl_delim_t;

  // ==========================================================================
  // Control entries
  // ==========================================================================

  typedef enum logic [3:0] {
    ENTRY_NONE   = 4'd0,
    ENTRY_STATUS = 4'd1,
    ENTRY_GRANT  = 4'd2
  } entry_type_e;

  typedef struct packed {
    count_t      c;      // status: returned
    count_t      b;      // status: sent
    count_t      a;      // status: demand, grant: granted
    class_t      cls;
    port_t       port;
    entry_type_e etype;
  } fl_entry_t;

  // ==========================================================================
  // Line streams
  // ==========================================================================

  typedef struct packed {
    card_t  card;
    port_t  port;
    class_t cls;
  } fl_user_t;

  typedef struct packed {
    logic [SegBits-1:0] data;
    fl_user_t           user;
    logic [5:0]         empty;
    logic               eop;
    logic               sop;
    logic               valid;
  } fl_seg_t;

  typedef struct packed {fl_seg_t [1:0] seg;} fl_line_beat_t;

  // ==========================================================================
  // fl_rx to fl_adm
  // ==========================================================================

  typedef struct packed {
    logic [SegBits-1:0] data;
    fl_user_t           user;
    logic [6:0]         bytes;
    logic               err;
    logic               eop;
    logic               sop;
    logic               valid;
  } fl_rx_seg_t;

  typedef struct packed {fl_rx_seg_t [1:0] seg;} fl_rx_beat_t;

  // ==========================================================================
  // fl_adm, fl_mem and fl_deq
  // ==========================================================================

  typedef struct packed {
    logic [MemBits-1:0]  data;
    logic [MemBytes-1:0] strb;
    page_t               page;
    logic                half;
    logic                last;
    commit_tag_t         tag;
  } fl_wr_req_t;

  typedef struct packed {
    commit_tag_t tag;
    page_t       page;
    logic        err;
  } fl_wr_rsp_t;

  typedef struct packed {
    card_t  dst;
    port_t  port;
    class_t cls;
  } fl_voq_t;

  typedef struct packed {
    fl_voq_t    voq;
    page_t      first_page;
    page_t      tail_page;
    word_idx_t  tail_words;
    logic [5:0] new_pages;
  } fl_commit_t;

  // ends_packet: the page's last record ends in it (filled exactly or
  // padded), so sending up to and including it leaves no packet open.
  // next2: the page after next, once next has been closed, and only with
  // next2_ok set (clear when the entry was left by an earlier use of the page)
  typedef struct packed {
    page_t     next2;
    logic      next2_ok;
    page_t     next;
    word_idx_t first_off;
    word_idx_t fill;
    logic      err;
    logic      ends_packet;
  } fl_page_meta_t;

  typedef struct packed {
    fl_voq_t voq;
    page_t   page;
  } fl_seal_req_t;

  typedef struct packed {
    fl_voq_t   voq;
    page_t     page;
    logic      ok;
    word_idx_t words;
  } fl_seal_rsp_t;

  typedef struct packed {
    page_t     page;
    fl_voq_t   voq;
    fcc_t      fcc;
    word_idx_t first_off;
    word_idx_t fill;
    logic      void_cell;
  } fl_rd_req_t;

  typedef struct packed {
    logic [PayloadBits-1:0] payload;
    fl_voq_t                voq;
    fcc_t                   fcc;
    word_idx_t              first_off;
    word_idx_t              fill;
    logic                   void_cell;
  } fl_dcell_t;

  // close: send only up to the next page that ends a packet, then hand the
  // rest of the balance back
  typedef struct packed {
    card_t  card;
    port_t  port;
    class_t cls;
    count_t granted;
    logic   close;
  } fl_grant_t;

  // ==========================================================================
  // Control cells toward fl_spray
  // ==========================================================================

  typedef struct packed {
    fl_entry_t [CtrlEntries-1:0] entries;
    word_idx_t                   count;
    restart_e                    restart;
    card_t                       dst;
  } fl_ctrl_cell_t;

  // ==========================================================================
  // fl_frx outputs
  // ==========================================================================

  typedef struct packed {
    logic [LinkIdxW-1:0] link;
    logic [MaxCards-1:0] cards;
  } fl_reach_t;

  typedef struct packed {
    card_t  card;
    port_t  port;
    class_t cls;
    count_t demand;
    count_t sent;
    count_t returned;
  } fl_status_t;

  typedef struct packed {
    card_t    card;
    restart_e code;
  } fl_restart_t;

  typedef struct packed {
    logic      valid;
    logic      err;
    word_idx_t offset;
    len_t      len;
  } fl_rec_start_t;

  typedef struct packed {
    logic [PayloadBits-1:0]           payload;
    fl_rec_start_t [MaxRecStarts-1:0] recs;
    fl_hdr_t                          hdr;
  } fl_rcell_t;

  typedef struct packed {
    card_t  src;
    seq_t   next_seq;
    logic   prev_valid;
    port_t  prev_port;
    class_t prev_cls;
    fcc_t   prev_fcc;
    logic   prev2_valid;
    port_t  prev2_port;
    class_t prev2_cls;
  } fl_seqinfo_t;

  // ==========================================================================
  // Egress bookkeeping toward fl_credit
  // ==========================================================================

  typedef struct packed {
    card_t       src;
    logic [10:0] count;
  } fl_retire_t;

  // received: cumulative cells of the flow retired by reassembly, received
  // or lost, modulo 2^18. spare: words of the retired data cell that carry
  // no record (30 - fill), zero on reports of no received cell.
  typedef struct packed {
    card_t      src;
    port_t      port;
    class_t     cls;
    logic       open;
    logic [5:0] remaining;
    count_t     received;
    word_idx_t  spare;
  } fl_open_t;

  typedef struct packed {
    logic [NumPorts-1:0][EgqPageW:0] port_pages;
    logic [EgqPageW:0]               total_pages;
  } fl_egq_occ_t;

  // ==========================================================================
  // fl_reseq to fl_egq
  // ==========================================================================

  localparam int EgqBatchPkts = 4;
  localparam int EgqPagesW = 6;
  localparam int EgqRefsW = 3;

  // Cell payload written into a buffer page on arrival
  typedef struct packed {
    logic [PayloadBits-1:0] payload;
    port_t                  port;
  } fl_egq_wr_t;

  // One completed packet: its record starts at word `word` of `page`, and
  // `next` is its second page when it has one
  typedef struct packed {
    egq_page_t            page;
    egq_page_t            next;
    word_idx_t            word;
    len_t                 len;
    logic [EgqPagesW-1:0] pages;
  } fl_egq_pkt_t;

  // One reassembly step of one flow, in flow order
  typedef struct packed {
    card_t                          src;
    port_t                          port;
    class_t                         cls;
    logic                           page_valid;
    egq_page_t                      page;
    logic [EgqRefsW-1:0]            refs;
    logic                           link_valid;
    egq_page_t                      link_prev;
    logic [2:0]                     count;
    fl_egq_pkt_t [EgqBatchPkts-1:0] pkts;
    logic                           discard_valid;
    egq_page_t                      discard_page;
    logic [EgqPagesW-1:0]           discard_pages;
  } fl_egq_ev_t;

  // Cell header fields that reassembly needs, kept per page in fl_reseq
  typedef struct packed {
    port_t                            port;
    class_t                           cls;
    fcc_t                             fcc;
    word_idx_t                        first_off;
    word_idx_t                        fill;
    logic                             prev_valid;
    port_t                            prev_port;
    class_t                           prev_cls;
    fcc_t                             prev_fcc;
    logic                             prev2_valid;
    port_t                            prev2_port;
    class_t                           prev2_cls;
    logic                             void_cell;
    fl_rec_start_t [MaxRecStarts-1:0] recs;
  } fl_reseq_meta_t;

  typedef enum logic [1:0] {
    REL_CELL  = 2'd0,
    REL_HOLE  = 2'd1,
    REL_FREE  = 2'd2,
    REL_CLEAR = 2'd3
  } fl_reseq_rel_e;

  // One sequence number leaving a window, in order per source
  typedef struct packed {
    fl_reseq_rel_e  kind;
    card_t          src;
    egq_page_t      page;
    fl_reseq_meta_t meta;
    logic           name_valid;
    logic           name_second;
    port_t          name_port;
    class_t         name_cls;
    fcc_t           name_fcc;
  } fl_reseq_rel_t;

  // Packet picked for transmission, inside fl_egq
  typedef struct packed {
    card_t       src;
    port_t       port;
    class_t      cls;
    fl_egq_pkt_t pkt;
  } fl_egq_job_t;

  // Peer state from the restart controller in fl_credit
  typedef struct packed {
    logic [MaxCards-1:0] up;
    logic                clear_valid;
    card_t               clear_card;
  } fl_peer_t;

  // ==========================================================================
  // Run-time configuration from fl_csr
  // ==========================================================================

  typedef struct packed {
    logic [NumClasses-1:0][PageW:0] adm_voq_limit;
    logic [NumClasses-1:0][PageW:0] adm_pool_limit;
    logic [PageW:0]                 adm_reserve;
    logic [15:0]                    seal_wait;
    logic [15:0]                    ctrl_wait;
    logic [19:0]                    refresh_interval;
    logic [NumLinks-1:0]            link_mask;
    logic [19:0]                    reach_aging;
    logic [19:0]                    cell_lifetime;
    logic [15:0]                    hole_timeout;
    logic [NumPorts-1:0][23:0]      port_rate;
    logic [5:0]                     credit_margin;
    logic [EgqPageW:0]              egq_port_limit;
    logic [EgqPageW:0]              egq_global_limit;
    logic [EgqPageW:0]              egq_complete_reserve;
    logic [10:0]                    active_flow_limit;
    logic [5:0][15:0]               class_quantum;
    logic [15:0]                    flow_quantum;
    logic [15:0]                    active_quantum;
  } fl_regs_t;

  // ==========================================================================
  // Event pulses toward fl_csr
  // ==========================================================================

  typedef struct packed {
    logic [1:0] packet;
    logic [1:0] malformed;
    logic [1:0] truncated;
  } fl_rx_stat_t;

  typedef struct packed {
    logic [1:0]      admit;
    logic [1:0]      drop;
    logic [1:0][2:0] drop_cls;
    logic [PageW:0]  pages_used;
  } fl_adm_stat_t;

  typedef struct packed {
    logic wr_err;
    logic rd_err;
  } fl_mem_stat_t;

  typedef struct packed {
    logic data_cell;
    logic ctrl_cell;
    logic unreachable_drop;
  } fl_spray_stat_t;

  typedef struct packed {
    logic [NumLinks-1:0] crc_drop;
    logic [NumLinks-1:0] sync_lost;
    logic                entry_drop;
  } fl_frx_stat_t;

  typedef struct packed {
    logic        window_drop;
    logic        timeout_valid;
    card_t       timeout_src;
    logic [10:0] timeout_cells;
    logic [2:0]  packet_discard;
    logic [10:0] held_cells;
  } fl_reseq_stat_t;

  typedef struct packed {
    logic   valid;
    port_t  port;
    class_t cls;
    len_t   bytes;
  } fl_tx_event_t;

  typedef struct packed {
    fl_tx_event_t [1:0] tx;
    logic [EgqPageW:0]  pages_used;
  } fl_egq_stat_t;

  // The restart controller takes down up to eight watched cards and one
  // requesting card in a cycle
  localparam int PeerDownW = 4;

  typedef struct packed {
    logic                 grant;
    port_t                grant_port;
    class_t               grant_cls;
    logic [3:0]           grant_cells;
    logic                 grant_close;
    logic                 refused;
    logic                 restart;
    logic [PeerDownW-1:0] peer_down;
    logic                 ctrl_cell;
  } fl_credit_stat_t;

  // ==========================================================================
  // RAM macros
  // ==========================================================================

  // One-port macros first, then the register files. Areas are the Liberty
  // areas in thousandths of a square micron.
  localparam int RamMacros = 8;
  localparam int RamFirstRegfile = 5;
  localparam int RamMacroDepths[RamMacros] = '{256, 64, 2048, 128, 256, 128, 64, 32};
  localparam int RamMacroWidths[RamMacros] = '{256, 256, 39, 64, 32, 64, 64, 46};
  localparam int RamMacroAreas[RamMacros] = '{
      2751883,
      1517411,
      3353857,
      343985,
      343985,
      275188,
      229324,
      82413
  };

  // Fewest macros that tile the array, then least area, among the one-port
  // macros or the register files no deeper than max_depth. With a limit
  // below every depth of the kind the shallowest macro is taken. The result
  // indexes the tables above. It runs at elaboration only, so coverage does
  // not count it.
  /* verilator coverage_off */
  function automatic int ram_macro_pick(bit regfile, int depth, int width, int max_depth);
    int first;
    int last;
    int shallowest;
    int best;
    int best_tiles;
    longint best_area;
    first      = regfile ? RamFirstRegfile : 0;
    last       = regfile ? RamMacros : RamFirstRegfile;
    shallowest = RamMacroDepths[first];
    for (int m = first; m < last; m++) begin
      if (RamMacroDepths[m] < shallowest) begin
        shallowest = RamMacroDepths[m];
      end
    end

    best       = first;
    best_tiles = 0;
    best_area  = 0;
    for (int m = first; m < last; m++) begin
      int     tiles;
      longint area;
      if (RamMacroDepths[m] <= max_depth || RamMacroDepths[m] == shallowest) begin
        tiles = ((depth + RamMacroDepths[m] - 1) / RamMacroDepths[m]) *
            ((width + RamMacroWidths[m] - 1) / RamMacroWidths[m]);
        area = longint'(tiles) * RamMacroAreas[m];
        if (best_tiles == 0 || tiles < best_tiles || (tiles == best_tiles && area < best_area)) begin
          best       = m;
          best_tiles = tiles;
          best_area  = area;
        end
      end
    end
    return best;
  endfunction
  /* verilator coverage_on */

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Serial-number comparison: a is ahead of b
  function automatic logic seq_after(seq_t a, seq_t b);
    seq_t diff;
    diff = a - b;
    return diff != '0 && !diff[SeqW-1];
  endfunction

  function automatic logic count_after(count_t a, count_t b);
    count_t diff;
    diff = a - b;
    return diff != '0 && !diff[CountW-1];
  endfunction

  function automatic fl_delim_t make_delim(len_t len, logic err);
    fl_delim_t d;
    d.len      = len;
    d.err      = err;
    d.reserved = '0;
    d.check    = DelimCheck ^ {1'b0, err, len};
    return d;
  endfunction

  function automatic logic delim_ok(fl_delim_t d);
    return d.check == (DelimCheck ^ {1'b0, d.err, d.len}) && d.reserved == '0;
  endfunction

  // Words of a record: delimiter plus the packet rounded up to a word
  function automatic logic [10:0] record_words(len_t len);
    return 11'(({1'b0, len} + 15'd7) >> 3) + 11'd1;
  endfunction

endpackage
