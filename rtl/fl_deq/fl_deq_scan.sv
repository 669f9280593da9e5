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

  logic                dest_found;
  logic [   Cards-1:0] dest_onehot;
  logic [CardIdxW-1:0] dest_pick;
  logic [   Cards-1:0] dest_above;

  fl_deq_first #(
      .N(Cards)
  ) u_dest (
      .bits  (owed_dest_q),
      .upper (next_upper_q),
      .found (dest_found),
      .onehot(dest_onehot),
      .index (dest_pick)
  );

  always_comb begin
    dest_above = dest_onehot << 1;
    for (int step = 1; step < Cards; step = step * 2) begin
      dest_above = dest_above | (dest_above << step);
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
  // its status itself. The row's busy bits give that without a full lookup.
  assign scan_busy  = (busy[row_dest_q*PerCard+:PerCard] & row_first) != '0;
  assign row_done   = !scan_valid || (scan_take && row_last);

  // The VOQ scanned in this cycle still shows owed until the edge
  assign row_taken  = (scan_take && next_dest_q == row_dest_q) ? row_first : '0;

  // ---------------------------------------------------------------------------
  // Refresh sweep
  // ---------------------------------------------------------------------------

  logic [19:0] sweep_q;

  assign sweep = (refresh_interval != '0) && (sweep_q >= refresh_interval);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_dest_q  <= '0;
      next_valid_q <= 1'b0;
      next_dest_q  <= '0;
      next_upper_q <= '0;
      row_valid_q  <= 1'b0;
      row_q        <= '0;
      row_dest_q   <= '0;
      sweep_q      <= '0;
    end else begin
      for (int d = 0; d < Cards; d++) begin
        owed_dest_q[d] <= owed_free[d*PerCard+:PerCard] != '0;
      end
      sweep_q <= sweep ? '0 : sweep_q + 1'b1;

      if (row_done) begin
        row_valid_q <= next_valid_q;
        row_dest_q  <= next_dest_q;
        row_q       <= owed_free[next_dest_q*PerCard+:PerCard] & ~row_taken;
      end else if (scan_take) begin
        row_q <= row_q & ~row_first;
      end

      if (row_done || !next_valid_q) begin
        next_valid_q <= dest_found;
        next_dest_q  <= dest_pick;
        if (dest_found) begin
          next_upper_q <= dest_above;
        end
      end
    end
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
