// ============================================================================
// fl_egq_fetch.sv : page reads in packet order
// ============================================================================

module fl_egq_fetch #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type job_t = fl_pkg::fl_egq_job_t,
    parameter type cmd_t = logic,
    localparam int Pages = CFG.egq_pages,
    localparam int PageIdxW = $clog2(Pages)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    // packets from the scheduler
    input  logic                                     job_valid,
    output logic                                     job_ready,
    input  job_t                                     job,
    input  logic              [fl_pkg::NumPorts-1:0] port_busy,
    // page links, written by intake
    input  logic                                     link_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Page numbers keep their full width in the reduced build
    input  fl_pkg::egq_page_t                        link_prev,
    // verilator lint_on UNUSEDSIGNAL
    input  fl_pkg::egq_page_t                        link_page,
    // two buffer read ports in packet order, data arrives with data_valid
    output logic              [                 1:0] rd_valid,
    output fl_pkg::egq_page_t [                 1:0] rd_page,
    output logic              [                 1:0] data_valid,
    output fl_pkg::egq_page_t [                 1:0] data_page,
    input  logic              [                 3:0] page_count,
    input  logic              [                 1:0] page_pop,
    // commands toward assembly, one per packet or held page to give back
    output logic                                     cmd_valid,
    input  logic                                     cmd_pop,
    output cmd_t                                     cmd
);

  import fl_pkg::*;

  localparam int JobDepth = 4;
  localparam int CmdDepth = 4;
  localparam int PageSlots = 8;
  localparam int Banks = CFG.egq_banks;
  localparam int BankW = (Banks > 1) ? $clog2(Banks) : 1;

  logic                                     fifo_job_valid;
  logic                                     fifo_job_pop;
  job_t                                     fifo_job;

  logic                                     cmd_push;
  logic                                     cmd_ready;
  cmd_t                                     cmd_in;

  logic                                     fetch_active_q;
  job_t                                     fetch_job_q;
  logic      [EgqPagesW-1:0]                fetch_index_q;
  egq_page_t                                fetch_page_q;
  logic                                     fetch_link_q;
  egq_page_t                                link_rdata;
  logic                                     active_last;
  egq_page_t                                active_page;
  logic                                     fetch_hit;
  logic      [EgqPagesW-1:0]                new_index;
  egq_page_t                                new_page;
  logic                                     new_read;
  logic                                     new_last;
  logic                                     fetch_flush;
  logic      [    PortW-1:0]                flush_port;

  job_t      [          1:0]                step_job;
  logic      [          1:0][EgqPagesW-1:0] step_index;
  egq_page_t [          1:0]                step_page;
  logic      [          1:0]                step_read;
  logic      [          1:0]                step_last;
  logic      [          1:0]                step_want;
  logic      [          1:0]                step_go;
  logic                                     same_bank;
  logic                                     link_read;
  logic      [ PageIdxW-1:0]                link_addr;

  logic      [ NumPorts-1:0]                tag_valid_q;
  egq_page_t [ NumPorts-1:0]                tag_page_q;

  logic      [          1:0]                read_q;
  egq_page_t [          1:0]                read_page_q;
  logic      [          1:0]                data_q;
  egq_page_t [          1:0]                data_page_q;
  logic      [          3:0]                in_flight;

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
  // Fetch, skipping the port's held page
  // ==========================================================================

  fl_ram_1r1w #(
      .Depth(Pages),
      .Width(EgqPageW)
  ) u_link (
      .clk  (clk),
      .we   (link_valid),
      .waddr(PageIdxW'(link_prev)),
      .wdata(link_page),
      .re   (link_read),
      .raddr(link_addr),
      .rdata(link_rdata)
  );

  // Job in progress and the first read of the job at the head. A job's first
  // page is not read when the port holds it, and its second page comes with
  // the job.
  always_comb begin
    active_last = fetch_active_q && fetch_index_q + 1'b1 >= fetch_job_q.pkt.pages;
    active_page = (fetch_index_q == EgqPagesW'(1)) ? fetch_job_q.pkt.next :
                  fetch_link_q ? link_rdata : fetch_page_q;
    if (active_last && fetch_job_q.port == fifo_job.port) begin
      fetch_hit = active_page == fifo_job.pkt.page;
    end else begin
      fetch_hit = tag_valid_q[fifo_job.port] && tag_page_q[fifo_job.port] == fifo_job.pkt.page;
    end
    new_index = (fetch_hit && fifo_job.pkt.pages > EgqPagesW'(1)) ? EgqPagesW'(1) : '0;
    new_page  = (new_index == EgqPagesW'(1)) ? fifo_job.pkt.next : fifo_job.pkt.page;
    new_read  = !fetch_hit || fifo_job.pkt.pages > EgqPagesW'(1);
    new_last  = new_index + 1'b1 >= fifo_job.pkt.pages;
  end

  // Two reads a cycle in packet order. The first continues the job in
  // progress or starts the job at the head. The second starts the next job
  // beside the last read of the one in progress, or reads the second page of
  // a job that starts now. Later pages follow the links at one a cycle.
  always_comb begin
    if (fetch_active_q) begin
      step_job[0]   = fetch_job_q;
      step_index[0] = fetch_index_q;
      step_page[0]  = active_page;
      step_read[0]  = 1'b1;
      step_last[0]  = active_last;
      step_want[0]  = 1'b1;
      step_job[1]   = fifo_job;
      step_index[1] = new_index;
      step_page[1]  = new_page;
      step_read[1]  = new_read;
      step_last[1]  = new_last;
      step_want[1]  = active_last && fifo_job_valid && cmd_ready;
    end else begin
      step_job[0]   = fifo_job;
      step_index[0] = new_index;
      step_page[0]  = new_page;
      step_read[0]  = new_read;
      step_last[0]  = new_last;
      step_want[0]  = fifo_job_valid && cmd_ready;
      step_job[1]   = fifo_job;
      step_index[1] = EgqPagesW'(1);
      step_page[1]  = fifo_job.pkt.next;
      step_read[1]  = 1'b1;
      step_last[1]  = fifo_job.pkt.pages <= EgqPagesW'(2);
      step_want[1]  = new_index == '0 && !new_last;
    end

    // The banks have one port each, so a second read of the first read's
    // bank waits for the next cycle
    same_bank = Banks == 1 || BankW'(step_page[0]) == BankW'(step_page[1]);
    step_go[0] = step_want[0] && (!step_read[0] || in_flight < 4'(PageSlots));
    step_go[1] = step_go[0] && step_want[1] &&
                 (!step_read[1] || (!(step_read[0] && same_bank) &&
                                    in_flight + 4'(step_read[0]) < 4'(PageSlots)));

    if (step_go[1]) begin
      link_read = !step_last[1] && step_index[1] != '0;
      link_addr = PageIdxW'(step_page[1]);
    end else begin
      link_read = step_go[0] && !step_last[0] && step_index[0] != '0;
      link_addr = PageIdxW'(step_page[0]);
    end
  end

  // Pages leaving the queue in this cycle free their entries for the reads
  // issued now, which land two cycles later
  assign in_flight = 4'(read_q[0]) + 4'(read_q[1]) + 4'(data_q[0]) + 4'(data_q[1]) +
                     page_count - 4'(page_pop);
  assign fifo_job_pop = fetch_active_q ? step_go[1] : step_go[0];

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
      read_q         <= '0;
      data_q         <= '0;
    end else begin
      read_q       <= step_go & step_read;
      data_q       <= read_q;
      fetch_link_q <= link_read;
      if (step_go[1]) begin
        fetch_active_q <= !step_last[1];
      end else if (step_go[0]) begin
        fetch_active_q <= !step_last[0];
      end
      for (int k = 0; k < 2; k++) begin
        if (step_go[k] && step_last[k]) begin
          tag_valid_q[step_job[k].port] <= 1'b1;
        end
      end
      if (fetch_flush) begin
        tag_valid_q[flush_port] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_link_q && !step_go[0]) begin
      fetch_page_q <= link_rdata;
    end
    if (step_go[1]) begin
      fetch_job_q   <= step_job[1];
      fetch_index_q <= step_index[1] + 1'b1;
    end else if (step_go[0]) begin
      fetch_job_q   <= step_job[0];
      fetch_index_q <= step_index[0] + 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (step_go[k] && step_last[k]) begin
        tag_page_q[step_job[k].port] <= step_page[k];
      end
      if (step_go[k] && step_read[k]) begin
        read_page_q[k] <= step_page[k];
      end
      if (read_q[k]) begin
        data_page_q[k] <= read_page_q[k];
      end
    end
  end

  assign rd_valid   = read_q;
  assign rd_page    = read_page_q;
  assign data_valid = data_q;
  assign data_page  = data_page_q;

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
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 4'(PageSlots))
  else $error("%0d pages in flight", in_flight);

  a_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) read_q[1] |-> read_q[0])
  else $error("second read without a first");

  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_q == 2'b11 |-> BankW'(read_page_q[0]) != BankW'(read_page_q[1]))
  else $error("two reads of bank %0d in one cycle", BankW'(read_page_q[0]));
`endif

endmodule
