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
    input  logic               scan_take,
    output logic               sweep
);

  // ==========================================================================
  // Owed VOQs not held by a slot, one destination row at a time
  // ==========================================================================


  logic [    Voqs-1:0] owed_free;
  logic [   Cards-1:0] owed_dest_q;
  logic                row_valid_q;
  logic [CardIdxW-1:0] row_dest_q;
  logic [ PerCard-1:0] row_q;
  logic [CardIdxW-1:0] scan_ptr_q;
  logic [     PcW-1:0] row_pick;
  logic                dest_found;
  logic [CardIdxW-1:0] dest_pick;
  logic [        19:0] sweep_q;

  assign owed_free = owed & ~busy;

  always_comb begin
    row_pick = '0;
    for (int i = PerCard - 1; i >= 0; i--) begin
      if (row_q[i]) begin
        row_pick = PcW'(i);
      end
    end
    dest_found = 1'b0;
    dest_pick  = '0;
    for (int d = Cards - 1; d >= 0; d--) begin
      if (owed_dest_q[d]) begin
        dest_found = 1'b1;
        dest_pick  = CardIdxW'(d);
      end
    end
    for (int d = Cards - 1; d >= 0; d--) begin
      if (owed_dest_q[d] && CardIdxW'(d) >= scan_ptr_q) begin
        dest_pick = CardIdxW'(d);
      end
    end
  end

  assign scan_valid = row_valid_q && (row_q != '0);
  assign scan_index = {row_dest_q, row_pick};
  assign sweep      = (refresh_interval != '0) && (sweep_q >= refresh_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_dest_q <= '0;
      row_valid_q <= 1'b0;
      row_q       <= '0;
      row_dest_q  <= '0;
      scan_ptr_q  <= '0;
      sweep_q     <= '0;
    end else begin
      for (int d = 0; d < Cards; d++) begin
        owed_dest_q[d] <= owed_free[d*PerCard+:PerCard] != '0;
      end
      sweep_q <= sweep ? '0 : sweep_q + 1'b1;
      if (!scan_valid || (scan_take && $countones(row_q) == 1)) begin
        row_valid_q <= dest_found;
        row_dest_q <= dest_pick;
        // the VOQ scanned in this cycle still shows owed until the edge
        row_q <= owed_free[dest_pick*PerCard+:PerCard] &
                 ~((scan_take && dest_pick == row_dest_q) ? (PerCard'(1) << row_pick) : '0);
        scan_ptr_q <= (int'(dest_pick) == Cards - 1) ? '0 : dest_pick + 1'b1;
      end else if (scan_take) begin
        row_q[row_pick] <= 1'b0;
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
