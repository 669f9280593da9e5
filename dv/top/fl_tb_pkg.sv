// ============================================================================
// fl_tb_pkg.sv : top testbench settings and model imports
// ============================================================================

package fl_tb_pkg;

  // ==========================================================================
  // Reference model and cell checks
  // ==========================================================================

  import "DPI-C" function void fl_model_init(input int fics, input int gap_wait);
  import "DPI-C" function void fl_model_set_card(input int fic, input int card);
  import "DPI-C" function int fl_model_offer(
    input int fic,
    input int dst_card,
    input int port,
    input int cls,
    input int len,
    input int kind,
    input longint now
  );
  import "DPI-C" function longint fl_model_word(
    input int src_card,
    input int dst_card,
    input int port,
    input int cls,
    input int number,
    input int index
  );
  import "DPI-C" function int fl_model_cell_in(
    input int plane,
    input int src_fic,
    input bit [2047:0] cell_bits,
    input longint now
  );
  import "DPI-C" function void fl_model_cell_lost(
    input int id,
    input int reason,
    input longint now
  );
  import "DPI-C" function void fl_model_cell_out(input int id);
  import "DPI-C" function void fl_model_seq_lost(
    input int src_card,
    input int dst_card,
    input int seq
  );
  import "DPI-C" function void fl_model_seq_cut(input bit [2047:0] cell_bits);
  import "DPI-C" function int fl_model_run_watch(
    input int src_card,
    input int dst_card,
    input int first,
    input int count,
    input int keep
  );
  import "DPI-C" function longint fl_model_watch(input int index);
  import "DPI-C" function void fl_model_flow_report(input int src_card, input int dst_card);
  import "DPI-C" function int fl_model_deliver(
    input int fic,
    input int port,
    input int src_card,
    input int cls,
    input int len,
    input byte unsigned data[9216],
    input longint now
  );
  import "DPI-C" function void fl_model_tick(input longint now);
  import "DPI-C" function void fl_model_reset_fic(
    input int fic,
    input longint reset_start
  );
  import "DPI-C" function void fl_model_session_restart(
    input int src_fic,
    input int dst_fic
  );
  import "DPI-C" function void fl_model_flush();
  import "DPI-C" function int fl_model_outstanding();
  import "DPI-C" function void fl_model_set_adm(
    input int fic,
    input int cls,
    input int count
  );
  import "DPI-C" function void fl_model_set_limit(
    input int fic,
    input int what,
    input int index,
    input int value,
    input longint now
  );
  import "DPI-C" function int fl_model_adm_last();
  import "DPI-C" function int fl_model_ctrl_in(
    input int src_fic,
    input bit [2047:0] cell_bits,
    input longint now
  );
  import "DPI-C" function void fl_model_ctrl_out(
    input int dst_fic,
    input bit [2047:0] cell_bits,
    input longint now
  );
  import "DPI-C" function void fl_model_cell_cut(
    input int src_fic,
    input bit [2047:0] cell_bits
  );
  import "DPI-C" function int fl_model_finish(input int drained);
  import "DPI-C" function int fl_model_count(
    input int fic,
    input int what,
    input int index
  );
  import "DPI-C" function int fl_model_errors();
  import "DPI-C" function string fl_model_first_error();
  import "DPI-C" function int fl_tb_hcs(input bit [2047:0] cell_bits);
  import "DPI-C" function int fl_tb_crc(input bit [2047:0] cell_bits);
  import "DPI-C" function void fl_tb_cell_seal(inout bit [2047:0] cell_bits);
  import "DPI-C" function void fl_tb_exit(input int code);

  // ==========================================================================
  // Model enumerations (mirror fl_model.h)
  // ==========================================================================

  localparam int KindNormal   = 0;
  localparam int KindRunt     = 1;
  localparam int KindOversize = 2;

  localparam int AdmAdmit     = 0;
  localparam int AdmMaybe     = 1;
  localparam int AdmDrop      = 2;

  localparam int SetVoqLimit  = 0;
  localparam int SetPoolLimit = 1;
  localparam int SetReserve   = 2;
  localparam int SetSealWait  = 3;
  localparam int SetPages     = 4;
  localparam int SetWritten   = 16;

  localparam int LossDrop     = 0;
  localparam int LossCorrupt  = 1;
  localparam int LossLifetime = 2;
  localparam int LossLinkDown = 3;
  localparam int LossUnreach  = 4;

  localparam int CntOffered      = 0;
  localparam int CntAdmDefinite  = 1;
  localparam int CntAdmAmbiguous = 2;
  localparam int CntRunts        = 3;
  localparam int CntOversize     = 4;
  localparam int CntRemoved      = 5;
  localparam int CntRemovedAmbig = 6;
  localparam int CntLostData     = 7;
  localparam int CntGaps         = 8;
  localparam int CntPending      = 9;
  localparam int CntDelivered    = 10;
  localparam int CntRemovedUnseen = 11;
  localparam int CntRemovedMaybe = 12;
  localparam int CntDeliveredCls = 13;
  localparam int CntResetLost    = 14;
  localparam int CntResetKept    = 15;
  localparam int CntAdmCertain   = 16;
  localparam int CntAdmMaybe     = 17;
  localparam int CntAdmReason    = 18;
  localparam int CntJumboMiddle  = 19;

  // ==========================================================================
  // Register map
  // ==========================================================================

  localparam logic [15:0] RegId            = 16'h0000;
  localparam logic [15:0] RegCard          = 16'h0004;
  localparam logic [15:0] RegIrqStatus     = 16'h0010;
  localparam logic [15:0] RegIrqEnable     = 16'h0014;
  localparam logic [15:0] RegAdmVoqLimit   = 16'h0100;
  localparam logic [15:0] RegAdmPoolLimit  = 16'h0120;
  localparam logic [15:0] RegAdmReserve    = 16'h0140;
  localparam logic [15:0] RegSealWait      = 16'h0144;
  localparam logic [15:0] RegCtrlWait      = 16'h0148;
  localparam logic [15:0] RegRefresh       = 16'h014C;
  localparam logic [15:0] RegLinkMask      = 16'h0150;
  localparam logic [15:0] RegReachAging    = 16'h0154;
  localparam logic [15:0] RegCellLifetime  = 16'h0158;
  localparam logic [15:0] RegHoleTimeout   = 16'h015C;
  localparam logic [15:0] RegPortRate      = 16'h0160;
  localparam logic [15:0] RegCreditMargin  = 16'h0180;
  localparam logic [15:0] RegRxPackets     = 16'h1000;
  localparam logic [15:0] RegRxMalformed   = 16'h1004;
  localparam logic [15:0] RegRxTruncated   = 16'h1008;
  localparam logic [15:0] RegAdmDrop       = 16'h1010;
  localparam logic [15:0] RegMemWrErr      = 16'h1030;
  localparam logic [15:0] RegMemRdErr      = 16'h1034;
  localparam logic [15:0] RegCrcDrop       = 16'h1040;
  localparam logic [15:0] RegUnreachDrop   = 16'h1060;
  localparam logic [15:0] RegEntryDrop     = 16'h1064;
  localparam logic [15:0] RegWindowDrop    = 16'h1068;
  localparam logic [15:0] RegTimeoutCells  = 16'h106C;
  localparam logic [15:0] RegDiscardPkts   = 16'h1070;
  localparam logic [15:0] RegTxPackets     = 16'h1080;
  localparam logic [15:0] RegTxBytes       = 16'h10A0;
  localparam logic [15:0] RegTxClassPkts   = 16'h10C0;
  localparam logic [15:0] RegPeakReseq     = 16'h10E0;
  localparam logic [15:0] RegPeakEgq       = 16'h10E4;
  localparam logic [15:0] RegPeakAdm       = 16'h10E8;
  localparam logic [15:0] RegDataCellsTx   = 16'h10EC;
  localparam logic [15:0] RegCtrlCellsTx   = 16'h10F0;
  localparam logic [15:0] RegAdmAdmit      = 16'h10F4;
  localparam logic [15:0] RegSyncLost      = 16'h1100;
  localparam logic [15:0] RegGrantCells    = 16'h1140;
  localparam logic [15:0] RegRestarts      = 16'h1168;
  localparam logic [15:0] RegPeerDown      = 16'h116C;
  localparam logic [15:0] RegCreditCellsTx = 16'h1170;

  localparam int unsigned IdValue = 32'h464C_0100;
  localparam int unsigned IrqAll  = 32'h0000_0FFF;

  // Interrupt bits
  localparam int IrqAdmDrop   = 0;
  localparam int IrqMalformed = 1;
  localparam int IrqTruncated = 2;
  localparam int IrqCrc       = 3;
  localparam int IrqTimeout   = 4;
  localparam int IrqWindow    = 5;
  localparam int IrqMemWrErr  = 6;
  localparam int IrqMemRdErr  = 7;
  localparam int IrqUnreach   = 8;
  localparam int IrqEntryDrop = 9;
  localparam int IrqSyncLost  = 10;
  localparam int IrqPeerDown  = 11;

  // Reset values the restart bound is computed from
  localparam int CtrlWaitReset = 64;
  localparam int SealWaitReset = 32;
  localparam int AdmVoqLimitReset = 4096;
  localparam int AdmReserveReset  = 80;

  // Line bytes per cycle at 400 Gb/s and 600 MHz
  localparam real LineBytesPerCycle = 400.0e9 / 8.0 / 600.0e6;

  // ==========================================================================
  // Run settings shared by every testbench model
  // ==========================================================================

  class fl_tb_cfg;
    static string    test          = "smoke";
    static int       seed          = 1;
    static int       fics          = 1;
    static real      load          = 1.0;
    static int       size_min      = 64;
    static int       size_max      = 9216;
    static int       size_list[$];
    static int       sources       = 7;
    static int       port          = 2;
    static int       skew          = 0;
    static real      cell_drop     = 0.0;
    static real      cell_corrupt  = 0.0;
    static int       link          = -1;
    static longint   at            = -1;
    static longint   cycles        = 20000;
    static longint   warmup        = 0;
    static longint   drain         = 200000;
    static int       packets       = 0;
    static int       classes       = 8;
    static real      runts         = 0.0;
    static real      oversize      = 0.0;
    static int       axi_reverse   = 0;
    static int       mem_lat_min   = 30;
    static int       mem_lat_max   = 200;
    static real      mem_rd_err    = 0.0;
    static real      mem_wr_err    = 0.0;
    static real      mem_ready     = 0.8;
    static int       fc_threshold  = 48;
    static int       lifetime      = 3000;
    static int       reach_period  = 1024;
    static int       reach_card    = -1;
    static longint   reach_until   = -1;
    static int       reset_fic     = -1;
    static int       slow_plane    = -1;
    static int       slow_delay    = 1500;
    static int       hole_timeout  = 1024;
    static int       port_rate     = 682667;
    static int       spread_cards  = 0;
    static int       fixed_dst     = -1;
    static int       fixed_port    = -1;
    static int       fixed_class   = -1;
    static int       drop_nth      = -1;
    static real      tx_stall      = 0.0;
    static int       reset_offer   = 0;
    static int       hold_port     = -1;
    static int       hold_release  = 0;
    static int       adm_limit     = -1;
    static int       ctrl_wait     = -1;
    // A quarter of the reset value, which takes 9,000 cycles off a bring-up
    static int       refresh       = 1024;
    static int       pair_fcc      = -1;
    static int       pair_gap      = 0;
    static int       irq_trials    = 0;
    static int       adm_sweep     = 0;
    static int       bringup_check = 0;
    static longint   pair_a_time   = -1;
    static longint   pair_done     = -1;

    // Per-FIC tallies of the line models
    static longint   first_at      [8][128];
    static int       class_out     [8][8];
    static longint   words_in      [8];
    static longint   words_out     [8];
    static int       line_packets  [8];

    // Line bytes per egress port (FIC, port), before and inside the window
    static longint   offered_early [8][8];
    static longint   offered_window[8][8];
    static longint   sent_early    [8][8];
    static int       cards[8];
    static int       drained_end   = 1;
    static int       sources_stop  = 0;
    static longint   now           = 0;
    static longint   window_start  = 0;
    static longint   window_end    = 0;
    static int       failed        = 0;
    static string    fail_reason   = "";

    // First failure wins the verdict line
    static function void fail(string reason);
      if (failed == 0) fail_reason = reason;
      failed++;
      if (failed <= 20) $display("[%0d] error: %s", now, reason);
    endfunction

    static function int card_fic(int card);
      for (int i = 0; i < fics; i++) if (cards[i] == card) return i;
      return -1;
    endfunction

    static function real urand();
      return real'($urandom) / 4294967296.0;
    endfunction
  endclass

  // ==========================================================================
  // Cover point tallies, printed at the end of a run
  // ==========================================================================

  class fl_tb_cover;
    static int    hits[string];
    static string names[$];

    static function void declare(string name);
      if (hits.exists(name)) return;
      hits[name] = 0;
      names.push_back(name);
    endfunction

    static function void hit(string name, int count = 1);
      if (!hits.exists(name)) declare(name);
      hits[name] += count;
    endfunction

    // One line a cover point; dv/cover_table.sh reads them from the logs
    static function void report();
      int covered = 0;
      foreach (names[i]) if (hits[names[i]] > 0) covered++;
      $display("Cover points hit: %0d of %0d", covered, names.size());
      foreach (names[i]) $display("  cover %-28s %8d%s", names[i], hits[names[i]], hits[names[i]] > 0 ? "" : "  (not hit)");
    endfunction
  endclass

endpackage
