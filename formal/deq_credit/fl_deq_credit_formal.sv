// ============================================================================
// fl_deq_credit_formal.sv : proof harness for the dequeue credit count
// ============================================================================

module fl_deq_credit_formal (
    input logic                                         clk,
    input logic                                         rst_n,
    input fl_pkg::card_t                                card_id,
    input fl_pkg::fl_regs_t                             regs,
    input fl_pkg::fl_peer_t                             peer,
    input logic                  [fl_pkg::MaxCards-1:0] dst_reachable,
    input logic                                         commit_valid,
    input fl_pkg::fl_commit_t                           commit,
    input fl_pkg::fl_page_meta_t                        meta_rd_data,
    input logic                                         seal_req_ready,
    input logic                                         seal_rsp_valid,
    input fl_pkg::fl_seal_rsp_t                         seal_rsp,
    input logic                                         grant_valid,
    input fl_pkg::fl_grant_t                            grant,
    input logic                                         rd_req_ready,
    input logic                                         status_cell_ready,
    input fl_pkg::fl_voq_t                              track_voq
);

  import fl_pkg::*;

  localparam int Cards = 2;

  localparam fl_cfg_t Cfg = '{
      cards: Cards,
      ports: 8,
      classes: 8,
      links: 8,
      voqs: 128,
      ext_pages: 64,
      egq_pages: 64,
      egq_banks: 1,
      reseq_window: 128,
      reads_per_port: 4,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic          meta_rd_valid;
  page_t         meta_rd_page;
  logic          seal_req_valid;
  fl_seal_req_t  seal_req;
  logic          grant_ready;
  logic          rd_req_valid;
  fl_rd_req_t    rd_req;
  logic          status_cell_valid;
  fl_ctrl_cell_t status_cell;

  fl_deq #(
      .CFG(Cfg)
  ) u_deq (
      .clk              (clk),
      .rst_n            (rst_n),
      .card_id          (card_id),
      .regs             (regs),
      .peer             (peer),
      .dst_reachable    (dst_reachable),
      .commit_valid     (commit_valid),
      .commit           (commit),
      .meta_rd_valid    (meta_rd_valid),
      .meta_rd_page     (meta_rd_page),
      .meta_rd_data     (meta_rd_data),
      .seal_req_valid   (seal_req_valid),
      .seal_req_ready   (seal_req_ready),
      .seal_req         (seal_req),
      .seal_rsp_valid   (seal_rsp_valid),
      .seal_rsp         (seal_rsp),
      .grant_valid      (grant_valid),
      .grant_ready      (grant_ready),
      .grant            (grant),
      .rd_req_valid     (rd_req_valid),
      .rd_req_ready     (rd_req_ready),
      .rd_req           (rd_req),
      .status_cell_valid(status_cell_valid),
      .status_cell_ready(status_cell_ready),
      .status_cell      (status_cell)
  );

  // ==========================================================================
  // Reset in the first cycle, registers and tracked VOQ steady
  // ==========================================================================

  logic      start_q = 1'b1;
  fl_regs_t  regs_q;
  card_t     card_id_q;
  fl_voq_t   track_voq_q;
  logic      grant_wait_q;
  fl_grant_t grant_q;

  always_ff @(posedge clk) begin
    start_q      <= 1'b0;
    regs_q       <= regs;
    card_id_q    <= card_id;
    track_voq_q  <= track_voq;
    grant_wait_q <= rst_n && grant_valid && !grant_ready;
    grant_q      <= grant;
  end

  assume property (@(posedge clk) start_q == !rst_n);
  assume property (@(posedge clk)
      start_q || (regs == regs_q && card_id == card_id_q && track_voq == track_voq_q));
  assume property (@(posedge clk) int'(track_voq.dst) < Cards && int'(grant.card) < Cards);
  assume property (@(posedge clk) int'(commit.voq.dst) < Cards && int'(peer.clear_card) < Cards);
  assume property (@(posedge clk) !grant_wait_q || (grant_valid && grant == grant_q));

  // ==========================================================================
  // Cells sent and credit granted for the tracked VOQ
  // ==========================================================================

  logic   grant_take;
  logic   cell_send;
  count_t granted_q;
  count_t sent_q;

  assign grant_take = grant_valid && grant_ready && grant.card == track_voq.dst
                    && grant.port == track_voq.port && grant.cls == track_voq.cls;
  assign cell_send = rd_req_valid && rd_req_ready && rd_req.voq == track_voq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
      sent_q    <= '0;
    end else begin
      if (grant_take && count_after(grant.granted, granted_q)) begin
        granted_q <= grant.granted;
      end
      if (cell_send) begin
        sent_q <= sent_q + 1'b1;
      end
    end
  end

  // Grants of the tracked VOQ count up, at most a cap's worth at a time
  assume property (@(posedge clk)
      !(grant_valid && grant.card == track_voq.dst && grant.port == track_voq.port
        && grant.cls == track_voq.cls) || count_t'(grant.granted - granted_q) <= count_t'(64));

  // Peer restarts are left out, as they start both counts over
  assume property (@(posedge clk) !peer.clear_valid);

`ifdef FL_COVER_PATH
  // ==========================================================================
  // Cover path: one VOQ, every stream ready
  // ==========================================================================

  // The cover task narrows the inputs to the traffic of one VOQ toward a card
  // that stays up. Without this the search of the step of the first send ran
  // past ten minutes. The proof task keeps the free inputs.
  assume property (@(posedge clk) track_voq == '0);
  assume property (@(posedge clk) !commit_valid || commit.voq == track_voq);
  assume property (@(posedge clk)
      !grant_valid || (grant.card == track_voq.dst && grant.port == track_voq.port
                       && grant.cls == track_voq.cls));
  assume property (@(posedge clk) !seal_rsp_valid);
  assume property (@(posedge clk) rd_req_ready && status_cell_ready && seal_req_ready);
  assume property (@(posedge clk) peer.up == '1 && dst_reachable == '1);
  assume property (@(posedge clk) regs == '0 && card_id == '0);
  assume property (@(posedge clk)
      commit.new_pages == 6'd1 && commit.tail_words == word_idx_t'(PayloadWords)
      && commit.first_page == commit.tail_page);
  assume property (@(posedge clk) !meta_rd_data.err && meta_rd_data.ends_packet);
  assume property (@(posedge clk) !grant.close && grant.granted == count_t'(8));
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_sent_within_credit :
  assert property (@(posedge clk) !rst_n || !count_after(sent_q, granted_q + 1'b1));

  // reachability of the checked events
  c_send :
  cover property (@(posedge clk) rst_n && cell_send && granted_q != '0);

endmodule
