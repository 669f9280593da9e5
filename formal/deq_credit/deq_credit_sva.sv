// ============================================================================
// deq_credit_sva.sv : dequeue credit count as concurrent assertions
// ============================================================================

module fl_deq_credit_sva (
    input logic               clk,
    input logic               rst_n,
    input fl_pkg::fl_peer_t   peer,
    input logic               grant_valid,
    input logic               grant_ready,
    input fl_pkg::fl_grant_t  grant,
    input logic               rd_req_valid,
    input logic               rd_req_ready,
    input fl_pkg::fl_rd_req_t rd_req
);

  import fl_pkg::*;

  localparam int Voqs = 1 << VoqW;

  // ==========================================================================
  // Credit granted and cells sent per VOQ
  // ==========================================================================

  count_t                granted_q  [Voqs];
  count_t                sent_q     [Voqs];
  logic   [MaxCards-1:0] cleared_q;
  logic   [    VoqW-1:0] grant_voq;
  logic   [    VoqW-1:0] send_voq;
  logic                  grant_take;
  logic                  cell_send;

  assign grant_voq  = {grant.card, grant.port, grant.cls};
  assign send_voq   = rd_req.voq;
  assign grant_take = grant_valid && grant_ready;
  assign cell_send  = rd_req_valid && rd_req_ready;

  // A restart of the peer starts its counts over, so its VOQs are no longer checked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < Voqs; v++) begin
        granted_q[v] <= '0;
        sent_q[v]    <= '0;
      end
      cleared_q <= '0;
    end else begin
      if (grant_take && count_after(grant.granted, granted_q[grant_voq])) begin
        granted_q[grant_voq] <= grant.granted;
      end
      if (cell_send) begin
        sent_q[send_voq] <= sent_q[send_voq] + 1'b1;
      end
      if (peer.clear_valid) begin
        cleared_q[peer.clear_card] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_sent_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cell_send && !cleared_q[rd_req.voq.dst]
      |-> !count_after(
      sent_q[send_voq] + 1'b1, granted_q[send_voq] + 1'b1
  ))
  else
    $error(
        "VOQ %0h sent %0d cells against %0d granted",
        $sampled(
            send_voq
        ),
        $sampled(
            sent_q[send_voq]
        ) + 1,
        $sampled(
            granted_q[send_voq]
        )
    );

endmodule

bind fl_deq fl_deq_credit_sva u_deq_credit_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .peer        (peer),
    .grant_valid (grant_valid),
    .grant_ready (grant_ready),
    .grant       (grant),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req      (rd_req)
);
