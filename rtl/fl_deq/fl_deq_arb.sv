// ============================================================================
// fl_deq_arb.sv : cell decisions and metadata reads over the slots
// ============================================================================

module fl_deq_arb #(
    parameter type rd_req_t = fl_pkg::fl_rd_req_t,
    parameter int MetaLatency = 2,
    localparam int Slots = fl_deq_pkg::SlotCount,
    localparam int SlotW = fl_deq_pkg::SlotW
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // cell decisions
    input  logic          [Slots-1:0] send_req,
    input  rd_req_t       [Slots-1:0] send_cell,
    output logic          [Slots-1:0] send_grant,
    output logic                      decide_valid,
    output fl_pkg::card_t             decide_card,
    output logic                      rd_req_valid,
    input  logic                      rd_req_ready,
    output rd_req_t                   rd_req,
    // metadata reads
    input  logic          [Slots-1:0] meta_req,
    input  fl_pkg::page_t [Slots-1:0] meta_page,
    output logic          [Slots-1:0] meta_grant,
    output logic          [Slots-1:0] meta_ret,
    output logic                      meta_rd_valid,
    output fl_pkg::page_t             meta_rd_page
);

  // ==========================================================================
  // Cell decisions, one a cycle, round robin
  // ==========================================================================

  logic [SlotW-1:0] send_turn_q;
  logic [SlotW-1:0] send_pick;
  logic             send_any;
  logic             rd_in_ready;

  always_comb begin
    send_any  = 1'b0;
    send_pick = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (send_req[send_turn_q+SlotW'(k)]) begin
        send_any  = 1'b1;
        send_pick = send_turn_q + SlotW'(k);
      end
    end
    send_grant = '0;
    send_grant[send_pick] = send_any && rd_in_ready;
  end

  assign decide_valid = send_any && rd_in_ready;
  assign decide_card  = send_cell[send_pick].voq.dst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_turn_q <= '0;
    end else if (decide_valid) begin
      send_turn_q <= send_pick + 1'b1;
    end
  end

  fl_skid #(
      .T(rd_req_t)
  ) u_rd_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (decide_valid),
      .in_ready (rd_in_ready),
      .in_data  (send_cell[send_pick]),
      .out_valid(rd_req_valid),
      .out_ready(rd_req_ready),
      .out_data (rd_req)
  );

  // ==========================================================================
  // Metadata reads, one a cycle, round robin
  // ==========================================================================

  logic [      SlotW-1:0] meta_turn_q;
  logic [      SlotW-1:0] meta_pick;
  logic                   meta_any;
  logic [MetaLatency-1:0] ret_valid_q;
  logic [      SlotW-1:0] ret_slot_q  [MetaLatency];

  always_comb begin
    meta_any  = 1'b0;
    meta_pick = '0;
    for (int k = Slots - 1; k >= 0; k--) begin
      if (meta_req[meta_turn_q+SlotW'(k)]) begin
        meta_any  = 1'b1;
        meta_pick = meta_turn_q + SlotW'(k);
      end
    end
    meta_grant = '0;
    meta_grant[meta_pick] = meta_any;
    meta_ret = '0;
    meta_ret[ret_slot_q[MetaLatency-1]] = ret_valid_q[MetaLatency-1];
  end

  assign meta_rd_valid = meta_any;
  assign meta_rd_page  = meta_page[meta_pick];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_turn_q <= '0;
      ret_valid_q <= '0;
    end else begin
      if (meta_any) begin
        meta_turn_q <= meta_pick + 1'b1;
      end
      ret_valid_q <= MetaLatency'({ret_valid_q, meta_any});
    end
  end

  always_ff @(posedge clk) begin
    ret_slot_q[0] <= meta_pick;
    for (int i = 1; i < MetaLatency; i++) begin
      ret_slot_q[i] <= ret_slot_q[i-1];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_send :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(send_grant))
  else $error("two slots granted one cell decision");

  a_one_meta :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(meta_grant))
  else $error("two slots granted one metadata read");
`endif

endmodule
