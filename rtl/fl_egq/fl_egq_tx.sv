// ============================================================================
// fl_egq_tx.sv : page fetch, segment assembly and transmit packing
// ============================================================================

module fl_egq_tx #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type job_t = fl_pkg::fl_egq_job_t,
    parameter type tx_t = fl_pkg::fl_line_beat_t,
    localparam int Pages = CFG.egq_pages,
    localparam int PageIdxW = $clog2(Pages)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    // packets from the scheduler
    input  logic                                           job_valid,
    output logic                                           job_ready,
    input  job_t                                           job,
    input  logic                 [   fl_pkg::NumPorts-1:0] port_busy,
    // page links, written by intake
    input  logic                                           link_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                              link_prev,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::egq_page_t                              link_page,
    // buffer read port
    output logic                                           rd_valid,
    output fl_pkg::egq_page_t                              rd_page,
    input  logic                 [fl_pkg::PayloadBits-1:0] rd_data,
    // page releases
    output logic                                           rel_valid,
    output fl_pkg::egq_page_t                              rel_page,
    output logic                 [   fl_pkg::EgqRefsW-1:0] rel_count,
    // line transmit
    output logic                                           tx_valid,
    input  logic                                           tx_ready,
    output tx_t                                            tx,
    input  logic                 [   fl_pkg::NumPorts-1:0] tx_port_ready,
    output fl_pkg::fl_tx_event_t [                    1:0] tx_events
);

  import fl_pkg::*;

  localparam int JobDepth = 4;
  localparam int CmdDepth = 4;
  localparam int PageSlots = 4;
  localparam int PageSlotW = 2;
  localparam int SegSlots = 8;
  localparam int SegSlotW = 3;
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

  logic                                                fifo_job_valid;
  logic                                                fifo_job_pop;
  job_t                                                fifo_job;

  logic                                                cmd_push;
  logic                                                cmd_ready;
  cmd_t                                                cmd_in;
  logic                                                cmd_valid;
  logic                                                cmd_pop;
  cmd_t                                                cmd;

  logic                                                fetch_active_q;
  job_t                                                fetch_job_q;
  logic       [           EgqPagesW-1:0]               fetch_index_q;
  egq_page_t                                           fetch_page_q;
  logic                                                fetch_link_q;
  egq_page_t                                           fetch_page;
  egq_page_t                                           link_rdata;
  logic                                                fetch_step;
  logic                                                fetch_read;
  logic                                                fetch_last;
  logic                                                fetch_start;
  logic                                                fetch_flush;
  job_t                                                fetch_job;
  logic       [           EgqPagesW-1:0]               fetch_index;
  logic                                                fetch_hit;
  logic                                                fetch_link;
  logic       [               PortW-1:0]               flush_port;

  logic       [            NumPorts-1:0]               tag_valid_q;
  egq_page_t  [            NumPorts-1:0]               tag_page_q;

  logic                                                read_q;
  egq_page_t                                           read_page_q;
  logic                                                data_q;
  logic       [                     2:0]               in_flight;

  page_data_t                                          page_slot_q    [PageSlots];
  egq_page_t                                           page_id_q      [PageSlots];
  egq_page_t                                           data_page_q;
  logic       [           PageSlotW-1:0]               page_head_q;
  logic       [           PageSlotW-1:0]               page_tail_q;
  logic       [             PageSlotW:0]               page_count_q;
  logic       [                     1:0]               page_pop;

  logic       [            NumPorts-1:0]               reg_valid_q;
  egq_page_t  [            NumPorts-1:0]               reg_page_q;
  page_data_t                                          reg_data_q     [ NumPorts];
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
  logic                                                do_flush;
  logic                                                flush_run;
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

  seg_t                                                seg_slot_q     [ SegSlots];
  logic       [            SegSlotW-1:0]               seg_head_q;
  logic       [            SegSlotW-1:0]               seg_tail_q;
  logic       [              SegSlotW:0]               seg_count_q;
  logic       [                     1:0]               seg_send;
  logic       [                     1:0]               seg_offer;
  logic                                                hold_q;
  logic                                                pushed_q;
  logic       [                     1:0]               hold_count_q;
  seg_t                                                seg0;
  seg_t                                                seg1;
  seg_t       [                     1:0]               seg_pick;

  // ==========================================================================
  // Job queue
  // ==========================================================================

  fl_fifo #(
      .T    (job_t),
      .Depth(JobDepth)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_valid),
      .in_ready (job_ready),
      .in_data  (job),
      .out_valid(fifo_job_valid),
      .out_ready(fifo_job_pop),
      .out_data (fifo_job),
      .count    ()
  );

  // ==========================================================================
  // Fetch: page reads in packet order, skipping the port's held page
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(EgqPageW)
  ) u_link (
      .clk  (clk),
      .we   (link_valid),
      .waddr(PageIdxW'(link_prev)),
      .wdata(link_page),
      .re   (fetch_link),
      .raddr(PageIdxW'(fetch_page)),
      .rdata(link_rdata)
  );

  // One read a cycle. A job's first page is not read when the port holds
  // it, its second page comes with the job, later ones through the links.
  always_comb begin
    fetch_start = !fetch_active_q && fifo_job_valid && cmd_ready;
    fetch_job   = fetch_active_q ? fetch_job_q : fifo_job;
    fetch_hit   = tag_valid_q[fifo_job.port] && tag_page_q[fifo_job.port] == fifo_job.pkt.page;
    if (fetch_active_q) begin
      fetch_index = fetch_index_q;
      fetch_page  = (fetch_index_q == EgqPagesW'(1)) ? fetch_job_q.pkt.next :
                    fetch_link_q ? link_rdata : fetch_page_q;
    end else if (fetch_hit && fifo_job.pkt.pages > EgqPagesW'(1)) begin
      fetch_index = EgqPagesW'(1);
      fetch_page  = fifo_job.pkt.next;
    end else begin
      fetch_index = '0;
      fetch_page  = fifo_job.pkt.page;
    end
    fetch_read = fetch_active_q || !fetch_hit || fifo_job.pkt.pages > EgqPagesW'(1);
    fetch_last = fetch_index + 1'b1 >= fetch_job.pkt.pages;
    fetch_step = (fetch_active_q || fetch_start) && (!fetch_read || in_flight < 3'(PageSlots));
    fetch_link = fetch_step && !fetch_last && fetch_index != '0;
  end

  assign in_flight    = 3'(read_q) + 3'(data_q) + page_count_q;
  assign fifo_job_pop = fetch_start && fetch_step;

  always_comb begin
    fetch_flush = 1'b0;
    flush_port  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (tag_valid_q[p] && !port_busy[p]) begin
        fetch_flush = 1'b1;
        flush_port  = PortW'(p);
      end
    end
    fetch_flush = fetch_flush && !fetch_active_q && !fifo_job_valid && cmd_ready;
  end

  always_comb begin
    cmd_push     = fifo_job_pop || fetch_flush;
    cmd_in.flush = !fifo_job_pop;
    cmd_in.hit   = fetch_hit;
    cmd_in.job   = fifo_job;
    if (!fifo_job_pop) begin
      cmd_in.job.port = flush_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_link_q   <= 1'b0;
      tag_valid_q    <= '0;
      read_q         <= 1'b0;
      data_q         <= 1'b0;
    end else begin
      read_q       <= fetch_step && fetch_read;
      data_q       <= read_q;
      fetch_link_q <= fetch_link;
      if (fetch_step) begin
        fetch_active_q <= !fetch_last;
        if (fetch_last) begin
          tag_valid_q[fetch_job.port] <= 1'b1;
        end
      end
      if (fetch_flush) begin
        tag_valid_q[flush_port] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_link_q && !fetch_step) begin
      fetch_page_q <= link_rdata;
    end
    if (fetch_step) begin
      fetch_job_q   <= fetch_job;
      fetch_index_q <= fetch_index + 1'b1;
      if (fetch_last) begin
        tag_page_q[fetch_job.port] <= fetch_page;
      end
    end
    if (fetch_step && fetch_read) begin
      read_page_q <= fetch_page;
    end
    if (read_q) begin
      data_page_q <= read_page_q;
    end
  end

  assign rd_valid = read_q;
  assign rd_page  = read_page_q;

  fl_fifo #(
      .T    (cmd_t),
      .Depth(CmdDepth)
  ) u_cmds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop),
      .out_data (cmd),
      .count    ()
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
      page_head_q  <= page_head_q + page_pop;
      page_tail_q  <= page_tail_q + PageSlotW'(data_q);
      page_count_q <= page_count_q + (PageSlotW + 1)'(data_q) - (PageSlotW + 1)'(page_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (data_q) begin
      page_slot_q[page_tail_q] <= rd_data;
      page_id_q[page_tail_q]   <= data_page_q;
    end
  end

  // ==========================================================================
  // Assembly: up to two segments of one packet a cycle
  // ==========================================================================

  // A packet starts in the cycle after the previous one ends, so 64-byte
  // packets leave at one a cycle.
  assign starting    = !active_q && cmd_valid && !cmd.flush;
  assign start_flush = starting && !cmd.hit && reg_valid_q[cmd.job.port];
  assign do_flush    = cmd_valid && !active_q && (cmd.flush || (start_flush && !flush_run));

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
      run_job        = cmd.job;
      run_off        = 6'(cmd.job.pkt.word) + 6'd1;
      run_words      = 11'((15'(cmd.job.pkt.len) + 15'd7) >> 3);
      run_bytes      = cmd.job.pkt.len;
      run_pages_left = cmd.job.pkt.pages - 1'b1;
      run_first      = 1'b1;
      if (cmd.hit) begin
        run_a       = reg_data_q[cmd.job.port];
        run_a_page  = reg_page_q[cmd.job.port];
        run_a_count = reg_count_q[cmd.job.port];
      end else begin
        run_a         = page_slot_q[page_head_q];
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
    run_b      = page_slot_q[page_head_q+b_index];
    run_b_page = page_id_q[page_head_q+b_index];
  end

  assign take = (run_words > 11'(TakeWords)) ? 5'(TakeWords) : 5'(run_words);
  assign new_off = run_off + 6'(take);
  assign need_b  = new_off > 6'(PayloadWords) ||
                   (new_off == 6'(PayloadWords) && run_words > 11'(take));
  assign shift = need_b;
  assign done = run_words == 11'(take);

  // A packet starts only with two pages queued behind its first one, or all
  // of them, so fetch stays ahead and the packet leaves without a gap
  always_comb begin
    logic                 page_ok;
    logic                 seg_ok;
    logic [EgqPagesW-1:0] lead;
    logic [EgqPagesW-1:0] queued;
    lead = (cmd.job.pkt.pages > EgqPagesW'(2)) ? EgqPagesW'(2) : cmd.job.pkt.pages - 1'b1;
    queued = EgqPagesW'(page_count_q) - EgqPagesW'(!cmd.hit);
    page_ok = (active_q || (page_count_q >= (PageSlotW + 1)'(!cmd.hit) && queued >= lead)) &&
              (!need_b || b_valid);
    seg_ok = seg_count_q <= (SegSlotW + 1)'(SegSlots - 2);
    // a miss frees the port's held page in the same cycle unless the packet
    // also leaves its first page then, as one release fits a cycle
    flush_run = start_flush && !shift;
    run = (active_q || (starting && (!start_flush || flush_run))) && page_ok && seg_ok;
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

  assign cmd_pop = (run && !active_q) || (do_flush && cmd.flush);

  // Releases: a page left behind, or the held page of a port that moves on
  always_comb begin
    rel_valid = 1'b0;
    rel_page  = '0;
    rel_count = '0;
    if (do_flush || (run && flush_run)) begin
      rel_valid = reg_valid_q[cmd.job.port];
      rel_page  = reg_page_q[cmd.job.port];
      rel_count = reg_count_q[cmd.job.port];
    end else if (run && shift) begin
      rel_valid = 1'b1;
      rel_page  = run_a_page;
      rel_count = run_a_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      reg_valid_q <= '0;
    end else begin
      if (do_flush || (run && flush_run)) begin
        reg_valid_q[cmd.job.port] <= 1'b0;
      end
      if (run) begin
        active_q <= !done;
        if (!active_q && cmd.hit) begin
          reg_valid_q[cmd.job.port] <= 1'b0;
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
        reg_data_q[run_job.port]  <= shift ? run_b : run_a;
        reg_page_q[run_job.port]  <= shift ? run_b_page : run_a_page;
        reg_count_q[run_job.port] <= shift ? EgqRefsW'(1) : run_a_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Segment queue and transmit packing
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_head_q  <= '0;
      seg_tail_q  <= '0;
      seg_count_q <= '0;
    end else begin
      logic [1:0] pushed;
      pushed = run ? seg_count : 2'd0;
      seg_tail_q  <= seg_tail_q + SegSlotW'(pushed);
      seg_head_q  <= seg_head_q + SegSlotW'(seg_send);
      seg_count_q <= seg_count_q + (SegSlotW + 1)'(pushed) - (SegSlotW + 1)'(seg_send);
    end
  end

  always_ff @(posedge clk) begin
    if (run) begin
      seg_slot_q[seg_tail_q] <= seg_new[0];
      if (seg_count == 2'd2) begin
        seg_slot_q[seg_tail_q+1'b1] <= seg_new[1];
      end
    end
  end

  assign seg0 = seg_slot_q[seg_head_q];
  assign seg1 = seg_slot_q[seg_head_q+1'b1];

  // The ports are sampled when a beat is first offered; an offered beat is
  // then held as it is until taken. A packet never leaves a gap. A packet of
  // one segment waits a cycle while assembly is still pushing, so a beat
  // carries two packets where it can.
  always_comb begin
    seg_offer = '0;
    if (hold_q) begin
      seg_offer = hold_count_q;
    end else if (seg_count_q != '0 && (!seg0.sop || tx_port_ready[seg0.port])) begin
      if (seg_count_q >= 2 && (!seg1.sop || tx_port_ready[seg1.port])) begin
        seg_offer = 2'd2;
      end else if (seg0.eop && !(seg0.sop && pushed_q)) begin
        seg_offer = 2'd1;
      end
    end
    tx_valid = seg_offer != '0;
    seg_send = (tx_valid && tx_ready) ? seg_offer : 2'd0;
  end

  always_comb begin
    seg_pick[0] = seg0;
    seg_pick[1] = seg1;
    for (int k = 0; k < 2; k++) begin
      tx.seg[k] = '0;
      if (2'(k) < seg_offer) begin
        tx.seg[k].valid     = 1'b1;
        tx.seg[k].sop       = seg_pick[k].sop;
        tx.seg[k].eop       = seg_pick[k].eop;
        tx.seg[k].empty     = seg_pick[k].empty;
        tx.seg[k].user.card = seg_pick[k].src;
        tx.seg[k].user.port = seg_pick[k].port;
        tx.seg[k].user.cls  = seg_pick[k].cls;
        tx.seg[k].data      = seg_pick[k].data;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= 1'b0;
      pushed_q     <= 1'b0;
      hold_count_q <= '0;
      tx_events    <= '0;
    end else begin
      hold_q       <= tx_valid && !tx_ready;
      pushed_q     <= run;
      hold_count_q <= seg_offer;
      for (int k = 0; k < 2; k++) begin
        tx_events[k].valid <= tx_valid && tx_ready && tx.seg[k].valid && tx.seg[k].sop;
        tx_events[k].port  <= seg_pick[k].port;
        tx_events[k].cls   <= seg_pick[k].cls;
        tx_events[k].bytes <= seg_pick[k].len;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      tx
  ))
  else $error("transmit beat changed while waiting");

  a_hit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      starting && cmd.hit |-> reg_valid_q[cmd.job.port] &&
      reg_page_q[cmd.job.port] == cmd.job.pkt.page)
  else $error("held page of port %0d is not the packet's page", cmd.job.port);

  a_page_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) page_count_q <= (PageSlotW + 1)'(PageSlots))
  else $error("page queue overflow");

  a_seg_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seg_count_q <= (SegSlotW + 1)'(SegSlots))
  else $error("segment queue overflow");

  a_page_pop_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (SegSlotW + 1)'(page_pop) <= (SegSlotW + 1)'(page_count_q))
  else $error("page queue underflow");
`endif

endmodule
