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
    // buffer read port, data arrives with data_valid
    output logic                                     rd_valid,
    output fl_pkg::egq_page_t                        rd_page,
    output logic                                     data_valid,
    output fl_pkg::egq_page_t                        data_page,
    input  logic              [                 2:0] page_count,
    input  logic              [                 1:0] page_pop,
    // commands toward assembly, one per packet or held page to give back
    output logic                                     cmd_valid,
    input  logic                                     cmd_pop,
    output cmd_t                                     cmd
);

  import fl_pkg::*;

  localparam int JobDepth = 4;
  localparam int CmdDepth = 4;
  localparam int PageSlots = 4;

  logic                      fifo_job_valid;
  logic                      fifo_job_pop;
  job_t                      fifo_job;

  logic                      cmd_push;
  logic                      cmd_ready;
  cmd_t                      cmd_in;

  logic                      fetch_active_q;
  job_t                      fetch_job_q;
  logic      [EgqPagesW-1:0] fetch_index_q;
  egq_page_t                 fetch_page_q;
  logic                      fetch_link_q;
  egq_page_t                 fetch_page;
  egq_page_t                 link_rdata;
  logic                      fetch_step;
  logic                      fetch_read;
  logic                      fetch_last;
  logic                      fetch_start;
  logic                      fetch_flush;
  job_t                      fetch_job;
  logic      [EgqPagesW-1:0] fetch_index;
  logic                      fetch_hit;
  logic                      fetch_free;
  logic                      fetch_link;
  logic      [    PortW-1:0] flush_port;

  logic      [ NumPorts-1:0] tag_valid_q;
  egq_page_t [ NumPorts-1:0] tag_page_q;

  logic                      read_q;
  egq_page_t                 read_page_q;
  logic                      data_q;
  egq_page_t                 data_page_q;
  logic      [          2:0] in_flight;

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
      .re   (fetch_link),
      .raddr(PageIdxW'(fetch_page)),
      .rdata(link_rdata)
  );

  // One read a cycle. A job's first page is not read when the port holds
  // it, its second page comes with the job, later ones through the links. A
  // job that reads nothing starts beside the last read of the job before it,
  // taking the page that job leaves its port as the held one.
  always_comb begin
    logic      active_last;
    egq_page_t active_page;
    active_last = fetch_active_q && fetch_index_q + 1'b1 >= fetch_job_q.pkt.pages;
    active_page = (fetch_index_q == EgqPagesW'(1)) ? fetch_job_q.pkt.next :
                  fetch_link_q ? link_rdata : fetch_page_q;
    if (active_last && fetch_job_q.port == fifo_job.port) begin
      fetch_hit = active_page == fifo_job.pkt.page;
    end else begin
      fetch_hit = tag_valid_q[fifo_job.port] && tag_page_q[fifo_job.port] == fifo_job.pkt.page;
    end
    fetch_free  = fetch_hit && fifo_job.pkt.pages == EgqPagesW'(1);
    fetch_start = fifo_job_valid && cmd_ready && (!fetch_active_q || (active_last && fetch_free));
    fetch_job   = fetch_active_q ? fetch_job_q : fifo_job;
    if (fetch_active_q) begin
      fetch_index = fetch_index_q;
      fetch_page  = active_page;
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

  // Pages leaving the queue in this cycle free their entries for the read
  // issued now, which lands two cycles later
  assign in_flight    = 3'(read_q) + 3'(data_q) + page_count - 3'(page_pop);
  assign fifo_job_pop = fetch_start && (fetch_step || fetch_active_q);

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
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= 3'(PageSlots))
  else $error("%0d pages in flight", in_flight);
`endif

endmodule
