// ============================================================================
// tb_fl_mem_spec.sv : specification testbench of the memory interface
// ============================================================================

module tb_fl_mem_spec;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Ports = 2;
  localparam int MaxReads = CFG.reads_per_port;
  localparam int PagePool = 1024;
  localparam int Voqs = 8;
  localparam longint WatchdogCycles = 400000;
  localparam int DrainLimit = 20000;
  localparam logic [1:0] RespOkay = 2'd0;
  localparam logic [1:0] RespSlverr = 2'd2;
  localparam logic [1:0] RespDecerr = 2'd3;

  // ==========================================================================
  // Clock, reset and failure
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return low + $urandom % (high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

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

  fl_mem #(
      .CFG(CFG)
  ) dut (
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
  // Knobs set by the test sequence
  // ==========================================================================

  int unsigned wr_ready_percent = 100;  // awready, wready
  int unsigned rsp_ready_percent = 100;  // wr_rsp_ready
  int unsigned ar_ready_percent = 100;
  int unsigned dcell_ready_percent = 100;
  int unsigned free_ready_percent = 100;
  int unsigned wr_err_percent = 0;
  int unsigned rd_err_percent = 0;
  int unsigned b_delay_min = 1;
  int unsigned b_delay_max = 8;
  int unsigned r_delay_min = 2;
  int unsigned r_delay_max = 40;
  int unsigned r_gap_percent = 10;
  bit          r_interleave = 1'b0;
  bit          hold_reads = 1'b0;

  typedef enum int {
    RETURN_RANDOM,
    RETURN_NEWEST,
    RETURN_OLDEST
  } return_mode_e;
  return_mode_e return_mode = RETURN_RANDOM;

  // ==========================================================================
  // Page pool and memory image
  // ==========================================================================

  typedef enum int {
    PAGE_IDLE,
    PAGE_WRITING,
    PAGE_READING
  } page_state_e;

  page_state_e          page_state [PagePool];
  int                   page_writes[PagePool];
  logic        [2047:0] mem_image  [int];

  function automatic logic [2047:0] random_page();
    logic [2047:0] value;
    for (int i = 0; i < 64; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [2047:0] image(int page);
    if (!mem_image.exists(page)) mem_image[page] = random_page();
    return mem_image[page];
  endfunction

  // Idle page of the wanted port parity, or -1
  function automatic int idle_page(int port);
    int page;
    for (int tries = 0; tries < 64; tries++) begin
      page = 2 * pick(0, PagePool / 2 - 1) + port;
      if (page_state[page] == PAGE_IDLE) return page;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Write side: stimulus, AXI memory and response checks
  // ==========================================================================

  typedef struct {
    int            page;
    bit            half;
    int            beats;
    logic [1023:0] data[2];
    logic [127:0]  strb[2];
    commit_tag_t   tag;
    bit            err;
  } burst_t;

  typedef struct {
    logic [31:0] addr;
    int          beats;
  } aw_beat_t;

  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    bit            last;
  } w_beat_t;

  typedef struct {
    longint     due;
    logic [1:0] resp;
  } b_entry_t;

  burst_t wr_stim[Ports][$];  // not yet offered in full
  int wr_beat[Ports];  // next beat of wr_stim head
  burst_t wr_sent[Ports][$];  // offered, awaiting AW and W
  burst_t wr_applied[Ports][$];  // in memory, awaiting wr_rsp
  aw_beat_t aw_seen[Ports][$];
  w_beat_t w_seen[Ports][$];
  b_entry_t b_pending[Ports][$];
  bit b_answered[Ports][$];  // bresp errors in B order
  int bursts_checked = 0;
  int wr_errors_sent = 0;
  int wr_err_pulses = 0;

  function automatic void new_burst(int port);
    burst_t burst;
    int     page;
    page = idle_page(port);
    if (page < 0) return;
    burst.page  = page;
    burst.beats = chance(30) ? 2 : 1;
    burst.half  = burst.beats == 2 ? 1'b0 : 1'(pick(0, 1));
    burst.tag   = commit_tag_t'($urandom);
    burst.err   = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 32; i++) burst.data[b][32*i+:32] = $urandom;
      case (pick(
          0, 3
      ))
        0: burst.strb[b] = '1;
        1: burst.strb[b] = {$urandom, $urandom, $urandom, $urandom};
        2: begin
          burst.strb[b] = '0;
          for (int w = pick(0, 15), last = pick(w, 15); w <= last; w++) burst.strb[b][8*w+:8] = '1;
        end
        default: burst.strb[b] = {112'h0, 16'hFF00};
      endcase
    end
    // page bytes 240 to 255 are never written
    if (burst.beats == 2) burst.strb[1][127:112] = '0;
    else if (burst.half) burst.strb[0][127:112] = '0;
    page_state[page] = PAGE_WRITING;
    page_writes[page]++;
    wr_stim[port].push_back(burst);
  endfunction

  function automatic void apply_write(int port, burst_t burst);
    logic [2047:0] value;
    int            base;
    value = image(burst.page);
    for (int b = 0; b < burst.beats; b++) begin
      base = 1024 * (int'(burst.half) + b);
      for (int i = 0; i < 128; i++)
      if (burst.strb[b][i]) value[base+8*i+:8] = burst.data[b][8*i+:8];
    end
    mem_image[burst.page] = value;
  endfunction

  // Pair address and data in order and check them against the requests
  function automatic void match_writes(int port);
    burst_t   burst;
    aw_beat_t aw;
    while (aw_seen[port].size() != 0 && w_seen[port].size() >= aw_seen[port][0].beats) begin
      aw = aw_seen[port].pop_front();
      if (wr_sent[port].size() == 0)
        fail($sformatf("port %0d: write burst without a request", port));
      burst = wr_sent[port].pop_front();
      if (aw.addr != 32'(burst.page * PageBytes + burst.half * MemBytes))
        fail($sformatf(
             "port %0d: awaddr %0h for page %0d half %0d", port, aw.addr, burst.page, burst.half));
      if (aw.beats != burst.beats)
        fail($sformatf("port %0d: burst of %0d beats for %0d", port, aw.beats, burst.beats));
      for (int b = 0; b < burst.beats; b++) begin
        w_beat_t w = w_seen[port].pop_front();
        if (w.strb != burst.strb[b])
          fail($sformatf("port %0d: wstrb differs on page %0d", port, burst.page));
        for (int i = 0; i < 128; i++)
        if (w.strb[i] && w.data[8*i+:8] != burst.data[b][8*i+:8])
          fail($sformatf("port %0d: wdata byte %0d differs on page %0d", port, i, burst.page));
        if (w.last != (b == burst.beats - 1))
          fail($sformatf("port %0d: wlast on beat %0d of %0d", port, b, burst.beats));
      end
      apply_write(port, burst);
      burst.err = chance(wr_err_percent);
      b_pending[port].push_back(
          '{due: cycle + pick(b_delay_min, b_delay_max),
          resp: burst.err ? (chance(50) ? RespSlverr : RespDecerr) : (chance(20) ? 2'd1 : RespOkay)
          });
      if (burst.err) wr_errors_sent++;
      wr_applied[port].push_back(burst);
      bursts_checked++;
    end
  endfunction

  // ==========================================================================
  // Read side: stimulus, AXI memory and cell checks
  // ==========================================================================

  typedef struct {
    fl_rd_req_t             req;
    logic [PayloadBits-1:0] payload;
    bit                     issued;      // AR seen
    int                     port;
    int                     id;
    longint                 due;
    int                     beats_back;
    bit                     err;
    bit                     done;        // both beats returned
    bit                     freed;
    bit                     sent;        // dcell seen
  } read_t;

  read_t reads[int];  // by serial
  int read_serial = 0;
  fl_rd_req_t rd_stim[$];
  int by_page[int];  // page to serial, while outstanding
  int voq_order[Voqs][$];  // serials in request order
  int axi_out[Ports][$];  // serials with AR seen, data not done, issue order
  int burst_open[Ports];  // serial mid-burst, or -1
  fcc_t next_fcc[Voqs];
  fl_voq_t voq_name[Voqs];
  int max_outstanding[Ports];
  int cells_checked = 0;
  int reads_freed = 0;
  int void_expected = 0;
  int rd_err_beats = 0;
  int rd_err_reads = 0;
  int rd_err_pulses = 0;
  longint last_ar_cycle = 0;

  function automatic int voq_index(fl_voq_t voq);
    for (int v = 0; v < Voqs; v++) if (voq_name[v] == voq) return v;
    return -1;
  endfunction

  function automatic void new_read(int port);
    fl_rd_req_t req;
    int         page;
    int         voq;
    page = idle_page(port);
    if (page < 0) return;
    voq           = pick(0, Voqs - 1);
    req.page      = page_t'(page);
    req.voq       = voq_name[voq];
    req.fcc       = next_fcc[voq];
    req.fill      = word_idx_t'(chance(60) ? PayloadWords : pick(1, PayloadWords));
    req.first_off = chance(20) ? NoRecord : word_idx_t'(pick(0, int'(req.fill) - 1));
    req.void_cell = chance(3);
    next_fcc[voq]++;
    page_state[page] = PAGE_READING;
    rd_stim.push_back(req);
  endfunction

  function automatic void return_beat(int port, int serial, output logic [1023:0] data,
                                      output logic [1:0] resp, output bit last);
    logic [2047:0] value;
    value = image(int'(reads[serial].req.page));
    data  = value[1024*reads[serial].beats_back+:1024];
    resp  = chance(rd_err_percent) ? (chance(50) ? RespSlverr : RespDecerr) : RespOkay;
    last  = reads[serial].beats_back == 1;
  endfunction

  // Next read to return on a port under the return mode, or -1
  function automatic int next_return(int port);
    int due_list[$];
    if (burst_open[port] >= 0 && !r_interleave) return burst_open[port];
    if (hold_reads) return -1;
    foreach (axi_out[port][i])
    if (reads[axi_out[port][i]].due <= cycle) due_list.push_back(axi_out[port][i]);
    if (due_list.size() == 0) return -1;
    case (return_mode)
      RETURN_NEWEST: return due_list[due_list.size()-1];
      RETURN_OLDEST: return due_list[0];
      default: return due_list[pick(0, due_list.size()-1)];
    endcase
  endfunction

  // ==========================================================================
  // Drive
  // ==========================================================================

  logic [1:0] r_valid_q;
  int         r_serial_q[Ports];
  logic [1:0] b_valid_q;

  task automatic drive();
    for (int p = 0; p < Ports; p++) begin
      // write requests, beats in burst order
      wr_req_valid[p] = 1'b0;
      wr_req[p]       = 'x;
      if (wr_stim[p].size() != 0) begin
        burst_t burst = wr_stim[p][0];
        int     beat = wr_beat[p];
        wr_req_valid[p] = 1'b1;
        wr_req[p].data  = burst.data[beat];
        wr_req[p].strb  = burst.strb[beat];
        wr_req[p].page  = page_t'(burst.page);
        wr_req[p].half  = burst.half | 1'(beat);
        wr_req[p].last  = beat == burst.beats - 1;
        wr_req[p].tag   = burst.tag;
      end
      wr_rsp_ready[p] = chance(rsp_ready_percent);

      // memory address and data ready
      mem_awready[p]  = chance(wr_ready_percent);
      mem_wready[p]   = chance(wr_ready_percent);
      mem_arready[p]  = chance(ar_ready_percent);

      // write responses, in order, held until taken
      if (!b_valid_q[p]) b_valid_q[p] = b_pending[p].size() != 0 && b_pending[p][0].due <= cycle;
      mem_bvalid[p] = b_valid_q[p];
      mem_bid[p]    = '0;
      mem_bresp[p]  = b_valid_q[p] ? b_pending[p][0].resp : 'x;

      // read data, held until taken
      if (!r_valid_q[p] && !chance(r_gap_percent)) begin
        int serial = next_return(p);
        if (serial >= 0) begin
          r_valid_q[p]  = 1'b1;
          r_serial_q[p] = serial;
          return_beat(p, serial, mem_rdata[p], mem_rresp[p], mem_rlast[p]);
          mem_rid[p] = 7'(reads[serial].id);
        end
      end
      mem_rvalid[p] = r_valid_q[p];
    end

    // read requests
    rd_req_valid = rd_stim.size() != 0;
    rd_req       = rd_stim.size() != 0 ? rd_stim[0] : 'x;
    dcell_ready  = chance(dcell_ready_percent);
    free_ready   = chance(free_ready_percent);
  endtask

  // ==========================================================================
  // Handshake stability
  // ==========================================================================

  typedef struct packed {
    logic [6:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } ax_t;

  logic       [1:0]         aw_wait;
  logic       [1:0]         w_wait;
  logic       [1:0]         ar_wait;
  logic       [1:0]         rsp_wait;
  logic                     dcell_wait;
  logic                     free_wait;
  ax_t        [1:0]         aw_held;
  ax_t        [1:0]         ar_held;
  logic       [1:0][1151:0] w_held;
  fl_wr_rsp_t [1:0]         rsp_held;
  fl_dcell_t                dcell_held;
  page_t                    free_held;

  task automatic check_stable();
    for (int p = 0; p < Ports; p++) begin
      ax_t aw_now = {mem_awid[p], mem_awaddr[p], mem_awlen[p], mem_awsize[p], mem_awburst[p]};
      ax_t ar_now = {mem_arid[p], mem_araddr[p], mem_arlen[p], mem_arsize[p], mem_arburst[p]};
      if (aw_wait[p] && (!mem_awvalid[p] || aw_now != aw_held[p]))
        fail($sformatf("port %0d: AW dropped or changed before awready", p));
      if (ar_wait[p] && (!mem_arvalid[p] || ar_now != ar_held[p]))
        fail($sformatf("port %0d: AR dropped or changed before arready", p));
      if (w_wait[p] && (!mem_wvalid[p] || {mem_wdata[p], mem_wstrb[p]} != w_held[p]))
        fail($sformatf("port %0d: W dropped or changed before wready", p));
      if (rsp_wait[p] && (!wr_rsp_valid[p] || wr_rsp[p] != rsp_held[p]))
        fail($sformatf("wr_rsp %0d dropped or changed before ready", p));
      aw_wait[p]  = mem_awvalid[p] && !mem_awready[p];
      ar_wait[p]  = mem_arvalid[p] && !mem_arready[p];
      w_wait[p]   = mem_wvalid[p] && !mem_wready[p];
      rsp_wait[p] = wr_rsp_valid[p] && !wr_rsp_ready[p];
      aw_held[p]  = aw_now;
      ar_held[p]  = ar_now;
      w_held[p]   = {mem_wdata[p], mem_wstrb[p]};
      rsp_held[p] = wr_rsp[p];
    end
    if (dcell_wait && (!dcell_valid || dcell != dcell_held))
      fail("dcell dropped or changed before ready");
    if (free_wait && (!free_valid || free_page != free_held))
      fail("free dropped or changed before ready");
    dcell_wait = dcell_valid && !dcell_ready;
    free_wait  = free_valid && !free_ready;
    dcell_held = dcell;
    free_held  = free_page;
  endtask

  // ==========================================================================
  // Sample the transfers of the coming clock edge
  // ==========================================================================

  int cycles_out_of_reset = 0;
  int rready_low = 0;
  longint rready_first = 0;
  bit trace = 1'b0;

  task automatic sample ();
    cycles_out_of_reset = rst_n ? cycles_out_of_reset + 1 : 0;
    if (!rst_n) begin
      if (wr_req_ready != 0 || wr_rsp_valid != 0 || rd_req_ready || dcell_valid || free_valid ||
          mem_awvalid != 0 || mem_wvalid != 0 || mem_arvalid != 0 || mem_bready != 0 || mem_rready != 0)
        fail("a port is active while rst_n is low");
      return;
    end
    check_stable();
    if (trace)
      for (int p = 0; p < Ports; p++)
        $display(
            "%0d port %0d: req %b%b aw %b%b w %b%b last %b b %b%b rsp %b%b",
            cycle,
            p,
            wr_req_valid[p],
            wr_req_ready[p],
            mem_awvalid[p],
            mem_awready[p],
            mem_wvalid[p],
            mem_wready[p],
            mem_wlast[p],
            mem_bvalid[p],
            mem_bready[p],
            wr_rsp_valid[p],
            wr_rsp_ready[p]
        );

    for (int p = 0; p < Ports; p++) begin
      // a registered ready may rise one edge after the release
      if (mem_rready[p] !== 1'b1 && (mem_rvalid[p] || cycles_out_of_reset > 1)) begin
        if (rready_low == 0) rready_first = cycle;
        rready_low++;
        if (trace)
          $display(
              "%0d port %0d: rready low, rvalid %0b, %0d reads out",
              cycle,
              p,
              mem_rvalid[p],
              axi_out[p].size()
          );
      end

      // write requests
      if (wr_req_valid[p] && wr_req_ready[p]) begin
        if (wr_beat[p] == 0) wr_sent[p].push_back(wr_stim[p][0]);
        if (wr_beat[p] == wr_stim[p][0].beats - 1) begin
          void'(wr_stim[p].pop_front());
          wr_beat[p] = 0;
        end else wr_beat[p]++;
      end

      // write address and data
      if (mem_awvalid[p] && mem_awready[p]) begin
        if (mem_awid[p] != 0) fail($sformatf("port %0d: awid %0d is not 0", p, mem_awid[p]));
        if (mem_awsize[p] != 3'd7 || mem_awburst[p] != 2'd1)
          fail($sformatf("port %0d: awsize %0d awburst %0d", p, mem_awsize[p], mem_awburst[p]));
        if (mem_awlen[p] > 1) fail($sformatf("port %0d: awlen %0d", p, mem_awlen[p]));
        if (mem_awaddr[p][6:0] != 0)
          fail($sformatf("port %0d: awaddr %0h not 128-byte aligned", p, mem_awaddr[p]));
        if (mem_awlen[p] == 1 && mem_awaddr[p][7])
          fail($sformatf("port %0d: two-beat burst leaves its page", p));
        if (mem_awaddr[p][8] != 1'(p))
          fail($sformatf("port %0d: page of awaddr %0h is on the other port", p, mem_awaddr[p]));
        aw_seen[p].push_back('{addr: mem_awaddr[p], beats: int'(mem_awlen[p]) + 1});
      end
      if (mem_wvalid[p] && mem_wready[p])
        w_seen[p].push_back('{data: mem_wdata[p], strb: mem_wstrb[p], last: mem_wlast[p]});
      match_writes(p);

      // write responses from memory
      if (mem_bvalid[p] && mem_bready[p]) begin
        b_answered[p].push_back(b_pending[p][0].resp[1]);
        void'(b_pending[p].pop_front());
        b_valid_q[p] = 1'b0;
      end

      // write responses toward the buffer manager
      if (wr_rsp_valid[p] && wr_rsp_ready[p]) begin
        burst_t burst;
        if (b_answered[p].size() == 0) fail($sformatf("wr_rsp %0d before the memory answered", p));
        if (wr_applied[p].size() == 0) fail($sformatf("wr_rsp %0d without a burst", p));
        burst = wr_applied[p].pop_front();
        if (wr_rsp[p].page != page_t'(burst.page) || wr_rsp[p].tag != burst.tag)
          fail($sformatf(
               "wr_rsp %0d: page %0d tag %0d, expected page %0d tag %0d",
               p,
               wr_rsp[p].page,
               wr_rsp[p].tag,
               burst.page,
               burst.tag
               ));
        if (wr_rsp[p].err != b_answered[p].pop_front())
          fail($sformatf("wr_rsp %0d: err %0b on page %0d", p, wr_rsp[p].err, burst.page));
        if (--page_writes[burst.page] == 0) page_state[burst.page] = PAGE_IDLE;
      end

      // read addresses
      if (mem_arvalid[p] && mem_arready[p]) begin
        int page = int'(mem_araddr[p] >> 8);
        int serial;
        if (mem_araddr[p][7:0] != 0)
          fail($sformatf("port %0d: araddr %0h not page aligned", p, mem_araddr[p]));
        if (mem_arlen[p] != 8'd1 || mem_arsize[p] != 3'd7 || mem_arburst[p] != 2'd1)
          fail($sformatf(
               "port %0d: arlen %0d arsize %0d arburst %0d",
               p,
               mem_arlen[p],
               mem_arsize[p],
               mem_arburst[p]
               ));
        if (mem_araddr[p][8] != 1'(p))
          fail($sformatf("port %0d: read of page %0d on the wrong port", p, page));
        if (!by_page.exists(page) || reads[by_page[page]].issued)
          fail($sformatf("port %0d: read of page %0d that was not requested", p, page));
        serial = by_page[page];
        foreach (axi_out[p][i])
        if (reads[axi_out[p][i]].id == int'(mem_arid[p]))
          fail($sformatf("port %0d: arid %0d reused while outstanding", p, mem_arid[p]));
        reads[serial].issued = 1'b1;
        reads[serial].port   = p;
        reads[serial].id     = int'(mem_arid[p]);
        reads[serial].due    = cycle + pick(r_delay_min, r_delay_max);
        axi_out[p].push_back(serial);
        if (axi_out[p].size() > MaxReads)
          fail($sformatf("port %0d: %0d reads outstanding", p, axi_out[p].size()));
        if (axi_out[p].size() > max_outstanding[p]) max_outstanding[p] = axi_out[p].size();
        last_ar_cycle = cycle;
      end

      // read data
      if (mem_rvalid[p] && mem_rready[p]) begin
        int serial = r_serial_q[p];
        if (mem_rresp[p][1]) begin
          rd_err_beats++;
          if (!reads[serial].err) rd_err_reads++;
          reads[serial].err = 1'b1;
        end
        reads[serial].beats_back++;
        r_valid_q[p]  = 1'b0;
        burst_open[p] = serial;
        if (reads[serial].beats_back == 2) begin
          reads[serial].done = 1'b1;
          burst_open[p] = -1;
          foreach (axi_out[p][i])
          if (axi_out[p][i] == serial) begin
            axi_out[p].delete(i);
            break;
          end
        end
      end
    end

    // read requests
    if (rd_req_valid && rd_req_ready) begin
      read_t read;
      int    voq = voq_index(rd_stim[0].voq);
      read                         = '{default: 0};
      read.req                     = rd_stim.pop_front();
      read.payload                 = PayloadBits'(image(int'(read.req.page)));
      read.id                      = -1;
      reads[read_serial]           = read;
      by_page[int'(read.req.page)] = read_serial;
      voq_order[voq].push_back(read_serial);
      read_serial++;
    end

    // cells, per VOQ in request order
    if (dcell_valid && dcell_ready) begin
      int    voq = voq_index(dcell.voq);
      int    serial;
      read_t read;
      bit    void_expect;
      if (voq < 0 || voq_order[voq].size() == 0)
        fail($sformatf("dcell for VOQ %0h with no read pending", dcell.voq));
      serial = voq_order[voq].pop_front();
      read   = reads[serial];
      if (!read.done)
        fail($sformatf("dcell of page %0d before its read data returned", read.req.page));
      if (dcell.fcc != read.req.fcc || dcell.first_off != read.req.first_off || dcell.fill != read.req.fill)
        fail($sformatf(
             "dcell of VOQ %0h: fcc %0d first_off %0d fill %0d, expected page %0d fcc %0d first_off %0d fill %0d",
             dcell.voq,
             dcell.fcc,
             dcell.first_off,
             dcell.fill,
             read.req.page,
             read.req.fcc,
             read.req.first_off,
             read.req.fill
             ));
      void_expect = read.req.void_cell || read.err;
      if (dcell.void_cell != void_expect)
        fail($sformatf(
             "dcell of page %0d: void_cell %0b, expected %0b",
             read.req.page,
             dcell.void_cell,
             void_expect
             ));
      if (!void_expect)
        for (int w = 0; w < int'(read.req.fill); w++)
        if (dcell.payload[64*w+:64] != read.payload[64*w+:64])
          fail($sformatf(
               "dcell of page %0d: word %0d is %016h, expected %016h",
               read.req.page,
               w,
               dcell.payload[64*w+:64],
               read.payload[64*w+:64]
               ));
      if (void_expect) void_expected++;
      reads[serial].sent = 1'b1;
      cells_checked++;
      retire(serial);
    end

    // pages returned
    if (free_valid && free_ready) begin
      int page = int'(free_page);
      int serial;
      if (!by_page.exists(page)) fail($sformatf("free of page %0d that is not being read", page));
      serial = by_page[page];
      if (!reads[serial].done)
        fail($sformatf("free of page %0d before its read data returned", page));
      if (reads[serial].freed) fail($sformatf("page %0d freed twice", page));
      reads[serial].freed = 1'b1;
      reads_freed++;
      retire(serial);
    end

    // event pulses
    if (stat.wr_err) wr_err_pulses++;
    if (stat.rd_err) rd_err_pulses++;
  endtask

  function automatic void retire(int serial);
    if (reads[serial].sent && reads[serial].freed) begin
      int page = int'(reads[serial].req.page);
      by_page.delete(page);
      page_state[page] = PAGE_IDLE;
      reads.delete(serial);
    end
  endfunction

  // ==========================================================================
  // Cycle loop: inputs change after the falling edge, transfers are sampled
  // just before the rising edge
  // ==========================================================================

  initial begin
    r_valid_q  = '0;
    b_valid_q  = '0;
    aw_wait    = '0;
    w_wait     = '0;
    ar_wait    = '0;
    rsp_wait   = '0;
    dcell_wait = 1'b0;
    free_wait  = 1'b0;
    forever begin
      @(negedge clk);
      drive();
      #1;
      sample ();
    end
  end

  // ==========================================================================
  // Reset of the unit and of the memory model
  // ==========================================================================

  task automatic clear_models();
    for (int p = 0; p < Ports; p++) begin
      if (wr_beat[p] != 0) void'(wr_stim[p].pop_front());
      wr_beat[p] = 0;
      wr_sent[p].delete();
      wr_applied[p].delete();
      aw_seen[p].delete();
      w_seen[p].delete();
      b_pending[p].delete();
      b_answered[p].delete();
      axi_out[p].delete();
      burst_open[p] = -1;
      r_valid_q[p]  = 1'b0;
      b_valid_q[p]  = 1'b0;
    end
    for (int page = 0; page < PagePool; page++) begin
      page_writes[page] = 0;
      if (page_state[page] != PAGE_IDLE) page_state[page] = PAGE_IDLE;
    end
    // writes still waiting to be offered keep their pages busy
    for (int p = 0; p < Ports; p++)
      foreach (wr_stim[p][i]) begin
        page_state[wr_stim[p][i].page] = PAGE_WRITING;
        page_writes[wr_stim[p][i].page]++;
      end
    foreach (rd_stim[i]) page_state[int'(rd_stim[i].page)] = PAGE_READING;
    reads.delete();
    by_page.delete();
    for (int v = 0; v < Voqs; v++) voq_order[v].delete();
    aw_wait    = '0;
    w_wait     = '0;
    ar_wait    = '0;
    rsp_wait   = '0;
    dcell_wait = 1'b0;
    free_wait  = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    #2;
    rst_n = 1'b0;
    clear_models();
    repeat (cycles) @(negedge clk);
    #2;
    clear_models();
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Traffic and drain
  // ==========================================================================

  function automatic int reads_in_flight();
    return reads.num() + rd_stim.size();
  endfunction

  function automatic int writes_in_flight();
    int total = 0;
    for (int p = 0; p < Ports; p++)
    total += wr_stim[p].size() + wr_sent[p].size() + wr_applied[p].size();
    return total;
  endfunction

  task automatic traffic(int cycles, int write_percent, int read_percent);
    repeat (cycles) begin
      @(negedge clk);
      for (int p = 0; p < Ports; p++) begin
        if (chance(write_percent) && wr_stim[p].size() < 4) new_burst(p);
        if (chance(read_percent) && rd_stim.size() < 4) new_read(p);
      end
    end
  endtask

  task automatic drain(string phase);
    int waited = 0;
    while (reads_in_flight() != 0 || writes_in_flight() != 0) begin
      @(negedge clk);
      if (++waited > DrainLimit)
        fail($sformatf(
             "%s: %0d reads and %0d writes still open after %0d cycles",
             phase,
             reads_in_flight(),
             writes_in_flight(),
             DrainLimit
             ));
    end
    repeat (4) @(negedge clk);
    if (rready_low != 0)
      fail($sformatf(
           "%s: rready low out of reset on %0d port cycles, first at cycle %0d",
           phase,
           rready_low,
           rready_first
           ));
    if (wr_err_pulses != wr_errors_sent)
      fail(
          $sformatf(
          "%s: %0d write error pulses for %0d error responses", phase, wr_err_pulses, wr_errors_sent
          ));
    if (rd_err_pulses < rd_err_reads || rd_err_pulses > rd_err_beats)
      fail($sformatf(
           "%s: %0d read error pulses for %0d errored reads (%0d beats)",
           phase,
           rd_err_pulses,
           rd_err_reads,
           rd_err_beats
           ));
    $display("%s: %0d bursts, %0d cells (%0d void), %0d frees by cycle %0d", phase, bursts_checked,
             cells_checked, void_expected, reads_freed, cycle);
  endtask

  // Hold every return until each port has its full set of reads out, then
  // give the data back newest first
  task automatic reverse_batch(string phase);
    hold_reads = 1'b1;
    for (int p = 0; p < Ports; p++) max_outstanding[p] = 0;
    for (int n = 0; n < 2 * MaxReads + 40; n++) begin
      int queued;
      @(negedge clk);
      queued = rd_stim.size();
      while (rd_stim.size() == queued) new_read(n % 2);
    end
    last_ar_cycle = cycle;
    while (cycle - last_ar_cycle < 200 && !(axi_out[0].size() == MaxReads && axi_out[1].size() == MaxReads))
      @(negedge clk);
    for (int p = 0; p < Ports; p++)
      if (max_outstanding[p] != MaxReads)
        fail($sformatf("%s: port %0d kept only %0d reads outstanding", phase, p, max_outstanding[p]
             ));
    return_mode = RETURN_NEWEST;
    hold_reads  = 1'b0;
    drain(phase);
    return_mode = RETURN_RANDOM;
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    if ($test$plusargs("interleave")) r_interleave = 1'b1;
    if ($test$plusargs("trace")) trace = 1'b1;
    void'($value$plusargs("b_delay_min=%d", b_delay_min));
    for (int page = 0; page < PagePool; page++) begin
      page_state[page]  = PAGE_IDLE;
      page_writes[page] = 0;
    end
    for (int v = 0; v < Voqs; v++) begin
      voq_name[v] = fl_voq_t'({7'(pick(0, 127)), 3'(v), 3'(pick(0, 7))});
      next_fcc[v] = fcc_t'($urandom);
    end
    for (int p = 0; p < Ports; p++) begin
      wr_beat[p]    = 0;
      burst_open[p] = -1;
    end
    wr_req_valid = '0;
    rd_req_valid = 1'b0;

    // an access of every kind in the first cycle after reset
    new_burst(0);
    new_burst(1);
    new_read(0);
    new_read(1);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    drain("first cycle");

    // random traffic, memory always ready
    traffic(3000, 40, 40);
    drain("random, no backpressure");

    // reads returned newest first with the full set outstanding
    reverse_batch("reverse order");

    // backpressure on every interface, reads in random order
    wr_ready_percent    = 50;
    rsp_ready_percent   = 60;
    ar_ready_percent    = 50;
    dcell_ready_percent = 40;
    free_ready_percent  = 50;
    r_gap_percent       = 30;
    traffic(4000, 50, 50);
    drain("backpressure");

    // error responses on writes and reads
    wr_err_percent = 15;
    rd_err_percent = 10;
    traffic(3000, 50, 50);
    drain("errors");

    // long read latency returned oldest first, then newest first
    wr_err_percent      = 0;
    rd_err_percent      = 0;
    wr_ready_percent    = 100;
    rsp_ready_percent   = 100;
    ar_ready_percent    = 100;
    dcell_ready_percent = 100;
    free_ready_percent  = 100;
    r_gap_percent       = 0;
    r_delay_min         = 100;
    r_delay_max         = 300;
    return_mode         = RETURN_OLDEST;
    traffic(2000, 20, 100);
    drain("long latency in order");
    return_mode = RETURN_NEWEST;
    traffic(2000, 20, 100);
    drain("long latency newest first");
    return_mode         = RETURN_RANDOM;
    r_delay_min         = 2;
    r_delay_max         = 40;

    // reset in mid-traffic, with accesses waiting for the first cycle after it
    wr_ready_percent    = 70;
    dcell_ready_percent = 70;
    rd_err_percent      = 5;
    wr_err_percent      = 5;
    for (int round = 0; round < 3; round++) begin
      traffic(pick(200, 1500), 60, 60);
      new_burst(0);
      new_burst(1);
      new_read(0);
      new_read(1);
      apply_reset(pick(1, 6));
      wr_err_pulses  = 0;
      wr_errors_sent = 0;
      rd_err_pulses  = 0;
      rd_err_beats   = 0;
      rd_err_reads   = 0;
      traffic(pick(200, 800), 60, 60);
      drain($sformatf("reset %0d", round));
    end

    $display("%0d bursts and %0d cells checked", bursts_checked, cells_checked);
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
