// ============================================================================
// fl_adm_write.sv : record alignment into memory beats
// ============================================================================

module fl_adm_write #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type wr_req_t = fl_pkg::fl_wr_req_t,
    parameter int QueueDepth = 8,
    localparam int QueueCountW = $clog2(QueueDepth + 1)
) (
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  fl_adm_pkg::lane_plan_t [fl_adm_pkg::Lanes-1:0]                  plan,
    output logic                   [                  1:0]                  wr_req_valid,
    input  logic                   [                  1:0]                  wr_req_ready,
    output wr_req_t                [                  1:0]                  wr_req,
    output logic                   [                  1:0][QueueCountW-1:0] queue_space,
    input  logic                   [                  1:0][            1:0] queue_pushes
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int Ports = 2;
  localparam int Slots = Lanes * MaxEmits;
  localparam int PushW = $clog2(MaxEmits + 1);

  // A record of the largest packet must fit the per-tag beat counters
  if ((CFG.max_packet / MemBytes + 4) >= (1 << OutstandingW)) begin : g_size_check
    $error("beat counters too narrow for the largest packet");
  end

  typedef logic [BeatWords-1:0][WordBits-1:0] words_t;

  // ==========================================================================
  // Plan register
  // ==========================================================================

  lane_plan_t [Lanes-1:0]                           plan_q;
  lane_plan_t [Lanes-1:0]                           plan_data_q;
  logic       [Lanes-1:0]                           plan_valid_q;
  logic       [Lanes-1:0][SegWords:0][WordBits-1:0] plan_words_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_q <= '0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        plan_valid_q[l] <= plan[l].valid;
      end
    end
  end

  // Every field but the valid bit is taken in every cycle, whether or not
  // the lane went, so the lane decisions reach only the valid bits. The plan
  // is read only under its valid bit.
  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      plan_data_q[l]  <= plan[l];
      plan_words_q[l] <= plan[l].words;
    end
  end

  // The beat carried into lane 1's record is written with that record
  always_comb begin
    plan_q = plan_data_q;
    for (int l = 0; l < Lanes; l++) begin
      plan_q[l].valid = plan_valid_q[l];
      plan_q[l].words = plan_words_q[l];
    end
    if (plan_valid_q[1] && plan_data_q[1].carry) begin
      plan_q[0].emit_acc = 1'b0;
    end
  end

  // ==========================================================================
  // Word placement per lane
  // ==========================================================================

  words_t rotated [Lanes];
  words_t shifted2[Lanes];

  for (genvar l = 0; l < Lanes; l++) begin : g_lane
    words_t staged;
    logic   rotate_valid;

    always_comb begin
      staged = '0;
      for (int w = 0; w <= SegWords; w++) begin
        staged[w] = plan_q[l].words[w];
      end
    end

    fl_word_rotate #(
        .Words   (BeatWords),
        .WordBits(WordBits),
        .Stages  (0)
    ) u_rotate (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (plan_q[l].valid),
        .amount   (plan_q[l].word[LaneW-1:0]),
        .in_data  (staged),
        .out_valid(rotate_valid),
        .out_data (rotated[l])
    );

