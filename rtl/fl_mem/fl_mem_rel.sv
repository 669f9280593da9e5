// ============================================================================
// fl_mem_rel.sv : release order of completed reads
// ============================================================================

module fl_mem_rel #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter int OutDepth = 4,
    localparam int Ids = 2 * CFG.reads_per_port,
    localparam int IdW = $clog2(Ids),
    localparam int OutCountW = $clog2(OutDepth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // per-read state
    input  logic [      Ids-1:0] busy_q,
    input  logic [      Ids-1:0] done_q,
    input  logic [      Ids-1:0] pred_pending_q,
    input  logic [      Ids-1:0] has_succ_q,
    input  logic [      IdW-1:0] succ_q        [Ids],
    // output queue
    input  logic [OutCountW-1:0] out_count,
    input  logic                 rd_valid_q,
    // release, one a cycle
    output logic [      Ids-1:0] rel_onehot,
    output logic                 rel_valid_q,
    output logic [      IdW-1:0] rel_id_q,
    output logic                 slow_clear,
    output logic [      IdW-1:0] slow_succ_id
);

  localparam int GroupSize = 16;
  localparam int Groups = Ids / GroupSize;
  localparam int GroupW = $clog2(Groups);
  localparam int MemberW = $clog2(GroupSize);

  typedef logic [IdW-1:0] id_t;

  logic                             rel_took_q;

  // A head is complete and its predecessor is gone. The follower is the
  // successor of a released read, kept out of the heads so a chain of one
  // VOQ releases one read a cycle without a wake-up round trip.
  logic [   Ids-1:0]                heads;
  logic                             follow_valid_q;
  id_t                              follow_id_q;
  logic                             fast;
  logic                             room;
  logic                             arb_accept;
  logic [Groups-1:0]                group_req;
  logic [Groups-1:0]                group_grant;
  logic [GroupW-1:0]                group_index;
  logic [Groups-1:0][GroupSize-1:0] member_grant;
  logic [Groups-1:0][  MemberW-1:0] member_index;
  logic [   Ids-1:0]                arb_onehot;
  id_t                              arb_id;
  logic                             rel_now;
  id_t                              rel_id;
  logic                             follow_next_valid;
  id_t                              follow_next_id;
  logic                             took_succ;
  logic                             slow_succ;

  assign heads = busy_q & done_q & ~pred_pending_q;

  assign room = (out_count + OutCountW'(rel_valid_q) + OutCountW'(rd_valid_q)) <
                OutCountW'(OutDepth);
  assign fast = follow_valid_q && done_q[follow_id_q] && room;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_req[g] = |heads[g*GroupSize+:GroupSize];
    end
  end

  assign arb_accept = room && !fast;

  fl_rr_arb #(
      .N(Groups)
  ) u_group_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (group_req),
      .accept     (arb_accept),
      .grant      (group_grant),
      .grant_index(group_index)
  );

  for (genvar g = 0; g < Groups; g++) begin : g_member_arb
    fl_rr_arb #(
        .N(GroupSize)
    ) u_member_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (heads[g*GroupSize+:GroupSize]),
        .accept     (arb_accept && group_grant[g]),
        .grant      (member_grant[g]),
        .grant_index(member_index[g])
    );
  end

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      arb_onehot[g*GroupSize+:GroupSize] = group_grant[g] ? member_grant[g] : '0;
    end
  end
  assign arb_id  = {group_index, member_index[group_index]};

  assign rel_now = fast || (arb_accept && |group_req);
  assign rel_id  = fast ? follow_id_q : arb_id;

  always_comb begin
    rel_onehot = '0;
    if (fast) begin
      rel_onehot[follow_id_q] = 1'b1;
    end else if (arb_accept) begin
      rel_onehot = arb_onehot;
    end
  end

  // Successor of the read released a cycle ago that the fast path missed
  assign slow_succ    = rel_valid_q && !rel_took_q && has_succ_q[rel_id_q];
  assign slow_succ_id = succ_q[rel_id_q];
  assign took_succ    = fast && has_succ_q[follow_id_q];

  always_comb begin
    follow_next_valid = follow_valid_q;
    follow_next_id    = follow_id_q;
    slow_clear        = 1'b0;
    if (fast) begin
      follow_next_valid = has_succ_q[follow_id_q];
      follow_next_id    = succ_q[follow_id_q];
    end
    if (slow_succ) begin
      if (!follow_next_valid) begin
        follow_next_valid = 1'b1;
        follow_next_id    = slow_succ_id;
      end else begin
        slow_clear = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_valid_q <= 1'b0;
      follow_id_q    <= '0;
      rel_valid_q    <= 1'b0;
      rel_id_q       <= '0;
      rel_took_q     <= 1'b0;
    end else begin
      follow_valid_q <= follow_next_valid;
      follow_id_q    <= follow_next_id;
      rel_valid_q    <= rel_now;
      rel_id_q       <= rel_id;
      rel_took_q     <= took_succ;
    end
  end


  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_release_complete :
  assert property (@(posedge clk) disable iff (!rst_n) (rel_onehot & ~(busy_q & done_q)) == '0)
  else $error("release of a read that is not complete");

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rel_onehot))
  else $error("two releases in one cycle");

  a_follower_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      follow_valid_q |-> busy_q[follow_id_q] && pred_pending_q[follow_id_q])
  else $error("follower is not a waiting read");
`endif

endmodule
