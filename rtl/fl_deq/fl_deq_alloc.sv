// ============================================================================
// fl_deq_alloc.sv : picks and service slot allocation
// ============================================================================

module fl_deq_alloc #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Slots = fl_deq_pkg::SlotCount,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int PerCard = 1 << PcW,
    localparam int Voqs = Cards * PerCard,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // eligibility
    input  logic            [   Cards-1:0]              dest_elig,
    input  logic            [   Cards-1:0]              dest_ok,
    input  logic                                        clear_pending,
    input  logic            [   Cards-1:0][PerCard-1:0] elig,
    input  logic            [    Voqs-1:0]              ready,
    input  logic            [    Voqs-1:0]              credit,
    // slots
    input  logic            [   Slots-1:0]              slot_busy,
    input  fl_pkg::fl_voq_t [   Slots-1:0]              slot_voq,
    output logic            [   Slots-1:0]              alloc,
    output fl_pkg::fl_voq_t                             alloc_voq,
    output logic                                        waiting,
    // pick in flight, masked from later picks
    output logic                                        mark_valid,
    output logic            [ VoqIdxW-1:0]              mark_index,
    output logic            [CardIdxW-1:0]              mark_dest,
    output logic            [ PerCard-1:0]              mark_onehot,
    output logic                                        unmark_valid,
    output logic            [ VoqIdxW-1:0]              unmark_index,
    // first-write bits of the slots' VOQs
    input  logic            [    Voqs-1:0]              written,
    input  logic                                        written_valid,
    input  logic            [ VoqIdxW-1:0]              written_index,
    input  logic            [    Voqs-1:0]              committed,
    input  logic                                        commit_valid,
    input  fl_pkg::fl_voq_t                             commit_voq,
    output logic            [   Slots-1:0]              slot_written,
    output logic            [   Slots-1:0]              slot_committed
);

  typedef logic [VoqIdxW-1:0] vidx_t;

  function automatic vidx_t index_of(fl_pkg::fl_voq_t voq);
    return {voq.dst[CardIdxW-1:0], voq.port, voq.cls};
  endfunction

  // ==========================================================================
  // Picks
  // ==========================================================================

  logic  [2:0] free_slots;
  logic        pick_valid;
  vidx_t       pick_index;

  always_comb begin
    free_slots = '0;
    for (int s = 0; s < Slots; s++) begin
      free_slots += 3'(!slot_busy[s]);
    end
  end

  // Eligible VOQs wait while every slot is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= (dest_elig != '0) && (free_slots == '0);
    end
  end

  // No pick is taken while a clear waits to start its walk. A card comes up
  // with its clear, and a VOQ loaded before the walk would keep its old credit.
  logic [Cards-1:0] pick_dest_ok;

  assign pick_dest_ok = clear_pending ? '0 : dest_ok;

  fl_deq_pick #(
      .CFG(CFG)
  ) u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .dest_elig   (dest_elig),
      .dest_ok     (pick_dest_ok),
      .hold        (clear_pending),
      .elig        (elig),
      .ready       (ready),
      .credit      (credit),
      .free_slots  (free_slots),
      .mark_valid  (mark_valid),
      .mark_index  (mark_index),
      .mark_dest   (mark_dest),
      .mark_onehot (mark_onehot),
      .unmark_valid(unmark_valid),
      .unmark_index(unmark_index),
      .pick_valid  (pick_valid),
      .pick_index  (pick_index)
  );

  assign alloc_voq.dst  = fl_pkg::card_t'(pick_index[VoqIdxW-1:PcW]);
  assign alloc_voq.port = pick_index[PcW-1:fl_pkg::ClassW];
  assign alloc_voq.cls  = pick_index[fl_pkg::ClassW-1:0];

  always_comb begin
    alloc = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        alloc = '0;
        alloc[s] = pick_valid;
      end
    end
  end

  // ==========================================================================
  // First-write bits of the slots' VOQs
  // ==========================================================================

  // Each slot's head and tail entry bits are kept in a register, looked up a
  // cycle ahead with the writes landing at that edge, and taken from the pick
  // in the cycle of an allocation. The load's read enables then start there.
  vidx_t pick_lookup;

  assign pick_lookup = index_of(alloc_voq);

  always_ff @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (alloc[s]) begin
        slot_written[s] <= written[pick_lookup] || (written_valid && written_index == pick_lookup);
        slot_committed[s] <= committed[pick_lookup] || (commit_valid && index_of(
            commit_voq
        ) == pick_lookup);
      end else begin
        slot_written[s] <= written[index_of(
            slot_voq[s]
        )] || (written_valid && written_index == index_of(
            slot_voq[s]
        ));
        slot_committed[s] <= committed[index_of(
            slot_voq[s]
        )] || (commit_valid && index_of(
            commit_voq
        ) == index_of(
            slot_voq[s]
        ));
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_alloc_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> alloc != '0)
  else $error("pick accepted with no free slot");

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(alloc))
  else $error("one pick allocated to two slots");
`endif

endmodule
