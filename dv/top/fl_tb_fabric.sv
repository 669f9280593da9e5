// ============================================================================
// fl_tb_fabric.sv : eight output-queued fabric planes
// ============================================================================

module fl_tb_fabric #(
  parameter int FICS = 8
) (
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 fic_rst_n    [FICS],
  input  int                   edges_since  [FICS],
  input  logic [7:0]           link_tx_valid[FICS],
  output logic [7:0]           link_tx_ready[FICS],
  input  logic [7:0][255:0]    link_tx_data [FICS],
  output logic [7:0]           link_rx_valid[FICS],
  input  logic [7:0]           link_rx_ready[FICS],
  output logic [7:0][255:0]    link_rx_data [FICS],
  output logic [7:0]           link_up      [FICS]
);

  import fl_tb_pkg::*;

  localparam int Planes = 8;
  localparam int Beats = 8;
  localparam real BeatShare = 0.69;
  localparam int FcSlack = 64;

  typedef struct {
    bit [2047:0] cell_bits;
    int          id;
    int          src;
    int          ctype;
    longint      t_in;
    bit          late;
  } held_t;

  // ==========================================================================
  // Plane state
  // ==========================================================================

  held_t       queue_q      [Planes][FICS][$];
  int          held_from    [Planes][FICS];
  int          data_from    [Planes][FICS];
  bit  [2047:0] in_cell     [Planes][FICS];
  int          in_beat      [Planes][FICS];
  bit          in_sync      [Planes][FICS];
  bit  [2047:0] out_cell    [Planes][FICS];
  int          out_beat     [Planes][FICS];
  int          out_id       [Planes][FICS];
  longint      last_reach   [Planes][FICS];
  int          delay        [Planes];
  bit  [127:0] reach_map    [Planes];
  bit          plane_up     [Planes];

  // Counts read by the testbench
  int          corrupt_sent [FICS][Planes];
  int          lost_cells   [5];
  int          data_cells_in;
  int          data_cells_from[FICS];
  int          ctrl_cells_from[FICS];
  int          data_cells_to[128];
  int          peak_held;

  // Directed losses and marked cells
  int          pair_src     = -1;
  int          pair_dst     = -1;
  int          pair_seq     = -1;
  int          pair_port    = -1;
  int          pair_cls     = -1;
  int          pair_next_port = -1;
  int          pair_next_cls  = -1;
  longint      pair_drop_time = -1;
  longint      pair_next_time = -1;
  longint      pair_visible   = -1;
  // Runs of lost cells from the first FIC to the second card, one armed at
  // a time (want: 0 any flows, 1 the first two differ, 2 the same flow)
  int          run_len      = 0;
  int          run_want     = 0;
  bit          run_armed    = 1'b0;
  int          run_made     = 0;
  int          run_first    = -1;
  int          run_open     = 0;
  longint      run_time     = -1;
  longint      run_visible  = -1;
  bit          corrupt_idle [Planes][FICS];
  bit          marked       [Planes][FICS];
  longint      marked_start [FICS];
  longint      marked_done  [FICS];
  bit          trace_cells;
  bit          trace_sessions;

  // Newest lost sequence number per card pair that no later cell has passed
  // yet, and the times of the last data cell out and the last hole shown
  int          hole_seq     [FICS][FICS];
  longint      hole_at      [FICS][FICS];
  bit          out_good     [Planes][FICS];
  longint      last_data_out;
  longint      last_visible;

  // Newest hole shown per card pair, until its timeout
  int          shown_seq    [FICS][FICS];
  longint      shown_at     [FICS][FICS];

  // Data cells sent per source FIC and destination FIC by sequence number
  // (valid, session, port, class, flow cell count), and the header fields
  // still waiting for the cell they name
  typedef struct {
    int          dst;
    int          need;
    int          back;
    bit [13:0]   fields;
    int          ctype;
    int          seq;
    longint      t_in;
  } name_check_t;

  localparam int NameWait = 20000;
  localparam int FreshSpan = 64;
  localparam int FreshWait = 2000;

  bit  [22:0]  sent_rec     [FICS][FICS][16384];
  longint      sent_at      [FICS][FICS][16384];
  bit  [7:0]   session      [FICS][FICS];
  name_check_t name_wait    [FICS][$];
  int          names_checked[3];
  int          names_expired;
  bit          in_reset     [FICS];

  // Cover point events
  int          cov_link_down_busy;
  int          cov_seq_wrap_hole;
  int          cov_voq_empty_credit;
  int          cov_jumbo_middle;
  int          cov_reach_change;
  int          cov_crc;
  int          cov_fc;
  int          cov_hole_shown;
  int          cov_late_grant[3];

  // ==========================================================================
  // Set-up
  // ==========================================================================

  task automatic setup();
    int order[Planes];
    trace_cells = $test$plusargs("trace_cells");
    trace_sessions = $test$plusargs("trace_sessions");
    for (int l = 0; l < Planes; l++) order[l] = l;
    for (int l = Planes - 1; l > 0; l--) begin
      int j = $urandom_range(l, 0);
      int t = order[l];
      order[l] = order[j];
      order[j] = t;
    end
    for (int l = 0; l < Planes; l++) begin
      delay[l] = 16 + (fl_tb_cfg::skew * order[l]) / (Planes - 1);
      if (l == fl_tb_cfg::slow_plane) delay[l] = fl_tb_cfg::slow_delay;
      plane_up[l]  = 1'b1;
      reach_map[l] = '0;
      for (int f = 0; f < fl_tb_cfg::fics; f++) reach_map[l][fl_tb_cfg::cards[f]] = 1'b1;
      for (int f = 0; f < FICS; f++) begin
        last_reach[l][f] = -1000000;
        out_beat[l][f]   = 0;
        out_id[l][f]     = 0;
        in_beat[l][f]    = 0;
        in_sync[l][f]    = 0;
      end
    end
    $display("fabric: plane delays %0d %0d %0d %0d %0d %0d %0d %0d", delay[0], delay[1], delay[2],
             delay[3], delay[4], delay[5], delay[6], delay[7]);
  endtask

  // ==========================================================================
  // Cell helpers
  // ==========================================================================

  function automatic bit [2047:0] idle_cell(int ctype);
    bit [2047:0] cell_bits = '0;
    cell_bits[1:0] = ctype[1:0];
    return cell_bits;
  endfunction

  function automatic void record_loss(held_t h, int reason);
    lost_cells[reason]++;
    if (h.ctype == 1) begin
      fl_model_cell_lost(h.id, reason, fl_tb_cfg::now);
      note_hole(h.cell_bits);
    end
  endfunction

  // ==========================================================================
  // Holes still to be declared
  // ==========================================================================

  function automatic int seq_ahead(int seq, int base);
    return (seq - base) & 16'h3FFF;
  endfunction

  function automatic void note_hole(bit [2047:0] cell_bits);
    int s = fl_tb_cfg::card_fic(int'(cell_bits[8:2]));
    int g = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    int seq = int'(cell_bits[29:16]);
    if (s < 0 || g < 0) return;
    fl_tb_removal::lost(s, g, seq, int'(cell_bits[32:30]) * 8 + int'(cell_bits[35:33]));
    if (hole_seq[s][g] < 0 || (seq_ahead(seq, hole_seq[s][g]) != 0 && seq_ahead(seq, hole_seq[s][g]) < 8192))
      hole_seq[s][g] = seq;
    hole_at[s][g] = fl_tb_cfg::now;
  endfunction

  // A hole is timed once a data cell beyond it, or a control cell whose
  // next sequence number lies beyond it, reaches its card
  function automatic void pass_hole(int g, bit [2047:0] cell_bits);
    int ctype = int'(cell_bits[1:0]);
    int s = fl_tb_cfg::card_fic(int'(cell_bits[8:2]));
    int ahead;
    if (ctype == 1) last_data_out = fl_tb_cfg::now;
    if (s < 0 || (ctype != 1 && ctype != 2) || hole_seq[s][g] < 0) return;
    ahead = seq_ahead(int'(cell_bits[29:16]), hole_seq[s][g]);
    if (ahead >= 1 && ahead < 8192) begin
      shown_seq[s][g] = hole_seq[s][g];
      shown_at[s][g]  = fl_tb_cfg::now;
      hole_seq[s][g] = -1;
      last_visible = fl_tb_cfg::now;
      cov_hole_shown++;
    end
  endfunction

  // A data cell whose sequence number has wrapped past a hole that is still
  // waiting for its timeout
  function automatic void wrap_check(int g, bit [2047:0] cell_bits);
    int s = fl_tb_cfg::card_fic(int'(cell_bits[8:2]));
    int seq = int'(cell_bits[29:16]);
    if (s < 0 || cell_bits[1:0] != 2'd1 || shown_seq[s][g] < 0) return;
    if (fl_tb_cfg::now > shown_at[s][g] + fl_tb_cfg::hole_timeout + 16) begin
      shown_seq[s][g] = -1;
      return;
    end
    if (seq < shown_seq[s][g] && seq_ahead(seq, shown_seq[s][g]) < 1024) begin
      cov_seq_wrap_hole++;
      shown_seq[s][g] = -1;
    end
  endfunction

  // Newest loss that no cell has passed yet, or -1
  function automatic longint unnamed_since();
    longint newest = -1;
    for (int s = 0; s < fl_tb_cfg::fics; s++)
      for (int g = 0; g < fl_tb_cfg::fics; g++) if (hole_seq[s][g] >= 0 && hole_at[s][g] > newest) newest = hole_at[s][g];
    return newest;
  endfunction

  // Data cells held in a plane or part way over a link
  function automatic int data_in_flight();
    int count = 0;
    for (int l = 0; l < Planes; l++)
      for (int f = 0; f < fl_tb_cfg::fics; f++) begin
        count += data_from[l][f];
        if (out_beat[l][f] != 0 && out_id[l][f] != 0) count++;
        if (in_beat[l][f] != 0 && in_cell[l][f][1:0] == 2'd1) count++;
      end
    return count;
  endfunction

  // ==========================================================================
  // Sequence numbers taken by a link
  // ==========================================================================

  // Every number a FIC gives toward a card must reach a plane, in a whole
  // cell or in one cut off inside the plane, unless its cell is counted in
  // UNREACH_DROP. A number is missing once NumberSpan later numbers have
  // been seen, or at the end of a drained run. A reset of either card ends
  // the check for the pair.
  localparam int NumberSpan = 2048;

  bit          number_seen [FICS][FICS][16384];
  longint      number_at   [FICS][FICS][16384];
  longint      number_low  [FICS][FICS];
  longint      number_top  [FICS][FICS];
  bit          number_on   [FICS][FICS];
  int          numbers_missing[FICS][FICS];
  int          numbers_twice;

  function automatic void number_take(int f, int g, int seq);
    int ahead;
    if (!number_on[f][g]) return;
    ahead = (seq - int'(number_low[f][g] % 16384)) & 16'h3FFF;
    if (ahead >= 8192 || number_seen[f][g][seq]) begin
      numbers_twice++;
      fl_tb_cfg::fail($sformatf("FIC %0d gave number %0d toward FIC %0d to two cells", f, seq, g));
      return;
    end
    number_seen[f][g][seq] = 1'b1;
    number_at[f][g][seq] = fl_tb_cfg::now;
    if (number_low[f][g] + ahead + 1 > number_top[f][g]) number_top[f][g] = number_low[f][g] + ahead + 1;
    number_advance(f, g, NumberSpan);
  endfunction

  function automatic void number_advance(int f, int g, int span);
    while (number_low[f][g] < number_top[f][g]) begin
      int seq = int'(number_low[f][g] % 16384);
      if (number_seen[f][g][seq]) begin
        number_seen[f][g][seq] = 1'b0;
      end else if (number_top[f][g] - number_low[f][g] > span) begin
        int next = (seq + 1) & 16'h3FFF;
        numbers_missing[f][g]++;
        $display("[%0d] fabric: FIC %0d gave number %0d toward FIC %0d to a cell no plane took (number %0d reached the plane at %0d)",
                 fl_tb_cfg::now, f, seq, g, next, number_seen[f][g][next] ? number_at[f][g][next] : longint'(-1));
      end else begin
        break;
      end
      number_low[f][g]++;
    end
  endfunction

  // Numbers still unseen at the end of a drained run
  function automatic void numbers_close();
    for (int f = 0; f < fl_tb_cfg::fics; f++)
      for (int g = 0; g < fl_tb_cfg::fics; g++) if (number_on[f][g]) number_advance(f, g, 0);
  endfunction

  // A card taken down clears its sequence numbers toward the peer without a
  // reset, so the check of the pair ends there and a new session begins
  function automatic void numbers_end(int f, int g);
    number_on[f][g] = 1'b0;
    session[f][g]++;
  endfunction

  // A card taken down and brought back numbers its cells toward the peer
  // from 0 again without a reset. The numbers of the old session that no
  // plane took are counted first.
  function automatic void numbers_restart(int f, int g);
    number_advance(f, g, 0);
    for (int q = 0; q < 16384; q++) number_seen[f][g][q] = 1'b0;
    number_low[f][g] = 0;
    number_top[f][g] = 0;
    session[f][g]++;
    for (int i = name_wait[f].size() - 1; i >= 0; i--) if (name_wait[f][i].dst == g) name_wait[f].delete(i);
  endfunction

  function automatic int numbers_missing_from(int f);
    int sum = 0;
    for (int g = 0; g < fl_tb_cfg::fics; g++) sum += numbers_missing[f][g];
    return sum;
  endfunction

  function automatic bit numbers_checked(int f);
    for (int g = 0; g < fl_tb_cfg::fics; g++) if (!number_on[f][g]) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // References to earlier data cells
  // ==========================================================================

  // A data or control cell names the data cells sent to its destination one
  // and two sequence numbers before its own (data) or before seq (control).
  // A name is compared once the bench has seen the named cell, since a cell
  // queued on a busy link reaches the plane after later ones.
  function automatic void name_compare(int f, name_check_t n, bit [22:0] rec);
    bit [13:0] want = {rec[13:11], rec[10:8], rec[7:0]};
    bit [13:0] got  = n.fields;
    bit        same = n.back == 1 ? got == want : got[13:8] == want[13:8];
    names_checked[n.back]++;
    if (!same)
      fl_tb_cfg::fail($sformatf("FIC %0d %s cell seq %0d to FIC %0d: prev%s names p%0d c%0d fcc %0d, seq %0d was p%0d c%0d fcc %0d",
                                f, n.ctype == 1 ? "data" : "control", n.seq, n.dst, n.back == 1 ? "" : "2",
                                got[13:11], got[10:8], got[7:0], n.need, want[13:11], want[10:8], want[7:0]));
  endfunction

  function automatic void name_expect(int f, int g, int ctype, int seq, int back, bit valid, bit [13:0] fields);
    int          need = (seq - back) & 16'h3FFF;
    bit [22:0]   rec  = sent_rec[f][g][need];
    bit          known = rec[22] && rec[21:14] == session[f][g];
    name_check_t n;
    n.dst = g;
    n.need = need;
    n.back = back;
    n.fields = fields;
    n.ctype = ctype;
    n.seq = seq;
    n.t_in = fl_tb_cfg::now;
    if (!valid) begin
      if (known)
        fl_tb_cfg::fail($sformatf("FIC %0d cell seq %0d to FIC %0d: prev%s_valid clear, but seq %0d was sent", f, seq, g,
                                  back == 1 ? "" : "2", need));
      return;
    end
    if (known) name_compare(f, n, rec);
    else name_wait[f].push_back(n);
  endfunction

  function automatic void name_record(int f, bit [2047:0] cell_bits);
    int g = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    int seq = int'(cell_bits[29:16]);
    int ctype = int'(cell_bits[1:0]);
    if (g < 0 || (ctype != 1 && ctype != 2)) return;

    // A new session starts its numbers at 0 with no data cell before. Its
    // next few cells can reach the plane first on other links, so those are
    // kept when the old numbers are forgotten.
    if (ctype == 1 && seq == 0 && !cell_bits[68] && !cell_bits[79]) name_fresh(f, g);
    name_expect(f, g, ctype, seq, 1, cell_bits[68], {cell_bits[56:54], cell_bits[59:57], cell_bits[67:60]});
    name_expect(f, g, ctype, seq, 2, cell_bits[79], {cell_bits[75:73], cell_bits[78:76], 8'd0});
    if (ctype != 1) return;

    number_take(f, g, seq);
    sent_rec[f][g][seq] = {1'b1, session[f][g], cell_bits[32:30], cell_bits[35:33], cell_bits[43:36]};
    sent_at[f][g][seq]  = fl_tb_cfg::now;
    sent_rec[f][g][(seq+8192)&16'h3FFF] = '0;
    for (int i = name_wait[f].size() - 1; i >= 0; i--) begin
      name_check_t n = name_wait[f][i];
      if (n.dst == g && n.need == seq) begin
        name_compare(f, n, sent_rec[f][g][seq]);
        name_wait[f].delete(i);
      end else if (fl_tb_cfg::now > n.t_in + NameWait) begin
        // the named cell was discarded in its FIC after taking its number
        names_expired++;
        if (names_expired <= 4)
          $display("[%0d] fabric: FIC %0d %s cell seq %0d to FIC %0d named seq %0d, never seen", fl_tb_cfg::now, f,
                   n.ctype == 1 ? "data" : "control", n.seq, n.dst, n.need);
        name_wait[f].delete(i);
      end
    end
  endfunction

  function automatic void name_fresh(int f, int g);
    for (int q = 0; q < 16384; q++)
      if (q == 0 || q >= FreshSpan || sent_at[f][g][q] < fl_tb_cfg::now - FreshWait) sent_rec[f][g][q] = '0;
    for (int i = name_wait[f].size() - 1; i >= 0; i--)
      if (name_wait[f][i].dst == g && name_wait[f][i].need >= FreshSpan) name_wait[f].delete(i);
  endfunction

  function automatic void name_session(int f, int g);
    session[f][g]++;
    if (number_top[f][g] > 0) number_on[f][g] = 1'b0;
    for (int i = name_wait[f].size() - 1; i >= 0; i--) if (name_wait[f][i].dst == g) name_wait[f].delete(i);
  endfunction

  // A reset of either card ends the sessions between them
  function automatic void name_reset(int f);
    for (int g = 0; g < fl_tb_cfg::fics; g++) begin
      name_session(f, g);
      name_session(g, f);
    end
  endfunction

  // ==========================================================================
  // Two lost cells in a row
  // ==========================================================================

  // The last cell of the first packet of flow (0, pair_fcc) toward the second
  // card is dropped, then the cell with the next sequence number toward that
  // card, wherever it is.
  function automatic bit pair_drop(held_t h);
    int src  = int'(h.cell_bits[8:2]);
    int dst  = int'(h.cell_bits[15:9]);
    int seq  = int'(h.cell_bits[29:16]);
    int port = int'(h.cell_bits[32:30]);
    int cls  = int'(h.cell_bits[35:33]);
    int fcc  = int'(h.cell_bits[43:36]);
    if (fl_tb_cfg::pair_fcc < 0 || fl_tb_cfg::fics < 2) return 1'b0;
    if (fl_tb_cfg::pair_a_time < 0 && src == fl_tb_cfg::cards[0] && dst == fl_tb_cfg::cards[1] && port == 0)
      fl_tb_cfg::pair_a_time = fl_tb_cfg::now;
    if (pair_seq < 0 && src == fl_tb_cfg::cards[0] && dst == fl_tb_cfg::cards[1] && port == 0 && cls == 0 &&
        fcc == fl_tb_cfg::pair_fcc) begin
      pair_src = src;
      pair_dst = dst;
      pair_seq = seq;
      pair_port = port;
      pair_cls = cls;
      pair_drop_time = fl_tb_cfg::now;
      $display("[%0d] fabric: dropping cell seq %0d of flow p%0d c%0d fcc %0d", fl_tb_cfg::now, seq, port, cls, fcc);
      record_loss(h, LossDrop);
      pair_pull_next();
      return 1'b1;
    end
    if (pair_seq >= 0 && pair_next_time < 0 && src == pair_src && dst == pair_dst && seq == ((pair_seq + 1) & 16'h3FFF)) begin
      pair_next_port = port;
      pair_next_cls = cls;
      pair_next_time = fl_tb_cfg::now;
      $display("[%0d] fabric: dropping the next cell seq %0d of flow p%0d c%0d", fl_tb_cfg::now, seq, port, cls);
      record_loss(h, LossDrop);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // The next cell may have overtaken the first on another plane
  function automatic void pair_pull_next();
    int g = fl_tb_cfg::card_fic(pair_dst);
    for (int l = 0; l < Planes; l++)
      for (int i = 0; i < queue_q[l][g].size(); i++) begin
        held_t h = queue_q[l][g][i];
        if (h.ctype == 1 && int'(h.cell_bits[8:2]) == pair_src && int'(h.cell_bits[29:16]) == ((pair_seq + 1) & 16'h3FFF)) begin
          queue_q[l][g].delete(i);
          held_from[l][h.src]--;
          data_from[l][h.src]--;
          void'(pair_drop(h));
          return;
        end
      end
  endfunction

  // A hole shows once a data cell beyond both lost cells, or a control cell
  // whose next sequence number lies beyond the first, reaches the card
  function automatic void pair_watch(bit [2047:0] cell_bits);
    int ctype = int'(cell_bits[1:0]);
    int ahead = (int'(cell_bits[29:16]) - pair_seq) & 16'h3FFF;
    if (pair_seq < 0 || pair_visible >= 0 || int'(cell_bits[8:2]) != pair_src || int'(cell_bits[15:9]) != pair_dst)
      return;
    if ((ctype == 1 && ahead >= 2 && ahead < 8192) || (ctype == 2 && ahead >= 1 && ahead < 8192))
      pair_visible = fl_tb_cfg::now + 1;
  endfunction

  // ==========================================================================
  // Runs of lost cells beside an open flow
  // ==========================================================================

  function automatic int find_queued(int src_card, int g, int seq, output int plane);
    plane = -1;
    for (int l = 0; l < Planes; l++)
      for (int i = 0; i < queue_q[l][g].size(); i++)
        if (queue_q[l][g][i].ctype == 1 && int'(queue_q[l][g][i].cell_bits[8:2]) == src_card &&
            int'(queue_q[l][g][i].cell_bits[29:16]) == seq) begin
          plane = l;
          return i;
        end
    return -1;
  endfunction

  // A data cell from the first FIC to the second card whose run_len - 1
  // predecessors still wait in the planes is dropped with them, if their
  // flows are as wanted and another flow of the source holds a packet open
  // across the run. The model keeps those packets for the end of the test.
  function automatic bit run_drop(held_t h);
    int src = int'(h.cell_bits[8:2]);
    int dst = int'(h.cell_bits[15:9]);
    int seq = int'(h.cell_bits[29:16]);
    int g = fl_tb_cfg::card_fic(dst);
    int first;
    int plane;
    int index;
    int flow[4];
    if (!run_armed || run_len < 2 || run_len > 4 || fl_tb_cfg::fics < 2) return 1'b0;
    if (src != fl_tb_cfg::cards[0] || dst != fl_tb_cfg::cards[1]) return 1'b0;
    first = (seq - run_len + 1) & 16'h3FFF;
    for (int k = 0; k < run_len - 1; k++) begin
      index = find_queued(src, g, (first + k) & 16'h3FFF, plane);
      if (index < 0) return 1'b0;
      flow[k] = int'(queue_q[plane][g][index].cell_bits[35:30]);
    end
    flow[run_len-1] = int'(h.cell_bits[35:30]);
    if (run_want == 1 && flow[0] == flow[1]) return 1'b0;
    if (run_want == 2 && flow[0] != flow[1]) return 1'b0;
    if (fl_model_run_watch(src, dst, first, run_len, 0) < 1) return 1'b0;
    run_open = fl_model_run_watch(src, dst, first, run_len, 1);

    for (int k = 0; k < run_len - 1; k++) begin
      held_t q;
      index = find_queued(src, g, (first + k) & 16'h3FFF, plane);
      q = queue_q[plane][g][index];
      queue_q[plane][g].delete(index);
      held_from[plane][q.src]--;
      data_from[plane][q.src]--;
      record_loss(q, LossDrop);
    end
    record_loss(h, LossDrop);
    $display("[%0d] fabric: dropping seq %0d to %0d of %0d>%0d, flows (p, c)%s, %0d other flows open", fl_tb_cfg::now,
             first, seq, src, dst, run_flows(flow), run_open);
    run_first   = first;
    run_time    = fl_tb_cfg::now;
    run_visible = -1;
    run_armed   = 1'b0;
    run_made++;
    return 1'b1;
  endfunction

  function automatic string run_flows(int flow[4]);
    string text = "";
    for (int k = 0; k < run_len; k++) text = {text, $sformatf(" (%0d, %0d)", flow[k] % 8, flow[k] / 8)};
    return text;
  endfunction

  // The run shows once a data cell beyond it, or a control cell whose next
  // sequence number lies beyond its first, reaches the card
  function automatic void run_seen(bit [2047:0] cell_bits);
    int ctype = int'(cell_bits[1:0]);
    int ahead = (int'(cell_bits[29:16]) - run_first) & 16'h3FFF;
    if (run_first < 0 || run_visible >= 0 || int'(cell_bits[8:2]) != fl_tb_cfg::cards[0] ||
        int'(cell_bits[15:9]) != fl_tb_cfg::cards[1])
      return;
    if ((ctype == 1 && ahead >= run_len && ahead < 8192) || (ctype == 2 && ahead >= 1 && ahead < 8192))
      run_visible = fl_tb_cfg::now + 1;
  endfunction

  // ==========================================================================
  // Grants held across a session event
  // ==========================================================================

  // Control cells with a grant entry from late_src to late_dst that enter a
  // plane in [late_from, late_until) wait beside it until late_release. A
  // grant entry delivered from late_after on counts for cover point
  // late_form (0 card taken down, 1 card restarted, 2 source reset).
  typedef struct {
    held_t h;
    int    plane;
  } late_t;

  localparam int LateCells = 4;

  late_t       late_q       [$];
  int          late_src     = -1;
  int          late_dst     = -1;
  int          late_form    = -1;
  longint      late_from    = -1;
  longint      late_until   = -1;
  longint      late_release = -1;
  longint      late_after   = -1;
  int          late_taken   = 0;
  int          late_entries = 0;

  function automatic int grant_entries(bit [2047:0] cell_bits);
    int count = 0;
    for (int e = 0; e < int'(cell_bits[53:49]) && e < 30; e++) if (cell_bits[96+64*e+:4] == 4'd2) count++;
    return count;
  endfunction

  function automatic void late_hold(int src, int dst, int form, longint take_from, longint take_until,
                                    longint free_at, longint count_from);
    if (free_at - take_from >= fl_tb_cfg::lifetime)
      fl_tb_cfg::fail($sformatf("a grant held from %0d to %0d would outlive the fabric's lifetime", take_from, free_at));
    late_src     = src;
    late_dst     = dst;
    late_form    = form;
    late_from    = take_from;
    late_until   = take_until;
    late_release = free_at;
    late_after   = count_from;
    $display("[%0d] fabric: grants from FIC %0d to FIC %0d entering from %0d to %0d are held until %0d",
             fl_tb_cfg::now, src, dst, take_from, take_until, free_at);
  endfunction

  function automatic bit late_take(int l, int f, int g, held_t h);
    late_t entry;
    if (f != late_src || g != late_dst || fl_tb_cfg::now < late_from || fl_tb_cfg::now >= late_until) return 1'b0;
    if (late_taken >= LateCells || grant_entries(h.cell_bits) == 0) return 1'b0;
    h.late      = 1'b1;
    entry.h     = h;
    entry.plane = l;
    late_q.push_back(entry);
    late_taken++;
    $display("[%0d] fabric: holding a control cell with %0d grant entries from FIC %0d to FIC %0d on plane %0d",
             fl_tb_cfg::now, grant_entries(h.cell_bits), f, g, l);
    return 1'b1;
  endfunction

  // Held cells go to the head of their plane's queue, still within their
  // lifetime
  function automatic void late_free();
    while (late_q.size() > 0) begin
      late_t entry = late_q.pop_front();
      if (!plane_up[entry.plane]) continue;
      queue_q[entry.plane][late_dst].push_front(entry.h);
      held_from[entry.plane][entry.h.src]++;
    end
    late_release = -1;
  endfunction

  function automatic void late_out(int g, held_t h);
    int entries = grant_entries(h.cell_bits);
    $display("[%0d] fabric: a held control cell with %0d grant entries from FIC %0d reaches FIC %0d (entered at %0d)",
             fl_tb_cfg::now, entries, h.src, g, h.t_in);
    if (fl_tb_cfg::now < late_after || late_form < 0) return;
    late_entries += entries;
    cov_late_grant[late_form] += entries;
  endfunction

  // ==========================================================================
  // Credit of each session
  // ==========================================================================

  // Per source FIC s, destination FIC d and flow ({class, port}): the newest
  // granted that d's current session delivered to s, and the data cells s
  // sent in its current session toward d. A session's grants count from
  // grant_epoch, or from d's next acknowledgement to s while ack_wait is
  // set. Its cells count from s's first data cell toward d numbered 0 with
  // no earlier cell named.
  bit          credit_check = 1'b0;
  int          session_granted[FICS][FICS][64];
  int          session_sent   [FICS][FICS][64];
  longint      grant_epoch    [FICS][FICS];
  bit          ack_wait       [FICS][FICS];
  bit          sent_wait      [FICS][FICS];
  int          credit_compared = 0;
  int          credit_spent    = 0;

  function automatic void session_restart(int s, int d, bit wait_ack);
    for (int k = 0; k < 64; k++) begin
      session_granted[s][d][k] = 0;
      session_sent[s][d][k]    = 0;
    end
    grant_epoch[s][d] = fl_tb_cfg::now;
    ack_wait[s][d]    = wait_ack;
    sent_wait[s][d]   = 1'b1;
  endfunction

  // A reset of r ends its sessions with every card, itself included. Its
  // own grants start again at once, those of a peer that keeps running only
  // with the peer's acknowledgement at the end of its quarantine of r.
  function automatic void session_reset(int r);
    session_restart(r, r, 1'b0);
    for (int x = 0; x < fl_tb_cfg::fics; x++)
      if (x != r) begin
        session_restart(x, r, 1'b0);
        session_restart(r, x, fic_rst_n[x]);
      end
  endfunction

  function automatic int session_total(int s, int d);
    int sum = 0;
    for (int k = 0; k < 64; k++) sum += session_sent[s][d][k];
    return sum;
  endfunction

  function automatic void session_ctrl_in(int d, bit [2047:0] cell_bits);
    int s = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    if (s < 0 || cell_bits[71:70] != 2'd2 || !ack_wait[s][d]) return;
    ack_wait[s][d]    = 1'b0;
    grant_epoch[s][d] = fl_tb_cfg::now;
  endfunction

  function automatic void session_grants(int s, held_t h);
    int d = h.src;
    if (ack_wait[s][d] || h.t_in < grant_epoch[s][d]) return;
    for (int e = 0; e < int'(h.cell_bits[53:49]) && e < 30; e++) begin
      bit [63:0] word = h.cell_bits[96+64*e+:64];
      int        flow = int'(word[9:4]);
      if (word[3:0] == 4'd2 && int'(word[27:10]) > session_granted[s][d][flow])
        session_granted[s][d][flow] = int'(word[27:10]);
    end
  endfunction

  function automatic void session_data(int s, bit [2047:0] cell_bits);
    int d = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    int flow = int'(cell_bits[35:30]);
    if (d < 0) return;
    if (sent_wait[s][d]) begin
      if (cell_bits[29:16] != 0 || cell_bits[68] || cell_bits[79]) return;
      sent_wait[s][d] = 1'b0;
    end
    session_sent[s][d][flow]++;
    if (!credit_check) return;
    credit_compared++;
    if (session_sent[s][d][flow] == session_granted[s][d][flow]) credit_spent++;
    if (session_sent[s][d][flow] > session_granted[s][d][flow])
      fl_tb_cfg::fail($sformatf("FIC %0d sent cell %0d of flow p%0d c%0d toward FIC %0d of this session, which granted %0d",
                                s, session_sent[s][d][flow], flow % 8, flow / 8, d, session_granted[s][d][flow]));
  endfunction

  // ==========================================================================
  // Counts of each VOQ session
  // ==========================================================================

  // A session of FIC s toward FIC d starts at the reset of s and at each
  // acknowledgement that s sends d at the end of a quarantine, because the
  // clear that goes with it zeroes the counts of s's VOQs toward d and its
  // sequence number. An acknowledgement within 2L + T of the one before
  // answers a repeated request and clears nothing. The statuses the clear
  // owes may leave on other links ahead of the acknowledgement, so those
  // that entered a plane up to AckGrace cycles before it count for the new
  // session. The quarantine ahead of the clear leaves no status of the old
  // session that late. A data cell numbered 0 that names no earlier cell,
  // in a session that has already carried data, starts a session whose
  // acknowledgement never reached a plane (a card that was taken down).
  //
  // Per VOQ, every data cell's flow cell count must be the number of data
  // cells before it in the session, taken in sequence-number order, and
  // every status must report no more sent and returned than the session
  // has granted. The first status of the session must report sent and
  // returned of zero.
  localparam int AckGrace = 256;
  localparam int WindowSlack = 64;
  localparam int SkipSpan = 2048;
  localparam int CountMask = 18'h3FFFF;
  localparam int ShownPerSession = 8;

  typedef struct {
    bit [63:0] word;
    longint    t_in;
  } status_t;

  typedef struct {
    int        seq;
    bit [29:0] rec;
    longint    t_in;
  } stray_t;

  longint      restart_window;
  longint      ack_last     [FICS][FICS];
  int          next_seq     [FICS][FICS];
  int          pending      [FICS][FICS];
  // valid, flow, count, then the prev fields: valid, flow, count
  bit  [29:0]  pending_rec  [FICS][FICS][16384];
  int          cells_before [FICS][FICS][64];
  bit          cells_known  [FICS][FICS][64];
  bit          status_owed  [FICS][FICS][64];
  int          voq_granted  [FICS][FICS][64];
  int          count_errors [FICS][FICS];
  status_t     recent       [FICS][FICS][$];
  stray_t      stray        [FICS][FICS][$];
  int          ack_sessions [FICS][FICS];
  int          firsts_of    [FICS][FICS];
  int          first_cells  [FICS][FICS];
  int          voq_sessions;
  int          counts_checked;
  int          counts_wrong;
  int          statuses_checked;
  int          firsts_checked;
  int          numbers_passed;

  function automatic bit count_newer(int a, int b);
    int ahead = (a - b) & CountMask;
    return ahead >= 1 && ahead < (CountMask + 1) / 2;
  endfunction

  // The VOQs keep their owed first status and their grants when the
  // session's start was not seen
  function automatic void voq_start(int s, int d, bit seen);
    voq_flush(s, d);
    next_seq[s][d] = 0;
    count_errors[s][d] = 0;
    for (int k = 0; k < 64; k++) begin
      cells_before[s][d][k] = 0;
      cells_known[s][d][k]  = 1'b1;
      if (seen) begin
        status_owed[s][d][k] = 1'b1;
        voq_granted[s][d][k] = 0;
      end
    end
    voq_sessions++;
  endfunction

  // The model's flow counts start again with the session. Cells of a new
  // session whose start was not seen may reach a plane ahead of its number
  // 0, and those kept aside are taken into it.
  function automatic void voq_restart(int s, int d, bit seen);
    voq_start(s, d, seen);
    fl_model_count_restart(s, d);
    if (!seen)
      foreach (stray[s][d][i])
        if (stray[s][d][i].t_in >= fl_tb_cfg::now - FreshWait && !pending_rec[s][d][stray[s][d][i].seq][29]) begin
          pending_rec[s][d][stray[s][d][i].seq] = stray[s][d][i].rec;
          pending[s][d]++;
        end
    stray[s][d].delete();
  endfunction

  function automatic void voq_reset(int s);
    for (int d = 0; d < fl_tb_cfg::fics; d++) begin
      voq_start(s, d, 1'b1);
      ack_last[s][d] = -1;
      recent[s][d].delete();
      stray[s][d].delete();
    end
  endfunction

  function automatic void voq_count(int s, int d, int seq, bit [5:0] flow, bit [7:0] fcc, string how);
    string text;
    if (!cells_known[s][d][flow]) begin
      cells_before[s][d][flow] = int'(fcc) + 1;
      cells_known[s][d][flow]  = 1'b1;
      return;
    end
    counts_checked++;
    if (cells_before[s][d][flow] == 0) first_cells[s][d]++;
    if (fcc != cells_before[s][d][flow][7:0]) begin
      // one failure a session, the rest are shown and counted
      text = $sformatf("FIC %0d data cell seq %0d%s toward FIC %0d, VOQ p%0d c%0d: flow cell count %0d, but %0d cells of the VOQ went before it in the session",
                       s, seq, how, d, flow[2:0], flow[5:3], fcc, cells_before[s][d][flow]);
      counts_wrong++;
      if (count_errors[s][d] == 0) fl_tb_cfg::fail(text);
      else if (count_errors[s][d] < ShownPerSession) $display("[%0d] also: %s", fl_tb_cfg::now, text);
      count_errors[s][d]++;
      cells_before[s][d][flow] = int'(fcc);
    end
    cells_before[s][d][flow]++;
  endfunction

  // A number that no plane took belongs to a cell discarded as unreachable,
  // which the next cell's prev fields still name
  function automatic void voq_next(int s, int d);
    int        seq = next_seq[s][d];
    bit [29:0] rec = pending_rec[s][d][seq];
    bit [29:0] after = pending_rec[s][d][(seq+1)&16'h3FFF];
    if (rec[29]) begin
      pending_rec[s][d][seq] = '0;
      pending[s][d]--;
      voq_count(s, d, seq, rec[28:23], rec[22:15], "");
    end else if (after[29] && after[14]) begin
      numbers_passed++;
      voq_count(s, d, seq, after[13:8], after[7:0], " (named by the next cell)");
    end else begin
      numbers_passed++;
      for (int k = 0; k < 64; k++) cells_known[s][d][k] = 1'b0;
    end
    next_seq[s][d] = (seq + 1) & 16'h3FFF;
  endfunction

  function automatic void voq_flush(int s, int d);
    for (int k = 0; k < 16384 && pending[s][d] > 0; k++) voq_next(s, d);
  endfunction

  // A low number far from the session's next one is kept aside, as the
  // first cells of a session whose acknowledgement was not seen
  function automatic void voq_data(int s, bit [2047:0] cell_bits);
    int        d = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    int        seq = int'(cell_bits[29:16]);
    int        ahead;
    bit [29:0] rec;
    stray_t    early;
    if (d < 0) return;
    if (seq == 0 && !cell_bits[68] && !cell_bits[79] && next_seq[s][d] != 0) begin
      $display("[%0d] fabric: FIC %0d numbers its cells toward FIC %0d from 0 again, no acknowledgement was seen",
               fl_tb_cfg::now, s, d);
      voq_restart(s, d, 1'b0);
    end
    rec = {1'b1, cell_bits[35:30], cell_bits[43:36], cell_bits[68], cell_bits[59:54], cell_bits[67:60]};
    ahead = (seq - next_seq[s][d]) & 16'h3FFF;
    if (ahead >= SkipSpan && seq < FreshSpan) begin
      early.seq  = seq;
      early.rec  = rec;
      early.t_in = fl_tb_cfg::now;
      stray[s][d].push_back(early);
      while (stray[s][d].size() > FreshSpan) void'(stray[s][d].pop_front());
      return;
    end
    if (ahead >= 8192 || pending_rec[s][d][seq][29]) return;
    pending_rec[s][d][seq] = rec;
    pending[s][d]++;
    while (pending[s][d] > 0 && (pending_rec[s][d][next_seq[s][d]][29] ||
           (((seq - next_seq[s][d]) & 16'h3FFF) >= SkipSpan && ((seq - next_seq[s][d]) & 16'h3FFF) < 8192)))
      voq_next(s, d);
  endfunction

  function automatic void voq_status(int s, int d, bit [63:0] word);
    int  flow = int'(word[9:4]);
    int  demand = int'(word[27:10]);
    int  sent = int'(word[45:28]);
    int  returned = int'(word[63:46]);
    bit  wrong = 1'b0;
    statuses_checked++;
    if (trace_sessions && status_owed[s][d][flow])
      $display("[%0d] fabric: FIC %0d first status of p%0d c%0d toward FIC %0d: demand %0d sent %0d returned %0d",
               fl_tb_cfg::now, s, flow % 8, flow / 8, d, demand, sent, returned);
    if (status_owed[s][d][flow]) begin
      status_owed[s][d][flow] = 1'b0;
      firsts_checked++;
      firsts_of[s][d]++;
      if (sent != 0 || returned != 0) begin
        wrong = 1'b1;
        fl_tb_cfg::fail($sformatf("FIC %0d first status of VOQ p%0d c%0d toward FIC %0d after its clear: demand %0d sent %0d returned %0d, not sent 0 and returned 0",
                                  s, flow % 8, flow / 8, d, demand, sent, returned));
      end
    end
    if (!wrong && count_newer((sent + returned) & CountMask, voq_granted[s][d][flow]))
      fl_tb_cfg::fail($sformatf("FIC %0d status of VOQ p%0d c%0d toward FIC %0d: sent %0d returned %0d, but the session granted only %0d",
                                s, flow % 8, flow / 8, d, sent, returned, voq_granted[s][d][flow]));
  endfunction

  function automatic void voq_ack(int s, int d);
    bit clears = ack_last[s][d] < 0 || fl_tb_cfg::now - ack_last[s][d] > restart_window + WindowSlack;
    if (trace_sessions)
      $display("[%0d] fabric: FIC %0d acknowledges FIC %0d (%s)", fl_tb_cfg::now, s, d,
               clears ? "new session" : $sformatf("repeat, %0d cycles after the last", fl_tb_cfg::now - ack_last[s][d]));
    ack_last[s][d] = fl_tb_cfg::now;
    if (!clears) return;
    voq_restart(s, d, 1'b1);
    ack_sessions[s][d]++;
    foreach (recent[s][d][i]) if (recent[s][d][i].t_in >= fl_tb_cfg::now - AckGrace) voq_status(s, d, recent[s][d][i].word);
  endfunction

  function automatic void voq_ctrl(int s, bit [2047:0] cell_bits);
    int d = fl_tb_cfg::card_fic(int'(cell_bits[15:9]));
    if (d < 0) return;
    if (cell_bits[71:70] == 2'd2) voq_ack(s, d);
    while (recent[s][d].size() > 0 && recent[s][d][0].t_in < fl_tb_cfg::now - AckGrace) void'(recent[s][d].pop_front());
    for (int e = 0; e < int'(cell_bits[53:49]) && e < 30; e++) begin
      status_t entry;
      entry.word = cell_bits[96+64*e+:64];
      entry.t_in = fl_tb_cfg::now;
      if (entry.word[3:0] != 4'd1) continue;
      recent[s][d].push_back(entry);
      voq_status(s, d, entry.word);
    end
  endfunction

  // Grant entries delivered to FIC s from FIC d
  function automatic void voq_grants(int s, held_t h);
    int d = h.src;
    for (int e = 0; e < int'(h.cell_bits[53:49]) && e < 30; e++) begin
      bit [63:0] word = h.cell_bits[96+64*e+:64];
      int        flow = int'(word[9:4]);
      if (word[3:0] == 4'd2 && count_newer(int'(word[27:10]), voq_granted[s][d][flow]))
        voq_granted[s][d][flow] = int'(word[27:10]);
    end
  endfunction

  // Cells still waiting for an earlier number at the end of a run
  function automatic void voq_close();
    for (int s = 0; s < fl_tb_cfg::fics; s++) for (int d = 0; d < fl_tb_cfg::fics; d++) voq_flush(s, d);
  endfunction

  // ==========================================================================
  // One lost cell chosen by its sequence number
  // ==========================================================================

  // The first data cell that takes number drop_seq toward any card is
  // dropped, here to put a hole across the wrap of the 14-bit numbers
  longint      seq_drop_at   = -1;

  function automatic bit seq_drop(held_t h);
    int seq = int'(h.cell_bits[29:16]);
    if (fl_tb_cfg::drop_seq < 0 || seq_drop_at >= 0 || seq != fl_tb_cfg::drop_seq) return 1'b0;
    seq_drop_at = fl_tb_cfg::now;
    $display("[%0d] fabric: dropping seq %0d of %0d>%0d p%0d c%0d fcc %0d", fl_tb_cfg::now, seq, h.cell_bits[8:2],
             h.cell_bits[15:9], h.cell_bits[32:30], h.cell_bits[35:33], h.cell_bits[43:36]);
    record_loss(h, LossDrop);
    return 1'b1;
  endfunction

  // ==========================================================================
  // Cards no link reaches, and cards taken down
  // ==========================================================================

  // The map each plane last sent each FIC, and the cycle from which none of
  // them has held a card that one of them held before. A FIC must send such
  // a card no data cell once the last of those maps has arrived (interface,
  // fabric transmit). ReachSlack covers the eight beats of that map and of
  // a cell whose first beat left before it.
  localparam int ReachSlack = 96;

  bit  [127:0] map_out      [Planes][FICS];
  bit          card_reached [FICS][FICS];
  longint      lost_since   [FICS][FICS];
  int          unreach_sent [FICS][FICS];

  function automatic void reach_seen(int g);
    for (int d = 0; d < fl_tb_cfg::fics; d++) begin
      bit held = 1'b0;
      for (int l = 0; l < Planes; l++) if (map_out[l][g][fl_tb_cfg::cards[d]]) held = 1'b1;
      if (held) lost_since[g][d] = -1;
      else if (card_reached[g][d] && lost_since[g][d] < 0) lost_since[g][d] = fl_tb_cfg::now;
      card_reached[g][d] = held;
    end
  endfunction

  // From the cycle a FIC is seen to take a card down until the card's
  // acknowledgement reaches it, the FIC sends the card no data cell, and
  // after it numbers them from 0 with no earlier cell (protocol, restart).
  // Cells placed on other links after number 0 can reach a plane ahead of
  // it, so it must come within the first FreshCells.
  localparam int FreshCells = 32;
  longint      taken_down   [FICS][FICS];
  longint      acked_at     [FICS][FICS];
  bit          renumbered   [FICS][FICS];
  int          early_cells  [FICS][FICS];
  int          later_cells  [FICS][FICS];
  int          pair_cells   [FICS][FICS];

  function automatic void peer_taken_down(int s, int d);
    taken_down[s][d]  = fl_tb_cfg::now;
    acked_at[s][d]    = -1;
    renumbered[s][d]  = 1'b0;
    early_cells[s][d] = 0;
    later_cells[s][d] = 0;
  endfunction

  function automatic void peer_ack_out(int g, bit [2047:0] cell_bits);
    int d = fl_tb_cfg::card_fic(int'(cell_bits[8:2]));
    if (d < 0 || cell_bits[71:70] != 2'd2 || taken_down[g][d] < 0 || acked_at[g][d] >= 0) return;
    acked_at[g][d] = fl_tb_cfg::now;
  endfunction

  function automatic void peer_data_in(int l, int f, int g, bit [2047:0] cell_bits);
    int seq = int'(cell_bits[29:16]);
    pair_cells[f][g]++;
    if (lost_since[f][g] >= 0 && fl_tb_cfg::now > lost_since[f][g] + ReachSlack) begin
      unreach_sent[f][g]++;
      if (unreach_sent[f][g] == 1)
        fl_tb_cfg::fail($sformatf("FIC %0d sent data cell seq %0d toward FIC %0d on link %0d, though no plane's map has held the card since cycle %0d",
                                  f, seq, g, l, lost_since[f][g]));
    end
    if (taken_down[f][g] < 0) return;
    if (acked_at[f][g] < 0) begin
      early_cells[f][g]++;
      if (early_cells[f][g] <= 4)
        fl_tb_cfg::fail($sformatf("FIC %0d sent data cell seq %0d toward FIC %0d on link %0d after taking the card down (seen at cycle %0d) and before its acknowledgement",
                                  f, seq, g, l, taken_down[f][g]));
      return;
    end
    later_cells[f][g]++;
    if (renumbered[f][g]) return;
    if (seq == 0 && !cell_bits[68] && !cell_bits[79]) renumbered[f][g] = 1'b1;
    else if (later_cells[f][g] == FreshCells)
      fl_tb_cfg::fail($sformatf("none of FIC %0d's first %0d data cells toward FIC %0d after the card came back is seq 0 with no earlier cell (the last is seq %0d)",
                                f, FreshCells, g, seq));
  endfunction

  // ==========================================================================
  // Place-stage stall sequence
  // ==========================================================================

  // Links of FIC 0 whose PCS holds back the last beat of every cell, the
  // start of the next reachability cell toward FIC 0 on a watched plane,
  // and the beats, data cells and payload words FIC 0 has sent
  bit  [7:0]   hold_last;
  bit          reach_watch  [Planes];
  bit          reach_rush   [Planes];
  bit          rushing      [Planes];
  longint      reach_start  [Planes];
  longint      beats_first  [Planes];
  int          first_data   [Planes][FICS];
  longint      first_words  [FICS];

  initial begin
    hold_last = '0;
    for (int l = 0; l < Planes; l++) begin
      reach_watch[l] = 1'b0;
      reach_rush[l]  = 1'b0;
      rushing[l]     = 1'b0;
      reach_start[l] = -1;
      beats_first[l] = 0;
      for (int g = 0; g < FICS; g++) first_data[l][g] = 0;
    end
    for (int g = 0; g < FICS; g++) first_words[g] = 0;
  end

  function automatic void first_sent(int l, int g, int fill);
    first_data[l][g]++;
    first_words[g] += fill;
  endfunction

  // The plane's next map toward each FIC goes out at its next cell boundary
  function automatic void reach_drop(int l, int card, bit rush);
    reach_map[l][card] = 1'b0;
    for (int f = 0; f < fl_tb_cfg::fics; f++) last_reach[l][f] = fl_tb_cfg::now - fl_tb_cfg::reach_period;
    if (data_in_flight() > 0) cov_reach_change++;
    reach_watch[l] = 1'b1;
    reach_rush[l]  = rush;
    reach_start[l] = -1;
    $display("[%0d] fabric: plane %0d stops reaching card %0d", fl_tb_cfg::now, l, card);
  endfunction

  // A rushed map goes to FIC 0 in eight beats back to back
  function automatic void reach_started(int l);
    reach_watch[l] = 1'b0;
    reach_start[l] = fl_tb_cfg::now;
    rushing[l]     = reach_rush[l];
    $display("[%0d] fabric: plane %0d map %h starts toward FIC 0", fl_tb_cfg::now, l, reach_map[l]);
  endfunction

  // ==========================================================================
  // Intake from a FIC
  // ==========================================================================

  task automatic intake_cell(int l, int f, bit [2047:0] cell_bits);
    int    ctype = int'(cell_bits[1:0]);
    int    dst_card = int'(cell_bits[15:9]);
    int    g;
    held_t h;
    if (ctype == 0) return;
    if (ctype == 3) begin
      fl_tb_cfg::fail($sformatf("FIC %0d sent a reachability cell on link %0d", f, l));
      return;
    end
    name_record(f, cell_bits);
    h.cell_bits  = cell_bits;
    h.src   = f;
    h.ctype = ctype;
    h.t_in  = fl_tb_cfg::now;
    h.id    = 0;
    h.late  = 1'b0;
    if (ctype == 2) begin
      ctrl_cells_from[f]++;
      session_ctrl_in(f, cell_bits);
      voq_ctrl(f, cell_bits);
      if (fl_model_ctrl_in(f, cell_bits, fl_tb_cfg::now) != 0) cov_voq_empty_credit++;
    end
    if (ctype == 1) begin
      if (trace_cells)
        $display("[%0d] in l%0d f%0d to %0d seq %0d fcc %0d p%0d c%0d fill %0d off %0d", fl_tb_cfg::now, l, f,
                 cell_bits[15:9], cell_bits[29:16], cell_bits[43:36], cell_bits[32:30], cell_bits[35:33],
                 cell_bits[53:49], cell_bits[48:44]);
      voq_data(f, cell_bits);
      h.id = fl_model_cell_in(l, f, cell_bits, fl_tb_cfg::now);
      session_data(f, cell_bits);
      data_cells_in++;
      data_cells_from[f]++;
      data_cells_to[dst_card]++;
      if (f == 0 && fl_tb_cfg::card_fic(dst_card) >= 0) first_sent(l, fl_tb_cfg::card_fic(dst_card), int'(cell_bits[53:49]));
      if (fl_tb_cfg::card_fic(dst_card) >= 0) begin
        fl_tb_cfg::offer_wait[f][fl_tb_cfg::card_fic(dst_card)] = -1;
        peer_data_in(l, f, fl_tb_cfg::card_fic(dst_card), cell_bits);
      end
      if (pair_drop(h)) return;
      if (run_drop(h)) return;
      if (seq_drop(h)) return;
      if (data_cells_in == fl_tb_cfg::drop_nth) begin
        $display("[%0d] fabric: dropping data cell %0d (%0d>%0d fcc %0d)", fl_tb_cfg::now, data_cells_in,
                 cell_bits[8:2], cell_bits[15:9], cell_bits[43:36]);
        record_loss(h, LossDrop);
        return;
      end
    end
    g = fl_tb_cfg::card_fic(dst_card);
    if (g < 0 || !reach_map[l][dst_card]) begin
      record_loss(h, LossUnreach);
      return;
    end
    if (ctype == 2 && late_take(l, f, g, h)) return;
    queue_q[l][g].push_back(h);
    held_from[l][f]++;
    if (ctype == 1) data_from[l][f]++;
    if (data_from[l][f] > fl_tb_cfg::fc_threshold + FcSlack)
      fl_tb_cfg::fail($sformatf("FIC %0d ignores flow control on link %0d (%0d cells held)", f, l,
                                data_from[l][f]));
    if (held_from[l][f] > peak_held) peak_held = held_from[l][f];
  endtask

  task automatic intake_beat(int l, int f, bit [255:0] beat);
    bit [2047:0] probe;
    if (in_beat[l][f] == 0) begin
      probe = '0;
      probe[255:0] = beat;
      if (fl_tb_hcs(probe) == 0) begin
        if (in_sync[l][f])
          fl_tb_cfg::fail($sformatf("FIC %0d link %0d: header check failed at a cell boundary", f, l));
        in_sync[l][f] = 1'b0;
        return;
      end
    end
    in_cell[l][f][in_beat[l][f]*256+:256] = beat;
    in_beat[l][f]++;
    if (in_beat[l][f] == Beats) begin
      in_beat[l][f] = 0;
      if (fl_tb_crc(in_cell[l][f]) == 0) begin
        if (in_sync[l][f]) fl_tb_cfg::fail($sformatf("FIC %0d link %0d: cell CRC-32 failed", f, l));
        in_sync[l][f] = 1'b0;
        return;
      end
      in_sync[l][f] = 1'b1;
      intake_cell(l, f, in_cell[l][f]);
    end
  endtask

  // ==========================================================================
  // Output toward a FIC
  // ==========================================================================

  function automatic bit [2047:0] next_cell(int l, int g);
    bit [2047:0] cell_bits;
    held_t       h;
    bit          found = 1'b0;
    int          ctype = 0;
    int          id = 0;

    if (fl_tb_cfg::now - last_reach[l][g] >= fl_tb_cfg::reach_period) begin
      last_reach[l][g] = fl_tb_cfg::now;
      cell_bits = idle_cell(3);
      cell_bits[96+:128] = reach_map[l];
      ctype = 3;
      found = 1'b1;
      map_out[l][g] = reach_map[l];
      reach_seen(g);
      if (g == 0 && reach_watch[l]) reach_started(l);
    end

    while (!found && queue_q[l][g].size() > 0 &&
           fl_tb_cfg::now >= queue_q[l][g][0].t_in + delay[l]) begin
      h = queue_q[l][g].pop_front();
      held_from[l][h.src]--;
      if (h.ctype == 1) data_from[l][h.src]--;
      if (fl_tb_cfg::now - h.t_in > fl_tb_cfg::lifetime) begin
        record_loss(h, LossLifetime);
      end else if (fl_tb_cfg::cell_drop > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::cell_drop) begin
        record_loss(h, LossDrop);
      end else begin
        cell_bits  = h.cell_bits;
        ctype = h.ctype;
        id    = h.id;
        found = 1'b1;
        if (ctype == 2) begin
          session_grants(g, h);
          voq_grants(g, h);
        end
        if (h.late) late_out(g, h);
      end
    end
    if (!found) cell_bits = idle_cell(0);
    if (ctype == 2) begin
      fl_model_ctrl_out(g, cell_bits, fl_tb_cfg::now);
      peer_ack_out(g, cell_bits);
    end
    out_id[l][g] = 0;
    out_good[l][g] = found;

    cell_bits[72] = held_from[l][g] > fl_tb_cfg::fc_threshold;
    if (cell_bits[72]) cov_fc++;
    fl_tb_cell_seal(cell_bits);

    // a requested CRC error goes into a payload bit of an idle cell
    if (!found && corrupt_idle[l][g]) begin
      corrupt_idle[l][g] = 1'b0;
      marked[l][g] = 1'b1;
      marked_start[g] = fl_tb_cfg::now + 1;
      cell_bits[1500] = ~cell_bits[1500];
      corrupt_sent[g][l]++;
      lost_cells[LossCorrupt]++;
      cov_crc++;
      return cell_bits;
    end

    if (fl_tb_cfg::cell_corrupt > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::cell_corrupt) begin
      int bit_index = $urandom_range(2047, 0);
      if (ctype == 1) note_hole(cell_bits);
      cell_bits[bit_index] = ~cell_bits[bit_index];
      corrupt_sent[g][l]++;
      lost_cells[LossCorrupt]++;
      cov_crc++;
      out_good[l][g] = 1'b0;
      if (ctype == 1) fl_model_cell_lost(id, LossCorrupt, fl_tb_cfg::now);
    end else if (ctype == 1) begin
      out_id[l][g] = id;
    end
    return cell_bits;
  endfunction

  // ==========================================================================
  // Link down and reachability events
  // ==========================================================================

  // A data cell leaves the plane only with its last beat. One cut off before
  // it is lost, and the model must hear of it.
  function automatic void cut_out(int l, int g, int reason);
    if (out_beat[l][g] != 0 && out_id[l][g] != 0) begin
      lost_cells[reason]++;
      fl_model_cell_lost(out_id[l][g], reason, fl_tb_cfg::now);
      note_hole(out_cell[l][g]);
    end
    out_id[l][g]   = 0;
    out_good[l][g] = 1'b0;
    out_beat[l][g] = 0;
  endfunction

  // The sequence number of a data cell cut off on its way in is a hole at
  // the egress, although the model never saw the cell. Unless its FIC is
  // being reset, the cell's page has still left its VOQ.
  function automatic void cut_in(int l, int f, bit page_left);
    bit [2047:0] header = '0;
    if (in_beat[l][f] != 0) header[255:0] = in_cell[l][f][255:0];
    else if (link_tx_valid[f][l] && link_tx_ready[f][l]) header[255:0] = link_tx_data[f][l];
    else return;
    if (header[1:0] != 2'd1 || fl_tb_hcs(header) == 0) return;
    if (in_beat[l][f] != 0)
      $display("[%0d] fabric: FIC %0d data cell seq %0d to card %0d cut off on link %0d after %0d beats", fl_tb_cfg::now,
               f, header[29:16], header[15:9], l, in_beat[l][f]);
    else
      $display("[%0d] fabric: FIC %0d data cell seq %0d to card %0d cut off on link %0d, first beat taken at this edge",
               fl_tb_cfg::now, f, header[29:16], header[15:9], l);
    name_record(f, {1792'd0, header[255:0]});
    if (page_left) voq_data(f, {1792'd0, header[255:0]});
    lost_cells[LossLinkDown]++;
    if (page_left) fl_model_cell_cut(f, header);
    fl_model_seq_cut(header);
    note_hole(header);
  endfunction

  task automatic plane_down(int l);
    int held = 0;
    for (int g = 0; g < FICS; g++) held += queue_q[l][g].size();
    if (held > 0) cov_link_down_busy++;
    plane_up[l] = 1'b0;
    for (int g = 0; g < FICS; g++) begin
      while (queue_q[l][g].size() > 0) begin
        held_t h = queue_q[l][g].pop_front();
        record_loss(h, LossLinkDown);
      end
      if (g < fl_tb_cfg::fics) begin
        cut_out(l, g, LossLinkDown);
        cut_in(l, g, 1'b1);
      end
      held_from[l][g] = 0;
      data_from[l][g] = 0;
      in_beat[l][g]   = 0;
      in_sync[l][g]   = 1'b0;
      map_out[l][g]   = '0;
      if (g < fl_tb_cfg::fics) reach_seen(g);
    end
    $display("[%0d] fabric: plane %0d down", fl_tb_cfg::now, l);
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // Runs start from random state, so every count and flag starts here
  initial begin
    for (int f = 0; f < FICS; f++) begin
      link_tx_ready[f]   = '0;
      link_rx_valid[f]   = '0;
      link_rx_data[f]    = '0;
      link_up[f]         = '0;
      data_cells_from[f] = 0;
      ctrl_cells_from[f] = 0;
      marked_start[f]    = -1;
      marked_done[f]     = -1;
      for (int l = 0; l < Planes; l++) begin
        held_from[l][f]    = 0;
        data_from[l][f]    = 0;
        in_beat[l][f]      = 0;
        in_sync[l][f]      = 1'b0;
        out_beat[l][f]     = 0;
        out_id[l][f]       = 0;
        out_good[l][f]     = 1'b0;
        corrupt_sent[f][l] = 0;
        corrupt_idle[l][f] = 1'b0;
        marked[l][f]       = 1'b0;
      end
    end
    for (int l = 0; l < Planes; l++) begin
      plane_up[l] = 1'b0;
      for (int g = 0; g < FICS; g++) map_out[l][g] = '0;
    end
    for (int s = 0; s < FICS; s++)
      for (int d = 0; d < FICS; d++) begin
        card_reached[s][d] = 1'b0;
        lost_since[s][d]   = -1;
        unreach_sent[s][d] = 0;
        taken_down[s][d]   = -1;
        acked_at[s][d]     = -1;
        renumbered[s][d]   = 1'b0;
        early_cells[s][d]  = 0;
        later_cells[s][d]  = 0;
        pair_cells[s][d]   = 0;
      end
    for (int r = 0; r < 5; r++) lost_cells[r] = 0;
    for (int r = 0; r < 3; r++) names_checked[r] = 0;
    for (int f = 0; f < FICS; f++) in_reset[f] = 1'b0;
    names_expired = 0;
    numbers_twice = 0;
    for (int s = 0; s < FICS; s++)
      for (int g = 0; g < FICS; g++) begin
        session[s][g]   = '0;
        number_low[s][g] = 0;
        number_top[s][g] = 0;
        number_on[s][g]  = 1'b1;
        numbers_missing[s][g] = 0;
        for (int q = 0; q < 16384; q++) begin
          sent_rec[s][g][q] = '0;
          sent_at[s][g][q]  = 0;
          number_seen[s][g][q] = 1'b0;
          number_at[s][g][q] = -1;
        end
        hole_seq[s][g]  = -1;
        hole_at[s][g]   = -1;
        shown_seq[s][g] = -1;
        shown_at[s][g]  = -1;
      end
    cov_link_down_busy   = 0;
    cov_seq_wrap_hole    = 0;
    cov_voq_empty_credit = 0;
    cov_jumbo_middle     = 0;
    cov_reach_change     = 0;
    cov_crc              = 0;
    cov_fc               = 0;
    cov_hole_shown       = 0;
    for (int i = 0; i < 3; i++) cov_late_grant[i] = 0;
    for (int s = 0; s < FICS; s++)
      for (int d = 0; d < FICS; d++) begin
        grant_epoch[s][d] = 0;
        ack_wait[s][d]    = 1'b0;
        sent_wait[s][d]   = 1'b1;
        for (int k = 0; k < 64; k++) begin
          session_granted[s][d][k] = 0;
          session_sent[s][d][k]    = 0;
        end
      end
    restart_window   = 0;
    voq_sessions     = 0;
    counts_checked   = 0;
    counts_wrong     = 0;
    statuses_checked = 0;
    firsts_checked   = 0;
    numbers_passed   = 0;
    for (int s = 0; s < FICS; s++)
      for (int d = 0; d < FICS; d++) begin
        ack_last[s][d]     = -1;
        next_seq[s][d]     = 0;
        pending[s][d]      = 0;
        count_errors[s][d] = 0;
        ack_sessions[s][d] = 0;
        firsts_of[s][d]    = 0;
        first_cells[s][d]  = 0;
        for (int q = 0; q < 16384; q++) pending_rec[s][d][q] = '0;
        for (int k = 0; k < 64; k++) begin
          cells_before[s][d][k] = 0;
          cells_known[s][d][k]  = 1'b1;
          status_owed[s][d][k]  = 1'b1;
          voq_granted[s][d][k]  = 0;
        end
      end
    last_data_out = 0;
    last_visible  = 0;
    for (int c = 0; c < 128; c++) data_cells_to[c] = 0;
    data_cells_in = 0;
    peak_held     = 0;
  end

  // The model finds a lost middle cell once it has walked the cell's flow
  always @(posedge clk)
    if (fl_tb_cfg::now % 256 == 0) begin
      int sum;
      sum = 0;
      for (int f = 0; f < fl_tb_cfg::fics; f++) sum += fl_model_count(f, CntJumboMiddle, 0);
      cov_jumbo_middle <= sum;
    end

  always @(posedge clk) begin
    if (late_release >= 0 && fl_tb_cfg::now >= late_release) late_free();
    if (rst_n) begin
      if (fl_tb_cfg::link >= 0 && fl_tb_cfg::now == fl_tb_cfg::at &&
          (fl_tb_cfg::test == "link_down" || fl_tb_cfg::test == "link_down_busy"))
        plane_down(fl_tb_cfg::link);
      if (fl_tb_cfg::reach_card >= 0 && fl_tb_cfg::link >= 0) begin
        if (fl_tb_cfg::now == fl_tb_cfg::at) begin
          reach_map[fl_tb_cfg::link][fl_tb_cfg::reach_card] = 1'b0;
          if (data_in_flight() > 0) cov_reach_change++;
          $display("[%0d] fabric: plane %0d stops reaching card %0d", fl_tb_cfg::now, fl_tb_cfg::link,
                   fl_tb_cfg::reach_card);
        end
        if (fl_tb_cfg::now == fl_tb_cfg::reach_until) begin
          reach_map[fl_tb_cfg::link][fl_tb_cfg::reach_card] = 1'b1;
          if (data_in_flight() > 0) cov_reach_change++;
          $display("[%0d] fabric: plane %0d reaches card %0d again", fl_tb_cfg::now, fl_tb_cfg::link,
                   fl_tb_cfg::reach_card);
        end
      end
    end

    for (int f = 0; f < fl_tb_cfg::fics; f++) begin
      if (!fic_rst_n[f] && !in_reset[f]) begin
        name_reset(f);
        session_reset(f);
        voq_reset(f);
      end
      in_reset[f] = !fic_rst_n[f];
      for (int l = 0; l < Planes; l++) begin
        // intake
        if (!rst_n || !plane_up[l] || !fic_rst_n[f]) begin
          // a data cell cut off by the reset of its FIC leaves a hole
          if (rst_n && plane_up[l]) cut_in(l, f, 1'b0);
          in_beat[l][f] = 0;
          in_sync[l][f] = 1'b0;
        end else if (link_tx_valid[f][l] && link_tx_ready[f][l]) begin
          intake_beat(l, f, link_tx_data[f][l]);
        end

        // output; in reset tests a beat is offered all through a reset and a
        // new cell starts in the first cycle after it
        if (fl_tb_cfg::reset_offer != 0 && plane_up[l] && edges_since[f] < 3) begin
          if (edges_since[f] == 2 && fic_rst_n[f] && rst_n) begin
            out_cell[l][f] = next_cell(l, f);
            link_rx_valid[f][l] <= 1'b1;
            link_rx_data[f][l]  <= out_cell[l][f][255:0];
            out_beat[l][f] = 1;
          end else begin
            link_rx_valid[f][l] <= 1'b1;
            link_rx_data[f][l]  <= '0;
            cut_out(l, f, LossDrop);
          end
        end else if (!rst_n || !plane_up[l]) begin
          link_rx_valid[f][l] <= 1'b0;
        end else if (link_rx_valid[f][l] && !link_rx_ready[f][l]) begin
          // held beat is lost to the receiver; the cell restarts after reset
          link_rx_valid[f][l] <= 1'b0;
          cut_out(l, f, LossDrop);
        end else if (link_rx_ready[f][l] && (marked[l][f] || (f == 0 && rushing[l]) || fl_tb_cfg::urand() < BeatShare)) begin
          if (out_beat[l][f] == 0) out_cell[l][f] = next_cell(l, f);
          link_rx_valid[f][l] <= 1'b1;
          link_rx_data[f][l]  <= out_cell[l][f][out_beat[l][f]*256+:256];
          out_beat[l][f] = (out_beat[l][f] + 1) % Beats;
          if (out_beat[l][f] == 0) begin
            if (out_id[l][f] != 0 && trace_cells)
              $display("[%0d] out l%0d f%0d from %0d seq %0d fcc %0d p%0d c%0d", fl_tb_cfg::now, l, f,
                       out_cell[l][f][8:2], out_cell[l][f][29:16], out_cell[l][f][43:36], out_cell[l][f][32:30],
                       out_cell[l][f][35:33]);
            if (out_id[l][f] != 0) fl_model_cell_out(out_id[l][f], fl_tb_cfg::now + 1);
            if (out_good[l][f]) begin
              fl_tb_removal::arrived(fl_tb_cfg::card_fic(int'(out_cell[l][f][8:2])), f, int'(out_cell[l][f][1:0]),
                                     int'(out_cell[l][f][29:16]), fl_tb_cfg::now + 1);
              wrap_check(f, out_cell[l][f]);
              pass_hole(f, out_cell[l][f]);
              run_seen(out_cell[l][f]);
            end
            out_id[l][f] = 0;
            if (f == 0) rushing[l] = 1'b0;
            pair_watch(out_cell[l][f]);
            if (marked[l][f]) begin
              marked[l][f] = 1'b0;
              marked_done[f] = fl_tb_cfg::now + 1;
            end
          end
        end else begin
          link_rx_valid[f][l] <= 1'b0;
        end

        link_tx_ready[f][l] <= rst_n && plane_up[l] &&
                               fl_tb_cfg::urand() < (f == 0 && fl_tb_cfg::first_tx_share >= 0.0 ? fl_tb_cfg::first_tx_share : BeatShare);
        link_up[f][l]       <= rst_n && plane_up[l];
        if (f == 0 && hold_last[l] && in_beat[l][f] == Beats - 1) link_tx_ready[f][l] <= 1'b0;
        if (f == 0 && rst_n && plane_up[l] && fic_rst_n[f] && link_tx_valid[f][l] && link_tx_ready[f][l]) beats_first[l]++;
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  fl_tb_cover_event #(.NAME("link_down_busy")) u_cov_link_down (.clk(clk), .count(cov_link_down_busy));
  fl_tb_cover_event #(.NAME("seq_wrap_hole")) u_cov_seq_wrap (.clk(clk), .count(cov_seq_wrap_hole));
  fl_tb_cover_event #(.NAME("voq_empty_credit")) u_cov_voq_empty (.clk(clk), .count(cov_voq_empty_credit));
  fl_tb_cover_event #(.NAME("jumbo_middle_drop")) u_cov_jumbo (.clk(clk), .count(cov_jumbo_middle));
  fl_tb_cover_event #(.NAME("reach_change")) u_cov_reach (.clk(clk), .count(cov_reach_change));
  fl_tb_cover_event #(.NAME("bp_link_rx_fc")) u_cov_fc (.clk(clk), .count(cov_fc));
  fl_tb_cover_event #(.NAME("err_crc")) u_cov_crc (.clk(clk), .count(cov_crc));
  fl_tb_cover_event #(.NAME("err_reseq_timeout")) u_cov_timeout (.clk(clk), .count(cov_hole_shown));
  fl_tb_cover_event #(.NAME("voq_late_grant_down")) u_cov_late_down (.clk(clk), .count(cov_late_grant[0]));
  fl_tb_cover_event #(.NAME("voq_late_grant_restart")) u_cov_late_restart (.clk(clk), .count(cov_late_grant[1]));
  fl_tb_cover_event #(.NAME("voq_late_grant_reset")) u_cov_late_reset (.clk(clk), .count(cov_late_grant[2]));

endmodule
