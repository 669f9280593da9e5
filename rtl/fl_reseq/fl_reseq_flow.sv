// ============================================================================
// fl_reseq_flow.sv : per-flow reassembly and partial packet discard
// ============================================================================

module fl_reseq_flow #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rel_t = fl_pkg::fl_reseq_rel_t,
    parameter type ev_t = fl_pkg::fl_egq_ev_t,
    parameter type open_t = fl_pkg::fl_open_t,
    localparam int Sources = CFG.cards,
    localparam int SrcW = $clog2(Sources)
) (
    input  logic        clk,
    input  logic        rst_n,
    // released sequence numbers in order per source
    input  logic        rel_valid,
    output logic        rel_ready,
    input  rel_t        rel,
    // reassembly steps toward fl_egq
    output logic        ev_valid,
    input  logic        ev_ready,
    output ev_t         ev,
    // open packet state toward fl_credit
    output logic        open_valid,
    output open_t       open,
    output logic  [2:0] packet_discard
);

  import fl_pkg::*;

  localparam int FlowW = SrcW + PortW + ClassW;
  localparam int Flows = 1 << FlowW;
  localparam int EvDepth = 8;
  localparam int FlowsPerSource = NumPorts * NumClasses;

  typedef enum logic [2:0] {
    OP_CELL   = 3'd0,
    OP_LOSS   = 3'd1,
    OP_RESET  = 3'd2,
    OP_FREE   = 3'd3,
    OP_ORPHAN = 3'd4,
    OP_LOSS2  = 3'd5
  } op_e;

  typedef logic [FlowsPerSource-1:0] source_mask_t;

  typedef struct packed {
    count_t               received;
    fcc_t                 exp_fcc;
    logic                 open;
    logic                 skip;
    logic [10:0]          rem;
    egq_page_t            start_page;
    word_idx_t            start_word;
    len_t                 len;
    logic [EgqPagesW-1:0] pages;
    egq_page_t            second_page;
    egq_page_t            tail_page;
  } state_t;

  typedef struct packed {
    op_e                    kind;
    logic [FlowW-1:0] flow;
    fcc_t                   fcc;
    egq_page_t              page;
    fl_reseq_meta_t         meta;
  } op_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  logic         [          Sources-1:0] unnamed1_q;
  logic         [          Sources-1:0] unnamed2_q;
  logic         [          Sources-1:0] uncounted_q;
  logic                                 wait1;
  logic                                 wait2;
  logic                                 recount;
  logic                                 nameless;
  logic         [                  5:0] clear_index_q;
  logic                                 source_open;
  logic                                 orphan_wait;
  logic                                 sweep_q;
  source_mask_t                         sweep_mask_q;
  source_mask_t                         sweep_pick;
  logic         [                  5:0] sweep_index;
  logic                                 sweep_start;
  logic                                 sweep_done;
  logic         [            Flows-1:0] open_q;
  logic         [          Sources-1:0] open_src_q;
  source_mask_t                         source_known;
  logic                                 others_open;

  logic                                 op_valid;
  op_t                                  op;
  logic                                 op_pop;
  logic                                 room;
  logic         [$clog2(EvDepth+1)-1:0] ev_count;

  logic         [            Flows-1:0] fvalid_q;
  logic                                 f0_valid_q;
  op_t                                  f0_q;
  logic                                 f0_known_q;
  logic                                 f1_valid_q;
  op_t                                  f1_q;
  logic                                 f1_known_q;
  state_t                               f1_state_q;
  state_t                               state_rdata;
  logic                                 last_valid_q;
  logic         [            FlowW-1:0] last_flow_q;
  state_t                               last_state_q;
  logic                                 last_known_q;
  logic                                 prior_valid_q;
  logic         [            FlowW-1:0] prior_flow_q;
  state_t                               prior_state_q;
  logic                                 prior_known_q;

  logic                                 in_valid;
  state_t                               old_state;
  state_t                               new_state;
  logic                                 new_valid;
  ev_t                                  step;
  logic                                 step_valid;
  logic         [                  2:0] discards;
  fcc_t                                 missed;

  logic                                 f2_valid_q;
  ev_t                                  f2_step_q;

  logic                                 o1_valid_q;
  logic                                 o1_event_q;
  logic         [            FlowW-1:0] o1_flow_q;
  logic                                 o1_was_open_q;
  logic                                 o1_is_open_q;
  logic         [                 10:0] o1_was_rem_q;
  logic         [                 10:0] o1_is_rem_q;
  count_t                               o1_received_q;
  word_idx_t                            o1_spare_q;
  logic         [                  5:0] o1_was_cells;
  logic         [                  5:0] o1_is_cells;

  // ==========================================================================
  // Operations from released sequence numbers
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // Cards above the build's count never send
  function automatic logic [FlowW-1:0] flow_of(card_t src, port_t port, class_t cls);
    // verilator lint_on UNUSEDSIGNAL
    return {src[SrcW-1:0], port, cls};
  endfunction

  assign room = 32'(ev_count) + 32'(f0_valid_q) + 32'(f1_valid_q) + 32'(f2_valid_q) < EvDepth - 1;

  // A hole that no control cell names waits for the next two numbers of its
  // source: unnamed1 marks the number just before the head, unnamed2 the one
  // before that. A cell names both, and their steps run ahead of its own. A
  // hole followed by two holes names no flow, so every open packet of the
  // source is removed, one flow a cycle. Steps of holes open nothing, so
  // they may pass each other but never a later cell of the source.
  assign wait1 = unnamed1_q[rel.src[SrcW-1:0]];
  assign wait2 = unnamed2_q[rel.src[SrcW-1:0]];

  // A hole named only by the prev2 fields of the last control cell has its
  // open packet removed at once. When the number after it is a cell, that
  // cell's prev name counts the hole too, so uncounted marks the number just
  // before the head until the cell's step has run.
  assign recount = uncounted_q[rel.src[SrcW-1:0]];

  assign nameless = rel_valid && (wait2 ? (rel.kind == REL_HOLE ||
      (rel.kind == REL_CELL && !rel.meta.prev2_valid)) :
      (wait1 && rel.kind == REL_CELL && !rel.meta.prev_valid));

  // A source with no open flow needs no sweep, so a run of lost cells
  // still leaves at one a cycle
  assign source_open = open_src_q[rel.src[SrcW-1:0]] ||
      (f0_valid_q && f0_q.flow[FlowW-1-:SrcW] == rel.src[SrcW-1:0]) ||
      (f1_valid_q && f1_q.flow[FlowW-1-:SrcW] == rel.src[SrcW-1:0]);
  assign orphan_wait = nameless && source_open;
  assign sweep_start = orphan_wait && !sweep_q && room && !f0_valid_q && !f1_valid_q;
  assign sweep_done = sweep_q && room && sweep_mask_q == '0;
  assign sweep_pick = sweep_mask_q & (~sweep_mask_q + source_mask_t'(1));

  always_comb begin
    sweep_index = '0;
    for (int f = 0; f < FlowsPerSource; f++) begin
      if (sweep_pick[f]) begin
        sweep_index = 6'(f);
      end
    end
  end

  always_comb begin
    op_valid = 1'b0;
    op_pop   = 1'b0;
    op       = '0;
    op.page  = rel.page;
    op.meta  = rel.meta;
    if (sweep_q) begin
      op_valid = room && sweep_mask_q != '0;
      op.kind  = OP_ORPHAN;
      op.flow  = {rel.src[SrcW-1:0], sweep_index};
    end else if (rel_valid && room && !orphan_wait) begin
      case (rel.kind)
        REL_CELL: begin
          if (wait2) begin
            // the hole two before this cell
            op_valid = rel.meta.prev2_valid;
            op.kind  = OP_LOSS2;
            op.flow  = flow_of(rel.src, rel.meta.prev2_port, rel.meta.prev2_cls);
          end else if (wait1 || recount) begin
            // the hole just before this cell (its packet already removed
            // on a recount)
            op_valid = rel.meta.prev_valid;
            op.kind  = OP_LOSS;
            op.flow  = flow_of(rel.src, rel.meta.prev_port, rel.meta.prev_cls);
            op.fcc   = rel.meta.prev_fcc;
          end else begin
            op_valid = 1'b1;
            op.kind  = OP_CELL;
            op.flow  = flow_of(rel.src, rel.meta.port, rel.meta.cls);
            op.fcc   = rel.meta.fcc;
            op_pop   = 1'b1;
          end
        end
        REL_HOLE: begin
          op_valid = rel.name_valid;
          op.kind  = rel.name_second ? OP_LOSS2 : OP_LOSS;
          op.flow  = flow_of(rel.src, rel.name_port, rel.name_cls);
          op.fcc   = rel.name_fcc;
          op_pop   = 1'b1;
        end
        REL_FREE: begin
          op_valid = 1'b1;
          op.kind  = OP_FREE;
          op.flow  = flow_of(rel.src, '0, '0);
          op_pop   = 1'b1;
        end
        default: begin
          op_valid = 1'b1;
          op.kind  = OP_RESET;
          op.flow  = {rel.src[SrcW-1:0], clear_index_q};
          op_pop   = clear_index_q == 6'(FlowsPerSource - 1);
        end
      endcase
    end
  end

  assign rel_ready = op_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q      <= 1'b0;
      sweep_mask_q <= '0;
    end else if (sweep_start) begin
      sweep_q      <= 1'b1;
      sweep_mask_q <= open_q[{rel.src[SrcW-1:0], 6'd0}+:FlowsPerSource];
    end else if (sweep_done) begin
      sweep_q <= 1'b0;
    end else if (op_valid && sweep_q) begin
      sweep_mask_q <= sweep_mask_q & ~sweep_pick;
    end
  end

  // A wait ends at the sweep, at the step that names it, or with no step when
  // its name is missing and the source has nothing open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unnamed1_q    <= '0;
      unnamed2_q    <= '0;
      uncounted_q   <= '0;
      clear_index_q <= '0;
    end else if (sweep_done) begin
      if (wait2) begin
        unnamed2_q[rel.src[SrcW-1:0]] <= 1'b0;
      end else begin
        unnamed1_q[rel.src[SrcW-1:0]] <= 1'b0;
      end
    end else if (rel_valid && room && !orphan_wait && !sweep_q) begin
      case (rel.kind)
        REL_CELL: begin
          if (wait2) begin
            unnamed2_q[rel.src[SrcW-1:0]] <= 1'b0;
          end else if (wait1) begin
            unnamed1_q[rel.src[SrcW-1:0]] <= 1'b0;
          end else begin
            uncounted_q[rel.src[SrcW-1:0]] <= 1'b0;
          end
        end
        // an older hole left unnamed with nothing open needs no step
        REL_HOLE: begin
          unnamed2_q[rel.src[SrcW-1:0]]  <= wait1;
          unnamed1_q[rel.src[SrcW-1:0]]  <= !rel.name_valid;
          uncounted_q[rel.src[SrcW-1:0]] <= rel.name_valid && rel.name_second;
        end
        REL_CLEAR: begin
          clear_index_q <= op_pop ? '0 : clear_index_q + 1'b1;
          unnamed1_q[rel.src[SrcW-1:0]] <= 1'b0;
          unnamed2_q[rel.src[SrcW-1:0]] <= 1'b0;
          uncounted_q[rel.src[SrcW-1:0]] <= 1'b0;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Flow state read-modify-write
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Flows),
      .Width($bits(state_t))
  ) u_state (
      .clk  (clk),
      .we   (f1_valid_q && f1_q.kind != OP_FREE && new_valid),
      .waddr(f1_q.flow),
      .wdata(new_state),
      .re   (op_valid && op.kind != OP_FREE && source_known[op.flow[5:0]]),
      .raddr(op.flow),
      .rdata(state_rdata)
  );

  // Every operation addresses a flow of the released number's source, so the
  // valid bits of that source are selected before the flow is known
  assign source_known = fvalid_q[{rel.src[SrcW-1:0], 6'd0}+:FlowsPerSource];

  // The open flag of every flow of the source, but the one written now
  assign others_open = (open_q[{f1_q.flow[FlowW-1-:SrcW], 6'd0}+:FlowsPerSource] &
      ~(source_mask_t'(1) << f1_q.flow[5:0])) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_valid_q    <= 1'b0;
      f1_valid_q    <= 1'b0;
      last_valid_q  <= 1'b0;
      prior_valid_q <= 1'b0;
      fvalid_q      <= '0;
      open_q        <= '0;
      open_src_q    <= '0;
    end else begin
      f0_valid_q    <= op_valid;
      f1_valid_q    <= f0_valid_q;
      last_valid_q  <= f1_valid_q && f1_q.kind != OP_FREE;
      prior_valid_q <= last_valid_q;
      if (f1_valid_q && f1_q.kind != OP_FREE) begin
        fvalid_q[f1_q.flow]                  <= new_valid;
        open_q[f1_q.flow]                    <= new_valid && new_state.open;
        open_src_q[f1_q.flow[FlowW-1-:SrcW]] <= others_open || (new_valid && new_state.open);
      end
    end
  end

  // The read data is registered before the step is worked out, so the two
  // steps before it have not reached the table and are forwarded, the later
  // one first. Whether the flow has state is looked up with the read.
  always_ff @(posedge clk) begin
    if (op_valid) begin
      f0_q       <= op;
      f0_known_q <= source_known[op.flow[5:0]];
    end
    if (f0_valid_q) begin
      f1_q       <= f0_q;
      f1_known_q <= f0_known_q;
      f1_state_q <= state_rdata;
    end
    if (f1_valid_q) begin
      last_flow_q  <= f1_q.flow;
      last_state_q <= new_state;
      last_known_q <= new_valid;
    end
    if (last_valid_q) begin
      prior_flow_q  <= last_flow_q;
      prior_state_q <= last_state_q;
      prior_known_q <= last_known_q;
    end
  end

  always_comb begin
    in_valid  = f1_known_q;
    old_state = f1_state_q;
    if (last_valid_q && last_flow_q == f1_q.flow) begin
      in_valid  = last_known_q;
      old_state = last_state_q;
    end else if (prior_valid_q && prior_flow_q == f1_q.flow) begin
      in_valid  = prior_known_q;
      old_state = prior_state_q;
    end
    if (!in_valid) begin
      old_state      = '0;
      old_state.skip = 1'b1;
    end
  end

  // ==========================================================================
  // One reassembly step
  // ==========================================================================

  function automatic logic [10:0] record_words_of(len_t len);
    return 11'((15'(len) + 15'd7) >> 3) + 11'd1;
  endfunction

  // Cells still needed for a number of words, at 30 words a cell
  function automatic logic [5:0] cells_for(logic [10:0] words);
    logic [27:0] product;
    product = 28'(12'(words) + 12'd29) * 28'd2185;
    return 6'(product >> 16);
  endfunction

  // Cells of the flow skipped before this one, known only once the flow has state
  always_comb begin
    fcc_t this_fcc;
    this_fcc = (f1_q.kind == OP_CELL) ? f1_q.meta.fcc : f1_q.fcc;
    missed   = in_valid ? this_fcc - old_state.exp_fcc : '0;
  end

  always_comb begin
    logic                           gap;
    logic                           discard_open;
    logic                           cont;
    logic                           still_open;
    logic        [             2:0] count;
    logic        [    EgqRefsW-1:0] refs;
    fl_egq_pkt_t [EgqBatchPkts-1:0] pkts;
    logic        [            10:0] stop;

    new_state    = old_state;
    new_valid    = 1'b1;
    step         = '0;
    step_valid   = 1'b0;
    discards     = '0;
    gap          = 1'b0;
    discard_open = 1'b0;
    cont         = 1'b0;
    still_open   = 1'b0;
    count        = '0;
    refs         = '0;
    pkts         = '0;
    stop         = '0;

    step.src     = card_t'(f1_q.flow >> (PortW + ClassW));
    step.port    = PortW'(f1_q.flow >> ClassW);
    step.cls     = ClassW'(f1_q.flow);

    case (f1_q.kind)
      OP_CELL: begin
        gap                = in_valid && f1_q.meta.fcc != old_state.exp_fcc;
        discard_open       = old_state.open && (gap || f1_q.meta.void_cell);
        cont               = old_state.open && !gap && !f1_q.meta.void_cell;
        new_state.exp_fcc  = f1_q.meta.fcc + 1'b1;
        new_state.received = old_state.received + count_t'(missed) + count_t'(1);
        new_state.open     = 1'b0;
        new_state.skip     = 1'b0;

        // the open record continues into this page
        if (cont) begin
          refs = refs + 1'b1;
          if (old_state.rem <= 11'(f1_q.meta.fill)) begin
            pkts[count] = '{
                page: old_state.start_page,
                word: old_state.start_word,
                len: old_state.len,
                pages: old_state.pages + 1'b1,
                next: (old_state.pages == EgqPagesW'(1)) ? f1_q.page : old_state.second_page
            };
            count = count + 1'b1;
          end else begin
            still_open          = 1'b1;
            new_state.open      = 1'b1;
            new_state.rem       = old_state.rem - 11'(f1_q.meta.fill);
            new_state.pages     = old_state.pages + 1'b1;
            new_state.tail_page = f1_q.page;
            if (old_state.pages == EgqPagesW'(1)) begin
              new_state.second_page = f1_q.page;
            end
          end
        end

        // Records of a void cell are not trusted, so none is counted and
        // the flow resumes at its next cell's first record.
        if (f1_q.meta.void_cell) begin
          new_state.skip = 1'b1;
        end else if (!still_open) begin
          for (int i = 0; i < MaxRecStarts; i++) begin
            stop = 11'(f1_q.meta.recs[i].offset) + record_words_of(f1_q.meta.recs[i].len);
            if (f1_q.meta.recs[i].valid) begin
              if (stop <= 11'(f1_q.meta.fill)) begin
                if (f1_q.meta.recs[i].err) begin
                  discards = discards + 1'b1;
                end else begin
                  pkts[count] = '{
                      page: f1_q.page,
                      next: f1_q.page,
                      word: f1_q.meta.recs[i].offset,
                      len: f1_q.meta.recs[i].len,
                      pages: EgqPagesW'(1)
                  };
                  count = count + 1'b1;
                  refs = refs + 1'b1;
                end
              end else if (f1_q.meta.recs[i].err) begin
                discards       = discards + 1'b1;
                new_state.skip = 1'b1;
              end else begin
                refs                 = refs + 1'b1;
                new_state.open       = 1'b1;
                new_state.rem        = stop - 11'(f1_q.meta.fill);
                new_state.start_page = f1_q.page;
                new_state.start_word = f1_q.meta.recs[i].offset;
                new_state.len        = f1_q.meta.recs[i].len;
                new_state.pages      = EgqPagesW'(1);
                new_state.tail_page  = f1_q.page;
              end
            end
          end
          // nothing starts in a cell entered after a loss: skip it whole
          if ((!in_valid || old_state.skip || gap) && f1_q.meta.first_off == NoRecord && !cont) begin
            new_state.skip = 1'b1;
          end
        end

        step_valid      = 1'b1;
        step.page_valid = 1'b1;
        step.page       = f1_q.page;
        step.refs       = refs;
        step.link_valid = cont;
        step.link_prev  = old_state.tail_page;
        step.count      = count;
        step.pkts       = pkts;
      end

      // A name behind the flow's count is stale and changes nothing
      OP_LOSS: begin
        if (missed[FccW-1]) begin
          new_valid = in_valid;
        end else begin
          discard_open       = old_state.open;
          new_state.open     = 1'b0;
          new_state.skip     = 1'b1;
          new_state.exp_fcc  = f1_q.fcc + 1'b1;
          new_state.received = old_state.received + count_t'(missed) + count_t'(1);
          step_valid         = discard_open;
        end
      end

      // The cell's count is left to the gap at the flow's next cell
      OP_LOSS2: begin
        discard_open   = old_state.open;
        new_valid      = in_valid;
        new_state.open = 1'b0;
        new_state.skip = 1'b1;
        step_valid     = discard_open;
      end

      OP_ORPHAN: begin
        discard_open   = old_state.open;
        new_valid      = in_valid;
        new_state.open = 1'b0;
        new_state.skip = old_state.skip || old_state.open;
        step_valid     = discard_open;
      end

      OP_RESET: begin
        discard_open = old_state.open;
        new_valid    = 1'b0;
        step_valid   = discard_open;
      end

      default: begin
        step_valid      = 1'b1;
        step.page_valid = 1'b1;
        step.page       = f1_q.page;
      end
    endcase

    if (discard_open) begin
      discards           = discards + 1'b1;
      step.discard_valid = 1'b1;
      step.discard_page  = old_state.start_page;
      step.discard_pages = old_state.pages;
    end
  end

  // The step is registered once before its queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
    end else begin
      f2_valid_q <= f1_valid_q && step_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid_q && step_valid) begin
      f2_step_q <= step;
    end
  end

  fl_fifo #(
      .T    (ev_t),
      .Depth(EvDepth)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f2_valid_q),
      .in_ready (),
      .in_data  (f2_step_q),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev),
      .count    (ev_count)
  );

  // ==========================================================================
  // Open packet events and discard count
  // ==========================================================================

  // The step's open state is registered first and turned into cell counts a
  // cycle later, to keep the two multiplications off the state update.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o1_valid_q     <= 1'b0;
      open_valid     <= 1'b0;
      packet_discard <= '0;
    end else begin
      o1_valid_q <= f1_valid_q;
      open_valid     <= o1_valid_q && (o1_event_q || o1_was_open_q != o1_is_open_q ||
                                       o1_was_cells != o1_is_cells);
      packet_discard <= f1_valid_q ? discards : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid_q) begin
      o1_event_q    <= f1_q.kind == OP_CELL || f1_q.kind == OP_LOSS;
      o1_flow_q     <= f1_q.flow;
      o1_was_open_q <= f1_q.kind != OP_FREE && in_valid && old_state.open;
      o1_is_open_q  <= f1_q.kind != OP_FREE && new_valid && new_state.open;
      o1_was_rem_q  <= old_state.rem;
      o1_is_rem_q   <= new_state.rem;
      o1_received_q <= (f1_q.kind != OP_FREE && new_valid) ? new_state.received : '0;
      o1_spare_q    <= '0;
      if (f1_q.kind == OP_CELL && f1_q.meta.fill < word_idx_t'(PayloadWords)) begin
        o1_spare_q <= word_idx_t'(PayloadWords) - f1_q.meta.fill;
      end
    end
    if (o1_valid_q) begin
      open.src       <= card_t'(o1_flow_q >> (PortW + ClassW));
      open.port      <= PortW'(o1_flow_q >> ClassW);
      open.cls       <= ClassW'(o1_flow_q);
      open.open      <= o1_is_open_q;
      open.remaining <= o1_is_cells;
      open.received  <= o1_received_q;
      open.spare     <= o1_spare_q;
    end
  end

  assign o1_was_cells = o1_was_open_q ? cells_for(o1_was_rem_q) : '0;
  assign o1_is_cells  = o1_is_open_q ? cells_for(o1_is_rem_q) : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ev_room :
  assert property (@(posedge clk) disable iff (!rst_n) f2_valid_q |-> 32'(ev_count) < EvDepth)
  else $error("reassembly step queue overflow");

  a_op_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_valid |-> op.flow[FlowW-1-:SrcW] == rel.src[SrcW-1:0])
  else $error("operation on a flow of another source");

  a_batch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      f1_valid_q |-> step.count <= 3'(EgqBatchPkts))
  else $error("more completed packets than a batch holds");

  a_refs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) f1_valid_q |-> step.refs <= 3'd5)
  else $error("page referenced by more records than fit");

  a_uncounted_named :
  assert property (@(posedge clk) disable iff (!rst_n) (uncounted_q & unnamed1_q) == '0)
  else $error("hole both named and waiting for a name");

  a_open_pages :
  assert property (@(posedge clk) disable iff (!rst_n)
      f1_valid_q && new_valid && new_state.open |-> new_state.pages != '0)
  else $error("open packet without pages");
`endif

endmodule
