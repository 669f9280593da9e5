// ============================================================================
// fl_adm_lanes.sv : per-lane admission and write planning
// ============================================================================

module fl_adm_lanes #(
    parameter type rx_t = fl_pkg::fl_rx_beat_t,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter int QueueCountW = 4
) (
    // operation in stage 2, its lanes free to go
    input logic start,
    input rx_t s2_beat,
    input fl_adm_pkg::lane_words_t [fl_adm_pkg::Lanes-1:0] s2_count,
    input logic [fl_adm_pkg::Lanes-1:0] s2_done,
    input fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] s2_voq,
    input logic [fl_adm_pkg::Lanes-1:0] s2_bank,
    input logic [fl_adm_pkg::Lanes-1:0] s2_exists,
    input fl_adm_pkg::tail_t [fl_adm_pkg::Lanes-1:0] tail_base,
    input fl_adm_pkg::page_count_t [fl_adm_pkg::Lanes-1:0] freed_base,
    // open packet before and after the lanes
    input fl_adm_pkg::open_pkt_t open_in,
    output fl_adm_pkg::open_pkt_t open_out,
    // limits and resources
    input logic [fl_pkg::NumClasses-1:0][fl_pkg::PageW:0] voq_limit,
    input logic [1:0][fl_pkg::NumClasses-1:0] pool_room,
    input logic [1:0] free_room,
    input logic [fl_adm_pkg::Lanes-1:0] supply_valid,
    input fl_pkg::page_t [fl_adm_pkg::Lanes-1:0] supply_page,
    output logic [1:0] supply_take,
    input logic [2:0] event_space,
    input fl_pkg::commit_tag_t tag_next,
    input logic [fl_pkg::CommitTagW:0] tags_free,
    input logic [1:0][QueueCountW-1:0] queue_space,
    output logic [1:0][1:0] queue_pushes,
    // decisions
    output logic [fl_adm_pkg::Lanes-1:0] lane_go,
    output logic [fl_adm_pkg::Lanes-1:0][1:0] lane_alloc,
    output fl_pkg::class_t [fl_adm_pkg::Lanes-1:0] lane_alloc_cls,
    // tail writes of the lanes, valid whether or not the lane goes
    output logic [fl_adm_pkg::Lanes-1:0] lane_write,
    output fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] lane_write_voq,
    output logic [fl_adm_pkg::Lanes-1:0] lane_write_bank,
    output fl_adm_pkg::tail_t [fl_adm_pkg::Lanes-1:0] lane_write_data,
    output logic [fl_adm_pkg::Lanes-1:0] event_valid,
    output fl_adm_pkg::page_event_t [fl_adm_pkg::Lanes-1:0] event_data,
    output logic [fl_adm_pkg::Lanes-1:0] tag_alloc,
    output fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] tag_alloc_voq,
    output logic [fl_adm_pkg::Lanes-1:0] beats_valid,
    output fl_pkg::commit_tag_t [fl_adm_pkg::Lanes-1:0] beats_tag,
    output logic [fl_adm_pkg::Lanes-1:0][1:0] beats_count,
    output logic [fl_adm_pkg::Lanes-1:0] end_valid,
    output fl_pkg::commit_tag_t [fl_adm_pkg::Lanes-1:0] end_tag,
    output commit_t [fl_adm_pkg::Lanes-1:0] end_info,
    output fl_adm_pkg::lane_plan_t [fl_adm_pkg::Lanes-1:0] plan,
    output fl_pkg::fl_adm_stat_t stat_d
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  // ==========================================================================
  // Lanes in segment order
  // ==========================================================================

  typedef struct packed {
    logic              chain;
    open_pkt_t         state;
    lane_use_t         used;
    lane_prior_t       prior;
    tail_fwd_t         fwd;
    logic              go;
    logic [1:0]        alloc;
    class_t            alloc_cls;
    logic              write;
    voq_idx_t          write_voq;
    logic              write_bank;
    tail_t             write_data;
    logic [1:0]        event_count;
    page_event_t [1:0] events;
    logic              tag_take;
    voq_idx_t          tag_take_voq;
    commit_tag_t       tag;
    lane_plan_t        plan;
    logic [1:0]        beats;
    logic              end_valid;
    commit_t           end_info;
    logic              admit;
    logic              drop;
    class_t            drop_cls;
  } lane_out_t;

  // The chain outputs of the last lane feed no further lane
  // verilator lint_off UNUSEDSIGNAL
  logic        [Lanes:0] chain;
  lane_prior_t [Lanes:0] prior;
  tail_fwd_t   [Lanes:0] fwd;
  // verilator lint_on UNUSEDSIGNAL
  open_pkt_t   [Lanes:0] state;
  lane_use_t   [Lanes:0] used;

  logic                  go          [Lanes];
  logic                  write       [Lanes];
  voq_idx_t              write_voq   [Lanes];
  logic                  write_bank  [Lanes];
  tail_t                 write_data  [Lanes];
  logic        [    1:0] event_count [Lanes];
  page_event_t [    1:0] events      [Lanes];
  logic                  tag_take    [Lanes];
  voq_idx_t              tag_take_voq[Lanes];
  commit_tag_t           tag         [Lanes];
  lane_plan_t            lane_plan   [Lanes];
  logic        [    1:0] beats       [Lanes];
  logic                  lane_end    [Lanes];
  commit_t               lane_info   [Lanes];
  logic                  admit       [Lanes];
  logic                  drop        [Lanes];
  class_t                drop_cls    [Lanes];

  // Lane 1 is worked out twice, behind each admission outcome of lane 0, and
  // lane 0's outcome picks one. Lane 0's limit compares then run beside lane
  // 1 instead of ahead of it. Only the chain fields of lane_in are read.
  // verilator lint_off UNUSEDSIGNAL
  lane_out_t             lane_in;
  // verilator lint_on UNUSEDSIGNAL
  lane_out_t             first;
  lane_out_t   [    1:0] first_as;
  lane_out_t   [    1:0] second_as;
  lane_out_t             second;

  always_comb begin
    lane_in       = '0;
    lane_in.chain = start;
    lane_in.state = open_in;
  end

  fl_adm_lane #(
      .commit_t     (commit_t),
      .QueueCountW  (QueueCountW),
      .Lane         (0),
      .AssumeOutcome(1'b0),
      .AssumedAdmit (1'b0)
  ) u_lane0 (
      .lane_seg    (s2_beat.seg[0]),
      .seg_count   (s2_count[0]),
      .done        (s2_done[0]),
      .voq         (s2_voq[0]),
      .bank        (s2_bank[0]),
      .exists      (s2_exists[0]),
      .tail_base   (tail_base[0]),
      .freed_base  (freed_base[0]),
      .chain_in    (lane_in.chain),
      .state_in    (lane_in.state),
      .used_in     (lane_in.used),
      .prior_in    (lane_in.prior),
      .fwd_in      (lane_in.fwd),
      .chain_out   (first.chain),
      .state_out   (first.state),
      .used_out    (first.used),
      .prior_out   (first.prior),
      .fwd_out     (first.fwd),
      .voq_limit   (voq_limit),
      .pool_room   (pool_room),
      .free_room   (free_room),
      .supply_valid(supply_valid),
      .supply_page (supply_page),
      .event_space (event_space),
      .tag_next    (tag_next),
      .tags_free   (tags_free),
      .queue_space (queue_space),
      .go          (first.go),
      .alloc       (first.alloc),
      .alloc_cls   (first.alloc_cls),
      .write       (first.write),
      .write_voq   (first.write_voq),
      .write_bank  (first.write_bank),
      .write_data  (first.write_data),
      .event_count (first.event_count),
      .events      (first.events),
      .tag_take    (first.tag_take),
      .tag_take_voq(first.tag_take_voq),
      .tag         (first.tag),
      .plan        (first.plan),
      .beats       (first.beats),
      .end_valid   (first.end_valid),
      .end_info    (first.end_info),
      .admit       (first.admit),
      .drop        (first.drop),
      .drop_cls    (first.drop_cls)
  );

  for (genvar v = 0; v < 2; v++) begin : g_outcome
    fl_adm_lane #(
        .commit_t     (commit_t),
        .QueueCountW  (QueueCountW),
        .Lane         (0),
        .AssumeOutcome(1'b1),
        .AssumedAdmit (1'(v))
    ) u_lane0 (
        .lane_seg    (s2_beat.seg[0]),
        .seg_count   (s2_count[0]),
        .done        (s2_done[0]),
        .voq         (s2_voq[0]),
        .bank        (s2_bank[0]),
        .exists      (s2_exists[0]),
        .tail_base   (tail_base[0]),
        .freed_base  (freed_base[0]),
        .chain_in    (lane_in.chain),
        .state_in    (lane_in.state),
        .used_in     (lane_in.used),
        .prior_in    (lane_in.prior),
        .fwd_in      (lane_in.fwd),
        .chain_out   (first_as[v].chain),
        .state_out   (first_as[v].state),
        .used_out    (first_as[v].used),
        .prior_out   (first_as[v].prior),
        .fwd_out     (first_as[v].fwd),
        .voq_limit   (voq_limit),
        .pool_room   (pool_room),
        .free_room   (free_room),
        .supply_valid(supply_valid),
        .supply_page (supply_page),
        .event_space (event_space),
        .tag_next    (tag_next),
        .tags_free   (tags_free),
        .queue_space (queue_space),
        .go          (first_as[v].go),
        .alloc       (first_as[v].alloc),
        .alloc_cls   (first_as[v].alloc_cls),
        .write       (first_as[v].write),
        .write_voq   (first_as[v].write_voq),
        .write_bank  (first_as[v].write_bank),
        .write_data  (first_as[v].write_data),
        .event_count (first_as[v].event_count),
        .events      (first_as[v].events),
        .tag_take    (first_as[v].tag_take),
        .tag_take_voq(first_as[v].tag_take_voq),
        .tag         (first_as[v].tag),
        .plan        (first_as[v].plan),
        .beats       (first_as[v].beats),
        .end_valid   (first_as[v].end_valid),
        .end_info    (first_as[v].end_info),
        .admit       (first_as[v].admit),
        .drop        (first_as[v].drop),
        .drop_cls    (first_as[v].drop_cls)
    );

    fl_adm_lane #(
        .commit_t     (commit_t),
        .QueueCountW  (QueueCountW),
        .Lane         (1),
        .AssumeOutcome(1'b0),
        .AssumedAdmit (1'b0)
    ) u_lane1 (
        .lane_seg    (s2_beat.seg[1]),
        .seg_count   (s2_count[1]),
        .done        (s2_done[1]),
        .voq         (s2_voq[1]),
        .bank        (s2_bank[1]),
        .exists      (s2_exists[1]),
        .tail_base   (tail_base[1]),
        .freed_base  (freed_base[1]),
        .chain_in    (first_as[v].chain),
        .state_in    (first_as[v].state),
        .used_in     (first_as[v].used),
        .prior_in    (first_as[v].prior),
        .fwd_in      (first_as[v].fwd),
        .chain_out   (second_as[v].chain),
        .state_out   (second_as[v].state),
        .used_out    (second_as[v].used),
        .prior_out   (second_as[v].prior),
        .fwd_out     (second_as[v].fwd),
        .voq_limit   (voq_limit),
        .pool_room   (pool_room),
        .free_room   (free_room),
        .supply_valid(supply_valid),
        .supply_page (supply_page),
        .event_space (event_space),
        .tag_next    (tag_next),
        .tags_free   (tags_free),
        .queue_space (queue_space),
        .go          (second_as[v].go),
        .alloc       (second_as[v].alloc),
        .alloc_cls   (second_as[v].alloc_cls),
        .write       (second_as[v].write),
        .write_voq   (second_as[v].write_voq),
        .write_bank  (second_as[v].write_bank),
        .write_data  (second_as[v].write_data),
        .event_count (second_as[v].event_count),
        .events      (second_as[v].events),
        .tag_take    (second_as[v].tag_take),
        .tag_take_voq(second_as[v].tag_take_voq),
        .tag         (second_as[v].tag),
        .plan        (second_as[v].plan),
        .beats       (second_as[v].beats),
        .end_valid   (second_as[v].end_valid),
        .end_info    (second_as[v].end_info),
        .admit       (second_as[v].admit),
        .drop        (second_as[v].drop),
        .drop_cls    (second_as[v].drop_cls)
    );
  end

  assign second   = second_as[first.admit];

  assign chain[0] = lane_in.chain;
  assign state[0] = lane_in.state;
  assign used[0]  = lane_in.used;
  assign prior[0] = lane_in.prior;
  assign fwd[0]   = lane_in.fwd;

  always_comb begin
    lane_out_t result[Lanes];

    result[0] = first;
    result[1] = second;
    for (int l = 0; l < Lanes; l++) begin
      chain[l+1]        = result[l].chain;
      state[l+1]        = result[l].state;
      used[l+1]         = result[l].used;
      prior[l+1]        = result[l].prior;
      fwd[l+1]          = result[l].fwd;
      go[l]             = result[l].go;
      lane_alloc[l]     = result[l].alloc;
      lane_alloc_cls[l] = result[l].alloc_cls;
      write[l]          = result[l].write;
      write_voq[l]      = result[l].write_voq;
      write_bank[l]     = result[l].write_bank;
      write_data[l]     = result[l].write_data;
      event_count[l]    = result[l].event_count;
      events[l]         = result[l].events;
      tag_take[l]       = result[l].tag_take;
      tag_take_voq[l]   = result[l].tag_take_voq;
      tag[l]            = result[l].tag;
      lane_plan[l]      = result[l].plan;
      beats[l]          = result[l].beats;
      lane_end[l]       = result[l].end_valid;
      lane_info[l]      = result[l].end_info;
      admit[l]          = result[l].admit;
      drop[l]           = result[l].drop;
      drop_cls[l]       = result[l].drop_cls;
    end
  end

  // ==========================================================================
  // Segment words
  // ==========================================================================

  // Staged from the stage 2 registers beside the lanes and passed on whether
  // or not a lane goes, so the lane decisions do not reach the data. Bytes
  // past the packet end are zeroed, and a packet start leaves word 0 for the
  // delimiter.
  logic [Lanes-1:0][SegWords:0][WordBits-1:0] seg_words;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      logic [SegBits-1:0] kept;

      for (int b = 0; b < SegBytes; b++) begin
        kept[8*b+:8] = (b < int'(s2_beat.seg[l].bytes)) ? s2_beat.seg[l].data[8*b+:8] : 8'h00;
      end
      seg_words[l] = '0;
      for (int w = 0; w < SegWords; w++) begin
        if (s2_beat.seg[l].sop) begin
          seg_words[l][w+1] = kept[WordBits*w+:WordBits];
        end else begin
          seg_words[l][w] = kept[WordBits*w+:WordBits];
        end
      end
    end
  end

  // ==========================================================================
  // Work of the lanes
  // ==========================================================================

  // Only the valid bits wait for the decisions. The fields behind them are
  // passed on for every lane, because each consumer registers them and
  // reads them only under a valid bit, which keeps the lane decisions off
  // several hundred register inputs.
  always_comb begin
    int slot;

    slot          = 0;
    event_valid   = '0;
    event_data    = '0;
    tag_alloc     = '0;
    tag_alloc_voq = '0;
    beats_valid   = '0;
    beats_tag     = '0;
    beats_count   = '0;
    end_valid     = '0;
    end_tag       = '0;
    end_info      = '0;
    plan          = '0;
    stat_d        = '0;

    for (int l = 0; l < Lanes; l++) begin
      lane_go[l]         = go[l];
      lane_write[l]      = write[l];
      lane_write_voq[l]  = write[l] ? write_voq[l] : '0;
      lane_write_bank[l] = write[l] && write_bank[l];
      lane_write_data[l] = write[l] ? write_data[l] : '0;

      for (int e = 0; e < 2; e++) begin
        slot = int'(used[l].events) + e;
        if ((e < int'(event_count[l])) && (slot < Lanes)) begin
          event_valid[slot] = go[l];
          event_data[slot]  = events[l][e];
        end
      end
      slot = int'(used[l].tags);
      if (tag_take[l] && (slot < Lanes)) begin
        tag_alloc[slot]     = go[l];
        tag_alloc_voq[slot] = tag_take_voq[l];
      end
      plan[l]            = lane_plan[l];
      plan[l].valid      = go[l] && lane_plan[l].valid;
      beats_valid[l]     = go[l] && lane_plan[l].valid;
      beats_tag[l]       = tag[l];
      beats_count[l]     = beats[l];
      end_valid[l]       = go[l] && lane_end[l];
      end_tag[l]         = tag[l];
      end_info[l]        = lane_info[l];
      stat_d.admit[l]    = go[l] && admit[l];
      stat_d.drop[l]     = go[l] && drop[l];
      stat_d.drop_cls[l] = go[l] ? drop_cls[l] : '0;
    end

    for (int l = 0; l < Lanes; l++) begin
      plan[l].words = seg_words[l];
    end
  end

  // ==========================================================================
  // State after the last lane that went
  // ==========================================================================

  always_comb begin
    open_out     = state[0];
    supply_take  = '0;
    queue_pushes = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (go[l]) begin
        open_out     = state[l+1];
        supply_take  = used[l+1].pages;
        queue_pushes = used[l+1].port;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The lane checks are clocked in fl_adm_tail, because a module without a
  // reset cannot tell an operation from the random state before reset

endmodule
