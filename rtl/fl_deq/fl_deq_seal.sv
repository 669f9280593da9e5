// ============================================================================
// fl_deq_seal.sv : seal timers for partial tail pages
// ============================================================================

module fl_deq_seal #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type seal_req_t = fl_pkg::fl_seal_req_t,
    parameter type seal_rsp_t = fl_pkg::fl_seal_rsp_t,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Voqs = Cards << PcW,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic            [15:0] seal_wait,
    // parked VOQs waiting for their seal
    input  logic                   park_valid,
    output logic                   park_room,
    input  fl_pkg::fl_voq_t        park_voq,
    input  fl_pkg::page_t          park_page,
    output fl_pkg::fl_voq_t        check_voq,
    input  logic                   check_parked,
    // toward fl_adm
    output logic                   seal_req_valid,
    input  logic                   seal_req_ready,
    output seal_req_t              seal_req,
    input  logic                   seal_rsp_valid,
    input  seal_rsp_t              seal_rsp,
    // answers into the head table
    output logic                   op_valid,
    input  logic                   op_grant,
    output seal_rsp_t              op_rsp
);

  localparam int TimerDepth = 64;
  localparam int Outstanding = 8;
  localparam int OutW = $clog2(Outstanding + 1);

  // Stamps carry one bit more than SEAL_WAIT, because the due check compares
  // in serial-number order and a 16-bit stamp took every wait over 32,767
  // cycles as already due
  localparam int StampW = $bits(seal_wait) + 1;

  typedef struct packed {
    fl_pkg::fl_voq_t voq;
    fl_pkg::page_t page;
    logic [StampW-1:0] due;
  } timer_t;

  logic      [StampW-1:0] now_q;
  timer_t                 timer_in;
  timer_t                 timer_head;
  logic                   timer_valid;
  logic                   timer_pop;
  logic                   due;
  logic                   req_in_ready;
  logic                   issue;
  logic      [  OutW-1:0] outstanding_q;
  logic                   rsp_in_ready;
  seal_req_t              req_in;
  logic      [StampW-1:0] wait_left;

  // ==========================================================================
  // Timers, in the order they were started
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign timer_in.voq  = park_voq;
  assign timer_in.page = park_page;
  assign timer_in.due  = now_q + StampW'(seal_wait);

  fl_fifo #(
      .T    (timer_t),
      .Depth(TimerDepth)
  ) u_timers (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (park_valid),
      .in_ready (park_room),
      .in_data  (timer_in),
      .out_valid(timer_valid),
      .out_ready(timer_pop),
      .out_data (timer_head),
      .count    ()
  );

  // Due once now has reached the stamp in serial-number order. The due check
  // is formed a cycle ahead and the parked flag two cycles ahead, from a
  // registered copy of the head, so a new head waits two cycles before it
  // can issue. The flag lookup then stays off the request path.
  logic            due_q;
  logic            parked_q;
  fl_pkg::fl_voq_t check_voq_q;

  assign wait_left = timer_head.due - now_q - StampW'(1);
  assign due       = due_q;
  assign check_voq = check_voq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q    <= 1'b0;
      parked_q <= 1'b0;
    end else begin
      due_q    <= (wait_left == '0) || wait_left[StampW-1];
      parked_q <= check_parked;
    end
  end

  always_ff @(posedge clk) begin
    check_voq_q <= timer_head.voq;
  end

  // ==========================================================================
  // Page each VOQ was last parked on
  // ==========================================================================

  // A timer left behind by an earlier park names a page that is no longer the
  // one waiting, and is dropped here rather than sent to fl_adm to be refused.
  logic          [VoqIdxW-1:0] park_index;
  logic          [VoqIdxW-1:0] head_index;
  fl_pkg::page_t               parked_page;
  logic                        head_read_q;
  logic                        current;

  assign park_index = {park_voq.dst[CardIdxW-1:0], park_voq.port, park_voq.cls};
  assign head_index = {timer_head.voq.dst[CardIdxW-1:0], timer_head.voq.port, timer_head.voq.cls};

  fl_ram_1r1w #(
      .Depth(Voqs),
      .Width(fl_pkg::PageW)
  ) u_parked (
      .clk  (clk),
      .we   (park_valid),
      .waddr(park_index),
      .wdata(park_page),
      .re   (timer_valid),
      .raddr(head_index),
      .rdata(parked_page)
  );

  // The page lookup is a cycle behind and the parked flag two
  logic head_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
      head_read_q <= 1'b0;
    end else begin
      head_seen_q <= timer_valid && !timer_pop;
      head_read_q <= head_seen_q && timer_valid && !timer_pop;
    end
  end

  assign current = parked_q && parked_page == timer_head.page;
  assign issue     = timer_valid && head_read_q && due && current && req_in_ready &&
                     (outstanding_q < OutW'(Outstanding));
  assign timer_pop = timer_valid && head_read_q && due && (!current || issue);

  // ==========================================================================
  // Requests and responses
  // ==========================================================================

  assign req_in.voq = timer_head.voq;
  assign req_in.page = timer_head.page;

  fl_skid #(
      .T(seal_req_t)
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(seal_req_valid),
      .out_ready(seal_req_ready),
      .out_data (seal_req)
  );

  fl_fifo #(
      .T    (seal_rsp_t),
      .Depth(Outstanding)
  ) u_rsp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seal_rsp_valid),
      .in_ready (rsp_in_ready),
      .in_data  (seal_rsp),
      .out_valid(op_valid),
      .out_ready(op_grant),
      .out_data (op_rsp),
      .count    ()
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else if (issue != (op_valid && op_grant)) begin
      outstanding_q <= issue ? outstanding_q + 1'b1 : outstanding_q - 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n) seal_rsp_valid |-> rsp_in_ready)
  else $error("seal response with no request outstanding");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q <= OutW'(Outstanding))
  else $error("too many seals outstanding");

  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_valid |-> park_room)
  else $error("park without timer room");
`endif

endmodule
