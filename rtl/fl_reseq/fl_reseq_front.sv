// ============================================================================
// fl_reseq_front.sv : frontier, hole records and expiry per source
// ============================================================================

module fl_reseq_front #(
    parameter int Sources = 128,
    parameter int Window = 1024,
    parameter int TimeW = 17,
    localparam int SrcW = $clog2(Sources)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic         [  TimeW-1:0] now,
    input  logic         [       15:0] hole_timeout,
    // cell accepted into a window
    input  logic                       commit_valid,
    input  logic         [   SrcW-1:0] commit_src,
    input  fl_pkg::seq_t               commit_seq,
    // last sequence number sent, from a control cell
    input  logic                       info_valid,
    input  logic         [   SrcW-1:0] info_src,
    input  fl_pkg::seq_t               info_last,
    input  logic                       info_up,
    // window state
    input  fl_pkg::seq_t               head        [Sources],
    input  logic         [Sources-1:0] flush,
    input  logic         [Sources-1:0] force_on,
    // head moved by one, the same step a cycle later, window cleared
    input  logic         [Sources-1:0] pick_hot,
    input  logic                       step_valid,
    input  logic         [   SrcW-1:0] step_src,
    input  logic                       clear_valid,
    input  logic         [   SrcW-1:0] clear_src,
    // head of each window present, head word being loaded
    input  logic         [Sources-1:0] cur_bit,
    input  logic         [Sources-1:0] loading,
    input  logic                       load_valid,
    input  logic         [   SrcW-1:0] load_src,
    // sources held from release, holes due and expired
    output logic         [Sources-1:0] busy,
    output logic         [Sources-1:0] moving,
    output logic         [Sources-1:0] in_record,
    output logic                       move_valid,
    output logic         [   SrcW-1:0] move_src,
    output logic         [Sources-1:0] due,
    output logic         [Sources-1:0] expired
);

  import fl_pkg::*;

  // Four groups keep the expiry check within four cycles of each deadline
  localparam int ScanGroups = 4;
  localparam int ScanW = $clog2(ScanGroups);
  localparam int ScanPer = (Sources + ScanGroups - 1) / ScanGroups;

  typedef logic [TimeW-1:0] time_t;
  typedef logic [SrcW-1:0] src_t;

  seq_t                front_q       [Sources];
  logic                upd_commit_q;
  logic                upd_info_q;
  src_t                upd_src_q;
  seq_t                upd_seq_q;
  time_t               upd_time_q;
  logic                front_move;
  src_t                front_src;
  seq_t                front_new;
  logic                front_hole;

  logic                move_valid_q;
  src_t                move_src_q;
  seq_t                move_end_q;
  time_t               move_time_q;

  logic  [Sources-1:0] oldest_valid;
  time_t               oldest_time   [Sources];

  logic  [Sources-1:0] expired_next;
  logic  [  ScanW-1:0] scan_q;
  logic                recheck_q;
  src_t                recheck_src_q;
  logic                reload_q;
  src_t                reload_src_q;

  // ==========================================================================
  // Frontier
  // ==========================================================================

  // Arrivals and control cells reach the frontier a cycle late, because the
  // commit is the last signal of the arrival decision. The control cell's
  // window and flush test is taken on arrival. A clear of the same source in
  // either cycle cancels the update, as it would have overwritten it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_commit_q <= 1'b0;
      upd_info_q   <= 1'b0;
    end else begin
      upd_commit_q <= commit_valid && !(clear_valid && clear_src == commit_src);
      upd_info_q   <= !commit_valid && info_valid && info_up && !flush[info_src] &&
          info_last - head[info_src] < seq_t'(Window) && !(clear_valid && clear_src == info_src);
    end
  end

  always_ff @(posedge clk) begin
    upd_src_q  <= commit_valid ? commit_src : info_src;
    upd_seq_q  <= commit_valid ? commit_seq : info_last;
    upd_time_q <= now;
  end

  always_comb begin
    seq_t distance;
    distance = upd_seq_q - front_q[upd_src_q];
    front_src = upd_src_q;
    front_new = upd_seq_q + 1'b1;
    front_move = (upd_commit_q || upd_info_q) && !distance[SeqW-1] &&
        !(clear_valid && clear_src == upd_src_q);
    // an arrival right at the frontier leaves no hole, a control cell always
    front_hole = front_move && (upd_info_q || distance != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        front_q[s] <= '0;
      end
    end else begin
      if (front_move) begin
        front_q[front_src] <= front_new;
      end
      if (clear_valid) begin
        front_q[clear_src] <= '0;
      end
    end
  end

  // ==========================================================================
  // Hole records
  // ==========================================================================

  // The record of a jump is written one cycle late to keep the arrival
  // decision off the ring update. Only a forced source can release the holes
  // of a new record at once, so it is held for that cycle, and no step passes
  // the record's end before it is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_valid_q <= 1'b0;
    end else begin
      move_valid_q <= front_hole;
    end
  end

  always_ff @(posedge clk) begin
    if (front_hole) begin
      move_src_q  <= front_src;
      move_end_q  <= front_new;
      move_time_q <= upd_time_q;
    end
  end

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      moving[s] = force_on[s] && ((move_valid_q && move_src_q == src_t'(s)) ||
          ((upd_commit_q || upd_info_q) && upd_src_q == src_t'(s)));
    end
  end

  assign move_valid = move_valid_q;
  assign move_src   = move_src_q;

  fl_reseq_expo #(
      .Sources(Sources),
      .TimeW  (TimeW)
  ) u_expo (
      .clk         (clk),
      .rst_n       (rst_n),
      .now         (now),
      .hole_eighth (hole_timeout[15:3]),
      .move_valid  (move_valid_q),
      .move_src    (move_src_q),
      .move_end    (move_end_q),
      .move_time   (move_time_q),
      .head        (head),
      .step_valid  (step_valid),
      .step_src    (step_src),
      .clear_valid (clear_valid),
      .clear_src   (clear_src),
      .oldest_valid(oldest_valid),
      .oldest_time (oldest_time),
      .busy        (busy),
      .in_record   (in_record)
  );

  // ==========================================================================
  // Expiry
  // ==========================================================================

  // Every source's oldest record is timed at once, so the locked source of
  // the release choice selects a single bit
  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      time_t age;
      age    = now - oldest_time[s];
      due[s] = oldest_valid[s] && age >= time_t'(hole_timeout);
    end
  end

  // Scan four cycles a pass, and recheck the source whose step was applied
  // last cycle at once, so holes behind a burst of cells expire back to back.
  // A source whose step is applied now may still show the record it passes,
  // so it is not scanned in that cycle.
  //
  // That recheck falls in the map word load when the step entered a new
  // word, so the source is checked again in the cycle after its load.
  // Otherwise a hole at the first number of a word waits up to a whole scan
  // pass.
  always_comb begin
    expired_next = expired;
    if (recheck_q) begin
      expired_next[recheck_src_q] = !cur_bit[recheck_src_q] && due[recheck_src_q] &&
          !loading[recheck_src_q] && !busy[recheck_src_q];
    end
    if (reload_q) begin
      expired_next[reload_src_q] = !cur_bit[reload_src_q] && due[reload_src_q] &&
          !loading[reload_src_q] && !busy[reload_src_q];
    end
    for (int k = 0; k < ScanPer; k++) begin
      int s;
      s = int'(scan_q) + k * ScanGroups;
      if (s < Sources) begin
        expired_next[s] = !cur_bit[s] && due[s] && !loading[s] && !busy[s];
      end
    end
    if (clear_valid) begin
      expired_next[clear_src] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired       <= '0;
      scan_q        <= '0;
      recheck_q     <= 1'b0;
      recheck_src_q <= '0;
      reload_q      <= 1'b0;
      reload_src_q  <= '0;
    end else begin
      scan_q        <= scan_q + 1'b1;
      recheck_q     <= step_valid;
      recheck_src_q <= step_src;
      reload_q      <= load_valid;
      reload_src_q  <= load_src;
      expired       <= expired_next & ~pick_hot;
    end
  end

endmodule
