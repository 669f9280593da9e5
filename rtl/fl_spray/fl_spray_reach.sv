// =============================================================================
// fl_spray_reach.sv  Per-link reachability maps with aging
// =============================================================================

module fl_spray_reach #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type reach_t = fl_pkg::fl_reach_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic   [fl_pkg::NumLinks-1:0]                link_up,
    input  logic   [fl_pkg::NumLinks-1:0]                link_mask,
    input  logic   [                19:0]                reach_aging,
    input  logic                                         reach_valid,
    input  reach_t                                       reach,
    output logic   [fl_pkg::NumLinks-1:0][CFG.cards-1:0] reach_map,
    output logic   [fl_pkg::MaxCards-1:0]                dst_reachable
);

  import fl_pkg::*;

  localparam int AgeBits = 20;

  typedef logic [AgeBits-1:0] age_t;

  logic [NumLinks-1:0][CFG.cards-1:0] map_q;
  age_t [NumLinks-1:0]                age_q;
  logic [MaxCards-1:0]                reachable_q;
  age_t                               aging_q;

  // The aging limit is a static setting, registered to keep the input
  // delay off the age counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aging_q <= '1;
    end else begin
      aging_q <= reach_aging;
    end
  end

  // ---------------------------------------------------------------------------
  // Maps and age counters
  // ---------------------------------------------------------------------------

  // Link down wins over a map arriving in the same cycle, because a map
  // from a link that has gone down is stale.
  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    logic update;
    logic expired;

    assign update  = reach_valid && (reach.link == LinkIdxW'(l));
    assign expired = age_q[l] >= aging_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        map_q[l] <= '0;
        age_q[l] <= '0;
      end else if (!link_up[l]) begin
        map_q[l] <= '0;
        age_q[l] <= '0;
      end else if (update) begin
        map_q[l] <= reach.cards[CFG.cards-1:0];
        age_q[l] <= '0;
      end else begin
        // The count runs on past the limit, which keeps the compare off the
        // counter. A count that wraps finds its map already clear.
        if (expired) begin
          map_q[l] <= '0;
        end
        age_q[l] <= age_q[l] + age_t'(1);
      end
    end
  end

  assign reach_map = map_q;

  // ---------------------------------------------------------------------------
  // Cards reached by an up and enabled link
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reachable_q <= '0;
    end else begin
      for (int c = 0; c < MaxCards; c++) begin
        reachable_q[c] <= 1'b0;
        if (c < CFG.cards) begin
          for (int l = 0; l < NumLinks; l++) begin
            if (link_up[l] && link_mask[l] && map_q[l][c]) begin
              reachable_q[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  assign dst_reachable = reachable_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar l = 0; l < NumLinks; l++) begin : g_check
    a_down_clears :
    assert property (@(posedge clk) disable iff (!rst_n) !link_up[l] |=> map_q[l] == '0)
    else $error("reachability of link %0d kept after link down", l);

    a_age_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
        g_link[l].expired && !g_link[l].update |=> map_q[l] == '0)
    else $error("reachability of link %0d kept past its age", l);
  end

  if (CFG.cards < MaxCards) begin : g_unused_cards
    a_unused_cards :
    assert property (@(posedge clk) disable iff (!rst_n) dst_reachable[MaxCards-1:CFG.cards] == '0)
    else $error("card outside the build reported reachable");
  end
`endif

endmodule
