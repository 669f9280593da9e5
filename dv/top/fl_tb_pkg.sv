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
  import "DPI-C" function void fl_model_cell_out(
    input int id,
    input longint now
  );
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
  import "DPI-C" function void fl_model_count_restart(
    input int src_fic,
    input int dst_fic
  );
  import "DPI-C" function void fl_model_stream_break(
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
  import "DPI-C" function int fl_model_open_peak(
    input int fic,
    input int port
  );
  import "DPI-C" function longint fl_model_packet_info(
    input int src_card,
    input int dst_card,
    input int port,
    input int cls,
    input int number,
    input int what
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
  localparam logic [15:0] RegActiveLimit   = 16'h0190;
  localparam logic [15:0] RegActiveQuantum = 16'h01BC;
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

  // Egress latency bound: from a packet's release by reassembly to its first
  // beat on the line while the egress block holds no other packet
  localparam int EgressLatency = 23;

  // Open packets' pages at the egress, full build (protocol, egress buffer
  // budget)
  localparam int OpenPagesPort = 440;
  localparam int OpenPagesAll  = 3520;

  // Line bytes per cycle at 400 Gb/s and 600 MHz
  localparam real LineBytesPerCycle = 400.0e9 / 8.0 / 600.0e6;

  // Error lines printed in one run
  localparam int ShownErrors = 20;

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
    static int       reach_stagger = 0;
    // Share of beats the first FIC's links take, the fabric's own if negative
    static real      first_tx_share = -1.0;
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
    static int       drop_seq      = -1;
    static real      tx_stall      = 0.0;
    static int       reset_offer   = 0;
    static int       hold_port     = -1;
    static int       hold_release  = 0;
    static int       adm_limit     = -1;
    static int       ctrl_wait     = -1;
    static int       active_limit  = -1;
    // A quarter of the reset value, which takes 9,000 cycles off a bring-up
    static int       refresh       = 1024;
    // Written once every FIC has delivered a packet from every FIC
    static int       refresh_after = -1;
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

    // First packet offered by a FIC toward a FIC since its last data cell
    // toward it, or -1
    static longint   offer_wait    [8][8];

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
      if (failed <= ShownErrors) $display("[%0d] error: %s", now, reason);
    endfunction

    // The error lines stop at ShownErrors, so the verdict gives the total
    // and a reader of the log can tell whether every error was shown
    static function void report_fail();
      $display("%0d errors, %0d shown", failed, (failed < ShownErrors) ? failed : ShownErrors);
      $display("FAIL: %s", fail_reason);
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

  // ==========================================================================
  // Strict-priority wait: packets of classes 7 and 6 behind backlogged flows
  // ==========================================================================

  // One strict packet is in flight at a time, and the next one starts at
  // least 1,000 cycles after its delivery, once the flow that carried it has
  // left the active set. Every strict packet then finds the places of the
  // port held by deficit flows alone.
  class fl_tb_strict;
    static int     source          = -1;
    static longint start_at        = 0;
    static int     gap_min         = 1000;
    static int     gap_max         = 4000;
    static longint bound           = 0;

    static longint offered_at[2][int];
    static int     waiting         = 0;
    static longint next_at         = 0;
    static int     sent        [2] = '{0, 0};
    static int     arrived     [2] = '{0, 0};
    static longint worst       [2] = '{-1, -1};
    static int     worst_number[2] = '{-1, -1};
    static int     late            = 0;

    static function bit due();
      return waiting == 0 && fl_tb_cfg::now >= start_at && fl_tb_cfg::now >= next_at;
    endfunction

    static function void offer(int cls, int number);
      offered_at[cls-6][number] = fl_tb_cfg::now;
      sent[cls-6]++;
      waiting++;
    endfunction

    static function void arrive(int src, int cls, int number);
      longint took;
      if (src != fl_tb_cfg::cards[source] || !offered_at[cls-6].exists(number)) return;
      took = fl_tb_cfg::now - offered_at[cls-6][number];
      offered_at[cls-6].delete(number);
      arrived[cls-6]++;
      waiting--;
      if (took > worst[cls-6]) begin
        worst[cls-6] = took;
        worst_number[cls-6] = number;
      end
      if (took > bound) begin
        late++;
        fl_tb_cfg::fail($sformatf("class %0d packet %0d from card %0d offered at %0d took %0d cycles, bound %0d",
                                  cls, number, src, fl_tb_cfg::now - took, took, bound));
      end
      next_at = fl_tb_cfg::now + $urandom_range(gap_max, gap_min);
    endfunction
  endclass

  // ==========================================================================
  // Removal time: the next packet of a flow after a lost cell
  // ==========================================================================

  // The fabric reports each lost data cell and each intact arrival, and the
  // sink each packet's first beat. The first packet of the lost cell's flow
  // that starts beyond the hole is due by the removal bound after the hole
  // became visible, taken as the latest bound among the holes of its source
  // up to its last cell, plus one reassembly step a sequence number from
  // the hole to that cell. Only a packet whose cells had all arrived by
  // then is checked. Packets ahead of it in its own port and class are
  // allowed for by timing from the end of the last of them if it ended
  // later. The egress latency bound holds only for a block that holds no
  // other packet, so a packet is skipped if the line carried a packet of
  // any port at or after that cycle. The gaps between such packets are not
  // covered by the bound. Otherwise the cycles in which the line was idle
  // with the port ready must not exceed EgressLatency.
  class fl_tb_removal;
    typedef struct {
      int     seq;
      int     slot;
      longint visible;
      int     bound;
      bit     long_run;
      bit     done;
    } hole_t;

    localparam int SeqMask  = 16383;
    localparam int Window   = 8192;
    localparam int RunLook  = 64;
    localparam int Recent   = 8000;
    localparam int IdleSpan = 16384;
    localparam int FlowsPerSource = 64;

    static bit     enabled = 1'b0;
    static bit     trace = 1'b0;
    static hole_t  holes     [8][8][$];
    static int     invisible [8][8];
    static longint lost_time [8][8][16384];
    static longint seen_time [8][8][16384];
    static int     newest    [8][8];
    static int     idle_total[8][8];
    static int     idle_hist [8][8][IdleSpan];
    static longint class_end [8][8][8];
    static longint line_end  [8];

    // Results
    static int     checked      = 0;
    static int     not_held     = 0;
    static int     block_busy   = 0;
    static int     unknown      = 0;
    static int     holes_timed  = 0;
    static longint worst_wait   = -1000000;
    static int     worst_idle   = 0;
    static int     late         = 0;

    static function void start();
      for (int s = 0; s < 8; s++)
        for (int g = 0; g < 8; g++) begin
          invisible[s][g] = 0;
          newest[s][g] = -1;
          holes[s][g].delete();
          for (int q = 0; q < 16384; q++) begin
            lost_time[s][g][q] = -1;
            seen_time[s][g][q] = -1;
          end
        end
      for (int g = 0; g < 8; g++) begin
        line_end[g] = -1;
        for (int p = 0; p < 8; p++) begin
          idle_total[g][p] = 0;
          for (int c = 0; c < 8; c++) class_end[g][p][c] = -1;
        end
      end
    endfunction

    static function int ahead(int seq, int base);
      return (seq - base) & SeqMask;
    endfunction

    // Lost cells in a row around seq, seq itself included
    static function int run_length(int s, int g, int seq);
      int count = 1;
      for (int k = 1; k < RunLook && lost_time[s][g][(seq-k)&SeqMask] >= 0 &&
           lost_time[s][g][(seq-k)&SeqMask] >= fl_tb_cfg::now - Recent; k++)
        count++;
      for (int k = 1; k < RunLook && lost_time[s][g][(seq+k)&SeqMask] >= 0 &&
           lost_time[s][g][(seq+k)&SeqMask] >= fl_tb_cfg::now - Recent; k++)
        count++;
      return count;
    endfunction

    static function void show(int s, int g, int index, longint at);
      int n = run_length(s, g, holes[s][g][index].seq);
      holes[s][g][index].visible  = at;
      holes[s][g][index].long_run = n > 2;
      holes[s][g][index].bound    = fl_tb_cfg::hole_timeout + 32 + (n > 2 ? n + FlowsPerSource : 0);
      invisible[s][g]--;
      holes_timed++;
    endfunction

    // A data cell of flow slot (port x 8 + class) lost on its way from FIC
    // s to FIC g. Cells beyond it that already arrived timed its hole.
    static function void lost(int s, int g, int seq, int slot);
      hole_t  h;
      longint first = -1;
      if (!enabled || s < 0 || g < 0) return;
      lost_time[s][g][seq] = fl_tb_cfg::now;
      h.seq = seq;
      h.slot = slot;
      h.visible = -1;
      h.bound = 0;
      h.long_run = 1'b0;
      h.done = 1'b0;
      holes[s][g].push_back(h);
      invisible[s][g]++;
      if (newest[s][g] >= 0 && ahead(newest[s][g], seq) >= 1 && ahead(newest[s][g], seq) < RunLook * 16)
        for (int k = 1; k <= ahead(newest[s][g], seq); k++) begin
          longint at = seen_time[s][g][(seq+k)&SeqMask];
          if (at >= fl_tb_cfg::now - Recent && (first < 0 || at < first)) first = at;
        end
      if (first >= 0) show(s, g, holes[s][g].size() - 1, first);
      prune(s, g);
    endfunction

    // An intact data (ctype 1) or control (ctype 2) cell from FIC s reaches
    // FIC g at cycle at
    static function void arrived(int s, int g, int ctype, int seq, longint at);
      if (!enabled || s < 0 || g < 0) return;
      if (ctype == 1) begin
        seen_time[s][g][seq] = at;
        lost_time[s][g][seq] = -1;
        if (newest[s][g] < 0 || (ahead(seq, newest[s][g]) >= 1 && ahead(seq, newest[s][g]) < 8192)) newest[s][g] = seq;
      end
      if (invisible[s][g] == 0) return;
      foreach (holes[s][g][i])
        if (holes[s][g][i].visible < 0 && ahead(seq, holes[s][g][i].seq) >= 1 && ahead(seq, holes[s][g][i].seq) < 8192)
          show(s, g, i, at);
    endfunction

    static function void prune(int s, int g);
      while (holes[s][g].size() > 512 && holes[s][g][0].visible >= 0) holes[s][g].pop_front();
    endfunction

    // Line idle with the port ready, sampled by the sink once a cycle
    static function void sample(int g, int port, bit idle);
      idle_hist[g][port][fl_tb_cfg::now%IdleSpan] = idle_total[g][port];
      if (idle) idle_total[g][port]++;
    endfunction

    static function int idle_since(int g, int port, longint from);
      longint start = from;
      if (start <= fl_tb_cfg::now - IdleSpan) start = fl_tb_cfg::now - IdleSpan + 1;
      return idle_total[g][port] - idle_hist[g][port][start%IdleSpan];
    endfunction

    // Packet number of flow (src_card, port, cls) started on the line of
    // FIC g at cycle first_beat
    static function void left(int g, int src_card, int port, int cls, int number, longint first_beat);
      int     s = fl_tb_cfg::card_fic(src_card);
      int     slot = port * 8 + cls;
      int     first_seq;
      int     last_seq;
      int     hole = -1;
      longint ready;
      longint due = -1;
      int     idle;
      if (!enabled || s < 0) return;
      first_seq = int'(fl_model_packet_info(src_card, fl_tb_cfg::cards[g], port, cls, number, 1));
      if (trace)
        $display("[%0d] removal: FIC %0d p%0d from %0d c%0d packet %0d first beat %0d seq %0d to %0d ready %0d", fl_tb_cfg::now,
                 g, port, s, cls, number, first_beat, first_seq,
                 fl_model_packet_info(src_card, fl_tb_cfg::cards[g], port, cls, number, 2),
                 fl_model_packet_info(src_card, fl_tb_cfg::cards[g], port, cls, number, 0));
      if (first_seq < 0) return;

      // the earliest unmatched hole of the flow before the packet's start
      foreach (holes[s][g][i])
        if (!holes[s][g][i].done && holes[s][g][i].slot == slot && ahead(first_seq, holes[s][g][i].seq) >= 1 &&
            ahead(first_seq, holes[s][g][i].seq) < Window) begin
          holes[s][g][i].done = 1'b1;
          if (hole < 0 || ahead(holes[s][g][hole].seq, holes[s][g][i].seq) < Window) hole = i;
        end
      if (hole < 0) return;
      last_seq = int'(fl_model_packet_info(src_card, fl_tb_cfg::cards[g], port, cls, number, 2));
      ready = fl_model_packet_info(src_card, fl_tb_cfg::cards[g], port, cls, number, 0);
      if (ready < 0 || last_seq < 0) begin
        unknown++;
        return;
      end

      // every hole of the source from the first to the packet's last cell
      foreach (holes[s][g][i]) begin
        int     from_hole = ahead(holes[s][g][i].seq, holes[s][g][hole].seq);
        int     to_end = ahead(last_seq, holes[s][g][i].seq);
        longint hole_due;
        if (from_hole >= Window || to_end < 1 || to_end >= Window) continue;
        if (holes[s][g][i].visible < 0) begin
          unknown++;
          return;
        end
        hole_due = holes[s][g][i].visible + holes[s][g][i].bound;
        // a hole no reference names is found by the gap at its flow's next
        // cell, so its bound runs from that cell's arrival at the latest
        if (holes[s][g][i].long_run && ready + holes[s][g][i].bound > hole_due) hole_due = ready + holes[s][g][i].bound;
        if (hole_due > due) due = hole_due;
      end
      if (ready > due) begin
        not_held++;
        return;
      end
      due += ahead(last_seq, holes[s][g][hole].seq);
      if (class_end[g][port][cls] >= due) due = class_end[g][port][cls] + 1;
      if (line_end[g] >= due) begin
        block_busy++;
        return;
      end
      checked++;
      if (first_beat - due > worst_wait) worst_wait = first_beat - due;
      if (first_beat <= due + EgressLatency) return;
      idle = idle_since(g, port, due);
      if (idle > worst_idle) worst_idle = idle;
      if (idle > EgressLatency) begin
        late++;
        fl_tb_cfg::fail($sformatf({"FIC %0d port %0d: packet %0d of flow %0d>%0d c%0d, next after lost seq %0d visible at ",
                                   "%0d, started at %0d, due by %0d, %0d idle cycles after (bound %0d)"}, g, port, number,
                                  s, g, cls, holes[s][g][hole].seq, holes[s][g][hole].visible, first_beat, due, idle,
                                  EgressLatency));
      end
    endfunction

    // Last beat of a packet of the port and class on the line of FIC g
    static function void ended(int g, int port, int cls);
      class_end[g][port][cls] = fl_tb_cfg::now;
      line_end[g] = fl_tb_cfg::now;
    endfunction

    static function void report();
      int unmatched = 0;
      $display("%s", $sformatf({"Removal time: %0d holes timed, %0d next packets checked, %0d late (not checked: ",
                                "%0d arrived after their bound, %0d behind other packets, %0d unknown)"}, holes_timed,
                               checked, late, not_held, block_busy, unknown));
      for (int s = 0; s < 8; s++)
        for (int g = 0; g < 8; g++)
          foreach (holes[s][g][i])
            if (!holes[s][g][i].done && unmatched++ < 8)
              $display("  hole %0d>%0d seq %0d of p%0d c%0d visible at %0d: no later packet of its flow delivered", s, g,
                       holes[s][g][i].seq, holes[s][g][i].slot / 8, holes[s][g][i].slot % 8, holes[s][g][i].visible);
      if (checked > 0)
        $display("  latest first beat %0d cycles past its due cycle, most idle cycles after it %0d (bound %0d)",
                 worst_wait, worst_idle, EgressLatency);
    endfunction
  endclass

  // ==========================================================================
  // Place-stage stall, FIC 0 toward cards P (FIC 1) and Q (FIC 2)
  // ==========================================================================

  class fl_tb_stall;
    localparam real ShareP = 0.7;

    static bit     only_p     = 1'b0;
    static longint line_from  = 0;
    static int     fall_after = -1;
    static int     hold_links = 7;
    static real    share_p    = 0.5;
    static real    share_q    = 0.0625;
    static longint words_to[8];

    static function void start();
      only_p = 1'b0;
      for (int g = 0; g < 8; g++) words_to[g] = 0;
    endfunction

    static function int card();
      if (only_p || fl_tb_cfg::urand() < ShareP) return fl_tb_cfg::cards[1];
      return fl_tb_cfg::cards[2];
    endfunction

    // Memory words of a packet toward FIC g, its delimiter included
    static function void offered(int g, int len);
      if (g >= 0) words_to[g] += 1 + (len + 7) / 8;
    endfunction
  endclass

endpackage
