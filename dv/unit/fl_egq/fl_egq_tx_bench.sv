// ============================================================================
// fl_egq_tx_bench.sv : transmit side alone, packets straight from jobs
// ============================================================================

module fl_egq_tx_bench (
    input  logic clk,
    input  logic start,
    output logic finished
);

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Flows = 8;
  localparam int PairsPerFlow = 60;
  localparam int FirstWord = 25;
  localparam int SecondWord = 4;
  localparam int PacketBytes = 64;
  localparam longint Timeout = 20000;

  typedef logic [PayloadBits-1:0] page_data_t;

  logic                          rst_n;
  logic                          wr_valid;
  logic                          wr_ready;
  page_data_t                    wr_data;
  egq_page_t                     wr_page;
  logic       [           1:0]   rd_valid;
  egq_page_t  [           1:0]   rd_page;
  page_data_t [           1:0]   rd_data;
  logic                          free_valid;
  egq_page_t                     free_page;
  logic                          init_valid;
  egq_page_t                     init_page;
  logic       [  EgqRefsW-1:0]   init_refs;
  logic       [           1:0]   rel_valid;
  logic                          rel_ready;
  egq_page_t  [           1:0]   rel_page;
  logic       [1:0][EgqRefsW-1:0] rel_count;
  logic                          job_valid;
  logic                          job_ready;
  fl_egq_job_t                   job;
  logic       [  NumPorts-1:0]   port_busy;
  logic                          tx_valid;
  fl_line_beat_t                 tx;
  fl_tx_event_t [          1:0]  tx_events;
  fl_egq_occ_t                   occ;
  logic                          drop_ready;
  logic                          walk_ready;

  // ==========================================================================
  // Transmit side with its buffer and release port
  // ==========================================================================

  fl_egq_buf #(
      .CFG(CFG)
  ) u_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (wr_valid),
      .wr_ready  (wr_ready),
      .wr_data   (wr_data),
      .wr_page   (wr_page),
      .rd_valid  (rd_valid),
      .rd_page   (rd_page),
      .rd_data   (rd_data),
      .free_valid(free_valid),
      .free_page (free_page)
  );

  fl_egq_free #(
      .CFG(CFG)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_valid (init_valid),
      .init_page  (init_page),
      .init_refs  (init_refs),
      .drop_valid (1'b0),
      .drop_ready (drop_ready),
      .drop_page  ('0),
      .walk_valid (1'b0),
      .walk_ready (walk_ready),
      .walk_page  ('0),
      .walk_pages ('0),
      .link_valid (1'b0),
      .link_prev  ('0),
      .link_page  ('0),
      .rel_valid  (rel_valid),
      .rel_ready  (rel_ready),
      .rel_page   (rel_page),
      .rel_count  (rel_count),
      .alloc_valid(wr_valid && wr_ready),
      .alloc_page (wr_page),
      .alloc_port ('0),
      .free_valid (free_valid),
      .free_page  (free_page),
      .occ        (occ)
  );

  fl_egq_tx #(
      .CFG  (CFG),
      .job_t(fl_egq_job_t)
  ) u_tx (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_valid    (job_valid),
      .job_ready    (job_ready),
      .job          (job),
      .port_busy    (port_busy),
      .link_valid   (1'b0),
      .link_prev    ('0),
      .link_page    ('0),
      .rd_valid     (rd_valid),
      .rd_page      (rd_page),
      .rd_data      (rd_data),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel_page     (rel_page),
      .rel_count    (rel_count),
      .tx_valid     (tx_valid),
      .tx_ready     (1'b1),
      .tx           (tx),
      .tx_port_ready('1),
      .tx_events    (tx_events),
      .sent_valid   (),
      .sent_port    (),
      .sent_bytes   ()
  );

  // ==========================================================================
  // Pages and packets
  // ==========================================================================

  // Every flow fills two fresh pages per visit: a packet from word 25 of the
  // first page into the second, then a packet inside the second. The flows
  // take turns on port 0, so each visit starts in a page the port does not
  // hold and leaves that page in its first cycle.
  fl_egq_job_t  jobs      [$];
  byte          expected  [$][$];
  int           sources   [$];
  page_data_t   page_words[egq_page_t];
  longint       cycle;
  int           received;
  longint       first_start;
  longint       last_start;

  function automatic void fail(string why);
    $display("FAIL: transmit bench: %s (cycle %0d)", why, cycle);
    $fatal(1);
  endfunction

  function automatic void add_packet(int src, egq_page_t first, egq_page_t second, int word,
                                     int pages);
    fl_egq_job_t j;
    byte         bytes[$];
    page_data_t  pair [2];
    pair[0] = page_words[first];
    pair[1] = page_words[second];
    for (int b = 0; b < PacketBytes; b++) begin
      int w;
      w = word + 1 + b / 8;
      bytes.push_back(pair[w/PayloadWords][(w%PayloadWords)*WordBits+(b%8)*8+:8]);
    end
    j.src       = card_t'(src);
    j.port      = '0;
    j.cls       = '0;
    j.pkt.page  = first;
    j.pkt.next  = second;
    j.pkt.word  = word_idx_t'(word);
    j.pkt.len   = len_t'(PacketBytes);
    j.pkt.pages = EgqPagesW'(pages);
    jobs.push_back(j);
    expected.push_back(bytes);
    sources.push_back(src);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Inputs change after the edge, and ready is the value sampled at it
  clocking cb @(posedge clk);
    default input #1step output #0.2;
    output wr_valid, wr_data, init_valid, init_page, init_refs, job_valid, job, port_busy;
    input wr_ready, wr_page, job_ready;
  endclocking

  // ==========================================================================
  // Sink: every packet in order, byte for byte, and the start rate
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && tx_valid) begin
      for (int k = 0; k < 2; k++) begin
        fl_seg_t s;
        s = tx.seg[k];
        if (!s.valid) begin
          continue;
        end
        if (received >= expected.size()) begin
          fail("packet beyond those sent");
        end
        if (!s.sop || !s.eop || s.empty != '0 || s.user.port != '0 ||
            int'(s.user.card) != sources[received]) begin
          fail($sformatf("packet %0d framed wrongly", received));
        end
        for (int b = 0; b < PacketBytes; b++) begin
          if (s.data[b*8+:8] != expected[received][b]) begin
            fail($sformatf("packet %0d byte %0d", received, b));
          end
        end
        if (received == 0) begin
          first_start = cycle;
        end
        last_start = cycle;
        received++;
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    egq_page_t pages[Flows][2*PairsPerFlow];
    real       rate;
    int        sent;
    longint    start_cycle;
    int        seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    process::self().srandom(seed);
    rst_n    = 1'b0;
    finished = 1'b0;
    cb.wr_valid   <= 1'b0;
    cb.init_valid <= 1'b0;
    cb.job_valid  <= 1'b0;
    cb.port_busy  <= '0;
    cycle      = 0;
    received   = 0;
    wait (start);
    repeat (4) @(cb);
    rst_n <= 1'b1;
    @(cb);

    // pages written one a cycle, each with its reference count
    for (int f = 0; f < Flows; f++) begin
      for (int i = 0; i < 2 * PairsPerFlow; i++) begin
        page_data_t data;
        for (int w = 0; w < PayloadWords; w++) begin
          data[w*WordBits+:WordBits] = {$urandom(), $urandom()};
        end
        cb.wr_valid <= 1'b1;
        cb.wr_data  <= data;
        do begin
          @(cb);
        end while (!cb.wr_ready);
        pages[f][i]            = cb.wr_page;
        page_words[cb.wr_page] = data;
        cb.wr_valid   <= 1'b0;
        cb.init_valid <= 1'b1;
        cb.init_page  <= cb.wr_page;
        cb.init_refs  <= EgqRefsW'((i % 2 == 0) ? 1 : 2);
        @(cb);
        cb.init_valid <= 1'b0;
      end
    end
    repeat (2) @(cb);
    if (occ.total_pages != EgqPageW'(Flows * 2 * PairsPerFlow)) begin
      fail($sformatf("%0d pages counted after the writes", occ.total_pages));
    end

    for (int v = 0; v < PairsPerFlow; v++) begin
      for (int f = 0; f < Flows; f++) begin
        add_packet(f, pages[f][2*v], pages[f][2*v+1], FirstWord, 2);
        add_packet(f, pages[f][2*v+1], pages[f][2*v+1], SecondWord, 1);
      end
    end

    // jobs back to back, one a cycle whenever taken
    cb.port_busy <= 8'b1;
    sent        = 0;
    start_cycle = cycle;
    while (sent < jobs.size()) begin
      cb.job_valid <= 1'b1;
      cb.job       <= jobs[sent];
      @(cb);
      if (cb.job_ready) begin
        sent++;
      end
    end
    cb.job_valid <= 1'b0;
    while (received < jobs.size()) begin
      @(cb);
      if (cycle - start_cycle > Timeout) begin
        fail($sformatf("%0d of %0d packets left", received, jobs.size()));
      end
    end

    // the port's last page goes back once the port is idle
    cb.port_busy <= '0;
    repeat (50) @(cb);
    if (occ.total_pages != '0) begin
      fail($sformatf("%0d pages not freed", occ.total_pages));
    end

    rate = real'(received) / real'(last_start - first_start + 1);
    $display("transmit side, 64-byte packets from alternating flows on one port: %0d in %0d cycles, %0.3f a cycle",
             received, last_start - first_start + 1, rate);
    if (rate < 0.99) begin
      fail($sformatf("%0.3f packets a cycle, below 0.99", rate));
    end
    finished = 1'b1;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(wr_valid)
    `FL_DIGEST(wr_data)
    `FL_DIGEST(init_valid)
    `FL_DIGEST(init_page)
    `FL_DIGEST(init_refs)
    `FL_DIGEST(job_valid)
    `FL_DIGEST(job)
    `FL_DIGEST(port_busy)
  end

endmodule
