// ============================================================================
// credit_sva.sv : credit scheduler properties as concurrent assertions
// ============================================================================

module fl_credit_sva #(
    parameter int Window = 16,
    parameter int Cap = fl_pkg::GrantCells,
    parameter int PortCoverW = 16,
    parameter int CoverW = 13,
    parameter int RsvW = 6,
    parameter int OutW = 5,
    parameter int GrantW = 4
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input fl_pkg::fl_regs_t                                           regs,
    input logic                                                       d2_valid_q,
    input logic                [              OutW:0]                 out_new,
    input logic                                                       grant_commit,
    input logic                [              RsvW:0]                 reserve_now,
    input logic                [          GrantW-1:0]                 grant_cells,
    input fl_pkg::port_t                                              d2_port,
    input fl_pkg::fl_egq_occ_t                                        occ_q,
    input logic                [fl_pkg::NumPorts-1:0][PortCoverW-1:0] port_cover,
    input fl_pkg::port_t                                              w_port,
    input logic signed         [            CoverW:0]                 w_port_delta
);

  a_outstanding_cap :
  assert property (@(posedge clk) disable iff (!rst_n) d2_valid_q |-> int'(out_new) <= Cap)
  else $error("outstanding credit %0d above the cap", $sampled(out_new));

  a_grant_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> int'(reserve_now) + int'(grant_cells) <= Window)
  else $error("grant of %0d cells beyond the window", $sampled(grant_cells));

  // coverage of the port including the delta still in W
  a_grant_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_commit |-> int'(occ_q.port_pages[d2_port]) + int'(port_cover[d2_port])
                       + ((w_port == d2_port) ? int'(w_port_delta) : 0)
                       + int'(grant_cells) < int'(regs.egq_port_limit))
  else
    $error(
        "grant of %0d cells past the limit of port %0d", $sampled(grant_cells), $sampled(d2_port)
    );

  a_grant_size :
  assert property (@(posedge clk) disable iff (!rst_n) grant_commit |-> int'(grant_cells) <= Cap)
  else $error("grant of %0d cells above the cap", $sampled(grant_cells));

endmodule

bind fl_credit_decide fl_credit_sva #(
    .Window    (Window),
    .PortCoverW(PortCoverW),
    .CoverW    (CoverW),
    .RsvW      (RsvW),
    .OutW      (OutW),
    .GrantW    (GrantW)
) u_credit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .regs(regs),
    .d2_valid_q(d2_q.valid),
    .out_new(out_new),
    .grant_commit(grant_commit),
    .reserve_now(reserve_now),
    .grant_cells(grant_cells),
    .d2_port(d2_port),
    .occ_q(occ_q),
    .port_cover(port_cover),
    .w_port(w_port_q),
    .w_port_delta(w_port_delta_q)
);
