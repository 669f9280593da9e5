// ============================================================================
// fl_deq_slots.sv : service slots with their cell and metadata arbiters
// ============================================================================

module fl_deq_slots #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type meta_t = fl_pkg::fl_page_meta_t,
    parameter type rd_req_t = fl_pkg::fl_rd_req_t,
    parameter int MetaLatency = 2,
    localparam int Slots = fl_deq_pkg::SlotCount,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // allocation and ownership
    input  logic                      [Slots-1:0] alloc,
    input  fl_pkg::fl_voq_t                       alloc_voq,
    output logic                      [Slots-1:0] slot_busy,
    output logic                      [Slots-1:0] slot_owned,
    output fl_pkg::fl_voq_t           [Slots-1:0] slot_voq,
    input  logic                      [Cards-1:0] dest_ok,
    input  logic                                  waiting,
    // loads from the head table
    output logic                      [Slots-1:0] load_req,
    input  logic                      [Slots-1:0] load_grant,
    input  logic                      [Slots-1:0] load_valid,
    input  fl_deq_pkg::deq_head_t                 load_head,
    input  fl_deq_pkg::deq_tail_t                 load_tail,
    input  fl_pkg::page_t                         load_restart,
    input  logic                                  load_owed,
    // events for the held VOQs
    input  fl_deq_pkg::deq_cfwd_t                 cfwd,
    input  logic                      [Slots-1:0] grant_fwd,
    input  fl_pkg::count_t                        grant_granted,
    input  logic                                  grant_close,
    input  logic                      [Slots-1:0] seal_fwd,
    input  logic                                  seal_ok,
    input  fl_pkg::page_t                         seal_page,
    input  logic                                  clear_valid,
    input  fl_pkg::card_t                         clear_card,
    // page metadata
    output logic                                  meta_rd_valid,
    output fl_pkg::page_t                         meta_rd_page,
    input  meta_t                                 meta_rd_data,
    // cell decisions
    output logic                                  decide_valid,
    output fl_pkg::card_t                         decide_card,
    output logic                                  rd_req_valid,
    input  logic                                  rd_req_ready,
    output rd_req_t                               rd_req,
    // write-backs and status
    output logic                      [Slots-1:0] wb_req,
    output fl_deq_pkg::deq_head_t     [Slots-1:0] wb_head,
    output logic                      [Slots-1:0] wb_data,
    output logic                      [Slots-1:0] wb_ready,
    output logic                      [Slots-1:0] wb_credit,
    output logic                      [Slots-1:0] wb_owed,
    output logic                      [Slots-1:0] wb_park,
    output fl_pkg::page_t             [Slots-1:0] wb_park_page,
    input  logic                      [Slots-1:0] wb_grant,
    output logic                      [Slots-1:0] stat_req,
    output fl_deq_pkg::deq_stat_raw_t [Slots-1:0] stat_raw,
    input  logic                      [Slots-1:0] stat_grant
);

  logic          [Slots-1:0] slot_dest_ok;
  logic          [Slots-1:0] meta_req;
  fl_pkg::page_t [Slots-1:0] meta_page;
  logic          [Slots-1:0] meta_grant;
  logic          [Slots-1:0] meta_ret;
  logic          [Slots-1:0] send_req;
  rd_req_t       [Slots-1:0] send_cell;
  logic          [Slots-1:0] send_grant;

  // ==========================================================================
  // Slots
  // ==========================================================================

  // Each slot's destination state is registered, so the slot's send and read
  // requests start from a flop. A slot spends at least two cycles loading
  // after an allocation, so the flag is current by the time it is used.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_dest_ok <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        slot_dest_ok[s] <= dest_ok[slot_voq[s].dst[CardIdxW-1:0]];
      end
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    fl_deq_slot #(
        .CFG     (CFG),
        .meta_t  (meta_t),
        .rd_req_t(rd_req_t)
    ) u_slot (
        .clk          (clk),
        .rst_n        (rst_n),
        .alloc        (alloc[s]),
        .alloc_voq    (alloc_voq),
        .busy         (slot_busy[s]),
        .owned        (slot_owned[s]),
        .voq          (slot_voq[s]),
        .load_req     (load_req[s]),
        .load_grant   (load_grant[s]),
        .load_valid   (load_valid[s]),
        .load_head    (load_head),
        .load_tail    (load_tail),
        .load_restart (load_restart),
        .load_owed    (load_owed),
        .cfwd         (cfwd),
        .grant_fwd    (grant_fwd[s]),
        .grant_granted(grant_granted),
        .grant_close  (grant_close),
        .seal_fwd     (seal_fwd[s]),
        .seal_ok      (seal_ok),
        .seal_page    (seal_page),
        .clear_valid  (clear_valid),
        .clear_card   (clear_card),
        .dest_ok      (slot_dest_ok[s]),
        .waiting      (waiting),
        .meta_req     (meta_req[s]),
        .meta_page    (meta_page[s]),
        .meta_grant   (meta_grant[s]),
        .meta_ret     (meta_ret[s]),
        .meta_data    (meta_rd_data),
        .send_req     (send_req[s]),
        .send_cell    (send_cell[s]),
        .send_grant   (send_grant[s]),
        .wb_req       (wb_req[s]),
        .wb_head      (wb_head[s]),
        .wb_data      (wb_data[s]),
        .wb_ready     (wb_ready[s]),
        .wb_credit    (wb_credit[s]),
        .wb_owed      (wb_owed[s]),
        .wb_park      (wb_park[s]),
        .wb_park_page (wb_park_page[s]),
        .wb_grant     (wb_grant[s]),
        .stat_req     (stat_req[s]),
        .stat_raw     (stat_raw[s]),
        .stat_grant   (stat_grant[s])
    );
  end

  // ==========================================================================
  // Cell decisions and metadata reads, one each a cycle over the slots
  // ==========================================================================

  fl_deq_arb #(
      .rd_req_t   (rd_req_t),
      .MetaLatency(MetaLatency)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .send_req     (send_req),
      .send_cell    (send_cell),
      .send_grant   (send_grant),
      .decide_valid (decide_valid),
      .decide_card  (decide_card),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .meta_req     (meta_req),
      .meta_page    (meta_page),
      .meta_grant   (meta_grant),
      .meta_ret     (meta_ret),
      .meta_rd_valid(meta_rd_valid),
      .meta_rd_page (meta_rd_page)
  );

endmodule
