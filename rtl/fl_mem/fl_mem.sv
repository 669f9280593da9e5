// ============================================================================
// fl_mem.sv : external memory ports, writes and reordered reads
// ============================================================================

module fl_mem #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type wr_req_t = fl_pkg::fl_wr_req_t,
    parameter type wr_rsp_t = fl_pkg::fl_wr_rsp_t,
    parameter type rd_req_t = fl_pkg::fl_rd_req_t,
    parameter type dcell_t = fl_pkg::fl_dcell_t
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                 [1:0]         wr_req_valid,
    output logic                 [1:0]         wr_req_ready,
    input  wr_req_t              [1:0]         wr_req,
    output logic                 [1:0]         wr_rsp_valid,
    input  logic                 [1:0]         wr_rsp_ready,
    output wr_rsp_t              [1:0]         wr_rsp,
    input  logic                               rd_req_valid,
    output logic                               rd_req_ready,
    input  rd_req_t                            rd_req,
    output logic                               dcell_valid,
    input  logic                               dcell_ready,
    output dcell_t                             dcell,
    output logic                               free_valid,
    input  logic                               free_ready,
    output fl_pkg::page_t                      free_page,
    output logic                 [1:0]         mem_awvalid,
    input  logic                 [1:0]         mem_awready,
    output logic                 [1:0][   6:0] mem_awid,
    output logic                 [1:0][  31:0] mem_awaddr,
    output logic                 [1:0][   7:0] mem_awlen,
    output logic                 [1:0][   2:0] mem_awsize,
    output logic                 [1:0][   1:0] mem_awburst,
    output logic                 [1:0]         mem_wvalid,
    input  logic                 [1:0]         mem_wready,
    output logic                 [1:0][1023:0] mem_wdata,
    output logic                 [1:0][ 127:0] mem_wstrb,
    output logic                 [1:0]         mem_wlast,
    input  logic                 [1:0]         mem_bvalid,
    output logic                 [1:0]         mem_bready,
    input  logic                 [1:0][   6:0] mem_bid,
    input  logic                 [1:0][   1:0] mem_bresp,
    output logic                 [1:0]         mem_arvalid,
    input  logic                 [1:0]         mem_arready,
    output logic                 [1:0][   6:0] mem_arid,
    output logic                 [1:0][  31:0] mem_araddr,
    output logic                 [1:0][   7:0] mem_arlen,
    output logic                 [1:0][   2:0] mem_arsize,
    output logic                 [1:0][   1:0] mem_arburst,
    input  logic                 [1:0]         mem_rvalid,
    output logic                 [1:0]         mem_rready,
    input  logic                 [1:0][   6:0] mem_rid,
    input  logic                 [1:0][1023:0] mem_rdata,
    input  logic                 [1:0][   1:0] mem_rresp,
    input  logic                 [1:0]         mem_rlast,
    output fl_pkg::fl_mem_stat_t               stat
);

  localparam int Ports = 2;
  localparam int ErrCountW = 8;

  logic [Ports-1:0] wr_err;
  logic             rd_err;

  // ==========================================================================
  // Write channels, one per port
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_wr
    fl_mem_wr #(
        .CFG     (CFG),
        .wr_req_t(wr_req_t),
        .wr_rsp_t(wr_rsp_t)
    ) u_wr (
        .clk      (clk),
        .rst_n    (rst_n),
        .req_valid(wr_req_valid[p]),
        .req_ready(wr_req_ready[p]),
        .req      (wr_req[p]),
        .rsp_valid(wr_rsp_valid[p]),
        .rsp_ready(wr_rsp_ready[p]),
        .rsp      (wr_rsp[p]),
        .awvalid  (mem_awvalid[p]),
        .awready  (mem_awready[p]),
        .awid     (mem_awid[p]),
        .awaddr   (mem_awaddr[p]),
        .awlen    (mem_awlen[p]),
        .awsize   (mem_awsize[p]),
        .awburst  (mem_awburst[p]),
        .wvalid   (mem_wvalid[p]),
        .wready   (mem_wready[p]),
        .wdata    (mem_wdata[p]),
        .wstrb    (mem_wstrb[p]),
        .wlast    (mem_wlast[p]),
        .bvalid   (mem_bvalid[p]),
        .bready   (mem_bready[p]),
        .bid      (mem_bid[p]),
        .bresp    (mem_bresp[p]),
        .err      (wr_err[p])
    );
  end

  // ==========================================================================
  // Reads and reorder
  // ==========================================================================

  fl_mem_rd #(
      .CFG     (CFG),
      .rd_req_t(rd_req_t),
      .dcell_t (dcell_t)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .dcell_valid (dcell_valid),
      .dcell_ready (dcell_ready),
      .dcell       (dcell),
      .free_valid  (free_valid),
      .free_ready  (free_ready),
      .free_page   (free_page),
      .arvalid     (mem_arvalid),
      .arready     (mem_arready),
      .arid        (mem_arid),
      .araddr      (mem_araddr),
      .arlen       (mem_arlen),
      .arsize      (mem_arsize),
      .arburst     (mem_arburst),
      .rvalid      (mem_rvalid),
      .rready      (mem_rready),
      .rid         (mem_rid),
      .rdata       (mem_rdata),
      .rresp       (mem_rresp),
      .rlast       (mem_rlast),
      .rd_err      (rd_err)
  );

  // ==========================================================================
  // Error pulses
  // ==========================================================================

  // Both ports can report a write error in one cycle, so errors are counted
  // here and passed on one a cycle. The count saturates rather than wraps.
  logic [ErrCountW-1:0] wr_err_count_q;
  logic [ErrCountW+1:0] wr_err_sum;

  assign wr_err_sum = (ErrCountW + 2)'(wr_err_count_q) + (ErrCountW + 2)'(wr_err[0]) +
                      (ErrCountW + 2)'(wr_err[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_count_q <= '0;
      stat.wr_err    <= 1'b0;
      stat.rd_err    <= 1'b0;
    end else begin
      stat.wr_err <= wr_err_sum != '0;
      stat.rd_err <= rd_err;
      if (wr_err_sum == '0) begin
        wr_err_count_q <= '0;
      end else if (wr_err_sum - 1'b1 > (ErrCountW + 2)'({ErrCountW{1'b1}})) begin
        wr_err_count_q <= '1;
      end else begin
        wr_err_count_q <= ErrCountW'(wr_err_sum - 1'b1);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> &mem_rready)
  else $error("read data not ready out of reset");

  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    a_wr_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_req_valid[p] |-> wr_req[p].page[0] == 1'(p))
    else $error("write request on port %0d for a page of the other port", p);

    a_wr_rsp_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_rsp_valid[p] && !wr_rsp_ready[p] |=> wr_rsp_valid[p] && $stable(
        wr_rsp[p]
    ))
    else $error("write response changed before it was taken on port %0d", p);
  end
`endif

endmodule
