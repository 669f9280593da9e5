// ============================================================================
// tb_fl_reseq_spec.sv : resequencer and egress queue specification bench
// ============================================================================

module tb_fl_reseq_spec;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Window = CFG.reseq_window;
  localparam longint WatchdogCycles = 600000;

  // Timing bounds of the resequencer and reassembly
  localparam int SpecDeclareSlack = 16;
  localparam int SpecRemoveSlack = 32;
  localparam int CountMask = (1 << CountW) - 1;
  localparam int ModelMargin = 8;

  // The counter pulses are taken one cycle after the event they report
  localparam int ObserveDelay = 1;
  localparam int LateMargin = 40;
  localparam int Jitter = 24;
  localparam int MaxReadyStall = 256;
  localparam int FirstAccessLimit = 8;
  localparam int LenientExtra = 12000;

  // Cell fates in the fabric
  localparam int FateOk = 0;
  localparam int FateLost = 1;
  localparam int FateVoid = 2;
  localparam int FateLate = 3;
  localparam int FateDown = 4;

  // Packet verdicts
  localparam int VerdictPending = 0;
  localparam int VerdictDeliver = 1;
  localparam int VerdictRemove = 2;

  // ==========================================================================
  // Clock, reset, run control
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(negedge clk) begin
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

  // ==========================================================================
  // Design under test: fl_reseq feeding fl_egq
  // ==========================================================================

  fl_regs_t                regs;
  fl_peer_t                peer;
  logic     [MaxCards-1:0] peer_up = '0;
  logic                    clear_valid = 1'b0;
  card_t                   clear_card = '0;

  always_comb begin
    peer             = '0;
    peer.up          = peer_up;
    peer.clear_valid = clear_valid;
    peer.clear_card  = clear_card;
  end
  logic                 rcell_valid = 1'b0;
  logic                 rcell_ready;
  fl_rcell_t            rcell;
  logic                 seqinfo_valid = 1'b0;
  logic                 seqinfo_ready;
  fl_seqinfo_t          seqinfo;
  logic                 retire_valid;
  fl_retire_t           retire;
  logic                 open_valid;
  fl_open_t             open;
  logic                 cw_valid;
  logic                 cw_ready;
  fl_egq_wr_t           cw;
  egq_page_t            cw_page;
  logic                 ev_valid;
  logic                 ev_ready;
  fl_egq_ev_t           ev;
  fl_reseq_stat_t       stat;
  logic                 tx_valid;
  logic                 tx_ready = 1'b0;
  fl_line_beat_t        tx;
  logic           [7:0] tx_port_ready = '1;
  fl_egq_occ_t          occ;
  fl_egq_stat_t         egq_stat;

  fl_reseq #(
      .CFG(CFG)
  ) dut_reseq (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .peer         (peer),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .retire_valid (retire_valid),
      .retire       (retire),
      .open_valid   (open_valid),
      .open         (open),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw           (cw),
      .cw_page      (cw_page),
      .ev_valid     (ev_valid),
      .ev_ready     (ev_ready),
      .ev           (ev),
      .stat         (stat)
  );

  fl_egq #(
      .CFG(CFG)
  ) dut_egq (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs         (regs),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw           (cw),
      .cw_page      (cw_page),
      .ev_valid     (ev_valid),
      .ev_ready     (ev_ready),
      .ev           (ev),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx           (tx),
      .tx_port_ready(tx_port_ready),
      .occ          (occ),
      .stat         (egq_stat)
  );

  // ==========================================================================
  // Model objects
  // ==========================================================================

  class Packet;
    int id;
    int flow;
    int len;
    bit err;
    bit bad_check;
    int cells[$];
    int delim_cell;
    bit complete;
    int verdict;
    bit killed;
    bit received;
    int dut_epoch;
  endclass

  class Cell;
    int        id;
    int        src;
    int        seq;
    int        epoch;
    int        flow;
    fcc_t      fcc;
    fl_rcell_t rc;
    int        fate;
    int        pkts     [$];
    int        open_id;
    int        open_rem;
  endclass

  class Source;
    int     card;
    int     epoch;
    int     next_seq;
    bit     prev_valid;
    port_t  prev_port;
    class_t prev_cls;
    fcc_t   prev_fcc;
    bit     prev2_valid;
    port_t  prev2_port;
    class_t prev2_cls;
    int     exposed;
    int     low;
    int     cell_at[int];
    longint vis[int];
    bit     arrived[int];
    bit     ctrl_named[int];
    bit     ctrl_named2[int];
    int     flows              [$];
    longint retire_base;
    longint dut_retired;
    longint dut_timeouts;
    longint exp_timeouts;
    longint exposed_lost;
    longint passed_deadlines;
    int     deadlines[longint];
  endclass

  class Flow;
    int     idx;
    int     src;
    port_t  port;
    class_t cls;
    Packet  cur;
    int     cur_word;
    fcc_t   fcc;
    Packet  queue          [$];
    bit     v_fresh;
    fcc_t   v_exp;
    bit     v_open;
    int     v_pkt;
    int     v_rem;
    bit     d_open;
    int     d_rem;
    int     exp_events     [$];
    int     dut_events     [$];
    // cells retired by reassembly, received or lost
    int     v_recv;
    int     d_recv;
    bit     recv_seen[int];
    int     dut_recv       [$];
  endclass

  class Item;
    longint      due;
    Cell         dcell;
    bit          dup;
    fl_seqinfo_t info;
    int          src;
    int          epoch;
    int          next_abs;
  endclass

  Packet               packets                         [int];
  Cell                 cells                           [int];
  Source               sources                         [int];
  Flow                 flows                           [$];
  int                  flow_index                      [int];
  Item                 pool                            [$];
  Item                 ctrl_pool                       [$];
  Item                 cur_item;
  Item                 cur_ctrl;

  int                  next_packet_id = 1;
  int                  next_cell_id = 0;
  int                  dut_epoch = 0;
  int                  outstanding = 0;
  int                  hole_timeout;

  // Accounting within one reset epoch of the design
  longint              dut_window_drops = 0;
  longint              exp_window_drops = 0;
  longint              dut_discards = 0;
  longint              view_min = 0;
  int                  rm_deadlines                    [longint];
  longint              rm_passed = 0;
  int                  held_now = 0;
  int                  peak_held = 0;

  // Run statistics
  longint              packets_delivered = 0;
  longint              packets_removed = 0;
  longint              cells_sent = 0;

  // Knobs driven by the test thread
  bit                  lenient = 1'b0;
  int                  force_len_min = 0;
  int                  force_len_max = 0;
  int                  err_permille = 20;
  int                  cut_permille = 120;
  int                  reset_request = 0;
  int                  reset_left = 0;
  bit                  model_reset_pending = 1'b0;
  bit                  reset_model_done = 1'b0;
  longint              first_access_cycle = -1;
  Item                 first_access_item;
  int                  ready_stall = 0;
  bit                  ready_in_reset_seen = 1'b0;
  bit                  strict_reset = 1'b0;
  bit                  trace = 1'b0;
  int                  clear_gap = 200;
  int                  late_count = 0;
  string               late_first;
  int                  DeclareSlack = SpecDeclareSlack;
  bit                  remove_unnamed = 1'b1;
  string               test_name = "";
  int                  RemoveSlack = SpecRemoveSlack;

  // Transmit monitor
  byte                 tx_bytes                        [$];
  bit                  tx_in_packet = 1'b0;
  fl_user_t            tx_user;
  logic                tx_hold_valid = 1'b0;
  fl_line_beat_t       tx_hold;
  logic          [7:0] tx_offer_port_ready;
  logic          [7:0] tx_ready_seen = '0;

  // ==========================================================================
  // Packet contents
  // ==========================================================================

  function automatic byte packet_byte(int id, int i);
    int unsigned h;
    if (i < 4) return byte'(id >> (8 * i));
    h = (id * 32'd2654435761) ^ (i * 32'd40503) ^ (i >> 5);
    return byte'(h >> 11);
  endfunction

  function automatic int record_words_of(int len);
    return 1 + (len + 7) / 8;
  endfunction

  function automatic logic [63:0] record_word(Packet p, int k);
    logic [63:0] word;
    fl_delim_t delim;
    if (k == 0) begin
      delim = make_delim(len_t'(p.len), p.err && !p.bad_check);
      if (p.bad_check) delim.check = delim.check ^ 16'h0100;
      return delim;
    end
    word = '0;
    for (int b = 0; b < 8; b++) begin
      if (8 * (k - 1) + b < p.len) word[8*b+:8] = packet_byte(p.id, 8 * (k - 1) + b);
    end
    return word;
  endfunction

  function automatic int pick_len();
    int r;
    if (force_len_max != 0) return $urandom_range(force_len_max, force_len_min);
    r = $urandom_range(99);
    if (r < 40) return $urandom_range(300, 64);
    if (r < 75) return $urandom_range(2000, 301);
    if (r < 90) return $urandom_range(9215, 2001);
    return 9216;
  endfunction

  // ==========================================================================
  // Ingress side: VOQ streams cut into cells
  // ==========================================================================

  function automatic Packet new_packet(Flow f);
    Packet p = new;
    p.id          = next_packet_id++;
    p.flow        = f.idx;
    p.len         = pick_len();
    p.err         = ($urandom_range(999) < err_permille);
    p.bad_check   = p.err && $urandom_range(1);
    p.delim_cell  = -1;
    p.verdict     = VerdictPending;
    p.dut_epoch   = dut_epoch;
    packets[p.id] = p;
    f.queue.push_back(p);
    return p;
  endfunction

  function automatic Cell make_cell(Flow f, bit allow_new, bit cut);
    Source                            s = sources[f.src];
    Cell                              c;
    logic          [ PayloadBits-1:0] payload;
    fl_rec_start_t [MaxRecStarts-1:0] recs;
    word_idx_t                        first_off;
    int                               w;
    int                               nrec;

    if (f.cur == null && !allow_new) return null;
    c         = new;
    c.id      = next_cell_id++;
    c.src     = f.src;
    c.seq     = s.next_seq;
    c.epoch   = s.epoch;
    c.flow    = f.idx;
    c.fcc     = f.fcc;
    c.fate    = FateOk;
    payload   = '0;
    recs      = '0;
    first_off = NoRecord;
    w         = 0;
    nrec      = 0;

    while (w < PayloadWords) begin
      if (f.cur == null) begin
        if (w > 0 && (cut || !allow_new)) break;
        f.cur      = new_packet(f);
        f.cur_word = 0;
      end
      if (f.cur_word == 0) begin
        recs[nrec].valid  = 1'b1;
        recs[nrec].err    = f.cur.err;
        recs[nrec].offset = word_idx_t'(w);
        recs[nrec].len    = len_t'(f.cur.len);
        nrec++;
        if (first_off == NoRecord) first_off = word_idx_t'(w);
        f.cur.delim_cell = c.id;
      end
      payload[w*WordBits+:WordBits] = record_word(f.cur, f.cur_word);
      if (f.cur.cells.size() == 0 || f.cur.cells[$] != c.id) begin
        f.cur.cells.push_back(c.id);
        c.pkts.push_back(f.cur.id);
      end
      f.cur_word++;
      w++;
      if (f.cur_word == record_words_of(f.cur.len)) begin
        f.cur.complete = 1'b1;
        f.cur          = null;
      end
    end

    if (f.cur != null) begin
      c.open_id  = f.cur.id;
      c.open_rem = (record_words_of(f.cur.len) - f.cur_word + PayloadWords - 1) / PayloadWords;
    end else begin
      c.open_id  = -1;
      c.open_rem = 0;
    end

    c.rc                 = '0;
    c.rc.hdr.ctype       = CELL_DATA;
    c.rc.hdr.src         = card_t'(s.card);
    c.rc.hdr.seq         = seq_t'(c.seq);
    c.rc.hdr.port        = f.port;
    c.rc.hdr.cls         = f.cls;
    c.rc.hdr.fcc         = f.fcc;
    c.rc.hdr.first_off   = first_off;
    c.rc.hdr.fill        = word_idx_t'(w);
    c.rc.hdr.prev_valid  = s.prev_valid;
    c.rc.hdr.prev_port   = s.prev_port;
    c.rc.hdr.prev_cls    = s.prev_cls;
    c.rc.hdr.prev_fcc    = s.prev_fcc;
    c.rc.hdr.prev2_valid = s.prev2_valid;
    c.rc.hdr.prev2_port  = s.prev2_port;
    c.rc.hdr.prev2_cls   = s.prev2_cls;
    c.rc.payload         = payload;
    c.rc.recs            = recs;

    s.prev2_valid        = s.prev_valid;
    s.prev2_port         = s.prev_port;
    s.prev2_cls          = s.prev_cls;
    s.prev_valid         = 1'b1;
    s.prev_port          = f.port;
    s.prev_cls           = f.cls;
    s.prev_fcc           = f.fcc;
    s.cell_at[c.seq]     = c.id;
    s.next_seq++;
    f.fcc++;
    cells[c.id] = c;
    return c;
  endfunction

  function automatic void kill_packet(int id);
    Packet p = packets[id];
    if (trace) $display("[%0d] packet %0d killed", cycle, id);
    p.killed = 1'b1;
    if (p.verdict == VerdictDeliver && !p.received) begin
      p.verdict = VerdictRemove;
      outstanding--;
    end
  endfunction

  function automatic void resolve_packet(int id);
    Packet p = packets[id];
    bit    deliver;
    if (!p.complete || p.verdict != VerdictPending) return;
    deliver = !p.err && !p.killed;
    foreach (p.cells[i]) if (cells[p.cells[i]].fate != FateOk) deliver = 1'b0;
    p.verdict = deliver ? VerdictDeliver : VerdictRemove;
    if (trace) begin
      string cells_text = "";
      foreach (p.cells[i])
      cells_text = {
        cells_text,
        $sformatf(
            " %0d:%0d/%0d", cells[p.cells[i]].epoch, cells[p.cells[i]].seq, cells[p.cells[i]].fate
        )
      };
      $display("[%0d] packet %0d flow %0d len %0d err %0d killed %0d verdict %0d cells%s", cycle,
               id, p.flow, p.len, p.err, p.killed, p.verdict, cells_text);
    end
    if (deliver) outstanding++;
    else packets_removed++;
  endfunction

  // Give the cell its fate and hand it to the fabric
  function automatic void launch(Cell c, int fate, bit dup);
    Item it;
    c.fate = fate;
    if (fate == FateVoid) begin
      c.rc.hdr.void_cell = 1'b1;
      c.rc.recs = '0;
      for (int w = 0; w < int'(c.rc.hdr.fill); w++) begin
        c.rc.payload[w*WordBits+:WordBits] = {$urandom, $urandom};
      end
    end
    foreach (c.pkts[i]) resolve_packet(c.pkts[i]);
    if (fate == FateLost) return;
    it       = new;
    it.dcell = c;
    it.src   = c.src;
    it.epoch = c.epoch;
    it.due   = (fate == FateLate) ? cycle + hole_timeout + 300 : cycle + 1 + $urandom_range(Jitter);
    pool.push_back(it);
    cells_sent++;
    if (dup) begin
      Item copy = new;
      copy.dcell = c;
      copy.src   = c.src;
      copy.epoch = c.epoch;
      copy.dup   = 1'b1;
      copy.due   = it.due + 1 + $urandom_range(150);
      pool.push_back(copy);
    end
  endfunction

  function automatic int random_fate(int lost_pm, int void_pm, int late_pm);
    int r = $urandom_range(999);
    if (r < lost_pm) return FateLost;
    if (r < lost_pm + void_pm) return FateVoid;
    if (r < lost_pm + void_pm + late_pm) return FateLate;
    return FateOk;
  endfunction

  function automatic void send_ctrl(Source s, bit lost);
    Item it;
    if (lost) return;
    it                  = new;
    it.src              = s.card;
    it.epoch            = s.epoch;
    it.next_abs         = s.next_seq;
    it.info             = '0;
    it.info.src         = card_t'(s.card);
    it.info.next_seq    = seq_t'(s.next_seq);
    it.info.prev_valid  = s.prev_valid;
    it.info.prev_port   = s.prev_port;
    it.info.prev_cls    = s.prev_cls;
    it.info.prev_fcc    = s.prev_fcc;
    it.info.prev2_valid = s.prev2_valid;
    it.info.prev2_port  = s.prev2_port;
    it.info.prev2_cls   = s.prev2_cls;
    it.due              = cycle + 1 + $urandom_range(Jitter);
    ctrl_pool.push_back(it);
  endfunction

  // ==========================================================================
  // Reassembly view: what the egress can know, in flow order
  // ==========================================================================

  function automatic void note_state(Flow f, string why);
    int code = f.v_open ? (256 + f.v_rem) : 0;
    if (trace)
      $display(
          "[%0d] view %0d/%0d/%0d %s: open %0d rem %0d",
          cycle,
          sources[f.src].card,
          f.port,
          f.cls,
          why,
          f.v_open,
          f.v_rem
      );
    if (f.exp_events.size() == 0 ? code != 0 : f.exp_events[$] != code)
      f.exp_events.push_back(code);
  endfunction

  function automatic void count_recv(Flow f, int k);
    f.v_recv = (f.v_recv + k) & CountMask;
    f.recv_seen[f.v_recv] = 1'b1;
  endfunction

  // Cells skipped in the flow cell count before this one were lost
  function automatic int fcc_gap(Flow f, fcc_t fcc);
    return f.v_fresh ? 0 : int'(fcc_t'(fcc - f.v_exp));
  endfunction

  function automatic void view_close(Flow f);
    if (f.v_open) view_min++;
    f.v_open = 1'b0;
  endfunction

  function automatic void view_cell(Flow f, Cell c);
    count_recv(f, fcc_gap(f, c.fcc) + 1);
    if (!f.v_fresh && c.fcc != f.v_exp) view_close(f);
    f.v_fresh = 1'b0;
    f.v_exp   = c.fcc + 1'b1;

    foreach (c.pkts[i]) begin
      Packet p = packets[c.pkts[i]];
      bit    entered;
      bit    ends_here;
      entered   = (p.delim_cell == c.id) || (f.v_open && f.v_pkt == p.id);
      ends_here = (p.cells[$] == c.id) && p.complete;
      if (!entered) continue;
      if (p.id == c.open_id && !ends_here) begin
        f.v_open = 1'b1;
        f.v_pkt  = p.id;
        f.v_rem  = c.open_rem;
      end else begin
        if (p.err) view_min++;
        if (f.v_open && f.v_pkt == p.id) f.v_open = 1'b0;
      end
    end
    note_state(f, $sformatf(
               "cell seq %0d fcc %0d first %0d fill %0d open pkt %0d err %0d",
               c.seq,
               c.fcc,
               c.rc.hdr.first_off,
               c.rc.hdr.fill,
               c.open_id,
               (c.open_id >= 0) ? packets[c.open_id].err : 0
               ));
  endfunction

  function automatic void view_void(Flow f, Cell c);
    count_recv(f, fcc_gap(f, c.fcc) + 1);
    if (!f.v_fresh && c.fcc != f.v_exp) view_close(f);
    view_close(f);
    f.v_fresh = 1'b0;
    f.v_exp   = c.fcc + 1'b1;
    note_state(f, $sformatf("void seq %0d", c.seq));
  endfunction

  function automatic void add_removal_deadline(longint deadline);
    longint key = (deadline <= cycle) ? cycle + 1 : deadline;
    if (rm_deadlines.exists(key)) rm_deadlines[key]++;
    else rm_deadlines[key] = 1;
  endfunction

  // A prev name 128 or more cells ahead of the flow's count is stale and
  // changes nothing
  function automatic void view_hole(Flow f, Cell c, longint deadline);
    if (fcc_gap(f, c.fcc) >= 128) begin
      note_state(f, $sformatf("stale name seq %0d", c.seq));
      return;
    end
    count_recv(f, fcc_gap(f, c.fcc) + 1);
    if (f.v_open && deadline >= 0) add_removal_deadline(deadline);
    view_close(f);
    f.v_fresh = 1'b0;
    f.v_exp   = c.fcc + 1'b1;
    note_state(f, $sformatf("named hole seq %0d", c.seq));
  endfunction

  // A prev2 name removes the open packet and leaves the count to the gap at
  // the flow's next cell
  function automatic void view_hole2(Flow f, Cell c, longint deadline);
    if (f.v_open && deadline >= 0) add_removal_deadline(deadline);
    view_close(f);
    note_state(f, $sformatf("second name seq %0d", c.seq));
  endfunction

  // ==========================================================================
  // Window model
  // ==========================================================================

  function automatic void add_declare_deadline(Source s, longint deadline);
    longint key = (deadline <= cycle) ? cycle + 1 : deadline;
    if (s.deadlines.exists(key)) s.deadlines[key]++;
    else s.deadlines[key] = 1;
  endfunction

  function automatic void expose(Source s, int upto);
    for (int m = s.exposed; m < upto; m++) begin
      Cell c;
      s.vis[m] = cycle;
      if (!s.cell_at.exists(m))
        fail($sformatf("bench: card %0d seq %0d exposed before sent", s.card, m));
      c = cells[s.cell_at[m]];
      if (c.fate == FateLost || c.fate == FateLate) begin
        s.exposed_lost++;
        if (trace) $display("[%0d] card %0d hole seq %0d visible", cycle, s.card, m);
        add_declare_deadline(
            s, cycle + hole_timeout + DeclareSlack + ObserveDelay + (lenient ? LenientExtra : 0));
      end
    end
    if (upto > s.exposed) s.exposed = upto;
  endfunction

  function automatic void release_seq(Source s, int m);
    Cell c = cells[s.cell_at[m]];
    Flow f = flows[c.flow];
    if (c.fate == FateVoid) view_void(f, c);
    else view_cell(f, c);
  endfunction

  function automatic void declare_hole(Source s, int m, bit jumped);
    Cell    c = cells[s.cell_at[m]];
    bit     named;
    bit     named2;
    longint deadline;
    s.exp_timeouts++;
    named  = (s.arrived.exists(m + 1)) || s.ctrl_named.exists(m);
    named2 = !named && (s.arrived.exists(m + 2) || s.ctrl_named2.exists(m));
    if (named2) begin
      deadline = jumped ? -1 : s.vis[m] + hole_timeout + RemoveSlack + ObserveDelay + (lenient ? LenientExtra : 0);
      view_hole2(flows[c.flow], c, deadline);
      return;
    end
    // A hole that nothing names may belong to any flow of the source, so
    // the open packet of every flow of it goes, one more cycle for each
    if (!named && remove_unnamed) begin
      int k = 0;
      foreach (s.flows[i]) begin
        Flow o = flows[s.flows[i]];
        if (!o.v_open) continue;
        k++;
        if (!jumped) add_removal_deadline(s.vis[m] + hole_timeout + RemoveSlack + ObserveDelay + k);
        kill_packet(o.v_pkt);
        view_close(o);
        note_state(o, $sformatf("unnamed hole seq %0d", c.seq));
      end
      return;
    end
    if (!named) return;
    deadline = jumped ? -1 : s.vis[m] + hole_timeout + RemoveSlack + ObserveDelay + (lenient ? LenientExtra : 0);
    view_hole(flows[c.flow], c, deadline);
  endfunction

  function automatic void advance(Source s);
    while (s.low < s.exposed) begin
      int m = s.low;
      if (s.arrived.exists(m)) release_seq(s, m);
      else if (cycle > s.vis[m] + hole_timeout + SpecDeclareSlack + ModelMargin)
        declare_hole(s, m, 1'b0);
      else break;
      s.low++;
    end
  endfunction

  function automatic void arrive_cell(Item it);
    Cell   c = it.dcell;
    Source s = sources[c.src];
    int    n = c.seq;
    if (it.epoch != s.epoch) fail("bench: a cell of an old epoch reached the design");
    if (c.fate == FateDown) return;
    expose(s, n);
    if (n + 1 > s.exposed) begin
      s.vis[n]  = cycle;
      s.exposed = n + 1;
    end
    if (trace) $display("[%0d] card %0d seq %0d arrives (low %0d)", cycle, s.card, n, s.low);
    if (n < s.low || s.arrived.exists(n)) begin
      exp_window_drops++;
      if (!it.dup && c.fate != FateLate) fail("bench: an on-time cell arrived behind the window");
      return;
    end
    if (c.fate == FateLate) fail("bench: a late cell arrived before its hole was declared");
    s.arrived[n] = 1'b1;
    if (n - s.low >= Window) begin
      int new_low = n - Window + 1;
      for (int m = s.low; m < new_low; m++) begin
        if (s.arrived.exists(m)) release_seq(s, m);
        else declare_hole(s, m, 1'b1);
      end
      s.low = new_low;
    end
  endfunction

  function automatic void arrive_ctrl(Item it);
    Source s = sources[it.src];
    if (it.epoch != s.epoch) return;
    if (it.info.prev_valid) s.ctrl_named[it.next_abs-1] = 1'b1;
    if (it.info.prev2_valid) s.ctrl_named2[it.next_abs-2] = 1'b1;
    expose(s, it.next_abs);
  endfunction

  // A cell may reach the design unless its hole could be declared around now
  function automatic bit presentable(Item it);
    Cell    c = it.dcell;
    Source  s = sources[c.src];
    longint deadline;
    if (c.fate == FateDown || it.dup) return 1'b1;
    if (c.fate == FateLate) begin
      if (!s.vis.exists(c.seq)) return 1'b0;
      return cycle > s.vis[c.seq] + hole_timeout + SpecDeclareSlack + LateMargin && c.seq < s.low;
    end
    if (!s.vis.exists(c.seq)) return 1'b1;
    deadline = s.vis[c.seq] + hole_timeout;
    if (cycle + 64 < deadline - 32) return 1'b1;
    fail($sformatf("bench: card %0d seq %0d held up into its hole timeout", s.card, c.seq));
    return 1'b0;
  endfunction

  function automatic Item pick(ref Item from[$], input bit data);
    int  best = -1;
    Item it;
    foreach (from[i]) begin
      if (from[i].due > cycle) continue;
      if (data && !presentable(from[i])) continue;
      if (best < 0 || from[i].due < from[best].due) best = i;
    end
    if (best < 0) return null;
    it = from[best];
    from.delete(best);
    return it;
  endfunction

  // ==========================================================================
  // Reset and peer clear in the model
  // ==========================================================================

  function automatic void restart_source(Source s);
    s.epoch++;
    s.next_seq    = 0;
    s.exposed     = 0;
    s.low         = 0;
    s.prev_valid  = 1'b0;
    s.prev_port   = '0;
    s.prev_cls    = '0;
    s.prev_fcc    = '0;
    s.prev2_valid = 1'b0;
    s.prev2_port  = '0;
    s.prev2_cls   = '0;
    s.cell_at.delete();
    s.vis.delete();
    s.arrived.delete();
    s.ctrl_named.delete();
    s.ctrl_named2.delete();
    s.deadlines.delete();
    foreach (s.flows[i]) begin
      Flow f = flows[s.flows[i]];
      f.v_fresh = 1'b1;
      f.v_open  = 1'b0;
      f.d_open  = 1'b0;
      f.exp_events.delete();
      f.dut_events.delete();
      f.v_recv = 0;
      f.d_recv = 0;
      f.recv_seen.delete();
      f.recv_seen[0] = 1'b1;
      f.dut_recv.delete();
      if (f.cur != null) kill_packet(f.cur.id);
    end
  endfunction

  function automatic void model_clear(Source s);
    for (int m = s.low; m < s.next_seq; m++) begin
      Cell c = cells[s.cell_at[m]];
      foreach (c.pkts[i]) kill_packet(c.pkts[i]);
    end
    s.retire_base += s.low;
    restart_source(s);
  endfunction

  function automatic void model_reset();
    if (trace) $display("[%0d] RESET", cycle);
    dut_epoch++;
    pool.delete();
    ctrl_pool.delete();
    cur_item = null;
    cur_ctrl = null;
    foreach (packets[id]) begin
      Packet p = packets[id];
      if (!p.received) begin
        p.killed = 1'b1;
        if (p.verdict == VerdictDeliver) p.verdict = VerdictRemove;
      end
    end
    outstanding = 0;
    foreach (sources[card]) begin
      Source s = sources[card];
      restart_source(s);
      s.retire_base      = 0;
      s.dut_retired      = 0;
      s.dut_timeouts     = 0;
      s.exp_timeouts     = 0;
      s.exposed_lost     = 0;
      s.passed_deadlines = 0;
    end
    dut_window_drops = 0;
    exp_window_drops = 0;
    dut_discards     = 0;
    view_min         = 0;
    rm_deadlines.delete();
    rm_passed     = 0;
    tx_in_packet  = 1'b0;
    tx_hold_valid = 1'b0;
    tx_ready_seen = '0;
    tx_bytes.delete();
  endfunction

  // ==========================================================================
  // Transmit stream scoreboard
  // ==========================================================================

  function automatic void check_packet();
    int    id;
    Packet p;
    Flow   f;
    if (tx_bytes.size() < 64)
      fail($sformatf("packet of %0d bytes on port %0d", tx_bytes.size(), tx_user.port));
    id = {tx_bytes[3], tx_bytes[2], tx_bytes[1], tx_bytes[0]};
    if (!packets.exists(id)) fail($sformatf("unknown packet id %0d on the transmit stream", id));
    p = packets[id];
    f = flows[p.flow];
    if (tx_user.card != card_t'(sources[f.src].card) || tx_user.port != f.port || tx_user.cls != f.cls)
      fail($sformatf(
           "packet %0d sent as flow %0d/%0d/%0d, expected %0d/%0d/%0d",
           id,
           tx_user.card,
           tx_user.port,
           tx_user.cls,
           sources[f.src].card,
           f.port,
           f.cls
           ));
    if (tx_bytes.size() != p.len)
      fail($sformatf("packet %0d has %0d bytes, expected %0d", id, tx_bytes.size(), p.len));
    foreach (tx_bytes[i]) begin
      if (tx_bytes[i] != packet_byte(id, i))
        fail($sformatf("packet %0d byte %0d corrupted", id, i));
    end
    if (p.received) fail($sformatf("packet %0d delivered twice", id));
    if (p.verdict != VerdictDeliver)
      fail($sformatf(
           "packet %0d delivered but must be removed (err %0d, killed %0d, verdict %0d)",
           id,
           p.err,
           p.killed,
           p.verdict
           ));
    while (f.queue.size() > 0 && f.queue[0].verdict == VerdictRemove) void'(f.queue.pop_front());
    if (f.queue.size() == 0 || f.queue[0] != p)
      fail($sformatf(
           "packet %0d of flow %0d/%0d/%0d out of order, expected %0d",
           id,
           sources[f.src].card,
           f.port,
           f.cls,
           (f.queue.size() > 0) ? f.queue[0].id : -1
           ));
    void'(f.queue.pop_front());
    p.received = 1'b1;
    outstanding--;
    packets_delivered++;
  endfunction

  function automatic void monitor_tx();
    if (tx_hold_valid && (!tx_valid || tx != tx_hold))
      fail("transmit beat changed while not accepted");
    // A start rests on its port's ready as its beat was loaded for the line:
    // seen in the cycle before the beat was first offered, or while the beat
    // ahead of it waited, each time with no segment of the port on the line
    if (tx_valid && !tx_hold_valid) tx_offer_port_ready = tx_ready_seen;
    tx_ready_seen =
        fl_egress_tb_pkg::ready_seen_next(tx_ready_seen, tx_port_ready, tx_valid, tx_hold_valid, tx);
    tx_hold_valid = tx_valid && !tx_ready;
    tx_hold       = tx;
    if (!(tx_valid && tx_ready)) return;
    for (int i = 0; i < 2; i++) begin
      fl_seg_t seg = tx.seg[i];
      int      bytes;
      if (!seg.valid) continue;
      if (seg.sop) begin
        if (tx_in_packet) fail("start of packet inside an open packet on the transmit stream");
        if (!tx_offer_port_ready[seg.user.port])
          fail($sformatf("packet started on port %0d while its ready was low", seg.user.port));
        tx_in_packet = 1'b1;
        tx_user      = seg.user;
        tx_bytes.delete();
      end else if (!tx_in_packet) begin
        fail("transmit segment outside a packet");
      end
      bytes = seg.eop ? 64 - int'(seg.empty) : 64;
      for (int b = 0; b < bytes; b++) tx_bytes.push_back(seg.data[8*b+:8]);
      if (seg.eop) begin
        check_packet();
        tx_in_packet = 1'b0;
      end
    end
  endfunction

  // ==========================================================================
  // Events toward fl_credit and counters
  // ==========================================================================

  function automatic void monitor_events();
    if (retire_valid) begin
      if (!sources.exists(int'(retire.src)))
        fail($sformatf("retire for unused card %0d", retire.src));
      if (retire.count == 0) fail("retire event with a zero count");
      sources[int'(retire.src)].dut_retired += retire.count;
      if (trace) $display("[%0d] card %0d: retire %0d", cycle, retire.src, retire.count);
    end
    if (open_valid) begin
      int  key = {open.src, open.port, open.cls};
      Flow f;
      int  code;
      if (!flow_index.exists(key))
        fail($sformatf("open event for unused flow %0d/%0d/%0d", open.src, open.port, open.cls));
      f = flows[flow_index[key]];
      if (trace)
        $display(
            "[%0d] open event %0d/%0d/%0d: open %0d rem %0d",
            cycle,
            open.src,
            open.port,
            open.cls,
            open.open,
            open.remaining
        );
      if (count_after(f.d_recv, open.received))
        fail($sformatf(
             "open event %0d/%0d/%0d: received %0d after %0d",
             open.src,
             open.port,
             open.cls,
             open.received,
             f.d_recv
             ));
      f.d_recv = int'(open.received);
      f.dut_recv.push_back(f.d_recv);
      f.d_open = open.open;
      f.d_rem  = open.remaining;
      code     = open.open ? 256 + int'(open.remaining) : 0;
      if (f.dut_events.size() == 0 ? code != 0 : f.dut_events[$] != code)
        f.dut_events.push_back(code);
    end
    if (stat.window_drop) begin
      dut_window_drops++;
      if (trace) $display("[%0d] window drop", cycle);
    end
    if (stat.timeout_valid) begin
      if (!sources.exists(int'(stat.timeout_src)))
        fail($sformatf("holes declared for unused card %0d", stat.timeout_src));
      sources[int'(stat.timeout_src)].dut_timeouts += stat.timeout_cells;
      if (trace)
        $display("[%0d] card %0d: %0d holes declared", cycle, stat.timeout_src, stat.timeout_cells);
    end
    dut_discards += stat.packet_discard;
    held_now = stat.held_cells;
    if (held_now > peak_held) peak_held = held_now;
  endfunction

  // Deadline misses are collected so that the run goes on to its other checks
  function automatic void late(string reason);
    if (late_count == 0) late_first = $sformatf("%s (cycle %0d)", reason, cycle);
    late_count++;
  endfunction

  function automatic void check_bounds();
    if (rm_deadlines.exists(cycle)) begin
      rm_passed += rm_deadlines[cycle];
      rm_deadlines.delete(cycle);
    end
    if (dut_discards < rm_passed)
      late($sformatf(
           "packets of a lost cell not removed within HOLE_TIMEOUT + %0d (%0d of %0d)",
           RemoveSlack,
           dut_discards,
           rm_passed
           ));
    if (dut_window_drops > exp_window_drops)
      fail($sformatf(
           "window drops %0d exceed stale and duplicate cells %0d",
           dut_window_drops,
           exp_window_drops
           ));
    foreach (sources[card]) begin
      Source s = sources[card];
      if (s.deadlines.exists(cycle)) begin
        s.passed_deadlines += s.deadlines[cycle];
        s.deadlines.delete(cycle);
      end
      if (s.dut_timeouts < s.passed_deadlines)
        late($sformatf(
             "card %0d: %0d holes declared, %0d due by HOLE_TIMEOUT + %0d",
             card,
             s.dut_timeouts,
             s.passed_deadlines,
             DeclareSlack
             ));
      if (s.dut_timeouts > s.exposed_lost)
        fail($sformatf(
             "card %0d: %0d holes declared but only %0d lost cells visible",
             card,
             s.dut_timeouts,
             s.exposed_lost
             ));
      if (s.dut_retired > s.retire_base + s.exposed)
        fail($sformatf(
             "card %0d: %0d sequence numbers retired, only %0d visible",
             card,
             s.dut_retired,
             s.retire_base + s.exposed
             ));
    end
  endfunction

  // ==========================================================================
  // Cycle process: handshakes, monitors, model, stimulus
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      if (rcell_valid && rcell_ready) begin
        if (cur_item == first_access_item && first_access_cycle >= 0) begin
          if (cycle - first_access_cycle > FirstAccessLimit)
            fail($sformatf(
                 "first cell after reset accepted only after %0d cycles", cycle - first_access_cycle
                 ));
          first_access_cycle = -1;
        end
        arrive_cell(cur_item);
        cur_item = null;
      end
      if (seqinfo_valid && seqinfo_ready) begin
        arrive_ctrl(cur_ctrl);
        cur_ctrl = null;
      end
      if (first_access_cycle >= 0 && cycle - first_access_cycle > FirstAccessLimit)
        fail("first cell after reset not accepted");
      ready_stall = (rcell_valid && !rcell_ready) ? ready_stall + 1 : 0;
      if (ready_stall > MaxReadyStall && occ.total_pages < 3000)
        fail($sformatf(
             "rcell_ready low for %0d cycles with the buffer at %0d pages",
             ready_stall,
             occ.total_pages
             ));

      if (trace && (ev_valid || cw_valid || retire_valid))
        $display(
            "[%0d] ev %0d/%0d cw %0d/%0d retire %0d",
            cycle,
            ev_valid,
            ev_ready,
            cw_valid,
            cw_ready,
            retire_valid
        );
      monitor_tx();
      monitor_events();
      foreach (sources[card]) advance(sources[card]);
      check_bounds();

      if (reset_request > 0) begin
        rst_n <= 1'b0;
        reset_left          = reset_request;
        reset_request       = 0;
        model_reset_pending = 1'b1;
        reset_model_done    = 1'b0;
        rcell_valid   <= 1'b0;
        seqinfo_valid <= 1'b0;
      end else begin
        drive_inputs();
      end
    end else begin
      if (model_reset_pending) begin
        model_reset();
        model_reset_pending = 1'b0;
        reset_model_done    = 1'b1;
      end
      if (cycle > 2 && (tx_valid || retire_valid || open_valid))
        fail($sformatf(
             "an output is valid in reset (tx %0d retire %0d open %0d)",
             tx_valid,
             retire_valid,
             open_valid
             ));

      // Internal inputs ready in reset are harmless while the sender shares the
      // reset, so they are reported here and fail only under +strict_reset.
      if (cycle > 2 && (rcell_ready || seqinfo_ready) && !ready_in_reset_seen) begin
        ready_in_reset_seen = 1'b1;
        if (strict_reset) fail("rcell_ready or seqinfo_ready high in reset");
        $display("NOTE: rcell_ready %0d seqinfo_ready %0d high in reset", rcell_ready,
                 seqinfo_ready);
      end
      if (reset_left > 0) reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        drive_inputs();
        if (cur_item != null) begin
          first_access_item  = cur_item;
          first_access_cycle = cycle + 1;
        end
      end
    end

    // egress drain with backpressure
    tx_ready <= ($urandom_range(99) < 85);
    if ($urandom_range(63) == 0) tx_port_ready <= tx_port_ready ^ (8'd1 << $urandom_range(7));
    if ($urandom_range(255) == 0) tx_port_ready <= '1;
  end

  task automatic drive_inputs();
    if (cur_item == null) begin
      cur_item = pick(pool, 1'b1);
      if (cur_item != null) rcell <= cur_item.dcell.rc;
    end
    rcell_valid <= (cur_item != null);
    if (cur_ctrl == null) begin
      cur_ctrl = pick(ctrl_pool, 1'b0);
      if (cur_ctrl != null) seqinfo <= cur_ctrl.info;
    end
    seqinfo_valid <= (cur_ctrl != null);
  endtask

  // ==========================================================================
  // Test thread helpers
  // ==========================================================================

  function automatic fl_regs_t default_regs();
    fl_regs_t r;
    r = '0;
    for (int c = 0; c < NumClasses; c++) begin
      r.adm_voq_limit[c]  = 17'd4096;
      r.adm_pool_limit[c] = 17'(CFG.ext_pages);
    end
    r.adm_reserve      = 17'd80;
    r.seal_wait        = 16'd32;
    r.ctrl_wait        = 16'd64;
    r.refresh_interval = 20'd4096;
    r.link_mask        = 8'hFF;
    r.reach_aging      = 20'd8192;
    r.cell_lifetime    = 20'd4096;
    r.hole_timeout     = 16'd1024;
    for (int p = 0; p < NumPorts; p++) r.port_rate[p] = 24'd682667;
    r.credit_margin        = 6'd4;
    r.egq_port_limit       = 13'd1024;
    r.egq_global_limit     = 13'd3584;
    r.egq_complete_reserve = 13'd256;
    r.active_flow_limit    = 11'd12;
    for (int c = 0; c < 6; c++) r.class_quantum[c] = 16'd8;
    r.flow_quantum = 16'd9216;
    return r;
  endfunction

  function automatic Source add_source(int card, int nflows);
    Source s = new;
    s.card = card;
    sources[card] = s;
    for (int i = 0; i < nflows; i++) begin
      Flow f = new;
      int  key;
      do begin
        f.port = port_t'($urandom_range(7));
        f.cls  = class_t'($urandom_range(7));
        key    = {card_t'(card), f.port, f.cls};
      end while (flow_index.exists(
          key
      ));
      f.idx          = flows.size();
      f.src          = card;
      f.v_fresh      = 1'b1;
      f.recv_seen[0] = 1'b1;
      flows.push_back(f);
      flow_index[key] = f.idx;
      s.flows.push_back(f.idx);
    end
    peer_up[card] = 1'b1;
    return s;
  endfunction

  function automatic bit room(Source s);
    return s.next_seq - s.low < 900 && pool.size() < 64 && occ.total_pages < 2400;
  endfunction

  // Cells leave at two in three cycles at most, the fabric's own peak rate
  task automatic pace();
    repeat (1 + $urandom_range(1)) @(posedge clk);
  endtask

  // One cell of a flow on the next free cycle with room
  task automatic send_flow_cell(Flow f, int fate, bit dup);
    Cell c;
    while (!room(sources[f.src]) || !rst_n) @(posedge clk);
    c = make_cell(f, 1'b1, $urandom_range(999) < cut_permille);
    launch(c, fate, dup);
    pace();
  endtask

  // Complete the open packet of every flow with intact cells
  task automatic finish_flows(int card, int extra_packets);
    foreach (flows[i]) begin
      Flow   f = flows[i];
      Source s = sources[f.src];
      if (!peer_up[s.card] || (card >= 0 && card != s.card)) continue;
      while (f.cur != null) begin
        Cell c;
        while (!room(s)) @(posedge clk);
        c = make_cell(f, 1'b0, 1'b1);
        launch(c, FateOk, 1'b0);
        pace();
      end
      for (int k = 0; k < extra_packets; k++) begin
        Cell c;
        while (!room(s)) @(posedge clk);
        c = make_cell(f, 1'b1, 1'b1);
        launch(c, FateOk, 1'b0);
        while (f.cur != null) begin
          pace();
          while (!room(s)) @(posedge clk);
          c = make_cell(f, 1'b0, 1'b1);
          launch(c, FateOk, 1'b0);
        end
        pace();
      end
    end
  endtask

  task automatic wait_until(string what, longint limit, ref bit done);
    longint start = cycle;
    while (!done) begin
      if (cycle - start > limit) fail($sformatf("timed out waiting for %s", what));
      @(posedge clk);
    end
  endtask

  // Expose every trailing hole, let the design settle, then compare
  task automatic quiesce(string label, int exact_card);
    longint start;
    bit     settled;
    foreach (sources[card]) if (peer_up[card]) send_ctrl(sources[card], 1'b0);

    start = cycle;
    do begin
      @(posedge clk);
      settled = pool.size() == 0 && ctrl_pool.size() == 0 && cur_item == null && cur_ctrl == null;
      foreach (sources[card]) if (sources[card].low != sources[card].exposed) settled = 1'b0;
      if (cycle - start > 4 * hole_timeout + 8000 + (lenient ? LenientExtra : 0))
        fail($sformatf("%s: resequencer model did not settle", label));
    end while (!settled);

    start = cycle;
    while (outstanding > 0) begin
      if (cycle - start > 40000)
        fail($sformatf("%s: %0d packets never delivered", label, outstanding));
      @(posedge clk);
    end
    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      settled = dut_window_drops == exp_window_drops && held_now == 0 && dut_discards >= view_min;
      foreach (sources[card]) begin
        Source s = sources[card];
        if (s.dut_retired != s.retire_base + s.low || s.dut_timeouts != s.exp_timeouts)
          settled = 1'b0;
      end
    end while (!settled && cycle - start < 3 * hole_timeout + 2000 + (lenient ? LenientExtra : 0));
    repeat (64) @(posedge clk);

    foreach (sources[card]) begin
      Source s = sources[card];
      if (s.dut_retired != s.retire_base + s.low)
        fail($sformatf(
             "%s: card %0d retired %0d sequence numbers, expected %0d",
             label,
             card,
             s.dut_retired,
             s.retire_base + s.low
             ));
      if (s.dut_timeouts != s.exp_timeouts)
        fail($sformatf(
             "%s: card %0d declared %0d holes, expected %0d",
             label,
             card,
             s.dut_timeouts,
             s.exp_timeouts
             ));
    end
    if (dut_window_drops != exp_window_drops)
      fail($sformatf("%s: %0d window drops, expected %0d", label, dut_window_drops, exp_window_drops
           ));
    if (held_now != 0)
      fail($sformatf("%s: %0d cells still held after every hole resolved", label, held_now));
    if (dut_discards < view_min)
      fail(
          $sformatf(
          "%s: %0d packets counted as removed, at least %0d expected", label, dut_discards, view_min
          ));
    foreach (flows[i]) begin
      Flow f = flows[i];
      if (!peer_up[f.src]) continue;

      // Whether an errored record counts as an open packet is not specified
      if (f.v_open && packets[f.v_pkt].err) continue;
      if (f.d_open != f.v_open || (f.v_open && f.d_rem != f.v_rem))
        fail($sformatf(
             "%s: flow %0d/%0d/%0d open state %0d/%0d, expected %0d/%0d",
             label,
             f.src,
             f.port,
             f.cls,
             f.d_open,
             f.d_rem,
             f.v_open,
             f.v_rem
             ));
      if (f.d_recv != f.v_recv)
        fail($sformatf(
             "%s: flow %0d/%0d/%0d reports %0d cells received, expected %0d",
             label,
             f.src,
             f.port,
             f.cls,
             f.d_recv,
             f.v_recv
             ));
      foreach (f.dut_recv[k])
      if (!f.recv_seen.exists(f.dut_recv[k]))
        fail($sformatf(
             "%s: flow %0d/%0d/%0d reported %0d cells received, a count reassembly never reached (now %0d)",
             label,
             f.src,
             f.port,
             f.cls,
             f.dut_recv[k],
             f.v_recv
             ));
      f.dut_recv.delete();
      if (f.src == exact_card && f.exp_events != f.dut_events)
        fail($sformatf(
             "%s: flow %0d/%0d/%0d open events %p, expected %p",
             label,
             f.src,
             f.port,
             f.cls,
             f.dut_events,
             f.exp_events
             ));
    end
    $display("%s: settled at cycle %0d, %0d delivered, %0d removed, %0d discards counted", label,
             cycle, packets_delivered, packets_removed, dut_discards);
  endtask

  // Random traffic over the given cards
  task automatic random_traffic(int card_list[$], longint cycles, int rate_pct, int lost_pm,
                                int void_pm, int late_pm, int dup_pm);
    longint stop = cycle + cycles;
    while (cycle < stop) begin
      @(posedge clk);
      if ($urandom_range(99) < rate_pct) begin
        Source s = sources[card_list[$urandom_range(card_list.size()-1)]];
        Flow   f = flows[s.flows[$urandom_range(s.flows.size()-1)]];
        if (room(s) && rst_n && reset_request == 0) begin
          Cell c = make_cell(f, 1'b1, $urandom_range(999) < cut_permille);
          int  fate = random_fate(lost_pm, void_pm, late_pm);
          launch(c, fate, fate == FateOk && $urandom_range(999) < dup_pm);
        end
      end
      if ($urandom_range(199) == 0) begin
        Source s = sources[card_list[$urandom_range(card_list.size()-1)]];
        send_ctrl(s, $urandom_range(7) == 0);
      end
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  int random_cards[$];
  int card_jumbo;
  int card_multi;
  int card_idle;
  int card_clear;
  int card_wrap;

  initial begin
    int used[int];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    strict_reset = $test$plusargs("strict_reset");
    trace        = $test$plusargs("trace");

    // Wider bounds only for diagnosis; the suite runs the specified ones
    void'($value$plusargs("declare_slack=%d", DeclareSlack));
    void'($value$plusargs("remove_slack=%d", RemoveSlack));
    void'($value$plusargs("clear_gap=%d", clear_gap));
    void'($urandom(seed));
    regs              = default_regs();
    hole_timeout      = 256 + $urandom_range(256);
    regs.hole_timeout = 16'(hole_timeout);
    reset_left        = 10;
    $display("seed %0d, hole timeout %0d", seed, hole_timeout);

    // cards: the edges of the range, then random ones
    random_cards = '{0, 127};
    used[0] = 1;
    used[127] = 1;
    while (random_cards.size() < 6) begin
      automatic int card = $urandom_range(126, 1);
      if (!used.exists(card)) begin
        used[card] = 1;
        random_cards.push_back(card);
      end
    end
    foreach (random_cards[i]) void'(add_source(random_cards[i], 4));
    begin
      int extra[$];
      while (extra.size() < 5) begin
        automatic int card = $urandom_range(126, 1);
        if (!used.exists(card)) begin
          used[card] = 1;
          extra.push_back(card);
        end
      end
      card_jumbo = extra[0];
      card_multi = extra[1];
      card_idle  = extra[2];
      card_clear = extra[3];
      card_wrap  = extra[4];
    end
    $display("cards: random %p, jumbo %0d, multi %0d, idle %0d, clear %0d, wrap %0d", random_cards,
             card_jumbo, card_multi, card_idle, card_clear, card_wrap);
    void'(add_source(card_jumbo, 1));
    void'(add_source(card_multi, 3));
    void'(add_source(card_idle, 1));
    void'(add_source(card_clear, 3));
    void'(add_source(card_wrap, 2));

    wait (rst_n);
    repeat (2) @(posedge clk);

    // ------------------------------------------------------------------------
    // Two consecutive lost cells of two flows, the first flow then idle, or a
    // run of lost cells whose last name is stale
    // ------------------------------------------------------------------------
    if ($value$plusargs("test=%s", test_name)) begin
      if (test_name == "double_loss") double_loss();
      else if (test_name == "stale_name") stale_name();
      else fail($sformatf("unknown test %s", test_name));
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end

    // ------------------------------------------------------------------------
    // Warm-up, then reset in mid-traffic with a cell in the first cycle after
    // ------------------------------------------------------------------------
    fork
      random_traffic(random_cards, 3000, 50, 5, 2, 3, 10);
      begin
        repeat ($urandom_range(2800, 1500)) @(posedge clk);
        reset_request = 4 + $urandom_range(4);
        while (!reset_model_done) @(posedge clk);
        launch(make_cell(flows[sources[random_cards[0]].flows[0]], 1'b1, 1'b0), FateOk, 1'b0);
        pool[0].due = cycle;
      end
    join
    quiesce("reset", -1);

    // ------------------------------------------------------------------------
    // A 39-cell packet whose middle cell is lost
    // ------------------------------------------------------------------------
    begin
      automatic Flow f = flows[sources[card_jumbo].flows[0]];
      force_len_min = 9216;
      force_len_max = 9216;
      err_permille  = 0;
      for (int i = 0; i < 80; i++) send_flow_cell(f, (i == 19) ? FateLost : FateOk, 1'b0);
      finish_flows(card_jumbo, 0);
      quiesce("jumbo middle cell lost", card_jumbo);
    end

    // ------------------------------------------------------------------------
    // Two, then five losses of one card within one timeout
    // ------------------------------------------------------------------------
    begin
      automatic Source s = sources[card_multi];
      force_len_min = 200;
      force_len_max = 9216;
      for (int i = 0; i < 120; i++) begin
        automatic Flow f = flows[s.flows[i%3]];
        send_flow_cell(f, (i == 30 || i == 52) ? FateLost : FateOk, 1'b0);
      end
      finish_flows(card_multi, 0);
      quiesce("two losses", card_multi);
      for (int i = 0; i < 150; i++) begin
        automatic Flow f = flows[s.flows[$urandom_range(2)]];
        send_flow_cell(f, (i == 20 || i == 35 || i == 36 || i == 61 || i == 90) ? FateLost : FateOk,
                       i % 17 == 0);
      end
      finish_flows(card_multi, 1);
      quiesce("five losses", -1);
    end

    // ------------------------------------------------------------------------
    // The last cell of a burst to an idle card is lost
    // ------------------------------------------------------------------------
    begin
      automatic Flow f = flows[sources[card_idle].flows[0]];
      force_len_min = 2000;
      force_len_max = 2000;
      send_flow_cell(f, FateOk, 1'b0);
      while (f.cur != null) begin
        automatic Cell c = make_cell(f, 1'b0, 1'b1);
        launch(c, (f.cur == null) ? FateLost : FateOk, 1'b0);
        pace();
      end
      repeat (100) @(posedge clk);
      quiesce("last cell of a burst lost", card_idle);
      force_len_min = 0;
      force_len_max = 0;
      err_permille  = 20;
    end

    // ------------------------------------------------------------------------
    // Random traffic with losses, void cells, late cells and duplicates
    // ------------------------------------------------------------------------
    for (int round = 0; round < 3; round++) begin
      random_traffic(random_cards, 6000, 55, 6, 3, 3, 12);
      quiesce($sformatf("random round %0d", round), -1);
    end

    // ------------------------------------------------------------------------
    // Peer clear with cells held behind a hole, and cells from a card not up
    // ------------------------------------------------------------------------
    begin
      automatic Source s = sources[card_clear];
      automatic int clear_list[$] = '{card_clear};
      random_traffic(clear_list, 600, 60, 0, 0, 0, 0);
      quiesce("before clear", -1);
      for (int i = 0; i < 40; i++)
      send_flow_cell(flows[s.flows[i%3]], (i == 10) ? FateLost : FateOk, 1'b0);
      repeat (80) @(posedge clk);
      if (pool.size() != 0 || cur_item != null) fail("bench: clear test cells still in flight");
      if (s.dut_retired != s.retire_base + s.low)
        fail($sformatf(
             "before clear: card %0d retired %0d, expected %0d",
             s.card,
             s.dut_retired,
             s.retire_base + s.low
             ));
      peer_up[card_clear] <= 1'b0;
      repeat (4) @(posedge clk);
      for (int i = 0; i < 6; i++) send_flow_cell(flows[s.flows[i%3]], FateDown, 1'b0);
      repeat (60) @(posedge clk);
      clear_valid <= 1'b1;
      clear_card  <= card_t'(card_clear);
      model_clear(s);
      if (trace) $display("[%0d] CLEAR card %0d", cycle, card_clear);
      @(posedge clk);
      clear_valid <= 1'b0;
      repeat (clear_gap) @(posedge clk);
      peer_up[card_clear] <= 1'b1;
      @(posedge clk);
      random_traffic(clear_list, 1500, 50, 5, 0, 0, 5);
      quiesce("after clear", -1);
    end

    // ------------------------------------------------------------------------
    // Window jumps, then sequence-number wrap across holes
    // ------------------------------------------------------------------------
    begin
      automatic Source s = sources[card_wrap];
      automatic int runs[3] = '{7100, 7100, 2100};
      lenient = 1'b1;
      foreach (runs[r]) begin
        for (int i = 0; i < runs[r]; i++)
        launch(make_cell(flows[s.flows[i%2]], 1'b1, 1'b0), FateLost, 1'b0);
        launch(make_cell(flows[s.flows[0]], 1'b1, 1'b0), FateOk, 1'b0);
        @(posedge clk);
        quiesce($sformatf("window jump %0d", r), -1);
      end
      lenient = 1'b0;
      while (s.next_seq < 16450) begin
        automatic int seq_mod = s.next_seq % (1 << SeqW);
        automatic
        int
        fate = (seq_mod == 16383 || seq_mod == 1 || seq_mod == 16370) ? FateLost : FateOk;
        launch(make_cell(flows[s.flows[$urandom_range(1)]], 1'b1, 1'b0), fate, seq_mod == 5);
        pace();
      end
      quiesce("sequence wrap", -1);
    end

    // ------------------------------------------------------------------------
    // Final drain and accounting
    // ------------------------------------------------------------------------
    random_traffic(random_cards, 3000, 50, 4, 2, 2, 8);
    finish_flows(-1, 1);
    quiesce("final", -1);
    final_checks();
    if (late_count > 0)
      fail($sformatf("%0d cycles past a deadline, first: %s", late_count, late_first));
    $display("cells %0d, packets delivered %0d, removed %0d, peak held %0d", cells_sent,
             packets_delivered, packets_removed, peak_held);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  task automatic double_loss();
    int     card;
    Source  s;
    Flow    a;
    Flow    b;
    Flow    c;
    longint seen;
    do card = $urandom_range(126, 1); while (sources.exists(card));
    s = add_source(card, 3);
    a = flows[s.flows[0]];
    b = flows[s.flows[1]];
    c = flows[s.flows[2]];
    force_len_min = 2000;
    force_len_max = 2000;
    err_permille = 0;
    remove_unnamed = 1'b1;
    for (int i = 0; i < 3; i++) send_flow_cell(a, FateOk, 1'b0);
    for (int i = 0; i < 2; i++) send_flow_cell(b, FateOk, 1'b0);
    send_flow_cell(c, FateOk, 1'b0);
    if (a.cur == null) fail("bench: flow a has no open packet before its loss");
    if (c.cur == null || c.cur.cells.size() != 1)
      fail("bench: flow c has no packet open across the losses");
    seen = cycle;
    while (!a.d_open) begin
      if (cycle - seen > 500) fail("double loss: flow a never reported its open packet");
      @(posedge clk);
    end
    send_flow_cell(a, FateLost, 1'b0);
    send_flow_cell(b, FateLost, 1'b0);
    for (int i = 0; i < 12; i++) send_flow_cell(b, FateOk, 1'b0);
    finish_flows(card, 0);
    if (a.cur != null) kill_packet(a.cur.id);
    a.cur = null;

    // the first cell behind both holes makes the loss visible
    seen  = cycle;
    while (!s.vis.exists(
        6
    )) begin
      if (cycle - seen > 2000) fail("double loss: the holes never became visible");
      @(posedge clk);
    end
    seen = s.vis[6];
    while (cycle < seen + hole_timeout + SpecRemoveSlack + ObserveDelay + 1 + s.flows.size())
      @(posedge clk);
    $display("double loss: card %0d, flow a %0d/%0d open %0b, flow b %0d/%0d open %0b at cycle %0d",
             card, a.port, a.cls, a.d_open, b.port, b.cls, b.d_open, cycle);
    if (a.d_open)
      fail($sformatf(
           "double loss: the open packet of flow %0d/%0d/%0d, whose cell seq 6 was lost together with the cell seq 7 after it, is still open %0d cycles after the loss became visible (HOLE_TIMEOUT %0d + 32 + 1 a flow)",
           card,
           a.port,
           a.cls,
           cycle - seen,
           hole_timeout
           ));
    quiesce("double loss", card);
    final_checks();
    if (late_count > 0)
      fail($sformatf("%0d cycles past a deadline, first: %s", late_count, late_first));
  endtask

  // Flow a sends one cell, then loses the next 132 in a row, and flow b's
  // cells follow. The prev name of a's last loss is 131 cells ahead of a's
  // count, so it is stale and leaves the count at 1. Runs of this length take
  // one cycle a hole past the declaration bound.
  task automatic stale_name();
    int    card;
    Source s;
    Flow   a;
    Flow   b;
    do card = $urandom_range(126, 1); while (sources.exists(card));
    s = add_source(card, 2);
    a = flows[s.flows[0]];
    b = flows[s.flows[1]];
    force_len_min = 9216;
    force_len_max = 9216;
    err_permille = 0;
    remove_unnamed = 1'b1;
    DeclareSlack += 140;
    RemoveSlack += 140;
    send_flow_cell(a, FateOk, 1'b0);
    for (int i = 0; i < 132; i++) send_flow_cell(a, FateLost, 1'b0);
    if (a.cur != null) kill_packet(a.cur.id);
    a.cur         = null;
    force_len_min = 300;
    force_len_max = 300;
    for (int i = 0; i < 6; i++) send_flow_cell(b, FateOk, 1'b0);
    finish_flows(card, 0);
    quiesce("stale name", card);
    if (a.v_recv != 1)
      fail($sformatf("stale name: the view counts %0d cells of flow a, expected 1", a.v_recv));
    if (a.d_recv != 1)
      fail($sformatf(
           "stale name: flow %0d/%0d/%0d reports %0d cells received, expected 1 (the stale name counts nothing)",
           card,
           a.port,
           a.cls,
           a.d_recv
           ));
    final_checks();
    if (late_count > 0)
      fail($sformatf("%0d cycles past a deadline, first: %s", late_count, late_first));
  endtask

  task automatic final_checks();
    longint max_removed = 0;
    foreach (packets[id]) begin
      Packet p = packets[id];
      if (p.verdict == VerdictPending && !p.killed)
        fail($sformatf("packet %0d never completed", id));
      if (p.verdict == VerdictDeliver && !p.received)
        fail($sformatf("packet %0d never delivered", id));
      if (p.dut_epoch == dut_epoch && !p.received) max_removed++;
    end
    if (dut_discards < view_min || dut_discards > max_removed)
      fail(
          $sformatf(
          "%0d packets counted as removed, expected %0d to %0d", dut_discards, view_min, max_removed
          ));
    foreach (flows[i]) begin
      if (flows[i].d_open) fail($sformatf("flow %0d left open", i));
    end
    if (occ.total_pages != 0)
      fail($sformatf("%0d egress pages in use after the drain", occ.total_pages));
    if (tx_in_packet) fail("transmit stream ended inside a packet");
  endtask

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(peer)
    `FL_DIGEST(rcell_valid)
    `FL_DIGEST(rcell)
    `FL_DIGEST(seqinfo_valid)
    `FL_DIGEST(seqinfo)
    `FL_DIGEST(tx_ready)
    `FL_DIGEST(tx_port_ready)
  end

endmodule
