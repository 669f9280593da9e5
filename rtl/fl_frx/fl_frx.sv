// =============================================================================
// fl_frx.sv  Fabric receive: links, merge and cell routing
// =============================================================================

module fl_frx #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rcell_t = fl_pkg::fl_rcell_t,
    parameter type grant_t = fl_pkg::fl_grant_t,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type restart_t = fl_pkg::fl_restart_t,
    parameter type seqinfo_t = fl_pkg::fl_seqinfo_t,
    parameter type reach_t = fl_pkg::fl_reach_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  fl_pkg::card_t                     card_id,
    input  logic                 [7:0]        link_up,
    input  logic                 [7:0]        link_rx_valid,
    output logic                 [7:0]        link_rx_ready,
    input  logic                 [7:0][255:0] link_rx_data,
    output logic                 [7:0]        link_fc,
    output logic                              reach_valid,
    output reach_t                            reach,
    output logic                              grant_valid,
    input  logic                              grant_ready,
    output grant_t                            grant,
    output logic                              status_valid,
    input  logic                              status_ready,
    output status_t                           status,
    output logic                              restart_valid,
    input  logic                              restart_ready,
    output restart_t                          restart,
    output logic                              seqinfo_valid,
    input  logic                              seqinfo_ready,
    output seqinfo_t                          seqinfo,
    output logic                              rcell_valid,
    input  logic                              rcell_ready,
    output rcell_t                            rcell,
    output fl_pkg::fl_frx_stat_t              stat
);

  import fl_pkg::*;

  localparam int LinkDepth = 2;

  typedef struct packed {
    logic [PayloadBits-1:0] payload;
    fl_hdr_t                hdr;
  } link_cell_t;

  // ===========================================================================
  // Links
  // ===========================================================================

  logic                      rx_ready_q;
  logic       [NumLinks-1:0] cell_valid;
  logic       [NumLinks-1:0] cell_pop;
  link_cell_t [NumLinks-1:0] link_cell;
  logic       [NumLinks-1:0] crc_drop;
  logic       [NumLinks-1:0] sync_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ready_q <= 1'b0;
    end else begin
      rx_ready_q <= 1'b1;
    end
  end

  assign link_rx_ready = {NumLinks{rx_ready_q}};

  for (genvar l = 0; l < NumLinks; l++) begin : g_link
    fl_frx_link #(
        .CFG   (CFG),
        .cell_t(link_cell_t),
        .Depth (LinkDepth)
    ) u_link (
        .clk      (clk),
        .rst_n    (rst_n),
        .card_id  (card_id),
        .link_up  (link_up[l]),
        .rx_valid (link_rx_valid[l] && rx_ready_q),
        .rx_data  (link_rx_data[l]),
        .link_fc  (link_fc[l]),
        .out_valid(cell_valid[l]),
        .out_ready(cell_pop[l]),
        .out_cell (link_cell[l]),
        .crc_drop (crc_drop[l]),
        .sync_lost(sync_lost[l])
    );
  end

  // ===========================================================================
  // Merge, one cell a cycle
  // ===========================================================================

  // Every stage moves together and only the cell stream toward the
  // resequencer can hold it.
  logic                      advance;
  logic       [NumLinks-1:0] merge_grant;
  logic       [LinkIdxW-1:0] merge_index;
  logic                      merge_valid_q;
  link_cell_t                merge_cell_q;
  logic       [LinkIdxW-1:0] merge_link_q;

  assign advance = !rcell_valid || rcell_ready;

  fl_rr_arb #(
      .N(NumLinks)
  ) u_merge_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (cell_valid),
      .accept     (advance),
      .grant      (merge_grant),
      .grant_index(merge_index)
  );

  assign cell_pop = advance ? merge_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
    end else if (advance) begin
      merge_valid_q <= cell_valid != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      merge_cell_q <= link_cell[merge_index];
      merge_link_q <= merge_index;
    end
  end

  // ===========================================================================
  // Routing by cell type
  // ===========================================================================

  logic   merge_data;
  logic   merge_ctrl;
  logic   merge_reach;
  logic   reach_valid_q;
  reach_t reach_q;

  assign merge_data  = merge_valid_q && (merge_cell_q.hdr.ctype == CELL_DATA);
  assign merge_ctrl  = merge_valid_q && (merge_cell_q.hdr.ctype == CELL_CTRL);
  assign merge_reach = merge_valid_q && (merge_cell_q.hdr.ctype == CELL_REACH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_valid_q <= 1'b0;
    end else begin
      reach_valid_q <= advance && merge_reach;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && merge_reach) begin
      reach_q.link  <= merge_link_q;
      reach_q.cards <= merge_cell_q.payload[MaxCards-1:0];
    end
  end

  assign reach_valid = reach_valid_q;
  assign reach       = reach_q;

  fl_frx_ctrl #(
      .CFG      (CFG),
      .cell_t   (link_cell_t),
      .grant_t  (grant_t),
      .status_t (status_t),
      .restart_t(restart_t),
      .seqinfo_t(seqinfo_t)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (advance && merge_ctrl),
      .in_cell      (merge_cell_q),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant        (grant),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .restart_valid(restart_valid),
      .restart_ready(restart_ready),
      .restart      (restart),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .entry_drop   (stat.entry_drop)
  );

  fl_frx_parse #(
      .CFG    (CFG),
      .cell_t (link_cell_t),
      .rcell_t(rcell_t)
  ) u_parse (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (advance),
      .in_valid (merge_data),
      .in_cell  (merge_cell_q),
      .out_valid(rcell_valid),
      .out_cell (rcell)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  assign stat.crc_drop  = crc_drop;
  assign stat.sync_lost = sync_lost;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_rcell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcell_valid && !rcell_ready |=> rcell_valid && $stable(
      rcell
  ))
  else $error("received cell dropped or changed before it was taken");

  a_rcell_for_us :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcell_valid |-> rcell.hdr.dst == card_id && rcell.hdr.ctype == CELL_DATA)
  else $error("cell for another card or of another type passed on");

  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> link_rx_ready == '1)
  else $error("link receive not ready out of reset");

  a_merge_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cell_pop))
  else $error("two link cells merged in one cycle");
`endif

endmodule
