// ============================================================================
// fl_reseq_choice.sv : release choice by two subschedulers
// ============================================================================

module fl_reseq_choice #(
    parameter int Sources = 128,
    localparam int SrcW = $clog2(Sources),
    localparam int Groups = 2,
    localparam int PerGroup = Sources / Groups,
    localparam int IndexW = SrcW - 1
) (
    input  logic               clk,
    input  logic               rst_n,
    // per-source state, in the deciding and in the issuing cycle
    input  logic [Sources-1:0] ready,
    input  logic [Sources-1:0] head_cell,
    input  logic [Sources-1:0] head_hole,
    input  logic [Sources-1:0] due,
    // the same one past the head, and a head at the end of its map word
    input  logic [Sources-1:0] next_cell,
    input  logic [Sources-1:0] next_hole,
    input  logic [Sources-1:0] next_due,
    input  logic [Sources-1:0] word_end,
    // window clear and release queue room of the cycle
    input  logic               finish,
    input  logic               room,
    // the issued release declares a hole
    input  logic               hole_issued,
    // candidate of the cycle and issued release
    output logic [Sources-1:0] issue_hot,
    output logic               pick,
    output logic [Sources-1:0] pick_hot,
    output logic [   SrcW-1:0] pick_src
);

  typedef logic [PerGroup-1:0] group_vec_t;
  typedef logic [IndexW-1:0] index_t;

  typedef enum logic [1:0] {
    KIND_LOCK = 2'd0,
    KIND_HOLE = 2'd1,
    KIND_CELL = 2'd2,
    KIND_NEXT = 2'd3
  } kind_e;

  logic                     turn_q;
  index_t                   hole_ptr_q   [Groups];
  index_t                   cell_ptr_q   [Groups];
  logic       [ Groups-1:0] lock_q;
  logic       [Sources-1:0] lock_hot_q;

  group_vec_t               lock_req     [Groups];
  group_vec_t               hole_req     [Groups];
  group_vec_t               cell_req     [Groups];
  group_vec_t               group_grant  [Groups];
  kind_e                    group_kind   [Groups];
  logic       [ Groups-1:0] group_any;
  logic       [ Groups-1:0] lock_hit;
  logic                     chosen;
  logic                     others;
  logic                     again;
  logic                     chain;
  logic                     choose_valid;
  group_vec_t               choose_grant;

  logic                     cand_valid_q;
  logic                     cand_group_q;
  index_t                   cand_index_q;
  kind_e                    cand_kind_q;
  logic       [Sources-1:0] cand_hot_q;
  logic       [Sources-1:0] cand_hot;
  logic                     still;

  // ==========================================================================
  // Round robin within a group
  // ==========================================================================

  // First request at or after the pointer, else the first request
  function automatic group_vec_t rr_grant(group_vec_t req, index_t pointer);
    group_vec_t upper;
    for (int i = 0; i < PerGroup; i++) begin
      upper[i] = req[i] && index_t'(i) >= pointer;
    end
    if (upper != '0) begin
      return upper & (~upper + group_vec_t'(1));
    end
    return req & (~req + group_vec_t'(1));
  endfunction

  function automatic index_t index_of(group_vec_t grant);
    index_t index;
    index = '0;
    for (int i = 0; i < PerGroup; i++) begin
      index |= grant[i] ? index_t'(i) : '0;
    end
    return index;
  endfunction

  function automatic index_t next_index(index_t index);
    return (index == index_t'(PerGroup - 1)) ? '0 : index + 1'b1;
  endfunction

  // ==========================================================================
  // Decision of the cycle
  // ==========================================================================

  // Source s belongs to group s mod 2. The source issued in this cycle is left
  // out, because its state takes the release only at the end of the cycle.
  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      for (int i = 0; i < PerGroup; i++) begin
        logic free;
        logic cell_here;
        logic hole_here;
        free = ready[i*Groups+g] && !cand_hot_q[i*Groups+g];
        cell_here = head_cell[i*Groups+g];
        hole_here = head_hole[i*Groups+g];
        lock_req[g][i] = lock_q[g] && lock_hot_q[i*Groups+g] && free &&
            (cell_here || due[i*Groups+g] || hole_here);
        hole_req[g][i] = free && !cell_here && hole_here;
        cell_req[g][i] = free && cell_here;
      end
    end
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      lock_hit[g]  = lock_req[g] != '0;
      group_any[g] = lock_hit[g] || hole_req[g] != '0 || cell_req[g] != '0;
      if (lock_req[g] != '0) begin
        group_kind[g]  = KIND_LOCK;
        group_grant[g] = lock_req[g];
      end else if (hole_req[g] != '0) begin
        group_kind[g]  = KIND_HOLE;
        group_grant[g] = rr_grant(hole_req[g], hole_ptr_q[g]);
      end else begin
        group_kind[g]  = KIND_CELL;
        group_grant[g] = rr_grant(cell_req[g], cell_ptr_q[g]);
      end
    end
  end

  // The group whose turn it is decides, unless the other holds a lock. The
  // other also takes the turn when the first has nothing to release, so one
  // release a cycle is kept. When no other source has anything, the source
  // issued now goes again with the number after its head, so one source alone
  // still releases a cell a cycle. A cell written at that number in this
  // cycle is seen by the next decision only.
  assign others = group_any != '0;
  assign again = cand_valid_q && (cand_hot_q & (next_cell | next_hole) & ~word_end) != '0;

  // A hole issued now is followed by its own source at once when the next
  // number is a cell or a due hole of the same record, as the lock would a
  // cycle later, so a run of expired holes still leaves one a cycle. A cell
  // issued now is followed the same way when the next number is a due hole,
  // because the expiry recheck after the cell would take three more cycles
  // and a hole merged into an older record has used up part of its time.
  assign chain = cand_valid_q && (cand_hot_q & ~word_end &
      ((~head_cell & (next_cell | next_due | next_hole)) | (head_cell & next_due & ~next_cell)))
      != '0;

  always_comb begin
    if (chain || !others) begin
      chosen = cand_group_q;
    end else if (lock_hit != '0) begin
      chosen = lock_hit[1];
    end else begin
      chosen = group_any[turn_q] ? turn_q : !turn_q;
    end
  end

  assign choose_valid = (others || again || chain) && !finish;
  assign choose_grant = group_grant[chosen];

  always_comb begin
    for (int s = 0; s < Sources; s++) begin
      if (others && !chain) begin
        cand_hot[s] = !finish && (s % Groups) == int'(chosen) && choose_grant[s/Groups];
      end else begin
        cand_hot[s] = choose_valid && cand_hot_q[s];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= 1'b0;
      cand_valid_q <= 1'b0;
      cand_hot_q   <= '0;
    end else begin
      turn_q       <= !turn_q;
      cand_valid_q <= choose_valid;
      cand_hot_q   <= cand_hot;
    end
  end

  always_ff @(posedge clk) begin
    if (chain) begin
      cand_kind_q <= KIND_LOCK;
    end else if (others) begin
      cand_group_q <= chosen;
      cand_index_q <= index_of(choose_grant);
      cand_kind_q  <= group_kind[chosen];
    end else begin
      cand_kind_q <= KIND_NEXT;
    end
  end

  // ==========================================================================
  // Issue of the decision taken a cycle before
  // ==========================================================================

  // A lock candidate may release a hole past its deadline before the scan
  // flags it, so it is checked against the deadline too
  assign still = (cand_hot_q & ready & (head_cell | head_hole | (due & {Sources{cand_kind_q == KIND_LOCK}})))
      != '0;
  assign pick = cand_valid_q && !finish && room && still;
  assign pick_hot = pick ? cand_hot_q : '0;
  assign issue_hot = cand_hot_q;
  assign pick_src = {cand_index_q, cand_group_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int g = 0; g < Groups; g++) begin
        hole_ptr_q[g] <= '0;
        cell_ptr_q[g] <= '0;
      end
      lock_q     <= '0;
      lock_hot_q <= '0;
    end else begin
      // pointers move only on an issued release
      if (pick && cand_kind_q == KIND_HOLE) begin
        hole_ptr_q[cand_group_q] <= next_index(cand_index_q);
      end
      if (pick && cand_kind_q == KIND_CELL) begin
        cell_ptr_q[cand_group_q] <= next_index(cand_index_q);
      end

      // A lock serves the next decision only, because the deadline test it
      // may use is a cycle old
      lock_q <= '0;
      if (pick) begin
        lock_q[cand_group_q] <= hole_issued;
        for (int s = 0; s < Sources; s++) begin
          if ((s % Groups) == int'(cand_group_q)) begin
            lock_hot_q[s] <= cand_hot_q[s];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (Sources % Groups == 0)
    else $error("source count not a multiple of the groups");
  end

  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_hot))
  else $error("release of more than one source");

  a_pick_index :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_hot[pick_src])
  else $error("release index and vector differ");

  a_repeat_alone :
  assert property (@(posedge clk) disable iff (!rst_n) pick ##1 pick && (pick_hot & $past(
      pick_hot
  )) != '0 |-> $past(
      !others || chain
  ))
  else $error("source released again while others were waiting");
`endif

endmodule
