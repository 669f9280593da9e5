// ============================================================================
// fl_deq_pick.sv : four subschedulers taking turns on one pipeline
// ============================================================================

module fl_deq_pick #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int PerCard = 1 << PcW,
    localparam int Voqs = Cards * PerCard,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [   Cards-1:0]              dest_elig,
    input  logic [   Cards-1:0]              dest_ok,
    input  logic                             hold,
    input  logic [   Cards-1:0][PerCard-1:0] elig,
    input  logic [    Voqs-1:0]              ready,
    input  logic [    Voqs-1:0]              credit,
    input  logic [         2:0]              free_slots,
    // pick in flight, masked from later picks
    output logic                             mark_valid,
    output logic [ VoqIdxW-1:0]              mark_index,
    output logic [CardIdxW-1:0]              mark_dest,
    output logic [ PerCard-1:0]              mark_onehot,
    output logic                             unmark_valid,
    output logic [ VoqIdxW-1:0]              unmark_index,
    // accepted pick
    output logic                             pick_valid,
    output logic [ VoqIdxW-1:0]              pick_index
);

  localparam int Subs = 4;
  localparam int SubW = $clog2(Subs);

  typedef logic [CardIdxW-1:0] card_idx_t;
  typedef logic [PcW-1:0] pc_t;

  // ==========================================================================
  // Pointers, one set per subscheduler
  // ==========================================================================

  card_idx_t               dest_ptr_q   [Subs];
  pc_t                     pc_ptr_q     [Subs] [Cards];
  logic      [   SubW-1:0] turn_q;

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  logic                    s1_valid_q;
  logic      [   SubW-1:0] s1_sub_q;
  card_idx_t               s1_dest_q;
  logic                    s2_valid_q;
  logic      [   SubW-1:0] s2_sub_q;
  card_idx_t               s2_dest_q;
  logic      [PerCard-1:0] s2_row_q;
  logic                    s3_valid_q;
  logic      [   SubW-1:0] s3_sub_q;
  card_idx_t               s3_dest_q;
  pc_t                     s3_pc_q;

  // ==========================================================================
  // Stage 0: destination, round robin from the subscheduler's pointer
  // ==========================================================================

  logic      [        2:0] in_flight;
  logic                    start;
  logic                    s3_accept;
  logic      [   SubW-1:0] next_turn;
  card_idx_t               next_ptr;
  logic      [  Cards-1:0] next_upper;
  logic      [  Cards-1:0] dest_upper_q;
  logic                    dest_found;
  card_idx_t               dest_pick;

  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q) + 3'(s3_valid_q);
  assign start     = free_slots > in_flight;
  assign next_turn = turn_q + 1'b1;

  // The pointer mask of the next turn is formed a cycle ahead. The pick taken
  // now belongs to that turn, so its pointer move is forwarded.
  always_comb begin
    next_ptr = dest_ptr_q[next_turn];
    if (s3_accept && s3_sub_q == next_turn) begin
      next_ptr = (int'(s3_dest_q) == Cards - 1) ? '0 : s3_dest_q + 1'b1;
    end
    for (int d = 0; d < Cards; d++) begin
      next_upper[d] = card_idx_t'(d) >= next_ptr;
    end
  end

  fl_deq_first #(
      .N(Cards)
  ) u_dest (
      .bits  (dest_elig),
      .upper (dest_upper_q),
      .found (dest_found),
      .onehot(),
      .index (dest_pick)
  );

  // ==========================================================================
  // Stage 1: row and pointer of the destination
  // ==========================================================================

  // A subscheduler comes back every four cycles, after its last pointer move,
  // so the pointer can be read a stage early
  pc_t                s1_pc_ptr;
  logic [PerCard-1:0] s1_upper;

  assign s1_pc_ptr = pc_ptr_q[s1_sub_q][s1_dest_q];

  always_comb begin
    for (int i = 0; i < PerCard; i++) begin
      s1_upper[i] = pc_t'(i) >= s1_pc_ptr;
    end
  end

  // ==========================================================================
  // Stage 2: (port, class) within the destination
  // ==========================================================================

  logic [PerCard-1:0] s2_upper_q;
  logic [PerCard-1:0] row_masked;
  logic               pc_found;
  logic [PerCard-1:0] pc_onehot;
  pc_t                pc_pick;
  logic               pc_ok;

  always_comb begin
    row_masked = s2_row_q;
    // the previous pick was marked after this row was read
    if (s3_valid_q && s3_dest_q == s2_dest_q) begin
      row_masked[s3_pc_q] = 1'b0;
    end
  end

  fl_deq_first #(
      .N(PerCard)
  ) u_pc (
      .bits  (row_masked),
      .upper (s2_upper_q),
      .found (pc_found),
      .onehot(pc_onehot),
      .index (pc_pick)
  );

  // Ready and credit are sampled here and checked in stage 3. Neither bit of
  // a VOQ marked busy is cleared in between but by a peer clear, and picks
  // wait while a clear is pending.
  assign pc_ok = (ready[s2_dest_q*PerCard+:PerCard] & credit[s2_dest_q*PerCard+:PerCard] &
                  pc_onehot) != '0;

  // ==========================================================================
  // Stage 3: check the pick against the current state
  // ==========================================================================

  // The destination check is the one of stage 2, registered, to keep the
  // 128-way lookup off the busy-bit path. A card that goes down in between is
  // caught by the slot's own destination flag before a cell is decided.
  logic [VoqIdxW-1:0] s3_index;
  logic               s3_ok_q;
  logic               s3_dest_ok_q;

  assign s3_index = {s3_dest_q, s3_pc_q};
  assign s3_accept = s3_valid_q && s3_ok_q && s3_dest_ok_q && !hold && (free_slots != '0);

  assign mark_valid = s2_valid_q && pc_found;
  assign mark_index = {s2_dest_q, pc_pick};
  assign mark_dest = s2_dest_q;
  assign mark_onehot = pc_onehot;
  assign unmark_valid = s3_valid_q && !s3_accept;
  assign unmark_index = s3_index;
  assign pick_valid = s3_accept;
  assign pick_index = s3_index;

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q       <= '0;
      dest_upper_q <= '1;
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      for (int s = 0; s < Subs; s++) begin
        dest_ptr_q[s] <= '0;
        for (int d = 0; d < Cards; d++) begin
          pc_ptr_q[s][d] <= '0;
        end
      end
    end else begin
      turn_q       <= next_turn;
      dest_upper_q <= next_upper;
      s1_valid_q   <= start && dest_found;
      s2_valid_q   <= s1_valid_q;
      s3_valid_q   <= s2_valid_q && pc_found;

      // pointers move only when the pick is taken
      if (s3_accept) begin
        dest_ptr_q[s3_sub_q] <= (int'(s3_dest_q) == Cards - 1) ? '0 : s3_dest_q + 1'b1;
        pc_ptr_q[s3_sub_q][s3_dest_q] <= s3_pc_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_sub_q <= turn_q;
    s1_dest_q <= dest_pick;
    s2_sub_q <= s1_sub_q;
    s2_dest_q <= s1_dest_q;
    s2_row_q <= elig[s1_dest_q];
    s2_upper_q <= s1_upper;
    s3_sub_q <= s2_sub_q;
    s3_dest_q <= s2_dest_q;
    s3_pc_q <= pc_pick;
    s3_ok_q <= pc_ok;
    s3_dest_ok_q <= dest_ok[s2_dest_q];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_double_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_valid && s3_valid_q |-> mark_index != s3_index)
  else $error("one VOQ picked twice in flight");
`endif

endmodule
