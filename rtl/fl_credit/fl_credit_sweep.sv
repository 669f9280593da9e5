// =============================================================================
// fl_credit_sweep.sv  Init, card clear and refresh sweeps
// =============================================================================

module fl_credit_sweep #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int FlowW = SrcW + fl_pkg::PortW + fl_pkg::ClassW
) (
    input logic                         clk,
    input logic                         rst_n,
    input fl_pkg::fl_regs_t             regs,
    input logic             [Cards-1:0] up,

    // sweep rows from the bitmaps
    output logic [SrcW-1:0] row_src,
    input  logic [    63:0] row_sweep,

    // card clear
    input  logic             clear_req_valid,
    output logic             clear_req_ready,
    input  logic [ SrcW-1:0] clear_req_card,
    output logic             clear_valid,
    output logic [FlowW-1:0] clear_flow,
    output logic             clear_last,
    input  logic             clear_take,
    input  logic             clear_done,

    // refresh
    output logic             refresh_tick,
    output logic             refresh_valid,
    output logic [FlowW-1:0] refresh_flow,
    input  logic             refresh_take
);

  import fl_pkg::*;

  localparam int RowW = NumPorts * NumClasses;
  localparam int RowIndexW = $clog2(RowW);

  // ===========================================================================
  // Card clear
  // ===========================================================================

  logic                 clear_active_q;
  logic                 clear_wait_q;
  logic [     SrcW-1:0] clear_card_q;
  logic [RowIndexW-1:0] clear_index_q;

  assign clear_req_ready = !clear_active_q && !clear_wait_q;
  assign clear_valid     = clear_active_q;
  assign clear_flow      = {clear_card_q, clear_index_q};
  assign clear_last      = clear_index_q == RowIndexW'(RowW - 1);

  // The engine stays busy until the last clear leaves the pipeline, so a
  // second card never overlaps the first one's completion.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_wait_q   <= 1'b0;
      clear_card_q   <= '0;
      clear_index_q  <= '0;
    end else begin
      if (clear_req_valid && clear_req_ready) begin
        clear_active_q <= 1'b1;
        clear_card_q   <= clear_req_card;
        clear_index_q  <= '0;
      end else if (clear_valid && clear_take) begin
        clear_index_q <= clear_index_q + RowIndexW'(1);
        if (clear_last) begin
          clear_active_q <= 1'b0;
          clear_wait_q   <= 1'b1;
        end
      end
      if (clear_done) begin
        clear_wait_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Refresh timer
  // ===========================================================================

  logic [19:0] refresh_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refresh_count_q <= '0;
      refresh_tick    <= 1'b0;
    end else begin
      refresh_tick <= 1'b0;
      if (refresh_count_q + 20'd1 >= regs.refresh_interval) begin
        refresh_count_q <= '0;
        refresh_tick    <= 1'b1;
      end else begin
        refresh_count_q <= refresh_count_q + 20'd1;
      end
    end
  end

  // ===========================================================================
  // Refresh sweep over flows with outstanding credit or coverage
  // ===========================================================================

  // Flows whose received count is behind sent have coverage, so expiry sees
  // every such flow once a sweep. One source row of sweep bits is loaded at
  // a time and its flows are visited in order, so a sweep takes about one
  // cycle per source plus one per flow it passes.
  logic                 sweep_active_q;
  logic                 sweep_pending_q;
  logic                 row_loaded_q;
  logic [     SrcW-1:0] sweep_src_q;
  logic [     RowW-1:0] row_mask_q;
  logic [RowIndexW-1:0] row_first;
  logic                 row_empty;

  assign row_src   = sweep_src_q;
  assign row_empty = row_mask_q == '0;

  always_comb begin
    row_first = '0;
    for (int i = RowW - 1; i >= 0; i--) begin
      if (row_mask_q[i]) begin
        row_first = RowIndexW'(i);
      end
    end
  end

  assign refresh_valid = sweep_active_q && row_loaded_q && !row_empty;
  assign refresh_flow  = {sweep_src_q, row_first};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_active_q  <= 1'b0;
      sweep_pending_q <= 1'b0;
      row_loaded_q    <= 1'b0;
      sweep_src_q     <= '0;
      row_mask_q      <= '0;
    end else begin
      if (refresh_tick) begin
        sweep_pending_q <= 1'b1;
      end
      if (!sweep_active_q) begin
        if (sweep_pending_q) begin
          sweep_active_q  <= 1'b1;
          sweep_pending_q <= refresh_tick;
          sweep_src_q     <= '0;
          row_loaded_q    <= 1'b0;
        end
      end else if (!row_loaded_q) begin
        row_mask_q   <= up[sweep_src_q] ? row_sweep : '0;
        row_loaded_q <= 1'b1;
      end else if (row_empty) begin
        row_loaded_q <= 1'b0;
        if (sweep_src_q == SrcW'(Cards - 1)) begin
          sweep_active_q <= 1'b0;
        end else begin
          sweep_src_q <= sweep_src_q + SrcW'(1);
        end
      end else if (refresh_take) begin
        row_mask_q[row_first] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_clear_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_req_valid && !clear_req_ready |=> clear_req_valid && $stable(
      clear_req_card
  ))
  else $error("clear request dropped or changed");

  a_clear_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n) clear_done |-> clear_wait_q)
  else $error("clear completion without a clear in flight");
`endif

endmodule
