// =============================================================================
// fl_csr.sv  APB4 registers, counters and interrupts
// =============================================================================

module fl_csr #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  fl_pkg::card_t                  card_id,
    input  logic                           psel,
    input  logic                           penable,
    input  logic                           pwrite,
    input  logic                    [15:0] paddr,
    input  logic                    [31:0] pwdata,
    input  logic                    [ 3:0] pstrb,
    input  logic                    [ 2:0] pprot,
    output logic                           pready,
    output logic                    [31:0] prdata,
    output logic                           pslverr,
    output fl_pkg::fl_regs_t               regs,
    input  fl_pkg::fl_rx_stat_t            rx_stat,
    input  fl_pkg::fl_adm_stat_t           adm_stat,
    input  fl_pkg::fl_mem_stat_t           mem_stat,
    input  fl_pkg::fl_spray_stat_t         spray_stat,
    input  fl_pkg::fl_frx_stat_t           frx_stat,
    input  fl_pkg::fl_reseq_stat_t         reseq_stat,
    input  fl_pkg::fl_egq_stat_t           egq_stat,
    input  fl_pkg::fl_credit_stat_t        credit_stat,
    output logic                           irq
);

  import fl_pkg::*;

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [31:0] IdValue = 32'h464C_0100;

  // Reset values that follow the build
  localparam int EgqPages = int'(CFG.egq_pages);
  localparam int EgqPortReset = EgqPages / 4;
  localparam int EgqGlobalReset = EgqPages - EgqPages / 8;
  localparam int EgqReserveReset = EgqPages / 16;
  localparam int ActiveFlowsPerPort = 40;
  localparam int ActiveLimitReset = EgqGlobalReset / (int'(CFG.ports) * ActiveFlowsPerPort);
  localparam int ActiveQuantumReset = 64;

  localparam logic [15:0] AddrId = 16'h0000;
  localparam logic [15:0] AddrCard = 16'h0004;
  localparam logic [15:0] AddrIrqStatus = 16'h0010;
  localparam logic [15:0] AddrPeakReseq = 16'h10E0;
  localparam logic [15:0] AddrPeakEgq = 16'h10E4;
  localparam logic [15:0] AddrPeakAdm = 16'h10E8;

  // Configuration registers, in the order of the map
  localparam int CfgIrqEnable = 0;
  localparam int CfgVoqLimit = 1;
  localparam int CfgPoolLimit = 9;
  localparam int CfgAdmReserve = 17;
  localparam int CfgSealWait = 18;
  localparam int CfgCtrlWait = 19;
  localparam int CfgRefresh = 20;
  localparam int CfgLinkMask = 21;
  localparam int CfgReachAging = 22;
  localparam int CfgLifetime = 23;
  localparam int CfgHoleTimeout = 24;
  localparam int CfgPortRate = 25;
  localparam int CfgMargin = 33;
  localparam int CfgEgqPort = 34;
  localparam int CfgEgqGlobal = 35;
  localparam int CfgEgqReserve = 36;
  localparam int CfgActiveLimit = 37;
  localparam int CfgClassQuantum = 38;
  localparam int CfgFlowQuantum = 44;
  localparam int CfgActiveQuantum = 45;
  localparam int NumCfg = 46;

  typedef struct packed {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } cfg_entry_t;

  function automatic cfg_entry_t cfg_entry(int index);
    cfg_entry_t e;
    int k;
    e = '0;
    if (index == CfgIrqEnable) begin
      e = '{16'h0014, 32'h0000_0FFF, 32'd0};
    end else if (index < CfgPoolLimit) begin
      k = index - CfgVoqLimit;
      e = '{16'h0100 + 16'(4 * k), 32'h0001_FFFF, 32'd4096};
    end else if (index < CfgAdmReserve) begin
      k = index - CfgPoolLimit;
      e = '{16'h0120 + 16'(4 * k), 32'h0001_FFFF, CFG.ext_pages};
    end else if (index == CfgAdmReserve) begin
      e = '{16'h0140, 32'h0001_FFFF, 32'd80};
    end else if (index == CfgSealWait) begin
      e = '{16'h0144, 32'h0000_FFFF, 32'd32};
    end else if (index == CfgCtrlWait) begin
      e = '{16'h0148, 32'h0000_FFFF, 32'd64};
    end else if (index == CfgRefresh) begin
      e = '{16'h014C, 32'h000F_FFFF, 32'd32768};
    end else if (index == CfgLinkMask) begin
      e = '{16'h0150, 32'h0000_00FF, 32'h0000_00FF};
    end else if (index == CfgReachAging) begin
      e = '{16'h0154, 32'h000F_FFFF, 32'd8192};
    end else if (index == CfgLifetime) begin
      e = '{16'h0158, 32'h000F_FFFF, 32'd4096};
    end else if (index == CfgHoleTimeout) begin
      e = '{16'h015C, 32'h0000_FFFF, 32'd1024};
    end else if (index < CfgMargin) begin
      k = index - CfgPortRate;
      e = '{16'h0160 + 16'(4 * k), 32'h00FF_FFFF, 32'd682667};
    end else if (index == CfgMargin) begin
      e = '{16'h0180, 32'h0000_003F, 32'd4};
    end else if (index == CfgEgqPort) begin
      e = '{16'h0184, 32'h0000_1FFF, 32'(EgqPortReset)};
    end else if (index == CfgEgqGlobal) begin
      e = '{16'h0188, 32'h0000_1FFF, 32'(EgqGlobalReset)};
    end else if (index == CfgEgqReserve) begin
      e = '{16'h018C, 32'h0000_1FFF, 32'(EgqReserveReset)};
    end else if (index == CfgActiveLimit) begin
      e = '{16'h0190, 32'h0000_07FF, 32'(ActiveLimitReset)};
    end else if (index < CfgFlowQuantum) begin
      k = index - CfgClassQuantum;
      e = '{16'h01A0 + 16'(4 * k), 32'h0000_FFFF, 32'd8};
    end else if (index == CfgFlowQuantum) begin
      e = '{16'h01B8, 32'h0000_FFFF, 32'd9216};
    end else begin
      e = '{16'h01BC, 32'h0000_FFFF, 32'(ActiveQuantumReset)};
    end
    return e;
  endfunction

  // ===========================================================================
  // APB access: one wait state, read data sampled in the wait state
  // ===========================================================================

  logic        setup;
  logic        access;
  logic        wait_q;
  logic        complete;
  logic        mapped;
  logic [31:0] read_value;
  logic [31:0] byte_mask;

  assign setup    = psel && !penable;
  assign access   = psel && penable;
  assign complete = access && wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= access && !wait_q;
    end
  end

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      byte_mask[8*b+:8] = {8{pstrb[b]}};
    end
  end

  assign pready = wait_q;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================

  logic [NumCfg-1:0][31:0] cfg_q;
  logic [NumCfg-1:0]       cfg_hit;

  always_comb begin
    for (int i = 0; i < NumCfg; i++) begin
      cfg_hit[i] = paddr == cfg_entry(i).addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumCfg; i++) begin
        cfg_q[i] <= cfg_entry(i).reset;
      end
    end else if (complete && pwrite) begin
      for (int i = 0; i < NumCfg; i++) begin
        if (cfg_hit[i]) begin
          cfg_q[i] <= ((cfg_q[i] & ~byte_mask) | (pwdata & byte_mask)) & cfg_entry(i).mask;
        end
      end
    end
  end

  always_comb begin
    regs = '0;
    for (int c = 0; c < NumClasses; c++) begin
      regs.adm_pool_limit[c] = (PageW + 1)'(cfg_q[CfgPoolLimit+c]);
      regs.adm_voq_limit[c]  = (PageW + 1)'(cfg_q[CfgVoqLimit+c]);
    end
    regs.adm_reserve      = (PageW + 1)'(cfg_q[CfgAdmReserve]);
    regs.seal_wait        = 16'(cfg_q[CfgSealWait]);
    regs.ctrl_wait        = 16'(cfg_q[CfgCtrlWait]);
    regs.refresh_interval = 20'(cfg_q[CfgRefresh]);
    regs.link_mask        = NumLinks'(cfg_q[CfgLinkMask]);
    regs.reach_aging      = 20'(cfg_q[CfgReachAging]);
    regs.cell_lifetime    = 20'(cfg_q[CfgLifetime]);
    regs.hole_timeout     = 16'(cfg_q[CfgHoleTimeout]);
    for (int p = 0; p < NumPorts; p++) begin
      regs.port_rate[p] = 24'(cfg_q[CfgPortRate+p]);
    end
    regs.credit_margin        = 6'(cfg_q[CfgMargin]);
    regs.egq_port_limit       = (EgqPageW + 1)'(cfg_q[CfgEgqPort]);
    regs.egq_global_limit     = (EgqPageW + 1)'(cfg_q[CfgEgqGlobal]);
    regs.egq_complete_reserve = (EgqPageW + 1)'(cfg_q[CfgEgqReserve]);
    regs.active_flow_limit    = 11'(cfg_q[CfgActiveLimit]);
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'(cfg_q[CfgClassQuantum+c]);
    end
    regs.flow_quantum   = 16'(cfg_q[CfgFlowQuantum]);
    regs.active_quantum = 16'(cfg_q[CfgActiveQuantum]);
  end

  // ===========================================================================
  // Event counters
  // ===========================================================================

  // Unit events are registered here once, so no unit output reaches logic
  // of this block in the cycle it is driven
  fl_rx_stat_t     rx_stat_q;
  fl_adm_stat_t    adm_stat_q;
  fl_mem_stat_t    mem_stat_q;
  fl_spray_stat_t  spray_stat_q;
  fl_frx_stat_t    frx_stat_q;
  fl_reseq_stat_t  reseq_stat_q;
  fl_egq_stat_t    egq_stat_q;
  fl_credit_stat_t credit_stat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_stat_q     <= '0;
      adm_stat_q    <= '0;
      mem_stat_q    <= '0;
      spray_stat_q  <= '0;
      frx_stat_q    <= '0;
      reseq_stat_q  <= '0;
      egq_stat_q    <= '0;
      credit_stat_q <= '0;
    end else begin
      rx_stat_q     <= rx_stat;
      adm_stat_q    <= adm_stat;
      mem_stat_q    <= mem_stat;
      spray_stat_q  <= spray_stat;
      frx_stat_q    <= frx_stat;
      reseq_stat_q  <= reseq_stat;
      egq_stat_q    <= egq_stat;
      credit_stat_q <= credit_stat;
    end
  end

  logic        counter_mapped;
  logic [31:0] counter_value;

  fl_csr_count u_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .paddr      (paddr),
      .setup      (setup),
      .rx_stat    (rx_stat_q),
      .adm_stat   (adm_stat_q),
      .mem_stat   (mem_stat_q),
      .spray_stat (spray_stat_q),
      .frx_stat   (frx_stat_q),
      .reseq_stat (reseq_stat_q),
      .egq_stat   (egq_stat_q),
      .credit_stat(credit_stat_q),
      .mapped     (counter_mapped),
      .value      (counter_value)
  );

  // ===========================================================================
  // Peaks
  // ===========================================================================

  logic [31:0] peak_reseq_q;
  logic [31:0] peak_egq_q;
  logic [31:0] peak_adm_q;
  logic        peak_write;

  assign peak_write = complete && pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_reseq_q <= '0;
      peak_egq_q   <= '0;
      peak_adm_q   <= '0;
    end else begin
      if (peak_write && paddr == AddrPeakReseq) begin
        peak_reseq_q <= '0;
      end else if (32'(reseq_stat_q.held_cells) > peak_reseq_q) begin
        peak_reseq_q <= 32'(reseq_stat_q.held_cells);
      end
      if (peak_write && paddr == AddrPeakEgq) begin
        peak_egq_q <= '0;
      end else if (32'(egq_stat_q.pages_used) > peak_egq_q) begin
        peak_egq_q <= 32'(egq_stat_q.pages_used);
      end
      if (peak_write && paddr == AddrPeakAdm) begin
        peak_adm_q <= '0;
      end else if (32'(adm_stat_q.pages_used) > peak_adm_q) begin
        peak_adm_q <= 32'(adm_stat_q.pages_used);
      end
    end
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  localparam int IrqBits = 12;

  logic [IrqBits-1:0] irq_event;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_clear;

  always_comb begin
    irq_event = '0;
    irq_event[0] = |adm_stat_q.drop;
    irq_event[1] = |rx_stat_q.malformed;
    irq_event[2] = |rx_stat_q.truncated;
    irq_event[3] = |frx_stat_q.crc_drop;
    irq_event[4] = reseq_stat_q.timeout_valid;
    irq_event[5] = reseq_stat_q.window_drop;
    irq_event[6] = mem_stat_q.wr_err;
    irq_event[7] = mem_stat_q.rd_err;
    irq_event[8] = spray_stat_q.unreachable_drop;
    irq_event[9] = frx_stat_q.entry_drop;
    irq_event[10] = |frx_stat_q.sync_lost;
    irq_event[11] = credit_stat_q.peer_down != '0;
    irq_clear = (complete && pwrite && paddr == AddrIrqStatus) ? IrqBits'(pwdata & byte_mask) : '0;
  end

  // An event in the cycle of a clear keeps its bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq          <= |(((irq_status_q & ~irq_clear) | irq_event) & IrqBits'(cfg_q[CfgIrqEnable]));
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================

  always_comb begin
    mapped     = 1'b0;
    read_value = '0;
    if (paddr == AddrId) begin
      mapped     = 1'b1;
      read_value = IdValue;
    end
    if (paddr == AddrCard) begin
      mapped     = 1'b1;
      read_value = 32'(card_id);
    end
    if (paddr == AddrIrqStatus) begin
      mapped     = 1'b1;
      read_value = 32'(irq_status_q);
    end
    for (int i = 0; i < NumCfg; i++) begin
      if (cfg_hit[i]) begin
        mapped     = 1'b1;
        read_value = cfg_q[i];
      end
    end
    if (counter_mapped) begin
      mapped     = 1'b1;
      read_value = counter_value;
    end
    if (paddr == AddrPeakReseq) begin
      mapped     = 1'b1;
      read_value = peak_reseq_q;
    end
    if (paddr == AddrPeakEgq) begin
      mapped     = 1'b1;
      read_value = peak_egq_q;
    end
    if (paddr == AddrPeakAdm) begin
      mapped     = 1'b1;
      read_value = peak_adm_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata  <= '0;
      pslverr <= 1'b0;
    end else if (access && !wait_q) begin
      prdata  <= pwrite ? '0 : read_value;
      pslverr <= !mapped;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB access changed before it completed");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> psel && penable && $stable(paddr))
  else $error("APB setup phase not followed by the access phase at its address");

  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) access && !wait_q |=> pready)
  else $error("APB access took more than one wait state");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == |(irq_status_q & $past(
      IrqBits'(cfg_q[CfgIrqEnable])
  )))
  else $error("irq out of step with status and enable");
`endif

endmodule