`ifndef SYNTHESIS
    a_rotate_valid :
    assert property (@(posedge clk) disable iff (!rst_n) rotate_valid == plan_q[l].valid)
    else $error("rotator out of step with the plan");
`endif

    // Words past a page end skip the two unused words of the page
    always_comb begin
      for (int j = 0; j < BeatWords; j++) begin
        shifted2[l][j] = rotated[l][(j+BeatWords-2)%BeatWords];
      end
    end
  end

  // ==========================================================================
  // Accumulated beat and held first beat
  // ==========================================================================

  page_t                       acc_page_q;
  logic                        acc_half_q;
  words_t                      acc_data_q;
  logic        [BeatWords-1:0] acc_mask_q;
  logic        [    LaneW-1:0] acc_delim_q;
  commit_tag_t                 acc_tag_q;
  logic                        held_valid_q;
  page_t                       held_page_q;
  logic                        held_half_q;
  words_t                      held_data_q;
  logic        [BeatWords-1:0] held_mask_q;
  logic        [    LaneW-1:0] held_delim_q;
  commit_tag_t                 held_tag_q;

  page_t                       acc_page_d;
  logic                        acc_half_d;
  words_t                      acc_data_d;
  logic        [BeatWords-1:0] acc_mask_d;
  logic        [    LaneW-1:0] acc_delim_d;
  commit_tag_t                 acc_tag_d;
  logic                        held_valid_d;
  page_t                       held_page_d;
  logic                        held_half_d;
  words_t                      held_data_d;
  logic        [BeatWords-1:0] held_mask_d;
  logic        [    LaneW-1:0] held_delim_d;
  commit_tag_t                 held_tag_d;

  logic        [    Slots-1:0] slot_valid;
  beat_t       [    Slots-1:0] slot_beat;

  function automatic beat_t make_beat(page_t page, logic half, words_t data,
                                      logic [BeatWords-1:0] mask, commit_tag_t tag);
    beat_t beat;
    beat.data = data;
    beat.page = page;
    beat.half = half;
    beat.tag  = tag;
    for (int j = 0; j < BeatWords; j++) begin
      beat.strb[8*j+:8] = {8{mask[j]}};
    end
    return beat;
  endfunction

  always_comb begin
    acc_page_d   = acc_page_q;
    acc_half_d   = acc_half_q;
    acc_data_d   = acc_data_q;
    acc_mask_d   = acc_mask_q;
    acc_delim_d  = acc_delim_q;
    acc_tag_d    = acc_tag_q;
    held_valid_d = held_valid_q;
    held_page_d  = held_page_q;
    held_half_d  = held_half_q;
    held_data_d  = held_data_q;
    held_mask_d  = held_mask_q;
    held_delim_d = held_delim_q;
    held_tag_d   = held_tag_q;
    slot_valid   = '0;
    slot_beat    = '0;

    for (int l = 0; l < Lanes; l++) begin
      logic [    LaneW-1:0] low;
      int                   taken;
      logic [BeatWords-1:0] current_mask;
      logic [BeatWords-1:0] spill_mask;

      low          = '0;
      taken        = 0;
      current_mask = '0;
      spill_mask   = '0;
      if (plan_q[l].valid) begin
        low   = plan_q[l].word[LaneW-1:0];
        taken = int'(plan_q[l].count) - int'(plan_q[l].spill);
        for (int j = 0; j < BeatWords; j++) begin
          current_mask[j] = (j >= int'(low)) && (j < int'(low) + taken);
          spill_mask[j]   = j < int'(plan_q[l].spill);
        end

        // new record, unless the beat is carried in with its words and tag
        if (plan_q[l].sop) begin
          if (!plan_q[l].carry) begin
            acc_page_d = plan_q[l].page;
            acc_half_d = plan_q[l].word[LaneW];
            acc_data_d = '0;
            acc_mask_d = '0;
            acc_tag_d  = plan_q[l].tag;
          end
          acc_delim_d = low;
        end

        for (int j = 0; j < BeatWords; j++) begin
          if (current_mask[j]) begin
            acc_data_d[j] = rotated[l][j];
          end
        end
        acc_mask_d = acc_mask_d | current_mask;

        // beat boundary
        if (plan_q[l].complete) begin
          if (plan_q[l].to_held) begin
            held_valid_d = 1'b1;
            held_page_d  = acc_page_d;
            held_half_d  = acc_half_d;
            held_data_d  = acc_data_d;
            held_mask_d  = acc_mask_d;
            held_delim_d = acc_delim_d;
            held_tag_d   = acc_tag_d;
          end
          slot_valid[l*MaxEmits] = plan_q[l].emit_done;
          slot_beat[l*MaxEmits] =
              make_beat(acc_page_d, acc_half_d, acc_data_d, acc_mask_d, acc_tag_d);
          acc_page_d = plan_q[l].page_cross ? plan_q[l].next_page : plan_q[l].page;
          acc_half_d = !plan_q[l].page_cross;
          acc_tag_d = plan_q[l].tag;
          acc_mask_d = spill_mask;
          for (int j = 0; j < BeatWords; j++) begin
            acc_data_d[j] = spill_mask[j] ? (plan_q[l].page_cross ? shifted2[l][j] : rotated[l][j]) :
                                            '0;
          end
        end

        // delimiter and flush at the end of the record
        if (plan_q[l].eop) begin
          if (held_valid_d) begin
            held_data_d[held_delim_d] = plan_q[l].delim;
          end else begin
            acc_data_d[acc_delim_d] = plan_q[l].delim;
          end
          slot_valid[l*MaxEmits+1] = plan_q[l].emit_held;
          slot_beat[l*MaxEmits+1] =
              make_beat(held_page_d, held_half_d, held_data_d, held_mask_d, held_tag_d);
          slot_valid[l*MaxEmits+2] = plan_q[l].emit_acc;
          slot_beat[l*MaxEmits+2] =
              make_beat(acc_page_d, acc_half_d, acc_data_d, acc_mask_d, acc_tag_d);
          held_valid_d = 1'b0;
          if (plan_q[l].emit_acc) begin
            acc_mask_d = '0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      acc_mask_q   <= '0;
    end else begin
      held_valid_q <= held_valid_d;
      acc_mask_q   <= acc_mask_d;
    end
  end

  always_ff @(posedge clk) begin
    acc_page_q   <= acc_page_d;
    acc_half_q   <= acc_half_d;
    acc_data_q   <= acc_data_d;
    acc_delim_q  <= acc_delim_d;
    acc_tag_q    <= acc_tag_d;
    held_page_q  <= held_page_d;
    held_half_q  <= held_half_d;
    held_data_q  <= held_data_d;
    held_mask_q  <= held_mask_d;
    held_delim_q <= held_delim_d;
    held_tag_q   <= held_tag_d;
  end

  // ==========================================================================
  // Port queues
  // ==========================================================================

  logic  [Ports-1:0][      PushW-1:0] push_count;
  beat_t [Ports-1:0][   MaxEmits-1:0] push_data;
  logic  [Ports-1:0][QueueCountW-1:0] queue_count;
  logic  [Ports-1:0][      PushW-1:0] reserved_q;

  always_comb begin
    push_count = '0;
    push_data  = '0;
    for (int s = 0; s < Slots; s++) begin
      for (int p = 0; p < Ports; p++) begin
        if (slot_valid[s] && (slot_beat[s].page[0] == 1'(p)) && (int'(push_count[p]) < MaxEmits)) begin
          push_data[p][push_count[p]] = slot_beat[s];
          push_count[p]               = push_count[p] + PushW'(1);
        end
      end
    end
  end

  // The beats the lanes counted for the registered plan still count against
  // the space. They are taken from the lanes and registered, rather than
  // counted from the plan's slots, to keep the placement off the lane
  // decisions. A beat carried into the next record is counted twice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= queue_pushes;
    end
  end

  for (genvar p = 0; p < Ports; p++) begin : g_port
    beat_t                  head;
    beat_t [QueueDepth-1:0] entries;
    logic  [QueueDepth-1:0] occupied;

