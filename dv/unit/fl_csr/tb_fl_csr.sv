// =============================================================================
// tb_fl_csr.sv  Register block testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_fl_csr;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                   clk;
  logic                   rst_n;
  card_t                  card_id;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [15:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [ 2:0] pprot;
  logic                   pready;
  logic            [31:0] prdata;
  logic                   pslverr;
  fl_regs_t               regs;
  fl_rx_stat_t            rx_stat;
  fl_adm_stat_t           adm_stat;
  fl_mem_stat_t           mem_stat;
  fl_spray_stat_t         spray_stat;
  fl_frx_stat_t           frx_stat;
  fl_reseq_stat_t         reseq_stat;
  fl_egq_stat_t           egq_stat;
  fl_credit_stat_t        credit_stat;
  logic                   irq;

  fl_csr #(
      .CFG(CFG)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .card_id    (card_id),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .pready     (pready),
      .prdata     (prdata),
      .pslverr    (pslverr),
      .regs       (regs),
      .rx_stat    (rx_stat),
      .adm_stat   (adm_stat),
      .mem_stat   (mem_stat),
      .spray_stat (spray_stat),
      .frx_stat   (frx_stat),
      .reseq_stat (reseq_stat),
      .egq_stat   (egq_stat),
      .credit_stat(credit_stat),
      .irq        (irq)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  int seed;
  int checks;

  task automatic fail(string why);
    $display("FAIL: %s", why);
    $fatal(1, "FAIL: %s", why);
  endtask

  // ===========================================================================
  // Register table, typed in from the register map
  // ===========================================================================

  typedef enum {
    K_RO,
    K_RW,
    K_W1C,
    K_COUNTER,
    K_PEAK
  } kind_e;

  typedef struct {
    string name;
    int    addr;
    int    mask;
    int    reset;
    kind_e kind;
  } reg_t;

  reg_t table_q[$];

  function automatic void add(string name, int addr, int mask, int reset, kind_e kind);
    reg_t r;
    r.name  = name;
    r.addr  = addr;
    r.mask  = mask;
    r.reset = reset;
    r.kind  = kind;
    table_q.push_back(r);
  endfunction

  // Reset values of the map that follow the egress buffer size
  int egq_pages;
  int active_limit_reset;

  function automatic void build_table();
    egq_pages = int'(CFG.egq_pages);
    active_limit_reset = (egq_pages - egq_pages / 8) / (8 * 40);
    if (egq_pages == 4096 && active_limit_reset != 11) $fatal(1, "full build limit");
    if (egq_pages == 1024 && active_limit_reset != 2) $fatal(1, "reduced build limit");
    add("ID", 'h0000, 32'hFFFF_FFFF, 32'h464C_0100, K_RO);
    add("CARD", 'h0004, 'h7F, 'h5A, K_RO);
    add("IRQ_STATUS", 'h0010, 'hFFF, 0, K_W1C);
    add("IRQ_ENABLE", 'h0014, 'hFFF, 0, K_RW);
    for (int c = 0; c < 8; c++)
    add($sformatf("ADM_VOQ_LIMIT%0d", c), 'h0100 + 4 * c, 'h1FFFF, 4096, K_RW);
    for (int c = 0; c < 8; c++)
    add($sformatf("ADM_POOL_LIMIT%0d", c), 'h0120 + 4 * c, 'h1FFFF, int'(CFG.ext_pages), K_RW);
    add("ADM_RESERVE", 'h0140, 'h1FFFF, 80, K_RW);
    add("SEAL_WAIT", 'h0144, 'hFFFF, 32, K_RW);
    add("CTRL_WAIT", 'h0148, 'hFFFF, 64, K_RW);
    add("REFRESH_INTERVAL", 'h014C, 'hFFFFF, 32768, K_RW);
    add("LINK_MASK", 'h0150, 'hFF, 'hFF, K_RW);
    add("REACH_AGING", 'h0154, 'hFFFFF, 8192, K_RW);
    add("CELL_LIFETIME", 'h0158, 'hFFFFF, 4096, K_RW);
    add("HOLE_TIMEOUT", 'h015C, 'hFFFF, 1024, K_RW);
    for (int p = 0; p < 8; p++)
    add($sformatf("PORT_RATE%0d", p), 'h0160 + 4 * p, 'hFF_FFFF, 682667, K_RW);
    add("CREDIT_MARGIN", 'h0180, 'h3F, 4, K_RW);
    add("EGQ_PORT_LIMIT", 'h0184, 'h1FFF, egq_pages / 4, K_RW);
    add("EGQ_GLOBAL_LIMIT", 'h0188, 'h1FFF, egq_pages - egq_pages / 8, K_RW);
    add("EGQ_COMPLETE_RESERVE", 'h018C, 'h1FFF, egq_pages / 16, K_RW);
    add("ACTIVE_FLOW_LIMIT", 'h0190, 'h7FF, active_limit_reset, K_RW);
    for (int c = 0; c < 6; c++)
    add($sformatf("CLASS_QUANTUM%0d", c), 'h01A0 + 4 * c, 'hFFFF, 8, K_RW);
    add("FLOW_QUANTUM", 'h01B8, 'hFFFF, 9216, K_RW);
    add("ACTIVE_QUANTUM", 'h01BC, 'hFFFF, 64, K_RW);
    add("RX_PACKETS", 'h1000, -1, 0, K_COUNTER);
    add("RX_MALFORMED", 'h1004, -1, 0, K_COUNTER);
    add("RX_TRUNCATED", 'h1008, -1, 0, K_COUNTER);
    for (int c = 0; c < 8; c++) add($sformatf("ADM_DROP%0d", c), 'h1010 + 4 * c, -1, 0, K_COUNTER);
    add("MEM_WR_ERR", 'h1030, -1, 0, K_COUNTER);
    add("MEM_RD_ERR", 'h1034, -1, 0, K_COUNTER);
    for (int l = 0; l < 8; l++) add($sformatf("CRC_DROP%0d", l), 'h1040 + 4 * l, -1, 0, K_COUNTER);
    add("UNREACH_DROP", 'h1060, -1, 0, K_COUNTER);
    add("ENTRY_DROP", 'h1064, -1, 0, K_COUNTER);
    add("RESEQ_WINDOW_DROP", 'h1068, -1, 0, K_COUNTER);
    add("RESEQ_TIMEOUT_CELLS", 'h106C, -1, 0, K_COUNTER);
    add("RESEQ_DISCARD_PACKETS", 'h1070, -1, 0, K_COUNTER);
    for (int p = 0; p < 8; p++)
    add($sformatf("TX_PACKETS%0d", p), 'h1080 + 4 * p, -1, 0, K_COUNTER);
    for (int p = 0; p < 8; p++) add($sformatf("TX_BYTES%0d", p), 'h10A0 + 4 * p, -1, 0, K_COUNTER);
    for (int c = 0; c < 8; c++)
    add($sformatf("TX_CLASS_PACKETS%0d", c), 'h10C0 + 4 * c, -1, 0, K_COUNTER);
    add("PEAK_RESEQ", 'h10E0, -1, 0, K_PEAK);
    add("PEAK_EGQ", 'h10E4, -1, 0, K_PEAK);
    add("PEAK_ADM", 'h10E8, -1, 0, K_PEAK);
    add("DATA_CELLS_TX", 'h10EC, -1, 0, K_COUNTER);
    add("CTRL_CELLS_TX", 'h10F0, -1, 0, K_COUNTER);
    add("ADM_ADMIT", 'h10F4, -1, 0, K_COUNTER);
    for (int l = 0; l < 8; l++) add($sformatf("SYNC_LOST%0d", l), 'h1100 + 4 * l, -1, 0, K_COUNTER);
    for (int p = 0; p < 8; p++)
    add($sformatf("CREDIT_GRANTS%0d", p), 'h1120 + 4 * p, -1, 0, K_COUNTER);
    for (int c = 0; c < 8; c++)
    add($sformatf("CREDIT_GRANT_CELLS%0d", c), 'h1140 + 4 * c, -1, 0, K_COUNTER);
    add("CREDIT_CLOSE_GRANTS", 'h1160, -1, 0, K_COUNTER);
    add("CREDIT_REFUSED", 'h1164, -1, 0, K_COUNTER);
    add("CREDIT_RESTARTS", 'h1168, -1, 0, K_COUNTER);
    add("CREDIT_PEER_DOWN", 'h116C, -1, 0, K_COUNTER);
    add("CREDIT_CELLS_TX", 'h1170, -1, 0, K_COUNTER);
  endfunction

  function automatic int find(string name);
    foreach (table_q[i]) if (table_q[i].name == name) return i;
    $fatal(1, "no register %s", name);
    return 0;
  endfunction

  function automatic int is_mapped(int addr);
    foreach (table_q[i]) if (table_q[i].addr == addr) return 1;
    return 0;
  endfunction

  // ===========================================================================
  // Expected counters, peaks and interrupt status
  // ===========================================================================

  longint expect_count[string];
  int     expect_peak [3];
  int     expect_irq;

  task automatic clear_expect();
    foreach (table_q[i]) if (table_q[i].kind == K_COUNTER) expect_count[table_q[i].name] = 0;
    expect_peak = '{0, 0, 0};
    expect_irq  = 0;
  endtask

  task automatic bump(string name, int n);
    expect_count[name] = (expect_count[name] + n) & 64'hFFFF_FFFF;
  endtask

  // Drive one cycle of random events; the expected values follow at once
  task automatic drive_events(int density);
    rx_stat     = '0;
    adm_stat    = '0;
    mem_stat    = '0;
    spray_stat  = '0;
    frx_stat    = '0;
    reseq_stat  = '0;
    egq_stat    = '0;
    credit_stat = '0;
    if (($urandom % 100) >= density) return;
    for (int i = 0; i < 2; i++) begin
      rx_stat.packet[i]    = $urandom % 2;
      rx_stat.malformed[i] = ($urandom % 4) == 0;
      rx_stat.truncated[i] = ($urandom % 4) == 0;
      adm_stat.drop[i]     = ($urandom % 3) == 0;
      adm_stat.drop_cls[i] = 3'($urandom);
      egq_stat.tx[i].valid = $urandom % 2;
      egq_stat.tx[i].port  = 3'($urandom);
      egq_stat.tx[i].cls   = 3'($urandom);
      egq_stat.tx[i].bytes = 14'(64 + $urandom % 9153);
    end
    adm_stat.pages_used = 17'($urandom);
    mem_stat.wr_err = ($urandom % 5) == 0;
    mem_stat.rd_err = ($urandom % 5) == 0;
    spray_stat.data_cell = $urandom % 2;
    spray_stat.ctrl_cell = $urandom % 2;
    spray_stat.unreachable_drop = ($urandom % 5) == 0;
    frx_stat.crc_drop = 8'($urandom) & 8'($urandom);
    frx_stat.entry_drop = ($urandom % 5) == 0;
    reseq_stat.window_drop = ($urandom % 4) == 0;
    reseq_stat.timeout_valid = ($urandom % 4) == 0;
    reseq_stat.timeout_cells = 11'($urandom);
    reseq_stat.packet_discard = ($urandom % 4) == 0;
    reseq_stat.held_cells = 11'($urandom);
    egq_stat.pages_used = 13'($urandom);
    adm_stat.admit = 2'($urandom);
    frx_stat.sync_lost = 8'($urandom) & 8'($urandom) & 8'($urandom);
    credit_stat.grant = $urandom % 2;
    credit_stat.grant_port = 3'($urandom);
    credit_stat.grant_cls = 3'($urandom);
    credit_stat.grant_cells = 4'($urandom);
    credit_stat.grant_close = ($urandom % 4) == 0;
    credit_stat.refused = ($urandom % 4) == 0;
    credit_stat.restart = ($urandom % 8) == 0;
    credit_stat.peer_down = (($urandom % 8) == 0) ? PeerDownW'(1 + $urandom % 9) : '0;
    credit_stat.ctrl_cell = $urandom % 2;
  endtask

  // Expected effect of the events now on the inputs, at the coming edge
  task automatic account_events();
    bump("RX_PACKETS", int'(rx_stat.packet[0]) + int'(rx_stat.packet[1]));
    bump("RX_MALFORMED", int'(rx_stat.malformed[0]) + int'(rx_stat.malformed[1]));
    bump("RX_TRUNCATED", int'(rx_stat.truncated[0]) + int'(rx_stat.truncated[1]));
    for (int i = 0; i < 2; i++) begin
      if (adm_stat.drop[i]) bump($sformatf("ADM_DROP%0d", adm_stat.drop_cls[i]), 1);
      if (egq_stat.tx[i].valid) begin
        bump($sformatf("TX_PACKETS%0d", egq_stat.tx[i].port), 1);
        bump($sformatf("TX_BYTES%0d", egq_stat.tx[i].port), int'(egq_stat.tx[i].bytes));
        bump($sformatf("TX_CLASS_PACKETS%0d", egq_stat.tx[i].cls), 1);
      end
    end
    bump("MEM_WR_ERR", mem_stat.wr_err);
    bump("MEM_RD_ERR", mem_stat.rd_err);
    for (int l = 0; l < 8; l++) bump($sformatf("CRC_DROP%0d", l), frx_stat.crc_drop[l]);
    bump("UNREACH_DROP", spray_stat.unreachable_drop);
    bump("ENTRY_DROP", frx_stat.entry_drop);
    bump("RESEQ_WINDOW_DROP", reseq_stat.window_drop);
    if (reseq_stat.timeout_valid) bump("RESEQ_TIMEOUT_CELLS", int'(reseq_stat.timeout_cells));
    bump("RESEQ_DISCARD_PACKETS", reseq_stat.packet_discard);
    bump("DATA_CELLS_TX", spray_stat.data_cell);
    bump("CTRL_CELLS_TX", spray_stat.ctrl_cell);
    bump("ADM_ADMIT", int'(adm_stat.admit[0]) + int'(adm_stat.admit[1]));
    for (int l = 0; l < 8; l++) bump($sformatf("SYNC_LOST%0d", l), frx_stat.sync_lost[l]);
    if (credit_stat.grant) begin
      bump($sformatf("CREDIT_GRANTS%0d", credit_stat.grant_port), 1);
      bump($sformatf("CREDIT_GRANT_CELLS%0d", credit_stat.grant_cls), int'(credit_stat.grant_cells));
    end
    bump("CREDIT_CLOSE_GRANTS", credit_stat.grant_close);
    bump("CREDIT_REFUSED", credit_stat.refused);
    bump("CREDIT_RESTARTS", credit_stat.restart);
    bump("CREDIT_PEER_DOWN", credit_stat.peer_down);
    bump("CREDIT_CELLS_TX", credit_stat.ctrl_cell);
    if (int'(reseq_stat.held_cells) > expect_peak[0]) expect_peak[0] = int'(reseq_stat.held_cells);
    if (int'(egq_stat.pages_used) > expect_peak[1]) expect_peak[1] = int'(egq_stat.pages_used);
    if (int'(adm_stat.pages_used) > expect_peak[2]) expect_peak[2] = int'(adm_stat.pages_used);
    expect_irq |= (|adm_stat.drop) << 0;
    expect_irq |= (|rx_stat.malformed) << 1;
    expect_irq |= (|rx_stat.truncated) << 2;
    expect_irq |= (|frx_stat.crc_drop) << 3;
    expect_irq |= reseq_stat.timeout_valid << 4;
    expect_irq |= reseq_stat.window_drop << 5;
    expect_irq |= mem_stat.wr_err << 6;
    expect_irq |= mem_stat.rd_err << 7;
    expect_irq |= spray_stat.unreachable_drop << 8;
    expect_irq |= frx_stat.entry_drop << 9;
    expect_irq |= (|frx_stat.sync_lost) << 10;
    expect_irq |= (credit_stat.peer_down != 0) << 11;
  endtask

  // ===========================================================================
  // APB access with events running alongside
  // ===========================================================================

  int   event_density;
  event tick_done;
  bit   ticking;

  // Events of the cycle before, kept to tell the setup phase's own events
  // from those of the cycles ahead of it
  localparam int Pipeline = 1;

  fl_rx_stat_t     prev_rx_stat     [Pipeline];
  fl_adm_stat_t    prev_adm_stat    [Pipeline];
  fl_mem_stat_t    prev_mem_stat    [Pipeline];
  fl_spray_stat_t  prev_spray_stat  [Pipeline];
  fl_frx_stat_t    prev_frx_stat    [Pipeline];
  fl_reseq_stat_t  prev_reseq_stat  [Pipeline];
  fl_egq_stat_t    prev_egq_stat    [Pipeline];
  fl_credit_stat_t prev_credit_stat [Pipeline];

  // Events are driven from this one process, at every falling edge
  always @(negedge clk) begin
    for (int k = Pipeline - 1; k > 0; k--) begin
      prev_rx_stat[k]     = prev_rx_stat[k-1];
      prev_adm_stat[k]    = prev_adm_stat[k-1];
      prev_mem_stat[k]    = prev_mem_stat[k-1];
      prev_spray_stat[k]  = prev_spray_stat[k-1];
      prev_frx_stat[k]    = prev_frx_stat[k-1];
      prev_reseq_stat[k]  = prev_reseq_stat[k-1];
      prev_egq_stat[k]    = prev_egq_stat[k-1];
      prev_credit_stat[k] = prev_credit_stat[k-1];
    end
    prev_rx_stat[0]     = rx_stat;
    prev_adm_stat[0]    = adm_stat;
    prev_mem_stat[0]    = mem_stat;
    prev_spray_stat[0]  = spray_stat;
    prev_frx_stat[0]    = frx_stat;
    prev_reseq_stat[0]  = reseq_stat;
    prev_egq_stat[0]    = egq_stat;
    prev_credit_stat[0] = credit_stat;
    if (ticking) begin
      drive_events(event_density);
      account_events();
    end
    ->tick_done;
  end

  task automatic tick();
    @(tick_done);
  endtask

  // Accesses run in one process too; tests queue them and wait
  typedef struct {
    logic       write;
    int         addr;
    int         data;
    logic [3:0] strb;
    int         rdata;
    logic       err;
    longint     sampled;
  } access_t;

  access_t request;
  bit      request_valid;
  bit      request_done;

  // A counter read holds every event driven before its setup phase, and none
  // of the setup or access phase.
  always begin
    int wait_cycles;
    wait (request_valid);
    tick();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = request.write;
    paddr   = 16'(request.addr);
    pwdata  = request.data;
    pstrb   = request.strb;
    pprot   = 3'($urandom);
    tick();
    penable = 1'b1;
    request.sampled = -1;
    foreach (table_q[i]) begin
      if (table_q[i].addr == request.addr && table_q[i].kind == K_COUNTER)
        request.sampled = expect_count[table_q[i].name] - event_increment(table_q[i].name, 0) -
            event_increment(table_q[i].name, 1);
    end
    wait_cycles = 0;
    #1;
    if (pready) fail("access completed without its wait state");
    tick();
    #1;
    while (!pready) begin
      wait_cycles++;
      if (wait_cycles > 3) fail("access never completed");
      tick();
      #1;
    end
    request.rdata = prdata;
    request.err   = pslverr;
    tick();
    psel    = 1'b0;
    penable = 1'b0;
    checks++;
    request_valid = 1'b0;
    request_done  = 1'b1;
  end

  task automatic apb(input logic write, input int addr, input int data, input logic [3:0] strb,
                     output int rdata, output logic err, output longint sampled);
    request.write = write;
    request.addr  = addr;
    request.data  = data;
    request.strb  = strb;
    request_done  = 1'b0;
    request_valid = 1'b1;
    wait (request_done);
    rdata   = request.rdata;
    err     = request.err;
    sampled = request.sampled;
  endtask

  // increment that the current inputs (age 0) or those of an earlier cycle add
  function automatic int event_increment(string name, int age);
    fl_rx_stat_t     rx;
    fl_adm_stat_t    adm;
    fl_mem_stat_t    mem;
    fl_spray_stat_t  spray;
    fl_frx_stat_t    frx;
    fl_reseq_stat_t  reseq;
    fl_egq_stat_t    egq;
    fl_credit_stat_t credit;
    int              n;
    rx     = (age > 0) ? prev_rx_stat[age-1] : rx_stat;
    adm    = (age > 0) ? prev_adm_stat[age-1] : adm_stat;
    mem    = (age > 0) ? prev_mem_stat[age-1] : mem_stat;
    spray  = (age > 0) ? prev_spray_stat[age-1] : spray_stat;
    frx    = (age > 0) ? prev_frx_stat[age-1] : frx_stat;
    reseq  = (age > 0) ? prev_reseq_stat[age-1] : reseq_stat;
    egq    = (age > 0) ? prev_egq_stat[age-1] : egq_stat;
    credit = (age > 0) ? prev_credit_stat[age-1] : credit_stat;
    n      = 0;
    case (name)
      "RX_PACKETS": n = int'(rx.packet[0]) + int'(rx.packet[1]);
      "RX_MALFORMED": n = int'(rx.malformed[0]) + int'(rx.malformed[1]);
      "RX_TRUNCATED": n = int'(rx.truncated[0]) + int'(rx.truncated[1]);
      "MEM_WR_ERR": n = mem.wr_err;
      "MEM_RD_ERR": n = mem.rd_err;
      "UNREACH_DROP": n = spray.unreachable_drop;
      "ENTRY_DROP": n = frx.entry_drop;
      "RESEQ_WINDOW_DROP": n = reseq.window_drop;
      "RESEQ_TIMEOUT_CELLS": n = reseq.timeout_valid ? int'(reseq.timeout_cells) : 0;
      "RESEQ_DISCARD_PACKETS": n = reseq.packet_discard;
      "DATA_CELLS_TX": n = spray.data_cell;
      "CTRL_CELLS_TX": n = spray.ctrl_cell;
      "ADM_ADMIT": n = int'(adm.admit[0]) + int'(adm.admit[1]);
      "CREDIT_CLOSE_GRANTS": n = credit.grant_close;
      "CREDIT_REFUSED": n = credit.refused;
      "CREDIT_RESTARTS": n = credit.restart;
      "CREDIT_PEER_DOWN": n = credit.peer_down;
      "CREDIT_CELLS_TX": n = credit.ctrl_cell;
      default: begin
        for (int i = 0; i < 2; i++) begin
          if (adm.drop[i] && name == $sformatf("ADM_DROP%0d", adm.drop_cls[i])) n++;
          if (egq.tx[i].valid) begin
            if (name == $sformatf("TX_PACKETS%0d", egq.tx[i].port)) n++;
            if (name == $sformatf("TX_BYTES%0d", egq.tx[i].port)) n += int'(egq.tx[i].bytes);
            if (name == $sformatf("TX_CLASS_PACKETS%0d", egq.tx[i].cls)) n++;
          end
        end
        for (int l = 0; l < 8; l++) begin
          if (name == $sformatf("CRC_DROP%0d", l)) n = frx.crc_drop[l];
          if (name == $sformatf("SYNC_LOST%0d", l)) n = frx.sync_lost[l];
        end
        if (credit.grant) begin
          if (name == $sformatf("CREDIT_GRANTS%0d", credit.grant_port)) n = 1;
          if (name == $sformatf("CREDIT_GRANT_CELLS%0d", credit.grant_cls))
            n = int'(credit.grant_cells);
        end
      end
    endcase
    return n;
  endfunction

  task automatic read_check(string name, int expected);
    int value;
    logic err;
    longint sampled;
    apb(1'b0, table_q[find(name)].addr, 0, 4'hF, value, err, sampled);
    if (err) fail({"pslverr on ", name});
    if (value != expected) fail($sformatf("%s read %08x, expected %08x", name, value, expected));
  endtask

  task automatic write(string name, int data, logic [3:0] strb);
    int value;
    logic err;
    longint sampled;
    apb(1'b1, table_q[find(name)].addr, data, strb, value, err, sampled);
    if (err) fail({"pslverr on a write of ", name});
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  int shadow[int];

  task automatic check_resets();
    foreach (table_q[i]) begin
      reg_t r;
      int value;
      logic err;
      longint sampled;
      r = table_q[i];
      apb(1'b0, r.addr, 0, 4'hF, value, err, sampled);
      if (err) fail({"pslverr on ", r.name});
      if (r.kind == K_RO || r.kind == K_RW) begin
        if (value != r.reset)
          fail($sformatf("%s reset %08x, expected %08x", r.name, value, r.reset));
      end
      shadow[r.addr] = r.reset;
    end
  endtask

  task automatic check_masks();
    foreach (table_q[i]) begin
      reg_t r;
      int data;
      logic [3:0] strb;
      int bytes;
      int value;
      logic err;
      longint sampled;
      r = table_q[i];
      if (r.kind != K_RW) continue;
      for (int k = 0; k < 4; k++) begin
        data = (k == 0) ? -1 : (k == 1) ? 0 : int'($urandom);
        strb = (k < 2) ? 4'hF : 4'($urandom);
        apb(1'b1, r.addr, data, strb, value, err, sampled);
        if (err) fail({"pslverr on a write of ", r.name});
        bytes = 0;
        for (int b = 0; b < 4; b++) if (strb[b]) bytes |= 32'hFF << (8 * b);
        shadow[r.addr] = ((shadow[r.addr] & ~bytes) | (data & bytes)) & r.mask;
        apb(1'b0, r.addr, 0, 4'hF, value, err, sampled);
        if (value != shadow[r.addr])
          fail($sformatf(
               "%s read %08x after write %08x strobes %b, expected %08x",
               r.name,
               value,
               data,
               strb,
               shadow[r.addr]
               ));
      end
    end
    // read-only registers ignore writes
    write("ID", 32'h1234_5678, 4'hF);
    read_check("ID", 32'h464C_0100);
    write("CARD", 32'h0, 4'hF);
    read_check("CARD", 32'h5A);
  endtask

  task automatic check_struct();
    write("PORT_RATE3", 32'h00AB_CDEF, 4'hF);
    write("CLASS_QUANTUM5", 32'h0000_1234, 4'hF);
    write("EGQ_GLOBAL_LIMIT", 32'h0000_0ABC, 4'hF);
    write("ADM_POOL_LIMIT6", 32'h0001_2345, 4'hF);
    write("CELL_LIFETIME", 32'h0004_5678, 4'hF);
    write("ACTIVE_FLOW_LIMIT", 32'h0000_0321, 4'hF);
    write("ACTIVE_QUANTUM", 32'h0000_BEEF, 4'hF);
    if (regs.port_rate[3] != 24'hABCDEF) fail("PORT_RATE3 not on regs.port_rate[3]");
    if (regs.class_quantum[5] != 16'h1234) fail("CLASS_QUANTUM5 not on regs.class_quantum[5]");
    if (regs.egq_global_limit != 13'hABC) fail("EGQ_GLOBAL_LIMIT not on its field");
    if (regs.adm_pool_limit[6] != 17'h12345) fail("ADM_POOL_LIMIT6 not on its field");
    if (regs.cell_lifetime != 20'h45678) fail("CELL_LIFETIME not on its field");
    if (regs.active_flow_limit != 11'h321) fail("ACTIVE_FLOW_LIMIT not on its field");
    if (regs.active_quantum != 16'hBEEF) fail("ACTIVE_QUANTUM not on regs.active_quantum");
  endtask

  task automatic check_counters(int accesses);
    for (int n = 0; n < accesses; n++) begin
      reg_t r;
      int value;
      logic err;
      longint sampled;
      r = table_q[$urandom%table_q.size()];
      if (r.kind != K_COUNTER) continue;
      apb(1'b0, r.addr, 0, 4'hF, value, err, sampled);
      if (err) fail({"pslverr on ", r.name});
      if (value != int'(sampled))
        fail($sformatf("%s read %0d, expected %0d", r.name, value, sampled));
      // writes to counters change nothing
      if (($urandom % 4) == 0) apb(1'b1, r.addr, -1, 4'hF, value, err, sampled);
    end
  endtask

  task automatic check_peaks();
    int value;
    logic err;
    longint sampled;
    string names[3] = '{"PEAK_RESEQ", "PEAK_EGQ", "PEAK_ADM"};
    event_density = 0;
    tick();
    tick();
    for (int i = 0; i < 3; i++) begin
      apb(1'b0, table_q[find(names[i])].addr, 0, 4'hF, value, err, sampled);
      if (value != expect_peak[i])
        fail($sformatf("%s read %0d, expected %0d", names[i], value, expect_peak[i]));
      write(names[i], 0, 4'hF);
      expect_peak[i] = 0;
      read_check(names[i], 0);
    end
    event_density = 50;
  endtask

  task automatic check_irq();
    int value;
    logic err;
    longint sampled;
    event_density = 0;
    tick();
    tick();
    read_check("IRQ_STATUS", expect_irq);
    write("IRQ_ENABLE", 0, 4'hF);
    tick();
    tick();
    if (irq) fail("irq high with nothing enabled");
    write("IRQ_ENABLE", expect_irq & 'h0F0, 4'hF);
    tick();
    tick();
    if (irq != ((expect_irq & 'h0F0) != 0)) fail("irq does not follow status and enable");
    // clear by bytes: only the strobed byte clears
    write("IRQ_STATUS", -1, 4'b0001);
    expect_irq &= ~'hFF;
    read_check("IRQ_STATUS", expect_irq);
    tick();
    tick();
    if (irq) fail("irq still high after its bits were cleared");

    // an event in the cycle of the clear keeps its bit
    tick();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0010;
    pwdata = -1;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    tick();
    // completion cycle: drive a CRC drop now
    frx_stat = '0;
    frx_stat.crc_drop = 8'h01;
    bump("CRC_DROP0", 1);
    #1;
    if (!pready) fail("clear did not complete in one wait state");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    expect_irq = 32'h8;
    read_check("IRQ_STATUS", expect_irq);
    write("IRQ_STATUS", 32'h8, 4'hF);
    expect_irq = 0;
    read_check("IRQ_STATUS", 0);

    // an event one cycle earlier reaches the status register with the clear
    tick();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0010;
    pwdata = -1;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    credit_stat = '0;
    credit_stat.peer_down = PeerDownW'(3);
    bump("CREDIT_PEER_DOWN", 3);
    tick();
    #1;
    if (!pready) fail("clear did not complete in one wait state");
    tick();
    psel = 1'b0;
    penable = 1'b0;
    expect_irq = 32'h800;
    read_check("IRQ_STATUS", expect_irq);
    write("IRQ_STATUS", 32'h800, 4'hF);
    expect_irq = 0;
    read_check("IRQ_STATUS", 0);
    event_density = 50;
  endtask

  task automatic check_unmapped(int accesses);
    for (int n = 0; n < accesses; n++) begin
      int addr;
      int value;
      logic err;
      longint sampled;
      addr = (n < 4) ? 'h0008 + n : int'($urandom % 'h2000);
      if (is_mapped(addr)) continue;
      apb($urandom % 2, addr, -1, 4'hF, value, err, sampled);
      if (!err) fail($sformatf("no pslverr at unmapped address %04x", addr));
    end
    // a good access after an error has no error
    read_check("ID", 32'h464C_0100);
  endtask

  // Reset in the middle of an access, then an access in the first cycle out
  task automatic check_reset_mid_access();
    // events stop around the reset, so the expected counts restart at zero
    event_density = 0;
    tick();
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h0180;
    pwdata = 32'h3F;
    pstrb = 4'hF;
    tick();
    penable = 1'b1;
    rst_n   = 1'b0;
    #1;
    if (pready) fail("pready high in reset");
    tick();
    #1;
    if (pready || irq) fail("pready or irq high in reset");
    psel = 1'b0;
    penable = 1'b0;
    tick();
    rst_n = 1'b1;
    clear_expect();
    foreach (table_q[i]) shadow[table_q[i].addr] = table_q[i].reset;
    // setup phase in the first cycle after reset
    begin
      int value;
      logic err;
      longint sampled;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 16'h0180;
      pstrb = 4'hF;
      tick();
      penable = 1'b1;
      tick();
      #1;
      if (!pready) fail("first access after reset took more than one wait state");
      if (prdata != 4) fail("CREDIT_MARGIN lost its reset value or took the aborted write");
      tick();
      psel = 1'b0;
      penable = 1'b0;
    end
    event_density = 50;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    checks = 0;
    build_table();
    card_id = 7'h5A;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    event_density = 0;
    request_valid = 1'b0;
    request_done = 1'b0;
    ticking = 1'b0;
    rx_stat = '0;
    adm_stat = '0;
    mem_stat = '0;
    spray_stat = '0;
    frx_stat = '0;
    reseq_stat = '0;
    egq_stat = '0;
    credit_stat = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    #1;
    if (pready) fail("pready high in reset");
    rst_n = 1'b1;
    clear_expect();
    ticking = 1'b1;

    check_resets();
    event_density = 50;
    check_masks();
    check_struct();
    check_counters(400);
    check_peaks();
    check_irq();
    check_unmapped(200);
    check_reset_mid_access();
    event_density = 70;
    check_counters(200);
    check_irq();
    $display("%0d accesses checked", checks);
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  initial begin
    #(10 * 200000);
    $display("FAIL: watchdog");
    $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(card_id)
    `FL_DIGEST(psel)
    `FL_DIGEST(penable)
    `FL_DIGEST(pwrite)
    `FL_DIGEST(paddr)
    `FL_DIGEST(pwdata)
    `FL_DIGEST(pstrb)
    `FL_DIGEST(pprot)
    `FL_DIGEST(rx_stat)
    `FL_DIGEST(adm_stat)
    `FL_DIGEST(mem_stat)
    `FL_DIGEST(spray_stat)
    `FL_DIGEST(frx_stat)
    `FL_DIGEST(reseq_stat)
    `FL_DIGEST(egq_stat)
    `FL_DIGEST(credit_stat)
  end

endmodule
