// ============================================================================
// fl_free_list_formal.sv : proof harness for the buffer free list
// ============================================================================

module fl_free_list_formal (
    input logic                clk,
    input logic                rst_n,
    input logic                free_valid,
    input fl_pkg::page_t       free_page,
    input logic          [1:0] supply_take,
    input logic          [1:0] err_valid,
    input fl_pkg::page_t [1:0] err_page,
    input logic                meta_rd_valid,
    input fl_pkg::page_t       meta_rd_page
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int Pages = 4;
  localparam int Voqs = 2;

  localparam fl_cfg_t Cfg = '{
      cards: 1,
      ports: 1,
      classes: 8,
      links: 8,
      voqs: Voqs,
      ext_pages: Pages,
      egq_pages: 8,
      egq_banks: 1,
      reseq_window: 16,
      reads_per_port: 4,
      credit_cells: 8,
      min_packet: 64,
      max_packet: 9216
  };

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                                free_ready;
  logic          [          Lanes-1:0] supply_valid;
  page_t         [          Lanes-1:0] supply_page;
  logic          [                2:0] event_space;
  logic          [       TagCount-1:0] event_tags;
  logic                                err_room;
  logic                                err_pending;
  logic                                page_freed;
  logic                                class_freed_valid;
  class_t                              class_freed;
  page_count_t   [          Lanes-1:0] freed_rd_data;
  fl_page_meta_t                       meta_rd_data;
  logic                                seal_rsp_valid;
  fl_seal_rsp_t                        seal_rsp;
  logic          [$clog2(Pages+1)-1:0] fifo_count;

  fl_adm_pages #(
      .CFG(Cfg)
  ) u_pages (
      .clk              (clk),
      .rst_n            (rst_n),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_page        (free_page),
      .supply_valid     (supply_valid),
      .supply_page      (supply_page),
      .supply_take      (supply_take),
      .event_space      (event_space),
      .event_valid      ('0),
      .event_data       ('0),
      .event_tags       (event_tags),
      .err_valid        (err_valid),
      .err_page         (err_page),
      .err_room         (err_room),
      .err_pending      (err_pending),
      .page_freed       (page_freed),
      .class_freed_valid(class_freed_valid),
      .class_freed      (class_freed),
      .freed_rd_en      ('0),
      .freed_rd_voq     ('0),
      .freed_rd_data    (freed_rd_data),
      .meta_rd_valid    (meta_rd_valid),
      .meta_rd_page     (meta_rd_page),
      .meta_rd_data     (meta_rd_data),
      .seal_rsp_valid   (seal_rsp_valid),
      .seal_rsp         (seal_rsp)
  );

  assign fifo_count = u_pages.fifo_count;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================

  logic start_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
  end

  assume property (@(posedge clk) start_q == !rst_n);

  // ==========================================================================
  // Pages held by the writers
  // ==========================================================================

  logic [Pages-1:0] held_q;
  logic [Pages-1:0] taken;
  logic [Pages-1:0] returned;
  logic             take_first;
  logic             take_second;
  logic             free_push;

  assign take_first  = supply_take != 2'd0;
  assign take_second = supply_take == 2'd2;
  assign free_push   = free_valid && free_ready;

  always_comb begin
    taken    = '0;
    returned = '0;
    if (take_first) begin
      taken[supply_page[0][1:0]] = 1'b1;
    end
    if (take_second) begin
      taken[supply_page[1][1:0]] = 1'b1;
    end
    if (free_push) begin
      returned[free_page[1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q & ~returned) | taken;
    end
  end

  // ==========================================================================
  // Inputs
  // ==========================================================================

  logic  free_wait_q;
  page_t free_page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_wait_q <= 1'b0;
    end else begin
      free_wait_q <= free_valid && !free_ready;
    end
  end

  always_ff @(posedge clk) begin
    free_page_q <= free_page;
  end

  // Only a held page comes back, and a waiting return holds its page
  assume property (@(posedge clk) !free_valid || (int'(free_page) < Pages && held_q[free_page[1:0]]));
  assume property (@(posedge clk) !free_wait_q || (free_valid && free_page == free_page_q));

  assume property (@(posedge clk)
      int'(supply_take) <= int'(supply_valid[0]) + int'(supply_valid[1]));

  assume property (@(posedge clk) !(err_valid[0] || err_valid[1]) || err_room);
  assume property (@(posedge clk) int'(meta_rd_page) < Pages);

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [$clog2(Pages+1)-1:0] held_count;
  int                         pool_count;
  int                         fresh_count;

  always_comb begin
    held_count = '0;
    for (int p = 0; p < Pages; p++) begin
      held_count = held_count + ($clog2(Pages + 1))'(held_q[p]);
    end
  end

  // The pool holds one page more than the two on offer
  assign pool_count  = int'(u_pages.pool_count);
  assign fresh_count = Pages - int'(u_pages.counter_q);

  // no page handed out twice
  a_take_first_free :
  assert property (@(posedge clk) !rst_n || !take_first || !held_q[supply_page[0][1:0]]);
  a_take_second_free :
  assert property (@(posedge clk) !rst_n || !take_second || !held_q[supply_page[1][1:0]]);
  a_take_pair_distinct :
  assert property (@(posedge clk) !rst_n || !take_second || supply_page[0] != supply_page[1]);
  a_supply_in_range :
  assert property (@(posedge clk) !rst_n || !supply_valid[0] || int'(supply_page[0]) < Pages);

  // pages conserved, none lost
  a_pages_conserved :
  assert property (@(posedge clk)
      !rst_n || int'(held_count) + pool_count + int'(fifo_count) + fresh_count == Pages);

  // reachability of the checked events
  c_take_pair :
  cover property (@(posedge clk) rst_n && take_second);
  c_return_then_reuse :
  cover property (@(posedge clk) rst_n && free_push && u_pages.counter_q == Pages);

endmodule
