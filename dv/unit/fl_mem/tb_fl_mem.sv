// ============================================================================
// tb_fl_mem.sv : fl_mem unit testbench
// ============================================================================

module tb_fl_mem;

  import fl_pkg::*;

  localparam int Pages = 1024;
  localparam int MaxVoqs = 32;
  localparam int Tags = FL_CFG.reads_per_port;
  localparam longint Watchdog = 400000;

  // ==========================================================================
  // Cell record of the bench model
  // ==========================================================================

  class cell_c;
    int                           page;
    int                           voq_index;
    fl_rd_req_t                   req;
    logic       [PayloadBits-1:0] payload;
    bit                           rerr;
    bit                           returned;
    bit                           freed;
  endclass

  // ==========================================================================
  // Design under test
  // ==========================================================================

  logic clk = 0;
  logic rst_n = 1;

  // reset is asserted by an edge before the first clock, so every
  // asynchronous flop starts from its reset value
  initial #0.5 rst_n = 0;

  logic         [1:0]         wr_req_valid;
  logic         [1:0]         wr_req_ready;
  fl_wr_req_t   [1:0]         wr_req;
  logic         [1:0]         wr_rsp_valid;
  logic         [1:0]         wr_rsp_ready;
  fl_wr_rsp_t   [1:0]         wr_rsp;
  logic                       rd_req_valid;
  logic                       rd_req_ready;
  fl_rd_req_t                 rd_req;
  logic                       dcell_valid;
  logic                       dcell_ready;
  fl_dcell_t                  dcell;
  logic                       free_valid;
  logic                       free_ready;
  page_t                      free_page;
  logic         [1:0]         mem_awvalid;
  logic         [1:0]         mem_awready;
  logic         [1:0][   6:0] mem_awid;
  logic         [1:0][  31:0] mem_awaddr;
  logic         [1:0][   7:0] mem_awlen;
  logic         [1:0][   2:0] mem_awsize;
  logic         [1:0][   1:0] mem_awburst;
  logic         [1:0]         mem_wvalid;
  logic         [1:0]         mem_wready;
  logic         [1:0][1023:0] mem_wdata;
  logic         [1:0][ 127:0] mem_wstrb;
  logic         [1:0]         mem_wlast;
  logic         [1:0]         mem_bvalid;
  logic         [1:0]         mem_bready;
  logic         [1:0][   6:0] mem_bid;
  logic         [1:0][   1:0] mem_bresp;
  logic         [1:0]         mem_arvalid;
  logic         [1:0]         mem_arready;
  logic         [1:0][   6:0] mem_arid;
  logic         [1:0][  31:0] mem_araddr;
  logic         [1:0][   7:0] mem_arlen;
  logic         [1:0][   2:0] mem_arsize;
  logic         [1:0][   1:0] mem_arburst;
  logic         [1:0]         mem_rvalid;
  logic         [1:0]         mem_rready;
  logic         [1:0][   6:0] mem_rid;
  logic         [1:0][1023:0] mem_rdata;
  logic         [1:0][   1:0] mem_rresp;
  logic         [1:0]         mem_rlast;
  fl_mem_stat_t               stat;

  fl_mem dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_req_valid(wr_req_valid),
      .wr_req_ready(wr_req_ready),
      .wr_req      (wr_req),
      .wr_rsp_valid(wr_rsp_valid),
      .wr_rsp_ready(wr_rsp_ready),
      .wr_rsp      (wr_rsp),
      .rd_req_valid(rd_req_valid),
      .rd_req_ready(rd_req_ready),
      .rd_req      (rd_req),
      .dcell_valid (dcell_valid),
      .dcell_ready (dcell_ready),
      .dcell       (dcell),
      .free_valid  (free_valid),
      .free_ready  (free_ready),
      .free_page   (free_page),
      .mem_awvalid (mem_awvalid),
      .mem_awready (mem_awready),
      .mem_awid    (mem_awid),
      .mem_awaddr  (mem_awaddr),
      .mem_awlen   (mem_awlen),
      .mem_awsize  (mem_awsize),
      .mem_awburst (mem_awburst),
      .mem_wvalid  (mem_wvalid),
      .mem_wready  (mem_wready),
      .mem_wdata   (mem_wdata),
      .mem_wstrb   (mem_wstrb),
      .mem_wlast   (mem_wlast),
      .mem_bvalid  (mem_bvalid),
      .mem_bready  (mem_bready),
      .mem_bid     (mem_bid),
      .mem_bresp   (mem_bresp),
      .mem_arvalid (mem_arvalid),
      .mem_arready (mem_arready),
      .mem_arid    (mem_arid),
      .mem_araddr  (mem_araddr),
      .mem_arlen   (mem_arlen),
      .mem_arsize  (mem_arsize),
      .mem_arburst (mem_arburst),
      .mem_rvalid  (mem_rvalid),
      .mem_rready  (mem_rready),
      .mem_rid     (mem_rid),
      .mem_rdata   (mem_rdata),
      .mem_rresp   (mem_rresp),
      .mem_rlast   (mem_rlast),
      .stat        (stat)
  );

  // ==========================================================================
  // Memory models
  // ==========================================================================

  int mode, lat_min, lat_max, ready_pct, beat_pct, rerr_pct, berr_pct, batch;

  for (genvar p = 0; p < 2; p++) begin : g_mem
    tb_fl_mem_axi #(
        .Port(p)
    ) u_mem (
        .clk      (clk),
        .rst_n    (rst_n),
        .mode     (mode),
        .lat_min  (lat_min),
        .lat_max  (lat_max),
        .ready_pct(ready_pct),
        .beat_pct (beat_pct),
        .rerr_pct (rerr_pct),
        .berr_pct (berr_pct),
        .batch    (batch),
        .awvalid  (mem_awvalid[p]),
        .awready  (mem_awready[p]),
        .awid     (mem_awid[p]),
        .awaddr   (mem_awaddr[p]),
        .awlen    (mem_awlen[p]),
        .wvalid   (mem_wvalid[p]),
        .wready   (mem_wready[p]),
        .wdata    (mem_wdata[p]),
        .wstrb    (mem_wstrb[p]),
        .wlast    (mem_wlast[p]),
        .bvalid   (mem_bvalid[p]),
        .bready   (mem_bready[p]),
        .bid      (mem_bid[p]),
        .bresp    (mem_bresp[p]),
        .arvalid  (mem_arvalid[p]),
        .arready  (mem_arready[p]),
        .arid     (mem_arid[p]),
        .araddr   (mem_araddr[p]),
        .arlen    (mem_arlen[p]),
        .rvalid   (mem_rvalid[p]),
        .rready   (mem_rready[p]),
        .rid      (mem_rid[p]),
        .rdata    (mem_rdata[p]),
        .rresp    (mem_rresp[p]),
        .rlast    (mem_rlast[p])
    );
  end

  always #1 clk = !clk;

  // ==========================================================================
  // Bench state
  // ==========================================================================

  // knobs of the bench side
  int                           nvoqs;
  int                           rd_pct;
  int                           dcell_pct;
  int                           free_pct;
  int                           rsp_pct;
  int                           void_pct;
  int                           partial_pct;
  bit                           writes_on;
  bit                           reads_on;
  int                           write_budget;

  fl_voq_t                      voqs            [ MaxVoqs];
  int                           voq_index       [fl_voq_t];
  fcc_t                         voq_fcc         [ MaxVoqs];
  int                           ready_pages     [ MaxVoqs] [$];
  cell_c                        expect_q        [ MaxVoqs] [$];
  cell_c                        by_page         [int];
  cell_c                        by_id           [       2] [int];
  int                           pool            [       2] [$];
  logic       [PayloadBits-1:0] content         [int];
  bit                           page_err        [int];
  int                           page_bursts     [int];
  fl_wr_req_t                   wr_beats        [       2] [$];
  int                           rsp_expect      [       2] [$];
  fl_wr_rsp_t                   rsp_expect_v    [       2] [$];
  bit                           bresp_seen      [       2] [$];

  longint                       cycle;
  longint                       cells_out;
  longint                       cells_in;
  longint                       frees;
  longint                       rd_err_events;
  longint                       rd_err_expected;
  longint                       wr_err_events;
  longint                       wr_err_expected;
  longint                       first_out_cycle;
  longint                       last_out_cycle;
  int                           errors;

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  task automatic fail(string msg);
    $display("FAIL: %s (cycle %0d)", msg, cycle);
    $fatal(1, "FAIL: %s", msg);
  endtask

  function automatic logic [1023:0] random_beat();
    logic [1023:0] b;
    for (int i = 0; i < 32; i++) b[i*32+:32] = $urandom;
    return b;
  endfunction

  // Bench model of the page after a write beat with strobes
  function automatic void model_write(int page, bit half, logic [1023:0] data, logic [127:0] strb);
    logic [PayloadBits-1:0] c;
    c = content.exists(page) ? content[page] : '0;
    for (int b = 0; b < 128; b++) begin
      int byte_index;
      byte_index = (half ? 128 : 0) + b;
      if (strb[b] && byte_index < PayloadBits / 8) c[byte_index*8+:8] = data[b*8+:8];
    end
    content[page] = c;
  endfunction

  // ==========================================================================
  // Write stimulus
  // ==========================================================================

  function automatic fl_wr_req_t make_beat(int page, bit half, bit last, logic [127:0] strb,
                                           commit_tag_t tag);
    fl_wr_req_t w;
    w.data = random_beat();
    w.strb = strb;
    w.page = page_t'(page);
    w.half = half;
    w.last = last;
    w.tag  = tag;
    return w;
  endfunction

  function automatic void plan_page(int port);
    int                  page;
    logic        [127:0] full_lower;
    logic        [127:0] full_upper;
    commit_tag_t         tag;
    int                  shape;
    page = pool[port].pop_front();
    full_lower = '1;
    full_upper = {16'h0000, {112{1'b1}}};
    shape = $urandom_range(2);
    page_bursts[page] = 0;
    page_err[page] = 0;
    content.delete(page);
    tag = commit_tag_t'($urandom);
    if (shape == 0) begin
      wr_beats[port].push_back(make_beat(page, 0, 0, full_lower, tag));
      wr_beats[port].push_back(make_beat(page, 1, 1, full_upper, tag));
      page_bursts[page] += 1;
    end else begin
      wr_beats[port].push_back(make_beat(page, 0, 1, full_lower, tag));
      wr_beats[port].push_back(make_beat(page, 1, 1, full_upper, tag));
      page_bursts[page] += 2;
    end
    if (chance(partial_pct)) begin
      logic [127:0] strb;
      bit half;
      half = $urandom_range(1);
      for (int i = 0; i < 4; i++) strb[i*32+:32] = $urandom;
      if (half) strb = strb & full_upper;
      wr_beats[port].push_back(make_beat(page, half, 1, strb, tag));
      page_bursts[page] += 1;
    end
    write_budget--;
  endfunction

  // ==========================================================================
  // Drivers, after the edge
  // ==========================================================================

  logic [1:0] wr_fired;
  logic       rd_fired;
  int         rd_voq;

  always @(negedge clk) begin
    if (!rst_n) begin
      wr_req_valid <= '0;
      rd_req_valid <= 0;
      dcell_ready  <= 0;
      free_ready   <= 0;
      wr_rsp_ready <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (writes_on && write_budget > 0 && wr_beats[p].size() < 4 && pool[p].size() > 0) begin
          plan_page(p);
        end
        if (!wr_req_valid[p] || wr_fired[p]) begin
          if (wr_beats[p].size() > 0 && chance(90)) begin
            fl_wr_req_t w;
            w = wr_beats[p].pop_front();
            model_write(int'(w.page), w.half, w.data, w.strb);
            if (w.last) begin
              fl_wr_rsp_t r;
              r.tag  = w.tag;
              r.page = w.page;
              r.err  = 0;
              rsp_expect_v[p].push_back(r);
            end
            wr_req[p]       <= w;
            wr_req_valid[p] <= 1;
          end else begin
            wr_req_valid[p] <= 0;
          end
        end
      end
      if (!rd_req_valid || rd_fired) begin
        rd_req_valid <= 0;
        if (reads_on && chance(rd_pct)) begin
          int cands[$];
          cands.delete();
          for (int v = 0; v < nvoqs; v++) if (ready_pages[v].size() > 0) cands.push_back(v);
          if (cands.size() > 0) begin
            cell_c      c;
            fl_rd_req_t r;
            int         v;
            v           = cands[$urandom_range(cands.size()-1)];
            c           = new();
            c.page      = ready_pages[v].pop_front();
            c.voq_index = v;
            r.page      = page_t'(c.page);
            r.voq       = voqs[v];
            r.fcc       = voq_fcc[v]++;
            r.first_off = word_idx_t'($urandom);
            r.fill      = word_idx_t'($urandom_range(29) + 1);
            r.void_cell = page_err[c.page] || chance(void_pct);
            c.req       = r;
            c.payload   = content[c.page];
            if (by_page.exists(c.page)) fail($sformatf("page %0d read twice", c.page));
            by_page[c.page] = c;
            expect_q[v].push_back(c);
            rd_req       <= r;
            rd_req_valid <= 1;
            cells_in++;
          end
        end
      end
      dcell_ready  <= chance(dcell_pct);
      free_ready   <= chance(free_pct);
      wr_rsp_ready <= {chance(rsp_pct), chance(rsp_pct)};
    end
  end

  // ==========================================================================
  // Monitors, at the edge
  // ==========================================================================

  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) fail("watchdog");
    wr_fired = wr_req_valid & wr_req_ready;
    rd_fired = rd_req_valid && rd_req_ready;
    if (rst_n) begin
      for (int p = 0; p < 2; p++) begin
        if (mem_bvalid[p] && mem_bready[p]) begin
          bresp_seen[p].push_back(mem_bresp[p][1]);
          if (mem_bresp[p][1]) wr_err_expected++;
        end
        if (wr_rsp_valid[p] && wr_rsp_ready[p]) begin
          fl_wr_rsp_t e;
          bit         be;
          if (rsp_expect_v[p].size() == 0) fail("write response with none expected");
          e  = rsp_expect_v[p].pop_front();
          be = bresp_seen[p].pop_front();
          if (wr_rsp[p].tag != e.tag || wr_rsp[p].page != e.page || wr_rsp[p].err != be)
            fail($sformatf(
                 "port %0d write response {%0d,%0d,%0d} expected {%0d,%0d,%0d}",
                 p,
                 wr_rsp[p].tag,
                 wr_rsp[p].page,
                 wr_rsp[p].err,
                 e.tag,
                 e.page,
                 be
                 ));
          if (be) page_err[int'(e.page)] = 1;
          page_bursts[int'(e.page)]--;
          if (page_bursts[int'(e.page)] == 0) begin
            int v;
            v = $urandom_range(nvoqs - 1);
            ready_pages[v].push_back(int'(e.page));
          end
        end
        if (mem_arvalid[p] && mem_arready[p]) begin
          int page;
          page = int'(mem_araddr[p] >> 8);
          if (!by_page.exists(page)) fail($sformatf("read of page %0d not requested", page));
          if (page % 2 != p) fail("read on the wrong port");
          by_id[p][int'(mem_arid[p])] = by_page[page];
        end
        if (mem_rvalid[p] && mem_rready[p]) begin
          cell_c c;
          if (!by_id[p].exists(int'(mem_rid[p]))) fail("read data for an unknown ID");
          c = by_id[p][int'(mem_rid[p])];
          if (mem_rresp[p][1]) c.rerr = 1;
          if (mem_rlast[p]) begin
            c.returned = 1;
            by_id[p].delete(int'(mem_rid[p]));
            if (c.rerr) rd_err_expected++;
          end
        end
      end
      if (free_valid && free_ready) begin
        cell_c c;
        int    page;
        page = int'(free_page);
        if (!by_page.exists(page)) fail($sformatf("free of page %0d not in flight", page));
        c = by_page[page];
        if (!c.returned) fail($sformatf("page %0d freed before its data returned", page));
        if (c.freed) fail($sformatf("page %0d freed twice", page));
        c.freed = 1;
        by_page.delete(page);
        pool[page%2].push_back(page);
        frees++;
      end
      if (dcell_valid && dcell_ready) begin
        cell_c c;
        int    v;
        if (!voq_index.exists(dcell.voq)) fail("cell of an unknown VOQ");
        v = voq_index[dcell.voq];
        if (expect_q[v].size() == 0) fail($sformatf("cell of VOQ %0d not expected", v));
        c = expect_q[v].pop_front();
        if (!c.returned) fail("cell released before its data returned");
        if (dcell.fcc != c.req.fcc)
          fail($sformatf("VOQ %0d fcc %0d expected %0d (order)", v, dcell.fcc, c.req.fcc));
        if (dcell.first_off != c.req.first_off || dcell.fill != c.req.fill)
          fail("first_off or fill differ");
        if (dcell.void_cell != (c.req.void_cell || c.rerr))
          fail($sformatf("void %0d expected %0d", dcell.void_cell, c.req.void_cell || c.rerr));
        if (!c.rerr && dcell.payload != c.payload)
          fail($sformatf("payload of page %0d differs", c.page));
        cells_out++;
        if (first_out_cycle < 0) first_out_cycle = cycle;
        last_out_cycle = cycle;
      end
      if (stat.rd_err) rd_err_events++;
      if (stat.wr_err) wr_err_events++;
    end
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  task automatic clear_model();
    for (int v = 0; v < MaxVoqs; v++) begin
      ready_pages[v].delete();
      expect_q[v].delete();
    end
    by_page.delete();
    by_id[0].delete();
    by_id[1].delete();
    for (int p = 0; p < 2; p++) begin
      pool[p].delete();
      wr_beats[p].delete();
      rsp_expect_v[p].delete();
      bresp_seen[p].delete();
    end
    for (int i = 0; i < Pages; i++) pool[i%2].push_back(i);
    page_bursts.delete();
    rd_err_events   = 0;
    rd_err_expected = 0;
    wr_err_events   = 0;
    wr_err_expected = 0;
  endtask

  task automatic do_reset(int cycles);
    @(negedge clk);
    rst_n = 0;
    repeat (cycles) @(posedge clk);
    clear_model();
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic set_voqs(int n);
    nvoqs = n;
    voq_index.delete();
    for (int v = 0; v < n; v++) begin
      fl_voq_t q;
      do begin
        q = fl_voq_t'($urandom);
      end while (voq_index.exists(
          q
      ));
      voqs[v]      = q;
      voq_fcc[v]   = fcc_t'($urandom);
      voq_index[q] = v;
    end
  endtask

  task automatic set_mem(int m, int lmin, int lmax, int rdy, int beat, int rerr, int berr);
    mode      = m;
    lat_min   = lmin;
    lat_max   = lmax;
    ready_pct = rdy;
    beat_pct  = beat;
    rerr_pct  = rerr;
    berr_pct  = berr;
  endtask

  task automatic set_bench(int rd, int dc, int fr, int rs, int vd, int part);
    rd_pct      = rd;
    dcell_pct   = dc;
    free_pct    = fr;
    rsp_pct     = rs;
    void_pct    = vd;
    partial_pct = part;
  endtask

  function automatic int pending();
    int n;
    n = 0;
    for (int v = 0; v < nvoqs; v++) n += expect_q[v].size() + ready_pages[v].size();
    return n + by_page.num();
  endfunction

  task automatic drain(string name);
    longint start;
    start = cycle;
    while (write_budget > 0 || wr_beats[0].size() > 0 || wr_beats[1].size() > 0 ||
           pending() > 0 || wr_req_valid != 0 || rd_req_valid) begin
      @(posedge clk);
      if (cycle - start > 150000) fail($sformatf("phase %s did not drain", name));
    end
    repeat (8) @(posedge clk);
    if (rd_err_events != rd_err_expected)
      fail($sformatf("%s: %0d read error pulses, expected %0d", name, rd_err_events, rd_err_expected
           ));
    if (wr_err_events != wr_err_expected)
      fail($sformatf(
           "%s: %0d write error pulses, expected %0d", name, wr_err_events, wr_err_expected));
    $display("phase %-11s done: cells %0d frees %0d read errors %0d write errors %0d cycle %0d",
             name, cells_out, frees, rd_err_expected, wr_err_expected, cycle);
  endtask

  // Writes every page first, then reads with pages of each VOQ alternating ports
  task automatic prewrite(int n);
    int evens[$];
    int odds [$];
    reads_on     = 0;
    writes_on    = 1;
    write_budget = n;
    while (write_budget > 0 || wr_beats[0].size() > 0 || wr_beats[1].size() > 0 ||
           rsp_expect_v[0].size() > 0 || rsp_expect_v[1].size() > 0)
      @(posedge clk);
    writes_on = 0;
    for (int v = 0; v < nvoqs; v++) begin
      while (ready_pages[v].size() > 0) begin
        int page;
        page = ready_pages[v].pop_front();
        if (page % 2 == 0) evens.push_back(page);
        else odds.push_back(page);
      end
    end
    for (int i = 0; evens.size() > 0 || odds.size() > 0; i++) begin
      int v;
      int page;
      v = (i / 2) % nvoqs;
      if ((i % 2 == 0 && evens.size() > 0) || odds.size() == 0) page = evens.pop_front();
      else page = odds.pop_front();
      ready_pages[v].push_back(page);
    end
  endtask

  task automatic rate_phase(string name, int voq_count, int n);
    real rate;
    set_voqs(voq_count);
    set_mem(2, 20, 20, 100, 100, 0, 0);
    set_bench(100, 100, 100, 100, 0, 0);
    prewrite(n);
    first_out_cycle = -1;
    cells_out = 0;
    reads_on = 1;
    drain(name);
    rate = real'(cells_out) / real'(last_out_cycle - first_out_cycle + 1);
    $display("phase %-11s rate %0.3f cells a cycle over %0d cells", name, rate, cells_out);
    if (rate < 0.95) fail($sformatf("%s: rate %0.3f below one cell a cycle", name, rate));
  endtask

  task automatic traffic_phase(string name, int n);
    writes_on    = 1;
    reads_on     = 1;
    write_budget = n;
    drain(name);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int seed;
    int reset_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    cycle = 0;
    cells_out = 0;
    first_out_cycle = -1;
    set_voqs(8);
    set_mem(0, 10, 40, 100, 100, 0, 0);
    set_bench(100, 100, 100, 100, 0, 0);
    batch = Tags;
    writes_on = 0;
    reads_on = 0;
    write_budget = 0;
    do_reset(5);

    // memory answering in the cycle after each beat, from an idle port
    set_voqs(4);
    set_mem(2, 0, 0, 100, 100, 0, 0);
    set_bench(100, 100, 100, 100, 0, 0);
    for (int i = 0; i < 8; i++) begin
      prewrite(1 + $urandom_range(3));
      repeat (10) @(posedge clk);
    end
    reads_on = 1;
    drain("fast");

    // one VOQ alone, then many, at one cell a cycle
    rate_phase("chain", 1, 600);
    rate_phase("spread", 16, 600);

    // reads returned in reverse order of issue, 128 gathered per port
    set_voqs(12);
    set_mem(1, 1, 4, 100, 100, 0, 0);
    set_bench(100, 100, 100, 100, 0, 0);
    prewrite(700);
    g_mem[0].u_mem.max_outstanding = 0;
    g_mem[1].u_mem.max_outstanding = 0;
    reads_on = 1;
    drain("reverse");
    // long random latency, out of order with interleaved beats, ports in turn
    set_voqs(1);
    set_mem(0, 300, 700, 100, 100, 0, 0);
    set_bench(100, 100, 100, 100, 0, 0);
    prewrite(800);
    reads_on = 1;
    drain("deep");
    $display("outstanding reached %0d and %0d", g_mem[0].u_mem.max_outstanding,
             g_mem[1].u_mem.max_outstanding);
    if (g_mem[0].u_mem.max_outstanding != Tags || g_mem[1].u_mem.max_outstanding != Tags)
      fail("128 reads outstanding not reached on both ports");

    // error responses and void requests
    set_voqs(10);
    set_mem(0, 0, 80, 80, 90, 5, 5);
    set_bench(70, 90, 90, 90, 5, 30);
    traffic_phase("errors", 1500);

    // backpressure everywhere, then a reset in mid-traffic
    set_voqs(24);
    set_mem(0, 1, 200, 60, 70, 2, 2);
    set_bench(60, 50, 60, 60, 3, 20);
    writes_on    = 1;
    reads_on     = 1;
    write_budget = 100000;
    reset_at     = 2000 + $urandom_range(3000);
    repeat (reset_at) @(posedge clk);
    $display("reset in mid-traffic at cycle %0d with %0d cells out", cycle, cells_out);
    writes_on = 0;
    reads_on  = 0;
    do_reset(3 + $urandom_range(5));
    set_voqs(24);
    traffic_phase("after_reset", 2000);

    set_mem(0, 0, 120, 70, 80, 3, 3);
    set_bench(80, 70, 80, 80, 3, 20);
    traffic_phase("random", 3000);

    $display("cells %0d frees %0d cycles %0d", cells_out, frees, cycle);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(wr_req_valid)
    `FL_DIGEST(wr_req)
    `FL_DIGEST(wr_rsp_ready)
    `FL_DIGEST(rd_req_valid)
    `FL_DIGEST(rd_req)
    `FL_DIGEST(dcell_ready)
    `FL_DIGEST(free_ready)
    `FL_DIGEST(mem_awready)
    `FL_DIGEST(mem_wready)
    `FL_DIGEST(mem_bvalid)
    `FL_DIGEST(mem_bid)
    `FL_DIGEST(mem_bresp)
    `FL_DIGEST(mem_arready)
    `FL_DIGEST(mem_rvalid)
    `FL_DIGEST(mem_rid)
    `FL_DIGEST(mem_rdata)
    `FL_DIGEST(mem_rresp)
    `FL_DIGEST(mem_rlast)
  end

endmodule
