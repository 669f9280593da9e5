// ============================================================================
// tb_fl_credit_spec.sv : credit scheduler specification bench
// ============================================================================

module tb_fl_credit_spec;

  timeunit 1ns; timeprecision 1ps;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  longint watchdog_cycles = 400000;
  localparam int OwnCard = 9;
  localparam int Lifetime = 256;
  localparam int Refresh = 256;
  localparam int CtrlWait = 16;
  localparam int FlowCap = 8;
  localparam int WindowCells = 1024;
  localparam int GateHistory = 64;
  localparam int RestartSlack = 64;
  localparam int CountMask = (1 << CountW) - 1;
  // A grant may be decided on a status this many cycles older than its cell
  localparam int GrantLag = CtrlWait + 64;
  // Reset value of ACTIVE_FLOW_LIMIT for the build
  localparam int ActiveLimit = (CFG.egq_pages - CFG.egq_pages / 8) / (CFG.ports * 40);
  localparam int ActiveQuantum = 64;
  localparam int FullVoq = 65536;

  // ==========================================================================
  // Clock, reset, run control
  // ==========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  int     seed;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(negedge clk) begin
    cycle++;
    if (cycle > watchdog_cycles) begin
      $display("FAIL: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Findings that let the run go on are collected and fail it at the end
  int    violations = 0;
  int    peak_active = 0;
  string first_violation;

  int    finding_count[string];

  function automatic void violation(string reason);
    string kind = reason.substr(0, (reason.len() < 24) ? reason.len() - 1 : 23);
    if (violations == 0) first_violation = $sformatf("%s (cycle %0d)", reason, cycle);
    if (!finding_count.exists(kind)) begin
      finding_count[kind] = 0;
      $display("FINDING: %s (cycle %0d)", reason, cycle);
    end
    finding_count[kind]++;
    violations++;
  endfunction

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, reason);
  endfunction

  // ==========================================================================
  // Design under test
  // ==========================================================================

  fl_regs_t                       regs;
  logic                           status_valid = 1'b0;
  logic                           status_ready;
  fl_status_t                     status;
  logic                           restart_valid = 1'b0;
  logic                           restart_ready;
  fl_restart_t                    restart;
  logic                           retire_valid = 1'b0;
  fl_retire_t                     retire;
  logic                           open_valid = 1'b0;
  fl_open_t                       open;
  fl_egq_occ_t                    occ;
  logic            [MaxCards-1:0] card_reachable = '1;
  logic                           credit_cell_valid;
  logic                           credit_cell_ready = 1'b1;
  fl_ctrl_cell_t                  credit_cell;
  fl_peer_t                       peer;
  fl_credit_stat_t                stat;

  fl_credit #(
      .CFG(CFG)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .card_id          (card_t'(OwnCard)),
      .regs             (regs),
      .status_valid     (status_valid),
      .status_ready     (status_ready),
      .status           (status),
      .restart_valid    (restart_valid),
      .restart_ready    (restart_ready),
      .restart          (restart),
      .retire_valid     (retire_valid),
      .retire           (retire),
      .open_valid       (open_valid),
      .open             (open),
      .occ              (occ),
      .card_reachable   (card_reachable),
      .credit_cell_valid(credit_cell_valid),
      .credit_cell_ready(credit_cell_ready),
      .credit_cell      (credit_cell),
      .peer             (peer),
      .stat             (stat)
  );

  // ==========================================================================
  // Model: source VOQs, the fabric and the egress buffer
  // ==========================================================================

  // One flow: the source VOQ and what the design has been told and granted
  class Flow;
    int     card;
    port_t  port;
    class_t cls;
    // source side
    int     demand;
    int     recv;
    int     sent;
    int     returned;
    int     backlog;
    bit     owes_status;
    // packets of the flow, in cells
    int     packet_cells;
    int     in_packet;
    int     position;
    int     skip_cells;
    bit     open_now;
    int     remaining;
    // what the design knows and did
    int     granted;
    int     rep_demand;
    int     rep_sent;
    int     rep_returned;
    int     received;
    longint grants_total;
    longint measured;
    // closing grants at the source: flag of the newest grant, position in
    // the packet being sent
    bit     close;
    bit     close_sent;
    int     src_pos;
    // giving way: cells granted since the flow last became active
    int     used;
    int     closing;
    longint first_grant;
    longint status_at;
    // status snapshots taken by the design: cycle, demand, sent, returned
    longint snap_t    [$];
    int     snap_demand [$];
    int     snap_sent   [$];
    int     snap_ret    [$];
  endclass

  class Entry;
    longint     due;
    int         card;
    bit         is_grant;
    fl_status_t st;
    fl_entry_t  entries  [$];
    restart_e   code;
    bit         bogus;
  endclass

  class Arrival;
    longint due;
    int     flow;
    bit     lose;
  endclass

  Flow      flows                  [          $];
  int       flow_at                [int];
  int       peers                  [          $];
  int       peer_count = 10;
  Entry     status_pool            [          $];
  Entry     restart_pool           [          $];
  Entry     grant_pool             [          $];
  Arrival   arrivals               [          $];
  Entry     cur_status;
  Entry     cur_restart;

  // egress buffer pages: per port, pages of complete packets wait to drain
  int       port_pages             [   NumPorts];
  int       total_pages;
  int       drain_ready            [   NumPorts];
  longint   drained                [   NumPorts];
  longint   drain_credit           [   NumPorts];
  int       retired                [int];
  int       retire_queue           [          $];
  fl_open_t open_queue             [          $];
  int       occ_port_hist          [   NumPorts] [GateHistory];
  int       occ_total_hist         [GateHistory];

  // handshake bookkeeping per peer card
  longint   request_seen           [int];
  longint   last_clear             [int];
  longint   restart_asked          [int];
  bit       expect_clear           [int];
  longint   reset_release = 0;
  bit       source_sees_up         [int];
  bit       silent_checked = 1'b0;

  // knobs
  int       restarted              [          $];
  int       data_delay = 0;
  int       ctrl_delay = 0;
  bit       hold_ack               [int];
  longint   acks_seen              [int];
  string    case_name = "";
  string    test_name = "";
  int       ctrl_loss_pm = 0;
  int       delay_min = 10;
  int       delay_max = 40;
  bit       peers_answer = 1'b1;
  bit       measuring = 1'b0;
  bit       trace = 1'b0;
  int       bring_up_extra = 12000;
  int       lose_next              [int];
  longint   grants_seen = 0;
  longint   cells_arrived = 0;

  function automatic int key_of(int card, int port, int cls);
    return (card << 6) | (port << 3) | cls;
  endfunction

  int card_flows[int][$];
  int port_flows[NumPorts][$];

  function automatic Flow add_flow(int card, int port, int cls);
    Flow f = new;
    f.card                           = card;
    f.port                           = port_t'(port);
    f.cls                            = class_t'(cls);
    f.packet_cells                   = 1;
    f.first_grant                    = -1;
    flow_at[key_of(card, port, cls)] = flows.size();
    card_flows[card].push_back(flows.size());
    port_flows[port].push_back(flows.size());
    flows.push_back(f);
    return f;
  endfunction

  function automatic bit after(int a, int b);
    return count_after(count_t'(a), count_t'(b));
  endfunction

  function automatic int count_diff(int a, int b);
    int d = (a - b) & ((1 << CountW) - 1);
    return (d >= (1 << (CountW - 1))) ? d - (1 << CountW) : d;
  endfunction

  function automatic longint fabric_delay();
    return cycle + delay_min + $urandom_range(delay_max - delay_min);
  endfunction

  function automatic bit lost();
    return $urandom_range(999) < ctrl_loss_pm;
  endfunction

  // Status entry of a VOQ toward the design; one still in the fabric is
  // replaced by the newer counts, as a control cell would carry them
  function automatic void owe_status(Flow f, longint hold = 0);
    Entry e;
    if (uniform_mode) begin
      uniform_owe(f);
      return;
    end
    if (!peer.up[f.card] || lost()) return;
    foreach (status_pool[i])
      if (!status_pool[i].bogus && status_pool[i].card == f.card && status_pool[i].st.port == f.port &&
          status_pool[i].st.cls == f.cls) begin
        status_pool[i].st.demand   = count_t'(f.demand);
        status_pool[i].st.sent     = count_t'(f.sent);
        status_pool[i].st.returned = count_t'(f.returned);
        return;
      end
    e             = new;
    e.due         = fabric_delay() + ctrl_delay + hold;
    e.card        = f.card;
    e.st.card     = card_t'(f.card);
    e.st.port     = f.port;
    e.st.cls      = f.cls;
    e.st.demand   = count_t'(f.demand);
    e.st.sent     = count_t'(f.sent);
    e.st.returned = count_t'(f.returned);
    status_pool.push_back(e);
  endfunction

  function automatic void send_restart(int card, restart_e code, longint due);
    Entry e = new;
    e.due  = due;
    e.card = card;
    e.code = code;
    restart_pool.push_back(e);
  endfunction

  // A source restarts its credit state toward the design
  function automatic void source_clear(int card);
    foreach (flows[i]) begin
      Flow f = flows[i];
      if (f.card != card) continue;
      f.recv     = 0;
      f.sent     = 0;
      f.returned = 0;
      f.demand   = f.backlog;
      f.close    = 1'b0;
    end
  endfunction

  // A source card restarts: it sees the design as down until acknowledged
  function automatic void source_restart(int card);
    source_clear(card);
    source_sees_up[card] = 1'b0;
    send_restart(card, RESTART_REQUEST, cycle + 1);
  endfunction

  // The design's state of a card is cleared: its counts start again at zero
  function automatic void egress_clear(int card);
    foreach (flows[i]) begin
      Flow f = flows[i];
      if (f.card != card) continue;
      f.granted      = 0;
      f.rep_demand   = 0;
      f.rep_sent     = 0;
      f.rep_returned = 0;
      f.received     = 0;
      f.used         = 0;
      clear_snaps(f);

      // the open packet is dropped and the rest of it is skipped on arrival
      if (f.in_packet > 0) begin
        port_pages[f.port] -= f.in_packet;
        total_pages -= f.in_packet;
      end
      if (f.position != 0) f.skip_cells = 1;
      f.in_packet = 0;
      f.open_now  = 1'b0;
      f.remaining = 0;
    end
    retired[card] = 0;
  endfunction

  // ==========================================================================
  // Gates and caps, checked on every grant the design sends
  // ==========================================================================

  function automatic int coverage(Flow f);
    return count_diff(f.granted, f.rep_returned) - f.received;
  endfunction

  function automatic int outstanding(Flow f);
    return count_diff(f.granted, f.rep_sent) - count_diff(f.rep_returned, 0);
  endfunction

  function automatic int need(Flow f);
    return count_diff(f.rep_demand, f.rep_sent) - outstanding(f);
  endfunction

  function automatic bit active(Flow f);
    return coverage(f) > 0 || f.open_now;
  endfunction

  function automatic int min3(int a, int b, int c);
    int m = a < b ? a : b;
    return m < c ? m : c;
  endfunction

  function automatic void clear_snaps(Flow f);
    f.snap_t.delete();
    f.snap_demand.delete();
    f.snap_sent.delete();
    f.snap_ret.delete();
  endfunction

  // Keep the status the design took, and the newest one older than GrantLag
  function automatic void take_snap(Flow f);
    f.snap_t.push_back(cycle);
    f.snap_demand.push_back(f.rep_demand);
    f.snap_sent.push_back(f.rep_sent);
    f.snap_ret.push_back(f.rep_returned);
    while (f.snap_t.size() > 1 && f.snap_t[1] <= cycle - GrantLag) begin
      void'(f.snap_t.pop_front());
      void'(f.snap_demand.pop_front());
      void'(f.snap_sent.pop_front());
      void'(f.snap_ret.pop_front());
    end
  endfunction

  // A grant is min(8, need, 8 - outstanding): the status now gives the
  // upper end, the one taken GrantLag ago the lower end
  function automatic void check_size(Flow f, int g, bit close);
    int upper = min3(GrantCells, need(f), FlowCap - outstanding(f));
    int lower = 0;
    int k = -1;
    foreach (f.snap_t[i]) if (f.snap_t[i] <= cycle - GrantLag) k = i;
    if (k >= 0) begin
      int old_out = count_diff(f.granted, f.snap_sent[k]) - count_diff(f.snap_ret[k], 0);
      int old_need = count_diff(f.snap_demand[k], f.snap_sent[k]) - old_out;
      lower = min3(GrantCells, old_need, FlowCap - old_out);
    end
    if (g > upper)
      violation($sformatf(
                "grant of %0d cells to %0d/%0d/%0d, more than min(8, need %0d, 8 - outstanding %0d)",
                g,
                f.card,
                f.port,
                f.cls,
                need(
                    f
                ),
                outstanding(
                    f
                )
                ));
    if (g < lower)
      violation($sformatf(
                "grant of %0d cells to %0d/%0d/%0d (close %0b), a full grant is at least %0d",
                g,
                f.card,
                f.port,
                f.cls,
                close,
                lower
                ));
  endfunction

  // Ports with a flow shut out, per group that can take a freed place, and
  // since when. Classes 7 and 6 are groups of their own, the deficit round
  // robin classes 0 to 5 are one group.
  longint shut_since[NumPorts][NumClasses];
  int     giving_way_grants = 0;
  int     closing_grants = 0;

  function automatic int group_of(int cls);
    return (cls >= 6) ? cls : 0;
  endfunction

  function automatic void update_shut();
    for (int p = 0; p < NumPorts; p++) begin
      int count = 0;
      bit shut[NumClasses] = '{default: 1'b0};
      foreach (port_flows[p][i]) if (peer.up[flows[port_flows[p][i]].card] && active(flows[port_flows[p][i]])) count++;
      if (count >= int'(regs.active_flow_limit))
        foreach (port_flows[p][i]) begin
          Flow o = flows[port_flows[p][i]];
          if (peer.up[o.card] && !active(o) && need(o) > 0) shut[group_of(o.cls)] = 1'b1;
        end
      for (int g = 0; g < NumClasses; g++) begin
        if (!shut[g]) shut_since[p][g] = -1;
        else if (shut_since[p][g] < 0) shut_since[p][g] = cycle;
      end
    end
  endfunction

  // An active flow granted ACTIVE_QUANTUM cells gives way while its port
  // has a shut-out flow that can take its place: only closing grants
  function automatic void check_giving_way(Flow f, int used_before, bit close);
    longint since = shut_since[f.port][group_of(f.cls)];
    if (close || used_before < int'(regs.active_quantum) + GrantCells) return;
    if (since < 0 || cycle - since <= GrantLag + 16) return;
    violation($sformatf(
              "open grant to %0d/%0d/%0d after %0d cells granted while port %0d has had a shut-out flow of its group for %0d cycles",
              f.card,
              f.port,
              f.cls,
              used_before,
              f.port,
              cycle - since
              ));
  endfunction

  function automatic int min_hist(ref int hist[GateHistory]);
    int m = hist[0];
    foreach (hist[i]) if (hist[i] < m) m = hist[i];
    return m;
  endfunction

  function automatic void check_grant(Flow f, int g);
    int reservation = 0;
    int all_reservations = 0;
    int port_cover = 0;
    int active = 0;
    int occ_port;
    int occ_total;
    if (g > GrantCells)
      fail($sformatf("grant of %0d cells to %0d/%0d/%0d", g, f.card, f.port, f.cls));
    if (!peer.up[f.card]) fail($sformatf("grant to card %0d while it is not up", f.card));
    if (outstanding(f) > FlowCap)
      fail($sformatf(
           "flow %0d/%0d/%0d has %0d cells outstanding, cap %0d",
           f.card,
           f.port,
           f.cls,
           outstanding(
               f
           ),
           FlowCap
           ));
    foreach (flows[i]) begin
      Flow o = flows[i];
      int  covered = coverage(o);
      if (o.card == f.card) reservation += covered;
      all_reservations += covered;
      if (o.port == f.port) begin
        port_cover += covered;
        if (covered > 0 || o.open_now) active++;
      end
    end
    if (reservation > WindowCells)
      fail($sformatf(
           "card %0d reservation %0d past the window of %0d", f.card, reservation, WindowCells));
    occ_port  = min_hist(occ_port_hist[f.port]);
    occ_total = min_hist(occ_total_hist);
    if (occ_port + port_cover >= int'(regs.egq_port_limit))
      fail($sformatf(
           "port %0d gate: %0d pages and %0d covered cells, limit %0d",
           f.port,
           occ_port,
           port_cover,
           regs.egq_port_limit
           ));
    if (occ_total + all_reservations >= int'(regs.egq_global_limit) + (f.open_now ? int'(regs.egq_complete_reserve) : 0))
      fail($sformatf(
           "global gate: %0d pages and %0d reserved, limit %0d",
           occ_total,
           all_reservations,
           regs.egq_global_limit
           ));
    if (active > int'(regs.active_flow_limit)) begin
      violation($sformatf(
                "port %0d has %0d active flows, limit %0d", f.port, active, regs.active_flow_limit
                ));
      if (active > peak_active) peak_active = active;
    end
  endfunction

  // ==========================================================================
  // Credit cells leaving the design
  // ==========================================================================

  function automatic void take_credit_cell(fl_ctrl_cell_t cc);
    int   dst = int'(cc.dst);
    Entry e;
    if (cc.count > CtrlEntries) fail($sformatf("credit cell with %0d entries", cc.count));
    if (dst == OwnCard && !own_source) begin
      violation("credit cell addressed to the own card");
      return;
    end
    if (trace)
      $display(
          "[%0d] credit cell to %0d restart %0d entries %0d", cycle, dst, cc.restart, cc.count
      );

    // restart codes
    if (cc.restart == RESTART_REQUEST) begin
      if (cycle < reset_release + 3 * life() + interval() - 8)
        fail($sformatf("restart request to card %0d while silent after reset", dst));
      if (peer.up[dst]) fail($sformatf("restart request to card %0d while it is up", dst));
      if (!request_seen.exists(dst)) request_seen[dst] = cycle;
      if (acks_seen.exists(dst)) acks_seen.delete(dst);
      if (flow_known_card(dst) && peers_answer && !hold_ack.exists(dst) && !lost()) begin
        source_clear(dst);
        source_sees_up[dst] = 1'b1;
        send_restart(dst, RESTART_ACK, fabric_delay());
      end
    end
    if (cc.restart == RESTART_ACK && restart_asked.exists(dst)) restart_asked.delete(dst);
    if (cc.restart == RESTART_ACK) begin
      source_sees_up[dst] = 1'b1;
      acks_seen[dst] = cycle;
    end

    // grant entries
    for (int i = 0; i < int'(cc.count); i++) begin
      fl_entry_t en = cc.entries[i];
      int        key;
      Flow       f;
      int        g;
      bit        close;
      if (en.etype != ENTRY_GRANT) continue;
      key = key_of(dst, en.port, en.cls);
      if (!flow_at.exists(key))
        fail($sformatf("grant for flow %0d/%0d/%0d that never asked", dst, en.port, en.cls));
      f = flows[flow_at[key]];
      close = en.b[0];
      if (en.b[CountW-1:1] != 0 || en.c != 0)
        violation($sformatf(
                  "grant entry for %0d/%0d/%0d with b %0h and c %0h", dst, en.port, en.cls, en.b, en.c));
      check_repair(key, int'(en.a), close);
      g = count_diff(int'(en.a), f.granted);
      if (g < 0) continue;
      if (g == 0) begin
        // a refresh carries the flag of the newest grant
        if (close != f.close_sent && f.granted != 0)
          violation($sformatf(
                    "refresh of %0d/%0d/%0d at %0d carries close %0b, the grant had %0b",
                    dst,
                    en.port,
                    en.cls,
                    en.a,
                    close,
                    f.close_sent
                    ));
        continue;
      end
      begin
        int used_before = active(f) ? f.used : 0;
        check_size(f, g, close);
        f.used = used_before + g;
        f.granted = int'(en.a);
        f.close_sent = close;
        f.grants_total += g;
        if (f.first_grant < 0) f.first_grant = cycle;
        if (measuring) f.measured += g;
        grants_seen += g;
        if (uniform_mode) uniform_charge(f, g);
        if (close) begin
          closing_grants++;
          f.closing++;
        end
        check_grant(f, g);
        check_giving_way(f, used_before, close);
        if (chassis_mode && !answer_since.exists(key)) answer_since[key] = cycle;
        if (close && drop_closing > 0 && !repair_due.exists(key)) begin
          drop_closing--;
          repair_due[key] = cycle;
          repair_count[key] = int'(en.a);
          cc.entries[i].etype = ENTRY_NONE;
          $display("[%0d] closing grant %0d to %0d/%0d/%0d dropped", cycle, en.a, dst, en.port,
                   en.cls);
        end
        if (close && restart_on_close > 0 && --restart_on_close == 0) restart_card_now = dst;
      end
    end
    if (cc.count > 0 && flow_known_card(dst) && !lost()) begin
      e          = new;
      e.due      = fabric_delay() + ctrl_delay;
      e.card     = dst;
      e.is_grant = 1'b1;
      for (int i = 0; i < int'(cc.count); i++) e.entries.push_back(cc.entries[i]);
      grant_pool.push_back(e);
    end
  endfunction

  // Closing grants dropped on purpose: the refresh must resend them closing
  int     drop_closing = 0;
  longint repair_due   [int];
  int     repair_count [int];
  int     repaired = 0;
  int     restart_on_close = 0;
  int     restart_card_now = -1;

  function automatic void check_repair(int key, int a, bit close);
    if (!repair_due.exists(key)) return;
    if (count_after(count_t'(repair_count[key]), count_t'(a))) return;
    if (a == repair_count[key] && !close)
      violation($sformatf("lost closing grant %0d resent without its close flag", a));
    $display("[%0d] closing grant %0d resent after %0d cycles (close %0b)", cycle, a,
             cycle - repair_due[key], close);
    repair_due.delete(key);
    repaired++;
  endfunction

  function automatic void check_repairs();
    foreach (repair_due[key])
      if (cycle - repair_due[key] > 2 * int'(regs.refresh_interval) + GrantLag + 200) begin
        violation($sformatf(
                  "closing grant %0d to flow %0h lost and not resent within %0d cycles",
                  repair_count[key],
                  key,
                  cycle - repair_due[key]
                  ));
        repair_due.delete(key);
      end
  endfunction

  function automatic bit flow_known_card(int card);
    foreach (peers[i]) if (peers[i] == card) return 1'b1;
    return 1'b0;
  endfunction

  // A source takes a credit cell from the fabric
  function automatic void deliver_grants(Entry e);
    foreach (e.entries[i]) begin
      fl_entry_t en = e.entries[i];
      int        key = key_of(e.card, en.port, en.cls);
      Flow       f;
      if (en.etype != ENTRY_GRANT || !flow_at.exists(key)) continue;
      f = flows[flow_at[key]];
      if (after(int'(en.a), f.recv)) begin
        f.recv  = int'(en.a);
        f.close = en.b[0];
      end
      if (answer_since.exists(key)) answer_delivered[key] = 1'b1;
      owe_status(f);
    end
  endfunction

  // ==========================================================================
  // Sources send cells against their balance
  // ==========================================================================

  function automatic void source_step();
    if (uniform_mode) return;
    foreach (peers[p]) begin
      int card = peers[p];
      int list[$];
      int start;
      if (!peer.up[card] || !source_sees_up[card] || !card_flows.exists(card)) continue;
      list  = card_flows[card];
      start = $urandom_range(list.size() - 1);
      for (int k = 0; k < list.size(); k++) begin
        Flow f = flows[list[(start+k)%list.size()]];
        int  balance;
        balance = count_diff(f.recv, f.sent) - f.returned;
        if (balance > 0 && f.backlog > 0) begin
          Arrival a = new;
          f.sent++;
          f.backlog--;
          f.src_pos = (f.src_pos + 1) % f.packet_cells;
          // under a closing grant the VOQ stops after a page that ends a packet
          if (f.close && f.src_pos == 0 && f.backlog > 0 && count_diff(f.recv, f.sent) - f.returned > 0) begin
            f.returned += count_diff(f.recv, f.sent) - f.returned;
            owe_status(f);
          end
          a.due  = fabric_delay() + data_delay;
          a.flow = flow_at[key_of(f.card, f.port, f.cls)];
          if (lose_next.exists(a.flow) && lose_next[a.flow] > 0) begin
            a.lose = 1'b1;
            lose_next[a.flow]--;
          end
          arrivals.push_back(a);
          if (count_diff(f.recv, f.sent) - f.returned == 0 && f.backlog > 0) owe_status(f);
          if (f.backlog == 0) owe_status(f);
          if (trace)
            $display(
                "[%0d] card %0d sends a cell of %0d/%0d, sent %0d recv %0d",
                cycle,
                card,
                f.port,
                f.cls,
                f.sent,
                f.recv
            );
          break;
        end
        if (balance > 0 && f.backlog == 0) begin
          f.returned += balance;
          owe_status(f);
        end
      end
    end
  endfunction

  // A cell reaches the egress: a page, a retire event and the packet state.
  // A packet that lost a cell is dropped whole, as reassembly does.
  function automatic void cell_arrives(Flow f, bit keep);
    bit       was_open = f.open_now;
    int       was_rem = f.remaining;
    fl_open_t ev;
    if (keep) begin
      cells_arrived++;
      f.received++;
      retire_queue.push_back(f.card);
    end
    if (!keep && f.in_packet > 0) begin
      port_pages[f.port] -= f.in_packet;
      total_pages -= f.in_packet;
      f.in_packet = 0;
    end
    if (!keep) f.skip_cells = 1;
    if (keep && f.skip_cells == 0) begin
      port_pages[f.port]++;
      total_pages++;
      f.in_packet++;
    end
    f.position++;
    if (f.position == f.packet_cells) begin
      drain_ready[f.port] += f.in_packet;
      f.in_packet  = 0;
      f.position   = 0;
      f.skip_cells = 0;
    end
    f.open_now  = f.position != 0 && f.skip_cells == 0 && keep;
    f.remaining = f.open_now ? f.packet_cells - f.position : 0;
    if (keep) begin
      ev.src       = card_t'(f.card);
      ev.port      = f.port;
      ev.cls       = f.cls;
      ev.open      = f.open_now;
      ev.remaining = 6'(f.remaining);
      ev.received  = count_t'(f.received);
      ev.spare     = '0;
      post_open(ev);
    end
  endfunction

  // One open event a cycle leaves; a newer step of a flow replaces the
  // newest one still waiting, as it carries the newer counts, unless that
  // one returns spare words of its cell
  function automatic void post_open(fl_open_t ev);
    int key = key_of(int'(ev.src), int'(ev.port), int'(ev.cls));
    for (int i = open_queue.size() - 1; i >= 0; i--)
      if (key_of(int'(open_queue[i].src), int'(open_queue[i].port), int'(open_queue[i].cls)) == key) begin
        if (open_queue[i].spare == '0) begin
          open_queue[i] = ev;
          return;
        end
        break;
      end
    open_queue.push_back(ev);
  endfunction

  function automatic void drain_step();
    for (int p = 0; p < NumPorts; p++) begin
      drain_credit[p] += longint'(regs.port_rate[p]);
      if (drain_ready[p] > 0 && drain_credit[p] >= (longint'(240) << 16)) begin
        drain_credit[p] -= longint'(240) << 16;
        drain_ready[p]--;
        if (measuring) drained[p]++;
        port_pages[p]--;
        total_pages--;
      end else if (drain_ready[p] == 0 && drain_credit[p] > (longint'(480) << 16)) begin
        drain_credit[p] = longint'(480) << 16;
      end
    end
  endfunction

  // ==========================================================================
  // Cycle process
  // ==========================================================================

  function automatic Entry pick(ref Entry from[$]);
    int   best = -1;
    Entry e;
    foreach (from[i]) begin
      if (from[i].due > cycle) continue;
      if (best < 0 || from[i].due < from[best].due) best = i;
    end
    if (best < 0) return null;
    e = from[best];
    from.delete(best);
    return e;
  endfunction

  int reset_request = 0;
  int reset_left = 0;
  bit reset_model_pending = 1'b0;
  bit first_restart_pending = 1'b0;
  longint first_restart_cycle = -1;
  int first_restart_card = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      // inputs taken by the design
      if (status_valid && status_ready) begin
        automatic int key = key_of(int'(cur_status.st.card), cur_status.st.port, cur_status.st.cls);
        automatic Flow f = flows[flow_at[key]];
        // a status whose demand is more than a full VOQ ahead of sent is dropped
        if (peer.up[f.card] && !cur_status.bogus) begin
          if (after(int'(cur_status.st.demand), f.rep_demand))
            f.rep_demand = int'(cur_status.st.demand);
          if (after(int'(cur_status.st.sent), f.rep_sent)) f.rep_sent = int'(cur_status.st.sent);
          if (after(int'(cur_status.st.returned), f.rep_returned))
            f.rep_returned = int'(cur_status.st.returned);
          take_snap(f);
          f.status_at = cycle;
        end
        if (chassis_mode) chassis_taken(cur_status);
        cur_status = null;
      end
      if (restart_valid && restart_ready) begin
        if (cur_restart.code == RESTART_REQUEST && !restart_asked.exists(cur_restart.card))
          restart_asked[cur_restart.card] = cycle;
        if (first_restart_cycle >= 0 && cur_restart.card == first_restart_card) begin
          $display("restart offered in the first cycle after reset taken after %0d cycles",
                   cycle - first_restart_cycle);
          if (cycle - first_restart_cycle > 4)
            violation($sformatf(
                      "restart in the first cycle after reset taken after %0d cycles",
                      cycle - first_restart_cycle
                      ));
          first_restart_cycle = -1;
        end
        cur_restart = null;
      end
      if (first_restart_cycle >= 0 && cycle - first_restart_cycle > 20000)
        fail("restart in the first cycle after reset not taken");

      if (trace && (cycle % 500 == 0 || credit_cell_valid))
        $display(
            "[%0d] credit_cell_valid %0d ready %0d up %0d stat %p",
            cycle,
            credit_cell_valid,
            credit_cell_ready,
            $countones(
                peer.up
            ),
            stat
        );

      // outputs of the design
      if (credit_cell_valid && credit_cell_ready) take_credit_cell(credit_cell);
      if (peer.clear_valid) begin
        automatic int card = int'(peer.clear_card);
        if (trace) $display("[%0d] clear card %0d", cycle, card);
        if (flow_known_card(card)) begin
          if (!expect_clear.exists(card) || !expect_clear[card])
            fail($sformatf("card %0d cleared without a request or a loss of reach", card));
          if (restart_asked.exists(card) && cycle - restart_asked[card] < life() + interval() - 8)
            fail($sformatf(
                 "card %0d cleared %0d cycles after its request, quarantine is %0d",
                 card,
                 cycle - restart_asked[card],
                 life() + interval()
                 ));
          expect_clear[card] = 1'b0;
        end
        last_clear[card] = cycle;
        egress_clear(card);
      end

      // the fabric and the sources
      begin
        Entry e;
        do begin
          e = pick(grant_pool);
          if (e != null && peer.up[e.card] && source_sees_up[e.card]) deliver_grants(e);
        end while (e != null);
      end
      for (int i = arrivals.size() - 1; i >= 0; i--) begin
        if (arrivals[i].due <= cycle) begin
          cell_arrives(flows[arrivals[i].flow],
                       peer.up[flows[arrivals[i].flow].card] && !arrivals[i].lose);
          arrivals.delete(i);
        end
      end
      source_step();
      drain_step();
      if (cycle % 8 == 0) update_shut();
      check_repairs();
      if (restart_card_now >= 0) begin
        $display("[%0d] card %0d restarts while a flow of it is being closed", cycle,
                 restart_card_now);
        expect_clear[restart_card_now] = 1'b1;
        source_restart(restart_card_now);
        restarted.push_back(restart_card_now);
        restart_card_now = -1;
      end

      // source refresh sweep over backlogged VOQs
      if (chassis_mode) chassis_refresh();
      else if (regs.refresh_interval != 0 && cycle % regs.refresh_interval == 0)
        foreach (flows[i]) if (flows[i].backlog > 0) owe_status(flows[i]);

      for (int p = 0; p < NumPorts; p++) occ_port_hist[p][cycle%GateHistory] = port_pages[p];
      occ_total_hist[cycle%GateHistory] = total_pages;

      if (reset_request > 0) begin
        rst_n <= 1'b0;
        reset_left          = reset_request;
        reset_request       = 0;
        reset_model_pending = 1'b1;
        status_valid  <= 1'b0;
        restart_valid <= 1'b0;
        retire_valid  <= 1'b0;
        open_valid    <= 1'b0;
      end else begin
        drive_inputs();
      end
    end else begin
      if (reset_model_pending) begin
        model_reset();
        reset_model_pending = 1'b0;
      end
      if (cycle > 2 && (status_ready || restart_ready || credit_cell_valid || peer.up != '0 ||
                        peer.clear_valid))
        fail($sformatf(
             "active in reset: status_ready %0d restart_ready %0d credit_cell %0d up %0d",
             status_ready,
             restart_ready,
             credit_cell_valid,
             peer.up != '0
             ));
      if (reset_left > 0) reset_left--;
      if (reset_left == 0) begin
        rst_n <= 1'b1;
        reset_release = cycle + 1;
        drive_inputs();
        if (first_restart_pending && cur_restart != null) begin
          first_restart_cycle   = cycle + 1;
          first_restart_card    = cur_restart.card;
          first_restart_pending = 1'b0;
        end
      end
    end

    occ.total_pages <= (EgqPageW + 1)'(total_pages);
    for (int p = 0; p < NumPorts; p++) occ.port_pages[p] <= (EgqPageW + 1)'(port_pages[p]);
    credit_cell_ready <= ($urandom_range(99) < 95);
  end

  task automatic drive_inputs();
    if (cur_status == null) begin
      cur_status = pick(status_pool);
      if (cur_status != null) status <= cur_status.st;
    end
    status_valid <= (cur_status != null);
    if (cur_restart == null) begin
      cur_restart = pick(restart_pool);
      if (cur_restart != null)
        restart <= '{card: card_t'(cur_restart.card), code: cur_restart.code};
    end
    restart_valid <= (cur_restart != null);
    if (retire_queue.size() > 0) begin
      int card = retire_queue.pop_front();
      int count = 1;
      while (retire_queue.size() > 0 && retire_queue[0] == card && count < 64) begin
        void'(retire_queue.pop_front());
        count++;
      end
      retire <= '{src: card_t'(card), count: 11'(count)};
      if (trace)
        $display("[%0d] retire card %0d count %0d up %0d", cycle, card, count, peer.up[card]);
      retire_valid <= 1'b1;
    end else begin
      retire_valid <= 1'b0;
    end
    if (open_queue.size() > 0) begin
      open       <= open_queue.pop_front();
      open_valid <= 1'b1;
    end else begin
      open_valid <= 1'b0;
    end
  endtask

  function automatic void model_reset();
    foreach (flows[i]) begin
      flows[i].in_packet = 0;
      if (flows[i].position != 0) flows[i].skip_cells = 1;
    end
    foreach (arrivals[i]) cell_arrives(flows[arrivals[i].flow], 1'b0);
    status_pool.delete();
    restart_pool.delete();
    grant_pool.delete();
    arrivals.delete();
    retire_queue.delete();
    open_queue.delete();
    cur_status  = null;
    cur_restart = null;
    request_seen.delete();
    restart_asked.delete();
    foreach (flows[i]) begin
      Flow f = flows[i];
      f.granted      = 0;
      f.rep_demand   = 0;
      f.rep_sent     = 0;
      f.rep_returned = 0;
      f.received     = 0;
      f.open_now     = 1'b0;
      f.remaining    = 0;
      f.used         = 0;
      f.close_sent   = 1'b0;
      clear_snaps(f);
    end
    foreach (peers[i]) begin
      source_clear(peers[i]);
      source_sees_up[peers[i]] = 1'b0;
      expect_clear[peers[i]]   = 1'b0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_pages[p]   = 0;
      drain_ready[p]  = 0;
      drain_credit[p] = 0;
    end
    total_pages    = 0;
    silent_checked = 1'b0;
  endfunction

  // ==========================================================================
  // Test helpers
  // ==========================================================================

  function automatic fl_regs_t default_regs();
    fl_regs_t r;
    r = '0;
    for (int c = 0; c < NumClasses; c++) begin
      r.adm_voq_limit[c]  = 17'd4096;
      r.adm_pool_limit[c] = 17'(CFG.ext_pages);
    end
    r.adm_reserve      = 17'd80;
    r.seal_wait        = 16'd32;
    r.ctrl_wait        = 16'(CtrlWait);
    r.refresh_interval = 20'(Refresh);
    r.link_mask        = 8'hFF;
    r.reach_aging      = 20'd8192;
    r.cell_lifetime    = 20'(Lifetime);
    r.hole_timeout     = 16'd1024;
    for (int p = 0; p < NumPorts; p++) r.port_rate[p] = 24'd682667;
    r.credit_margin        = 6'd4;
    r.egq_port_limit       = 13'd1024;
    r.egq_global_limit     = 13'd3584;
    r.egq_complete_reserve = 13'd256;
    r.active_flow_limit    = 11'(ActiveLimit);
    r.active_quantum       = 16'(ActiveQuantum);
    for (int c = 0; c < 6; c++) r.class_quantum[c] = 16'd8;
    r.flow_quantum = 16'd9216;
    return r;
  endfunction

  function automatic int life();
    return int'(regs.cell_lifetime);
  endfunction

  function automatic int interval();
    return int'(regs.refresh_interval);
  endfunction

  // Bring every peer up through the handshake the design starts
  task automatic bring_up(int served_card);
    longint start = cycle;
    bit     all_up;
    do begin
      @(posedge clk);
      all_up = 1'b1;
      foreach (peers[i]) if (!peer.up[peers[i]]) all_up = 1'b0;
      if (cycle - start > 3 * life() + 6 * interval() + bring_up_extra) begin
        foreach (peers[i])
        if (!peer.up[peers[i]])
          fail($sformatf(
               "card %0d never came up (request seen %0d)", peers[i], request_seen.exists(peers[i])
               ));
      end
    end while (!all_up);
    foreach (peers[i]) begin
      if (peers[i] == served_card) continue;
      if (!request_seen.exists(peers[i]))
        fail($sformatf("card %0d up without a request", peers[i]));
      // Requests go to every reachable card when the silent period ends, one
      // control cell a cycle, so the last may leave MaxCards cycles later.
      if (request_seen[peers[i]] > reset_release + 3 * life() + 2 * interval() + MaxCards + RestartSlack)
        violation($sformatf(
                  "first request to card %0d at %0d cycles after reset",
                  peers[i],
                  request_seen[peers[i]] - reset_release
                  ));
    end
    $display("all peers up at cycle %0d", cycle);
  endtask

  function automatic void add_demand(Flow f, int cells);
    f.backlog += cells;
    f.demand += cells;
    owe_status(f);
  endfunction

  // Wait until every demand is met and every credit has settled
  task automatic settle(string label, longint limit);
    longint start = cycle;
    bit     done;
    do begin
      repeat (32) @(posedge clk);
      done = arrivals.size() == 0 && total_pages == 0;
      foreach (flows[i]) begin
        Flow f = flows[i];
        if (!peer.up[f.card]) continue;
        if (f.backlog != 0 || count_diff(f.recv, f.sent) - f.returned != 0) done = 1'b0;
        if (f.granted != f.recv || coverage(f) != 0) done = 1'b0;
      end
      if (cycle - start > limit) begin
        foreach (flows[i]) begin
          Flow f = flows[i];
          if (f.backlog != 0 || f.granted != f.recv || coverage(f) != 0)
            fail($sformatf(
                 "%s: flow %0d/%0d/%0d stuck with backlog %0d, granted %0d, recv %0d, sent %0d, returned %0d",
                 label,
                 f.card,
                 f.port,
                 f.cls,
                 f.backlog,
                 f.granted,
                 f.recv,
                 f.sent,
                 f.returned
                 ));
        end
        fail($sformatf(
             "%s: did not settle (%0d cells in flight, %0d pages)",
             label,
             arrivals.size(),
             total_pages
             ));
      end
    end while (!done);
    $display("%s: settled at cycle %0d, %0d cells granted, %0d arrived", label, cycle, grants_seen,
             cells_arrived);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  initial begin
    int fair_cards[$];
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    process::self().srandom(seed);
    trace = $test$plusargs("trace");
    void'($value$plusargs("bring_up_extra=%d", bring_up_extra));
    regs = default_regs();
    for (int p = 0; p < NumPorts; p++) begin
      drain_credit[p] = 0;
      for (int g = 0; g < NumClasses; g++) shut_since[p][g] = -1;
    end

    void'($value$plusargs("test=%s", test_name));
    if (test_name == "light") light_regs();
    if (test_name == "strict_wait") strict_regs();
    if (test_name == "uniform64") uniform_regs();

    // peers: the card range edges and random ones, or every card
    peers = '{0, 127};
    if (test_name == "peer_down") pick_down_cards();
    if (test_name == "many")
      for (int card = 1; card < 127; card++) if (card != OwnCard) peers.push_back(card);
    if (test_name == "chassis") begin
      for (int card = 1; card < 127; card++) peers.push_back(card);
      regs       = reset_regs();
      own_source = 1'b1;
    end
    if (test_name == "uniform64") begin
      peers.push_back(OwnCard);
      own_source = 1'b1;
      peer_count = UniformCards;
    end
    while (peers.size() < peer_count) begin
      automatic int card = $urandom_range(126, 1);
      automatic bit dup = (card == OwnCard);
      foreach (peers[i]) if (peers[i] == card) dup = 1'b1;
      if (!dup) peers.push_back(card);
    end
    $display("seed %0d, peers %p", seed, peers);
    foreach (peers[i]) source_sees_up[peers[i]] = 1'b0;

    reset_left = 8;
    wait (rst_n);
    reset_release = cycle;

    // ------------------------------------------------------------------------
    // Restart handshake after reset
    // ------------------------------------------------------------------------
    bring_up(own_source ? OwnCard : -1);

    if ($value$plusargs("case=%s", case_name)) begin
      replay_case();
      finish_run();
    end

    if (test_name == "many") begin
      many_flows();
      finish_run();
    end else if (test_name == "removed") begin
      removed_card();
      finish_run();
    end else if (test_name == "incast") begin
      incast_shares();
      finish_run();
    end else if (test_name == "rounds") begin
      rounds();
      finish_run();
    end else if (test_name == "chassis") begin
      chassis();
      finish_run();
    end else if (test_name == "lag") begin
      received_lag(peers[2]);
      finish_run();
    end else if (test_name == "bad_status") begin
      bad_status();
      finish_run();
    end else if (test_name == "restart_count") begin
      restart_count();
      finish_run();
    end else if (test_name == "peer_down") begin
      peer_down_count();
      finish_run();
    end else if (test_name == "light") begin
      light_flows();
      finish_run();
    end else if (test_name == "strict_wait") begin
      strict_wait();
      finish_run();
    end else if (test_name == "uniform64") begin
      uniform64();
      finish_run();
    end else if (test_name != "") fail($sformatf("unknown test %s", test_name));

    // ------------------------------------------------------------------------
    // Fairness among seven sources on one port and class
    // ------------------------------------------------------------------------
    regs.port_rate[2] = 24'(40 << 16);
    for (int i = 0; i < 7; i++) begin
      automatic Flow f = add_flow(peers[i], 2, 3);
      fair_cards.push_back(peers[i]);
      add_demand(f, 1000);
    end
    repeat (4000) @(posedge clk);
    measuring = 1'b1;
    begin
      automatic longint start = cycle;
      automatic longint total = 0;
      automatic real mean;
      automatic real expect_rate;
      automatic real rate;
      repeat (24000) @(posedge clk);
      measuring = 1'b0;
      foreach (flows[i]) total += flows[i].measured;
      mean = real'(total) / 7.0;
      foreach (flows[i]) begin
        if (flows[i].measured < 0.95 * mean || flows[i].measured > 1.05 * mean)
          fail($sformatf(
               "card %0d got %0d cells of %0d, mean %0.1f",
               flows[i].card,
               flows[i].measured,
               total,
               mean
               ));
      end
      rate        = real'(total) / real'(cycle - start);
      expect_rate = 40.0 / 240.0;
      $display("fairness: %0d cells over 7 sources, %0.4f cells a cycle against a drain of %0.4f",
               total, rate, expect_rate);
      if (rate < 0.95 * expect_rate || rate > expect_rate * (1.0 + 4.0 / 64.0) * 1.02)
        fail($sformatf("port granted %0.4f cells a cycle, drain %0.4f", rate, expect_rate));
    end
    settle("fairness", 60000);

    // ------------------------------------------------------------------------
    // A status with demand more than a full VOQ ahead of sent is dropped
    // ------------------------------------------------------------------------
    begin
      automatic Flow    f = flows[0];
      automatic Entry   e = new;
      automatic longint granted_before = f.grants_total;
      e.due         = cycle;
      e.card        = f.card;
      e.st.card     = card_t'(f.card);
      e.st.port     = f.port;
      e.st.cls      = f.cls;
      e.st.demand   = count_t'(f.sent + FullVoq + 1);
      e.st.sent     = count_t'(f.sent);
      e.st.returned = count_t'(f.returned);
      e.bogus       = 1'b1;
      status_pool.push_back(e);
      repeat (2000) @(posedge clk);
      if (f.grants_total != granted_before)
        violation($sformatf(
                  "status of %0d/%0d/%0d with demand a full VOQ ahead of sent was taken: %0d cells granted",
                  f.card,
                  f.port,
                  f.cls,
                  f.grants_total - granted_before
                  ));
    end

    // ------------------------------------------------------------------------
    // Many flows with open 9,216-byte packets, lossy and reordered control
    // ------------------------------------------------------------------------
    ctrl_loss_pm = 50;
    delay_max    = 200;
    for (int p = 0; p < 4; p++) regs.port_rate[p] = 24'(60 << 16);
    foreach (peers[i]) begin
      for (int k = 0; k < 6; k++) begin
        automatic int  port = (i + k) % 4;
        automatic int  cls = (k + i) % 8;
        automatic Flow f;
        if (flow_at.exists(key_of(peers[i], port, cls))) continue;
        f = add_flow(peers[i], port, cls);
        f.packet_cells = 39;
        add_demand(f, 39 * (1 + $urandom_range(2)));
      end
    end
    settle("open jumbo packets", 200000);

    // ------------------------------------------------------------------------
    // Restart requested by a peer, then a repeated request in the window
    // ------------------------------------------------------------------------
    ctrl_loss_pm = 0;
    delay_max    = 40;
    begin
      automatic int card = peers[3];
      foreach (flows[i]) if (flows[i].card == card) add_demand(flows[i], flows[i].packet_cells * 2);
      repeat (200) @(posedge clk);
      expect_clear[card] = 1'b1;
      source_restart(card);
      repeat (8) @(posedge clk);
      if (peer.up[card]) fail($sformatf("card %0d still up after its restart request", card));
      begin
        automatic longint start = cycle;
        while (!peer.up[card]) begin
          if (cycle - start > Lifetime + 2 * Refresh + 500)
            fail($sformatf("card %0d not up again after its restart", card));
          @(posedge clk);
        end
      end
      if (expect_clear[card]) fail($sformatf("card %0d up again without a clear", card));
      repeat (50) @(posedge clk);
      send_restart(card, RESTART_REQUEST, cycle + 1);
      repeat (Lifetime + Refresh) @(posedge clk);
      if (!peer.up[card]) fail($sformatf("repeated request took card %0d down", card));
      foreach (flows[i]) if (flows[i].card == card) owe_status(flows[i]);
      settle("restart", 40000);
    end

    // ------------------------------------------------------------------------
    // A card unreachable for a lifetime is taken down and restarted
    // ------------------------------------------------------------------------
    begin
      automatic int card = peers[5];
      foreach (flows[i]) if (flows[i].card == card) add_demand(flows[i], flows[i].packet_cells * 2);
      repeat (100) @(posedge clk);
      expect_clear[card]   = 1'b1;
      card_reachable[card] = 1'b0;
      begin
        automatic longint start = cycle;
        while (peer.up[card] && cycle - start < 16 * Lifetime) @(posedge clk);
        $display("unreachable card %0d taken down after %0d cycles", card, cycle - start);
        if (cycle - start > Lifetime + Refresh + RestartSlack)
          violation(
              $sformatf(
              "card %0d taken down %0d cycles after it became unreachable", card, cycle - start));
        if (peer.up[card])
          fail($sformatf("card %0d still up after %0d cycles unreachable", card, cycle - start));
        start = cycle;
        while (expect_clear[card] && cycle - start < 4 * Lifetime + 2 * Refresh) @(posedge clk);
        $display("unreachable card %0d cleared %0d cycles after it went down", card, cycle - start);
        if (cycle - start > Lifetime + Refresh + RestartSlack)
          violation(
              $sformatf(
              "unreachable card %0d cleared %0d cycles after it went down", card, cycle - start));
      end
      if (expect_clear[card]) begin
        violation($sformatf("unreachable card %0d taken down but not cleared", card));
        expect_clear[card] = 1'b0;
        egress_clear(card);
      end
      request_seen.delete(card);
      card_reachable[card] = 1'b1;
      begin
        automatic longint start = cycle;
        while (!peer.up[card]) begin
          if (cycle - start > 3 * Lifetime + 4 * Refresh + 500)
            fail($sformatf("card %0d not restarted once reachable", card));
          @(posedge clk);
        end
      end
      if (!request_seen.exists(card)) fail($sformatf("card %0d up without a new request", card));
      foreach (flows[i]) if (flows[i].card == card) owe_status(flows[i]);
      settle("unreachable", 40000);
    end

    // ------------------------------------------------------------------------
    // Reset in mid-traffic, a restart request in the first cycle after
    // ------------------------------------------------------------------------
    foreach (flows[i]) add_demand(flows[i], flows[i].packet_cells * 2);
    repeat (600) @(posedge clk);
    reset_request = 5;
    while (rst_n) @(posedge clk);
    @(posedge clk);
    first_restart_pending  = 1'b1;
    expect_clear[peers[0]] = 1'b1;
    source_restart(peers[0]);
    restart_pool[$].due = cycle;
    wait (rst_n);
    reset_release = cycle;
    bring_up(peers[0]);
    if (expect_clear[peers[0]])
      fail("request taken in the first cycle after reset was never served");
    foreach (flows[i]) owe_status(flows[i]);
    settle("after reset", 100000);

    finish_run();
  end

  task automatic finish_run();
    $display("grants %0d cells (%0d closing grants), %0d cells arrived", grants_seen,
             closing_grants, cells_arrived);
    if (peak_active > 0) $display("peak active flows on a port %0d", peak_active);
    if (violations > 0) fail($sformatf("%0d findings, first: %s", violations, first_violation));
    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  endtask

  // ==========================================================================
  // Counterexamples of the protocol model, replayed at the egress
  // ==========================================================================

  task automatic wait_up(int card, longint limit, string what);
    longint start = cycle;
    while (!peer.up[card]) begin
      if (cycle - start > limit) fail($sformatf("%s: card %0d not up after %0d cycles", what, card, limit));
      @(posedge clk);
    end
  endtask

  task automatic replay_case();
    int fd = $fopen({"dv/tests/cases/", case_name, ".txt"}, "r");
    string line;
    int a = peers[2];
    if (fd == 0) fail($sformatf("case file of %s not found", case_name));
    void'($fgets(line, fd));
    $fclose(fd);
    $display("case %s against card %0d: %s", case_name, a, line.substr(0, line.len() - 2));
    case (case_name)
      "protocol_active_in_flight": case_active_in_flight(a);
      "protocol_starvation": case_starvation(a);
      "protocol_quarantine_edge": case_quarantine_edge(a);
      "protocol_window_reopen": case_window_reopen(a);
      "protocol_double_reset": case_double_reset(a);
      "protocol_both_reset": case_both_reset(a);
      "protocol_staggered_reset": case_staggered_reset(a);
      "protocol_silent_rounding": case_silent_rounding(a);
      "protocol_partial_clear": case_partial_clear(a);
      "protocol_late_cell": case_late_cell(a);
      "protocol_mark_renewal": case_mark_renewal(a);
      "protocol_needless_handover": case_needless_handover(a);
      "protocol_pointer_return": case_pointer_return(a);
      default: fail($sformatf("case %s does not concern the egress", case_name));
    endcase
  endtask

  // Flow 0's last cells, the second opening a packet, are in the fabric
  // after its status reports them sent: coverage keeps it active, so flow 1
  // of the same port gets nothing while the active limit is 1
  task automatic case_active_in_flight(int a);
    Flow    f0;
    Flow    f1;
    longint stop_at;
    regs.active_flow_limit = 11'd1;
    f0 = add_flow(a, 0, 0);
    f1 = add_flow(a, 0, 1);
    f0.packet_cells = 3;
    data_delay = 2 * Lifetime;
    add_demand(f0, 2);
    while (f0.first_grant < 0) @(posedge clk);
    add_demand(f1, 2);
    while (f0.sent < 2) @(posedge clk);
    stop_at = cycle + 2 * Lifetime + 400;
    while (cycle < stop_at) begin
      if (f1.first_grant >= 0 && f1.first_grant == cycle - 1)
        violation($sformatf(
                  "grant to flow 1 at cycle %0d while flow 0 had %0d cells in flight or an open packet",
                  f1.first_grant,
                  f0.sent - f0.received
                  ));
      @(posedge clk);
    end
    if (!f0.open_now) fail("case: flow 0 has no open packet after its cells landed");
    data_delay = 0;
    add_demand(f0, 1);
    settle("protocol_active_in_flight", 40000);
  endtask

  // Flow 0 stays backlogged and ends a packet only every third cell: once
  // it has had ACTIVE_QUANTUM cells it gives way, and flow 1 is granted
  // within three grants of the port
  task automatic case_starvation(int a);
    Flow f0;
    Flow f1;
    int  port_grants = 0;
    longint mark;
    longint start;
    regs.active_flow_limit = 11'd1;
    regs.active_quantum    = 16'd8;
    f0 = add_flow(a, 0, 0);
    f1 = add_flow(a, 0, 1);
    f0.packet_cells = 3;
    add_demand(f0, 201);
    while (f0.grants_total < 8) @(posedge clk);
    add_demand(f1, 1);
    mark = f0.grants_total;
    start = cycle;
    while (f1.first_grant < 0) begin
      @(posedge clk);
      if (f0.grants_total != mark) begin
        port_grants++;
        mark = f0.grants_total;
      end
      if (port_grants > 3) begin
        violation($sformatf("flow 1 not granted within 3 grants of port 0 (flow 0 got %0d cells)",
                            f0.grants_total));
        break;
      end
      if (cycle - start > 20000) fail("case: flow 1 not granted within 20,000 cycles");
    end
    $display("flow 1 granted after %0d more grants to flow 0", port_grants);
    settle("protocol_starvation", 100000);
  endtask

  // A request from a peer that is up starts a quarantine of L + T, so a
  // status the peer sent just before lands before the acknowledgement
  task automatic case_quarantine_edge(int b);
    longint asked;
    expect_clear[b] = 1'b1;
    source_restart(b);
    while (!restart_asked.exists(b)) @(posedge clk);
    asked = restart_asked[b];
    while (!acks_seen.exists(b) || acks_seen[b] < asked) @(posedge clk);
    $display("acknowledgement %0d cycles after the request, quarantine L + T is %0d",
             acks_seen[b] - asked, Lifetime + Refresh);
    if (acks_seen[b] - asked < Lifetime + Refresh - 8)
      violation($sformatf(
                "acknowledgement %0d cycles after the request, before the quarantine of %0d ended",
                acks_seen[b] - asked,
                Lifetime + Refresh
                ));
    wait_up(b, 4 * Lifetime + 4 * Refresh, "case");
    settle("protocol_quarantine_edge", 40000);
  endtask

  // The first acknowledgement is lost; a repeated request inside the window
  // restarts it, so a request that lands after the first window but inside
  // the second is answered without a quarantine
  task automatic case_window_reopen(int b);
    longint first_ack;
    longint second;
    expect_clear[b] = 1'b1;
    source_restart(b);
    while (!acks_seen.exists(b)) @(posedge clk);
    first_ack = acks_seen[b];
    source_sees_up[b] = 1'b0;
    repeat (100) @(posedge clk);
    send_restart(b, RESTART_REQUEST, cycle + 1);
    second = cycle + 1;
    while (cycle < first_ack + 2 * Lifetime + Refresh + 50) @(posedge clk);
    if (second + 2 * Lifetime + Refresh <= cycle + 30) fail("case: bench timing, the second window is over");
    send_restart(b, RESTART_REQUEST, cycle + 1);
    repeat (Lifetime + Refresh + 200) begin
      @(posedge clk);
      if (!peer.up[b]) begin
        violation("a request inside the restarted window took the peer down");
        break;
      end
    end
    source_sees_up[b] = 1'b1;
    foreach (card_flows[b][k]) owe_status(flows[card_flows[b][k]]);
    settle("protocol_window_reopen", 40000);
  endtask

  // Reset the card under test and return once its reset is released
  task automatic reset_card();
    reset_request = 5;
    while (rst_n) @(posedge clk);
    wait (rst_n);
    reset_release = cycle;
  endtask

  // An acknowledgement from the previous life lands while the card is
  // silent after its second reset, and is ignored
  task automatic case_double_reset(int b);
    longint release_at;
    reset_card();
    bring_up(-1);
    repeat (100) @(posedge clk);
    reset_card();
    release_at = cycle;
    send_restart(b, RESTART_ACK, cycle + 20);
    while (cycle < release_at + 3 * Lifetime + Refresh - 8) begin
      if (peer.up[b]) begin
        violation($sformatf("acknowledgement taken %0d cycles after reset, while silent",
                            cycle - release_at));
        break;
      end
      @(posedge clk);
    end
    bring_up(-1);
  endtask

  // The peer's request is answered while the card's own request is still
  // unanswered: the peer stays down until the card's request is acknowledged
  task automatic case_both_reset(int b);
    longint release_at;
    longint asked = -1;
    hold_ack[b] = 1'b1;
    reset_card();
    release_at = cycle;
    source_sees_up[b] = 1'b0;
    expect_clear[b] = 1'b1;
    send_restart(b, RESTART_REQUEST, cycle + 20);
    while (!acks_seen.exists(b)) begin
      if (cycle - release_at > 20000) fail("case: the peer's request never answered");
      if (restart_asked.exists(b)) asked = restart_asked[b];
      @(posedge clk);
    end
    $display("peer's request answered %0d cycles after reset", acks_seen[b] - release_at);
    if (asked < 0 || acks_seen[b] - asked < Lifetime + Refresh - 8)
      violation($sformatf(
                "request taken while silent answered %0d cycles after reset, before a quarantine of %0d",
                acks_seen[b] - release_at,
                Lifetime + Refresh
                ));
    release_at = cycle;
    while (cycle < release_at + 3 * Lifetime + 3 * Refresh) begin
      if (peer.up[b]) begin
        violation($sformatf(
                  "peer marked up %0d cycles after reset with the own request unanswered",
                  cycle - release_at
                  ));
        break;
      end
      @(posedge clk);
    end
    hold_ack.delete(b);
    bring_up(-1);
  endtask

  // Every class of every peer card backlogged on one port: each flow is
  // served, active flows give way, a lost closing grant is resent, and a
  // source restarts while one of its flows is being closed
  task automatic many_flows();
    int     port = 5;
    longint start;
    longint last_first = 0;
    // REFRESH_INTERVAL is 4,096 here. Swept every 256 cycles, 1,016
    // backlogged VOQs offer four statuses a cycle against at most one
    // taken, and the queued statuses stretch the credit loop past a
    // thousand cycles.
    regs.active_quantum   = 16'd16;
    regs.port_rate[port]  = 24'(200 << 16);
    regs.refresh_interval = 20'd4096;
    drop_closing          = 3;
    restart_on_close      = 40;
    foreach (peers[i])
      for (int c = 0; c < NumClasses; c++) begin
        automatic Flow f = add_flow(peers[i], port, c);
        // A VOQ holds whole packets, so the demand is four packets of six
        // cells. A part packet would stay open at the egress and keep its
        // flow active for good.
        f.packet_cells = 6;
        add_demand(f, 24);
      end
    $display("many flows: %0d flows on port %0d", flows.size(), port);
    start = cycle;
    fork
      // The port drains the 24,384 cells in about 29,300 cycles at its rate
      settle("every flow of one port", 120000);
      while (1) begin
        @(posedge clk);
        foreach (restarted[i])
          if (peer.up[restarted[i]]) begin
            foreach (card_flows[restarted[i]][k]) owe_status(flows[card_flows[restarted[i]][k]]);
            restarted.delete(i);
            break;
          end
      end
    join_any
    disable fork;
    foreach (flows[i]) begin
      if (flows[i].first_grant < 0)
        fail($sformatf("flow %0d/%0d/%0d never granted", flows[i].card, flows[i].port, flows[i].cls));
      if (flows[i].first_grant > last_first) last_first = flows[i].first_grant;
    end
    $display("many flows: every flow granted, the last first grant %0d cycles after the demand",
             last_first - start);
    if (closing_grants == 0) fail("many flows: no closing grant while flows were shut out");
    if (drop_closing != 0 || repaired != 3)
      violation($sformatf("many flows: %0d of 3 dropped closing grants resent", repaired));
    if (restart_on_close != 0) violation("many flows: no source restart during a closing grant");
  endtask

  // Seven cards send one class with the same packet size to one port whose
  // ACTIVE_FLOW_LIMIT is 2, as the reduced build's incast, so places change
  // hands by giving way and closing grants. Each card must get its equal
  // share of the granted cells.
  task automatic incast_shares();
    int     port = 2;
    int     cards = 7;
    longint total = 0;
    longint card_cells[int];
    real    mean;
    real    low = 2.0;
    real    high = 0.0;
    regs.port_rate[port]   = 24'(40 << 16);
    regs.active_flow_limit = 11'd2;
    regs.active_quantum    = 16'd16;
    for (int i = 0; i < cards; i++) begin
      automatic Flow f = add_flow(peers[i], port, 0);
      card_cells[peers[i]] = 0;
      f.packet_cells = 13;
      add_demand(f, 13 * 100);
    end
    repeat (4000) @(posedge clk);
    measuring = 1'b1;
    repeat (40000) @(posedge clk);
    measuring = 1'b0;
    foreach (flows[i]) begin
      card_cells[flows[i].card] += flows[i].measured;
      total += flows[i].measured;
    end
    mean = real'(total) / real'(cards);
    foreach (card_cells[card]) begin
      real ratio = real'(card_cells[card]) / mean;
      $display("incast: card %0d got %0d cells, %5.3f of equal", card, card_cells[card], ratio);
      if (ratio < low) low = ratio;
      if (ratio > high) high = ratio;
    end
    $display("incast: %0d cells over %0d cards, shares %5.3f to %5.3f of equal", total, cards, low,
             high);
    if (closing_grants == 0) fail("incast: no closing grant, so no flow gave way");
    if (low < 0.95 || high > 1.05)
      fail($sformatf("incast shares %5.3f to %5.3f of equal, against 5 %%", low, high));
    settle("incast", 150000);
  endtask

  // ==========================================================================
  // Counterexamples of the review wording, replayed at the egress
  // ==========================================================================

  // The peer's request lands while the card is silent: the acknowledgement
  // that ends its quarantine goes out at once, but the peer stays down until
  // the card's own request is answered
  task automatic case_staggered_reset(int b);
    longint release_at;
    longint asked = -1;
    longint first_request;
    hold_ack[b] = 1'b1;
    reset_card();
    release_at = cycle;
    source_sees_up[b] = 1'b0;
    expect_clear[b] = 1'b1;
    send_restart(b, RESTART_REQUEST, release_at + Lifetime + Lifetime / 2);
    while (!acks_seen.exists(b)) begin
      if (cycle - release_at > 20000) fail("case: the peer's request never answered");
      if (restart_asked.exists(b)) asked = restart_asked[b];
      @(posedge clk);
    end
    $display("peer's request answered %0d cycles after reset", acks_seen[b] - release_at);
    if (asked < 0 || acks_seen[b] - asked > Lifetime + Refresh + 2 * 16 + 8)
      violation($sformatf(
                "acknowledgement ending a quarantine taken while silent sent %0d cycles after the request, quarantine %0d",
                acks_seen[b] - asked,
                Lifetime + Refresh
                ));
    while (!request_seen.exists(b)) begin
      if (cycle - release_at > 3 * Lifetime + 3 * Refresh + RestartSlack)
        fail("case: the card never sent its own request");
      if (peer.up[b]) begin
        violation($sformatf(
                  "peer marked up %0d cycles after reset before the own request was sent",
                  cycle - release_at
                  ));
        break;
      end
      @(posedge clk);
    end
    first_request = cycle;
    while (cycle < first_request + 2 * Refresh + 100) begin
      if (peer.up[b]) begin
        violation($sformatf(
                  "peer marked up %0d cycles after reset with the own request unanswered",
                  cycle - release_at
                  ));
        break;
      end
      @(posedge clk);
    end
    hold_ack.delete(b);
    bring_up(-1);
  endtask

  // After a second reset the card stays silent for 3L + 2T: it sends no
  // request and ignores an acknowledgement that lands between 3L + T and
  // 3L + 2T
  task automatic case_silent_rounding(int b);
    longint release_at;
    reset_card();
    bring_up(-1);
    repeat (100) @(posedge clk);
    reset_card();
    release_at = cycle;
    send_restart(b, RESTART_ACK, release_at + 3 * Lifetime + Refresh + Refresh / 2);
    while (cycle < release_at + 3 * Lifetime + 2 * Refresh - 8) begin
      if (peer.up[b]) begin
        violation($sformatf(
                  "acknowledgement taken %0d cycles after reset, inside the silent period of %0d",
                  cycle - release_at,
                  3 * Lifetime + 2 * Refresh
                  ));
        break;
      end
      if (request_seen.exists(b)) begin
        violation($sformatf(
                  "request to card %0d sent %0d cycles after reset, inside the silent period of %0d",
                  b,
                  request_seen[b] - release_at,
                  3 * Lifetime + 2 * Refresh
                  ));
        break;
      end
      @(posedge clk);
    end
    bring_up(-1);
  endtask

  // A flow with some hundred cells granted restarts: the clear zeroes its
  // counts, so the first grant after the handshake carries at most 8
  task automatic case_partial_clear(int a);
    Flow    f0;
    longint start;
    regs.port_rate[0] = 24'(200 << 16);
    f0 = add_flow(a, 0, 0);
    add_demand(f0, 300);
    settle("protocol_partial_clear, first session", 100000);
    $display("counts before the restart: granted %0d, sent %0d", f0.granted, f0.sent);
    expect_clear[a] = 1'b1;
    source_restart(a);
    start = cycle;
    while (!restart_asked.exists(a)) @(posedge clk);
    repeat (8) @(posedge clk);
    wait_up(a, 4 * Lifetime + 4 * Refresh, "case");
    if (expect_clear[a]) fail($sformatf("card %0d up again without a clear", a));
    add_demand(f0, 16);
    start = cycle;
    while (f0.granted == 0) begin
      if (cycle - start > 4 * Lifetime + 4 * Refresh) begin
        violation("no grant newer than the cleared counts after the restart");
        break;
      end
      @(posedge clk);
    end
    if (f0.granted > FlowCap)
      violation($sformatf("first grant after the restart carries granted %0d", f0.granted));
    settle("protocol_partial_clear", 40000);
  endtask

  // Flow 0's only cell, which opens a packet, lands 3L - 64 cycles after the
  // status that reports it sent. Flow 0 is active until then, so flow 1 of
  // the same port waits at an active limit of 1.
  task automatic case_late_cell(int a);
    Flow    f0;
    Flow    f1;
    longint status_at;
    regs.active_flow_limit = 11'd1;
    delay_min = 10;
    delay_max = 10;
    f0 = add_flow(a, 0, 0);
    f1 = add_flow(a, 0, 1);
    f0.packet_cells = 2;
    add_demand(f0, 1);
    while (f0.first_grant < 0) @(posedge clk);
    data_delay = 3 * Lifetime - 64;
    while (f0.sent < 1) @(posedge clk);
    data_delay = 0;
    while (f0.rep_sent < 1) @(posedge clk);
    status_at = cycle;
    add_demand(f1, 2);
    while (f0.received < 1) begin
      if (f1.first_grant >= 0) begin
        violation($sformatf(
                  "grant to flow 1 %0d cycles after the status of flow 0, before its late cell landed",
                  f1.first_grant - status_at
                  ));
        break;
      end
      @(posedge clk);
    end
    $display("late cell landed %0d cycles after its status", cycle - status_at);
    add_demand(f0, 1);
    settle("protocol_late_cell", 40000);
    delay_min = 10;
    delay_max = 40;
  endtask

  // Flow 0 delivers a first batch whole, then loses its next cell, which no
  // reference names, so its reported received count stays one short. The
  // cell keeps flow 0 active through its coverage until expiry, and flow 1
  // of the same port waits at an active limit of 1. The sweep takes the mark
  // at its first pass after the status that reports the cell sent, and
  // raises received at the first pass at least E after the mark, so flow 1
  // is granted no sooner than E and no later than E + 2T after that status.
  task automatic received_lag(int a);
    Flow    f0;
    Flow    f1;
    longint status_at;
    longint held;
    int     missing;
    int     expiry = 3 * Lifetime;
    int     batch = 6;
    regs.active_flow_limit = 11'd1;
    f0 = add_flow(a, 0, 0);
    f1 = add_flow(a, 0, 1);

    // a whole batch, then every mark it left has run out
    add_demand(f0, batch);
    while (f0.received < batch || f0.rep_sent < batch) @(posedge clk);
    repeat (expiry + 2 * Refresh + GrantLag) @(posedge clk);
    if (f0.recv != f0.sent + f0.returned)
      fail($sformatf("lag: flow 0 holds %0d cells of credit after its batch",
                     f0.recv - f0.sent - f0.returned));

    // one cell lost, then flow 1 asks for the port
    lose_next[flow_at[key_of(a, 0, 0)]] = 1;
    add_demand(f0, 1);
    while (f0.rep_sent < batch + 1) @(posedge clk);
    status_at = f0.status_at;
    add_demand(f1, 1);
    missing = f0.sent - f0.received;
    while (f1.first_grant < 0) begin
      if (cycle - status_at >= expiry) f0.received = f0.sent;
      if (cycle - status_at > expiry + 2 * Refresh + GrantLag) begin
        violation($sformatf(
                  "lag: flow 0 one short still covered %0d cycles after the status of its lost cell, bound E + 2T is %0d",
                  cycle - status_at,
                  expiry + 2 * Refresh
                  ));
        break;
      end
      @(posedge clk);
    end
    if (f1.first_grant >= 0) begin
      held = f1.first_grant - status_at;
      $display("lag: flow 0 %0d missing of %0d sent, flow 1 granted %0d cycles after the status (E %0d, E + 2T %0d)",
               missing, f0.sent, held, expiry, expiry + 2 * Refresh);
      if (held < expiry)
        violation($sformatf(
                  "lag: flow 0's lost cell left its coverage %0d cycles after its status, before E of %0d",
                  held,
                  expiry
                  ));
    end
    if (missing != 1) fail($sformatf("lag: flow 0 was %0d cells short, not one", missing));

    // expiry has counted the cell
    f0.received = f0.sent;
    settle("received lag", 40000);
  endtask

  // Every cell of flow 0 is lost and never named, in two batches a refresh
  // interval apart, so a mark can be taken between their statuses. Flow 1
  // is granted once expiry has cleared flow 0's coverage: no sooner than E
  // and no later than 2E + 2T after flow 0's last status.
  task automatic case_mark_renewal(int a);
    Flow    f0;
    Flow    f1;
    longint last;
    int     expiry = 3 * Lifetime;
    regs.active_flow_limit = 11'd1;
    delay_min = 10;
    delay_max = 10;
    f0 = add_flow(a, 0, 0);
    f1 = add_flow(a, 0, 1);
    lose_next[flow_at[key_of(a, 0, 0)]] = 4;
    add_demand(f0, 2);
    while (f0.sent < 2) @(posedge clk);
    repeat (Refresh + 50) @(posedge clk);
    add_demand(f0, 2);
    while (f0.sent < 4 || f0.rep_sent < 4) @(posedge clk);
    add_demand(f1, 1);
    while (f1.first_grant < 0) begin
      last = f0.status_at;
      if (cycle - last >= expiry) f0.received = f0.sent;
      if (cycle - last > 2 * expiry + 2 * Refresh + RestartSlack) begin
        violation($sformatf(
                  "lost cells of flow 0 still covered %0d cycles after its last status, bound 2E + 2T is %0d",
                  cycle - last,
                  2 * expiry + 2 * Refresh
                  ));
        break;
      end
      @(posedge clk);
    end
    last = f0.status_at;
    if (f1.first_grant >= 0) begin
      $display("flow 1 granted %0d cycles after flow 0's last status", f1.first_grant - last);
      if (f1.first_grant - last < expiry)
        violation($sformatf(
                  "flow 0's lost cells expired %0d cycles after its last status, before E of %0d",
                  f1.first_grant - last,
                  expiry
                  ));
    end
    f0.received = f0.sent;
    settle("protocol_mark_renewal", 40000);
    delay_min = 10;
    delay_max = 40;
  endtask

  // A class 7 flow at its quantum does not give way to a shut-out flow of
  // class 6, which could not take the place. Between deficit round robin
  // classes it does.
  task automatic case_needless_handover(int a);
    Flow    high;
    Flow    low;
    Flow    first;
    Flow    second;
    int     closing_before;
    longint start;
    regs.active_flow_limit = 11'd1;
    regs.active_quantum    = 16'd8;
    regs.port_rate[0]      = 24'(100 << 16);
    regs.port_rate[1]      = 24'(100 << 16);
    high = add_flow(a, 0, 7);
    low  = add_flow(a, 0, 6);
    add_demand(high, 200);
    while (high.grants_total < 16) @(posedge clk);
    add_demand(low, 8);
    while (low.rep_demand < 8) @(posedge clk);
    repeat (GrantLag) @(posedge clk);
    closing_before = high.closing;
    start = cycle;
    while (high.backlog > 0 && cycle - start < 20000) @(posedge clk);
    if (high.closing != closing_before)
      violation($sformatf(
                "class 7 flow got %0d closing grants while only a class 6 flow was shut out",
                high.closing - closing_before
                ));
    settle("protocol_needless_handover, strict classes", 60000);

    first  = add_flow(a, 1, 0);
    second = add_flow(a, 1, 3);
    add_demand(first, 200);
    while (first.grants_total < 16) @(posedge clk);
    add_demand(second, 8);
    start = cycle;
    while (second.first_grant < 0) begin
      if (cycle - start > 20000) begin
        violation("class 3 flow shut out behind a class 0 flow at its quantum not granted");
        break;
      end
      @(posedge clk);
    end
    settle("protocol_needless_handover, deficit classes", 60000);
  endtask

  // Three sources of one class on one port with two active places. Once
  // the third is shut out, a flow that gave way and left is not granted
  // again ahead of it.
  task automatic case_pointer_return(int a);
    int     cards[$];
    Flow    flow_of[3];
    bit     was_active[2];
    longint left_at[2];
    longint grants_at[2];
    longint start;
    cards = peers;
    cards.sort();
    regs.active_flow_limit = 11'd2;
    regs.active_quantum    = 16'd8;
    regs.port_rate[0]      = 24'(100 << 16);
    for (int i = 0; i < 3; i++) flow_of[i] = add_flow(cards[i], 0, 0);
    add_demand(flow_of[0], 400);
    add_demand(flow_of[1], 400);
    while (flow_of[0].grants_total < 16 || flow_of[1].grants_total < 16) @(posedge clk);
    add_demand(flow_of[2], 8);
    while (flow_of[2].rep_demand < 8) @(posedge clk);
    repeat (GrantLag) @(posedge clk);
    for (int i = 0; i < 2; i++) begin
      was_active[i] = active(flow_of[i]);
      left_at[i]    = -1;
    end
    start = cycle;
    while (flow_of[2].first_grant < 0) begin
      for (int i = 0; i < 2; i++) begin
        if (was_active[i] && !active(flow_of[i]) && left_at[i] < 0) begin
          left_at[i]   = cycle;
          grants_at[i] = flow_of[i].grants_total;
        end
        was_active[i] = active(flow_of[i]);
        if (left_at[i] >= 0 && flow_of[i].grants_total != grants_at[i]) begin
          violation($sformatf(
                    "card %0d left after giving way at cycle %0d and was granted again ahead of the shut-out card %0d",
                    cards[i],
                    left_at[i],
                    cards[2]
                    ));
          left_at[i] = -2;
        end
      end
      if (cycle - start > 20000) begin
        violation("shut-out flow not granted within 20,000 cycles");
        break;
      end
      @(posedge clk);
    end
    settle("protocol_pointer_return", 100000);
  endtask

  // A card unreachable for L is taken down, and its state is cleared L + T
  // later, each wait rounded up by at most 16 cycles
  task automatic removed_card();
    int     card = peers[5];
    Flow    f;
    longint lost_at;
    longint down_at;
    longint clear_at;
    f = add_flow(card, 0, 0);
    add_demand(f, 40);
    repeat (200) @(posedge clk);
    expect_clear[card]   = 1'b1;
    card_reachable[card] = 1'b0;
    lost_at = cycle;
    while (peer.up[card] && cycle - lost_at < 8 * Lifetime) @(posedge clk);
    down_at = cycle;
    while (expect_clear[card] && cycle - lost_at < 8 * Lifetime) @(posedge clk);
    clear_at = cycle;
    $display("unreachable card %0d down after %0d cycles, cleared after %0d", card,
             down_at - lost_at, clear_at - lost_at);
    if (down_at - lost_at < Lifetime - 8 || down_at - lost_at > Lifetime + 16 + 8)
      violation($sformatf(
                "card %0d taken down %0d cycles after it became unreachable, expected %0d",
                card,
                down_at - lost_at,
                Lifetime
                ));
    if (expect_clear[card]) begin
      violation($sformatf("unreachable card %0d not cleared", card));
      expect_clear[card] = 1'b0;
      egress_clear(card);
    end else if (clear_at - lost_at < 2 * Lifetime + Refresh - 8 ||
                 clear_at - lost_at > 2 * Lifetime + Refresh + 2 * 16 + 8)
      violation($sformatf(
                "card %0d cleared %0d cycles after it became unreachable, expected 2L + T = %0d",
                card,
                clear_at - lost_at,
                2 * Lifetime + Refresh
                ));
    request_seen.delete(card);
    card_reachable[card] = 1'b1;
    wait_up(card, 3 * Lifetime + 4 * Refresh + 500, "removed card");
    owe_status(f);
    settle("removed card", 40000);
  endtask

  `include "dv/unit/fl_credit_spec/tb_fl_credit_rounds.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_chassis.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_bad.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_events.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_light.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_strict.svh"
  `include "dv/unit/fl_credit_spec/tb_fl_credit_uniform.svh"

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST({status_valid, restart_valid, retire_valid, open_valid, credit_cell_ready})
    `FL_DIGEST(status)
    `FL_DIGEST(restart)
    `FL_DIGEST(retire)
    `FL_DIGEST(open)
    `FL_DIGEST(occ)
    `FL_DIGEST(card_reachable)
  end

endmodule
