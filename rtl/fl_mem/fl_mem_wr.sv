// ============================================================================
// fl_mem_wr.sv : AXI4 write channel of one memory port
// ============================================================================

module fl_mem_wr #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type wr_req_t = fl_pkg::fl_wr_req_t,
    parameter type wr_rsp_t = fl_pkg::fl_wr_rsp_t,
    parameter int PendDepth = CFG.reads_per_port,
    parameter int QueueDepth = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           req_valid,
    output logic                           req_ready,
    input  wr_req_t                        req,
    output logic                           rsp_valid,
    input  logic                           rsp_ready,
    output wr_rsp_t                        rsp,
    output logic                           awvalid,
    input  logic                           awready,
    output logic    [  fl_pkg::AxiIdW-1:0] awid,
    output logic    [fl_pkg::AxiAddrW-1:0] awaddr,
    output logic    [                 7:0] awlen,
    output logic    [                 2:0] awsize,
    output logic    [                 1:0] awburst,
    output logic                           wvalid,
    input  logic                           wready,
    output logic    [ fl_pkg::MemBits-1:0] wdata,
    output logic    [fl_pkg::MemBytes-1:0] wstrb,
    output logic                           wlast,
    input  logic                           bvalid,
    output logic                           bready,
    input  logic    [  fl_pkg::AxiIdW-1:0] bid,
    input  logic    [                 1:0] bresp,
    output logic                           err
);

  localparam int BeatOffsetBits = $clog2(fl_pkg::MemBytes);
  localparam logic [2:0] SizeBeat = 3'(BeatOffsetBits);
  localparam logic [1:0] BurstIncr = 2'd1;

  typedef struct packed {
    logic [fl_pkg::AxiAddrW-1:0] addr;
    logic                        two_beats;
  } aw_t;

  typedef struct packed {
    logic [fl_pkg::MemBits-1:0]  data;
    logic [fl_pkg::MemBytes-1:0] strb;
    logic                        last;
  } w_t;

  typedef struct packed {
    fl_pkg::commit_tag_t tag;
    fl_pkg::page_t       page;
  } pend_t;

  logic  in_burst_q;
  logic  accept;
  logic  first_beat;
  logic  aw_in_ready;
  logic  w_in_ready;
  logic  pend_in_ready;
  aw_t   aw_in;
  aw_t   aw_out;
  w_t    w_in;
  w_t    w_out;
  pend_t pend_in;
  pend_t pend_out;
  logic  pend_valid;
  logic  b_take;
  logic  bresp_err;
  logic  rsp_in_ready;
  wr_rsp_t rsp_in;
  logic  pend_push_q;
  pend_t pend_in_q;
  logic  pend_room;
  logic  [$clog2(PendDepth+1)-1:0] pend_count;

  // ==========================================================================
  // Request intake
  // ==========================================================================

  assign req_ready  = aw_in_ready && w_in_ready && pend_room;
  assign accept     = req_valid && req_ready;
  assign first_beat = !in_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_burst_q <= 1'b0;
    end else if (accept) begin
      in_burst_q <= !req.last;
    end
  end

  assign aw_in.addr      = fl_pkg::AxiAddrW'({req.page, req.half, {BeatOffsetBits{1'b0}}});
  assign aw_in.two_beats = !req.last;
  assign w_in.data       = req.data;
  assign w_in.strb       = req.strb;
  assign w_in.last       = req.last;
  assign pend_in.tag     = req.tag;
  assign pend_in.page    = req.page;

  // ==========================================================================
  // Address, data and pending-response queues
  // ==========================================================================

  fl_fifo #(
      .T    (aw_t),
      .Depth(QueueDepth)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept && first_beat),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(awvalid),
      .out_ready(awready),
      .out_data (aw_out),
      .count    ()
  );

  fl_fifo #(
      .T    (w_t),
      .Depth(QueueDepth)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (accept),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(wvalid),
      .out_ready(wready),
      .out_data (w_out),
      .count    ()
  );

  // The burst enters the response queue a cycle after it is taken, to keep
  // the request input off the queue count. The request is taken only while
  // the queue has room for it beside the burst in that register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_push_q <= 1'b0;
    end else begin
      pend_push_q <= accept && first_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (accept && first_beat) begin
      pend_in_q <= pend_in;
    end
  end

  assign pend_room = (int'(pend_count) + int'(pend_push_q)) < PendDepth;

  fl_fifo #(
      .T    (pend_t),
      .Depth(PendDepth)
  ) u_pend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pend_push_q),
      .in_ready (pend_in_ready),
      .in_data  (pend_in_q),
      .out_valid(pend_valid),
      .out_ready(b_take),
      .out_data (pend_out),
      .count    (pend_count)
  );

  assign awid        = '0;
  assign awaddr      = aw_out.addr;
  assign awlen       = {7'd0, aw_out.two_beats};
  assign awsize      = SizeBeat;
  assign awburst     = BurstIncr;
  assign wdata       = w_out.data;
  assign wstrb       = w_out.strb;
  assign wlast       = w_out.last;

  // ==========================================================================
  // Write responses, in order behind ID 0
  // ==========================================================================

  // The response queue sits on a RAM and shows a new burst a few cycles after
  // it is pushed, so a fast memory's response waits for it here
  assign bready      = rsp_in_ready && pend_valid;
  assign b_take      = bvalid && bready;
  assign bresp_err   = bresp == 2'b10 || bresp == 2'b11;
  assign rsp_in.tag  = pend_out.tag;
  assign rsp_in.page = pend_out.page;
  assign rsp_in.err  = bresp_err;
  assign err         = b_take && bresp_err;

  fl_skid #(
      .T(wr_rsp_t)
  ) u_rsp_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bvalid && pend_valid),
      .in_ready (rsp_in_ready),
      .in_data  (rsp_in),
      .out_valid(rsp_valid),
      .out_ready(rsp_ready),
      .out_data (rsp)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ))
  else $error("write request dropped or changed before it was taken");

  a_pend_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n) pend_push_q |-> pend_in_ready)
  else $error("response queue full at a burst push");

  a_burst_in_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && first_beat && !req.last |-> !req.half)
  else $error("two-beat burst starting in the upper half of a page");

  fl_pkg::page_t burst_page_q;

  always_ff @(posedge clk) begin
    if (accept && first_beat) begin
      burst_page_q <= req.page;
    end
  end

  a_burst_same_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && !first_beat |-> req.half && req.last && req.page == burst_page_q)
  else $error("second beat of a burst is not the upper half of the same page");

  // Bursts whose address was taken and whose response has not come back
  logic [$clog2(PendDepth+1):0] bursts_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bursts_open_q <= '0;
    end else begin
      bursts_open_q <= bursts_open_q + (awvalid && awready) - b_take;
    end
  end

  a_b_has_burst :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bursts_open_q != '0)
  else $error("write response with no burst outstanding");

  a_b_has_pending :
  assert property (@(posedge clk) disable iff (!rst_n) b_take |-> pend_valid)
  else $error("write response taken with no pending burst");

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ) && $stable(
      bid
  ))
  else $error("write response changed before it was taken");

  a_b_id_zero :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bid == '0)
  else $error("write response with a nonzero ID");

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ))
  else $error("write address changed before it was taken");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ))
  else $error("write data changed before it was taken");
`endif

endmodule
