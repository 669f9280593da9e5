// ============================================================================
// fl_reseq_formal.sv : proof harness for the resequencer windows
// ============================================================================

module fl_reseq_formal (
    input logic                       clk,
    input logic                       rst_n,
    input logic                [15:0] hole_timeout,
    input fl_pkg::fl_peer_t           peer,
    input logic                       rcell_valid,
    input fl_pkg::fl_rcell_t          rcell,
    input logic                       seqinfo_valid,
    input fl_pkg::fl_seqinfo_t        seqinfo,
    input logic                       cw_ready,
    input fl_pkg::egq_page_t          cw_page,
    input logic                       rel_ready,
    input logic                [ 1:0] track_src,
    input fl_pkg::seq_t               track_seq
);

  import fl_pkg::*;

  localparam int Sources = 4;
  localparam int Window = 16;
  localparam int Pages = 16;

  localparam fl_cfg_t Cfg = '{
      cards: Sources,
      ports: 8,
      classes: 8,
      links: 8,
      voqs: 256,
      ext_pages: 64,
      egq_pages: Pages,
      egq_banks: 1,
      reseq_window: Window,
      reads_per_port: 4,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                 rcell_ready;
  logic                 seqinfo_ready;
  logic                 cw_valid;
  fl_egq_wr_t           cw;
  logic                 rel_valid;
  fl_reseq_rel_t        rel;
  logic                 retire_valid;
  fl_retire_t           retire;
  logic                 window_drop;
  logic                 timeout_valid;
  card_t                timeout_src;
  logic          [10:0] held_cells;

  fl_reseq_win #(
      .CFG(Cfg)
  ) u_win (
      .clk          (clk),
      .rst_n        (rst_n),
      .hole_timeout (hole_timeout),
      .peer         (peer),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .cw_valid     (cw_valid),
      .cw_ready     (cw_ready),
      .cw           (cw),
      .cw_page      (cw_page),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel          (rel),
      .retire_valid (retire_valid),
      .retire       (retire),
      .window_drop  (window_drop),
      .timeout_valid(timeout_valid),
      .timeout_src  (timeout_src),
      .held_cells   (held_cells)
  );

  // ==========================================================================
  // Reset in the first cycle, tracked number and settings steady
  // ==========================================================================

  logic               start_q = 1'b1;
  logic        [ 1:0] track_src_q;
  seq_t               track_seq_q;
  logic        [15:0] hole_timeout_q;
  logic               rcell_wait_q;
  fl_rcell_t          rcell_q;
  logic               seqinfo_wait_q;
  fl_seqinfo_t        seqinfo_q;

  always_ff @(posedge clk) begin
    start_q        <= 1'b0;
    track_src_q    <= track_src;
    track_seq_q    <= track_seq;
    hole_timeout_q <= hole_timeout;
    rcell_wait_q   <= rst_n && rcell_valid && !rcell_ready;
    rcell_q        <= rcell;
    seqinfo_wait_q <= rst_n && seqinfo_valid && !seqinfo_ready;
    seqinfo_q      <= seqinfo;
  end

  assume property (@(posedge clk) start_q == !rst_n);
  assume property (@(posedge clk)
      start_q || (track_src == track_src_q && track_seq == track_seq_q
                  && hole_timeout == hole_timeout_q));
  assume property (@(posedge clk) int'(rcell.hdr.src) < Sources && int'(seqinfo.src) < Sources);
  assume property (@(posedge clk) int'(peer.clear_card) < Sources && int'(cw_page) < Pages);
  assume property (@(posedge clk) !rcell_wait_q || (rcell_valid && rcell == rcell_q));
  assume property (@(posedge clk) !seqinfo_wait_q || (seqinfo_valid && seqinfo == seqinfo_q));

  // ==========================================================================
  // Expected release number per source
  // ==========================================================================

  logic [1:0] pick_src;
  logic [1:0] finish_src;
  seq_t       expect_q   [Sources];

  assign pick_src   = u_win.step_src_q;
  assign finish_src = u_win.finish_src;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Sources; s++) begin
        expect_q[s] <= '0;
      end
    end else begin
      if (u_win.step_q) begin
        expect_q[pick_src] <= expect_q[pick_src] + 1'b1;
      end
      if (u_win.finish_any) begin
        expect_q[finish_src] <= '0;
      end
    end
  end

  // ==========================================================================
  // One tracked cell
  // ==========================================================================

  logic      track_commit;
  logic      track_pick;
  logic      track_held_q;
  egq_page_t track_page_q;
  logic      track_r1_q;
  logic      track_r2_q;

  assign track_commit = u_win.a1_commit && u_win.a1_src == track_src && u_win.a1_seq == track_seq;
  assign track_pick   = u_win.step_q && pick_src == track_src && u_win.step_seq == track_seq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_held_q <= 1'b0;
      track_r1_q   <= 1'b0;
      track_r2_q   <= 1'b0;
    end else begin
      if (track_commit) begin
        track_held_q <= 1'b1;
      end else if (track_pick || (u_win.finish_any && finish_src == track_src)) begin
        track_held_q <= 1'b0;
      end
      track_r1_q <= track_pick && u_win.step_cell_q && !u_win.step_flush_q;
      track_r2_q <= track_r1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (track_commit) begin
      track_page_q <= cw_page;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // in order per source, no number twice, none skipped
  a_release_in_order :
  assert property (@(posedge clk) !rst_n || !u_win.step_q || u_win.step_seq == expect_q[pick_src]);

  // a number is accepted once until it is released
  a_accept_once :
  assert property (@(posedge clk) !rst_n || !track_commit || !track_held_q);

  // a held number is released as its cell, a missing one as a hole
  a_release_matches :
  assert property (@(posedge clk) !rst_n || !track_pick || u_win.step_cell_q == track_held_q);

  // the released cell names the page it was written to
  a_release_page :
  assert property (@(posedge clk)
      !rst_n || !track_r2_q || (u_win.u_rel.r2_kind_q == REL_CELL && u_win.u_rel.r2_page_q == track_page_q));

  // reachability of the checked events
  c_release_cell :
  cover property (@(posedge clk) rst_n && track_r2_q);
  c_release_hole :
  cover property (@(posedge clk) rst_n && track_pick && !u_win.step_cell_q);

endmodule
