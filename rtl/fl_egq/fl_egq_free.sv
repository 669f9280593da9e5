// ============================================================================
// fl_egq_free.sv : page reference counts, discard walks and occupancy
// ============================================================================

module fl_egq_free #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Pages = CFG.egq_pages,
    localparam int PageIdxW = $clog2(Pages)
) (
    input  logic                                                              clk,
    input  logic                                                              rst_n,
    // reference count of a page once reassembly has seen it
    input  logic                                                              init_valid,
    input  fl_pkg::egq_page_t                                                 init_page,
    input  logic                [ fl_pkg::EgqRefsW-1:0]                       init_refs,
    // page that no record keeps
    input  logic                                                              drop_valid,
    output logic                                                              drop_ready,
    input  fl_pkg::egq_page_t                                                 drop_page,
    // discarded packet: release a run of linked pages
    input  logic                                                              walk_valid,
    output logic                                                              walk_ready,
    input  fl_pkg::egq_page_t                                                 walk_page,
    input  logic                [fl_pkg::EgqPagesW-1:0]                       walk_pages,
    // page link, written by intake
    input  logic                                                              link_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                                                 link_prev,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::egq_page_t                                                 link_page,
    // releases of sent records, up to two pages a cycle
    input  logic                [                  1:0]                       rel_valid,
    output logic                                                              rel_ready,
    input  fl_pkg::egq_page_t   [                  1:0]                       rel_page,
    input  logic                [                  1:0][fl_pkg::EgqRefsW-1:0] rel_count,
    // page allocations
    input  logic                                                              alloc_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                                                 alloc_page,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::port_t                                                     alloc_port,
    // pages back to the free lists
    output logic                                                              free_valid,
    output fl_pkg::egq_page_t                                                 free_page,
    output fl_pkg::fl_egq_occ_t                                               occ
);

  import fl_pkg::*;

  localparam int WalkDepth = 8;
  localparam int DropDepth = 4;
  localparam int FreeDepth = 16;
  localparam int FreePtrW = 4;
  localparam int StartLevel = 4;
  localparam int SpareLevel = 5;

  typedef struct packed {
    egq_page_t            page;
    logic [EgqPagesW-1:0] pages;
  } walk_t;

  // Two read-modify-writes and one initial write a cycle, so the counts stay
  // in flops
  logic      [    Pages-1:0][EgqRefsW-1:0] pending_q;

  logic                                    drop_out_valid;
  logic                                    drop_pop;
  egq_page_t                               drop_out_page;
  walk_t                                   walk_in;
  walk_t                                   walk_out;
  logic                                    walk_out_valid;
  logic                                    walk_pop;

  logic                                    walker_active_q;
  logic                                    walker_link_q;
  egq_page_t                               walker_page_q;
  egq_page_t                               walker_page;
  logic      [EgqPagesW-1:0]               walker_left_q;
  egq_page_t                               link_rdata;

  logic                                    spare;
  logic                                    grant_drop;
  logic                                    grant_walk;
  logic                                    a_update;
  egq_page_t                               a_page;
  logic      [ EgqRefsW-1:0]               a_count;
  logic      [ EgqRefsW-1:0]               a_left;
  logic                                    a_free;
  egq_page_t                               a_free_page;
  logic                                    b_update;
  logic      [ EgqRefsW-1:0]               b_left;
  logic                                    b_free;
  logic                                    same_page;

  logic                                    u_drop_q;
  egq_page_t                               u_drop_page_q;
  logic                                    u_a_valid_q;
  egq_page_t                               u_a_page_q;
  logic      [ EgqRefsW-1:0]               u_a_count_q;
  logic      [ EgqRefsW-1:0]               u_a_read_q;
  logic                                    u_b_valid_q;
  egq_page_t                               u_b_page_q;
  logic      [ EgqRefsW-1:0]               u_b_count_q;
  logic      [ EgqRefsW-1:0]               u_b_read_q;
  logic                                    u_same_q;
  logic      [ EgqRefsW-1:0]               a_held;
  logic      [ EgqRefsW-1:0]               b_held;
  logic                                    a_write;
  logic                                    last_a_q;
  egq_page_t                               last_a_page_q;
  logic      [ EgqRefsW-1:0]               last_a_left_q;
  logic                                    last_b_q;
  egq_page_t                               last_b_page_q;
  logic      [ EgqRefsW-1:0]               last_b_left_q;

  egq_page_t                               free_slot_q     [FreeDepth];
  logic      [ FreePtrW-1:0]               free_head_q;
  logic      [ FreePtrW-1:0]               free_tail_q;
  logic      [   FreePtrW:0]               free_count_q;
  logic      [   FreePtrW:0]               free_count_next;
  logic                                    free_pop;
  logic                                    rel_ready_q;

  logic                                    stage_valid_q;
  egq_page_t                               stage_page_q;
  port_t                                   stage_port;

  // ==========================================================================
  // Request queues
  // ==========================================================================

  fl_fifo #(
      .T    (egq_page_t),
      .Depth(DropDepth)
  ) u_drop_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drop_valid),
      .in_ready (drop_ready),
      .in_data  (drop_page),
      .out_valid(drop_out_valid),
      .out_ready(drop_pop),
      .out_data (drop_out_page),
      .count    ()
  );

  assign walk_in.page  = walk_page;
  assign walk_in.pages = walk_pages;

  fl_fifo #(
      .T    (walk_t),
      .Depth(WalkDepth)
  ) u_walk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_valid),
      .in_ready (walk_ready),
      .in_data  (walk_in),
      .out_valid(walk_out_valid),
      .out_ready(walk_pop),
      .out_data (walk_out),
      .count    ()
  );

  // ==========================================================================
  // Discard walker
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(EgqPageW)
  ) u_link (
      .clk  (clk),
      .we   (link_valid),
      .waddr(PageIdxW'(link_prev)),
      .wdata(link_page),
      .re   (grant_walk && (walker_left_q > 1)),
      .raddr(PageIdxW'(walker_page)),
      .rdata(link_rdata)
  );

  // A linked page is registered before the walk uses it, which keeps the
  // link read apart from the count update and walks a page every two cycles
  assign walker_page = walker_page_q;
  assign walk_pop    = !walker_active_q && walk_out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walker_active_q <= 1'b0;
      walker_link_q   <= 1'b0;
    end else begin
      walker_link_q <= 1'b0;
      if (walk_pop) begin
        walker_active_q <= walk_out.pages != '0;
      end else if (grant_walk) begin
        walker_active_q <= walker_left_q > 1;
        walker_link_q   <= walker_left_q > 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_pop) begin
      walker_page_q <= walk_out.page;
      walker_left_q <= walk_out.pages;
    end else begin
      if (walker_link_q) begin
        walker_page_q <= link_rdata;
      end
      if (grant_walk) begin
        walker_left_q <= walker_left_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Release ports: A takes a held page, else a dropped page, else a walk;
  // B takes a page left behind
  // ==========================================================================

  // Drops and walks wait for room in the free queue, sent records never do
  assign spare = free_count_q <= (FreePtrW + 1)'(SpareLevel);
  assign grant_drop = !rel_valid[0] && drop_out_valid && spare;
  assign grant_walk = !rel_valid[0] && !drop_out_valid && walker_active_q && !walker_link_q &&
                      spare;
  assign drop_pop = grant_drop;
  assign rel_ready = rel_ready_q;

  always_comb begin
    a_update  = rel_valid[0] || grant_walk;
    a_page    = rel_valid[0] ? rel_page[0] : walker_page;
    a_count   = rel_valid[0] ? rel_count[0] : EgqRefsW'(1);
    b_update  = rel_valid[1];
    same_page = a_update && b_update && a_page == rel_page[1];
  end

  // --------------------------------------------------------------------------
  // Count update, read in one cycle and written in the next
  // --------------------------------------------------------------------------

  // The read of 4,096 counts and the write back do not fit one cycle. A page
  // written in the cycle between its read and its update takes the value
  // written, from the last-write registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_drop_q    <= 1'b0;
      u_a_valid_q <= 1'b0;
      u_b_valid_q <= 1'b0;
      last_a_q    <= 1'b0;
      last_b_q    <= 1'b0;
    end else begin
      u_drop_q    <= grant_drop;
      u_a_valid_q <= a_update;
      u_b_valid_q <= b_update;
      last_a_q    <= a_write;
      last_b_q    <= u_b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    u_drop_page_q <= drop_out_page;
    u_a_page_q    <= a_page;
    u_a_count_q   <= a_count;
    u_a_read_q    <= pending_q[PageIdxW'(a_page)];
    u_b_page_q    <= rel_page[1];
    u_b_count_q   <= rel_count[1];
    u_b_read_q    <= pending_q[PageIdxW'(rel_page[1])];
    u_same_q      <= same_page;
    last_a_page_q <= u_a_page_q;
    last_a_left_q <= a_left;
    last_b_page_q <= u_b_page_q;
    last_b_left_q <= b_left;
  end

  always_comb begin
    a_held = u_a_read_q;
    if (last_a_q && last_a_page_q == u_a_page_q) begin
      a_held = last_a_left_q;
    end else if (last_b_q && last_b_page_q == u_a_page_q) begin
      a_held = last_b_left_q;
    end
    b_held = u_b_read_q;
    if (last_a_q && last_a_page_q == u_b_page_q) begin
      b_held = last_a_left_q;
    end else if (last_b_q && last_b_page_q == u_b_page_q) begin
      b_held = last_b_left_q;
    end
    a_write     = u_a_valid_q && !u_same_q;
    a_left      = a_held - u_a_count_q;
    b_left      = b_held - u_b_count_q - (u_same_q ? u_a_count_q : EgqRefsW'(0));
    a_free      = u_drop_q || (a_write && a_left == '0);
    a_free_page = u_drop_q ? u_drop_page_q : u_a_page_q;
    b_free      = u_b_valid_q && b_left == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < Pages; p++) begin
        pending_q[p] <= '0;
      end
    end else begin
      if (init_valid) begin
        pending_q[PageIdxW'(init_page)] <= init_refs;
      end
      if (a_write) begin
        pending_q[PageIdxW'(u_a_page_q)] <= a_left;
      end
      if (u_b_valid_q) begin
        pending_q[PageIdxW'(u_b_page_q)] <= b_left;
      end
    end
  end

  // ==========================================================================
  // Free queue, two pushes and one pop a cycle
  // ==========================================================================

  assign free_pop = free_count_q != '0;
  assign free_count_next = free_count_q + (FreePtrW + 1)'(a_free) + (FreePtrW + 1)'(b_free) -
                           (FreePtrW + 1)'(free_pop);

  // A start may push two pages and a packet in progress one. Starts reach
  // the queue two cycles after they see the ready, so they stop above four
  // queued pages, and the queue has room for what is already on its way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head_q  <= '0;
      free_tail_q  <= '0;
      free_count_q <= '0;
      rel_ready_q  <= 1'b0;
    end else begin
      free_head_q  <= free_head_q + FreePtrW'(free_pop);
      free_tail_q  <= free_tail_q + FreePtrW'(a_free) + FreePtrW'(b_free);
      free_count_q <= free_count_next;
      rel_ready_q  <= free_count_next <= (FreePtrW + 1)'(StartLevel);
    end
  end

  always_ff @(posedge clk) begin
    if (a_free) begin
      free_slot_q[free_tail_q] <= a_free_page;
    end
    if (b_free) begin
      free_slot_q[free_tail_q+FreePtrW'(a_free)] <= u_b_page_q;
    end
  end

  // ==========================================================================
  // Free stage: owning port looked up, then the page goes back
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(PortW)
  ) u_page_port (
      .clk  (clk),
      .we   (alloc_valid),
      .waddr(PageIdxW'(alloc_page)),
      .wdata(alloc_port),
      .re   (free_pop),
      .raddr(PageIdxW'(free_slot_q[free_head_q])),
      .rdata(stage_port)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= free_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (free_pop) begin
      stage_page_q <= free_slot_q[free_head_q];
    end
  end

  assign free_valid = stage_valid_q;
  assign free_page  = stage_page_q;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  // Allocations and frees are both counted a cycle late. An allocation comes
  // from the intake handshake at the unit's input and a free from the select
  // over the owner table's macros, and the counters' carry chains fit behind
  // neither in the same cycle.
  logic  alloc_count_q;
  port_t alloc_count_port_q;
  logic  free_count_valid_q;
  port_t free_count_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_count_q      <= 1'b0;
      alloc_count_port_q <= '0;
      free_count_valid_q <= 1'b0;
      free_count_port_q  <= '0;
    end else begin
      alloc_count_q      <= alloc_valid;
      alloc_count_port_q <= alloc_port;
      free_count_valid_q <= stage_valid_q;
      free_count_port_q  <= stage_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic up;
        logic down;
        up   = alloc_count_q && (alloc_count_port_q == PortW'(p));
        down = free_count_valid_q && (free_count_port_q == PortW'(p));
        if (up && !down) begin
          occ.port_pages[p] <= occ.port_pages[p] + 1'b1;
        end else if (down && !up) begin
          occ.port_pages[p] <= occ.port_pages[p] - 1'b1;
        end
      end
      if (alloc_count_q && !free_count_valid_q) begin
        occ.total_pages <= occ.total_pages + 1'b1;
      end else if (free_count_valid_q && !alloc_count_q) begin
        occ.total_pages <= occ.total_pages - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_init_not_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !(a_update && init_page == a_page) && !(b_update && init_page == rel_page[1]))
  else $error("page %0d counted and released in one cycle", init_page);

  a_release_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n) a_write |-> a_held >= u_a_count_q)
  else $error("page %0d released more often than referenced", u_a_page_q);

  a_release_counted_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_b_valid_q |-> int'(b_held) >= int'(u_b_count_q) + (u_same_q ? int'(u_a_count_q) : 0))
  else $error("page %0d released more often than referenced", u_b_page_q);

  a_update_not_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> !(a_write && init_page == u_a_page_q) &&
      !(u_b_valid_q && init_page == u_b_page_q))
  else $error("page %0d counted while its release is applied", init_page);

  a_free_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count_q <= (FreePtrW + 1)'(FreeDepth - 2))
  else $error("free queue overflow");

  a_init_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) init_valid |-> init_refs != '0)
  else $error("zero reference count must take the drop path");

  a_init_idle_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_valid |-> pending_q[PageIdxW'(init_page)] == '0)
  else $error("page %0d counted twice", init_page);

  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(occ.total_pages) <= Pages)
  else $error("more pages in use than exist");

  a_walk_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) walk_valid |-> walk_pages != '0)
  else $error("walk of zero pages");
`endif

endmodule
