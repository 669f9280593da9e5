// =============================================================================
// fl_csr_count.sv  Event counters of the register block
// =============================================================================

module fl_csr_count (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                    [15:0] paddr,
    input  logic                           setup,
    // The levels go to the peak registers of the parent, and the timeout
    // source has no counter
    /* verilator lint_off UNUSEDSIGNAL */
    input  fl_pkg::fl_rx_stat_t            rx_stat,
    input  fl_pkg::fl_adm_stat_t           adm_stat,
    input  fl_pkg::fl_mem_stat_t           mem_stat,
    input  fl_pkg::fl_spray_stat_t         spray_stat,
    input  fl_pkg::fl_frx_stat_t           frx_stat,
    input  fl_pkg::fl_reseq_stat_t         reseq_stat,
    input  fl_pkg::fl_egq_stat_t           egq_stat,
    input  fl_pkg::fl_credit_stat_t        credit_stat,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           mapped,
    output logic                    [31:0] value
);

  import fl_pkg::*;

  // ===========================================================================
  // Counter map
  // ===========================================================================

  // Counters, in the order of the map
  localparam int CntRxPackets = 0;
  localparam int CntRxMalformed = 1;
  localparam int CntRxTruncated = 2;
  localparam int CntAdmDrop = 3;
  localparam int CntMemWrErr = 11;
  localparam int CntMemRdErr = 12;
  localparam int CntCrcDrop = 13;
  localparam int CntUnreach = 21;
  localparam int CntEntryDrop = 22;
  localparam int CntWindowDrop = 23;
  localparam int CntTimeoutCells = 24;
  localparam int CntDiscard = 25;
  localparam int CntTxPackets = 26;
  localparam int CntTxBytes = 34;
  localparam int CntTxClass = 42;
  localparam int CntDataCells = 50;
  localparam int CntCtrlCells = 51;
  localparam int CntAdmAdmit = 52;
  localparam int CntSyncLost = 53;
  localparam int CntGrants = 61;
  localparam int CntGrantCells = 69;
  localparam int CntGrantClose = 77;
  localparam int CntRefused = 78;
  localparam int CntRestart = 79;
  localparam int CntPeerDown = 80;
  localparam int CntCreditCells = 81;
  localparam int NumCnt = 82;

  function automatic logic [15:0] counter_addr(int index);
    if (index < CntAdmDrop) begin
      return 16'h1000 + 16'(4 * index);
    end else if (index < CntMemWrErr) begin
      return 16'h1010 + 16'(4 * (index - CntAdmDrop));
    end else if (index < CntCrcDrop) begin
      return 16'h1030 + 16'(4 * (index - CntMemWrErr));
    end else if (index < CntUnreach) begin
      return 16'h1040 + 16'(4 * (index - CntCrcDrop));
    end else if (index < CntTxPackets) begin
      return 16'h1060 + 16'(4 * (index - CntUnreach));
    end else if (index < CntTxBytes) begin
      return 16'h1080 + 16'(4 * (index - CntTxPackets));
    end else if (index < CntTxClass) begin
      return 16'h10A0 + 16'(4 * (index - CntTxBytes));
    end else if (index < CntDataCells) begin
      return 16'h10C0 + 16'(4 * (index - CntTxClass));
    end else if (index < CntSyncLost) begin
      return 16'h10EC + 16'(4 * (index - CntDataCells));
    end else if (index < CntGrants) begin
      return 16'h1100 + 16'(4 * (index - CntSyncLost));
    end else if (index < CntGrantCells) begin
      return 16'h1120 + 16'(4 * (index - CntGrants));
    end else if (index < CntGrantClose) begin
      return 16'h1140 + 16'(4 * (index - CntGrantCells));
    end
    return 16'h1160 + 16'(4 * (index - CntGrantClose));
  endfunction

  // ===========================================================================
  // Counting
  // ===========================================================================


  localparam int IncW = 16;

  logic [NumCnt-1:0][IncW-1:0] increment;
  logic [NumCnt-1:0][IncW-1:0] increment_q;
  logic [NumCnt-1:0][    31:0] counter_q;
  logic [NumCnt-1:0]           counter_hit;

  // A field may carry two events in one cycle, and both are counted
  always_comb begin
    increment = '0;
    increment[CntRxPackets] = IncW'(rx_stat.packet[0]) + IncW'(rx_stat.packet[1]);
    increment[CntRxMalformed] = IncW'(rx_stat.malformed[0]) + IncW'(rx_stat.malformed[1]);
    increment[CntRxTruncated] = IncW'(rx_stat.truncated[0]) + IncW'(rx_stat.truncated[1]);
    for (int i = 0; i < 2; i++) begin
      if (adm_stat.drop[i]) begin
        increment[CntAdmDrop+int'(adm_stat.drop_cls[i])] += IncW'(1);
      end
    end
    increment[CntMemWrErr] = IncW'(mem_stat.wr_err);
    increment[CntMemRdErr] = IncW'(mem_stat.rd_err);
    for (int l = 0; l < NumLinks; l++) begin
      increment[CntCrcDrop+l] = IncW'(frx_stat.crc_drop[l]);
    end
    increment[CntUnreach]    = IncW'(spray_stat.unreachable_drop);
    increment[CntEntryDrop]  = IncW'(frx_stat.entry_drop);
    increment[CntWindowDrop] = IncW'(reseq_stat.window_drop);
    increment[CntTimeoutCells] = reseq_stat.timeout_valid ? IncW'(reseq_stat.timeout_cells) : '0;
    increment[CntDiscard] = IncW'(reseq_stat.packet_discard);
    for (int i = 0; i < 2; i++) begin
      if (egq_stat.tx[i].valid) begin
        increment[CntTxPackets+int'(egq_stat.tx[i].port)] += IncW'(1);
        increment[CntTxBytes+int'(egq_stat.tx[i].port)] += IncW'(egq_stat.tx[i].bytes);
        increment[CntTxClass+int'(egq_stat.tx[i].cls)] += IncW'(1);
      end
    end
    increment[CntDataCells] = IncW'(spray_stat.data_cell);
    increment[CntCtrlCells] = IncW'(spray_stat.ctrl_cell);
    increment[CntAdmAdmit]  = IncW'(adm_stat.admit[0]) + IncW'(adm_stat.admit[1]);
    for (int l = 0; l < NumLinks; l++) begin
      increment[CntSyncLost+l] = IncW'(frx_stat.sync_lost[l]);
    end
    if (credit_stat.grant) begin
      increment[CntGrants+int'(credit_stat.grant_port)] = IncW'(1);
      increment[CntGrantCells+int'(credit_stat.grant_cls)] = IncW'(credit_stat.grant_cells);
    end
    increment[CntGrantClose]  = IncW'(credit_stat.grant_close);
    increment[CntRefused]     = IncW'(credit_stat.refused);
    increment[CntRestart]     = IncW'(credit_stat.restart);
    increment[CntPeerDown]    = IncW'(credit_stat.peer_down);
    increment[CntCreditCells] = IncW'(credit_stat.ctrl_cell);
  end

  always_comb begin
    for (int i = 0; i < NumCnt; i++) begin
      counter_hit[i] = paddr == counter_addr(i);
    end
  end

  // Increments are registered before they are added, so the decode and the
  // counter carries fall in separate cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q <= '0;
      counter_q   <= '0;
    end else begin
      increment_q <= increment;
      for (int i = 0; i < NumCnt; i++) begin
        counter_q[i] <= counter_q[i] + 32'(increment_q[i]);
      end
    end
  end

  // ===========================================================================
  // Read select
  // ===========================================================================

  // The counter is picked in the setup phase, whose paddr APB holds into the
  // access phase, so the access phase has time to add the increment still in
  // flight. A read then holds every event that arrived before its setup phase.
  logic [NumCnt-1:0] counter_sel_q;
  logic [      31:0] picked_count;
  logic [  IncW-1:0] picked_increment;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_sel_q <= '0;
    end else if (setup) begin
      counter_sel_q <= counter_hit;
    end
  end

  always_comb begin
    picked_count     = '0;
    picked_increment = '0;
    for (int i = 0; i < NumCnt; i++) begin
      if (counter_sel_q[i]) begin
        picked_count     = picked_count | counter_q[i];
        picked_increment = picked_increment | increment_q[i];
      end
    end
  end

  assign mapped = counter_sel_q != '0;
  assign value  = picked_count + 32'(picked_increment);

endmodule