`ifndef SYNTHESIS
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        occupied
    ) == int'(queue_count[p]) && (!wr_req_valid[p] || entries[u_queue.read_q] == head))
    else $error("write queue occupancy mismatch");
`endif

    fl_adm_wq #(
        .T     (beat_t),
        .Depth (QueueDepth),
        .Pushes(MaxEmits)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_count(push_count[p]),
        .push_data (push_data[p]),
        .out_valid (wr_req_valid[p]),
        .out_ready (wr_req_ready[p]),
        .out_data  (head),
        .count     (queue_count[p]),
        .entries   (entries),
        .occupied  (occupied)
    );

    always_comb begin
      wr_req[p]      = '0;
      wr_req[p].data = head.data;
      wr_req[p].strb = head.strb;
      wr_req[p].page = head.page;
      wr_req[p].half = head.half;
      wr_req[p].last = 1'b1;
      wr_req[p].tag  = head.tag;
    end

    assign queue_space[p] = QueueCountW'(QueueDepth) - queue_count[p] - QueueCountW'(reserved_q[p]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  int emits;
  always_comb begin
    emits = 0;
    for (int s = 0; s < Slots; s++) begin
      emits += int'(slot_valid[s]);
    end
  end

  a_held_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_q[0].valid && plan_q[0].to_held && !plan_q[0].sop |-> !held_valid_q)
  else $error("second first beat for one record");

  a_emit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) emits <= MaxEmits)
  else $error("more beats in a cycle than the queues take");

  a_pushes_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_count[0] <= reserved_q[0] && push_count[1] <= reserved_q[1])
  else $error("beats pushed past the lanes' reservation");

  a_space_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count[0]) + int'(push_count[0]) <= QueueDepth &&
      int'(queue_count[1]) + int'(push_count[1]) <= QueueDepth)
  else $error("beats pushed without reserved space");

  a_continues_acc :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_q[0].valid && !plan_q[0].sop && acc_mask_q != '0 |->
      acc_page_q == plan_q[0].page && acc_half_q == plan_q[0].word[LaneW])
  else $error("segment continues a different beat");

  for (genvar p = 0; p < Ports; p++) begin : g_port_check
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[p] && !wr_req_ready[p] |=> wr_req_valid[p] && $stable(
        wr_req[p]
    ))
    else $error("write request changed before it was taken");

    a_port_by_page :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[p] |-> wr_req[p].page[0] == 1'(p))
    else $error("write request on the wrong port");

    a_no_tail_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[p] && wr_req[p].half |-> wr_req[p].strb[MemBytes-1-:16] == '0)
    else $error("strobes on page bytes 240 to 255");

    a_strobes_present :
    assert property (@(posedge clk) disable iff (!rst_n) wr_req_valid[p] |-> wr_req[p].strb != '0)
    else $error("write beat without strobes");
  end
`endif

endmodule
