// ============================================================================
// fl_adm.sv : ingress buffer manager
// ============================================================================

module fl_adm #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rx_t = fl_pkg::fl_rx_beat_t,
    parameter type wr_req_t = fl_pkg::fl_wr_req_t,
    parameter type wr_rsp_t = fl_pkg::fl_wr_rsp_t,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter type meta_t = fl_pkg::fl_page_meta_t,
    parameter type seal_req_t = fl_pkg::fl_seal_req_t,
    parameter type seal_rsp_t = fl_pkg::fl_seal_rsp_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  fl_pkg::fl_regs_t           regs,
    input  logic                       rx_valid,
    output logic                       rx_ready,
    input  rx_t                        rx,
    output logic                 [1:0] wr_req_valid,
    input  logic                 [1:0] wr_req_ready,
    output wr_req_t              [1:0] wr_req,
    input  logic                 [1:0] wr_rsp_valid,
    output logic                 [1:0] wr_rsp_ready,
    input  wr_rsp_t              [1:0] wr_rsp,
    input  logic                       free_valid,
    output logic                       free_ready,
    input  fl_pkg::page_t              free_page,
    output logic                       commit_valid,
    output commit_t                    commit,
    input  logic                       meta_rd_valid,
    input  fl_pkg::page_t              meta_rd_page,
    output meta_t                      meta_rd_data,
    input  logic                       seal_req_valid,
    output logic                       seal_req_ready,
    input  seal_req_t                  seal_req,
    output logic                       seal_rsp_valid,
    output seal_rsp_t                  seal_rsp,
    output fl_pkg::fl_adm_stat_t       stat
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int QueueDepth = 8;
  localparam int QueueCountW = $clog2(QueueDepth + 1);

  // ==========================================================================
  // Input registers
  // ==========================================================================

  logic      beat_valid;
  logic      beat_ready;
  rx_t       beat;
  logic      seal_valid;
  logic      seal_ready;
  seal_req_t seal;

  fl_skid #(
      .T(rx_t)
  ) u_rx_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rx_valid),
      .in_ready (rx_ready),
      .in_data  (rx),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat)
  );

  fl_skid #(
      .T(seal_req_t)
  ) u_seal_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seal_req_valid),
      .in_ready (seal_req_ready),
      .in_data  (seal_req),
      .out_valid(seal_valid),
      .out_ready(seal_ready),
      .out_data (seal)
  );

  // ==========================================================================
  // Write responses
  // ==========================================================================

  logic        running_q;
  logic        err_room;
  logic        err_pending;
  logic  [1:0] rsp_fire;
  logic  [1:0] err_valid;
  page_t [1:0] err_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      wr_rsp_ready[p] = running_q && err_room;
      rsp_fire[p]     = wr_rsp_valid[p] && wr_rsp_ready[p];
      err_valid[p]    = rsp_fire[p] && wr_rsp[p].err;
      err_page[p]     = wr_rsp[p].page;
    end
  end

  // ==========================================================================
  // Units
  // ==========================================================================

  logic        [   Lanes-1:0]                  freed_rd_en;
  voq_idx_t    [   Lanes-1:0]                  freed_rd_voq;
  page_count_t [   Lanes-1:0]                  freed_rd_data;
  logic        [   Lanes-1:0]                  supply_valid;
  page_t       [   Lanes-1:0]                  supply_page;
  logic        [         1:0]                  supply_take;
  logic        [         2:0]                  event_space;
  logic        [   Lanes-1:0]                  event_valid;
  page_event_t [   Lanes-1:0]                  event_data;
  logic        [TagCount-1:0]                  event_tags;
  logic                                        page_freed;
  logic                                        class_freed_valid;
  class_t                                      class_freed;
  commit_tag_t                                 tag_next;
  logic        [CommitTagW:0]                  tags_free;
  voq_idx_t    [TagCount-1:0]                  tag_voq;
  logic        [TagCount-1:0]                  tag_held;
  logic        [   Lanes-1:0]                  tag_alloc;
  voq_idx_t    [   Lanes-1:0]                  tag_alloc_voq;
  logic        [   Lanes-1:0]                  beats_valid;
  commit_tag_t [   Lanes-1:0]                  beats_tag;
  logic        [   Lanes-1:0][            1:0] beats_count;
  logic        [   Lanes-1:0]                  end_valid;
  commit_tag_t [   Lanes-1:0]                  end_tag;
  commit_t     [   Lanes-1:0]                  end_info;
  lane_plan_t  [   Lanes-1:0]                  plan;
  logic        [         1:0][QueueCountW-1:0] queue_space;
  logic        [         1:0][            1:0] queue_pushes;

  fl_adm_tail #(
      .CFG        (CFG),
      .rx_t       (rx_t),
      .seal_req_t (seal_req_t),
      .commit_t   (commit_t),
      .QueueCountW(QueueCountW)
  ) u_tail (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs             (regs),
      .beat_valid       (beat_valid),
      .beat_ready       (beat_ready),
      .beat             (beat),
      .seal_valid       (seal_valid),
      .seal_ready       (seal_ready),
      .seal             (seal),
      .freed_rd_en      (freed_rd_en),
      .freed_rd_voq     (freed_rd_voq),
      .freed_rd_data    (freed_rd_data),
      .supply_valid     (supply_valid),
      .supply_page      (supply_page),
      .supply_take      (supply_take),
      .event_space      (event_space),
      .event_valid      (event_valid),
      .event_data       (event_data),
      .page_freed       (page_freed),
      .class_freed_valid(class_freed_valid),
      .class_freed      (class_freed),
      .tag_next         (tag_next),
      .tags_free        (tags_free),
      .tag_voq          (tag_voq),
      .tag_held         (tag_held),
      .tag_alloc        (tag_alloc),
      .tag_alloc_voq    (tag_alloc_voq),
      .beats_valid      (beats_valid),
      .beats_tag        (beats_tag),
      .beats_count      (beats_count),
      .end_valid        (end_valid),
      .end_tag          (end_tag),
      .end_info         (end_info),
      .plan             (plan),
      .queue_space      (queue_space),
      .queue_pushes     (queue_pushes),
      .stat             (stat)
  );

  fl_adm_write #(
      .CFG       (CFG),
      .wr_req_t  (wr_req_t),
      .QueueDepth(QueueDepth)
  ) u_write (
      .clk         (clk),
      .rst_n       (rst_n),
      .plan        (plan),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .queue_space (queue_space),
      .queue_pushes(queue_pushes)
  );

  fl_adm_pages #(
      .CFG       (CFG),
      .meta_t    (meta_t),
      .seal_rsp_t(seal_rsp_t)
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
      .event_valid      (event_valid),
      .event_data       (event_data),
      .event_tags       (event_tags),
      .err_valid        (err_valid),
      .err_page         (err_page),
      .err_room         (err_room),
      .err_pending      (err_pending),
      .page_freed       (page_freed),
      .class_freed_valid(class_freed_valid),
      .class_freed      (class_freed),
      .freed_rd_en      (freed_rd_en),
      .freed_rd_voq     (freed_rd_voq),
      .freed_rd_data    (freed_rd_data),
      .meta_rd_valid    (meta_rd_valid),
      .meta_rd_page     (meta_rd_page),
      .meta_rd_data     (meta_rd_data),
      .seal_rsp_valid   (seal_rsp_valid),
      .seal_rsp         (seal_rsp)
  );

  fl_adm_commit #(
      .CFG     (CFG),
      .commit_t(commit_t),
      .wr_rsp_t(wr_rsp_t)
  ) u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_alloc    (tag_alloc),
      .tag_alloc_voq(tag_alloc_voq),
      .tag_next     (tag_next),
      .tags_free    (tags_free),
      .tag_voq      (tag_voq),
      .tag_held     (tag_held),
      .beats_valid  (beats_valid),
      .beats_tag    (beats_tag),
      .beats_count  (beats_count),
      .end_valid    (end_valid),
      .end_tag      (end_tag),
      .end_info     (end_info),
      .rsp_fire     (rsp_fire),
      .rsp          (wr_rsp),
      .event_tags   (event_tags),
      .err_pending  (err_pending),
      .commit_valid (commit_valid),
      .commit       (commit)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rx_valid && !rx_ready |=> rx_valid && $stable(
      rx
  ))
  else $error("rx beat changed before it was taken");

  a_seal_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      seal_req_valid && !seal_req_ready |=> seal_req_valid && $stable(
      seal_req
  ))
  else $error("seal request changed before it was taken");

  for (genvar p = 0; p < 2; p++) begin : g_port
    a_rsp_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_rsp_valid[p] |-> wr_rsp[p].page[0] == 1'(p))
    else $error("write response on the wrong port");
  end

  // Every page handed out by the counter is in the pool, in the FIFO or in use
  a_pages_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(u_pages.counter_q) == int'(u_tail.pages_in_use) + int'(u_pages.fifo_count) +
      int'(u_pages.pool_count))
  else $error("pages lost or duplicated");
`endif

endmodule
