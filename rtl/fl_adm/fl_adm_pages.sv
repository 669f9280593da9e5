// ============================================================================
// fl_adm_pages.sv : free list, page tables and freed counts
// ============================================================================

module fl_adm_pages #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type meta_t = fl_pkg::fl_page_meta_t,
    parameter type seal_rsp_t = fl_pkg::fl_seal_rsp_t
) (
    input  logic                                               clk,
    input  logic                                               rst_n,
    // pages returned by the read side
    input  logic                                               free_valid,
    output logic                                               free_ready,
    input  fl_pkg::page_t                                      free_page,
    // free page supply, oldest first
    output logic                    [   fl_adm_pkg::Lanes-1:0] supply_valid,
    output fl_pkg::page_t           [   fl_adm_pkg::Lanes-1:0] supply_page,
    input  logic                    [                     1:0] supply_take,
    // page table events
    output logic                    [                     2:0] event_space,
    input  logic                    [   fl_adm_pkg::Lanes-1:0] event_valid,
    input  fl_adm_pkg::page_event_t [   fl_adm_pkg::Lanes-1:0] event_data,
    output logic                    [fl_adm_pkg::TagCount-1:0] event_tags,
    // pages named by write errors
    input  logic                    [                     1:0] err_valid,
    input  fl_pkg::page_t           [                     1:0] err_page,
    output logic                                               err_room,
    output logic                                               err_pending,
    // returned pages toward the counters
    output logic                                               page_freed,
    output logic                                               class_freed_valid,
    output fl_pkg::class_t                                     class_freed,
    // freed page counts for admission
    input  logic                    [   fl_adm_pkg::Lanes-1:0] freed_rd_en,
    input  fl_adm_pkg::voq_idx_t    [   fl_adm_pkg::Lanes-1:0] freed_rd_voq,
    output fl_adm_pkg::page_count_t [   fl_adm_pkg::Lanes-1:0] freed_rd_data,
    // metadata read port
    input  logic                                               meta_rd_valid,
    input  fl_pkg::page_t                                      meta_rd_page,
    output meta_t                                              meta_rd_data,
    // seal responses
    output logic                                               seal_rsp_valid,
    output seal_rsp_t                                          seal_rsp
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int Pages = CFG.ext_pages;
  localparam int PageIdxW = $clog2(Pages);
  localparam int VoqIdxW = $clog2(CFG.voqs);
  localparam int Copies = Lanes + 1;
  localparam int EventDepth = 4;
  localparam int ErrDepth = 4;
  localparam int LinkW = $bits(link_t);
  localparam int SkipW = $bits(skip_t);

  typedef logic [PageIdxW-1:0] page_addr_t;
  typedef logic [VoqIdxW-1:0] voq_addr_t;

  // ==========================================================================
  // Free list: a counter after reset, then the FIFO of returned pages
  // ==========================================================================

  logic                              fifo_out_valid;
  logic                              fifo_pop;
  page_t                             fifo_out;
  logic                              free_push;
  logic        [$clog2(Pages+1)-1:0] fifo_count;
  page_count_t                       counter_q;
  logic                              counter_active;

  assign free_push      = free_valid && free_ready;
  assign counter_active = counter_q < PageCountW'(Pages);

  fl_fifo #(
      .T    (page_t),
      .Depth(Pages)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (free_ready),
      .in_data  (free_page),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Supply pool: three pages, the oldest two offered
  // ==========================================================================

  // The pool registers hold the pages before the last cycle's take, which
  // is registered on its own and applied here, so the lane decisions reach
  // two flops and not the page registers. The refill is decided from the
  // pool after that take, never from this cycle's, so the lane decisions
  // stay off the free FIFO and the error table. The third entry keeps two
  // pages offered after a take of one.
  localparam int PoolDepth = Lanes + 1;
  localparam int PoolCountW = $clog2(PoolDepth + 1);

  logic  [ PoolDepth-1:0] pool_valid_q;
  page_t [ PoolDepth-1:0] pool_page_q;
  logic  [           1:0] pool_take_q;
  logic  [ PoolDepth-1:0] pool_valid;
  page_t [ PoolDepth-1:0] pool_page;
  logic  [ PoolDepth-1:0] pool_valid_d;
  page_t [ PoolDepth-1:0] pool_page_d;
  logic  [PoolCountW-1:0] pool_count;
  logic                   refill;
  page_t                  refill_page;
  logic                   sweep_ahead;
  logic                   err_pop;
  page_t                  err_head;

  // Pool after the registered take
  always_comb begin
    for (int i = 0; i < PoolDepth; i++) begin
      pool_valid[i] = 1'b0;
      pool_page[i]  = pool_page_q[i];
      for (int take = 0; take <= Lanes; take++) begin
        if (int'(pool_take_q) == take) begin
          pool_valid[i] = (i + take < PoolDepth) ? pool_valid_q[(i+take)%PoolDepth] : 1'b0;
          pool_page[i]  = pool_page_q[(i+take)%PoolDepth];
        end
      end
    end
  end

  assign supply_valid = pool_valid[Lanes-1:0];
  assign supply_page  = pool_page[Lanes-1:0];
  assign refill_page  = counter_active ? page_t'(counter_q) : fifo_out;

  always_comb begin
    pool_count = '0;
    for (int i = 0; i < PoolDepth; i++) begin
      pool_count = pool_count + PoolCountW'(pool_valid[i]);
    end
  end

  // The error marks take the error table's write port first, and the counter
  // waits for the skip table sweep to pass its page
  assign refill   = (pool_count < PoolCountW'(PoolDepth)) &&
                    (counter_active ? sweep_ahead : fifo_out_valid) && !err_pop;
  assign fifo_pop = refill && !counter_active;

  always_comb begin
    pool_valid_d = pool_valid;
    pool_page_d  = pool_page;
    for (int i = 0; i < PoolDepth; i++) begin
      if (refill && (pool_count == PoolCountW'(i))) begin
        pool_valid_d[i] = 1'b1;
        pool_page_d[i]  = refill_page;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_valid_q <= '0;
      pool_take_q  <= '0;
      counter_q    <= '0;
    end else begin
      pool_valid_q <= pool_valid_d;
      pool_take_q  <= supply_take;
      if (refill && counter_active) begin
        counter_q <= counter_q + PageCountW'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    pool_page_q <= pool_page_d;
  end

  // ==========================================================================
  // Page error bits: cleared as a page is handed out, set by write errors
  // ==========================================================================

  logic [1:0] err_push_count;
  logic [2:0] err_count;
  page_t [ErrDepth-1:0] err_entries;
  logic [ErrDepth-1:0] err_occupied;

  always_comb begin
    err_push_count = '0;
    for (int p = 0; p < 2; p++) begin
      err_push_count = err_push_count + 2'(err_valid[p]);
    end
  end

  page_t [1:0] err_push_data;
  assign err_push_data[0] = err_valid[0] ? err_page[0] : err_page[1];
  assign err_push_data[1] = err_page[1];

  fl_adm_wq #(
      .T     (page_t),
      .Depth (ErrDepth),
      .Pushes(2)
  ) u_err_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(err_push_count),
      .push_data (err_push_data),
      .out_valid (err_pop),
      .out_ready (1'b1),
      .out_data  (err_head),
      .count     (err_count),
      .entries   (err_entries),
      .occupied  (err_occupied)
  );

  assign err_room    = int'(err_count) <= ErrDepth - 2;
  assign err_pending = err_count != '0;

  logic err_bit;

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(1)
  ) u_err_bits (
      .clk  (clk),
      .we   (err_pop || refill),
      .waddr(page_addr_t'(err_pop ? err_head : refill_page)),
      .wdata(err_pop),
      .re   (meta_rd_valid),
      .raddr(page_addr_t'(meta_rd_page)),
      .rdata(err_bit)
  );

  // ==========================================================================
  // Page events: links, owners and seal responses in order
  // ==========================================================================

  logic                         event_out_valid;
  page_event_t                  event_head;
  logic        [           2:0] event_count;
  logic        [           1:0] event_push_count;
  page_event_t [EventDepth-1:0] event_entries;
  logic        [EventDepth-1:0] event_occupied;

  // Events come late from the lane logic and are registered before the queue
  logic        [     Lanes-1:0] event_valid_q;
  page_event_t [     Lanes-1:0] event_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q <= '0;
    end else begin
      event_valid_q <= event_valid;
    end
  end

  always_ff @(posedge clk) begin
    event_data_q <= event_data;
  end

  // closes on their way to the skip table
  page_addr_t  last_rdata;
  logic        close_pop;
  logic        close_valid_q;
  skip_t       close_entry_q;
  logic        close_held_q;
  commit_tag_t close_tag_q;
  logic        skip_valid_q;
  page_addr_t  skip_page_q;
  skip_t       skip_entry_q;
  logic        skip_held_q;
  commit_tag_t skip_tag_q;

  assign event_push_count = 2'(event_valid_q[0]) + 2'(event_valid_q[1]);

  fl_adm_wq #(
      .T     (page_event_t),
      .Depth (EventDepth),
      .Pushes(Lanes)
  ) u_event_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_count(event_push_count),
      .push_data (event_data_q),
      .out_valid (event_out_valid),
      .out_ready (1'b1),
      .out_data  (event_head),
      .count     (event_count),
      .entries   (event_entries),
      .occupied  (event_occupied)
  );

  assign event_space = 3'(EventDepth) - event_count - 3'(event_push_count);

  always_comb begin
    event_tags = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (event_valid_q[l] && event_data_q[l].has_tag) begin
        event_tags[event_data_q[l].tag] = 1'b1;
      end
    end
    for (int i = 0; i < EventDepth; i++) begin
      if (event_occupied[i] && event_entries[i].has_tag) begin
        event_tags[event_entries[i].tag] = 1'b1;
      end
    end
    if (close_held_q) begin
      event_tags[close_tag_q] = 1'b1;
    end
    if (skip_held_q) begin
      event_tags[skip_tag_q] = 1'b1;
    end
  end

  logic [LinkW-1:0] link_rdata;
  logic [ VoqW-1:0] owner_rdata;

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(LinkW)
  ) u_links (
      .clk  (clk),
      .we   (event_out_valid && event_head.close),
      .waddr(page_addr_t'(event_head.close_page)),
      .wdata(event_head.link),
      .re   (meta_rd_valid),
      .raddr(page_addr_t'(meta_rd_page)),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Page after next
  // ==========================================================================

  // The events keep each VOQ's last closed page, in chain order. A close
  // reads the page closed before it and writes that page's skip entry two
  // cycles later, and the close's tag holds its commit until then.
  assign close_pop = event_out_valid && event_head.close;

  fl_ram_1r1w #(
      .Depth(CFG.voqs),
      .Width(PageIdxW)
  ) u_last (
      .clk  (clk),
      .we   (event_out_valid && event_head.own),
      .waddr(voq_addr_t'(event_head.own_voq)),
      .wdata(page_addr_t'(event_head.close ? event_head.close_page : event_head.own_page)),
      .re   (close_pop),
      .raddr(voq_addr_t'(event_head.own_voq)),
      .rdata(last_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_held_q  <= 1'b0;
      skip_valid_q  <= 1'b0;
      skip_held_q   <= 1'b0;
    end else begin
      close_valid_q <= close_pop;
      close_held_q  <= close_pop && event_head.has_tag;
      skip_valid_q  <= close_valid_q;
      skip_held_q   <= close_held_q;
    end
  end

  always_ff @(posedge clk) begin
    close_entry_q.via   <= event_head.close_page;
    close_entry_q.next2 <= event_head.link.next;
    close_tag_q         <= event_head.tag;
    skip_page_q         <= last_rdata;
    skip_entry_q        <= close_entry_q;
    skip_tag_q          <= close_tag_q;
  end

  // After reset a sweep clears each entry to name its own page while no
  // close writes, because a page's metadata can be read before its
  // successor closes and no RAM word may be read before it is written. The
  // table is split by page parity with a sweep of its own in each half, so
  // one close a cycle still leaves the sweep a write port, and the sweep
  // keeps ahead of a page taken and closed in every cycle.
  localparam int SkipBanks = 2;
  localparam int SkipDepth = Pages / SkipBanks;
  localparam int SkipAddrW = $clog2(SkipDepth);
  localparam int SweepW = SkipAddrW + 1;

  typedef logic [SkipAddrW-1:0] skip_addr_t;

  logic        [SkipBanks-1:0][SweepW-1:0] sweep_q;
  logic        [SkipBanks-1:0][SweepW-1:0] sweep_next;
  logic        [SkipBanks-1:0]             sweep_active;
  page_count_t                             counter_next;
  logic        [SkipBanks-1:0]             skip_we;
  skip_addr_t  [SkipBanks-1:0]             skip_waddr;
  skip_t       [SkipBanks-1:0]             skip_wdata;
  logic        [SkipBanks-1:0]             skip_re;
  logic        [    SkipW-1:0]             skip_bank_rdata[SkipBanks];
  logic                                    skip_bank_q;
  logic        [    SkipW-1:0]             skip_rdata;

  assign counter_next = counter_q + PageCountW'(refill && counter_active);

  always_comb begin
    for (int b = 0; b < SkipBanks; b++) begin
      logic close_here;

      close_here          = skip_valid_q && (skip_page_q[0] == 1'(b));
      sweep_active[b]     = sweep_q[b] < SweepW'(SkipDepth);
      sweep_next[b]       = sweep_q[b] + SweepW'(sweep_active[b] && !close_here);
      skip_we[b]          = close_here || sweep_active[b];
      skip_waddr[b]       = skip_addr_t'(sweep_q[b]);
      skip_wdata[b].via   = page_t'({sweep_q[b], 1'(b)});
      skip_wdata[b].next2 = page_t'({sweep_q[b], 1'(b)});
      if (close_here) begin
        skip_waddr[b] = skip_addr_t'(skip_page_q >> 1);
        skip_wdata[b] = skip_entry_q;
      end
      skip_re[b] = meta_rd_valid && (meta_rd_page[0] == 1'(b));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= '0;
      sweep_ahead <= 1'b0;
    end else begin
      sweep_q     <= sweep_next;
      sweep_ahead <= sweep_next[counter_next[0]] > SweepW'(counter_next >> 1);
    end
  end

  for (genvar b = 0; b < SkipBanks; b++) begin : g_skip
    fl_ram_1r1w #(
        .Depth(SkipDepth),
        .Width(SkipW)
    ) u_skips (
        .clk  (clk),
        .we   (skip_we[b]),
        .waddr(skip_waddr[b]),
        .wdata(skip_wdata[b]),
        .re   (skip_re[b]),
        .raddr(skip_addr_t'(meta_rd_page >> 1)),
        .rdata(skip_bank_rdata[b])
    );
  end

  always_ff @(posedge clk) begin
    skip_bank_q <= meta_rd_page[0];
  end

  assign skip_rdata = skip_bank_rdata[skip_bank_q];

  // The response leaves a cycle after its link is written, so a metadata
  // read issued on the response sees the new link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seal_rsp_valid <= 1'b0;
    end else begin
      seal_rsp_valid <= event_out_valid && event_head.seal;
    end
  end

  always_ff @(posedge clk) begin
    seal_rsp <= seal_rsp_t'(event_head.seal_rsp);
  end

  // ==========================================================================
  // Metadata read, two cycles
  // ==========================================================================

  logic  meta_stage_q;
  link_t link_read;
  skip_t skip_read;

  assign link_read = link_t'(link_rdata);
  assign skip_read = skip_t'(skip_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_stage_q <= 1'b0;
    end else begin
      meta_stage_q <= meta_rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (meta_stage_q) begin
      meta_rd_data.next        <= link_read.next;
      meta_rd_data.next2       <= skip_read.next2;
      meta_rd_data.next2_ok    <= skip_read.via == link_read.next;
      meta_rd_data.first_off   <= link_read.first_off;
      meta_rd_data.fill        <= link_read.fill;
      meta_rd_data.err         <= err_bit;
      meta_rd_data.ends_packet <= link_read.ends_packet;
    end
  end

  // ==========================================================================
  // Returned pages: owner lookup and freed count update
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(VoqW)
  ) u_owner (
      .clk  (clk),
      .we   (event_out_valid && event_head.own),
      .waddr(page_addr_t'(event_head.own_page)),
      .wdata(event_head.own_voq),
      .re   (free_push),
      .raddr(page_addr_t'(free_page)),
      .rdata(owner_rdata)
  );

  logic                       lookup_q;
  logic                       fetch_q;
  voq_idx_t                   fetch_voq_q;
  logic                       count_q;
  voq_idx_t                   count_voq_q;
  logic                       count_exists_q;
  logic                       count_forward_q;
  page_count_t                count_forward_value_q;
  logic                       freed_we;
  voq_idx_t                   freed_wvoq;
  page_count_t                freed_wdata;
  logic        [CFG.voqs-1:0] freed_valid_q;
  voq_idx_t                   lookup_voq;
  page_count_t                freed_rdata           [Copies];

  assign lookup_voq = voq_idx_t'(owner_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_q      <= 1'b0;
      fetch_q       <= 1'b0;
      count_q       <= 1'b0;
      freed_valid_q <= '0;
    end else begin
      lookup_q <= free_push;
      fetch_q  <= lookup_q;
      count_q  <= fetch_q;
      if (freed_we) begin
        freed_valid_q[voq_addr_t'(freed_wvoq)] <= 1'b1;
      end
    end
  end

  // The owner word is registered before the freed count is read, to keep
  // the owner table's output off the valid bit lookup and the read enables
  always_ff @(posedge clk) begin
    if (lookup_q) begin
      fetch_voq_q <= lookup_voq;
    end
    if (fetch_q) begin
      count_voq_q           <= fetch_voq_q;
      count_exists_q        <= freed_valid_q[voq_addr_t'(fetch_voq_q)];
      count_forward_q       <= freed_we && (freed_wvoq == fetch_voq_q);
      count_forward_value_q <= freed_wdata;
    end
  end

  assign freed_we = count_q;
  assign freed_wvoq = count_voq_q;
  assign freed_wdata = (count_forward_q ? count_forward_value_q :
                        count_exists_q ? freed_rdata[Lanes] : '0) + PageCountW'(1);

  assign page_freed = free_push;
  assign class_freed_valid = count_q;
  assign class_freed = class_t'(count_voq_q);

  // one copy per admission lane and one for the update itself
  for (genvar c = 0; c < Copies; c++) begin : g_freed
    logic      re;
    voq_addr_t raddr;

    if (c < Lanes) begin : g_lane
      assign raddr = voq_addr_t'(freed_rd_voq[c]);
      assign re    = freed_rd_en[c] && freed_valid_q[raddr];
    end else begin : g_update
      assign raddr = voq_addr_t'(fetch_voq_q);
      assign re    = fetch_q && freed_valid_q[raddr];
    end

    fl_ram_1r1w #(
        .Depth(CFG.voqs),
        .Width(PageCountW)
    ) u_freed (
        .clk  (clk),
        .we   (freed_we),
        .waddr(voq_addr_t'(freed_wvoq)),
        .wdata(freed_wdata),
        .re   (re),
        .raddr(raddr),
        .rdata(freed_rdata[c])
    );

    if (c < Lanes) begin : g_lane_out
      logic exists_q;

      always_ff @(posedge clk) begin
        exists_q <= re;
      end
      assign freed_rd_data[c] = exists_q ? freed_rdata[c] : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_supply_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_valid == PoolDepth'((1 << pool_count) - 1))
  else $error("supply pool not packed");

  a_take_available :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(supply_take) <= int'(supply_valid[0]) + int'(supply_valid[1]))
  else $error("more pages taken than supplied");

  a_event_tag_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_out_valid && event_head.has_tag |-> event_tags[event_head.tag])
  else $error("pending event tag missing from the commit hold mask");

  a_swept_before_handed_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      refill && counter_active |-> SweepW'(counter_q >> 1) < sweep_q[counter_q[0]])
  else $error("page handed out before the skip table sweep passed it");

  a_events_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(event_valid[0]) + int'(event_valid[1]) <= int'(event_space))
  else $error("page event queue overflow");

  a_events_packed :
  assert property (@(posedge clk) disable iff (!rst_n) event_valid_q[1] |-> event_valid_q[0])
  else $error("page events not packed");

  a_err_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      err_occupied
  ) == int'(err_count) && (!err_pop || err_entries[u_err_queue.read_q] == err_head))
  else $error("write error queue occupancy mismatch");

  a_err_fit :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(err_count) + int'(err_push_count) <= ErrDepth)
  else $error("write error queue overflow");

  a_free_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_page
  ))
  else $error("returned page changed before it was taken");

  a_meta_page_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) meta_rd_valid |-> int'(meta_rd_page) < Pages)
  else $error("metadata read past the external pages");

  a_free_page_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> int'(free_page) < Pages)
  else $error("returned page past the external pages");
`endif

endmodule
