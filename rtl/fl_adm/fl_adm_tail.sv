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

  // Tail readers are the lanes and the seal slot, and the tail writers are
  // the lanes and a granted seal, each at the same index
  localparam int SealSlot = Lanes;
  localparam int Readers = Lanes + 1;
  localparam int Writers = Lanes + 1;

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
  // Tail tables
  // ==========================================================================

  // The packet tails are held in two banks with one copy per reader, and
  // are written at packet ends. Granted seals write a table of their own
  // with one copy per lane, so a seal never competes with a lane for a
  // write port. A bit per VOQ tells which table holds the newer entry.
  logic                     table_we          [  Banks];
  voq_idx_t                 table_wvoq        [  Banks];
  tail_t                    table_wdata       [  Banks];
  logic                     tail_re           [  Banks] [Readers];
  logic     [BankAddrW-1:0] tail_raddr        [  Banks] [Readers];
  tail_t                    tail_rdata        [  Banks] [Readers];
  logic                     sealed_re         [  Lanes];
  tail_t                    sealed_rdata      [  Lanes];
  logic                     seal_wrote_q;
  voq_idx_t                 seal_wrote_voq_q;
  tail_t                    seal_wrote_data_q;
  voq_idx_t                 s1_voq            [Readers];

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    for (genvar c = 0; c < Readers; c++) begin : g_copy
      logic [TailW-1:0] rdata;

      fl_ram_1r1w #(
          .Depth(BankDepth),
          .Width(TailW)
      ) u_tail (
          .clk  (clk),
          .we   (table_we[b]),
          .waddr(bank_addr(voq_addr_t'(table_wvoq[b]))),
          .wdata(table_wdata[b]),
          .re   (tail_re[b][c]),
          .raddr(tail_raddr[b][c]),
          .rdata(rdata)
      );

      assign tail_rdata[b][c] = tail_t'(rdata);
    end
  end

  for (genvar c = 0; c < Lanes; c++) begin : g_sealed
    logic [TailW-1:0] rdata;

    fl_ram_1r1w #(
        .Depth(CFG.voqs),
        .Width(TailW)
    ) u_sealed (
        .clk  (clk),
        .we   (seal_wrote_q),
        .waddr(voq_addr_t'(seal_wrote_voq_q)),
        .wdata(seal_wrote_data_q),
        .re   (sealed_re[c]),
        .raddr(voq_addr_t'(s1_voq[c])),
        .rdata(rdata)
    );

    assign sealed_rdata[c] = tail_t'(rdata);
  end

  // lane results used from stage 1 on
  logic     [  Lanes-1:0] lane_go;
  logic     [  Lanes-1:0] lane_write;
  voq_idx_t [  Lanes-1:0] lane_write_voq;
  logic     [  Lanes-1:0] lane_write_bank;
  tail_t    [  Lanes-1:0] lane_write_data;

  // seal slot results used from stage 1 on
  logic                   seal_go;
  logic                   seal_grant;
  voq_idx_t               seal_voq;
  tail_t                  seal_write_data;

  // every tail write decided in this cycle, the lanes first
  logic     [Writers-1:0] write_now;
  voq_idx_t [Writers-1:0] write_now_voq;
  tail_t    [Writers-1:0] write_now_data;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      write_now[k]      = lane_go[k] && lane_write[k];
      write_now_voq[k]  = lane_write_voq[k];
      write_now_data[k] = lane_write_data[k];
    end
    write_now[SealSlot]      = seal_grant;
    write_now_voq[SealSlot]  = seal_voq;
    write_now_data[SealSlot] = seal_write_data;
  end

  // ==========================================================================
  // Stage 3: tail writes of the lanes that went and of a granted seal
  // ==========================================================================

  // Each lane's write is registered whether or not the lane went, beside a
  // flag that it did, and the table port of each bank is chosen from them a
  // cycle after the decision. A second lane of the same VOQ replaces the
  // first lane's write, and two lanes never write different VOQs of a bank.
  logic     [  Lanes-1:0] wrote_q;
  voq_idx_t [  Lanes-1:0] wrote_voq_q;
  logic     [  Lanes-1:0] wrote_bank_q;
  tail_t    [Writers-1:0] wrote_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrote_q      <= '0;
      seal_wrote_q <= 1'b0;
    end else begin
      wrote_q      <= lane_go & lane_write;
      seal_wrote_q <= seal_grant;
    end
  end

  always_ff @(posedge clk) begin
    wrote_voq_q       <= lane_write_voq;
    wrote_bank_q      <= lane_write_bank;
    wrote_data_q      <= write_now_data;
    seal_wrote_voq_q  <= seal_voq;
    seal_wrote_data_q <= seal_write_data;
  end

  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      table_we[b]    = 1'b0;
      table_wvoq[b]  = wrote_voq_q[0];
      table_wdata[b] = wrote_data_q[0];
      for (int l = 0; l < Lanes; l++) begin
        if (wrote_q[l] && (wrote_bank_q[l] == 1'(b))) begin
          table_we[b]    = 1'b1;
          table_wvoq[b]  = wrote_voq_q[l];
          table_wdata[b] = wrote_data_q[l];
        end
      end
    end
  end

  // Valid and sealed bits in flops, as the tables are never read before
  // written. A seal and a lane never write one VOQ in the same cycle.
  logic [CFG.voqs-1:0] voq_valid_q;
  logic [CFG.voqs-1:0] voq_sealed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_valid_q  <= '0;
      voq_sealed_q <= '0;
    end else begin
      for (int b = 0; b < Banks; b++) begin
        if (table_we[b]) begin
          voq_valid_q[voq_addr_t'(table_wvoq[b])]  <= 1'b1;
          voq_sealed_q[voq_addr_t'(table_wvoq[b])] <= 1'b0;
        end
      end
      if (seal_wrote_q) begin
        voq_sealed_q[voq_addr_t'(seal_wrote_voq_q)] <= 1'b1;
      end
    end
  end

  // Tail entry of a copy with the writes of the hit writers on top. The
  // seal comes first, as its decision is early, and lane 1 last.
  function automatic tail_t follow(tail_t base, logic [Writers-1:0] hit, tail_t [Writers-1:0] data);
    tail_t result;
    result = hit[SealSlot] ? data[SealSlot] : base;
    for (int k = 0; k < Lanes; k++) begin
      if (hit[k]) begin
        result = data[k];
      end
    end
    return result;
  endfunction

  // ==========================================================================
  // Stage 1: operation select and table reads
  // ==========================================================================

  localparam int DataSlots = ReadSlots + 1;
  localparam int DataIdxW = $clog2(DataSlots);

  typedef logic [DataIdxW-1:0] data_idx_t;
  typedef logic [Lanes-1:0][SegBits-1:0] seg_data_t;

  logic                                     s2_valid_q;
  logic                                     s2_seal_q;
  logic                                     s2_seal_done_q;
  logic                                     s2_seal_live_q;
  seal_req_t                                s2_seal_req_q;
  rx_t                                      s2_beat_q;
  rx_t                                      s2_beat;
  lane_words_t [    Lanes-1:0]              s2_count_q;
  logic        [    Lanes-1:0]              s2_done_q;
  voq_idx_t    [    Lanes-1:0]              s2_voq_q;
  logic        [  Readers-1:0]              s2_exists_q;
  tail_t       [  Readers-1:0]              s2_tail_q;
  page_count_t [    Lanes-1:0]              s2_freed_q;
  data_idx_t                                s2_data_idx_q;
  logic                                     seal_passed_q;

  logic        [ReadSlots-1:0]              read_valid_q;
  logic        [ReadSlots-1:0]              read_seal_q;
  seal_req_t                                read_seal_req_q   [ReadSlots];
  rx_t                                      read_beat_q       [ReadSlots];
  lane_words_t [    Lanes-1:0]              read_count_q      [ReadSlots];
  voq_idx_t    [  Readers-1:0]              read_voq_q        [ReadSlots];
  logic        [  Readers-1:0]              read_bank_q       [ReadSlots];
  logic        [  Readers-1:0]              read_exists_q     [ReadSlots];
  logic        [  Readers-1:0]              read_fresh_q      [ReadSlots];
  logic        [  Readers-1:0]              read_sealed_q     [ReadSlots];
  tail_t       [  Readers-1:0]              read_tail_q       [ReadSlots];
  logic        [  Readers-1:0][Writers-1:0] read_hit_q        [ReadSlots];
  logic        [    Lanes-1:0]              read_freed_fresh_q[ReadSlots];
  page_count_t [    Lanes-1:0]              read_freed_q      [ReadSlots];
  logic                                     read_push_q;
  logic                                     read_pop_q;
  seg_data_t                                data_q            [DataSlots];
  data_idx_t                                data_push_q;
  data_idx_t                                data_next_q;

  logic                                     s2_finish;
  logic                                     s2_accept;
  logic                                     read_accept;
  logic                                     read_move;
  logic                                     seal_clash;
  logic                                     take_beat;
  logic                                     take_seal;
  logic                                     s1_take;
  logic                                     s1_offer;
  logic        [  Readers-1:0]              s1_lookup;
  logic        [    Lanes-1:0]              done_d;
  logic                                     seal_done_d;
  logic        [  Readers-1:0]              s1_bank;
  logic        [  Readers-1:0][Writers-1:0] s1_hit;
  logic        [  Readers-1:0]              s1_pending;
  logic        [  Readers-1:0]              s1_seal_pending;

  // A seal goes with the beat beside it unless the beat starts a packet of
  // the seal's VOQ, because the lanes do not take a seal's write in the
  // cycle it is made. The seal then lets that beat pass once and goes
  // alone ahead of the next, so it waits for at most one beat.
  always_comb begin
    seal_clash = 1'b0;
    for (int l = 0; l < Lanes; l++) begin
      if (beat.seg[l].valid && beat.seg[l].sop && (voq_of(
              beat.seg[l].user
          ) == voq_idx_t'(seal.voq))) begin
        seal_clash = beat_valid && seal_valid;
      end
    end
  end

  assign take_beat   = beat_valid && !(seal_clash && seal_passed_q);
  assign take_seal   = seal_valid && !(seal_clash && !seal_passed_q);
  assign s2_accept   = !s2_valid_q || s2_finish;
  assign read_move   = read_valid_q[read_pop_q] && s2_accept;
  assign read_accept = !read_valid_q[read_push_q];
  assign beat_ready  = read_accept && take_beat;
  assign seal_ready  = read_accept && take_seal;
  assign s1_offer    = beat_valid || seal_valid;
  assign s1_take     = read_accept && s1_offer;

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      s1_voq[l]    = voq_of(beat.seg[l].user);
      s1_lookup[l] = beat.seg[l].valid && beat.seg[l].sop;
    end
    s1_voq[SealSlot]    = voq_idx_t'(seal.voq);
    s1_lookup[SealSlot] = seal_valid;
  end

  // Reads go out as the operation enters the read stage. The tables return
  // the old word in the cycle of a write, so the write waiting for the port
  // is taken in its place, and a write being decided reaches the slot a
  // cycle later through its hit flags. Reads are issued for an operation
  // that stage 1 offers, taken or not, to keep the stage 2 stall off the
  // read enables. The read stage uses a word only in the cycle after its
  // operation was taken.
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      for (int c = 0; c < Readers; c++) begin
        tail_re[b][c]    = 1'b0;
        tail_raddr[b][c] = bank_addr(voq_addr_t'(s1_voq[c]));
      end
    end
    for (int x = 0; x < Readers; x++) begin
      s1_bank[x] = bank_of(voq_addr_t'(s1_voq[x]));
      for (int k = 0; k < Writers; k++) begin
        s1_hit[x][k] = write_now[k] && (write_now_voq[k] == s1_voq[x]);
      end
      s1_pending[x] = table_we[s1_bank[x]] && (table_wvoq[s1_bank[x]] == s1_voq[x]);
      s1_seal_pending[x] = seal_wrote_q && (seal_wrote_voq_q == s1_voq[x]);
      tail_re[s1_bank[x]][x] = s1_offer && s1_lookup[x] && voq_valid_q[voq_addr_t'(s1_voq[x])];
    end
    for (int l = 0; l < Lanes; l++) begin
      sealed_re[l] = s1_offer && s1_lookup[l] && voq_sealed_q[voq_addr_t'(s1_voq[l])];
      freed_rd_en[l] = s1_offer && s1_lookup[l];
      freed_rd_voq[l] = s1_voq[l];
    end
  end

  // ==========================================================================
  // Read stage: table words registered before the lanes
  // ==========================================================================

  // The words are taken from the tables once and then follow the tail
  // writes, a cycle after each is decided, so stage 2 starts from flops and
  // not from the table outputs. Two slots, taken and left in order, let
  // stage 1 take an operation whenever the next slot is free, so the stage
  // 2 decision stays off the ready of the input skids. The slot taken last
  // is the only fresh one.
  tail_t       [Readers-1:0]              read_base  [ReadSlots];
  tail_t       [Readers-1:0]              read_tail  [ReadSlots];
  logic        [Readers-1:0]              read_exists[ReadSlots];
  page_count_t [  Lanes-1:0]              read_freed [ReadSlots];
  logic        [Readers-1:0][Writers-1:0] read_hit_d [ReadSlots];

  // A sealed tail holds no word, so the seal slot reads the packet tail
  // table alone and clears the word of an entry that a seal replaced
  always_comb begin
    for (int s = 0; s < ReadSlots; s++) begin
      for (int x = 0; x < Readers; x++) begin
        tail_t fresh;

        fresh = tail_rdata[read_bank_q[s][x]][x];
        if (read_sealed_q[s][x]) begin
          if (x < Lanes) begin
            fresh = sealed_rdata[x];
          end else begin
            fresh.word = '0;
          end
        end
        read_base[s][x]   = read_fresh_q[s][x] ? fresh : read_tail_q[s][x];
        read_tail[s][x]   = follow(read_base[s][x], read_hit_q[s][x], wrote_data_q);
        read_exists[s][x] = read_exists_q[s][x] || (read_hit_q[s][x] != '0);
        for (int k = 0; k < Writers; k++) begin
          read_hit_d[s][x][k] = write_now[k] && (write_now_voq[k] == read_voq_q[s][x]);
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        read_freed[s][l] = read_freed_fresh_q[s][l] ? freed_rd_data[l] : read_freed_q[s][l];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_seal_q  <= '0;
      read_push_q  <= 1'b0;
      read_pop_q   <= 1'b0;
      data_push_q  <= '0;
      for (int s = 0; s < ReadSlots; s++) begin
        read_exists_q[s]      <= '0;
        read_fresh_q[s]       <= '0;
        read_hit_q[s]         <= '0;
        read_freed_fresh_q[s] <= '0;
      end
    end else begin
      read_push_q <= read_push_q ^ s1_take;
      read_pop_q  <= read_pop_q ^ read_move;
      if (s1_take) begin
        data_push_q <= (data_push_q == data_idx_t'(DataSlots - 1)) ? '0 : data_push_q + 1'b1;
      end
      for (int s = 0; s < ReadSlots; s++) begin
        if (s1_take && (read_push_q == 1'(s))) begin
          read_valid_q[s] <= 1'b1;
          read_seal_q[s]  <= take_seal;
          for (int x = 0; x < Readers; x++) begin
            read_fresh_q[s][x] <= !s1_pending[x] && !s1_seal_pending[x];
            read_exists_q[s][x] <= s1_pending[x] || s1_seal_pending[x] ||
                                   voq_valid_q[voq_addr_t'(s1_voq[x])];
            read_hit_q[s][x] <= s1_hit[x];
          end
          read_freed_fresh_q[s] <= '1;
        end else begin
          if (read_move && (read_pop_q == 1'(s))) begin
            read_valid_q[s] <= 1'b0;
          end
          read_exists_q[s]      <= read_exists[s];
          read_fresh_q[s]       <= '0;
          read_hit_q[s]         <= read_hit_d[s];
          read_freed_fresh_q[s] <= '0;
        end
      end
    end
  end

  // The segment data skips the read slots and waits in a ring of three, one
  // entry for each operation that can be in the read stage or in stage 2,
  // so the late advance of stage 2 does not reach a thousand data flops.
  always_ff @(posedge clk) begin
    for (int i = 0; i < DataSlots; i++) begin
      if (s1_take && (data_push_q == data_idx_t'(i))) begin
        for (int l = 0; l < Lanes; l++) begin
          data_q[i][l] <= beat.seg[l].data;
        end
      end
    end
    for (int s = 0; s < ReadSlots; s++) begin
      if (s1_take && (read_push_q == 1'(s))) begin
        read_beat_q[s] <= beat;
        for (int l = 0; l < Lanes; l++) begin
          read_beat_q[s].seg[l].valid <= beat.seg[l].valid && take_beat;
          read_beat_q[s].seg[l].data <= '0;
          read_count_q[s][l] <= segment_words(beat.seg[l].sop, beat.seg[l].eop, beat.seg[l].bytes);
        end
        read_seal_req_q[s] <= seal;
        for (int x = 0; x < Readers; x++) begin
          read_voq_q[s][x]    <= s1_voq[x];
          read_bank_q[s][x]   <= s1_bank[x];
          read_sealed_q[s][x] <= voq_sealed_q[voq_addr_t'(s1_voq[x])];
          read_tail_q[s][x]   <= s1_seal_pending[x] ? seal_wrote_data_q : table_wdata[s1_bank[x]];
        end
      end else begin
        read_tail_q[s]  <= read_tail[s];
        read_freed_q[s] <= read_freed[s];
      end
    end
  end

  // ==========================================================================
  // Stage 2 state: the open packet and page counts
  // ==========================================================================

  open_pkt_t               open_q;
  open_pkt_t               open_d;
  logic                    seal_live_d;
  logic        [Lanes-1:0] s2_bank_q;
  seg_data_t               s2_data;

  // ==========================================================================
  // Stage 2: seal slot
  // ==========================================================================

  // The seal of an operation goes ahead of its lanes and takes the page
  // event queue and the first offered page before them. Its decision is
  // made from flops only, so the lanes see it as a smaller supply and never
  // wait on their own results for it. The lanes of its operation start no
  // packet of its VOQ, and the tails of earlier operations reach its copy
  // as they reach the lanes' copies.
  logic                    seal_wait;
  logic                    seal_open;
  logic                    seal_ok;
  // A seal starts its count of pages since a packet end over
  // verilator lint_off UNUSEDSIGNAL
  tail_t                   seal_tail;
  // verilator lint_on UNUSEDSIGNAL
  page_event_t             seal_event;
  logic                    lanes_start;
  logic        [Lanes-1:0] lane_supply_valid;
  page_t       [Lanes-1:0] lane_supply_page;
  logic        [      2:0] lane_event_space;
  logic        [      1:0] lane_supply_take;
  logic        [Lanes-1:0] lane_event_valid;
  page_event_t [Lanes-1:0] lane_event_data;

  assign seal_voq = voq_idx_t'(s2_seal_req_q.voq);
  assign seal_tail = s2_tail_q[SealSlot];
  assign seal_wait = s2_valid_q && s2_seal_q && !s2_seal_done_q;
  assign seal_open = open_q.active && open_q.write && (open_q.voq == seal_voq);
  assign seal_ok   = s2_exists_q[SealSlot] && !s2_seal_live_q && !seal_open &&
                     (seal_tail.page == s2_seal_req_q.page) && (seal_tail.word != '0);
  assign seal_go = seal_wait && (event_space != '0) && (!seal_ok || supply_valid[0]);
  assign seal_grant = seal_go && seal_ok;

  always_comb begin
    seal_event                  = '0;
    seal_event.seal             = 1'b1;
    seal_event.seal_rsp.voq     = s2_seal_req_q.voq;
    seal_event.seal_rsp.page    = s2_seal_req_q.page;
    seal_event.seal_rsp.ok      = seal_ok;
    seal_event.seal_rsp.words   = seal_ok ? seal_tail.word : '0;
    // a sealed page always ends a packet
    seal_event.link.ends_packet = 1'b1;
    seal_event.close            = seal_ok;
    seal_event.close_page       = seal_tail.page;
    seal_event.link.next        = supply_page[0];
    seal_event.link.first_off   = seal_tail.first_off;
    seal_event.link.fill        = seal_tail.word;
    seal_event.own              = seal_ok;
    seal_event.own_page         = supply_page[0];
    seal_event.own_voq          = seal_voq;

    seal_write_data             = '0;
    seal_write_data.page        = supply_page[0];
    seal_write_data.first_off   = NoRecord;
    seal_write_data.allocated   = seal_tail.allocated + PageCountW'(1);
    seal_write_data.last_tag    = seal_tail.last_tag;
  end

  // The lanes take what the seal leaves: one page less, and one event slot
  // at most beside the seal's event
  always_comb begin
    lanes_start = s2_valid_q && (!s2_seal_q || s2_seal_done_q || seal_go);
    if (seal_grant) begin
      lane_supply_valid = {1'b0, supply_valid[1]};
      lane_supply_page  = {supply_page[1], supply_page[1]};
    end else begin
      lane_supply_valid = supply_valid;
      lane_supply_page  = supply_page;
    end
    lane_event_space = event_space;
    if (seal_go) begin
      lane_event_space = (event_space > 3'd2) ? 3'd1 : event_space - 3'd1;
    end

    supply_take = lane_supply_take + 2'(seal_grant);
    event_valid = lane_event_valid;
    event_data  = lane_event_data;
    if (seal_go) begin
      event_valid = {lane_event_valid[0], 1'b1};
      event_data  = {lane_event_data[0], seal_event};
    end
  end

  // ==========================================================================
  // Stage 2: lanes in segment order
  // ==========================================================================

  logic         [NumClasses-1:0][       PageW:0] voq_limit_q;

  tail_t        [     Lanes-1:0]                 tail_base;
  logic         [     Lanes-1:0]                 exists_base;
  page_count_t  [     Lanes-1:0]                 freed_base;
  fl_adm_stat_t                                  stat_d;
  fl_adm_stat_t                                  stat_d_q;
  logic         [     Lanes-1:0][           1:0] lane_alloc;
  class_t       [     Lanes-1:0]                 lane_alloc_cls;
  logic         [           1:0][NumClasses-1:0] pool_room;
  logic         [           1:0]                 free_room;

  // Stage 2 starts from its own copies, which take a write decided in this
  // cycle at once. A copy that followed the write a cycle later put the
  // choice in front of the admission compares and lengthened the lanes.
  // While the operation waits, only lane 1's copy can still be read after a
  // write of its own operation, and only after one of lane 0, because a lane
  // that goes is done and lane 1 going finishes the operation. The seal
  // copy is read only before the lanes go.
  logic                                          s2_follow;

  assign s2_follow = lane_go[0] && lane_write[0] && (lane_write_voq[0] == s2_voq_q[1]);

  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      tail_base[l]   = s2_tail_q[l];
      exists_base[l] = s2_exists_q[l];
    end
  end

  assign freed_base = s2_freed_q;

  always_comb begin
    s2_data = data_q[0];
    for (int i = 1; i < DataSlots; i++) begin
      if (s2_data_idx_q == data_idx_t'(i)) begin
        s2_data = data_q[i];
      end
    end
  end

  always_comb begin
    s2_beat = s2_beat_q;
    for (int l = 0; l < Lanes; l++) begin
      s2_beat.seg[l].data = s2_data[l];
    end
  end

  fl_adm_lanes #(
      .rx_t       (rx_t),
      .commit_t   (commit_t),
      .QueueCountW(QueueCountW)
  ) u_lanes (
      .start          (lanes_start),
      .s2_beat        (s2_beat),
      .s2_count       (s2_count_q),
      .s2_done        (s2_done_q),
      .s2_voq         (s2_voq_q),
      .s2_bank        (s2_bank_q),
      .s2_exists      (exists_base),
      .tail_base      (tail_base),
      .freed_base     (freed_base),
      .open_in        (open_q),
      .open_out       (open_d),
      .voq_limit      (voq_limit_q),
      .pool_room      (pool_room),
      .free_room      (free_room),
      .supply_valid   (lane_supply_valid),
      .supply_page    (lane_supply_page),
      .supply_take    (lane_supply_take),
      .event_space    (lane_event_space),
      .tag_next       (tag_next),
      .tags_free      (tags_free),
      .queue_space    (queue_space),
      .queue_pushes   (queue_pushes),
      .lane_go        (lane_go),
      .lane_alloc     (lane_alloc),
      .lane_alloc_cls (lane_alloc_cls),
      .lane_write     (lane_write),
      .lane_write_voq (lane_write_voq),
      .lane_write_bank(lane_write_bank),
      .lane_write_data(lane_write_data),
      .event_valid    (lane_event_valid),
      .event_data     (lane_event_data),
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

  // Each count is registered before the pages taken in the last cycle, which
  // are registered on their own, so the lane decisions reach two flops per
  // count. The limit compares for every number of pages that cycle can take
  // are formed a cycle early, from the limit registers as they will stand,
  // and the pages taken only choose one.
  localparam int RoomSteps = 4;
  localparam int RoomW = PageCountW + 1;

  page_count_t [NumClasses-1:0]                pool_base_q;
  logic        [NumClasses-1:0][          1:0] pool_taken_q;
  logic        [NumClasses-1:0][RoomSteps-1:0] pool_fits_q;
  page_count_t                                 in_use_base_q;
  logic        [           1:0]                in_use_taken_q;
  logic        [ RoomSteps-1:0]                free_fits_q;
  page_count_t [NumClasses-1:0]                pool_now;
  page_count_t                                 pages_in_use;
  page_count_t [NumClasses-1:0]                pool_base;
  logic        [NumClasses-1:0][          1:0] pool_taken;
  page_count_t                                 in_use_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      voq_limit_q <= '0;
    end else begin
      voq_limit_q <= regs.adm_voq_limit;
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      pool_now[c]     = pool_base_q[c] + PageCountW'(pool_taken_q[c]);
      pool_room[0][c] = pool_fits_q[c][pool_taken_q[c]];
      pool_room[1][c] = pool_fits_q[c][pool_taken_q[c]+2'd1];
    end
    pages_in_use = in_use_base_q + PageCountW'(in_use_taken_q);
    free_room[0] = free_fits_q[in_use_taken_q];
    free_room[1] = free_fits_q[in_use_taken_q+2'd1];
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      pool_base[c]  = pool_now[c] - PageCountW'(class_freed_valid && (class_freed == class_t'(c)));
      pool_taken[c] = 2'(seal_grant && (class_t'(seal_voq) == class_t'(c)));
      for (int l = 0; l < Lanes; l++) begin
        if (lane_go[l] && !s2_done_q[l] && (lane_alloc_cls[l] == class_t'(c))) begin
          pool_taken[c] = pool_taken[c] + lane_alloc[l];
        end
      end
    end
    in_use_base = pages_in_use - PageCountW'(page_freed);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_base_q    <= '0;
      pool_taken_q   <= '0;
      pool_fits_q    <= '0;
      in_use_base_q  <= '0;
      in_use_taken_q <= '0;
      free_fits_q    <= '0;
    end else begin
      pool_base_q    <= pool_base;
      pool_taken_q   <= pool_taken;
      in_use_base_q  <= in_use_base;
      in_use_taken_q <= supply_take;
      for (int k = 0; k < RoomSteps; k++) begin
        for (int c = 0; c < NumClasses; c++) begin
          pool_fits_q[c][k] <= (RoomW'(pool_base[c]) + RoomW'(k)) < RoomW'(regs.adm_pool_limit[c]);
        end
        free_fits_q[k] <= (RoomW'(in_use_base) + RoomW'(regs.adm_reserve) + RoomW'(k)) <
                          RoomW'(CFG.ext_pages);
      end
    end
  end

  always_comb begin
    stat = stat_d_q;
    stat.pages_used = pages_in_use;
  end

  always_comb begin
    done_d      = s2_done_q | lane_go;
    seal_done_d = s2_seal_done_q || seal_go;
    s2_finish   = s2_valid_q && (done_d == '1) && seal_done_d;
  end

  // Seal check against the commit tags, formed a cycle ahead from the tail
  // entry as it will stand. A tail written in this cycle ends a packet that
  // cannot commit before the next, so its tag is taken as busy. The tags
  // taken in this cycle are left out: one of them is the VOQ's only while
  // its packet is open or ends now, which the other terms catch.
  always_comb begin
    commit_tag_t read_tag;
    commit_tag_t s2_tag;

    read_tag = read_tail[read_pop_q][SealSlot].last_tag;
    s2_tag   = seal_tail.last_tag;
    if (read_move) begin
      seal_live_d = (read_hit_d[read_pop_q][SealSlot][Lanes-1:0] != '0) ||
                    (tag_held[read_tag] &&
                     (tag_voq[read_tag] == read_voq_q[read_pop_q][SealSlot]));
    end else begin
      seal_live_d = tag_held[s2_tag] && (tag_voq[s2_tag] == seal_voq);
    end
  end

  // ==========================================================================
  // Stage 2 registers
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q     <= 1'b0;
      s2_seal_q      <= 1'b0;
      s2_seal_done_q <= 1'b0;
      s2_seal_live_q <= 1'b0;
      s2_done_q      <= '0;
      s2_exists_q    <= '0;
      s2_data_idx_q  <= '0;
      data_next_q    <= '0;
      seal_passed_q  <= 1'b0;
      open_q         <= '0;
      stat_d_q       <= '0;
    end else begin
      open_q         <= open_d;
      stat_d_q       <= stat_d;
      s2_seal_live_q <= seal_live_d;

      if (read_accept && seal_valid) begin
        seal_passed_q <= !take_seal;
      end

      if (read_move) begin
        s2_valid_q     <= 1'b1;
        s2_seal_q      <= read_seal_q[read_pop_q];
        s2_seal_done_q <= !read_seal_q[read_pop_q];
        s2_done_q      <= '0;
        for (int x = 0; x < Readers; x++) begin
          s2_exists_q[x] <= read_exists[read_pop_q][x] || (read_hit_d[read_pop_q][x] != '0);
        end
        s2_data_idx_q <= data_next_q;
        data_next_q   <= (data_next_q == data_idx_t'(DataSlots - 1)) ? '0 : data_next_q + 1'b1;
      end else begin
        s2_valid_q     <= s2_valid_q && !s2_finish;
        s2_done_q      <= done_d;
        s2_seal_done_q <= seal_done_d;
        if (s2_follow) begin
          s2_exists_q[1] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_move) begin
      s2_beat_q     <= read_beat_q[read_pop_q];
      s2_count_q    <= read_count_q[read_pop_q];
      s2_seal_req_q <= read_seal_req_q[read_pop_q];
      s2_freed_q    <= read_freed[read_pop_q];
      for (int l = 0; l < Lanes; l++) begin
        s2_voq_q[l]  <= read_voq_q[read_pop_q][l];
        s2_bank_q[l] <= read_bank_q[read_pop_q][l];
      end
      for (int x = 0; x < Readers; x++) begin
        s2_tail_q[x] <= follow(read_tail[read_pop_q][x], read_hit_d[read_pop_q][x], write_now_data);
      end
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
      s2_valid_q && s2_beat_q.seg[0].valid && s2_beat_q.seg[0].sop |->
      int'(s2_voq_q[0]) < CFG.voqs)
  else $error("VOQ index past the configured VOQs");

  a_no_sop_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_go[0] && s2_beat_q.seg[0].valid && s2_beat_q.seg[0].sop |->
      !open_q.active)
  else $error("packet start while a packet is open");

  a_read_slots_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid_q[!read_pop_q] |-> read_valid_q[read_pop_q] && (read_push_q == read_pop_q))
  else $error("read slots out of order");

  a_seal_voq_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && s2_seal_q |-> int'(seal_voq) < CFG.voqs)
  else $error("seal VOQ index past the configured VOQs");

  a_in_use_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pages_in_use) <= CFG.ext_pages)
  else $error("pages in use past the external pages");

  a_take_matches_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(supply_take) == (lane_go[0] ? int'(lane_alloc[0]) : 0) +
      (lane_go[1] ? int'(lane_alloc[1]) : 0) + int'(seal_grant))
  else $error("pages taken from the supply differ from the allocations");

  a_finish_means_progress :
  assert property (@(posedge clk) disable iff (!rst_n) s2_finish |-> s2_valid_q)
  else $error("stage 2 finished without an operation");

  a_data_ring_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_take && s2_valid_q && !s2_finish |-> data_push_q != s2_data_idx_q)
  else $error("segment data of stage 2 overwritten");

  // The ring holds exactly the operations of the read slots ahead of stage 2
  int ring_ahead;

  assign ring_ahead = (int'(data_push_q) - int'(data_next_q) + DataSlots) % DataSlots;

  a_data_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_ahead == int'(read_valid_q[0]) + int'(read_valid_q[1]))
  else $error("segment data ring out of step with the read slots");

  a_seal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_valid && !seal_ready |=> seal_valid && $stable(
      seal
  ))
  else $error("seal request changed before it was taken");

  // Lane checks, clocked here because the lanes hold no clock or reset
  a_lanes_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      s2_valid_q && lane_go[1] && !s2_done_q[0] |-> lane_go[0])
  else $error("lane 1 went without lane 0");

  a_seal_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_go[0] |-> !s2_seal_q || s2_seal_done_q || seal_go)
  else $error("lane went before the seal of its operation");

  for (genvar l = 0; l < Lanes; l++) begin : g_lane_check
    a_voq_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_valid_q && s2_beat.seg[l].valid && s2_beat.seg[l].sop
        |-> int'(s2_voq_q[l]) < CFG.voqs)
    else $error("VOQ index past the configured VOQs");

    a_seal_apart :
    assert property (@(posedge clk) disable iff (!rst_n)
        s2_valid_q && s2_seal_q && s2_beat.seg[l].valid && s2_beat.seg[l].sop
        |-> s2_voq_q[l] != seal_voq)
    else $error("seal beside a packet start of its VOQ");

    a_seal_write_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        seal_grant |-> !write_now[l] || (write_now_voq[l] != seal_voq))
    else $error("seal and lane wrote one VOQ in one cycle");
  end
`endif

endmodule
