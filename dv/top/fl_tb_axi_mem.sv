// ============================================================================
// fl_tb_axi_mem.sv : AXI4 subordinate pair for the external pages
// ============================================================================

module fl_tb_axi_mem #(
  parameter int FIC = 0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic [1:0]            mem_awvalid,
  output logic [1:0]            mem_awready,
  input  logic [1:0][6:0]       mem_awid,
  input  logic [1:0][31:0]      mem_awaddr,
  input  logic [1:0][7:0]       mem_awlen,
  input  logic [1:0][2:0]       mem_awsize,
  input  logic [1:0][1:0]       mem_awburst,
  input  logic [1:0]            mem_wvalid,
  output logic [1:0]            mem_wready,
  input  logic [1:0][1023:0]    mem_wdata,
  input  logic [1:0][127:0]     mem_wstrb,
  input  logic [1:0]            mem_wlast,
  output logic [1:0]            mem_bvalid,
  input  logic [1:0]            mem_bready,
  output logic [1:0][6:0]       mem_bid,
  output logic [1:0][1:0]       mem_bresp,
  input  logic [1:0]            mem_arvalid,
  output logic [1:0]            mem_arready,
  input  logic [1:0][6:0]       mem_arid,
  input  logic [1:0][31:0]      mem_araddr,
  input  logic [1:0][7:0]       mem_arlen,
  input  logic [1:0][2:0]       mem_arsize,
  input  logic [1:0][1:0]       mem_arburst,
  output logic [1:0]            mem_rvalid,
  input  logic [1:0]            mem_rready,
  output logic [1:0][6:0]       mem_rid,
  output logic [1:0][1023:0]    mem_rdata,
  output logic [1:0][1:0]       mem_rresp,
  output logic [1:0]            mem_rlast
);

  import fl_tb_pkg::*;

  localparam int Ports = 2;
  localparam int MaxReads = 128;
  localparam int ReverseBatch = 16;
  localparam int ReverseWait = 400;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  typedef struct {
    logic [31:0] addr;
    int          beats;
    int          done;
  } aw_t;

  typedef struct {
    int     id;
    int     addr;
    int     order;
    longint due;
    bit     err;
  } rd_t;

  typedef struct {
    longint due;
    bit     err;
  } wr_rsp_t;

  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    logic          last;
  } w_t;

  // ==========================================================================
  // State
  // ==========================================================================

  logic [1023:0] store[longint];
  aw_t           aw_q     [Ports][$];
  w_t            w_q      [Ports][$];
  wr_rsp_t       b_q      [Ports][$];
  rd_t           rd_q     [Ports][$];
  bit            id_busy  [Ports][MaxReads];
  int            read_page[Ports][MaxReads];
  int            pages_read[Ports][int];
  rd_t           r_cur    [Ports];
  int            r_beat   [Ports];
  bit            r_active [Ports];

  int            wr_errors;
  int            rd_errors;
  int            reads;
  int            writes;
  int            peak_reads;
  int            reverse_seen;
  int            since_reset;

  // Reads returned in reverse order of issue, four in a row
  localparam int ReverseRun = 4;
  int            last_order [Ports];
  int            reverse_run[Ports];
  int            cov_reverse;

  function automatic int latency();
    return $urandom_range(fl_tb_cfg::mem_lat_max, fl_tb_cfg::mem_lat_min);
  endfunction

  function automatic bit ready_draw();
    return fl_tb_cfg::urand() < fl_tb_cfg::mem_ready;
  endfunction

  // ==========================================================================
  // Read selection: random among due reads, or newest first
  // ==========================================================================

  function automatic int pick_read(int p);
    int due_count = 0;
    int choice;
    if (rd_q[p].size() == 0) return -1;
    if (fl_tb_cfg::axi_reverse != 0) begin
      if (rd_q[p].size() < ReverseBatch && fl_tb_cfg::now < rd_q[p][0].due + ReverseWait) return -1;
      return rd_q[p].size() - 1;
    end
    for (int i = 0; i < rd_q[p].size(); i++) if (rd_q[p][i].due <= fl_tb_cfg::now) due_count++;
    if (due_count == 0) return -1;
    choice = $urandom_range(due_count - 1, 0);
    for (int i = 0; i < rd_q[p].size(); i++) begin
      if (rd_q[p][i].due <= fl_tb_cfg::now) begin
        if (choice == 0) return i;
        choice--;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // One port per cycle
  // ==========================================================================

  task automatic port_cycle(int p);
    // write address
    if (mem_awvalid[p] && mem_awready[p]) begin
      aw_t a;
      if (mem_awid[p] != '0) fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: awid %0d", FIC, p, mem_awid[p]));
      if (mem_awlen[p] > 1 || mem_awsize[p] != 3'd7 || mem_awburst[p] != 2'd1 || mem_awaddr[p][6:0] != '0)
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: write burst addr %h len %0d size %0d burst %0d", FIC, p,
                                  mem_awaddr[p], mem_awlen[p], mem_awsize[p], mem_awburst[p]));
      if (mem_awaddr[p][8] != p[0])
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: page address %h on the wrong port", FIC, p, mem_awaddr[p]));
      if (mem_awlen[p] == 1 && mem_awaddr[p][7])
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: write burst at %h crosses a page", FIC, p, mem_awaddr[p]));
      if (pages_read[p].exists(int'(mem_awaddr[p] >> 8)))
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: page %h written while its read is outstanding", FIC, p,
                                  mem_awaddr[p] >> 8));
      a.addr  = mem_awaddr[p];
      a.beats = int'(mem_awlen[p]) + 1;
      a.done  = 0;
      aw_q[p].push_back(a);
      writes++;
    end

    // write data, applied once its address is known
    if (mem_wvalid[p] && mem_wready[p]) begin
      w_t w;
      w.data = mem_wdata[p];
      w.strb = mem_wstrb[p];
      w.last = mem_wlast[p];
      w_q[p].push_back(w);
    end
    while (aw_q[p].size() > 0 && w_q[p].size() > 0) begin
      w_t            w = w_q[p].pop_front();
      longint        beat_addr = longint'(aw_q[p][0].addr >> 7) + aw_q[p][0].done;
      logic [1023:0] old = store.exists(beat_addr) ? store[beat_addr] : '0;
      bit            last = aw_q[p][0].done + 1 == aw_q[p][0].beats;
      if (beat_addr[0] && w.strb[127:112] != '0)
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: bytes 240 to 255 of page %h written", FIC, p,
                                  beat_addr >> 1));
      if (w.last != last)
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: wlast %0d on beat %0d of %0d", FIC, p, w.last,
                                  aw_q[p][0].done + 1, aw_q[p][0].beats));
      for (int b = 0; b < 128; b++) if (w.strb[b]) old[b*8+:8] = w.data[b*8+:8];
      store[beat_addr] = old;
      aw_q[p][0].done++;
      if (last) begin
        wr_rsp_t r;
        void'(aw_q[p].pop_front());
        r.due = fl_tb_cfg::now + latency() / 4;
        r.err = fl_tb_cfg::mem_wr_err > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::mem_wr_err;
        b_q[p].push_back(r);
      end
    end

    // write response
    if (mem_bvalid[p] && mem_bready[p]) mem_bvalid[p] <= 1'b0;
    if ((!mem_bvalid[p] || mem_bready[p]) && b_q[p].size() > 0 && b_q[p][0].due <= fl_tb_cfg::now &&
        ready_draw()) begin
      wr_rsp_t r = b_q[p].pop_front();
      mem_bvalid[p] <= 1'b1;
      mem_bid[p]    <= '0;
      mem_bresp[p]  <= r.err ? RespSlverr : RespOkay;
      if (r.err) wr_errors++;
    end

    // read address
    if (mem_arvalid[p] && mem_arready[p]) begin
      rd_t r;
      int  id = int'(mem_arid[p]);
      if (mem_arlen[p] != 8'd1 || mem_arsize[p] != 3'd7 || mem_arburst[p] != 2'd1 || mem_araddr[p][7:0] != '0)
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: read burst addr %h len %0d size %0d burst %0d", FIC, p,
                                  mem_araddr[p], mem_arlen[p], mem_arsize[p], mem_arburst[p]));
      if (mem_araddr[p][8] != p[0])
        fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: page address %h on the wrong port", FIC, p, mem_araddr[p]));
      if (id_busy[p][id]) fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: read ID %0d reused while outstanding", FIC, p, id));
      id_busy[p][id] = 1'b1;
      r.id   = id;
      r.order = reads;
      r.addr = int'(mem_araddr[p] >> 8);
      r.due  = fl_tb_cfg::now + latency();
      r.err  = fl_tb_cfg::mem_rd_err > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::mem_rd_err;
      read_page[p][id] = r.addr;
      if (pages_read[p].exists(r.addr)) pages_read[p][r.addr]++;
      else pages_read[p][r.addr] = 1;
      rd_q[p].push_back(r);
      reads++;
      if (rd_q[p].size() > MaxReads) fl_tb_cfg::fail($sformatf("FIC %0d mem %0d: over 128 reads outstanding", FIC, p));
      if (rd_q[p].size() > peak_reads) peak_reads = rd_q[p].size();
    end

    // read data, two beats per burst
    if (mem_rvalid[p] && mem_rready[p]) begin
      mem_rvalid[p] <= 1'b0;
      if (mem_rlast[p]) begin
        id_busy[p][r_cur[p].id] = 1'b0;
        if (--pages_read[p][r_cur[p].addr] == 0) pages_read[p].delete(r_cur[p].addr);
        r_active[p] = 1'b0;
      end
    end
    if ((!mem_rvalid[p] || mem_rready[p]) && ready_draw()) begin
      if (!r_active[p]) begin
        int i = pick_read(p);
        if (i >= 0) begin
          if (fl_tb_cfg::axi_reverse != 0 && i > 0) reverse_seen++;
          r_cur[p] = rd_q[p][i];
          rd_q[p].delete(i);
          reverse_run[p] = r_cur[p].order < last_order[p] ? reverse_run[p] + 1 : 1;
          last_order[p] = r_cur[p].order;
          if (reverse_run[p] == ReverseRun) cov_reverse++;
          r_active[p] = 1'b1;
          r_beat[p] = 0;
        end
      end
      if (r_active[p] && r_beat[p] < 2) begin
        longint        beat_addr = longint'(r_cur[p].addr) * 2 + r_beat[p];
        logic [1023:0] data = store.exists(beat_addr) ? store[beat_addr] : '0;
        bit            last = r_beat[p] == 1;
        mem_rvalid[p] <= 1'b1;
        mem_rid[p]    <= r_cur[p].id[6:0];
        mem_rdata[p]  <= data;
        mem_rlast[p]  <= last;
        mem_rresp[p]  <= (last && r_cur[p].err) ? RespSlverr : RespOkay;
        if (last && r_cur[p].err) rd_errors++;
        r_beat[p]++;
      end
    end

    mem_awready[p] <= ready_draw();
    mem_wready[p]  <= ready_draw();
    mem_arready[p] <= ready_draw();
  endtask

  // ==========================================================================
  // Cycle
  // ==========================================================================

  // In reset tests every request channel is ready in reset and in the first
  // cycles after it, so a request made there would be taken
  initial begin
    wr_errors    = 0;
    rd_errors    = 0;
    reads        = 0;
    writes       = 0;
    peak_reads   = 0;
    reverse_seen = 0;
    since_reset  = 0;
    cov_reverse  = 0;
    for (int p = 0; p < Ports; p++) begin
      r_active[p]    = 1'b0;
      last_order[p]  = 0;
      reverse_run[p] = 0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset = 0;
      mem_awready <= {Ports{fl_tb_cfg::reset_offer != 0}};
      mem_wready  <= {Ports{fl_tb_cfg::reset_offer != 0}};
      mem_arready <= {Ports{fl_tb_cfg::reset_offer != 0}};
      mem_bvalid  <= '0;
      mem_rvalid  <= '0;
      mem_bid     <= '0;
      mem_bresp   <= '0;
      mem_rid     <= '0;
      mem_rdata   <= '0;
      mem_rresp   <= '0;
      mem_rlast   <= '0;
      for (int p = 0; p < Ports; p++) begin
        aw_q[p].delete();
        w_q[p].delete();
        b_q[p].delete();
        rd_q[p].delete();
        pages_read[p].delete();
        r_active[p] = 1'b0;
        for (int i = 0; i < MaxReads; i++) id_busy[p][i] = 1'b0;
      end
    end else begin
      for (int p = 0; p < Ports; p++) port_cycle(p);
      if (fl_tb_cfg::reset_offer != 0 && since_reset < 3) begin
        mem_awready <= '1;
        mem_wready  <= '1;
        mem_arready <= '1;
      end
      if (since_reset < 1000) since_reset++;
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  fl_tb_cover_event #(.NAME("axi_reverse")) u_cov_reverse (.clk(clk), .count(cov_reverse));
  fl_tb_cover_event #(.NAME("err_mem_write")) u_cov_wr_err (.clk(clk), .count(wr_errors));
  fl_tb_cover_event #(.NAME("err_mem_read")) u_cov_rd_err (.clk(clk), .count(rd_errors));

endmodule
