// ============================================================================
// tb_fl_adm_spec.sv : specification testbench of the buffer manager
// ============================================================================

module tb_fl_adm_spec;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int ExtPages = CFG.ext_pages;
  localparam int Words = PayloadWords;
  localparam int FreeLag = 8;
  // A seal asked this soon after the VOQ's last commit may still be refused
  localparam int CommitLag = 4;
  // The tail page is padded at the end of a packet once 32 pages have been
  // written since the last page that ended a packet, so of any 72 pages in
  // a row at least one ends a packet
  localparam int PadAfter = 32;
  localparam int PadPages = 72;
  localparam longint WatchdogCycles = 600000;
  // 400 Gb/s at 600 MHz brings 250/3 bytes a cycle, and every packet costs
  // 20 bytes of preamble and gap besides its own
  localparam int LineThirds = 250;
  localparam int LineOverhead = 20;
  localparam int DrainLimit = 30000;

  // ==========================================================================
  // Clock, reset and failure
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  fl_regs_t            regs;
  logic                rx_valid;
  logic                rx_ready;
  fl_rx_beat_t         rx;
  logic          [1:0] wr_req_valid;
  logic          [1:0] wr_req_ready;
  fl_wr_req_t    [1:0] wr_req;
  logic          [1:0] wr_rsp_valid;
  logic          [1:0] wr_rsp_ready;
  fl_wr_rsp_t    [1:0] wr_rsp;
  logic                free_valid;
  logic                free_ready;
  page_t               free_page;
  logic                commit_valid;
  fl_commit_t          commit;
  logic                meta_rd_valid;
  page_t               meta_rd_page;
  fl_page_meta_t       meta_rd_data;
  logic                seal_req_valid;
  logic                seal_req_ready;
  fl_seal_req_t        seal_req;
  logic                seal_rsp_valid;
  fl_seal_rsp_t        seal_rsp;
  fl_adm_stat_t        stat;

  fl_adm #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs          (regs),
      .rx_valid      (rx_valid),
      .rx_ready      (rx_ready),
      .rx            (rx),
      .wr_req_valid  (wr_req_valid),
      .wr_req_ready  (wr_req_ready),
      .wr_req        (wr_req),
      .wr_rsp_valid  (wr_rsp_valid),
      .wr_rsp_ready  (wr_rsp_ready),
      .wr_rsp        (wr_rsp),
      .free_valid    (free_valid),
      .free_ready    (free_ready),
      .free_page     (free_page),
      .commit_valid  (commit_valid),
      .commit        (commit),
      .meta_rd_valid (meta_rd_valid),
      .meta_rd_page  (meta_rd_page),
      .meta_rd_data  (meta_rd_data),
      .seal_req_valid(seal_req_valid),
      .seal_req_ready(seal_req_ready),
      .seal_req      (seal_req),
      .seal_rsp_valid(seal_rsp_valid),
      .seal_rsp      (seal_rsp),
      .stat          (stat)
  );

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned idle_percent = 10;  // no beat offered
  int unsigned pair_percent = 70;  // second segment filled when possible
  int unsigned wr_ready_percent = 100;
  int unsigned wr_err_percent = 0;
  int unsigned rsp_delay_max = 5;
  int unsigned free_ready_percent = 100;
  int unsigned free_delay_max = 10;
  int unsigned read_percent = 60;  // reader takes a page in a cycle
  int unsigned seal_percent = 5;  // reader asks for a seal in a cycle
  int unsigned stale_seal_percent = 0;  // seal of a page already sealed
  bit          reader_on = 1'b1;
  bit          paced = 1'b0;  // packets arrive at the line rate
  bit          buffered = 1'b0;  // the line queues packets while ready is low
  int unsigned paced_len = 64;
  bit          seal_after_wait = 1'b0;  // every partial tail sealed after SEAL_WAIT

  // ==========================================================================
  // Packets
  // ==========================================================================

  typedef struct {
    int     voq;
    int     len;
    bit     err;
    byte    data[];
    longint t_accept;    // start segment taken
    bit     decided;
    bit     admitted;
    int     start_word;
    int     rec_words;
    bit     placed;      // every segment placed
    int     end_word;    // tail words after the record
    int     new_pages;
    bit     padded;      // the tail page is padded after the record
    longint t_commit;
    longint t_end;       // last segment taken
  } packet_t;

  packet_t pkts           [int];
  int      pkt_serial = 0;

  typedef struct {
    int serial;
    int index;
    bit sop;
    bit eop;
    int bytes;
  } seg_t;

  seg_t seg_stim[$];

  function automatic int voq_class(int voq);
    return voq & 7;
  endfunction

  function automatic int new_packet(int voq, int len, bit err = 1'b0);
    packet_t pkt;
    int      segs;
    pkt.voq  = voq;
    pkt.len  = len;
    pkt.err  = err;
    pkt.data = new[len];
    foreach (pkt.data[i]) pkt.data[i] = byte'($urandom);
    pkt.t_commit = -1;
    pkts[pkt_serial] = pkt;
    segs = ceil_div(len, SegBytes);
    for (int k = 0; k < segs; k++)
    seg_stim.push_back('{serial: pkt_serial, index: k, sop: k == 0, eop: k == segs - 1,
                       bytes: k == segs - 1 ? len - SegBytes * (segs - 1) : SegBytes});
    return pkt_serial++;
  endfunction

  function automatic int random_len();
    case (pick(
        0, 9
    ))
      0, 1, 2: return 64;
      3: return pick(65, 128);
      4: return pick(129, 600);
      5: return pick(600, 2000);
      6: return 257;
      7: return pick(64, 300);
      8: return chance(20) ? 9216 : pick(2000, 9216);
      default: return pick(64, 1500);
    endcase
  endfunction

  // ==========================================================================
  // Line stream drive
  // ==========================================================================

  seg_t beat_segs[$];
  bit beat_held = 1'b0;
  bit offered[int];
  int rx_starts = 0;

  function automatic fl_rx_seg_t make_seg(seg_t s);
    fl_rx_seg_t seg;
    packet_t    pkt;
    pkt = pkts[s.serial];
    for (int i = 0; i < SegBytes / 4; i++) seg.data[32*i+:32] = $urandom;
    for (int i = 0; i < s.bytes; i++) seg.data[8*i+:8] = pkt.data[SegBytes*s.index+i];
    // the user field is defined only at the start
    seg.user  = s.sop ? fl_user_t'({7'(pkt.voq >> 6), 3'(pkt.voq >> 3), 3'(pkt.voq)}) : fl_user_t'($urandom);
    seg.bytes = 7'(s.bytes);
    seg.err = s.eop && pkt.err;
    seg.eop = s.eop;
    seg.sop = s.sop;
    seg.valid = 1'b1;
    return seg;
  endfunction

  int line_thirds = 0;
  int voq_order[$];

  function automatic int next_voq();
    if (voq_order.size() == 0) begin
      voq_order = voq_set;
      voq_order.shuffle();
    end
    return voq_order.pop_front();
  endfunction

  // Packets due at the line rate. An unbuffered line waits while its beat is
  // held and loses that time, a buffered one keeps its schedule and catches up.
  function automatic void line_arrive();
    int cost = 3 * (int'(paced_len) + LineOverhead);
    line_thirds += LineThirds;
    if (buffered) begin
      while (line_thirds >= cost) begin
        void'(new_packet(next_voq(), paced_len));
        line_thirds -= cost;
      end
    end else begin
      if (line_thirds >= cost && seg_stim.size() == 0 && !beat_held) begin
        void'(new_packet(next_voq(), paced_len));
        line_thirds -= cost;
      end
      if (line_thirds > cost) line_thirds = cost;
    end
  endfunction

  task automatic drive_rx();
    if (paced) line_arrive();
    if (!beat_held) begin
      beat_segs.delete();
      if (seg_stim.size() != 0 && !chance(idle_percent)) begin
        beat_segs.push_back(seg_stim.pop_front());
        if (seg_stim.size() != 0 && chance(pair_percent)) beat_segs.push_back(seg_stim.pop_front());
      end
      beat_held = beat_segs.size() != 0;
      foreach (beat_segs[i]) offered[beat_segs[i].serial] = 1'b1;
      rx = '0;
      foreach (beat_segs[i]) rx.seg[i] = make_seg(beat_segs[i]);
      for (int i = beat_segs.size(); i < 2; i++) rx.seg[i].data = {16{$urandom}};
    end
    rx_valid = beat_held;
  endtask

  // ==========================================================================
  // Memory model: writes, responses, image
  // ==========================================================================

  typedef struct {
    int          page;
    int          word_lo;
    int          word_hi;
    commit_tag_t tag;
    longint      due;
    bit          last;
    bit          err;
  } write_t;

  logic [2047:0] image[int];
  write_t wr_open[2][$];  // accepted, response not yet given
  bit wr_rsp_q[2];
  int wr_second[2];  // page of an open two-beat burst, or -1
  bit page_err[int];
  int page_done[int];  // words committed in a page
  int writes_seen = 0;
  int write_errors = 0;

  function automatic logic [2047:0] page_image(int page);
    logic [2047:0] value;
    if (!image.exists(page)) begin
      for (int i = 0; i < 64; i++) value[32*i+:32] = $urandom;
      image[page] = value;
    end
    return image[page];
  endfunction

  function automatic void take_write(int port, fl_wr_req_t req);
    logic   [2047:0] value;
    int              page = int'(req.page);
    int              base = 1024 * int'(req.half);
    int              lo = 99;
    int              hi = -1;
    write_t          write;
    if (req.page[0] != 1'(port)) fail($sformatf("write of page %0d on port %0d", page, port));
    if (wr_second[port] >= 0 && (page != wr_second[port] || !req.half))
      fail($sformatf(
           "port %0d: second beat of a burst goes to page %0d half %0d", port, page, req.half));
    if (req.half && req.strb[127:112] != 0)
      fail($sformatf("write to bytes 240 to 255 of page %0d", page));
    value = page_image(page);
    for (int i = 0; i < MemBytes; i++)
    if (req.strb[i]) begin
      int word = (base + 8 * i) / 64;
      value[base+8*i+:8] = req.data[8*i+:8];
      if (word < lo) lo = word;
      if (word > hi) hi = word;
      if (page_done.exists(page) && word < page_done[page])
        fail($sformatf(
             "write to word %0d of page %0d, which is committed up to word %0d",
             word,
             page,
             page_done[page]
             ));
    end
    image[page]   = value;
    write.page    = page;
    write.word_lo = lo;
    write.word_hi = hi;
    write.tag     = req.tag;
    write.last    = req.last;
    write.due     = cycle + pick(1, rsp_delay_max);
    write.err     = req.last && chance(wr_err_percent);
    wr_open[port].push_back(write);
    wr_second[port] = req.last ? -1 : page;
    writes_seen++;
  endfunction

  function automatic void drive_wr_rsp(int port);
    while (wr_open[port].size() != 0 && !wr_open[port][0].last && wr_open[port][0].due <= cycle)
    void'(wr_open[port].pop_front());
    wr_rsp_valid[port] = wr_open[port].size() != 0 && wr_open[port][0].last && wr_open[port][0].due <= cycle;
    wr_rsp[port] = 'x;
    if (wr_rsp_valid[port]) begin
      wr_rsp[port].tag  = wr_open[port][0].tag;
      wr_rsp[port].page = page_t'(wr_open[port][0].page);
      wr_rsp[port].err  = wr_open[port][0].err;
    end
    wr_req_ready[port] = chance(wr_ready_percent);
  endfunction

  // ==========================================================================
  // Admission model
  // ==========================================================================

  typedef struct {
    int     serial;
    int     index;
    bit     sop;
    bit     eop;
    int     bytes;
    longint t;
  } taken_seg_t;

  typedef struct {
    bit     admit;
    int     cls;
    longint t;
  } decision_t;

  typedef struct {
    longint t;
    int     voq;
  } free_event_t;

  typedef struct {
    int     voq;
    int     page;
    bit     stale;
    longint t_offer;
    longint t_req;
    longint t_rsp;
    bit     answered;
    bit     ok;
    int     words;
    bit     applied;
  } seal_t;

  taken_seg_t taken[$];
  decision_t decisions[$];
  free_event_t free_log[$];
  int free_ptr = 0;
  seal_t seals[$];
  int seal_answer_ptr = 0;

  int alloc_v[int];
  int freed_v[int];
  int words_v[int];
  bit tail_v[int];
  int alloc_c[8];
  int freed_c[8];
  int alloc_total = 0;
  int freed_total = 0;

  int admitted_order[$];  // serials in admission order
  int commit_match = 0;  // next entry of admitted_order to commit
  int open_serial = -1;  // admitted packet whose segments are being placed
  int voq_admitted[int][$];  // serials per VOQ

  int starts_seen = 0;
  int admits = 0;
  int drops = 0;
  int exact_decisions = 0;
  int free_decisions = 0;
  int offsets_seen[Words];
  int since_boundary[int];
  bit check_padding = 1'b0;
  int pad_count = 0;
  int ends_seen = 0;
  int edge_seen[3][2];

  function automatic int held(int voq);
    return (alloc_v.exists(voq) ? alloc_v[voq] : 0) - (freed_v.exists(voq) ? freed_v[voq] : 0);
  endfunction

  function automatic void take_page(int voq);
    alloc_v[voq] = alloc_v.exists(voq) ? alloc_v[voq] + 1 : 1;
    alloc_c[voq_class(voq)]++;
    alloc_total++;
  endfunction

  function automatic void apply_seal(int index);
    seal_t seal = seals[index];
    if (!tail_v.exists(seal.voq) || !tail_v[seal.voq])
      fail($sformatf("seal of VOQ %0h granted with no tail page", seal.voq));
    if (words_v[seal.voq] == 0)
      fail($sformatf("seal of VOQ %0h granted on an empty page", seal.voq));
    if (seal.words != words_v[seal.voq])
      fail($sformatf(
           "seal of VOQ %0h page %0d froze %0d words, the tail holds %0d",
           seal.voq,
           seal.page,
           seal.words,
           words_v[seal.voq]
           ));
    take_page(seal.voq);
    since_boundary[seal.voq] = 0;
    words_v[seal.voq] = 0;
    seals[index].applied = 1'b1;
  endfunction

  // Last admitted packet of a VOQ before a serial has committed with its
  // tail at the sealed page and word count
  function automatic bit seal_is_before(seal_t seal, int serial);
    int last = -1;
    foreach (voq_admitted[seal.voq][i])
    if (voq_admitted[seal.voq][i] < serial) last = voq_admitted[seal.voq][i];
    if (last < 0) return 1'b0;
    if (pkts[last].t_commit < 0 || pkts[last].t_commit > seal.t_rsp) return 1'b0;
    return commit_tail_page.exists(
        last
    ) && commit_tail_page[last] == seal.page && pkts[last].end_word == seal.words &&
        words_v[seal.voq] == seal.words;
  endfunction

  // Decide one start from the counts, allowing for frees and seals whose
  // order against it is open
  function automatic void decide(int serial, decision_t d);
    packet_t pkt = pkts[serial];
    int      voq = pkt.voq;
    int      cls = voq_class(voq);
    longint  ta = pkt.t_accept;
    int      free_v_cert;
    int      unc_free_v = 0;
    int      unc_free_c = 0;
    int      unc_free_total = 0;
    int      unc_seal_c = 0;
    int      unc_seal_total = 0;
    int      held_hi;
    int      held_lo;
    int      pool_hi;
    int      pool_lo;
    int      use_hi;
    int      use_lo;
    int      voq_limit = int'(regs.adm_voq_limit[cls]);
    int      pool_limit = int'(regs.adm_pool_limit[cls]);
    int      reserve = int'(regs.adm_reserve);
    bit      yes;
    bit      no;

    // frees long before the start are counted
    while (free_ptr < free_log.size() && free_log[free_ptr].t < ta - FreeLag) begin
      int v = free_log[free_ptr].voq;
      freed_v[v] = freed_v.exists(v) ? freed_v[v] + 1 : 1;
      freed_c[voq_class(v)]++;
      freed_total++;
      free_ptr++;
    end
    for (int i = free_ptr; i < free_log.size() && free_log[i].t <= d.t; i++) begin
      if (free_log[i].voq == voq) unc_free_v++;
      if (voq_class(free_log[i].voq) == cls) unc_free_c++;
      unc_free_total++;
    end

    // seals answered before the start are counted, the others are open
    for (int i = 0; i < seals.size(); i++) begin
      if (!seals[i].answered || !seals[i].ok || seals[i].applied || seals[i].stale) continue;
      if (seals[i].t_rsp < ta) apply_seal(i);
      else if (seals[i].t_req <= d.t) begin
        if (seals[i].voq == voq) begin
          if (seal_is_before(seals[i], serial)) apply_seal(i);
        end else begin
          if (voq_class(seals[i].voq) == cls) unc_seal_c++;
          unc_seal_total++;
        end
      end
    end

    held_hi = held(voq);
    held_lo = held_hi - unc_free_v;
    pool_hi = alloc_c[cls] - freed_c[cls] + unc_seal_c;
    pool_lo = alloc_c[cls] - freed_c[cls] - unc_free_c;
    use_hi = alloc_total - freed_total + unc_seal_total;
    use_lo = alloc_total - freed_total - unc_free_total;
    yes = held_hi < voq_limit && pool_hi < pool_limit && ExtPages - use_hi > reserve;
    no = held_lo >= voq_limit || pool_lo >= pool_limit || ExtPages - use_lo <= reserve;
    if (yes && d.admit == 0 || no && d.admit == 1)
      fail($sformatf(
           "packet %0d to VOQ %0h %s, expected %s: VOQ holds %0d of %0d, class %0d holds %0d of %0d, %0d pages free for a reserve of %0d",
           serial,
           voq,
           d.admit ? "admitted" : "dropped",
           d.admit ? "a drop" : "admission",
           held_hi,
           voq_limit,
           cls,
           pool_hi,
           pool_limit,
           ExtPages - use_hi,
           reserve
           ));
    if (yes || no) exact_decisions++;
    else free_decisions++;

    // decisions right at each limit, with the counts exact
    if (held_lo == held_hi && pool_lo == pool_hi && use_lo == use_hi) begin
      if (held_hi == voq_limit - 1 && d.admit) edge_seen[0][0]++;
      if (held_hi == voq_limit && !d.admit) edge_seen[0][1]++;
      if (pool_hi == pool_limit - 1 && d.admit) edge_seen[1][0]++;
      if (pool_hi == pool_limit && !d.admit) edge_seen[1][1]++;
      if (ExtPages - use_hi == reserve + 1 && d.admit) edge_seen[2][0]++;
      if (ExtPages - use_hi == reserve && !d.admit) edge_seen[2][1]++;
    end
    if (!d.admit && d.cls != cls)
      fail($sformatf("drop of packet %0d counted in class %0d, not %0d", serial, d.cls, cls));

    pkts[serial].decided  = 1'b1;
    pkts[serial].admitted = d.admit;
    if (d.admit) begin
      admits++;
      if (!tail_v.exists(voq) || !tail_v[voq]) begin
        take_page(voq);
        tail_v[voq]  = 1'b1;
        words_v[voq] = 0;
      end
      pkts[serial].start_word = words_v[voq];
      pkts[serial].rec_words  = int'(record_words(len_t'(pkt.len)));
      offsets_seen[words_v[voq]]++;
      admitted_order.push_back(serial);
      voq_admitted[voq].push_back(serial);
      open_serial = serial;
    end else drops++;
  endfunction

  function automatic void place_words(int voq, int count, bit ends);
    for (int i = 0; i < count; i++) begin
      words_v[voq]++;
      if (words_v[voq] == Words) begin
        take_page(voq);
        words_v[voq] = 0;
        // pages written since the last one that ended at a packet boundary
        if (ends && i == count - 1) since_boundary[voq] = 0;
        else since_boundary[voq] = since_boundary.exists(voq) ? since_boundary[voq] + 1 : 1;
        if (check_padding && since_boundary[voq] >= PadPages)
          fail($sformatf(
               "VOQ %0h wrote %0d pages without a page that ends at a packet boundary",
               voq,
               since_boundary[voq]
               ));
      end
    end
  endfunction

  // Walk the taken segments in stream order as far as the decisions allow
  function automatic void run_model();
    while (taken.size() != 0) begin
      taken_seg_t s = taken[0];
      check_commits();
      if (s.sop) begin
        decision_t d;
        if (decisions.size() == 0) return;
        d = decisions[0];
        for (int i = seal_answer_ptr; i < seals.size(); i++)
        if (seals[i].t_req <= d.t && !seals[i].answered) return;
        void'(decisions.pop_front());
        pkts[s.serial].t_accept = s.t;
        starts_seen++;
        decide(s.serial, d);
      end
      if (s.eop) pkts[s.serial].t_end = s.t;
      if (pkts[s.serial].admitted) begin
        int voq = pkts[s.serial].voq;
        int count = ceil_div(s.bytes, 8) + (s.sop ? 1 : 0);
        int total;
        place_words(voq, count, s.eop);
        if (s.eop) begin
          packet_t pkt = pkts[s.serial];
          total = pkt.start_word + pkt.rec_words;
          pkts[s.serial].end_word  = (total - 1) % Words + 1;
          pkts[s.serial].new_pages = ceil_div(total, Words) - (pkt.start_word > 0 ? 1 : 0);
          pkts[s.serial].placed    = 1'b1;
          // a long run without a page that ends a packet is cut here
          if (words_v[voq] != 0 && since_boundary.exists(voq) && since_boundary[voq] >= PadAfter) begin
            pkts[s.serial].padded = 1'b1;
            take_page(voq);
            words_v[voq] = 0;
            since_boundary[voq] = 0;
            pad_count++;
          end
          open_serial = -1;
        end
      end
      void'(taken.pop_front());
    end
    // seals answered with nothing left to decide precede every later start
    for (int i = 0; i < seals.size(); i++)
    if (seals[i].answered && seals[i].ok && !seals[i].applied && !seals[i].stale && open_serial < 0 &&
          decisions.size() == 0)
      apply_seal(i);
  endfunction

  // ==========================================================================
  // Commits
  // ==========================================================================

  fl_commit_t commits_seen        [$];
  longint     commit_times        [$];
  int         commit_tail_page    [int];  // by serial
  int         commits_checked = 0;
  int         owner               [int];  // page to VOQ

  function automatic void own(int page, int voq, string what);
    if (owner.exists(page) && owner[page] != voq)
      fail($sformatf(
           "%s: page %0d given to VOQ %0h while VOQ %0h holds it", what, page, voq, owner[page]));
    owner[page] = voq;
  endfunction

  function automatic void check_commits();
    while (commits_seen.size() != 0 && commit_match < admitted_order.size() &&
           pkts[admitted_order[commit_match]].placed) begin
      fl_commit_t c = commits_seen.pop_front();
      longint     t = commit_times.pop_front();
      int         serial = admitted_order[commit_match++];
      packet_t    pkt = pkts[serial];
      int         first = int'(c.first_page);
      if (int'(c.voq) != pkt.voq)
        fail($sformatf("commit for VOQ %0h, expected packet %0d of VOQ %0h", c.voq, serial, pkt.voq
             ));
      // a padded tail page may be committed as full
      if (int'(c.tail_words) != pkt.end_word && !(pkt.padded && int'(c.tail_words) == Words) ||
          int'(c.new_pages) != pkt.new_pages)
        fail($sformatf(
             "commit of packet %0d (VOQ %0h, %0d bytes from word %0d): tail_words %0d new_pages %0d, expected %0d and %0d",
             serial,
             pkt.voq,
             pkt.len,
             pkt.start_word,
             c.tail_words,
             c.new_pages,
             pkt.end_word,
             pkt.new_pages
             ));
      if (trace)
        $display(
            "%0d commit of packet %0d VOQ %0h: pages %0d to %0d, tail words %0d, new pages %0d",
            t,
            serial,
            pkt.voq,
            c.first_page,
            c.tail_page,
            c.tail_words,
            c.new_pages
        );
      if (pkt.start_word + pkt.rec_words <= Words && c.first_page != c.tail_page)
        fail($sformatf("commit of packet %0d: a record within one page ends on another page", serial
             ));
      if (pkt.start_word + pkt.rec_words > Words && c.first_page == c.tail_page)
        fail($sformatf(
             "commit of packet %0d: a record that crosses a page ends on its first page", serial));
      if (pkt.start_word > 0) begin
        int prev = -1;
        foreach (voq_admitted[pkt.voq][i])
        if (voq_admitted[pkt.voq][i] < serial) prev = voq_admitted[pkt.voq][i];
        if (prev >= 0 && commit_tail_page.exists(prev) && commit_tail_page[prev] != first)
          fail($sformatf(
               "commit of packet %0d starts on page %0d, the tail page is %0d",
               serial,
               first,
               commit_tail_page[prev]
               ));
      end
      own(first, pkt.voq, "commit");
      own(int'(c.tail_page), pkt.voq, "commit");
      for (int p = 0; p < 2; p++)
      foreach (wr_open[p][i])
      if (wr_open[p][i].page == first && wr_open[p][i].word_hi >= pkt.start_word &&
              wr_open[p][i].word_lo <= (first == int'(c.tail_page) ? int'(c.tail_words) - 1 : Words - 1) ||
              wr_open[p][i].page == int'(c.tail_page) && first != int'(c.tail_page) &&
              wr_open[p][i].word_lo < int'(c.tail_words))
        fail($sformatf(
             "commit of packet %0d before the write to page %0d was answered",
             serial,
             wr_open[p][i].page
             ));
      page_done[first] = first == int'(c.tail_page) ? int'(c.tail_words) : Words;
      page_done[int'(c.tail_page)] = int'(c.tail_words);
      commit_tail_page[serial] = int'(c.tail_page);
      if (pkt.padded) padded[int'(c.tail_page)] = pkt.end_word;
      pkts[serial].t_commit = t;
      commits_checked++;
      note_commit(c, t);
    end
    if (commits_seen.size() != 0 && commit_match >= admitted_order.size() && taken.size() == 0 && decisions.size() == 0)
      fail($sformatf("commit for VOQ %0h with no admitted packet left", commits_seen[0].voq));
  endfunction

  // ==========================================================================
  // Reader: walks committed pages per VOQ, checks metadata and records
  // ==========================================================================

  typedef struct {
    int queued;
    bit head_known;
    int head;
    int tail_page;
    int tail_words;
    bit busy;
    bit seal_open;
    // record parser
    int rec_index;   // entry of voq_admitted being parsed
    int rec_word;    // word of the record, 0 is the delimiter
  } reader_t;

  typedef struct {
    int     voq;
    int     page;
    bit     was_tail;
    longint due;
  } meta_read_t;

  typedef struct {
    int     page;
    longint due;
  } free_t;

  reader_t    rd                  [int];
  int         voqs_active         [$];
  int         sealed              [int];  // page to frozen words
  int         padded              [int];  // page to words before the padding
  longint     sealed_at           [int];
  meta_read_t meta_pipe           [$];
  free_t      free_q              [$];
  seal_t      seal_stim           [$];
  int         pages_read = 0;
  int         records_read = 0;
  int         seal_oks = 0;
  int         bad_refusals = 0;
  string      bad_refusal_text;
  longint     max_refusal_gap = 0;
  longint     wait_from           [int];  // VOQ to its last commit or refusal
  int         seal_refusals = 0;

  function automatic void note_commit(fl_commit_t c, longint t);
    int voq = int'(c.voq);
    if (!rd.exists(voq)) begin
      rd[voq] = '{default: 0};
      voqs_active.push_back(voq);
    end
    if (rd[voq].queued == 0) begin
      rd[voq].head       = int'(c.first_page);
      rd[voq].head_known = 1'b1;
    end
    rd[voq].queued += int'(c.new_pages);
    rd[voq].tail_page  = int'(c.tail_page);
    rd[voq].tail_words = int'(c.tail_words);
    wait_from[voq]     = t;
    if (sealed.exists(int'(c.first_page)) && sealed_at[int'(c.first_page)] < t)
      fail($sformatf("commit for VOQ %0h lands in sealed page %0d", voq, c.first_page));
  endfunction

  function automatic bit sendable(int voq);
    reader_t r = rd[voq];
    if (r.queued == 0 || !r.head_known || r.busy) return 1'b0;
    return r.head != r.tail_page || r.tail_words == Words || sealed.exists(r.head) ||
        padded.exists(r.head);
  endfunction

  // One page of records: delimiters, packet bytes and zero padding
  function automatic void parse_page(int voq, int page, int fill, int first_off);
    logic [2047:0] value = page_image(page);
    int            found = NoRecord;
    for (int w = 0; w < fill; w++) begin
      logic    [63:0] word = value[64*w+:64];
      int             serial;
      packet_t        pkt;
      if (rd[voq].rec_index >= voq_admitted[voq].size())
        fail($sformatf("VOQ %0h page %0d word %0d: data past the last admitted packet", voq, page, w
             ));
      serial = voq_admitted[voq][rd[voq].rec_index];
      pkt    = pkts[serial];
      if (rd[voq].rec_word == 0) begin
        fl_delim_t expect_delim = make_delim(len_t'(pkt.len), pkt.err);
        if (found == NoRecord) found = w;
        if (word != expect_delim)
          fail($sformatf(
               "VOQ %0h page %0d word %0d: delimiter %016h, expected %016h for packet %0d",
               voq,
               page,
               w,
               word,
               expect_delim,
               serial
               ));
      end else begin
        for (int b = 0; b < 8; b++) begin
          int  index = 8 * (rd[voq].rec_word - 1) + b;
          byte expect_byte = index < pkt.len ? pkt.data[index] : 8'h00;
          if (word[8*b+:8] != expect_byte)
            fail($sformatf(
                 "VOQ %0h page %0d word %0d: packet %0d byte %0d is %02h, expected %02h",
                 voq,
                 page,
                 w,
                 serial,
                 index,
                 word[8*b+:8],
                 expect_byte
                 ));
        end
      end
      rd[voq].rec_word++;
      if (rd[voq].rec_word == pkt.rec_words) begin
        rd[voq].rec_word = 0;
        rd[voq].rec_index++;
        records_read++;
      end
    end
    if (first_off != found)
      fail($sformatf(
           "VOQ %0h page %0d: first_off %0d, the first delimiter is at %0d",
           voq,
           page,
           first_off,
           found
           ));
  endfunction

  function automatic void reader_issue();
    int candidates[$];
    meta_rd_valid = 1'b0;
    meta_rd_page  = 'x;
    if (!reader_on || !chance(read_percent)) return;
    foreach (voqs_active[i]) if (sendable(voqs_active[i])) candidates.push_back(voqs_active[i]);
    if (candidates.size() == 0) return;
    begin
      int voq = candidates[pick(0, candidates.size()-1)];
      meta_rd_valid = 1'b1;
      meta_rd_page  = page_t'(rd[voq].head);
      meta_pipe.push_back('{voq: voq, page: rd[voq].head,
                          was_tail: rd[voq].head == rd[voq].tail_page, due: cycle + 2});
      rd[voq].busy = 1'b1;
      rd[voq].queued--;
      rd[voq].head_known = 1'b0;
    end
  endfunction

  function automatic void reader_take();
    while (meta_pipe.size() != 0 && meta_pipe[0].due == cycle) begin
      meta_read_t    m = meta_pipe.pop_front();
      fl_page_meta_t meta = meta_rd_data;
      int            fill = sealed.exists(m.page) ? sealed[m.page] :
          padded.exists(m.page) ? padded[m.page] : Words;
      bit            err_expect = page_err.exists(m.page) && page_err[m.page];
      if (int'(meta.fill) != fill)
        fail($sformatf("page %0d of VOQ %0h: fill %0d, expected %0d", m.page, m.voq, meta.fill, fill
             ));
      if (meta.err != err_expect)
        fail($sformatf(
             "page %0d of VOQ %0h: err %0b, expected %0b", m.page, m.voq, meta.err, err_expect));
      parse_page(m.voq, m.page, fill, int'(meta.first_off));
      // the page ends a packet when its last record ends in it
      if (meta.ends_packet != (rd[m.voq].rec_word == 0))
        fail($sformatf(
             "page %0d of VOQ %0h (fill %0d, sealed %0b, padded %0b): ends_packet %0b, its last record %s",
             m.page,
             m.voq,
             fill,
             sealed.exists(m.page),
             padded.exists(m.page),
             meta.ends_packet,
             rd[m.voq].rec_word == 0 ? "ends in it" : "goes on"
             ));
      if (meta.ends_packet) ends_seen++;
      if (!m.was_tail) begin
        if (int'(meta.next) == m.page) fail($sformatf("page %0d links to itself", m.page));
        own(int'(meta.next), m.voq, "link");
        rd[m.voq].head       = int'(meta.next);
        rd[m.voq].head_known = 1'b1;
      end
      rd[m.voq].busy = 1'b0;
      free_q.push_back('{page: m.page, due: cycle + pick(1, free_delay_max)});
      pages_read++;
    end
  endfunction

  function automatic void reader_seal();
    if (!reader_on || seal_stim.size() != 0) return;
    voqs_active.shuffle();
    foreach (voqs_active[i]) begin
      int      voq = voqs_active[i];
      reader_t r = rd[voq];
      if (r.seal_open || r.busy || !r.head_known || r.queued != 1 || r.head != r.tail_page)
        continue;
      if (r.tail_words == Words || sealed.exists(r.head) || padded.exists(r.head)) continue;
      if (!chance(seal_percent)) continue;
      seal_stim.push_back('{voq: voq, page: r.tail_page, stale: 1'b0, default: 0});
      rd[voq].seal_open = 1'b1;
      break;
    end
    // a page already sealed and not yet read must be refused
    if (chance(stale_seal_percent) && sealed.num() != 0) begin
      int page;
      void'(sealed.first(page));
      if (owner.exists(page))
        seal_stim.push_back('{voq: owner[page], page: page, stale: 1'b1, default: 0});
    end
  endfunction

  // Seal every partial tail page that the reader has reached once it has
  // waited SEAL_WAIT cycles since its last commit or refusal, as the dequeue
  // does for VOQs that hold credit
  function automatic void reader_seal_wait();
    if (!reader_on) return;
    foreach (voqs_active[i]) begin
      int      voq = voqs_active[i];
      reader_t r = rd[voq];
      if (r.seal_open || r.busy || !r.head_known || r.queued != 1 || r.head != r.tail_page)
        continue;
      if (r.tail_words == Words || sealed.exists(r.head) || padded.exists(r.head)) continue;
      if (cycle - wait_from[voq] < longint'(regs.seal_wait)) continue;
      seal_stim.push_back('{voq: voq, page: r.tail_page, stale: 1'b0, default: 0});
      rd[voq].seal_open = 1'b1;
    end
  endfunction

  function automatic void take_seal_rsp();
    seal_t seal;
    if (seal_answer_ptr >= seals.size()) fail("seal response with no request");
    seal = seals[seal_answer_ptr];
    if (int'(seal_rsp.voq) != seal.voq || int'(seal_rsp.page) != seal.page)
      fail($sformatf(
           "seal response for VOQ %0h page %0d, expected VOQ %0h page %0d",
           seal_rsp.voq,
           seal_rsp.page,
           seal.voq,
           seal.page
           ));
    seals[seal_answer_ptr].answered = 1'b1;
    seals[seal_answer_ptr].t_rsp    = cycle;
    seals[seal_answer_ptr].ok       = seal_rsp.ok;
    seals[seal_answer_ptr].words    = int'(seal_rsp.words);
    seal_answer_ptr++;
    if (seal.stale) begin
      if (seal_rsp.ok) fail($sformatf("second seal of page %0d granted", seal.page));
      return;
    end
    rd[seal.voq].seal_open = 1'b0;
    if (seal_rsp.ok) begin
      if (seal_rsp.words == 0 || int'(seal_rsp.words) >= Words)
        fail($sformatf("seal of page %0d granted with %0d words", seal.page, seal_rsp.words));
      sealed[seal.page] = int'(seal_rsp.words);
      sealed_at[seal.page] = cycle;
      seal_oks++;
    end else begin
      seal_refusals++;
      wait_from[seal.voq] = cycle;
    end
  endfunction

  // A refusal needs a packet of the VOQ admitted and not committed while the
  // request was handled
  function automatic void check_refusals();
    foreach (seals[i]) begin
      bit     busy = 1'b0;
      longint last_commit = -1;
      if (!seals[i].answered || seals[i].ok || seals[i].stale || seals[i].applied) continue;
      foreach (voq_admitted[seals[i].voq][k]) begin
        packet_t pkt = pkts[voq_admitted[seals[i].voq][k]];
        if (pkt.t_accept <= seals[i].t_rsp && (pkt.t_commit < 0 || pkt.t_commit >= seals[i].t_offer - CommitLag))
          busy = 1'b1;
        if (pkt.t_commit >= 0 && pkt.t_commit < seals[i].t_offer && pkt.t_commit > last_commit)
          last_commit = pkt.t_commit;
      end
      if (!busy) begin
        if (trace) begin
          $display("refused seal of VOQ %0h page %0d asked %0d answered %0d", seals[i].voq,
                   seals[i].page, seals[i].t_req, seals[i].t_rsp);
          foreach (pkts[k])
          if (pkts[k].voq == seals[i].voq && pkts[k].decided && pkts[k].t_accept > seals[i].t_req - 300 &&
                pkts[k].t_accept < seals[i].t_rsp + 100)
            $display(
                "  packet %0d taken %0d to %0d admitted %0b committed %0d, words %0d to %0d",
                k,
                pkts[k].t_accept,
                pkts[k].t_end,
                pkts[k].admitted,
                pkts[k].t_commit,
                pkts[k].start_word,
                pkts[k].end_word
            );
          foreach (seals[j])
          if (seals[j].voq == seals[i].voq && seals[j].t_req > seals[i].t_req - 300 && seals[j].t_req < seals[i].t_rsp + 100)
            $display(
                "  seal page %0d asked %0d answered %0d ok %0b words %0d",
                seals[j].page,
                seals[j].t_req,
                seals[j].t_rsp,
                seals[j].ok,
                seals[j].words
            );
        end
        bad_refusals++;
        if (bad_refusals == 1)
          bad_refusal_text = $sformatf(
              "seal of VOQ %0h page %0d asked at cycle %0d, %0d cycles after its last commit, refused at cycle %0d",
              seals[i].voq,
              seals[i].page,
              seals[i].t_offer,
              seals[i].t_offer - last_commit,
              seals[i].t_rsp
          );
        if (seals[i].t_offer - last_commit > max_refusal_gap)
          max_refusal_gap = seals[i].t_offer - last_commit;
      end
      seals[i].applied = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Drive and sample
  // ==========================================================================

  bit seal_held = 1'b0;
  bit free_held = 1'b0;

  task automatic drive();
    // sources share the reset, so they offer nothing while it is low
    if (!rst_n) begin
      rx_valid       = 1'b0;
      wr_rsp_valid   = '0;
      wr_req_ready   = '1;
      free_valid     = 1'b0;
      seal_req_valid = 1'b0;
      meta_rd_valid  = 1'b0;
      return;
    end
    drive_rx();
    for (int p = 0; p < 2; p++) drive_wr_rsp(p);

    // pages back from the reader
    if (!free_held && free_q.size() != 0 && free_q[0].due <= cycle) free_held = 1'b1;
    free_valid = free_held;
    free_page  = free_held ? page_t'(free_q[0].page) : 'x;

    // seals
    if (seal_after_wait) reader_seal_wait();
    else reader_seal();
    if (!seal_held && seal_stim.size() != 0) begin
      seal_held = 1'b1;
      seal_stim[0].t_offer = cycle;
    end
    seal_req_valid = seal_held;
    seal_req       = 'x;
    if (seal_held) begin
      seal_req.voq  = fl_voq_t'(seal_stim[0].voq);
      seal_req.page = page_t'(seal_stim[0].page);
    end
    reader_issue();
  endtask

  int cycles_out_of_reset = 0;
  int ready_low = 0;
  bit trace = 1'b0;

  task automatic sample ();
    cycles_out_of_reset = rst_n ? cycles_out_of_reset + 1 : 0;
    if (!rst_n) begin
      if (rx_ready || wr_req_valid != 0 || wr_rsp_ready != 0 || free_ready || commit_valid || seal_req_ready ||
          seal_rsp_valid)
        fail("a port is active while rst_n is low");
      return;
    end

    // line beats
    if (!rx_ready) ready_low++;
    if (rx_valid && rx_ready) begin
      foreach (beat_segs[i]) if (beat_segs[i].sop) rx_starts++;
      foreach (beat_segs[i])
      taken.push_back('{serial: beat_segs[i].serial, index: beat_segs[i].index,
                      sop: beat_segs[i].sop, eop: beat_segs[i].eop, bytes: beat_segs[i].bytes,
                      t: cycle});
      beat_held = 1'b0;
    end

    // decisions in lane order
    for (int l = 0; l < 2; l++) begin
      if (stat.admit[l] && stat.drop[l])
        fail($sformatf("lane %0d admits and drops in one cycle", l));
      if (stat.admit[l] || stat.drop[l])
        decisions.push_back('{admit: stat.admit[l], cls: int'(stat.drop_cls[l]), t: cycle});
    end

    // writes and responses
    for (int p = 0; p < 2; p++) begin
      if (wr_req_valid[p] && wr_req_ready[p]) take_write(p, wr_req[p]);
      if (wr_rsp_valid[p] && wr_rsp_ready[p]) begin
        write_t write = wr_open[p].pop_front();
        if (write.err) begin
          page_err[write.page] = 1'b1;
          write_errors++;
        end
      end
    end

    // commits
    if (commit_valid) begin
      commits_seen.push_back(commit);
      commit_times.push_back(cycle);
    end

    // seals
    if (seal_req_valid && seal_req_ready) begin
      seal_t seal = seal_stim.pop_front();
      seal.t_req = cycle;
      if (trace)
        $display(
            "%0d seal of VOQ %0h page %0d: %0d commits unmatched, %0d segments and %0d decisions waiting",
            cycle,
            seal.voq,
            seal.page,
            commits_seen.size(),
            taken.size(),
            decisions.size()
        );
      seals.push_back(seal);
      seal_held = 1'b0;
    end
    if (seal_rsp_valid) take_seal_rsp();

    // frees
    if (free_valid && free_ready) begin
      free_t f = free_q.pop_front();
      if (!owner.exists(f.page)) fail($sformatf("returned page %0d has no owner", f.page));
      free_log.push_back('{t: cycle, voq: owner[f.page]});
      owner.delete(f.page);
      page_err.delete(f.page);
      page_done.delete(f.page);
      sealed.delete(f.page);
      sealed_at.delete(f.page);
      padded.delete(f.page);
      free_held = 1'b0;
    end

    reader_take();
    check_commits();
    run_model();
    check_commits();
  endtask

  initial begin
    rx_valid       = 1'b0;
    wr_rsp_valid   = '0;
    free_valid     = 1'b0;
    seal_req_valid = 1'b0;
    meta_rd_valid  = 1'b0;
    wr_second      = '{-1, -1};
    forever begin
      @(negedge clk);
      drive();
      #1;
      sample ();
    end
  end

  // ==========================================================================
  // Reset, registers and drain
  // ==========================================================================

  task automatic clear_models();
    seg_t rest[$];
    // packets cut by the reset are dropped from the stimulus
    foreach (seg_stim[i]) if (!offered.exists(seg_stim[i].serial)) rest.push_back(seg_stim[i]);
    seg_stim  = rest;
    beat_held = 1'b0;
    taken.delete();
    decisions.delete();
    free_log.delete();
    free_ptr = 0;
    seals.delete();
    seal_answer_ptr = 0;
    seal_stim.delete();
    seal_held = 1'b0;
    alloc_v.delete();
    freed_v.delete();
    words_v.delete();
    since_boundary.delete();
    tail_v.delete();
    alloc_c = '{default: 0};
    freed_c = '{default: 0};
    alloc_total = 0;
    freed_total = 0;
    admitted_order.delete();
    commit_match = 0;
    open_serial  = -1;
    voq_admitted.delete();
    for (int p = 0; p < 2; p++) begin
      wr_open[p].delete();
      wr_second[p] = -1;
    end
    page_err.delete();
    page_done.delete();
    commits_seen.delete();
    commit_times.delete();
    commit_tail_page.delete();
    owner.delete();
    rd.delete();
    wait_from.delete();
    voqs_active.delete();
    sealed.delete();
    sealed_at.delete();
    padded.delete();
    meta_pipe.delete();
    free_q.delete();
    free_held = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    #2;
    clear_models();
    rst_n = 1'b1;
  endtask

  function automatic void default_regs();
    regs = '0;
    for (int c = 0; c < NumClasses; c++) begin
      regs.adm_voq_limit[c]  = 17'd4096;
      regs.adm_pool_limit[c] = 17'(ExtPages);
    end
    regs.adm_reserve = 17'd80;
    regs.seal_wait   = 16'd32;
  endfunction

  function automatic bit quiet();
    int queued = 0;
    foreach (rd[v]) queued += rd[v].queued;
    return seg_stim.size() == 0 && !beat_held && taken.size() == 0 && commits_seen.size() == 0 &&
        commit_match == admitted_order.size() && queued == 0 && meta_pipe.size() == 0 && free_q.size() == 0 &&
        seal_stim.size() == 0 && seal_answer_ptr == seals.size() && wr_open[0].size() == 0 && wr_open[1].size() == 0;
  endfunction

  // Let every admitted packet commit and be read back, every page return
  task automatic drain(string phase);
    int waited = 0;
    int saved_seal = seal_percent;
    seal_percent = 30;
    reader_on = 1'b1;
    while (!quiet()) begin
      @(negedge clk);
      if (++waited > DrainLimit) begin
        int queued = 0;
        foreach (rd[v]) queued += rd[v].queued;
        fail($sformatf(
             "%s: no quiet state after %0d cycles (%0d segments, %0d taken, %0d commits of %0d, %0d pages queued, %0d seal requests unanswered)",
             phase,
             DrainLimit,
             seg_stim.size(),
             taken.size(),
             commit_match,
             admitted_order.size(),
             queued,
             seal_stim.size() + seals.size() - seal_answer_ptr
             ));
      end
    end
    repeat (8) @(negedge clk);
    seal_percent = saved_seal;
    check_refusals();
    foreach (voq_admitted[v])
      if (rd[v].rec_index != voq_admitted[v].size() || rd[v].rec_word != 0)
        fail(
            $sformatf(
            "%s: VOQ %0h read %0d of %0d records", phase, v, rd[v].rec_index, voq_admitted[v].size()
            ));
    if (int'(stat.pages_used) != alloc_total - free_log.size())
      fail($sformatf(
           "%s: %0d pages in use, expected %0d",
           phase,
           stat.pages_used,
           alloc_total - free_log.size()
           ));
    $display(
        "%s: %0d starts (%0d admitted, %0d dropped, %0d open to timing), %0d commits, %0d pages read, %0d seals (%0d refused) by cycle %0d",
        phase, starts_seen, admits, drops, free_decisions, commits_checked, pages_read, seal_oks,
        seal_refusals, cycle);
  endtask

  // ==========================================================================
  // Traffic
  // ==========================================================================

  int voq_set[$];

  function automatic void choose_voqs(int count, int classes);
    voq_set.delete();
    for (int i = 0; i < count; i++)
    voq_set.push_back({7'(pick(0, 127)), 3'(pick(0, 7)), 3'(pick(0, classes - 1))});
  endfunction

  task automatic traffic(int packets, int max_queue = 64);
    for (int n = 0; n < packets; n++) begin
      while (seg_stim.size() > max_queue) @(negedge clk);
      void'(new_packet(voq_set[pick(0, voq_set.size()-1)], random_len(), chance(3)));
    end
  endtask

  // Packets to one VOQ with the reader stopped, so every count is exact
  task automatic threshold(string phase, int kind, int packets);
    int drops_before = drops;
    int below = edge_seen[kind][0];
    int at = edge_seen[kind][1];
    reader_on = 1'b0;
    // records of at most 30 words take at most one page each, and 64-byte
    // packets put two starts in one beat
    for (int n = 0; n < packets; n++)
      void'(new_packet(voq_set[pick(0, voq_set.size()-1)], chance(50) ? 64 : pick(65, 232)));
    while (seg_stim.size() != 0 || beat_held || taken.size() != 0) @(negedge clk);
    repeat (20) @(negedge clk);
    if (drops == drops_before) fail($sformatf("%s: no packet reached the limit", phase));
    if (edge_seen[kind][0] == below || edge_seen[kind][1] == at)
      fail($sformatf("%s: no exact decision one page below and at the limit", phase));
    drain(phase);
  endtask

  function automatic void choose_cards(int cards);
    bit taken_card[int];
    voq_set.delete();
    while (taken_card.num() < cards) begin
      int card = pick(0, 127);
      if (taken_card.exists(card)) continue;
      taken_card[card] = 1'b1;
      for (int port = 0; port < NumPorts; port++)
      for (int cls = 0; cls < NumClasses; cls++) voq_set.push_back({7'(card), 3'(port), 3'(cls)});
    end
  endfunction

  // Line rate with seals: 64-byte packets one start a beat, or 65-byte
  // packets in both segments of a beat from a buffered line, to every VOQ of
  // three cards, every partial tail sealed SEAL_WAIT after its last packet
  // and the memory always ready
  task automatic line_seals();
    int          cards = 3;
    int          warmup = 3000;
    int          window = 10000;
    int          tolerance = 2;
    bit          no_seals = $test$plusargs("no_seals");
    int          taken_start;
    int          low_start;
    int          seals_start;
    longint      window_start;
    int          taken_count;
    int          low_count;
    int          seals_asked = 0;
    int          seals_answered = 0;
    longint      seal_delay_max = 0;
    int          backlog;
    real         offered;
    real         expected;
    real         rate;
    string       phase;

    paced_len = 64;
    void'($value$plusargs("length=%d", paced_len));
    void'($value$plusargs("cards=%d", cards));
    void'($value$plusargs("warmup=%d", warmup));
    void'($value$plusargs("window=%d", window));
    buffered = $test$plusargs("buffered");
    if (paced_len < 64 || paced_len > 2 * SegBytes)
      fail($sformatf("+length=%0d: a packet must fit in one beat", paced_len));
    phase = $sformatf("%0d-byte packets at the line rate", paced_len);
    if (buffered) phase = {phase, " from a buffered line"};
    if (no_seals) phase = {phase, " without seals"};

    choose_cards(cards);
    idle_percent = 0;
    pair_percent = paced_len > SegBytes ? 100 : 0;
    read_percent = 100;
    seal_percent = 0;
    seal_after_wait = !no_seals;
    repeat (4) @(negedge clk);
    #2;
    rst_n = 1'b1;

    // warm-up, then the window
    paced = 1'b1;
    repeat (warmup) @(negedge clk);
    taken_start = rx_starts;
    low_start = ready_low;
    seals_start = seals.size();
    window_start = cycle;
    repeat (window) @(negedge clk);
    taken_count = rx_starts - taken_start;
    low_count = ready_low - low_start;
    foreach (seals[i])
    if (i >= seals_start && seals[i].t_offer < cycle) begin
      seals_asked++;
      if (seals[i].answered) begin
        seals_answered++;
        if (seals[i].t_rsp - seals[i].t_offer > seal_delay_max)
          seal_delay_max = seals[i].t_rsp - seals[i].t_offer;
      end
    end
    backlog = seg_stim.size() / (pair_percent == 100 ? 2 : 1) + (beat_held ? 1 : 0);
    paced = 1'b0;

    // The line delivers whole packets on an exact schedule, so at the line
    // rate the window falls short of it by at most one packet at each end
    offered = real'(LineThirds) / real'(3 * (paced_len + LineOverhead));
    expected = offered * real'(window);
    rate = real'(taken_count) / real'(window);
    $display(
        "%s: %0d packets taken in %0d cycles from cycle %0d, %.4f a cycle against %.4f offered, ready low on %0d cycles, line backlog %0d",
        phase, taken_count, window, window_start, rate, offered, low_count, backlog);
    $display(
        "%s: %0d seal requests in the window, %0d answered by its end, longest %0d cycles from request to response",
        phase, seals_asked, seals_answered, seal_delay_max);
    // a VOQ sees its next packet about 192 packets later, so most tails are sealed
    if (!no_seals && seals_asked < taken_count / 2)
      fail($sformatf(
           "%s: only %0d seal requests for %0d packets", phase, seals_asked, taken_count));
    if (real'(taken_count) < expected - real'(tolerance))
      fail($sformatf(
           "%s: %.4f packets a cycle taken, below the line rate of %.4f (%0d packets, at least %0d expected)",
           phase,
           rate,
           offered,
           taken_count,
           int'($ceil(expected)) - tolerance
           ));

    // every seal request answered and every page read back
    drain(phase);
    if (seal_answer_ptr != seals.size() || seal_stim.size() != 0)
      fail($sformatf("%s: %0d seal requests unanswered", phase,
                     seal_stim.size() + seals.size() - seal_answer_ptr));
  endtask

  task automatic finish_run();
    $display(
        "%0d packets decided (%0d exactly), %0d records read back, %0d pages ended a packet, %0d padded",
        starts_seen, exact_decisions, records_read, ends_seen, pad_count);
    if (bad_refusals != 0)
      fail($sformatf(
           "%0d seals refused with no packet of the VOQ open, up to %0d cycles after the last commit; first: %s",
           bad_refusals,
           max_refusal_gap,
           bad_refusal_text
           ));
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int start_count;
    longint start_cycle;
    string test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    if ($test$plusargs("trace")) trace = 1'b1;
    if ($test$plusargs("padding")) check_padding = 1'b1;
    default_regs();
    for (int i = 0; i < Words; i++) offsets_seen[i] = 0;
    edge_seen = '{default: 0};

    void'($value$plusargs("test=%s", test_name));
    if (test_name == "line_seals") begin
      line_seals();
      finish_run();
    end else if (test_name != "") fail($sformatf("unknown test %s", test_name));

    // a beat and a seal request in the first cycle after reset
    choose_voqs(4, 8);
    void'(new_packet(voq_set[0], 64));
    void'(new_packet(voq_set[0], 100));
    seal_stim.push_back('{voq: voq_set[1], page: 5, stale: 1'b1, default: 0});
    repeat (4) @(negedge clk);
    #2;
    rst_n = 1'b1;
    drain("first cycle");

    // two starts in one beat to one VOQ, every word offset
    choose_voqs(1, 8);
    pair_percent = 100;
    idle_percent = 0;
    for (int n = 0; n < 200; n++) void'(new_packet(voq_set[0], chance(70) ? 64 : pick(65, 700)));
    drain("one VOQ, paired starts");
    for (int n = 0; n < 300; n++) void'(new_packet(voq_set[0], random_len()));
    drain("one VOQ, mixed sizes");
    foreach (offsets_seen[i])
    if (offsets_seen[i] == 0) fail($sformatf("no record started at word %0d", i));

    // seals racing packet starts
    choose_voqs(3, 3);
    pair_percent = 60;
    idle_percent = 40;
    seal_percent = 40;
    stale_seal_percent = 5;
    for (int n = 0; n < 400; n++) begin
      void'(new_packet(voq_set[pick(0, 2)], chance(60) ? 64 : pick(65, 400)));
      repeat (pick(0, 6)) @(negedge clk);
    end
    drain("seal races");
    stale_seal_percent = 0;
    seal_percent = 5;

    // long page runs: 240-byte and 9,216-byte packets rarely end on a page
    if (check_padding) begin
      int pads_before = pad_count;
      choose_voqs(2, 8);
      for (int n = 0; n < 400; n++) void'(new_packet(voq_set[0], 240));
      for (int n = 0; n < 40; n++) void'(new_packet(voq_set[1], chance(80) ? 9216 : pick(4000, 9216)));
      drain("long page runs");
      if (pad_count == pads_before) fail("long page runs: no tail page was padded");
    end

    // admission at each threshold, reader stopped
    choose_voqs(1, 8);
    regs.adm_voq_limit[voq_class(voq_set[0])] = 17'(pick(2, 12));
    threshold("VOQ limit", 0, 60);
    default_regs();
    choose_voqs(4, 1);
    regs.adm_pool_limit[0] = 17'(pick(5, 30));
    threshold("pool limit", 1, 80);
    default_regs();
    choose_voqs(5, 8);
    regs.adm_reserve = 17'(ExtPages - alloc_total + free_log.size() - pick(10, 40));
    threshold("reserve", 2, 100);
    default_regs();

    // random traffic with tight limits and the reader running
    choose_voqs(12, 4);
    for (int c = 0; c < 4; c++) begin
      regs.adm_voq_limit[c]  = 17'(pick(3, 20));
      regs.adm_pool_limit[c] = 17'(pick(20, 60));
    end
    regs.adm_reserve = 17'(ExtPages - alloc_total + free_log.size() - 100);
    idle_percent = 10;
    traffic(1500);
    drain("random at the limits");
    default_regs();

    // backpressure and write errors
    choose_voqs(16, 8);
    wr_ready_percent = 50;
    free_ready_percent = 40;
    wr_err_percent = 5;
    rsp_delay_max = 30;
    traffic(1500);
    drain("backpressure and errors");
    wr_ready_percent = 100;
    free_ready_percent = 100;
    wr_err_percent = 0;
    rsp_delay_max = 5;

    // 64-byte packets, two starts a beat, memory always ready
    choose_voqs(32, 8);
    pair_percent = 100;
    idle_percent = 0;
    seal_percent = 0;
    for (int n = 0; n < 6000; n++) void'(new_packet(voq_set[n%32], 64));
    repeat (200) @(negedge clk);
    start_count = rx_starts;
    start_cycle = cycle;
    repeat (2000) @(negedge clk);
    begin
      real rate;
      rate = real'(rx_starts - start_count) / real'(cycle - start_cycle);
      $display("64-byte packets: %0d starts in %0d cycles, %.3f a cycle", rx_starts - start_count,
               cycle - start_cycle, rate);
      if (rate < 0.99)
        fail($sformatf("64-byte packets taken at %.3f starts a cycle, below the line rate", rate));
    end
    drain("64-byte rate");
    seal_percent = 5;
    pair_percent = 70;
    idle_percent = 10;

    // reset in mid-traffic, with a beat and a seal waiting for the first cycle
    wr_ready_percent = 70;
    for (int round = 0; round < 3; round++) begin
      choose_voqs(8, 8);
      for (int n = 0; n < 400; n++)
      void'(new_packet(voq_set[pick(0, voq_set.size()-1)], random_len(), chance(3)));
      repeat (pick(100, 1500)) @(negedge clk);
      apply_reset(pick(1, 5));
      void'(new_packet(voq_set[0], 64));
      seal_stim.push_back('{voq: voq_set[1], page: 0, stale: 1'b1, default: 0});
      traffic(200);
      drain($sformatf("reset %0d", round));
    end
    finish_run();
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(rx_valid)
    `FL_DIGEST(rx)
    `FL_DIGEST(wr_req_ready)
    `FL_DIGEST(wr_rsp_valid)
    `FL_DIGEST(wr_rsp)
    `FL_DIGEST(free_valid)
    `FL_DIGEST(free_page)
    `FL_DIGEST(meta_rd_valid)
    `FL_DIGEST(meta_rd_page)
    `FL_DIGEST(seal_req_valid)
    `FL_DIGEST(seal_req)
  end

endmodule
