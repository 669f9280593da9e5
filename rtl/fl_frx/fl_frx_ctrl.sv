// =============================================================================
// fl_frx_ctrl.sv  Control cell split into grant, status and restart
// =============================================================================

module fl_frx_ctrl #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type cell_t = fl_pkg::fl_cell_t,
    parameter type grant_t = fl_pkg::fl_grant_t,
    parameter type status_t = fl_pkg::fl_status_t,
    parameter type restart_t = fl_pkg::fl_restart_t,
    parameter type seqinfo_t = fl_pkg::fl_seqinfo_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  cell_t    in_cell,
    output logic     grant_valid,
    input  logic     grant_ready,
    output grant_t   grant,
    output logic     status_valid,
    input  logic     status_ready,
    output status_t  status,
    output logic     restart_valid,
    input  logic     restart_ready,
    output restart_t restart,
    output logic     seqinfo_valid,
    input  logic     seqinfo_ready,
    output seqinfo_t seqinfo,
    output logic     entry_drop
);

  import fl_pkg::*;

  // The cells of a bring-up burst wait in a RAM to be split, and the status
  // entries split from them in a queue deep enough to cover the credit
  // scheduler's slower intake meanwhile
  localparam int StatusDepth = 128;
  localparam int GrantDepth = 2 * CtrlEntries;
  localparam int CellDepth = 32;
  localparam int RestartDepth = 4;
  localparam int SeqinfoDepth = 8;
  localparam int DropBits = 16;
  localparam int EntryCountBits = $clog2(CtrlEntries + 1);

  typedef logic [CtrlEntries-1:0] entry_mask_t;
  typedef logic [DropBits-1:0] drop_count_t;

  typedef struct packed {
    count_t c;
    count_t b;
    count_t a;
    class_t cls;
    port_t  port;
  } split_entry_t;

  typedef struct packed {
    split_entry_t [CtrlEntries-1:0] entries;
    entry_mask_t                    status_mask;
    entry_mask_t                    grant_mask;
    card_t                          src;
  } split_cell_t;

  // ---------------------------------------------------------------------------
  // Cell intake
  // ---------------------------------------------------------------------------

  split_cell_t                      incoming;
  logic        [EntryCountBits-1:0] incoming_entries;
  logic                             cell_queue_ready;
  logic                             seqinfo_queue_ready;
  logic                             restart_queue_ready;
  logic                             has_restart;
  seqinfo_t                         incoming_seqinfo;
  restart_t                         incoming_restart;

  always_comb begin
    incoming         = '0;
    incoming.src     = in_cell.hdr.src;
    incoming_entries = '0;
    for (int e = 0; e < CtrlEntries; e++) begin
      fl_entry_t entry;
      entry                    = fl_entry_t'(in_cell.payload[e*WordBits+:WordBits]);
      incoming.entries[e].port = entry.port;
      incoming.entries[e].cls  = entry.cls;
      incoming.entries[e].a    = entry.a;
      incoming.entries[e].b    = entry.b;
      incoming.entries[e].c    = entry.c;
      if (word_idx_t'(e) < in_cell.hdr.fill) begin
        incoming.status_mask[e] = entry.etype == ENTRY_STATUS;
        incoming.grant_mask[e]  = entry.etype == ENTRY_GRANT;
      end
    end
    for (int e = 0; e < CtrlEntries; e++) begin
      incoming_entries += EntryCountBits'(incoming.status_mask[e] || incoming.grant_mask[e]);
    end
  end

  assign has_restart = in_cell.hdr.restart != RESTART_NONE;

  always_comb begin
    incoming_seqinfo             = '0;
    incoming_seqinfo.src         = in_cell.hdr.src;
    incoming_seqinfo.next_seq    = in_cell.hdr.seq;
    incoming_seqinfo.prev_valid  = in_cell.hdr.prev_valid;
    incoming_seqinfo.prev_port   = in_cell.hdr.prev_port;
    incoming_seqinfo.prev_cls    = in_cell.hdr.prev_cls;
    incoming_seqinfo.prev_fcc    = in_cell.hdr.prev_fcc;
    incoming_seqinfo.prev2_valid = in_cell.hdr.prev2_valid;
    incoming_seqinfo.prev2_port  = in_cell.hdr.prev2_port;
    incoming_seqinfo.prev2_cls   = in_cell.hdr.prev2_cls;
    incoming_restart             = '0;
    incoming_restart.card        = in_cell.hdr.src;
    incoming_restart.code        = in_cell.hdr.restart;
  end

  fl_fifo #(
      .T    (seqinfo_t),
      .Depth(SeqinfoDepth)
  ) u_seqinfo_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && seqinfo_queue_ready),
      .in_ready (seqinfo_queue_ready),
      .in_data  (incoming_seqinfo),
      .out_valid(seqinfo_valid),
      .out_ready(seqinfo_ready),
      .out_data (seqinfo),
      .count    ()
  );

  fl_fifo #(
      .T    (restart_t),
      .Depth(RestartDepth)
  ) u_restart_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && has_restart && restart_queue_ready),
      .in_ready (restart_queue_ready),
      .in_data  (incoming_restart),
      .out_valid(restart_valid),
      .out_ready(restart_ready),
      .out_data (restart),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Cells waiting to be split
  // ---------------------------------------------------------------------------

  logic        head_valid;
  logic        head_pop;
  split_cell_t head;

  fl_fifo #(
      .T    (split_cell_t),
      .Depth(CellDepth)
  ) u_cell_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && (incoming_entries != '0) && cell_queue_ready),
      .in_ready (cell_queue_ready),
      .in_data  (incoming),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Split: one status and one grant entry a cycle
  // ---------------------------------------------------------------------------

  entry_mask_t done_q;
  entry_mask_t status_left;
  entry_mask_t grant_left;
  entry_mask_t status_pick;
  entry_mask_t grant_pick;
  status_t     status_out;
  grant_t      grant_out;
  logic        status_take;
  logic        grant_take;
  logic        status_queue_ready;
  logic        grant_queue_ready;

  assign status_left = head_valid ? (head.status_mask & ~done_q) : '0;
  assign grant_left = head_valid ? (head.grant_mask & ~done_q) : '0;
  assign status_pick = status_left & (~status_left + entry_mask_t'(1));
  assign grant_pick = grant_left & (~grant_left + entry_mask_t'(1));
  assign status_take = status_left != '0;
  assign grant_take = grant_left != '0;
  assign head_pop    = head_valid && (((status_left | grant_left) & ~(status_pick | grant_pick)) == '0);

  always_comb begin
    status_out      = '0;
    status_out.card = head.src;
    grant_out       = '0;
    grant_out.card  = head.src;
    for (int e = 0; e < CtrlEntries; e++) begin
      if (status_pick[e]) begin
        status_out.port     = head.entries[e].port;
        status_out.cls      = head.entries[e].cls;
        status_out.demand   = head.entries[e].a;
        status_out.sent     = head.entries[e].b;
        status_out.returned = head.entries[e].c;
      end
      if (grant_pick[e]) begin
        grant_out.port    = head.entries[e].port;
        grant_out.cls     = head.entries[e].cls;
        grant_out.granted = head.entries[e].a;
        grant_out.close   = head.entries[e].b[0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else if (head_pop) begin
      done_q <= '0;
    end else begin
      done_q <= done_q | status_pick | grant_pick;
    end
  end

  fl_fifo #(
      .T    (status_t),
      .Depth(StatusDepth)
  ) u_status_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (status_take && status_queue_ready),
      .in_ready (status_queue_ready),
      .in_data  (status_out),
      .out_valid(status_valid),
      .out_ready(status_ready),
      .out_data (status),
      .count    ()
  );

  fl_fifo #(
      .T    (grant_t),
      .Depth(GrantDepth)
  ) u_grant_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_take && grant_queue_ready),
      .in_ready (grant_queue_ready),
      .in_data  (grant_out),
      .out_valid(grant_valid),
      .out_ready(grant_ready),
      .out_data (grant),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Drop count
  // ---------------------------------------------------------------------------

  // Up to a whole cell of entries can be dropped in one cycle, while the
  // event toward the counters is one pulse a cycle. The dropped entries are
  // therefore added here and paid out one pulse a cycle.
  drop_count_t dropped_now;
  drop_count_t dropped_q;
  drop_count_t drop_owed_q;
  drop_count_t drop_owed_next;
  logic [DropBits:0] drop_sum;

  always_comb begin
    dropped_now = '0;
    if (in_valid && !seqinfo_queue_ready) begin
      dropped_now += drop_count_t'(1);
    end
    if (in_valid && has_restart && !restart_queue_ready) begin
      dropped_now += drop_count_t'(1);
    end
    if (in_valid && !cell_queue_ready) begin
      dropped_now += drop_count_t'(incoming_entries);
    end
    if (status_take && !status_queue_ready) begin
      dropped_now += drop_count_t'(1);
    end
    if (grant_take && !grant_queue_ready) begin
      dropped_now += drop_count_t'(1);
    end
    drop_sum       = {1'b0, drop_owed_q} + {1'b0, dropped_q} - (DropBits + 1)'(drop_owed_q != '0);
    drop_owed_next = drop_sum[DropBits] ? '1 : drop_sum[DropBits-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q   <= '0;
      drop_owed_q <= '0;
    end else begin
      dropped_q   <= dropped_now;
      drop_owed_q <= drop_owed_next;
    end
  end

  assign entry_drop = drop_owed_q != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      status_pick
  ) && $onehot0(
      grant_pick
  ))
  else $error("more than one entry of a kind split in a cycle");

  a_pick_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (status_pick & grant_pick) == '0)
  else $error("one entry split as status and grant");

  a_masks_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid |-> (head.status_mask & head.grant_mask) == '0)
  else $error("entry typed both status and grant");

  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !head_pop |=> head_valid && ($countones(
      done_q
  ) > $countones(
      $past(done_q)
  )))
  else $error("control cell split made no progress");

  a_src_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_cell.hdr.src) < CFG.cards)
  else $error("control cell from a card outside the build");

  a_owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !drop_sum[DropBits])
  else $error("dropped entry count saturated");
`endif

endmodule
