// ============================================================================
// fl_adm_tail.sv : admission, VOQ tails and write planning
// ============================================================================

module fl_adm_tail #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rx_t = fl_pkg::fl_rx_beat_t,
    parameter type seal_req_t = fl_pkg::fl_seal_req_t,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter int QueueCountW = 4
) (
    input  logic                                                                clk,
    input  logic                                                                rst_n,
    // Only the admission fields of the register struct are used here
    // verilator lint_off UNUSEDSIGNAL
    input  fl_pkg::fl_regs_t                                                    regs,
    // verilator lint_on UNUSEDSIGNAL
    // line segments and seal requests
    input  logic                                                                beat_valid,
    output logic                                                                beat_ready,
    input  rx_t                                                                 beat,
    input  logic                                                                seal_valid,
    output logic                                                                seal_ready,
    input  seal_req_t                                                           seal,
    // freed page counts, one cycle after the read
    output logic                    [   fl_adm_pkg::Lanes-1:0]                  freed_rd_en,
    output fl_adm_pkg::voq_idx_t    [   fl_adm_pkg::Lanes-1:0]                  freed_rd_voq,
    input  fl_adm_pkg::page_count_t [   fl_adm_pkg::Lanes-1:0]                  freed_rd_data,
    // free page supply, oldest first
    input  logic                    [   fl_adm_pkg::Lanes-1:0]                  supply_valid,
    input  fl_pkg::page_t           [   fl_adm_pkg::Lanes-1:0]                  supply_page,
    output logic                    [                     1:0]                  supply_take,
    // page table events
    input  logic                    [                     2:0]                  event_space,
    output logic                    [   fl_adm_pkg::Lanes-1:0]                  event_valid,
    output fl_adm_pkg::page_event_t [   fl_adm_pkg::Lanes-1:0]                  event_data,
    // pages returned
    input  logic                                                                page_freed,
    input  logic                                                                class_freed_valid,
    input  fl_pkg::class_t                                                      class_freed,
    // commit tags
    input  fl_pkg::commit_tag_t                                                 tag_next,
    input  logic                    [    fl_pkg::CommitTagW:0]                  tags_free,
    input  fl_adm_pkg::voq_idx_t    [fl_adm_pkg::TagCount-1:0]                  tag_voq,
    input  logic                    [fl_adm_pkg::TagCount-1:0]                  tag_held,
    output logic                    [   fl_adm_pkg::Lanes-1:0]                  tag_alloc,
    output fl_adm_pkg::voq_idx_t    [   fl_adm_pkg::Lanes-1:0]                  tag_alloc_voq,
    output logic                    [   fl_adm_pkg::Lanes-1:0]                  beats_valid,
    output fl_pkg::commit_tag_t     [   fl_adm_pkg::Lanes-1:0]                  beats_tag,
    output logic                    [   fl_adm_pkg::Lanes-1:0][            1:0] beats_count,
    output logic                    [   fl_adm_pkg::Lanes-1:0]                  end_valid,
    output fl_pkg::commit_tag_t     [   fl_adm_pkg::Lanes-1:0]                  end_tag,
    output commit_t                 [   fl_adm_pkg::Lanes-1:0]                  end_info,
    // write plan
    output fl_adm_pkg::lane_plan_t  [   fl_adm_pkg::Lanes-1:0]                  plan,
    input  logic                    [                     1:0][QueueCountW-1:0] queue_space,
    output logic                    [                     1:0][            1:0] queue_pushes,
    output fl_pkg::fl_adm_stat_t                                                stat
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int Banks = 2;
  localparam int VoqIdxW = $clog2(CFG.voqs);
  localparam int BankDepth = CFG.voqs / Banks;
  localparam int BankAddrW = $clog2(BankDepth);
  localparam int TailW = $bits(tail_t);
  localparam int ReadSlots = 2;

  typedef logic [VoqIdxW-1:0] voq_addr_t;


  // Bank by the parity of the index, so VOQs of one class spread over both
  function automatic logic bank_of(voq_addr_t voq);
    return ^voq;
  endfunction

  function automatic logic [BankAddrW-1:0] bank_addr(voq_addr_t voq);
    return BankAddrW'(voq >> 1);
  endfunction

  function automatic voq_idx_t voq_of(fl_user_t user);
    return {user.card, user.port, user.cls};
  endfunction

  // ==========================================================================
  // Tail tables: two banks, one copy per lane for reads
  // ==========================================================================

  logic                     tail_we      [Banks];
  logic                     table_we_q   [Banks];
  voq_idx_t                 table_wvoq_q [Banks];
  tail_t                    table_wdata_q[Banks];
  voq_idx_t                 tail_wvoq    [Banks];
  tail_t                    tail_wdata   [Banks];
  logic                     tail_re      [Banks] [Lanes];
  logic     [BankAddrW-1:0] tail_raddr   [Banks] [Lanes];
  tail_t                    tail_rdata   [Banks] [Lanes];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < Lanes; c++) begin : g_copy
      logic [TailW-1:0] rdata;

      fl_ram_1r1w #(
          .Depth(BankDepth),
          .Width(TailW)
      ) u_tail (
          .clk  (clk),
          .we   (table_we_q[b]),
          .waddr(bank_addr(voq_addr_t'(table_wvoq_q[b]))),
          .wdata(table_wdata_q[b]),
          .re   (tail_re[b][c]),
          .raddr(tail_raddr[b][c]),
          .rdata(rdata)
      );

      assign tail_rdata[b][c] = tail_t'(rdata);
    end
  end

  // Valid bits in flops, as the tables are never read before written
  logic [CFG.voqs-1:0] voq_valid_q;

  // Tail writes reach the tables a cycle after stage 2 decides them, to keep
  // the table inputs off the lane logic; stage 1 forwards from both
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_valid_q <= '0;
      for (int b = 0; b < Banks; b++) begin
        table_we_q[b] <= 1'b0;
      end
    end else begin
      for (int b = 0; b < Banks; b++) begin
        table_we_q[b] <= tail_we[b];
        if (table_we_q[b]) begin
          voq_valid_q[voq_addr_t'(table_wvoq_q[b])] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < Banks; b++) begin
      if (tail_we[b]) begin
        table_wvoq_q[b]  <= tail_wvoq[b];
        table_wdata_q[b] <= tail_wdata[b];
      end
    end
  end

  // lane results used from stage 1 on
  logic        [    Lanes-1:0]            lane_go;
  logic        [    Lanes-1:0]            lane_write;
  voq_idx_t    [    Lanes-1:0]            lane_write_voq;
  tail_t       [    Lanes-1:0]            lane_write_data;

  // ==========================================================================
  // Stage 1: operation select and table reads
  // ==========================================================================

  logic                                   s2_valid_q;
  logic                                   s2_seal_q;
  seal_req_t                              s2_seal_req_q;
  rx_t                                    s2_beat_q;
  logic        [    Lanes-1:0]            s2_done_q;
  voq_idx_t    [    Lanes-1:0]            s2_voq_q;
  logic        [    Lanes-1:0]            s2_exists_q;
  tail_t       [    Lanes-1:0]            s2_tail_q;
  page_count_t [    Lanes-1:0]            s2_freed_q;
  logic                                   seal_turn_q;

  logic        [ReadSlots-1:0]            read_valid_q;
  logic        [ReadSlots-1:0]            read_seal_q;
  seal_req_t                              read_seal_req_q   [ReadSlots];
  rx_t                                    read_beat_q       [ReadSlots];
  voq_idx_t    [    Lanes-1:0]            read_voq_q        [ReadSlots];
  logic        [    Lanes-1:0]            read_bank_q       [ReadSlots];
  logic        [    Lanes-1:0]            read_exists_q     [ReadSlots];
  logic        [    Lanes-1:0]            read_fresh_q      [ReadSlots];
  tail_t       [    Lanes-1:0]            read_tail_q       [ReadSlots];
  logic        [    Lanes-1:0]            read_freed_fresh_q[ReadSlots];
  page_count_t [    Lanes-1:0]            read_freed_q      [ReadSlots];
  logic                                   read_push_q;
  logic                                   read_pop_q;

  logic                                   s2_finish;
  logic                                   s2_accept;
  logic                                   read_accept;
  logic                                   read_move;
  logic                                   take_seal;
  logic                                   s1_take;
  logic                                   s1_offer;
  voq_idx_t    [    Lanes-1:0]            s1_voq;
  logic        [    Lanes-1:0]            s1_lookup;
  logic        [    Lanes-1:0]            done_d;
  logic        [    Lanes-1:0]            s1_bank;
  logic        [    Lanes-1:0]            s1_decided;
  logic        [    Lanes-1:0][Lanes-1:0] s1_hit;
  logic        [    Lanes-1:0]            s1_pending;

  assign take_seal   = seal_valid && (!beat_valid || seal_turn_q);
  assign s2_accept   = !s2_valid_q || s2_finish;
  assign read_move   = read_valid_q[read_pop_q] && s2_accept;
  assign read_accept = !read_valid_q[read_push_q];
  assign beat_ready  = read_accept && !take_seal;
  assign seal_ready  = read_accept && take_seal;
  assign s1_offer    = beat_valid || seal_valid;
  assign s1_take     = read_accept && s1_offer;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      s1_voq[l]    = voq_of(beat.seg[l].user);
      s1_lookup[l] = beat.seg[l].valid && beat.seg[l].sop;
    end
    if (take_seal) begin
      s1_voq[0]    = voq_idx_t'(seal.voq);
      s1_lookup[0] = 1'b1;
      s1_lookup[1] = 1'b0;
    end
  end

  // Reads go out as the operation enters the read stage; a write in the same
  // cycle is caught by the forward below because the table returns the old
  // word. They are issued for an operation that stage 1 offers, taken or
  // not, to keep the stage 2 stall off the read enables. The read stage
  // uses a word only in the cycle after its operation was taken.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < Lanes; c++) begin
        tail_re[b][c]    = 1'b0;
        tail_raddr[b][c] = bank_addr(voq_addr_t'(s1_voq[c]));
      end
    end
    for (int l = 0; l < Lanes; l++) begin
      s1_bank[l] = bank_of(voq_addr_t'(s1_voq[l]));
      for (int k = 0; k < Lanes; k++) begin
        s1_hit[l][k] = lane_write[k] && (lane_write_voq[k] == s1_voq[l]);
      end
      s1_decided[l] = (lane_go[0] && s1_hit[l][0]) || (lane_go[1] && s1_hit[l][1]);
      s1_pending[l] = table_we_q[s1_bank[l]] && (table_wvoq_q[s1_bank[l]] == s1_voq[l]);
      tail_re[s1_bank[l]][l] = s1_offer && s1_lookup[l] && voq_valid_q[voq_addr_t'(s1_voq[l])];
      freed_rd_en[l] = s1_offer && s1_lookup[l];
      freed_rd_voq[l] = s1_voq[l];
    end
  end

  // ==========================================================================
  // Read stage: table words registered before the lanes
  // ==========================================================================

  // The words are taken from the tables once and then follow the writes of
  // stage 2, so stage 2 starts from flops and not from the table outputs.
  // Two slots, taken and left in order, let stage 1 take an operation
  // whenever the next slot is free, so the stage 2 decision stays off the
  // ready of the input skids. The slot taken last is the only fresh one.
  tail_t       [Lanes-1:0]            read_tail       [ReadSlots];
  page_count_t [Lanes-1:0]            read_freed      [ReadSlots];
  logic        [Lanes-1:0][Lanes-1:0] read_hit        [ReadSlots];
  tail_t       [Lanes-1:0]            read_tail_next  [ReadSlots];
  logic        [Lanes-1:0]            read_exists_next[ReadSlots];

  always_comb begin
    for (int s = 0; s < ReadSlots; s++) begin
      for (int l = 0; l < Lanes; l++) begin
        read_tail[s][l] = read_fresh_q[s][l] ? tail_rdata[read_bank_q[s][l]][l] : read_tail_q[s][l];
        read_freed[s][l] = read_freed_fresh_q[s][l] ? freed_rd_data[l] : read_freed_q[s][l];
        for (int k = 0; k < Lanes; k++) begin
          read_hit[s][l][k] = lane_go[k] && lane_write[k] &&
                              (lane_write_voq[k] == read_voq_q[s][l]);
        end
        if (read_hit[s][l][1]) begin
          read_tail_next[s][l] = lane_write_data[1];
        end else if (read_hit[s][l][0]) begin
          read_tail_next[s][l] = lane_write_data[0];
        end else begin
          read_tail_next[s][l] = read_tail[s][l];
        end
        read_exists_next[s][l] = read_exists_q[s][l] || (read_hit[s][l] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_seal_q  <= '0;
      read_push_q  <= 1'b0;
      read_pop_q   <= 1'b0;
      for (int s = 0; s < ReadSlots; s++) begin
        read_exists_q[s]      <= '0;
        read_fresh_q[s]       <= '0;
        read_freed_fresh_q[s] <= '0;
      end
    end else begin
      read_push_q <= read_push_q ^ s1_take;
      read_pop_q  <= read_pop_q ^ read_move;
      for (int s = 0; s < ReadSlots; s++) begin
        if (s1_take && (read_push_q == 1'(s))) begin
          read_valid_q[s] <= 1'b1;
          read_seal_q[s]  <= take_seal;
          for (int l = 0; l < Lanes; l++) begin
            read_fresh_q[s][l] <= !(s1_decided[l] || s1_pending[l]);
            read_exists_q[s][l] <= s1_decided[l] || s1_pending[l] ||
                                   voq_valid_q[voq_addr_t'(s1_voq[l])];
            read_freed_fresh_q[s][l] <= 1'b1;
          end
        end else begin
          if (read_move && (read_pop_q == 1'(s))) begin
            read_valid_q[s] <= 1'b0;
          end
          read_exists_q[s]      <= read_exists_next[s];
          read_fresh_q[s]       <= '0;
          read_freed_fresh_q[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ReadSlots; s++) begin
      if (s1_take && (read_push_q == 1'(s))) begin
        read_beat_q[s] <= beat;
        for (int l = 0; l < Lanes; l++) begin
          read_beat_q[s].seg[l].valid <= beat.seg[l].valid && !take_seal;
        end
        read_seal_req_q[s] <= seal;
        for (int l = 0; l < Lanes; l++) begin
          read_voq_q[s][l]  <= s1_voq[l];
          read_bank_q[s][l] <= s1_bank[l];
          if (lane_go[1] && s1_hit[l][1]) begin
            read_tail_q[s][l] <= lane_write_data[1];
          end else if (lane_go[0] && s1_hit[l][0]) begin
            read_tail_q[s][l] <= lane_write_data[0];
          end else begin
            read_tail_q[s][l] <= table_wdata_q[s1_bank[l]];
          end
        end
      end else begin
        read_tail_q[s]  <= read_tail_next[s];
        read_freed_q[s] <= read_freed[s];
      end
    end
  end

  // ==========================================================================
  // Stage 2 state: the open packet and page counts
  // ==========================================================================

  open_pkt_t                                     open_q;
  open_pkt_t                                     open_d;
  logic                                          s2_live_q;
  logic                                          s2_live_d;
  logic         [     Lanes-1:0]                 s2_bank_q;
  page_count_t  [NumClasses-1:0]                 pool_q;
  page_count_t                                   in_use_q;

  page_count_t  [NumClasses-1:0]                 pool;
  page_count_t                                   in_use;

  // ==========================================================================
  // Stage 2: lanes in segment order
  // ==========================================================================

  logic         [NumClasses-1:0][       PageW:0] voq_limit_q;
  logic         [NumClasses-1:0][       PageW:0] pool_limit_q;
  logic         [       PageW:0]                 reserve_q;

  tail_t        [     Lanes-1:0]                 tail_base;
  page_count_t  [     Lanes-1:0]                 freed_base;
  fl_adm_stat_t                                  stat_d;
  fl_adm_stat_t                                  stat_d_q;
  logic         [     Lanes-1:0][           1:0] lane_alloc;
  logic                                          s2_follow;
  class_t       [     Lanes-1:0]                 lane_alloc_cls;
  logic         [           1:0][NumClasses-1:0] pool_room;
  logic         [           1:0]                 free_room;

  assign tail_base  = s2_tail_q;
  assign freed_base = s2_freed_q;

  fl_adm_lanes #(
      .CFG        (CFG),
      .rx_t       (rx_t),
      .seal_req_t (seal_req_t),
      .commit_t   (commit_t),
      .QueueCountW(QueueCountW)
  ) u_lanes (
      .s2_valid       (s2_valid_q),
      .s2_seal        (s2_seal_q),
      .s2_seal_req    (s2_seal_req_q),
      .s2_beat        (s2_beat_q),
      .s2_done        (s2_done_q),
      .s2_voq         (s2_voq_q),
      .s2_bank        (s2_bank_q),
      .s2_exists      (s2_exists_q),
      .tail_base      (tail_base),
      .freed_base     (freed_base),
      .open_in        (open_q),
      .open_out       (open_d),
      .voq_limit      (voq_limit_q),
      .pool_room      (pool_room),
      .free_room      (free_room),
      .supply_valid   (supply_valid),
      .supply_page    (supply_page),
      .supply_take    (supply_take),
      .event_space    (event_space),
      .tag_next       (tag_next),
      .tags_free      (tags_free),
      .tag_live       (s2_live_q),
      .queue_space    (queue_space),
      .queue_pushes   (queue_pushes),
      .lane_go        (lane_go),
      .lane_alloc     (lane_alloc),
      .lane_alloc_cls (lane_alloc_cls),
      .lane_write     (lane_write),
      .lane_write_voq (lane_write_voq),
      .lane_write_data(lane_write_data),
      .tail_we        (tail_we),
      .tail_wvoq      (tail_wvoq),
      .tail_wdata     (tail_wdata),
      .event_valid    (event_valid),
      .event_data     (event_data),
      .tag_alloc      (tag_alloc),
      .tag_alloc_voq  (tag_alloc_voq),
      .beats_valid    (beats_valid),
      .beats_tag      (beats_tag),
      .beats_count    (beats_count),
      .end_valid      (end_valid),
      .end_tag        (end_tag),
      .end_info       (end_info),
      .plan           (plan),
      .stat_d         (stat_d)
  );

  // ==========================================================================
  // Page counts
  // ==========================================================================

  // The limits are static settings. They are registered, so that the
  // admission logic starts from flops and not from the register block.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_limit_q  <= '0;
      pool_limit_q <= '0;
      reserve_q    <= '0;
    end else begin
      voq_limit_q  <= regs.adm_voq_limit;
      pool_limit_q <= regs.adm_pool_limit;
      reserve_q    <= regs.adm_reserve;
    end
  end

  // Room under the pool limit and the reserve, for no page and for one page
  // taken by an earlier lane of the cycle
  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      pool_room[0][c] = pool_q[c] < pool_limit_q[c];
      pool_room[1][c] = (pool_q[c] + PageCountW'(1)) < pool_limit_q[c];
    end
    free_room[0] = (in_use_q + reserve_q) < (PageCountW + 1)'(CFG.ext_pages);
    free_room[1] = (in_use_q + reserve_q + PageCountW'(1)) < (PageCountW + 1)'(CFG.ext_pages);
  end

  // A cycle takes at most the two pages of the supply, so each count moves up
  // by 0, 1 or 2. The three sums are formed from flops and the late lane
  // decisions only choose one.
  always_comb begin
    page_count_t in_use_base;

    for (int c = 0; c < NumClasses; c++) begin
      page_count_t base;
      logic [1:0] taken;
      base  = pool_q[c] - PageCountW'(class_freed_valid && (class_freed == class_t'(c)));
      taken = '0;
      for (int l = 0; l < Lanes; l++) begin
        if (lane_go[l] && !s2_done_q[l] && (lane_alloc_cls[l] == class_t'(c))) begin
          taken = taken + lane_alloc[l];
        end
      end
      case (taken)
        2'd1:    pool[c] = base + PageCountW'(1);
        2'd2:    pool[c] = base + PageCountW'(2);
        default: pool[c] = base;
      endcase
    end

    in_use_base = in_use_q - PageCountW'(page_freed);
    case (supply_take)
      2'd1:    in_use = in_use_base + PageCountW'(1);
      2'd2:    in_use = in_use_base + PageCountW'(2);
      default: in_use = in_use_base;
    endcase
  end

  always_comb begin
    stat = stat_d_q;
    stat.pages_used = in_use_q;
  end

  // Lane 1's entry follows a write of lane 0 that goes while lane 1 waits.
  // No other write of stage 2 is seen again by its own operation: a lane that
  // goes is done, and lane 1 going finishes the operation.
  assign s2_follow = lane_go[0] && lane_write[0] && (lane_write_voq[0] == s2_voq_q[1]);

  always_comb begin
    done_d    = s2_done_q | lane_go;
    s2_finish = s2_valid_q && (done_d == '1);
  end

  // Seal check against the commit tags, formed a cycle ahead from the tail
  // entry as it will stand. A tail written in this cycle ends a packet that
  // cannot commit before the next, so its tag is taken as busy. The tags
  // taken in this cycle are left out: one of them is the VOQ's only while
  // its packet is open or ends now, which the other terms catch.
  always_comb begin
    commit_tag_t read_tag;
    commit_tag_t s2_tag;

    read_tag = read_tail[read_pop_q][0].last_tag;
    s2_tag   = s2_tail_q[0].last_tag;
    if (read_move) begin
      s2_live_d = (read_hit[read_pop_q][0] != '0) ||
                  (tag_held[read_tag] && (tag_voq[read_tag] == read_voq_q[read_pop_q][0]));
    end else begin
      s2_live_d = tag_held[s2_tag] && (tag_voq[s2_tag] == s2_voq_q[0]);
    end
  end

  // ==========================================================================
  // Stage 2 registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_seal_q   <= 1'b0;
      s2_done_q   <= '0;
      s2_exists_q <= '0;
      s2_live_q   <= 1'b0;
      seal_turn_q <= 1'b0;
      open_q      <= '0;
      pool_q      <= '0;
      in_use_q    <= '0;
      stat_d_q    <= '0;
    end else begin
      open_q    <= open_d;
      pool_q    <= pool;
      in_use_q  <= in_use;
      stat_d_q  <= stat_d;
      s2_live_q <= s2_live_d;

      if (seal_valid && beat_valid && read_accept) begin
        seal_turn_q <= !take_seal;
      end

      if (read_move) begin
        s2_valid_q  <= 1'b1;
        s2_seal_q   <= read_seal_q[read_pop_q];
        s2_done_q   <= '0;
        s2_exists_q <= read_exists_next[read_pop_q];
      end else if (s2_valid_q) begin
        s2_valid_q <= !s2_finish;
        s2_done_q  <= done_d;
        if (s2_follow) begin
          s2_exists_q[1] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_move) begin
      s2_beat_q     <= read_beat_q[read_pop_q];
      s2_seal_req_q <= read_seal_req_q[read_pop_q];
      s2_voq_q      <= read_voq_q[read_pop_q];
      s2_bank_q     <= read_bank_q[read_pop_q];
      s2_tail_q     <= read_tail_next[read_pop_q];
      s2_freed_q    <= read_freed[read_pop_q];
    end else if (s2_follow) begin
      s2_tail_q[1] <= lane_write_data[0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_voq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && !s2_seal_q && s2_beat_q.seg[0].valid && s2_beat_q.seg[0].sop |->
      int'(s2_voq_q[0]) < CFG.voqs)
  else $error("VOQ index past the configured VOQs");

  a_no_sop_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_go[0] && !s2_seal_q && s2_beat_q.seg[0].valid && s2_beat_q.seg[0].sop |->
      !open_q.active)
  else $error("packet start while a packet is open");

  a_read_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q[!read_pop_q] |-> read_valid_q[read_pop_q] && (read_push_q == read_pop_q))
  else $error("read slots out of order");

  a_seal_no_segments :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_seal_q |-> !s2_beat_q.seg[0].valid && !s2_beat_q.seg[1].valid)
  else $error("seal operation with line segments");

  a_in_use_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(in_use_q) <= CFG.ext_pages)
  else $error("pages in use past the external pages");

  a_take_matches_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(supply_take) == (lane_go[0] ? int'(lane_alloc[0]) : 0) +
      (lane_go[1] ? int'(lane_alloc[1]) : 0))
  else $error("pages taken from the supply differ from the lane allocations");

  a_finish_means_progress :
  assert property (@(posedge clk) disable iff (!rst_n) s2_finish |-> s2_valid_q)
  else $error("stage 2 finished without an operation");

  a_seal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_valid && !seal_ready |=> seal_valid && $stable(
      seal
  ))
  else $error("seal request changed before it was taken");
`endif

endmodule
