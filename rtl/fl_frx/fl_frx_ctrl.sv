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
  logic                             incoming_any;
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
    // the push tests the masks alone, as only the drop total needs the count
    incoming_any = (incoming.status_mask | incoming.grant_mask) != '0;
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

  // The cell being split is held in a register of its own, which keeps the
  // queue's wide output select off the split decision
  logic        queue_valid;
  logic        head_load;
  split_cell_t queue_head;

  fl_fifo #(
      .T    (split_cell_t),
      .Depth(CellDepth)
  ) u_cell_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && incoming_any && cell_queue_ready),
      .in_ready (cell_queue_ready),
      .in_data  (incoming),
      .out_valid(queue_valid),
      .out_ready(head_load),
      .out_data (queue_head),
      .count    ()
  );

  // ---------------------------------------------------------------------------
  // Split: one status and one grant entry a cycle
  // ---------------------------------------------------------------------------

  logic                           head_valid_q;
  logic                           head_last;
  logic                           head_pop;
  card_t                          head_src_q;
  split_entry_t [CtrlEntries-1:0] head_entries_q;
  entry_mask_t                    status_left_q;
  entry_mask_t                    grant_left_q;
  entry_mask_t                    status_ahead;
  entry_mask_t                    grant_ahead;
  entry_mask_t                    status_pick;
  entry_mask_t                    grant_pick;
  status_t                        status_out;
  grant_t                         grant_out;
  logic                           status_take;
  logic                           grant_take;
  logic                           status_queue_ready;
  logic                           grant_queue_ready;

  // Entries left ahead of each position, as a prefix of five doubling
  // steps so that synthesis cannot fold it into a chain of thirty
  function automatic entry_mask_t ahead_of(entry_mask_t left);
    entry_mask_t span;
    span = left << 1;
    for (int step = 1; step < CtrlEntries; step *= 2) begin
      span |= span << step;
    end
    return span;
  endfunction

  assign status_ahead = ahead_of(status_left_q);
  assign grant_ahead  = ahead_of(grant_left_q);

  // The head leaves with its last status and grant entries, found from the
  // same prefix as the picks and in parallel with them
  assign status_pick = status_left_q & ~status_ahead;
  assign grant_pick  = grant_left_q & ~grant_ahead;
  assign status_take = status_left_q != '0;
  assign grant_take  = grant_left_q != '0;
  assign head_last   = ((status_left_q & status_ahead) | (grant_left_q & grant_ahead)) == '0;
  assign head_pop    = head_valid_q && head_last;
  assign head_load = !head_valid_q || head_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      status_left_q <= '0;
      grant_left_q  <= '0;
    end else if (head_load) begin
      head_valid_q  <= queue_valid;
      status_left_q <= queue_valid ? queue_head.status_mask : '0;
      grant_left_q  <= queue_valid ? queue_head.grant_mask : '0;
    end else begin
      status_left_q <= status_left_q & ~status_pick;
      grant_left_q  <= grant_left_q & ~grant_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_src_q     <= queue_head.src;
      head_entries_q <= queue_head.entries;
    end
  end

  always_comb begin
    status_out      = '0;
    status_out.card = head_src_q;
    grant_out       = '0;
    grant_out.card  = head_src_q;
    for (int e = 0; e < CtrlEntries; e++) begin
      if (status_pick[e]) begin
        status_out.port     = head_entries_q[e].port;
        status_out.cls      = head_entries_q[e].cls;
        status_out.demand   = head_entries_q[e].a;
        status_out.sent     = head_entries_q[e].b;
        status_out.returned = head_entries_q[e].c;
      end
      if (grant_pick[e]) begin
        grant_out.port    = head_entries_q[e].port;
        grant_out.cls     = head_entries_q[e].cls;
        grant_out.granted = head_entries_q[e].a;
        grant_out.close   = head_entries_q[e].b[0];
      end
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
  drop_count_t              dropped_now;
  drop_count_t              dropped_q;
  drop_count_t              drop_owed_q;
  drop_count_t              drop_owed_next;
  logic                     drop_paying_q;
  logic        [DropBits:0] drop_sum;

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
    drop_sum       = {1'b0, drop_owed_q} + {1'b0, dropped_q} - (DropBits + 1)'(drop_paying_q);
    drop_owed_next = drop_sum[DropBits] ? '1 : drop_sum[DropBits-1:0];
  end

  // The flag that a count is owed has a register of its own, so that the
  // sum starts from flops. A count is still owed in the next cycle unless
  // at most one was owed and none was added, which keeps the flag off the
  // sum as well.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dropped_q     <= '0;
      drop_owed_q   <= '0;
      drop_paying_q <= 1'b0;
    end else begin
      dropped_q     <= dropped_now;
      drop_owed_q   <= drop_owed_next;
      drop_paying_q <= (dropped_q != '0) || ((drop_owed_q >> 1) != '0);
    end
  end

  assign entry_drop = drop_paying_q;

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
      queue_valid |-> (queue_head.status_mask & queue_head.grant_mask) == '0)
  else $error("entry typed both status and grant");

  a_head_has_entries :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q == ((status_left_q | grant_left_q) != '0))
  else $error("head cell held without entries or entries without a head");

  a_head_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid_q && !head_pop |=> head_valid_q && ($countones(
      {status_left_q, grant_left_q}
  ) < $countones(
      $past({status_left_q, grant_left_q})
  )))
  else $error("control cell split made no progress");

  a_src_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> int'(in_cell.hdr.src) < CFG.cards)
  else $error("control cell from a card outside the build");

  a_paying_matches_owed :
  assert property (@(posedge clk) disable iff (!rst_n) drop_paying_q == (drop_owed_q != '0))
  else $error("drop event out of step with the count owed");

  a_owed_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) !drop_sum[DropBits])
  else $error("dropped entry count saturated");
`endif

endmodule
