// ============================================================================
// fl_egq_free.sv : page reference counts, discard walks and occupancy
// ============================================================================

module fl_egq_free #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Pages = CFG.egq_pages,
    localparam int PageIdxW = $clog2(Pages)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // reference count of a page once reassembly has seen it
    input  logic                                        init_valid,
    input  fl_pkg::egq_page_t                           init_page,
    input  logic                [ fl_pkg::EgqRefsW-1:0] init_refs,
    // page that no record keeps
    input  logic                                        drop_valid,
    output logic                                        drop_ready,
    input  fl_pkg::egq_page_t                           drop_page,
    // discarded packet: release a run of linked pages
    input  logic                                        walk_valid,
    output logic                                        walk_ready,
    input  fl_pkg::egq_page_t                           walk_page,
    input  logic                [fl_pkg::EgqPagesW-1:0] walk_pages,
    // page link, written by intake
    input  logic                                        link_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                           link_prev,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::egq_page_t                           link_page,
    // releases of sent records
    input  logic                                        rel_valid,
    output logic                                        rel_ready,
    input  fl_pkg::egq_page_t                           rel_page,
    input  logic                [ fl_pkg::EgqRefsW-1:0] rel_count,
    // page allocations
    input  logic                                        alloc_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                           alloc_page,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::port_t                               alloc_port,
    // pages back to the free lists
    output logic                                        free_valid,
    output fl_pkg::egq_page_t                           free_page,
    output fl_pkg::fl_egq_occ_t                         occ
);

  import fl_pkg::*;

  localparam int WalkDepth = 8;
  localparam int DropDepth = 4;

  typedef struct packed {
    egq_page_t            page;
    logic [EgqPagesW-1:0] pages;
  } walk_t;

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

  logic                                    grant_rel;
  logic                                    grant_drop;
  logic                                    grant_walk;
  egq_page_t                               sel_page;
  logic      [ EgqRefsW-1:0]               sel_count;
  logic      [ EgqRefsW-1:0]               sel_left;
  logic                                    sel_free;
  logic                                    sel_valid;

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

  assign walker_page = walker_link_q ? link_rdata : walker_page_q;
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
  // Release port: sent records first, then dropped pages, then walks
  // ==========================================================================

  assign grant_rel  = rel_valid;
  assign grant_drop = !rel_valid && drop_out_valid;
  assign grant_walk = !rel_valid && !drop_out_valid && walker_active_q;
  assign rel_ready  = 1'b1;
  assign drop_pop   = grant_drop;

  always_comb begin
    sel_valid = grant_rel || grant_drop || grant_walk;
    sel_page  = grant_rel ? rel_page : grant_drop ? drop_out_page : walker_page;
    sel_count = grant_rel ? rel_count : EgqRefsW'(1);
    sel_left  = pending_q[PageIdxW'(sel_page)] - sel_count;
    sel_free  = grant_drop || ((grant_rel || grant_walk) && sel_left == '0);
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
      if (grant_rel || grant_walk) begin
        pending_q[PageIdxW'(sel_page)] <= sel_left;
      end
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
      .re   (sel_valid && sel_free),
      .raddr(PageIdxW'(sel_page)),
      .rdata(stage_port)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= sel_valid && sel_free;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid && sel_free) begin
      stage_page_q <= sel_page;
    end
  end

  assign free_valid = stage_valid_q;
  assign free_page  = stage_page_q;

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occ <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic up;
        logic down;
        up   = alloc_valid && (alloc_port == PortW'(p));
        down = stage_valid_q && (stage_port == PortW'(p));
        if (up && !down) begin
          occ.port_pages[p] <= occ.port_pages[p] + 1'b1;
        end else if (down && !up) begin
          occ.port_pages[p] <= occ.port_pages[p] - 1'b1;
        end
      end
      if (alloc_valid && !stage_valid_q) begin
        occ.total_pages <= occ.total_pages + 1'b1;
      end else if (stage_valid_q && !alloc_valid) begin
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
      init_valid && (grant_rel || grant_walk) |-> init_page != sel_page)
  else $error("page %0d counted and released in one cycle", init_page);

  a_release_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_rel || grant_walk) |-> pending_q[PageIdxW'(sel_page)] >= sel_count)
  else $error("page %0d released more often than referenced", sel_page);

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
