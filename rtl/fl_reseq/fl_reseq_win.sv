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
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic               [       15:0] hole_timeout,
    input  fl_pkg::fl_peer_t                 peer,
    // peer up bits of the next cycle
    input  logic               [Sources-1:0] peer_up_next,
    // cells from the links
    input  logic                             rcell_valid,
    output logic                             rcell_ready,
    input  rcell_t                           rcell,
    // next sequence numbers from control cells
    input  logic                             seqinfo_valid,
    output logic                             seqinfo_ready,
    input  seqinfo_t                         seqinfo,
    // cell writes into the egress buffer
    output logic                             cw_valid,
    input  logic                             cw_ready,
    output wr_t                              cw,
    input  fl_pkg::egq_page_t                cw_page,
    // released sequence numbers
    output logic                             rel_valid,
    input  logic                             rel_ready,
    output rel_t                             rel,
    // retired sequence numbers
    output logic                             retire_valid,
    output fl_pkg::fl_retire_t               retire,
    // events
    output logic                             window_drop,
    output logic                             timeout_valid,
    output fl_pkg::card_t                    timeout_src,
    output logic               [       10:0] held_cells
);

  import fl_pkg::*;

  localparam int Window = CFG.reseq_window;
  // Small windows for the proof use two map words of half a window each
  localparam int MapBits = (Window >= 128) ? 64 : Window / 2;
  localparam int MapBitW = $clog2(MapBits);
  localparam int MapWords = Window / MapBits;
  localparam int MapWordW = $clog2(MapWords);
  localparam int TimeW = 17;
  localparam int RefTopW = SeqW - $clog2(Window);

  typedef logic [MapBits-1:0] map_t;
  typedef logic [TimeW-1:0] time_t;
  typedef logic [SrcW-1:0] src_t;


  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  seq_t                          head_q            [Sources];
  logic           [        10:0] held_q            [Sources];
  logic                          held_add_q;
  src_t                          held_src_q;
  map_t                          hbits_q           [Sources];
  logic           [ Sources-1:0] loading_q;
  logic           [MapWords-1:0] wvalid_q          [Sources];
  logic           [ Sources-1:0] force_q;
  seq_t                          target_q          [Sources];
  logic           [ Sources-1:0] flush_q;
  logic           [ Sources-1:0] due;
  logic           [ Sources-1:0] due_q;
  logic           [ Sources-1:0] expired;
  logic           [ Sources-1:0] name_set_q;
  time_t                         now_q;
  logic           [        10:0] held_total_q;

  logic                          live_q;
  logic           [        15:0] timeout_q;
  logic                          a1_commit;
  src_t                          a1_src;
  seq_t                          a1_seq;
  logic                          a1_head_word;
  map_t                          a1_word;
  fl_reseq_meta_t                a1_meta;
  logic                          a1_beyond;
  logic                          a1_at_head;

  logic           [ Sources-1:0] expo_busy;
  logic           [ Sources-1:0] moving;
  logic                          take_seqinfo;
  logic                          si_valid;
  seqinfo_t                      si;
  seq_t                          si_last;

  logic           [ Sources-1:0] cur_bit;
  logic           [ Sources-1:0] masked;
  logic           [ Sources-1:0] free;
  logic           [ Sources-1:0] hole_want;
  logic           [ Sources-1:0] hole_next;
  logic           [ Sources-1:0] in_record;
  logic           [ Sources-1:0] due_next;
  logic           [ Sources-1:0] cell_next;
  logic           [ Sources-1:0] pick_hot;
  logic           [ Sources-1:0] issue_hot;
  seq_t                          head_plus         [Sources];
  logic                          move_valid;
  src_t                          move_src;
  logic                          pick;
  src_t                          pick_src;
  logic                          pick_cell;
  logic                          pick_flush;
  logic           [ Sources-1:0] word_end;
  logic           [ Sources-1:0] next_valid;
  logic                          finish_any;
  src_t                          finish_src;
  logic           [ Sources-1:0] finish_ready;
  logic                          finish_cand;
  src_t                          finish_cand_src;
  logic                          finish_valid_q;
  src_t                          finish_src_cand_q;
  logic                          rel_room;

  logic                          step_q;
  logic           [ Sources-1:0] step_hot_q;
  src_t                          step_src_q;
  logic                          step_cell_q;
  logic                          step_flush_q;
  logic                          step_named_q;
  logic                          step_cross_q;
  logic                          step_map_q;
  logic                          finish_q;
  src_t                          finish_src_q;
  seq_t                          step_seq;
  logic           [MapWordW-1:0] step_word;

  logic                          load_q;
  src_t                          load_src_q;
  logic                          load_map_q;
  map_t                          map_b_rdata;

  logic           [ Sources-1:0] cur_bit_q;
  logic           [ Sources-1:0] bit_here;
  logic           [ Sources-1:0] bit_after;

  // ==========================================================================
  // Arrival
  // ==========================================================================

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

  fl_reseq_arrive #(
      .CFG    (CFG),
      .rcell_t(rcell_t),
      .wr_t   (wr_t),
      .MapBits(MapBits)
  ) u_arrive (
      .clk             (clk),
      .rst_n           (rst_n),
      .live            (live_q),
      .peer            (peer),
      .peer_up_next    (peer_up_next),
      .rcell_valid     (rcell_valid),
      .rcell_ready     (rcell_ready),
      .rcell           (rcell),
      .cw_valid        (cw_valid),
      .cw_ready        (cw_ready),
      .cw              (cw),
      .head            (head_q),
      .head_plus       (head_plus),
      .head_bits       (hbits_q),
      .word_valid      (wvalid_q),
      .loading         (loading_q),
      .flush           (flush_q),
      .step_hot        (step_hot_q),
      .pick            (pick),
      .pick_cand       (issue_hot),
      .finish_valid    (finish_any),
      .finish_src      (finish_src),
      .load_valid      (load_q),
      .load_src        (load_src_q),
      .load_map        (load_map_q),
      .load_data       (map_b_rdata),
      .commit          (a1_commit),
      .commit_src      (a1_src),
      .commit_seq      (a1_seq),
      .commit_head_word(a1_head_word),
      .commit_word     (a1_word),
      .commit_meta     (a1_meta),
      .beyond          (a1_beyond),
      .at_head         (a1_at_head),
      .window_drop     (window_drop)
  );
  // ==========================================================================
  // Frontier and hole exposure times
  // ==========================================================================

  // Sequence information enters through a register stage, as its source
  // selects the head and frontier compared in the same cycle
  fl_skid #(
      .T(seqinfo_t)
  ) u_si_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seqinfo_valid),
      .in_ready (seqinfo_ready),
      .in_data  (seqinfo),
      .out_valid(si_valid),
      .out_ready(live_q && !a1_commit),
      .out_data (si)
  );

  assign take_seqinfo = si_valid && live_q && !a1_commit;
  assign si_last      = si.next_seq - 1'b1;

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
      .info_src    (src_t'(si.src)),
      .info_last   (si_last),
      .info_up     (peer.up[si.src]),
      .head        (head_q),
      .flush       (flush_q),
      .force_on    (force_q),
      .pick_hot    (pick_hot),
      .step_valid  (step_q),
      .step_src    (step_src_q),
      .clear_valid (finish_any),
      .clear_src   (finish_src),
      .cur_bit     (cur_bit),
      .loading     (loading_q),
      .load_valid  (load_q),
      .load_src    (load_src_q),
      .busy        (expo_busy),
      .moving      (moving),
      .in_record   (in_record),
      .move_valid  (move_valid),
      .move_src    (move_src),
      .due         (due),
      .expired     (expired)
  );

  // ==========================================================================
  // Release choice
  // ==========================================================================

  // The head bit of every source is kept in a flop. Its next value is taken
  // at the head and one past it, and the choice selects between the two.
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      logic               fin;
      logic               load;
      logic [MapBitW-1:0] here;
      logic [MapBitW-1:0] after;
      logic               commit;
      fin    = finish_any && finish_src == src_t'(s);
      load   = load_q && load_src_q == src_t'(s);
      here   = head_q[s][MapBitW-1:0];
      after  = here + 1'b1;
      commit = a1_commit && a1_head_word && a1_src == src_t'(s);
      if (fin) begin
        bit_here[s]  = 1'b0;
        bit_after[s] = 1'b0;
      end else if (load) begin
        // a loaded word is entered at its first number
        bit_here[s]  = load_map_q && map_b_rdata[0];
        bit_after[s] = load_map_q && map_b_rdata[1];
      end else begin
        bit_here[s]  = hbits_q[s][here] || (commit && a1_seq[MapBitW-1:0] == here);
        bit_after[s] = hbits_q[s][after] || (commit && a1_seq[MapBitW-1:0] == after);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_bit_q <= '0;
    end else begin
      cur_bit_q <= (bit_after & pick_hot) | (bit_here & ~pick_hot);
    end
  end

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      logic forcing;
      cur_bit[s] = cur_bit_q[s];
      masked[s] = a1_at_head && a1_src == src_t'(s);
      forcing = force_q[s] && head_q[s] != target_q[s];
      word_end[s] = head_q[s][MapBitW-1:0] == '1;
      head_plus[s] = head_q[s] + 1'b1;
      next_valid[s] = wvalid_q[s][MapWordW'((head_q[s]>>MapBitW)+1'b1)];
      free[s] = !loading_q[s] && !expo_busy[s] && !moving[s] && !masked[s];
      hole_want[s] = forcing || expired[s];
      hole_next[s] = force_q[s] && head_plus[s] != target_q[s];
      cell_next[s] = hbits_q[s][MapBitW'(head_q[s][MapBitW-1:0]+1'b1)];
      due_next[s] = due_q[s] && in_record[s];
    end
  end

  // The deadline test of the cycle before serves the source of a hole just
  // declared, so the cell that names the lost flow follows soon and
  // back-to-back holes expire together. It only turns true with time, and a
  // release that drops the record holds its source anyway.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      due_q <= due;
    end
  end

  fl_reseq_choice #(
      .Sources(Sources)
  ) u_choice (
      .clk        (clk),
      .rst_n      (rst_n),
      .ready      (free),
      .head_cell  (cur_bit),
      .head_hole  (hole_want),
      .due        (due_q),
      .next_cell  (cell_next),
      .next_hole  (hole_next),
      .next_due   (due_next),
      .word_end   (word_end),
      .finish     (finish_any),
      .room       (rel_room),
      .hole_issued(pick && !pick_cell && !pick_flush),
      .issue_hot  (issue_hot),
      .pick       (pick),
      .pick_hot   (pick_hot),
      .pick_src   (pick_src)
  );

  always_comb begin
    pick_cell  = (pick_hot & cur_bit) != '0;
    pick_flush = (pick_hot & flush_q) != '0;
  end

  // ==========================================================================
  // Window clear: found one cycle, applied the next
  // ==========================================================================

  // A flushed source is cleared once it holds no cell. The lowest such source
  // is registered and cleared in the next cycle, unless a hole record of its
  // own is written then. The source issued in the finding cycle is left out,
  // so its held count, flags and head cannot move before the clear.
  always_comb begin
    finish_cand     = 1'b0;
    finish_cand_src = '0;
    for (int s = Sources - 1; s >= 0; s--) begin
      finish_ready[s] = flush_q[s] && held_q[s] == '0 && !(held_add_q && held_src_q == src_t'(s)) &&
          !loading_q[s] && !moving[s] && !step_hot_q[s] && !issue_hot[s];
      if (finish_ready[s]) begin
        finish_cand     = 1'b1;
        finish_cand_src = src_t'(s);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_valid_q <= 1'b0;
    end else begin
      finish_valid_q <= finish_cand && !finish_any;
    end
  end

  always_ff @(posedge clk) begin
    finish_src_cand_q <= finish_cand_src;
  end

  assign finish_src = finish_src_cand_q;
  assign finish_any = finish_valid_q && rel_room && !(move_valid && move_src == finish_src) &&
      !(held_add_q && held_src_q == finish_src);

  // ==========================================================================
  // Release step, applied one cycle after the choice
  // ==========================================================================

  // The choice moves the head and the per-source flags at once by its one-hot
  // vector. Everything addressed by the source index (slot, header and name
  // tables, map load, exposure records) follows from these registers, so the
  // index never lies behind the arbiters.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q     <= 1'b0;
      step_hot_q <= '0;
      finish_q   <= 1'b0;
    end else begin
      step_q     <= pick;
      step_hot_q <= pick_hot;
      finish_q   <= finish_any;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      step_src_q   <= pick_src;
      step_cell_q  <= pick_cell;
      step_flush_q <= pick_flush;
      step_named_q <= (pick_hot & name_set_q) != '0;
      step_cross_q <= (pick_hot & word_end) != '0;
      step_map_q   <= (pick_hot & word_end & next_valid) != '0;
    end
    if (finish_any) begin
      finish_src_q <= finish_src;
    end
  end

  // the head has already moved past the released number
  assign step_seq  = head_q[step_src_q] - 1'b1;
  assign step_word = MapWordW'(head_q[step_src_q] >> MapBitW);

  // ==========================================================================
  // Per-source state
  // ==========================================================================

  logic [Sources-1:0][RefTopW-1:0] ref_top_q;

  // A commit is counted into its source a cycle late, to keep the arrival
  // decision off the 128 counters. A finish waits for the pending count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_add_q <= 1'b0;
    end else begin
      held_add_q <= a1_commit;
    end
  end

  always_ff @(posedge clk) begin
    held_src_q <= a1_src;
  end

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
      ref_top_q    <= '0;
      load_q       <= 1'b0;
      now_q        <= '0;
      held_total_q <= '0;
    end else begin
      now_q  <= now_q + 1'b1;
      load_q <= step_q && step_cross_q;

      // arrival
      if (a1_commit) begin
        if (a1_head_word) begin
          hbits_q[a1_src][a1_seq[MapBitW-1:0]] <= 1'b1;
        end else begin
          wvalid_q[a1_src][MapWordW'(a1_seq>>MapBitW)] <= 1'b1;
        end
      end
      if (a1_beyond) begin
        force_q[a1_src]  <= 1'b1;
        target_q[a1_src] <= a1_seq - seq_t'(Window - 1);
      end

      // release, by the one-hot choice to keep the index off the updates
      for (int s = 0; s < Sources; s++) begin
        held_q[s] <= held_q[s] + 11'(held_add_q && held_src_q == src_t'(s)) -
            11'(step_hot_q[s] && step_cell_q);
        if (pick_hot[s]) begin
          head_q[s] <= head_q[s] + 1'b1;
          if (head_q[s][SeqW-1-:RefTopW] == ref_top_q[s] + RefTopW'(2)) begin
            name_set_q[s] <= 1'b0;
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
      // A control cell names holes only while its number lies in the window,
      // and stops once the head is a window past it, so that it never names
      // a hole a wrap later
      if (take_seqinfo) begin
        name_set_q[src_t'(si.src)] <= si_last - head_q[src_t'(si.src)] < seq_t'(Window);
        ref_top_q[src_t'(si.src)]  <= si.next_seq[SeqW-1-:RefTopW];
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

      held_total_q <= held_total_q + 11'(a1_commit) - 11'(step_q && step_cell_q);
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
      .wdata(a1_word),
      .re   (step_q && step_cross_q && step_map_q),
      .raddr({step_src_q, step_word}),
      .rdata(map_b_rdata)
  );

  always_ff @(posedge clk) begin
    if (step_q && step_cross_q) begin
      load_src_q <= step_src_q;
      load_map_q <= step_map_q;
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
      .info         (si),
      .pick         (step_q),
      .pick_src     (step_src_q),
      .pick_seq     (step_seq),
      .pick_cell    (step_cell_q),
      .pick_flush   (step_flush_q),
      .pick_named   (step_named_q),
      .finish_any   (finish_q),
      .finish_src   (finish_src_q),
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
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      a1_commit |-> held_q[a1_src] + 11'(held_add_q && held_src_q == a1_src) -
      11'(step_hot_q[a1_src] && step_cell_q) < 11'(Window))
  else $error("window of source %0d holds more than its size", a1_src);

  a_release_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick && pick_cell |-> held_q[pick_src] + 11'(held_add_q && held_src_q == pick_src) -
      11'(step_hot_q[pick_src] && step_cell_q) != '0)
  else $error("cell released from an empty window");

  for (genvar s = 0; s < Sources; s++) begin : g_head_bit
    a_head_bit :
    assert property (@(posedge clk) disable iff (!rst_n)
        cur_bit_q[s] == hbits_q[s][head_q[s][MapBitW-1:0]])
    else $error("head bit of source %0d out of step", s);
  end

  a_load_at_word_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_q |-> head_q[load_src_q][MapBitW-1:0] == '0)
  else $error("head word loaded away from its first number");
`endif

endmodule
