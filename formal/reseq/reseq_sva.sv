// ============================================================================
// reseq_sva.sv : resequencer window properties as concurrent assertions
// ============================================================================

module fl_reseq_sva #(
    parameter int Sources = 4,
    parameter int Window = 128,
    localparam int SrcW = (Sources > 1) ? $clog2(Sources) : 1,
    localparam int SlotW = $clog2(Window)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             a1_commit,
    input logic                  [SrcW-1:0] a1_src,
    input fl_pkg::seq_t                     a1_seq,
    input fl_pkg::egq_page_t                cw_page,
    input logic                             pick,
    input logic                  [SrcW-1:0] pick_src,
    input fl_pkg::seq_t                     pick_seq,
    input logic                             pick_cell,
    input logic                             pick_flush,
    input logic                             finish_any,
    input logic                  [SrcW-1:0] finish_src,
    input fl_pkg::fl_reseq_rel_e            r2_kind_q,
    input fl_pkg::egq_page_t                r2_page_q
);

  import fl_pkg::*;

  // ==========================================================================
  // Shadow windows
  // ==========================================================================

  seq_t                   expect_q    [Sources];
  logic      [Window-1:0] held_q      [Sources];
  egq_page_t              page_q      [Sources] [Window];
  logic                   r1_check_q;
  logic                   r2_check_q;
  egq_page_t              r1_page_q;
  egq_page_t              r2_expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        expect_q[s] <= '0;
        held_q[s]   <= '0;
      end
      r1_check_q <= 1'b0;
      r2_check_q <= 1'b0;
    end else begin
      if (a1_commit) begin
        held_q[a1_src][SlotW'(a1_seq)] <= 1'b1;
      end
      // the step trails the choice by a cycle, so it may meet another
      // source's clear
      if (pick) begin
        expect_q[pick_src]                 <= expect_q[pick_src] + 1'b1;
        held_q[pick_src][SlotW'(pick_seq)] <= 1'b0;
      end
      if (finish_any) begin
        expect_q[finish_src] <= '0;
        held_q[finish_src]   <= '0;
      end
      r1_check_q <= pick && pick_cell && !pick_flush;
      r2_check_q <= r1_check_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a1_commit) begin
      page_q[a1_src][SlotW'(a1_seq)] <= cw_page;
    end
    r1_page_q   <= page_q[pick_src][SlotW'(pick_seq)];
    r2_expect_q <= r1_page_q;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) pick |-> pick_seq == expect_q[pick_src])
  else
    $error(
        "source %0d released %0d, expected %0d",
        $sampled(
            pick_src
        ),
        $sampled(
            pick_seq
        ),
        $sampled(
            expect_q[pick_src]
        )
    );

  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      a1_commit && !(pick && pick_src == a1_src && SlotW'(pick_seq) == SlotW'(a1_seq))
      |-> !held_q[a1_src][SlotW'(a1_seq)])
  else $error("source %0d number %0d accepted twice", $sampled(a1_src), $sampled(a1_seq));

  a_release_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      pick |-> pick_cell == held_q[pick_src][SlotW'(pick_seq)])
  else
    $error(
        "source %0d number %0d released as the wrong kind", $sampled(pick_src), $sampled(pick_seq)
    );

  a_release_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      r2_check_q |-> r2_kind_q == REL_CELL && r2_page_q == r2_expect_q)
  else
    $error(
        "released cell names page %0d, written to %0d", $sampled(r2_page_q), $sampled(r2_expect_q)
    );

endmodule

bind fl_reseq_win fl_reseq_sva #(
    .Sources(Sources),
    .Window (Window)
) u_reseq_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .a1_commit (a1_commit),
    .a1_src    (a1_src),
    .a1_seq    (a1_seq),
    .cw_page   (cw_page),
    .pick      (step_q),
    .pick_src  (step_src_q),
    .pick_seq  (step_seq),
    .pick_cell (step_cell_q),
    .pick_flush(step_flush_q),
    .finish_any(finish_any),
    .finish_src(finish_src),
    .r2_kind_q (u_rel.r2_kind_q),
    .r2_page_q (u_rel.r2_page_q)
);
