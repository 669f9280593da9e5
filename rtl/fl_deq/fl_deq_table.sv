// ============================================================================
// fl_deq_table.sv : VOQ head and credit table, one operation a cycle
// ============================================================================

module fl_deq_table #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type grant_t = fl_pkg::fl_grant_t,
    parameter type seal_rsp_t = fl_pkg::fl_seal_rsp_t,
    localparam int Slots = fl_deq_pkg::SlotCount,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Voqs = Cards << PcW,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // slots
    input  logic                      [  Slots-1:0] slot_owned,
    input  fl_pkg::fl_voq_t           [  Slots-1:0] slot_voq,
    input  logic                      [  Slots-1:0] wb_req,
    input  fl_deq_pkg::deq_head_t     [  Slots-1:0] wb_head,
    input  logic                      [  Slots-1:0] wb_data,
    input  logic                      [  Slots-1:0] wb_ready,
    input  logic                      [  Slots-1:0] wb_credit,
    input  logic                      [  Slots-1:0] wb_owed,
    input  logic                      [  Slots-1:0] wb_park,
    input  fl_pkg::page_t             [  Slots-1:0] wb_park_page,
    output logic                      [  Slots-1:0] wb_grant,
    input  logic                      [  Slots-1:0] load_req,
    output logic                      [  Slots-1:0] load_grant,
    output logic                      [  Slots-1:0] load_valid,
    output fl_deq_pkg::deq_head_t                   load_head,
    output fl_deq_pkg::deq_tail_t                   load_tail,
    output fl_pkg::page_t                           load_restart,
    output logic                                    load_taken,
    output logic                      [VoqIdxW-1:0] load_index,
    input  logic                      [  Slots-1:0] stat_req,
    input  fl_deq_pkg::deq_stat_raw_t [  Slots-1:0] stat_raw,
    output logic                      [  Slots-1:0] stat_grant,
    output logic                      [  Slots-1:0] grant_fwd,
    output logic                      [  Slots-1:0] seal_fwd,
    // other requesters
    input  logic                                    clear_valid,
    input  logic                      [VoqIdxW-1:0] clear_index,
    input  logic                                    clear_written,
    output logic                                    clear_take,
    input  logic                                    seal_valid,
    input  seal_rsp_t                               seal_rsp,
    output logic                                    seal_take,
    input  logic                                    grant_valid,
    input  grant_t                                  grant,
    input  logic                                    grant_written,
    output logic                                    grant_take,
    input  logic                                    scan_valid,
    input  logic                      [VoqIdxW-1:0] scan_index,
    input  logic                                    scan_busy,
    output logic                                    scan_take,
    output logic                                    scan_done,
    // VOQ state in flops
    input  logic                      [   Voqs-1:0] has_data,
    input  logic                                    park_room,
    // committed tail read port
    output logic                                    tail_rd_valid,
    output logic                      [VoqIdxW-1:0] tail_rd_index,
    output logic                                    tail_rd_init,
    input  logic                      [   Voqs-1:0] committed,
    input  logic                      [  Slots-1:0] slot_written,
    input  logic                      [  Slots-1:0] slot_committed,
    input  fl_deq_pkg::deq_tail_t                   tail_rd_tail,
    input  fl_pkg::page_t                           tail_rd_restart,
    // flop updates
    output logic                                    wb_valid,
    output logic                      [VoqIdxW-1:0] wb_index,
    output logic                                    wb_set_data,
    output logic                                    wb_set_ready,
    output logic                                    wb_set_credit,
    output logic                                    wb_set_owed,
    output logic                                    park_valid,
    output fl_pkg::fl_voq_t                         park_voq,
    output fl_pkg::page_t                           park_page,
    output logic                                    upd_valid,
    output logic                      [VoqIdxW-1:0] upd_index,
    output logic                                    upd_credit_valid,
    output logic                                    upd_credit,
    output logic                                    upd_ready,
    output logic                                    upd_owed,
    output logic                                    written_valid,
    output logic                      [VoqIdxW-1:0] written_index,
    input  logic                      [   Voqs-1:0] written,
    // status entries
    output logic                                    entry_valid,
    input  logic                                    entry_ready,
    output fl_deq_pkg::deq_status_t                 entry,
    output logic                                    entries_idle
);

  import fl_deq_pkg::deq_head_t;
  import fl_deq_pkg::deq_tail_t;
  import fl_deq_pkg::deq_stat_raw_t;

  localparam int EntryDepth = 4;
  localparam int EntryCountW = $clog2(EntryDepth + 1);

  typedef logic [VoqIdxW-1:0] vidx_t;

  typedef enum logic [2:0] {
    OP_NONE  = 3'd0,
    OP_WB    = 3'd1,
    OP_CLEAR = 3'd2,
    OP_SEAL  = 3'd3,
    OP_LOAD  = 3'd4,
    OP_GRANT = 3'd5,
    OP_STAT  = 3'd6,
    OP_SCAN  = 3'd7
  } op_e;

  typedef struct packed {
    op_e                          kind;
    vidx_t                        index;
    fl_pkg::fl_voq_t              voq;
    logic [fl_deq_pkg::SlotW-1:0] slot;
    logic                         init;
    fl_pkg::count_t               granted;
    logic                         close;
    seal_rsp_t                    seal;
    deq_head_t                    head;
    deq_stat_raw_t                raw;
  } op_t;

  function automatic vidx_t index_of(fl_pkg::fl_voq_t voq);
    return {voq.dst[CardIdxW-1:0], voq.port, voq.cls};
  endfunction

  function automatic fl_pkg::fl_voq_t voq_of(vidx_t index);
    fl_pkg::fl_voq_t voq;
    voq.dst  = fl_pkg::card_t'(index[VoqIdxW-1:PcW]);
    voq.port = index[PcW-1:fl_pkg::ClassW];
    voq.cls  = index[fl_pkg::ClassW-1:0];
    return voq;
  endfunction

  // ==========================================================================
  // Stage 0: one operation a cycle, write-backs first
  // ==========================================================================

  logic            [      EntryCountW-1:0] entry_count;
  logic            [                  1:0] stat_in_flight;
  logic                                    entry_room;
  logic                                    wb_any;
  logic                                    load_any;
  logic                                    stat_any;
  logic            [fl_deq_pkg::SlotW-1:0] wb_slot;
  logic            [fl_deq_pkg::SlotW-1:0] load_slot;
  logic            [fl_deq_pkg::SlotW-1:0] stat_slot;
  fl_pkg::fl_voq_t                         grant_voq;
  logic            [            Slots-1:0] grant_owner;
  logic            [            Slots-1:0] seal_owner;
  op_t                                     op;
  logic                                    s1_valid_q;
  op_t                                     s1_q;
  logic                                    s2_stat_q;

  assign entry_room = (entry_count + EntryCountW'(stat_in_flight)) < EntryCountW'(EntryDepth);

  always_comb begin
    wb_any    = 1'b0;
    load_any  = 1'b0;
    stat_any  = 1'b0;
    wb_slot   = '0;
    load_slot = '0;
    stat_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (wb_req[s]) begin
        wb_any  = 1'b1;
        wb_slot = fl_deq_pkg::SlotW'(s);
      end
      if (load_req[s]) begin
        load_any  = 1'b1;
        load_slot = fl_deq_pkg::SlotW'(s);
      end
      if (stat_req[s]) begin
        stat_any  = 1'b1;
        stat_slot = fl_deq_pkg::SlotW'(s);
      end
    end
  end

  assign grant_voq.dst  = grant.card;
  assign grant_voq.port = grant.port;
  assign grant_voq.cls  = grant.cls;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      grant_owner[s] = slot_owned[s] && slot_voq[s] == grant_voq;
      seal_owner[s]  = slot_owned[s] && slot_voq[s] == seal_rsp.voq;
    end
  end

  always_comb begin
    op         = '0;
    op.kind    = OP_NONE;
    clear_take = 1'b0;
    seal_take  = 1'b0;
    grant_take = 1'b0;
    scan_take  = 1'b0;
    wb_grant   = '0;
    load_grant = '0;
    stat_grant = '0;
    grant_fwd  = '0;
    seal_fwd   = '0;
    if (wb_any) begin
      op.kind           = OP_WB;
      op.slot           = wb_slot;
      op.voq            = slot_voq[wb_slot];
      op.head           = wb_head[wb_slot];
      wb_grant[wb_slot] = 1'b1;
    end else if (clear_valid) begin
      op.kind    = OP_CLEAR;
      op.voq     = voq_of(clear_index);
      clear_take = 1'b1;
    end else if (seal_valid) begin
      seal_take = 1'b1;
      op.voq    = seal_rsp.voq;
      op.seal   = seal_rsp;
      if (seal_owner != '0) begin
        seal_fwd = seal_owner;
      end else begin
        op.kind = OP_SEAL;
      end
    end else if (load_any) begin
      op.kind               = OP_LOAD;
      op.slot               = load_slot;
      op.voq                = slot_voq[load_slot];
      load_grant[load_slot] = 1'b1;
    end else if (grant_valid) begin
      grant_take = 1'b1;
      op.voq     = grant_voq;
      op.granted = grant.granted;
      op.close   = grant.close;
      if (grant_owner != '0) begin
        grant_fwd = grant_owner;
      end else begin
        op.kind = OP_GRANT;
      end
    end else if (stat_any && entry_room) begin
      op.kind               = OP_STAT;
      op.slot               = stat_slot;
      op.voq                = slot_voq[stat_slot];
      op.raw                = stat_raw[stat_slot];
      stat_grant[stat_slot] = 1'b1;
    end else if (scan_valid && entry_room) begin
      scan_take = 1'b1;
      op.voq    = voq_of(scan_index);
      if (!scan_busy) begin
        op.kind = OP_SCAN;
      end
    end
    op.index = index_of(op.voq);
  end

  // ==========================================================================
  // First-write lookups, one per requester
  // ==========================================================================

  // The two tables may only be read once a VOQ has an entry. Each requester
  // looks its bit up from its own index in parallel with the choice, so the
  // 8,192-way lookups do not follow the priority chain into the read enables.
  logic op_written;
  logic op_committed;

  always_comb begin
    if (wb_any) begin
      op_written   = 1'b0;
      op_committed = 1'b0;
    end else if (clear_valid) begin
      op_written   = clear_written;
      op_committed = 1'b0;
    end else if (seal_valid) begin
      op_written   = written[index_of(seal_rsp.voq)];
      op_committed = committed[index_of(seal_rsp.voq)];
    end else if (load_any) begin
      op_written   = slot_written[load_slot];
      op_committed = slot_committed[load_slot];
    end else if (grant_valid) begin
      op_written   = grant_written;
      op_committed = 1'b0;
    end else if (stat_any && entry_room) begin
      op_written   = 1'b0;
      op_committed = 1'b0;
    end else begin
      op_written   = scan_valid && entry_room && written[scan_index];
      op_committed = scan_valid && entry_room && committed[scan_index];
    end
  end

  // The reads follow the requester chosen, not the operation, so a grant or
  // seal answer handed to a slot still reads its entry. The word read is
  // then unused. This keeps the slot owner compares off the read enables.
  logic src_read;
  logic src_tail;

  assign src_read = !wb_any && (clear_valid || seal_valid || load_any || grant_valid ||
                                (!stat_any && scan_valid));
  assign src_tail = !wb_any && !clear_valid && (seal_valid || load_any ||
                                                (!grant_valid && !stat_any && scan_valid));

  assign scan_done = scan_take && op.kind == OP_SCAN;

  assign tail_rd_valid = src_tail;
  assign tail_rd_index = op.index;
  assign tail_rd_init = op_committed;

  // Write-back effects on the flops land with the operation
  assign wb_valid = wb_any;
  assign wb_index = index_of(slot_voq[wb_slot]);
  assign wb_set_data = wb_data[wb_slot];
  assign wb_set_credit = wb_credit[wb_slot];
  assign wb_set_owed = wb_owed[wb_slot];
  assign park_valid = wb_any && wb_park[wb_slot] && park_room;
  assign park_voq = slot_voq[wb_slot];
  assign park_page = wb_park_page[wb_slot];

  // A park with no timer room leaves the VOQ ready, so it is picked again
  assign wb_set_ready = wb_ready[wb_slot] || (wb_park[wb_slot] && !park_room);

  // ==========================================================================
  // Table
  // ==========================================================================

  deq_head_t rdata;
  logic      s2_write_q;
  vidx_t     s2_index_q;
  deq_head_t s2_head_q;
  logic      s3_write_q;
  deq_head_t s3_head_q;

  fl_ram_1r1w #(
      .Depth(Voqs),
      .Width($bits(deq_head_t))
  ) u_head (
      .clk  (clk),
      .we   (s2_write_q),
      .waddr(s2_index_q),
      .wdata(s2_head_q),
      .re   (src_read && op_written),
      .raddr(op.index),
      .rdata(rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= op.kind != OP_NONE;
    end
  end

  // The forwarding matches of stage 1 are compared here, a cycle early
  logic fwd_s2_q;
  logic fwd_s3_q;

  always_ff @(posedge clk) begin
    s1_q      <= op;
    s1_q.init <= op_written;
    fwd_s2_q  <= op.index == s1_q.index;
    fwd_s3_q  <= op.index == s2_index_q;
  end

  // ==========================================================================
  // Stage 1: forward the two writes the read could not see, then modify
  // ==========================================================================

  deq_head_t     cur;
  deq_head_t     next;
  logic          write;
  logic          after;
  logic          pos_after;
  logic          pos_keep;
  logic          positive;
  logic          seal_match;
  deq_stat_raw_t raw;
  logic          flag_credit_valid;
  logic          flag_credit;
  logic          flag_ready;
  logic          flag_owed;

  always_comb begin
    cur = s1_q.init ? rdata : '0;
    if (s3_write_q && fwd_s3_q) begin
      cur = s3_head_q;
    end
    if (s2_write_q && fwd_s2_q) begin
      cur = s2_head_q;
    end
  end

  assign after      = fl_pkg::count_after(s1_q.granted, cur.recv);
  assign pos_after  = fl_pkg::count_after(s1_q.granted, cur.spent);
  assign pos_keep   = fl_pkg::count_after(cur.recv, cur.spent);
  assign positive   = after ? pos_after : pos_keep;
  assign seal_match = s1_q.seal.page == tail_rd_tail.tail_page && tail_rd_tail.cpages != '0;

  always_comb begin
    next              = cur;
    write             = 1'b0;
    flag_credit_valid = 1'b0;
    flag_credit       = 1'b0;
    flag_ready        = 1'b0;
    flag_owed         = 1'b0;
    raw               = s1_q.raw;
    case (s1_q.kind)
      OP_WB: begin
        next  = s1_q.head;
        write = 1'b1;
      end
      OP_CLEAR: begin
        next.recv  = '0;
        next.close = 1'b0;
        next.sent  = '0;
        next.spent = '0;
        next.fcc   = '0;
        write      = 1'b1;
      end
      OP_SEAL: begin
        if (seal_match) begin
          next.seal_ok   = s1_q.seal.ok;
          next.seal_page = s1_q.seal.page;
          write          = 1'b1;
          flag_ready     = 1'b1;
        end
      end
      OP_GRANT: begin
        next.recv         = after ? s1_q.granted : cur.recv;
        next.close        = after ? s1_q.close : cur.close;
        write             = 1'b1;
        flag_owed         = 1'b1;
        flag_credit_valid = 1'b1;
        // An empty VOQ hands a positive balance straight back
        if (positive && !has_data[s1_q.index]) begin
          next.spent = next.recv;
        end else begin
          flag_credit = positive;
        end
      end
      OP_SCAN: begin
        raw.voq    = s1_q.voq;
        raw.sent   = cur.sent;
        raw.spent  = cur.spent;
        raw.cpages = tail_rd_tail.cpages;
        raw.dpages = cur.dpages;
      end
      default: begin
      end
    endcase
  end

  // Flag updates leave a cycle after the entry is formed, to keep the
  // forwarding and the credit compare off the paths into the flag arrays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid <= 1'b0;
    end else begin
      upd_valid <= s1_valid_q && (s1_q.kind inside {OP_SEAL, OP_GRANT});
    end
  end

  always_ff @(posedge clk) begin
    upd_index        <= s1_q.index;
    upd_credit_valid <= flag_credit_valid;
    upd_credit       <= flag_credit;
    upd_ready        <= flag_ready;
    upd_owed         <= flag_owed;
  end

  // A load is handed to its slot from stage 2 registers, so the table read
  // and the forwarding do not run into the slot's balance arithmetic. The
  // slot merges the events of that extra cycle like any other while loading.
  logic                                  s2_load_q;
  logic          [fl_deq_pkg::SlotW-1:0] s2_slot_q;
  deq_tail_t                             s2_tail_q;
  fl_pkg::page_t                         s2_restart_q;

  assign load_head    = s2_head_q;
  assign load_tail    = s2_tail_q;
  assign load_restart = s2_restart_q;

  assign load_taken = s2_load_q;
  assign load_index = s2_index_q;

  always_comb begin
    load_valid = '0;
    if (s2_load_q) begin
      load_valid[s2_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_write_q <= 1'b0;
      s3_write_q <= 1'b0;
      s2_stat_q  <= 1'b0;
      s2_load_q  <= 1'b0;
    end else begin
      s2_load_q  <= s1_valid_q && s1_q.kind == OP_LOAD;
      s2_write_q <= s1_valid_q && write;
      s3_write_q <= s2_write_q;
      s2_stat_q  <= s1_valid_q && (s1_q.kind inside {OP_STAT, OP_SCAN});
    end
  end

  deq_stat_raw_t s2_raw_q;

  always_ff @(posedge clk) begin
    s2_index_q <= s1_q.index;
    s2_head_q  <= next;
    s3_head_q  <= s2_head_q;
    s2_raw_q   <= raw;
    s2_slot_q    <= s1_q.slot;
    s2_tail_q    <= tail_rd_tail;
    s2_restart_q <= tail_rd_restart;
  end

  assign written_valid = s2_write_q;
  assign written_index = s2_index_q;

  // ==========================================================================
  // Stage 2: status entry
  // ==========================================================================

  fl_deq_pkg::deq_status_t entry_in;

  assign entry_in.dst = s2_raw_q.voq.dst;
  assign entry_in.entry.etype = fl_pkg::ENTRY_STATUS;
  assign entry_in.entry.port = s2_raw_q.voq.port;
  assign entry_in.entry.cls = s2_raw_q.voq.cls;
  assign entry_in.entry.a = s2_raw_q.sent + (s2_raw_q.cpages - s2_raw_q.dpages);
  assign entry_in.entry.b = s2_raw_q.sent;
  assign entry_in.entry.c = s2_raw_q.spent - s2_raw_q.sent;

  assign stat_in_flight = 2'(s1_valid_q && (s1_q.kind inside {OP_STAT, OP_SCAN})) + 2'(s2_stat_q);
  assign entries_idle = entry_count == '0 && stat_in_flight == '0;

  logic entry_in_ready;

  fl_fifo #(
      .T    (fl_deq_pkg::deq_status_t),
      .Depth(EntryDepth)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_stat_q),
      .in_ready (entry_in_ready),
      .in_data  (entry_in),
      .out_valid(entry_valid),
      .out_ready(entry_ready),
      .out_data (entry),
      .count    (entry_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) s2_stat_q |-> entry_in_ready)
  else $error("status entry queue overflow");

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant_owner))
  else $error("one VOQ held by two slots");

  a_load_not_owned_elsewhere :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && s1_q.kind == OP_GRANT |-> !positive || write)
  else $error("grant not written");

  a_sent_not_past_recv :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_valid_q && s1_q.kind == OP_GRANT |-> !fl_pkg::count_after(
      cur.spent, next.recv
  ))
  else $error("cells sent and returned exceed cells granted");
`endif

endmodule
