// ============================================================================
// fl_egq_tx.sv : page queue, segment assembly and page releases
// ============================================================================

module fl_egq_tx #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type job_t = fl_pkg::fl_egq_job_t,
    parameter type tx_t = fl_pkg::fl_line_beat_t
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // packets from the scheduler
    input  logic                                                                 job_valid,
    output logic                                                                 job_ready,
    input  job_t                                                                 job,
    input  logic                 [fl_pkg::NumPorts-1:0]                          port_busy,
    // page links, written by intake
    input  logic                                                                 link_valid,
    input  fl_pkg::egq_page_t                                                    link_prev,
    input  fl_pkg::egq_page_t                                                    link_page,
    // buffer read ports
    output logic                 [                 1:0]                          rd_valid,
    output fl_pkg::egq_page_t    [                 1:0]                          rd_page,
    input  logic                 [                 1:0][fl_pkg::PayloadBits-1:0] rd_data,
    // page releases: a port's held page and a page left behind
    output logic                 [                 1:0]                          rel_valid,
    input  logic                                                                 rel_ready,
    output fl_pkg::egq_page_t    [                 1:0]                          rel_page,
    output logic                 [                 1:0][   fl_pkg::EgqRefsW-1:0] rel_count,
    // line transmit
    output logic                                                                 tx_valid,
    input  logic                                                                 tx_ready,
    output tx_t                                                                  tx,
    input  logic                 [fl_pkg::NumPorts-1:0]                          tx_port_ready,
    output fl_pkg::fl_tx_event_t [                 1:0]                          tx_events,
    output logic                 [                 1:0]                          sent_valid,
    output fl_pkg::port_t        [                 1:0]                          sent_port,
    output logic                 [                 1:0][                    6:0] sent_bytes
);

  import fl_pkg::*;

  localparam int PageSlots = 8;
  localparam int PageSlotW = 3;
  localparam int WindowWords = 64;
  localparam int TakeWords = 16;
  localparam int SegWords = 8;

  typedef logic [PayloadBits-1:0] page_data_t;

  typedef struct packed {
    logic flush;
    logic hit;
    job_t job;
  } cmd_t;

  typedef struct packed {
    logic               sop;
    logic               eop;
    logic [5:0]         empty;
    port_t              port;
    class_t             cls;
    card_t              src;
    len_t               len;
    logic [SegBits-1:0] data;
  } seg_t;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------

  logic                                                cmd_valid;
  logic                                                cmd_pop;
  cmd_t                                                cmd;
  logic       [                     1:0]               data_q;
  egq_page_t  [                     1:0]               data_page_q;

  // two writes and four reads a cycle, so the queue is a packed flop array
  page_data_t [           PageSlots-1:0]               page_data_q;
  egq_page_t                                           page_id_q      [PageSlots];
  page_data_t [                     3:0]               page_near;
  page_data_t [                     1:0]               lane_q;
  logic       [           PageSlotW-1:0]               page_head_q;
  logic       [           PageSlotW-1:0]               page_tail_q;
  logic       [             PageSlotW:0]               page_count_q;
  logic       [                     1:0]               page_pop;

  logic                                                stage_valid_q;
  cmd_t                                                stage_q;
  logic                                                stage_last_q;
  logic                                                stage_take;
  logic                                                stage_load;
  logic                                                load_last;
  logic                                                last_valid_q;
  port_t                                               last_port_q;
  port_t                                               prev_port;
  logic                                                prev_valid;
  page_data_t                                          held_rdata;

  logic       [            NumPorts-1:0]               reg_valid_q;
  egq_page_t  [            NumPorts-1:0]               reg_page_q;
  logic       [            NumPorts-1:0][EgqRefsW-1:0] reg_count_q;

  logic                                                active_q;
  job_t                                                cur_job_q;
  page_data_t                                          a_data_q;
  egq_page_t                                           a_page_q;
  logic       [            EgqRefsW-1:0]               a_count_q;
  logic       [                     5:0]               off_q;
  logic       [                    10:0]               words_left_q;
  len_t                                                bytes_left_q;
  logic       [           EgqPagesW-1:0]               pages_left_q;
  logic                                                first_q;

  job_t                                                run_job;
  page_data_t                                          run_a;
  egq_page_t                                           run_a_page;
  logic       [            EgqRefsW-1:0]               run_a_count;
  logic       [                     5:0]               run_off;
  logic       [                    10:0]               run_words;
  len_t                                                run_bytes;
  logic       [           EgqPagesW-1:0]               run_pages_left;
  logic                                                run_first;
  logic                                                run_from_fifo;
  logic                                                starting;
  logic                                                start_flush;
  logic                                                flush_go;
  logic                                                run;
  logic                                                need_b;
  logic                                                b_valid;
  page_data_t                                          run_b;
  egq_page_t                                           run_b_page;
  logic       [                     4:0]               take;
  logic       [                     5:0]               new_off;
  logic                                                shift;
  logic                                                done;
  logic       [                     1:0]               seg_count;
  logic       [  TakeWords*WordBits-1:0]               out_words;
  logic       [WindowWords*WordBits-1:0]               window;
  seg_t       [                     1:0]               seg_new;
  logic                                                seg_ok;
  logic       [                     1:0]               rel_next_valid;
  egq_page_t  [                     1:0]               rel_next_page;
  logic       [                     1:0][EgqRefsW-1:0] rel_next_count;

  // ==========================================================================
  // Fetch
  // ==========================================================================

  fl_egq_fetch #(
      .CFG  (CFG),
      .job_t(job_t),
      .cmd_t(cmd_t)
  ) u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_valid (job_valid),
      .job_ready (job_ready),
      .job       (job),
      .port_busy (port_busy),
      .link_valid(link_valid),
      .link_prev (link_prev),
      .link_page (link_page),
      .rd_valid  (rd_valid),
      .rd_page   (rd_page),
      .data_valid(data_q),
      .data_page (data_page_q),
      .page_count(4'(page_count_q)),
      .page_pop  (page_pop),
      .cmd_valid (cmd_valid),
      .cmd_pop   (cmd_pop),
      .cmd       (cmd)
  );

  // ==========================================================================
  // Page queue, two entries visible
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_head_q  <= '0;
      page_tail_q  <= '0;
      page_count_q <= '0;
    end else begin
      page_head_q <= page_head_q + PageSlotW'(page_pop);
      page_tail_q <= page_tail_q + PageSlotW'(data_q[0]) + PageSlotW'(data_q[1]);
      page_count_q <= page_count_q + (PageSlotW + 1)'(data_q[0]) + (PageSlotW + 1)'(data_q[1]) -
                      (PageSlotW + 1)'(page_pop);
    end
  end

  // The second read of a cycle is always behind the first
  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (data_q[k]) begin
        page_data_q[page_tail_q+PageSlotW'(k)] <= rd_data[k];
        page_id_q[page_tail_q+PageSlotW'(k)]   <= data_page_q[k];
      end
    end
  end

  // The two head entries are loaded into lane registers a cycle ahead, from
  // the four entries the pop can bring to the head. A page arriving in that
  // cycle is taken from the read data, as its entry is not written yet.
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [PageSlotW-1:0] slot;
      slot = page_head_q + PageSlotW'(i);
      if (data_q[0] && slot == page_tail_q) begin
        page_near[i] = rd_data[0];
      end else if (data_q[1] && slot == page_tail_q + 1'b1) begin
        page_near[i] = rd_data[1];
      end else begin
        page_near[i] = page_data_q[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_q[0] <= page_near[page_pop];
    lane_q[1] <= page_near[page_pop+1'b1];
  end

  // ==========================================================================
  // Start stage and held pages
  // ==========================================================================

  // A command waits here while the held page of its port is read. When the
  // packet before it ran on the same port, that page is still in the window
  // register and the read is skipped, as the write of it may not have landed.
  assign stage_take = (run && !active_q) || flush_go;
  assign stage_load = cmd_valid && (!stage_valid_q || stage_take);
  assign cmd_pop    = stage_load;
  assign prev_valid = (stage_take && !stage_q.flush) || last_valid_q;
  assign prev_port  = (stage_take && !stage_q.flush) ? stage_q.job.port : last_port_q;
  assign load_last  = cmd.hit && prev_valid && prev_port == cmd.job.port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      last_valid_q  <= 1'b0;
    end else begin
      if (stage_load) begin
        stage_valid_q <= 1'b1;
      end else if (stage_take) begin
        stage_valid_q <= 1'b0;
      end
      if (run && !active_q) begin
        last_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load) begin
      stage_q      <= cmd;
      stage_last_q <= load_last;
    end
    if (run && !active_q) begin
      last_port_q <= stage_q.job.port;
    end
  end

  fl_ram_1r1w #(
      .Depth(NumPorts),
      .Width(PayloadBits)
  ) u_held (
      .clk  (clk),
      .we   (run && done),
      .waddr(run_job.port),
      .wdata(shift ? run_b : run_a),
      .re   (stage_load && cmd.hit && !load_last),
      .raddr(cmd.job.port),
      .rdata(held_rdata)
  );

  // ==========================================================================
  // Assembly: up to two segments of one packet a cycle
  // ==========================================================================

  // A packet starts in the cycle after the previous one ends, so 64-byte
  // packets leave at one a cycle.
  assign starting    = !active_q && stage_valid_q && !stage_q.flush;
  assign start_flush = starting && !stage_q.hit && reg_valid_q[stage_q.job.port];
  assign flush_go    = !active_q && stage_valid_q && stage_q.flush && rel_ready;

  always_comb begin
    run_job        = cur_job_q;
    run_a          = a_data_q;
    run_a_page     = a_page_q;
    run_a_count    = a_count_q;
    run_off        = off_q;
    run_words      = words_left_q;
    run_bytes      = bytes_left_q;
    run_pages_left = pages_left_q;
    run_first      = first_q;
    run_from_fifo  = 1'b0;
    if (!active_q) begin
      run_job        = stage_q.job;
      run_off        = 6'(stage_q.job.pkt.word) + 6'd1;
      run_words      = 11'((15'(stage_q.job.pkt.len) + 15'd7) >> 3);
      run_bytes      = stage_q.job.pkt.len;
      run_pages_left = stage_q.job.pkt.pages - 1'b1;
      run_first      = 1'b1;
      if (stage_q.hit) begin
        run_a       = stage_last_q ? a_data_q : held_rdata;
        run_a_page  = reg_page_q[stage_q.job.port];
        run_a_count = reg_count_q[stage_q.job.port];
      end else begin
        run_a         = lane_q[0];
        run_a_page    = page_id_q[page_head_q];
        run_a_count   = '0;
        run_from_fifo = 1'b1;
      end
    end
  end

  always_comb begin
    logic [1:0] b_index;
    b_index    = run_from_fifo ? 2'd1 : 2'd0;
    b_valid    = page_count_q > (PageSlotW + 1)'(b_index);
    run_b      = lane_q[b_index[0]];
    run_b_page = page_id_q[page_head_q+b_index];
  end

  assign take = (run_words > 11'(TakeWords)) ? 5'(TakeWords) : 5'(run_words);
  assign new_off = run_off + 6'(take);
  assign need_b  = new_off > 6'(PayloadWords) ||
                   (new_off == 6'(PayloadWords) && run_words > 11'(take));
  assign shift = need_b;
  assign done = run_words == 11'(take);

  // A packet starts only with two pages queued behind its first one, or all
  // of them, so fetch stays ahead and the packet leaves without a gap. A
  // packet in progress never waits on the release port, which keeps room for
  // one page a cycle.
  always_comb begin
    logic                 page_ok;
    logic [EgqPagesW-1:0] lead;
    logic [EgqPagesW-1:0] queued;
    lead = (stage_q.job.pkt.pages > EgqPagesW'(2)) ? EgqPagesW'(2) : stage_q.job.pkt.pages - 1'b1;
    queued = EgqPagesW'(page_count_q) - EgqPagesW'(!stage_q.hit);
    page_ok = (active_q || (page_count_q >= (PageSlotW + 1)'(!stage_q.hit) && queued >= lead)) &&
              (!need_b || b_valid);
    run = (active_q || (starting && rel_ready)) && page_ok && seg_ok;
  end

  assign window    = {{((WindowWords - 2 * PayloadWords) * WordBits) {1'b0}}, run_b, run_a};
  assign out_words = (TakeWords * WordBits)'(window >> (run_off * WordBits));
  assign seg_count = (run_words > 11'(SegWords)) ? 2'd2 : 2'd1;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      len_t seg_bytes;
      len_t rest;
      rest             = run_bytes - len_t'(k * SegBytes);
      seg_bytes        = (rest > len_t'(SegBytes)) ? len_t'(SegBytes) : rest;
      seg_new[k].sop   = run_first && k == 0;
      seg_new[k].eop   = done && (2'(k + 1) == seg_count);
      seg_new[k].empty = seg_new[k].eop ? 6'(SegBytes - int'(seg_bytes)) : 6'd0;
      seg_new[k].port  = run_job.port;
      seg_new[k].cls   = run_job.cls;
      seg_new[k].src   = run_job.src;
      seg_new[k].len   = run_job.pkt.len;
      seg_new[k].data  = out_words[k*SegBits+:SegBits];
    end
  end

  always_comb begin
    page_pop = '0;
    if (run) begin
      page_pop = 2'(run_from_fifo) + 2'(shift);
    end
  end

  // Releases: the held page of a port that moves on, and a page left behind,
  // both in one cycle when a packet misses its port's page and leaves its
  // first page. They leave through registers, as the counts they lower sit
  // behind a wide read.
  always_comb begin
    rel_next_valid    = '0;
    rel_next_page[0]  = reg_page_q[stage_q.job.port];
    rel_next_count[0] = reg_count_q[stage_q.job.port];
    rel_next_page[1]  = run_a_page;
    rel_next_count[1] = run_a_count + 1'b1;
    if (flush_go || (run && start_flush)) begin
      rel_next_valid[0] = reg_valid_q[stage_q.job.port];
    end
    if (run && shift) begin
      rel_next_valid[1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid <= '0;
    end else begin
      rel_valid <= rel_next_valid;
    end
  end

  always_ff @(posedge clk) begin
    rel_page  <= rel_next_page;
    rel_count <= rel_next_count;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      reg_valid_q <= '0;
    end else begin
      if (flush_go || (run && start_flush)) begin
        reg_valid_q[stage_q.job.port] <= 1'b0;
      end
      if (run) begin
        active_q <= !done;
        if (!active_q && stage_q.hit) begin
          reg_valid_q[stage_q.job.port] <= 1'b0;
        end
        if (done) begin
          reg_valid_q[run_job.port] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      cur_job_q    <= run_job;
      words_left_q <= run_words - 11'(take);
      bytes_left_q <= run_bytes - len_t'(int'(seg_count) * SegBytes);
      first_q      <= 1'b0;
      if (shift) begin
        a_data_q     <= run_b;
        a_page_q     <= run_b_page;
        a_count_q    <= '0;
        off_q        <= new_off - 6'(PayloadWords);
        pages_left_q <= run_pages_left - 1'b1;
      end else begin
        a_data_q     <= run_a;
        a_page_q     <= run_a_page;
        a_count_q    <= run_a_count;
        off_q        <= new_off;
        pages_left_q <= run_pages_left;
      end
      if (done) begin
        reg_page_q[run_job.port]  <= shift ? run_b_page : run_a_page;
        reg_count_q[run_job.port] <= shift ? EgqRefsW'(1) : run_a_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Segment queue and transmit packing
  // ==========================================================================

  fl_egq_pack #(
      .seg_t(seg_t),
      .tx_t (tx_t)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_count   (run ? seg_count : 2'd0),
      .push_seg     (seg_new),
      .room         (seg_ok),
      .tx_valid     (tx_valid),
      .tx_ready     (tx_ready),
      .tx           (tx),
      .tx_port_ready(tx_port_ready),
      .tx_events    (tx_events),
      .sent_valid   (sent_valid),
      .sent_port    (sent_port),
      .sent_bytes   (sent_bytes)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_hit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      starting && stage_q.hit |-> reg_valid_q[stage_q.job.port] &&
      reg_page_q[stage_q.job.port] == stage_q.job.pkt.page)
  else $error("held page of port %0d is not the packet's page", stage_q.job.port);

  a_held_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      starting && stage_q.hit |-> stage_last_q == (last_valid_q && last_port_q == stage_q.job.port))
  else $error("held page of port %0d taken from the wrong source", stage_q.job.port);

  a_page_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) page_count_q <= (PageSlotW + 1)'(PageSlots))
  else $error("page queue overflow");

  a_page_pop_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (PageSlotW + 1)'(page_pop) <= page_count_q)
  else $error("page queue underflow");

  a_releases_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid == 2'b11 |-> rel_page[0] != rel_page[1])
  else $error("page %0d released twice in one cycle", rel_page[0]);
`endif

endmodule
