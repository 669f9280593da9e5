// =============================================================================
// fl_credit_totals.sv  Source reservations and port coverage
// =============================================================================

module fl_credit_totals #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type retire_t = fl_pkg::fl_retire_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards),
    localparam int RsvW = $clog2(int'(CFG.reseq_window)) + 2,
    localparam int TotalW = RsvW + SrcW,
    localparam int PortCoverW = 16,
    localparam int DeltaW = 6,
    localparam int CoverW = 13,
    localparam int ActiveW = 11
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input fl_pkg::fl_regs_t                                        regs,
    input fl_pkg::fl_egq_occ_t                                     occ_q,
    input logic                [           Cards-1:0]              up,
    input logic                [fl_pkg::NumPorts-1:0][ActiveW-1:0] active_count,

    // deltas from the write-back stage
    input logic          [SrcW-1:0] w_src,
    input logic signed   [DeltaW:0] w_reserve_delta,
    input fl_pkg::port_t            w_port,
    input logic signed   [CoverW:0] w_port_delta,

    input logic               retire_valid,
    input retire_t            retire,
    input logic               clear_done,
    input logic    [SrcW-1:0] clear_src,

    output logic [           Cards-1:0][      RsvW-1:0] reserve,
    output logic [          TotalW-1:0]                 total,
    output logic [fl_pkg::NumPorts-1:0][PortCoverW-1:0] port_cover,

    // masks toward the picks
    output logic [           Cards-1:0] source_ok,
    output logic [fl_pkg::NumPorts-1:0] port_open,
    output logic                        global_closed,
    output logic [fl_pkg::NumPorts-1:0] backlog_high
);

  import fl_pkg::*;

  localparam int Window = int'(CFG.reseq_window);
  localparam int GateW = 20;
  localparam int BacklogCells = 3 * GrantCells;
  localparam int BacklogBase = 3;

  // ===========================================================================
  // Reservations
  // ===========================================================================

  // R_s counts granted less returned less what reassembly retired for the
  // source. Retire events name every slot of the window, lost ones included.
  logic    [ Cards-1:0][RsvW-1:0] reserve_q;
  logic    [TotalW-1:0]           total_q;

  // Retire events arrive from another unit late in the cycle, so they are
  // registered, then clamped to the reservation, before they reach the 128
  // reservations. One that meets the clear of its card on the way is
  // dropped, as the clear zeroes the reservation.
  logic                           retire_valid_q;
  retire_t                        retire_q;
  logic                           amount_valid_q;
  logic    [  SrcW-1:0]           amount_src_q;
  logic    [  RsvW-1:0]           retire_amount_q;
  logic                           retire_hit;
  logic    [  SrcW-1:0]           retire_src;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q  <= 1'b0;
      retire_q        <= '0;
      amount_valid_q  <= 1'b0;
      amount_src_q    <= '0;
      retire_amount_q <= '0;
    end else begin
      retire_valid_q  <= retire_valid && (int'(retire.src) < Cards)
                       && !(clear_done && clear_src == SrcW'(retire.src));
      retire_q <= retire;
      amount_valid_q <= retire_valid_q && !(clear_done && clear_src == SrcW'(retire_q.src));
      amount_src_q <= SrcW'(retire_q.src);
      retire_amount_q <= (RsvW'(retire_q.count) > reserve_q[SrcW'(retire_q.src)])
                       ? reserve_q[SrcW'(retire_q.src)] : RsvW'(retire_q.count);
    end
  end

  assign retire_src = amount_src_q;
  assign retire_hit = amount_valid_q && !(clear_done && clear_src == retire_src);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= '0;
      total_q   <= '0;
    end else begin
      logic signed [TotalW+1:0] total_next;
      total_next = signed'({2'b0, total_q}) + (TotalW + 2)'(w_reserve_delta);
      for (int s = 0; s < Cards; s++) begin
        logic signed [RsvW+1:0] next;
        next = signed'({2'b0, reserve_q[s]});
        if (w_src == SrcW'(s)) begin
          next = next + (RsvW + 2)'(w_reserve_delta);
        end
        if (retire_hit && retire_src == SrcW'(s)) begin
          next = next - signed'({2'b0, retire_amount_q});
        end
        if (clear_done && clear_src == SrcW'(s)) begin
          next = '0;
        end
        reserve_q[s] <= next[RsvW+1] ? '0 : RsvW'(next);
      end
      if (retire_hit) begin
        total_next = total_next - signed'({2'b0, TotalW'(retire_amount_q)});
      end
      if (clear_done) begin
        total_next = total_next - signed'({2'b0, TotalW'(reserve_q[clear_src])});
      end
      total_q <= total_next[TotalW+1] ? '0 : TotalW'(total_next);
    end
  end

  assign reserve = reserve_q;
  assign total   = total_q;

  // ===========================================================================
  // Port coverage
  // ===========================================================================

  logic [NumPorts-1:0][PortCoverW-1:0] port_cover_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_cover_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (w_port == PortW'(p)) begin
          port_cover_q[p] <= PortCoverW'(signed'({1'b0, port_cover_q[p]}) + w_port_delta);
        end
      end
    end
  end

  assign port_cover = port_cover_q;

  // ===========================================================================
  // Masks toward the picks
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_ok     <= '0;
      port_open     <= '0;
      global_closed <= 1'b1;
    end else begin
      for (int s = 0; s < Cards; s++) begin
        source_ok[s] <= up[s] && (int'(reserve_q[s]) + GrantCells <= Window);
      end
      for (int p = 0; p < NumPorts; p++) begin
        port_open[p] <= (GateW'(occ_q.port_pages[p]) + GateW'(port_cover_q[p]) + GateW'(1))
                      < GateW'(regs.egq_port_limit);
      end
      global_closed <= (GateW'(occ_q.total_pages) + GateW'(total_q) + GateW'(1))
                     >= GateW'(regs.egq_global_limit);
    end
  end

  // ===========================================================================
  // Backlog target
  // ===========================================================================

  // Three grants an active flow and three more. At or above it the port's
  // bucket fills below the line rate, which holds the egress backlog near
  // the target instead of leaving it to wander with the packet mix.
  logic [NumPorts-1:0][GateW-1:0] backlog_target;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      backlog_target[p] = GateW'(BacklogCells) * (GateW'(active_count[p]) + GateW'(BacklogBase));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_high <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        backlog_high[p] <= (GateW'(occ_q.port_pages[p]) + GateW'(port_cover_q[p]))
                         >= backlog_target[p];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_reserve_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid_q |-> int'(retire_q.count) <= int'(reserve_q[SrcW'(retire_q.src)])
                         + ((w_src == SrcW'(retire_q.src)) ? int'(w_reserve_delta) : 0))
  else $error("retire of more cells than reserved for source %0d", retire_q.src);

  a_port_cover_not_negative :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(port_cover_q[w_port]) + int'(w_port_delta) >= 0)
  else $error("coverage of port %0d below zero", w_port);

  a_total_reserve_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear_done |-> int'(total_q) >= int'(reserve_q[w_src]))
  else $error("reservation of a source above the total");
`endif

endmodule
