// ============================================================================
// fl_reseq_win.sv : per-source windows, hole timing and in-order release
// ============================================================================

module fl_reseq_win #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rcell_t = fl_pkg::fl_rcell_t,
    parameter type seqinfo_t = fl_pkg::fl_seqinfo_t,
    parameter type wr_t = fl_pkg::fl_egq_wr_t,
    parameter type rel_t = fl_pkg::fl_reseq_rel_t,
    localparam int Sources = CFG.cards,
    localparam int SrcW = $clog2(Sources)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic               [15:0] hole_timeout,
    input  fl_pkg::fl_peer_t          peer,
    // cells from the links
    input  logic                      rcell_valid,
    output logic                      rcell_ready,
    input  rcell_t                    rcell,
    // next sequence numbers from control cells
    input  logic                      seqinfo_valid,
    output logic                      seqinfo_ready,
    input  seqinfo_t                  seqinfo,
    // cell writes into the egress buffer
    output logic                      cw_valid,
    input  logic                      cw_ready,
    output wr_t                       cw,
    input  fl_pkg::egq_page_t         cw_page,
    // released sequence numbers
    output logic                      rel_valid,
    input  logic                      rel_ready,
    output rel_t                      rel,
    // retired sequence numbers
    output logic                      retire_valid,
    output fl_pkg::fl_retire_t        retire,
    // events
    output logic                      window_drop,
    output logic                      timeout_valid,
    output fl_pkg::card_t             timeout_src,
    output logic               [10:0] held_cells
);

  import fl_pkg::*;

  localparam int Window = CFG.reseq_window;
  // Small windows for the proof use two map words of half a window each
  localparam int MapBits = (Window >= 128) ? 64 : Window / 2;
  localparam int MapBitW = $clog2(MapBits);
  localparam int MapWords = Window / MapBits;
  localparam int MapWordW = $clog2(MapWords);
  localparam int TimeW = 17;

  typedef logic [MapBits-1:0] map_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [SrcW-1:0] src_t;


  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  seq_t                          head_q       [Sources];
  logic           [        10:0] held_q       [Sources];
  map_t                          hbits_q      [Sources];
  logic           [ Sources-1:0] loading_q;
  logic           [MapWords-1:0] wvalid_q     [Sources];
  logic           [ Sources-1:0] force_q;
  seq_t                          target_q     [Sources];
  logic           [ Sources-1:0] flush_q;
  logic           [ Sources-1:0] due;
  logic           [ Sources-1:0] expired;
  logic           [ Sources-1:0] name_set_q;
  time_t                         now_q;
  logic           [        10:0] held_total_q;

  logic                          live_q;
  logic           [        15:0] timeout_q;
  logic                          a1_valid_q;
  rcell_t                        a1_cell_q;
  logic                          a1_first_q;
  logic                          a1_read_q;
  map_t                          a1_hold_q;
  map_t                          map_a_rdata;
  map_t                          a1_map;
  src_t                          a1_src;
  seq_t                          a1_seq;
  seq_t                          a1_dist;
  logic                          a1_up;
  logic                          a1_behind;
  logic                          a1_inwin;
  logic                          a1_beyond;
  logic                          a1_head_word;
  logic                          a1_present;
  logic                          a1_wait;
  logic                          a1_commit;
  logic                          a1_drop;
  logic                          a1_advance;
  logic                          take_cell;
  src_t                          in_src;
  logic           [MapWordW-1:0] in_word;

  logic                          last_valid_q;
  src_t                          last_src_q;
  logic           [MapWordW-1:0] last_word_q;
  map_t                          last_map_q;

  logic           [ Sources-1:0] expo_busy;
  logic           [ Sources-1:0] moving;
  logic                          take_seqinfo;
  seq_t                          si_last;

  logic           [ Sources-1:0] cur_bit;
  logic           [ Sources-1:0] masked;
  logic           [ Sources-1:0] cell_ready;
  logic           [ Sources-1:0] hole_ready;
  src_t                          cell_index;
  src_t                          hole_index;
  logic           [ Sources-1:0] hole_grant;
  logic           [ Sources-1:0] cell_grant;
  logic           [ Sources-1:0] pick_hot;
  logic                          lock_valid_q;
  src_t                          lock_src_q;
  logic                          lock_hole;
  logic                          lock_pick;
  logic                          pick;
  src_t                          pick_src;
  logic                          pick_cell;
  logic                          pick_flush;
  logic                          pick_cross;
  seq_t                          pick_seq;
  logic           [MapWordW-1:0] load_word;
  logic                          finish_any;
  src_t                          finish_src;
  logic                          rel_room;

  logic                          load_q;
  src_t                          load_src_q;
  logic                          load_map_q;
  map_t                          map_b_rdata;

  fl_reseq_meta_t                a1_meta;

  // ==========================================================================
  // Arrival: bitmap word read on entry, decision one cycle later
  // ==========================================================================

  assign take_cell = rcell_valid && rcell_ready;
  assign in_src    = src_t'(rcell.hdr.src);
  assign in_word   = MapWordW'(rcell.hdr.seq >> MapBitW);

  fl_ram_1r1w #(
      .Depth(Sources * MapWords),
      .Width(MapBits)
  ) u_map_a (
      .clk  (clk),
      .we   (a1_commit && !a1_head_word),
      .waddr({a1_src, MapWordW'(a1_seq >> MapBitW)}),
      .wdata(a1_map | (map_t'(1) << a1_seq[MapBitW-1:0])),
      .re   (take_cell && wvalid_q[in_src][in_word]),
      .raddr({in_src, in_word}),
      .rdata(map_a_rdata)
  );

  // Nothing is taken while in reset. The timeout register is copied into a
  // flop, because every source compares against it in the release choice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q    <= 1'b0;
      timeout_q <= '0;
    end else begin
      live_q    <= 1'b1;
      timeout_q <= hole_timeout;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a1_valid_q   <= 1'b0;
      a1_first_q   <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      if (rcell_ready) begin
        a1_valid_q <= rcell_valid;
      end
      a1_first_q   <= take_cell;
      last_valid_q <= a1_commit && !a1_head_word;
    end
  end

  always_ff @(posedge clk) begin
    if (take_cell) begin
      a1_cell_q <= rcell;
      a1_read_q <= wvalid_q[in_src][in_word];
    end
    if (a1_first_q) begin
      a1_hold_q <= a1_map;
    end
    if (a1_commit && !a1_head_word) begin
      last_src_q  <= a1_src;
      last_word_q <= MapWordW'(a1_seq >> MapBitW);
      last_map_q  <= a1_map | (map_t'(1) << a1_seq[MapBitW-1:0]);
    end
  end

  // The read issued with the previous commit's write missed it
  always_comb begin
    a1_map = a1_hold_q;
    if (a1_first_q) begin
      if (last_valid_q && last_src_q == a1_src && last_word_q == MapWordW'(a1_seq >> MapBitW)) begin
        a1_map = last_map_q;
      end else begin
        a1_map = a1_read_q ? map_a_rdata : '0;
      end
    end
  end

  assign a1_src = src_t'(a1_cell_q.hdr.src);
  assign a1_seq = a1_cell_q.hdr.seq;
  assign a1_dist = a1_seq - head_q[a1_src];
  assign a1_up = peer.up[a1_cell_q.hdr.src] && !flush_q[a1_src];
  assign a1_behind = a1_dist[SeqW-1];
  assign a1_inwin = !a1_behind && (a1_dist < seq_t'(Window));
  assign a1_beyond = !a1_behind && !a1_inwin;
  assign a1_head_word = (a1_seq >> MapBitW) == (head_q[a1_src] >> MapBitW);
  assign a1_present   = a1_head_word ? hbits_q[a1_src][a1_seq[MapBitW-1:0]] :
                                       a1_map[a1_seq[MapBitW-1:0]];

  assign cw_valid = a1_valid_q && a1_up && a1_inwin && !a1_present && !a1_wait;
  // A cell for the head word waits while that word is being loaded
  assign a1_wait = a1_head_word && loading_q[a1_src];
  assign a1_commit = cw_valid && cw_ready;
  assign a1_drop = a1_valid_q && (!a1_up || a1_behind || (a1_inwin && a1_present && !a1_wait));
  assign a1_advance = a1_commit || a1_drop;
  assign rcell_ready = live_q && (!a1_valid_q || a1_advance);
  assign window_drop = a1_valid_q && a1_up && (a1_behind || (a1_inwin && a1_present && !a1_wait));

  assign cw.payload = a1_cell_q.payload;
  assign cw.port = a1_cell_q.hdr.port;

  always_comb begin
    a1_meta.port       = a1_cell_q.hdr.port;
    a1_meta.cls        = a1_cell_q.hdr.cls;
    a1_meta.fcc        = a1_cell_q.hdr.fcc;
    a1_meta.first_off  = a1_cell_q.hdr.first_off;
    a1_meta.fill       = a1_cell_q.hdr.fill;
    a1_meta.prev_valid = a1_cell_q.hdr.prev_valid;
    a1_meta.prev_port  = a1_cell_q.hdr.prev_port;
    a1_meta.prev_cls   = a1_cell_q.hdr.prev_cls;
    a1_meta.prev_fcc   = a1_cell_q.hdr.prev_fcc;
    a1_meta.void_cell  = a1_cell_q.hdr.void_cell;
    a1_meta.recs       = a1_cell_q.recs;
  end

  // ==========================================================================
  // Frontier and hole exposure times
  // ==========================================================================

  assign take_seqinfo  = seqinfo_valid && seqinfo_ready;
  assign seqinfo_ready = live_q && !a1_commit;
  assign si_last       = seqinfo.next_seq - 1'b1;

  fl_reseq_front #(
      .Sources(Sources),
      .Window (Window),
      .TimeW  (TimeW)
  ) u_front (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now_q),
      .hole_timeout(timeout_q),
      .commit_valid(a1_commit),
      .commit_src  (a1_src),
      .commit_seq  (a1_seq),
      .info_valid  (take_seqinfo),
      .info_src    (src_t'(seqinfo.src)),
      .info_last   (si_last),
      .info_up     (peer.up[seqinfo.src]),
      .head        (head_q),
      .flush       (flush_q),
      .force_on    (force_q),
      .pick        (pick),
      .pick_src    (pick_src),
      .clear_valid (finish_any),
      .clear_src   (finish_src),
      .cur_bit     (cur_bit),
      .loading     (loading_q),
      .busy        (expo_busy),
      .moving      (moving),
      .due         (due),
      .expired     (expired)
  );

  // ==========================================================================
  // Release choice: the locked source, then expired holes, then cells
  // ==========================================================================

  // A cell in arrival at the head number, or in the window while the head
  // is about to enter the next word, keeps its source from release. The
  // window test is made for every source at once, so no lookup by the
  // arrival's source lies on this path.
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      logic forcing;
      seq_t ahead;
      cur_bit[s] = hbits_q[s][head_q[s][MapBitW-1:0]];
      ahead = a1_seq - head_q[s];
      masked[s]  = a1_valid_q && a1_src == src_t'(s) &&
          (ahead == '0 || (head_q[s][MapBitW-1:0] == '1 && ahead < seq_t'(Window)));
      forcing = force_q[s] && head_q[s] != target_q[s];
      cell_ready[s] = rel_room && !loading_q[s] && !expo_busy[s] && !moving[s] && !masked[s] &&
          cur_bit[s];
      hole_ready[s] = rel_room && !loading_q[s] && !expo_busy[s] && !moving[s] && !masked[s] &&
          !cur_bit[s] &&
          (forcing || expired[s]);
    end
  end

  fl_rr_arb #(
      .N(Sources)
  ) u_hole_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (hole_ready),
      .accept     (!lock_pick),
      .grant      (hole_grant),
      .grant_index(hole_index)
  );

  fl_rr_arb #(
      .N(Sources)
  ) u_cell_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cell_ready),
      .accept     (!lock_pick && hole_ready == '0),
      .grant      (cell_grant),
      .grant_index(cell_index)
  );

  // The source of a declared hole keeps the release port, so the cell that
  // names the lost flow follows at once and back-to-back holes expire together
  always_comb begin
    lock_hole = !cur_bit[lock_src_q] && due[lock_src_q];
    lock_pick = lock_valid_q && !finish_any && rel_room && !loading_q[lock_src_q] &&
                !expo_busy[lock_src_q] && !moving[lock_src_q] &&
                !masked[lock_src_q] && (cur_bit[lock_src_q] || lock_hole ||
                                        hole_ready[lock_src_q]);
  end

  always_comb begin
    finish_any = 1'b0;
    finish_src = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      if (flush_q[s] && held_q[s] == '0 && !loading_q[s] && !moving[s]) begin
        finish_any = 1'b1;
        finish_src = src_t'(s);
      end
    end
    finish_any = finish_any && rel_room;
  end

  always_comb begin
    pick     = 1'b0;
    pick_src = '0;
    if (finish_any) begin
      pick     = 1'b0;
      pick_src = finish_src;
    end else if (lock_pick) begin
      pick     = 1'b1;
      pick_src = lock_src_q;
    end else if (hole_ready != '0) begin
      pick     = 1'b1;
      pick_src = hole_index;
    end else if (cell_ready != '0) begin
      pick     = 1'b1;
      pick_src = cell_index;
    end
    pick_hot = '0;
    if (finish_any) begin
      pick_hot = '0;
    end else if (lock_pick) begin
      pick_hot[lock_src_q] = 1'b1;
    end else if (hole_ready != '0) begin
      pick_hot = hole_grant;
    end else begin
      pick_hot = cell_grant;
    end
    pick_cell  = cur_bit[pick_src];
    pick_flush = flush_q[pick_src];
    pick_seq   = head_q[pick_src];
    pick_cross = head_q[pick_src][MapBitW-1:0] == '1;
    load_word  = MapWordW'((head_q[pick_src] + 1'b1) >> MapBitW);
  end

  // ==========================================================================
  // Per-source state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        head_q[s]   <= '0;
        held_q[s]   <= '0;
        hbits_q[s]  <= '0;
        wvalid_q[s] <= '0;
        target_q[s] <= '0;
      end
      loading_q    <= '0;
      force_q      <= '0;
      flush_q      <= '0;
      name_set_q   <= '0;
      lock_valid_q <= 1'b0;
      lock_src_q   <= '0;
      load_q       <= 1'b0;
      now_q        <= '0;
      held_total_q <= '0;
    end else begin
      now_q  <= now_q + 1'b1;
      load_q <= pick && pick_cross;

      // arrival
      if (a1_commit) begin
        held_q[a1_src] <= held_q[a1_src] + 1'b1;
        if (a1_head_word) begin
          hbits_q[a1_src][a1_seq[MapBitW-1:0]] <= 1'b1;
        end else begin
          wvalid_q[a1_src][MapWordW'(a1_seq>>MapBitW)] <= 1'b1;
        end
      end
      if (a1_valid_q && a1_up && a1_beyond) begin
        force_q[a1_src]  <= 1'b1;
        target_q[a1_src] <= a1_seq - seq_t'(Window - 1);
      end
      if (take_seqinfo) begin
        name_set_q[src_t'(seqinfo.src)] <= 1'b1;
      end

      // release, by the one-hot choice to keep the index off the updates
      for (int s = 0; s < Sources; s++) begin
        if (pick_hot[s]) begin
          head_q[s] <= head_q[s] + 1'b1;
          if (cur_bit[s]) begin
            held_q[s] <= held_q[s] - 1'b1 + 11'(a1_commit && a1_src == src_t'(s));
          end
          if (force_q[s] && head_q[s] + 1'b1 == target_q[s]) begin
            force_q[s] <= 1'b0;
          end
          if (head_q[s][MapBitW-1:0] == '1) begin
            loading_q[s] <= 1'b1;
            wvalid_q[s][MapWordW'((head_q[s]+1'b1)>>MapBitW)] <= 1'b0;
          end
        end
      end
      if (pick) begin
        lock_valid_q <= !pick_cell && !pick_flush;
        lock_src_q   <= pick_src;
      end else begin
        lock_valid_q <= 1'b0;
      end

      // head word arrives from the bitmap and time tables
      if (load_q) begin
        loading_q[load_src_q] <= 1'b0;
        hbits_q[load_src_q]   <= load_map_q ? map_b_rdata : '0;
      end

      // window cleared by a restart: free held cells, then start over at 0
      if (peer.clear_valid) begin
        flush_q[src_t'(peer.clear_card)]  <= 1'b1;
        force_q[src_t'(peer.clear_card)]  <= 1'b1;
        target_q[src_t'(peer.clear_card)] <= head_q[src_t'(peer.clear_card)] + seq_t'(Window);
      end
      if (finish_any) begin
        flush_q[finish_src]    <= 1'b0;
        force_q[finish_src]    <= 1'b0;
        head_q[finish_src]     <= '0;
        hbits_q[finish_src]    <= '0;
        wvalid_q[finish_src]   <= '0;
        name_set_q[finish_src] <= 1'b0;
      end

      held_total_q <= held_total_q + 11'(a1_commit) - 11'(pick && pick_cell);
    end
  end

  // Both bitmap copies take every write, so the head load has its own port
  fl_ram_1r1w #(
      .Depth(Sources * MapWords),
      .Width(MapBits)
  ) u_map_b (
      .clk  (clk),
      .we   (a1_commit && !a1_head_word),
      .waddr({a1_src, MapWordW'(a1_seq >> MapBitW)}),
      .wdata(a1_map | (map_t'(1) << a1_seq[MapBitW-1:0])),
      .re   (pick && pick_cross && wvalid_q[pick_src][load_word]),
      .raddr({pick_src, load_word}),
      .rdata(map_b_rdata)
  );

  always_ff @(posedge clk) begin
    if (pick && pick_cross) begin
      load_src_q <= pick_src;
      load_map_q <= wvalid_q[pick_src][load_word];
    end
  end

  // ==========================================================================
  // Release pipeline
  // ==========================================================================

  fl_reseq_rel #(
      .CFG      (CFG),
      .seqinfo_t(seqinfo_t),
      .rel_t    (rel_t)
  ) u_rel (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_valid     (a1_commit),
      .wr_src       (a1_src),
      .wr_seq       (a1_seq),
      .wr_page      (cw_page),
      .wr_meta      (a1_meta),
      .info_valid   (take_seqinfo),
      .info         (seqinfo),
      .pick         (pick),
      .pick_src     (pick_src),
      .pick_seq     (pick_seq),
      .pick_cell    (pick_cell),
      .pick_flush   (pick_flush),
      .pick_named   (name_set_q[pick_src]),
      .finish_any   (finish_any),
      .finish_src   (finish_src),
      .room         (rel_room),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel          (rel),
      .retire_valid (retire_valid),
      .retire       (retire),
      .timeout_valid(timeout_valid),
      .timeout_src  (timeout_src)
  );

  assign held_cells = held_total_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rcell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcell_valid && !rcell_ready |=> rcell_valid && $stable(
      rcell
  ))
  else $error("cell withdrawn or changed while waiting");

  a_cw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_valid && !cw_ready |=> cw_valid && $stable(
      cw
  ))
  else $error("cell write changed while waiting");

  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) a1_commit |-> held_q[a1_src] < 11'(Window))
  else $error("window of source %0d holds more than its size", a1_src);

  a_release_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) pick && pick_cell |-> held_q[pick_src] != '0)
  else $error("cell released from an empty window");

  a_data_cell :
  assert property (@(posedge clk) disable iff (!rst_n) rcell_valid |-> rcell.hdr.ctype == CELL_DATA)
  else $error("non-data cell on the cell stream");
`endif

endmodule
