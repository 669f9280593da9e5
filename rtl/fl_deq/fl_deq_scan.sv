// ============================================================================
// fl_deq_scan.sv : owed status scan and refresh sweep
// ============================================================================

module fl_deq_scan #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int PerCard = 1 << PcW,
    localparam int Voqs = Cards * PerCard,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [       19:0] refresh_interval,
    input  logic [   Voqs-1:0] owed,
    input  logic [   Voqs-1:0] busy,
    output logic               scan_valid,
    output logic [VoqIdxW-1:0] scan_index,
    output logic               scan_busy,
    input  logic               scan_take,
    output logic               sweep
);

  // ==========================================================================
  // Owed VOQs not held by a slot, one destination row at a time
  // ==========================================================================

  logic [    Voqs-1:0] owed_free;
  logic [   Cards-1:0] owed_dest_q;
  logic                next_valid_q;
  logic [CardIdxW-1:0] next_dest_q;
  logic [   Cards-1:0] next_upper_q;
  logic                row_valid_q;
  logic [CardIdxW-1:0] row_dest_q;
  logic [ PerCard-1:0] row_q;

  assign owed_free = owed & ~busy;

  // ---------------------------------------------------------------------------
  // Next destination, round robin over the owed summary
  // ---------------------------------------------------------------------------

  logic             dest_found;
  logic [Cards-1:0] dest_onehot;
  logic [Cards-1:0] dest_above;

  fl_deq_first #(
      .N(Cards)
  ) u_dest (
      .bits  (owed_dest_q),
      .upper (next_upper_q),
      .found (dest_found),
      .onehot(dest_onehot),
      .index ()
  );

  // The positions above the pick are formed from the summary in parallel with
  // the search, not from its result
  function automatic logic [Cards-1:0] above_first(logic [Cards-1:0] value);
    logic [Cards-1:0] above;
    above = value << 1;
    for (int step = 1; step < Cards; step = step * 2) begin
      above = above | (above << step);
    end
    return above;
  endfunction

  logic [Cards-1:0] dest_upper_bits;

  assign dest_upper_bits = owed_dest_q & next_upper_q;
  assign dest_above = (dest_upper_bits != '0) ? above_first(
      dest_upper_bits
  ) : above_first(
      owed_dest_q
  );

  // The search over 128 destinations takes a cycle of its own. Its result is
  // registered as a candidate and used a cycle later, unless the pointer
  // moved in between, which limits the picks to one every two cycles.
  logic                cand_found_q;
  logic [   Cards-1:0] cand_onehot_q;
  logic [CardIdxW-1:0] cand_dest;
  logic [   Cards-1:0] cand_above_q;
  logic                moved_q;
  logic                next_take;

  // The candidate is kept one-hot and encoded when it is taken
  always_comb begin
    cand_dest = '0;
    for (int d = 0; d < Cards; d++) begin
      cand_dest |= cand_onehot_q[d] ? CardIdxW'(d) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Row of the destination picked a cycle earlier
  // ---------------------------------------------------------------------------

  logic               row_found;
  logic [PerCard-1:0] row_first;
  logic [    PcW-1:0] row_pick;
  logic               row_last;
  logic               row_done;
  logic [PerCard-1:0] row_taken;

  fl_deq_first #(
      .N(PerCard)
  ) u_row (
      .bits  (row_q),
      .upper ('0),
      .found (row_found),
      .onehot(row_first),
      .index (row_pick)
  );

  assign row_last   = (row_q & ~row_first) == '0;
  assign scan_valid = row_valid_q && row_found;
  assign scan_index = {row_dest_q, row_pick};

  // A VOQ picked since its row was read is now held by a slot, which sends
  // its status itself. The row's busy bits are registered, so they are a
  // cycle old. That is safe because a VOQ marked in the previous cycle cannot
  // be loaded before the scan's table operation, and a freshly read row holds
  // no busy VOQ.
  logic [PerCard-1:0] busy_row_q;

  assign scan_busy = (busy_row_q & row_first) != '0;
  assign row_done  = !scan_valid || (scan_take && row_last);

  assign next_take = (row_done || !next_valid_q) && !moved_q;

  // The VOQ scanned in this cycle still shows owed until the edge
  assign row_taken = (scan_take && next_dest_q == row_dest_q) ? row_first : '0;

  // ---------------------------------------------------------------------------
  // Refresh sweep
  // ---------------------------------------------------------------------------

  // The sweep leaves a register because it fans out to every owed bit
  logic [19:0] sweep_count_q;
  logic        sweep_due;
  logic        sweep_q;

  assign sweep_due = (refresh_interval != '0) && (sweep_count_q >= refresh_interval);
  assign sweep     = sweep_q;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_dest_q   <= '0;
      next_valid_q  <= 1'b0;
      next_dest_q   <= '0;
      next_upper_q  <= '0;
      cand_found_q  <= 1'b0;
      moved_q       <= 1'b0;
      row_valid_q   <= 1'b0;
      row_q         <= '0;
      row_dest_q    <= '0;
      busy_row_q    <= '0;
      sweep_count_q <= '0;
      sweep_q       <= 1'b0;
    end else begin
      for (int d = 0; d < Cards; d++) begin
        owed_dest_q[d] <= owed_free[d*PerCard+:PerCard] != '0;
      end
      sweep_count_q <= sweep_due ? '0 : sweep_count_q + 1'b1;
      sweep_q       <= sweep_due;

      busy_row_q    <= row_done ? '0 : busy[row_dest_q*PerCard+:PerCard];

      if (row_done) begin
        row_valid_q <= next_valid_q;
        row_dest_q  <= next_dest_q;
        row_q       <= owed_free[next_dest_q*PerCard+:PerCard] & ~row_taken;
      end else if (scan_take) begin
        row_q <= row_q & ~row_first;
      end

      cand_found_q <= dest_found;
      moved_q      <= next_take && cand_found_q;

      if (next_take) begin
        next_valid_q <= cand_found_q;
        next_dest_q  <= cand_dest;
        if (cand_found_q) begin
          next_upper_q <= cand_above_q;
        end
      end else if (row_done) begin
        next_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_onehot_q <= dest_onehot;
    cand_above_q  <= dest_above;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_scan_owed :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> int'(scan_index) < Voqs)
  else $error("scan index past the VOQs");

  a_row_in_dest :
  assert property (@(posedge clk) disable iff (!rst_n) scan_valid |-> row_q[row_pick])
  else $error("scan pick outside its row");
`endif

endmodule
