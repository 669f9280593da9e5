// =============================================================================
// tb_fl_credit.sv  Credit scheduler testbench with ingress and egress models
// =============================================================================

`timescale 1ns / 1ps

module tb_fl_credit;

  import fl_pkg::*;

  localparam fl_cfg_t CFG = FL_CFG;
  localparam int Cards = int'(CFG.cards);
  localparam int Sources = 8;
  localparam int Flows = 64;
  localparam int Cap = GrantCells;
  localparam int Window = int'(CFG.reseq_window);
  localparam int CellPayload = 240;
  localparam int OwnCard = Cards - 1;
  localparam int ResetPortRate = 682667;
  localparam int ResetActiveLimit = (CFG.egq_pages - CFG.egq_pages / 8) / (NumPorts * 40);
  // Cycles from a status handshake until every later decision has seen it,
  // the A, D0 and D1 stages included
  localparam int StatusSettle = 6;

  // ===========================================================================
  // Test settings
  // ===========================================================================

  string                          test_name;
  int                             seed;
  int                             errors;
  int                             cycle;

  int                             lifetime;
  int                             refresh;
  int                             control_delay;
  int                             data_delay;
  int                             loss_ppm;
  int                             cell_loss_ppm;
  int                             cover_wait;
  int                             dup_ppm;
  int                             ready_pct;
  int                             drain_millionths;
  int                             cell_words;

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic                           clk;
  logic                           rst_n;
  fl_regs_t                       regs;
  logic                           status_valid;
  logic                           status_ready;
  fl_status_t                     status;
  logic                           restart_valid;
  logic                           restart_ready;
  fl_restart_t                    restart;
  logic                           retire_valid;
  fl_retire_t                     retire;
  logic                           open_valid;
  fl_open_t                       open;
  fl_egq_occ_t                    occ;
  logic            [MaxCards-1:0] card_reachable;
  logic                           credit_cell_valid;
  logic                           credit_cell_ready;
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic fail(string why);
    $display("FAIL: %s (cycle %0d)", why, cycle);
    errors++;
    $fatal(1, "FAIL: %s", why);
  endtask

  function automatic int chance(int ppm);
    return ($urandom % 1000000) < ppm;
  endfunction

  function automatic int count_newer(int a, int b);
    int d;
    d = (a - b) & ((1 << CountW) - 1);
    return d != 0 && d < (1 << (CountW - 1));
  endfunction

  function automatic int cdiff(int a, int b);
    return (a - b) & ((1 << CountW) - 1);
  endfunction

  // ===========================================================================
  // Ingress model: one VOQ per (source, port, class) toward the DUT
  // ===========================================================================

  int present[Sources];  // card takes part
  int voq_recv[Sources][Flows];
  int voq_sent[Sources][Flows];
  int voq_returned[Sources][Flows];
  int voq_queued[Sources][Flows];
  int voq_demand_total[Sources][Flows];  // cells ever enqueued, for the end check
  int voq_packet_cells[Sources][Flows];  // packet size in cells
  int voq_cell_index[Sources][Flows];  // cell within the current packet at send
  int packet_sizes[Sources][Flows][$];  // queued packets in cells
  int voq_endless[Sources][Flows];
  int voq_close[Sources][Flows];  // close flag of the newest grant entry
  int send_pointer[Sources];
  int peer_view_up[Sources];  // the source counts the DUT as up
  int peer_quarantine[Sources];  // cycles left before the source acks
  int peer_requesting[Sources];  // the source restarted and waits for an ack

  // egress side bookkeeping
  int granted_cells[Sources][Flows];  // cells granted in total, from commits
  int class_cells[NumPorts][NumClasses];
  int source_cells[Sources];
  int port_cells[NumPorts];
  int view_sent[Sources][Flows];  // newest status values delivered
  int view_returned[Sources][Flows];
  int view_demand[Sources][Flows];
  int status_cycle[Sources][Flows];  // cycle the newest status was taken
  int view_granted[Sources][Flows];  // last grant entry seen on the output
  int last_status[Sources][Flows][3];  // demand, sent and returned last sent
  int bad_sent;
  int bad_taken;
  int retired[Sources];
  int reservations[Sources];

  function automatic int flow_index(int port, int cls);
    return port * NumClasses + cls;
  endfunction

  function automatic int balance(int s, int f);
    return cdiff(voq_recv[s][f], (voq_sent[s][f] + voq_returned[s][f]) & ((1 << CountW) - 1));
  endfunction

  // ===========================================================================
  // Control channels with delay, loss, duplication and reordering
  // ===========================================================================

  typedef struct {
    int         due;
    fl_status_t value;
    int         bad;  // a protocol error, dropped by the egress
  } status_msg_t;

  typedef struct {
    int       due;
    int       src;
    int flow;
    int       granted;
    int       close;
  } grant_msg_t;

  typedef struct {
    int          due;
    fl_restart_t value;
  } restart_msg_t;

  typedef struct {
    int due;
    int src;
    int flow;
    int size;
    int index;
  } cell_msg_t;

  status_msg_t  status_queue[$];
  grant_msg_t   grant_queue[$];
  restart_msg_t restart_queue[$];
  cell_msg_t    cell_queue[$];
  status_msg_t  status_pending[$];
  restart_msg_t restart_pending[$];

  function automatic int lossy_delay();
    return control_delay + int'($urandom % 32);
  endfunction

  task automatic send_status(int s, int f);
    fl_status_t  st;
    status_msg_t m;
    if (!peer_view_up[s]) return;
    st.card     = card_t'(s);
    st.port     = port_t'(f / NumClasses);
    st.cls      = class_t'(f % NumClasses);
    st.demand   = count_t'(voq_sent[s][f] + voq_queued[s][f]);
    st.sent     = count_t'(voq_sent[s][f]);
    st.returned = count_t'(voq_returned[s][f]);
    last_status[s][f] = '{int'(st.demand), int'(st.sent), int'(st.returned)};
    if (chance(loss_ppm)) return;
    m.due   = cycle + lossy_delay();
    m.value = st;
    status_queue.push_back(m);
    if (chance(dup_ppm)) begin
      m.due = cycle + lossy_delay() + 40;
      status_queue.push_back(m);
    end
  endtask

  task automatic send_restart(int s, restart_e code);
    restart_msg_t m;
    m.due        = cycle + control_delay;
    m.value.card = card_t'(s);
    m.value.code = code;
    restart_queue.push_back(m);
  endtask

  // ===========================================================================
  // Egress model: cells in flight, retire, open packets and occupancy
  // ===========================================================================

  int flow_arrived_index[Sources][Flows];  // cells of the open packet that arrived
  int flow_open[Sources][Flows];
  int flow_received[Sources][Flows];
  int cells_lost;
  int port_partial[NumPorts];  // pages of packets not yet complete
  int port_complete[NumPorts];  // pages of complete packets waiting to drain
  int port_drained[NumPorts];
  int port_open_peak[NumPorts];
  int drain_credit[NumPorts];
  int retire_backlog[Sources];
  int retire_pointer;
  int occ_bias;
  fl_open_t open_queue[$];
  fl_egq_occ_t occ_prev;

  function automatic int total_pages();
    int t;
    t = 0;
    for (int p = 0; p < NumPorts; p++) begin
      t += port_partial[p] + port_complete[p];
    end
    return t;
  endfunction

  // Cells of a flow arrive in order. A cell that is not a packet start while
  // no packet is open belongs to a packet cut by a clear and is discarded.
  task automatic cell_arrives(int s, int f, int size, int index);
    int p;
    fl_open_t ev;
    p = f / NumClasses;
    if (!peer.up[s]) return;
    retire_backlog[s]++;
    flow_received[s][f]++;
    ev.src = card_t'(s);
    ev.port = port_t'(p);
    ev.cls = class_t'(f % NumClasses);
    ev.open = 1'b0;
    ev.remaining = '0;
    ev.received = count_t'(flow_received[s][f]);
    ev.spare = word_idx_t'(30 - cell_words);
    if (index == 0 && size == 1) begin
      port_complete[p]++;
    end else if (index == 0) begin
      flow_open[s][f] = 1;
      flow_arrived_index[s][f] = 1;
      port_partial[p]++;
      ev.open = 1'b1;
      ev.remaining = 6'(size - 1);
    end else if (flow_open[s][f]) begin
      flow_arrived_index[s][f]++;
      port_partial[p]++;
      if (index == size - 1) begin
        port_partial[p] -= flow_arrived_index[s][f];
        port_complete[p] += flow_arrived_index[s][f];
        flow_arrived_index[s][f] = 0;
        flow_open[s][f] = 0;
      end else begin
        ev.open = 1'b1;
        ev.remaining = 6'(size - 1 - index);
      end
    end else begin
      port_complete[p]++;
    end
    open_queue.push_back(ev);
  endtask

  // A cell lost with the cell that would name it. Reassembly retires its
  // window slot at the hole timeout but never counts it for the flow, and it
  // drops the flow's open packet, whose later cells are discarded.
  task automatic cell_lost(int s, int f);
    int p;
    fl_open_t ev;
    p = f / NumClasses;
    if (!peer.up[s]) return;
    retire_backlog[s]++;
    cells_lost++;
    if (flow_open[s][f]) begin
      port_partial[p] -= flow_arrived_index[s][f];
      flow_arrived_index[s][f] = 0;
      flow_open[s][f] = 0;
      ev.src = card_t'(s);
      ev.port = port_t'(p);
      ev.cls = class_t'(f % NumClasses);
      ev.open = 1'b0;
      ev.remaining = '0;
      ev.received = count_t'(flow_received[s][f]);
      ev.spare = '0;
      open_queue.push_back(ev);
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // Cells join the VOQ as whole packets of voq_packet_cells, the last one
  // shorter when the count does not divide
  task automatic add_cells(int s, int f, int cells);
    int left;
    left = cells;
    while (left > 0) begin
      int size;
      size = (left < voq_packet_cells[s][f]) ? left : voq_packet_cells[s][f];
      packet_sizes[s][f].push_back(size);
      left -= size;
    end
    voq_queued[s][f] += cells;
    voq_demand_total[s][f] += cells;
  endtask

  task automatic enqueue(int s, int f, int cells);
    int was_empty;
    was_empty = voq_queued[s][f] == 0;
    add_cells(s, f, cells);
    if (was_empty) send_status(s, f);
  endtask

  task automatic default_regs();
    regs = '0;
    for (int c = 0; c < NumClasses; c++) begin
      regs.adm_voq_limit[c]  = 17'd4096;
      regs.adm_pool_limit[c] = 17'(CFG.ext_pages);
    end
    regs.ctrl_wait        = 16'd32;
    regs.refresh_interval = 20'(refresh);
    regs.cell_lifetime    = 20'(lifetime);
    regs.hole_timeout     = 16'd1024;
    for (int p = 0; p < NumPorts; p++) begin
      regs.port_rate[p] = 24'(48 << 16);
    end
    regs.credit_margin        = 6'd4;
    regs.egq_port_limit       = 13'(1024 * CFG.egq_pages / 4096);
    regs.egq_global_limit     = 13'(3584 * CFG.egq_pages / 4096);
    regs.egq_complete_reserve = 13'(256 * CFG.egq_pages / 4096);
    regs.active_flow_limit    = 11'd12;
    for (int c = 0; c < 6; c++) begin
      regs.class_quantum[c] = 16'd8;
    end
    regs.flow_quantum = 16'd9216;
    regs.active_quantum = 16'd64;
  endtask

  task automatic clear_model();
    for (int s = 0; s < Sources; s++) begin
      for (int f = 0; f < Flows; f++) begin
        voq_recv[s][f] = 0;
        voq_sent[s][f] = 0;
        voq_returned[s][f] = 0;
        voq_queued[s][f] = 0;
        voq_demand_total[s][f] = 0;
        voq_packet_cells[s][f] = 1;
        voq_cell_index[s][f] = 0;
        packet_sizes[s][f].delete();
        voq_endless[s][f] = 0;
        voq_close[s][f] = 0;
        granted_cells[s][f] = 0;
        view_sent[s][f] = 0;
        view_returned[s][f] = 0;
        view_demand[s][f] = 0;
        status_cycle[s][f] = -100;
        view_granted[s][f] = 0;
        last_status[s][f] = '{0, 0, 0};
        flow_arrived_index[s][f] = 0;
        flow_open[s][f] = 0;
        flow_received[s][f] = 0;
      end
      present[s] = 0;
      send_pointer[s] = 0;
      peer_view_up[s] = 0;
      peer_quarantine[s] = -1;
      peer_requesting[s] = 0;
      retired[s] = 0;
      reservations[s] = 0;
      retire_backlog[s] = 0;
      source_cells[s] = 0;
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_partial[p] = 0;
      port_complete[p] = 0;
      drain_credit[p] = 0;
      port_drained[p] = 0;
      port_open_peak[p] = 0;
      port_cells[p] = 0;
      for (int c = 0; c < NumClasses; c++) class_cells[p][c] = 0;
    end
    status_queue.delete();
    grant_queue.delete();
    restart_queue.delete();
    cell_queue.delete();
    open_queue.delete();
    status_pending.delete();
    restart_pending.delete();
    retire_pointer = 0;
    occ_bias = 0;
    bad_sent = 0;
    bad_taken = 0;
  endtask

  // Restart the peer's view of one source: the source clears its VOQ credit
  // state toward the DUT, as the protocol does on both sides.
  task automatic source_clear(int s);
    for (int f = 0; f < Flows; f++) begin
      voq_recv[s][f] = 0;
      voq_sent[s][f] = 0;
      voq_returned[s][f] = 0;
      voq_close[s][f] = 0;
    end
  endtask

  // The DUT side of a clear or a reset: its view of the source starts at zero
  task automatic egress_clear(int s);
    for (int f = 0; f < Flows; f++) begin
      granted_cells[s][f] = 0;
      view_sent[s][f] = 0;
      view_returned[s][f] = 0;
      view_demand[s][f] = 0;
      status_cycle[s][f] = cycle;
      view_granted[s][f] = 0;
      flow_arrived_index[s][f] = 0;
      flow_open[s][f] = 0;
      flow_received[s][f] = 0;
    end
    retired[s] = 0;
    reservations[s] = 0;
    retire_backlog[s] = 0;
  endtask

  // ===========================================================================
  // One cycle of the models, run at the falling edge
  // ===========================================================================

  logic x_status;
  logic x_restart;
  logic x_cell;
  fl_ctrl_cell_t x_cell_value;
  fl_status_t x_status_value;
  logic x_commit;
  int x_commit_src;
  int x_commit_flow;
  int x_commit_cells;
  int commits;
  int ack_cells[Sources];
  int request_cells[Sources];
  int clear_pulses[Sources];
  int last_clear_cycle[Sources];
  int restart_events;  // sum of stat.restart, the count behind CREDIT_RESTARTS
  int down_events;  // sum of stat.peer_down, the count behind CREDIT_PEER_DOWN
  int sweep_phase;

  task automatic model_cycle();
    // transfers of the last rising edge
    if (x_status) begin
      int s;
      int f;
      s = int'(x_status_value.card);
      f = flow_index(int'(x_status_value.port), int'(x_status_value.cls));
      if (status_pending[0].bad) begin
        bad_taken++;
      end else if (peer.up[s] && s < Sources) begin
        if (count_newer(int'(x_status_value.sent), view_sent[s][f]))
          view_sent[s][f] = int'(x_status_value.sent);
        if (count_newer(int'(x_status_value.demand), view_demand[s][f]))
          view_demand[s][f] = int'(x_status_value.demand);
        status_cycle[s][f] = cycle;
        if (count_newer(int'(x_status_value.returned), view_returned[s][f])) begin
          reservations[s] -= cdiff(int'(x_status_value.returned), view_returned[s][f]);
          view_returned[s][f] = int'(x_status_value.returned);
        end
      end
      void'(status_pending.pop_front());
    end
    if (x_restart) begin
      void'(restart_pending.pop_front());
    end
    if (x_commit) begin
      int s;
      int f;
      s = x_commit_src;
      f = x_commit_flow;
      commits++;
      granted_cells[s][f] += x_commit_cells;
      class_cells[f/NumClasses][f%NumClasses] += x_commit_cells;
      source_cells[s] += x_commit_cells;
      port_cells[f/NumClasses] += x_commit_cells;
      reservations[s] += x_commit_cells;
    end
    if (x_cell) begin
      int d;
      d = int'(x_cell_value.dst);
      if (x_cell_value.restart == RESTART_REQUEST) begin
        request_cells[d]++;
        if (d < Sources && present[d] && peer_quarantine[d] < 0) begin
          // the source drains its fabric, clears and acknowledges
          peer_view_up[d] = 0;
          peer_quarantine[d] = lifetime;
        end
      end else if (x_cell_value.restart == RESTART_ACK) begin
        ack_cells[d]++;
        if (d < Sources && peer_requesting[d]) begin
          peer_requesting[d] = 0;
          peer_view_up[d] = 1;
        end
      end
      for (int i = 0; i < int'(x_cell_value.count); i++) begin
        grant_msg_t g;
        fl_entry_t  e;
        e = x_cell_value.entries[i];
        if (e.etype != ENTRY_GRANT) fail("credit cell carries an entry that is not a grant");
        if (d >= Sources || !present[d]) fail("grant to a card that takes no part");
        g.src = d;
        g.flow = flow_index(int'(e.port), int'(e.cls));
        g.granted = int'(e.a);
        g.close = int'(e.b[0]);
        // the flow cap as seen from the status delivered so far
        if (cdiff(
                g.granted, (view_sent[d][g.flow] + view_returned[d][g.flow]) & ((1 << CountW) - 1)
            ) > Cap && count_newer(
                g.granted, view_granted[d][g.flow]
            ))
          fail($sformatf(
               "grant of flow %0d.%0d leaves more than %0d cells outstanding", d, g.flow, Cap));
        if (count_newer(g.granted, view_granted[d][g.flow])) view_granted[d][g.flow] = g.granted;
        if (chance(loss_ppm)) continue;
        g.due = cycle + lossy_delay();
        grant_queue.push_back(g);
        if (chance(dup_ppm)) begin
          g.due = cycle + lossy_delay() + 60;
          grant_queue.push_back(g);
        end
      end
    end

    // source restart timers
    for (int s = 0; s < Sources; s++) begin
      if (peer_quarantine[s] > 0) begin
        peer_quarantine[s]--;
      end else if (peer_quarantine[s] == 0) begin
        peer_quarantine[s] = -1;
        source_clear(s);
        peer_view_up[s] = !peer_requesting[s];
        send_restart(s, RESTART_ACK);
        for (int f = 0; f < Flows; f++) begin
          if (voq_queued[s][f] > 0) send_status(s, f);
        end
      end
    end

    // grant entries reach the ingress
    for (int i = 0; i < grant_queue.size(); i++) begin
      if (grant_queue[i].due <= cycle) begin
        grant_msg_t g;
        int s;
        int f;
        g = grant_queue[i];
        grant_queue.delete(i);
        i--;
        s = g.src;
        f = g.flow;
        if (!peer_view_up[s]) continue;
        if (count_newer(g.granted, voq_recv[s][f])) begin
          voq_recv[s][f]  = g.granted;
          voq_close[s][f] = g.close;
        end
        if (balance(s, f) > Cap && balance(s, f) < (1 << (CountW - 1)))
          fail($sformatf("ingress balance %0d of flow %0d.%0d above the cap", balance(s, f), s, f));
        if (voq_queued[s][f] == 0 && balance(s, f) > 0 && balance(s, f) < (1 << (CountW - 1))) begin
          voq_returned[s][f] = (voq_returned[s][f] + balance(s, f)) & ((1 << CountW) - 1);
        end
        send_status(s, f);
      end
    end

    // each source sends at most one cell a cycle, round robin over its VOQs
    for (int s = 0; s < Sources; s++) begin
      if (!present[s] || !peer_view_up[s]) continue;
      for (int k = 0; k < Flows; k++) begin
        int f;
        int b;
        f = (send_pointer[s] + k) % Flows;
        b = balance(s, f);
        if (voq_queued[s][f] > 0 && b > 0 && b < (1 << (CountW - 1))) begin
          cell_msg_t c;
          voq_sent[s][f] = (voq_sent[s][f] + 1) & ((1 << CountW) - 1);
          voq_queued[s][f]--;
          c.size  = packet_sizes[s][f][0];
          c.index = voq_cell_index[s][f];
          voq_cell_index[s][f]++;
          if (voq_cell_index[s][f] == c.size) begin
            void'(packet_sizes[s][f].pop_front());
            voq_cell_index[s][f] = 0;
          end
          if (voq_endless[s][f] && voq_queued[s][f] < 16) add_cells(s, f, 16);
          c.due  = cycle + data_delay;
          c.src  = s;
          c.flow = f;
          cell_queue.push_back(c);

          // under a closing grant the VOQ stops at the cell that ends a
          // packet and returns the rest of its balance
          if (voq_close[s][f] && c.index == c.size - 1 && voq_queued[s][f] > 0) begin
            b = balance(s, f);
            if (b > 0 && b < (1 << (CountW - 1)))
              voq_returned[s][f] = (voq_returned[s][f] + b) & ((1 << CountW) - 1);
          end

          if (voq_queued[s][f] == 0) begin
            b = balance(s, f);
            if (b > 0) voq_returned[s][f] = (voq_returned[s][f] + b) & ((1 << CountW) - 1);
            send_status(s, f);
          end else if (balance(s, f) == 0) begin
            send_status(s, f);
          end
          send_pointer[s] = (f + 1) % Flows;
          break;
        end
      end
    end

    // the ingress refresh sweep over backlogged VOQs
    if (cycle % refresh == refresh / 2) begin
      for (int s = 0; s < Sources; s++) begin
        if (!present[s]) continue;
        for (int f = 0; f < Flows; f++) begin
          if (voq_queued[s][f] > 0) send_status(s, f);
        end
      end
    end

    // data cells arrive in order per source
    while (cell_queue.size() > 0 && cell_queue[0].due <= cycle) begin
      cell_msg_t c;
      c = cell_queue.pop_front();
      if (chance(cell_loss_ppm)) begin
        cell_lost(c.src, c.flow);
      end else begin
        cell_arrives(c.src, c.flow, c.size, c.index);
      end
    end

    // complete packets drain toward the line
    for (int p = 0; p < NumPorts; p++) begin
      drain_credit[p] += drain_millionths;
      while (drain_credit[p] >= 1000000 && port_complete[p] > 0) begin
        drain_credit[p] -= 1000000;
        port_complete[p]--;
        port_drained[p]++;
      end
      if (port_partial[p] > port_open_peak[p]) port_open_peak[p] = port_partial[p];
      if (port_complete[p] == 0 && drain_credit[p] > 1000000) drain_credit[p] = 1000000;
    end

    // status and restart messages due
    for (int i = 0; i < status_queue.size(); i++) begin
      if (status_queue[i].due <= cycle) begin
        status_pending.push_back(status_queue[i]);
        status_queue.delete(i);
        i--;
      end
    end
    for (int i = 0; i < restart_queue.size(); i++) begin
      if (restart_queue[i].due <= cycle) begin
        restart_pending.push_back(restart_queue[i]);
        restart_queue.delete(i);
        i--;
      end
    end
  endtask

  // ===========================================================================
  // Input drive and transfer sampling
  // ===========================================================================

  task automatic drive_inputs();
    status_valid = status_pending.size() > 0;
    if (status_valid) status = status_pending[0].value;
    restart_valid = restart_pending.size() > 0;
    if (restart_valid) restart = restart_pending[0].value;

    // retire events, one source a cycle
    retire_valid = 1'b0;
    retire = '0;
    for (int k = 0; k < Sources; k++) begin
      int s;
      s = (retire_pointer + k) % Sources;
      if (retire_backlog[s] > 0 && ($urandom % 4) != 0) begin
        int n;
        n = retire_backlog[s] > 1000 ? 1000 : retire_backlog[s];
        retire_valid = 1'b1;
        retire.src = card_t'(s);
        retire.count = 11'(n);
        retire_backlog[s] -= n;
        retired[s] += n;
        reservations[s] -= n;
        retire_pointer = (s + 1) % Sources;
        break;
      end
    end

    open_valid = open_queue.size() > 0;
    if (open_valid) open = open_queue.pop_front();

    occ_prev = occ;
    for (int p = 0; p < NumPorts; p++) begin
      occ.port_pages[p] = 13'(port_partial[p] + port_complete[p] + occ_bias / NumPorts);
    end
    occ.total_pages   = 13'(total_pages() + occ_bias - occ_bias % NumPorts);

    credit_cell_ready = ($urandom % 100) < ready_pct;
  endtask

  task automatic sample_transfers();
    x_status       = status_valid && status_ready;
    x_status_value = status;
    x_restart      = restart_valid && restart_ready;
    x_cell         = credit_cell_valid && credit_cell_ready;
    x_cell_value   = credit_cell;
    x_commit       = dut.u_flow.grant_commit;
    x_commit_src   = int'(dut.u_flow.d2_src);
    x_commit_flow  = int'(dut.u_flow.d2_port) * NumClasses + int'(dut.u_flow.d2_cls);
    x_commit_cells = int'(dut.u_flow.grant_cells);
    restart_events += int'(stat.restart);
    down_events += int'(stat.peer_down);
    if (peer.clear_valid) begin
      clear_pulses[int'(peer.clear_card)]++;
      last_clear_cycle[int'(peer.clear_card)] = cycle;
      if (int'(peer.clear_card) < Sources) egress_clear(int'(peer.clear_card));
    end

    // gates at the decision, against the model's own totals
    if (x_commit) begin
      int s;
      int f;
      int p;
      int port_out;
      int total_rsv;
      s = x_commit_src;
      f = x_commit_flow;
      p = f / NumClasses;
      if (s >= Sources || !present[s]) fail("grant to a card that takes no part");
      if (reservations[s] + x_commit_cells > Window)
        fail($sformatf(
             "source %0d window: %0d reserved plus %0d", s, reservations[s], x_commit_cells));
      port_out  = 0;
      total_rsv = 0;
      for (int k = 0; k < Sources; k++) begin
        total_rsv += reservations[k];
        for (int c = 0; c < NumClasses; c++) begin
          int g;
          g = flow_index(p, c);
          port_out += granted_cells[k][g] - cdiff(
              view_sent[k][g], 0
          ) - cdiff(
              view_returned[k][g], 0
          );
        end
      end
      if (int'(occ_prev.port_pages[p]) + port_out + x_commit_cells >= int'(regs.egq_port_limit))
        fail($sformatf(
             "port %0d gate: %0d pages, %0d outstanding, grant %0d",
             p,
             occ_prev.port_pages[p],
             port_out,
             x_commit_cells
             ));
      if (int'(occ_prev.total_pages) + total_rsv + x_commit_cells
          >= int'(regs.egq_global_limit) + int'(regs.egq_complete_reserve))
        fail("global gate and reserve exceeded");
      if (granted_cells[s][f] + x_commit_cells - cdiff(
              view_sent[s][f], 0
          ) - cdiff(
              view_returned[s][f], 0
          ) > Cap)
        fail("grant above the flow cap at the decision");

      // full grant, once the newest status has passed the decision stage
      if (cycle - status_cycle[s][f] > StatusSettle) begin
        int outstanding;
        int need;
        int full;
        outstanding = granted_cells[s][f] - cdiff(view_sent[s][f], 0) -
            cdiff(view_returned[s][f], 0);
        need = cdiff(view_demand[s][f], view_sent[s][f]) - outstanding;
        full = Cap - outstanding;
        if (need < full) full = need;
        if (x_commit_cells != full)
          fail($sformatf(
               "grant of %0d cells to flow %0d.%0d, min(8, need %0d, 8 - outstanding %0d) is %0d",
               x_commit_cells,
               s,
               f,
               need,
               outstanding,
               full
               ));
      end
    end
  endtask

  // ===========================================================================
  // Clocking of the bench
  // ===========================================================================

  // The models run from one process only, so the simulator builds their code
  // once; tests wait for it cycle by cycle.
  event cycle_done;
  bit   model_running;

  always @(negedge clk) begin
    if (model_running) begin
      cycle++;
      model_cycle();
      drive_inputs();
      #1;
      sample_transfers();
      ->cycle_done;
    end
  end

  task automatic run_cycles(int n);
    repeat (n) @(cycle_done);
  endtask

  // Everything in flight toward the DUT is dropped while it is in reset, so
  // no stream changes under a pending transfer once it is out.
  task automatic reset_dut(int cycles_low);
    rst_n = 1'b0;
    run_cycles(cycles_low);
    for (int s = 0; s < Sources; s++) begin
      peer_view_up[s] = 0;
      source_clear(s);
      egress_clear(s);
    end
    cell_queue.delete();
    grant_queue.delete();
    status_queue.delete();
    status_pending.delete();
    restart_queue.delete();
    restart_pending.delete();
    open_queue.delete();
    for (int p = 0; p < NumPorts; p++) begin
      port_partial[p]  = 0;
      port_complete[p] = 0;
    end
    @(negedge clk);
    #2;
    rst_n = 1'b1;
  endtask

  // Bring up every present source: the DUT asks after its hold-off and the
  // sources acknowledge.
  task automatic bring_up();
    int limit;
    for (int s = 0; s < Sources; s++) begin
      card_reachable[s] = present[s] != 0;
      peer_requesting[s] = 0;
      peer_view_up[s] = 0;
    end
    limit = 8192 + 4 * lifetime + 4 * refresh + 4000;
    for (int i = 0; i < limit; i++) begin
      int all_up;
      run_cycles(1);
      all_up = 1;
      for (int s = 0; s < Sources; s++) begin
        if (present[s] && !peer.up[s]) all_up = 0;
        if (!present[s] && peer.up[s]) fail("card that takes no part marked up");
      end
      if (all_up) begin
        $display("bring-up done at cycle %0d", cycle);
        for (int s = 0; s < Sources; s++) peer_view_up[s] = present[s];
        return;
      end
    end
    fail("peers not up after the hold-off and one refresh");
  endtask

  // A source does the answering side of a restart when the DUT asks, so the
  // ACK is sent by model_cycle(). Here the source only needs to be present.

  // ===========================================================================
  // Checks
  // ===========================================================================

  task automatic check_share(string what, int value, int expected);
    real ratio;
    if (expected == 0) fail($sformatf("%s: nothing expected", what));
    ratio = real'(value) / real'(expected);
    $display("%s: %0d cells, expected %0d (%.3f)", what, value, expected, ratio);
    if (ratio < 0.95 || ratio > 1.05) fail($sformatf("%s share off by more than 5%%", what));
  endtask

  // After settling, every open packet of the first sources has completed
  task automatic check_no_open_packet(int sources);
    for (int s = 0; s < sources; s++) begin
      for (int f = 0; f < Flows; f++) begin
        if (flow_open[s][f]) fail($sformatf("flow %0d.%0d left with an open packet", s, f));
      end
    end
  endtask

  task automatic settle_check(int budget);
    int done;
    for (int i = 0; i < budget; i++) begin
      run_cycles(1);
      done = 1;
      for (int s = 0; s < Sources && done; s++) begin
        if (!present[s]) continue;
        for (int f = 0; f < Flows; f++) begin
          if (voq_queued[s][f] != 0 || balance(
                  s, f
              ) != 0 || granted_cells[s][f] - cdiff(
                  view_sent[s][f], 0
              ) - cdiff(
                  view_returned[s][f], 0
              ) != 0) begin
            done = 0;
            break;
          end
        end
      end
      if (done && cell_queue.size() == 0 && grant_queue.size() == 0 && status_queue.size() == 0) begin
        $display("settled %0d cycles after the last loss", i);
        // the DUT must hold no coverage either, once expiry has counted
        // every lost cell
        run_cycles(64);
        for (int k = 0; k < cover_wait && dut.u_totals.port_cover_q != '0; k++) run_cycles(1);
        for (int p = 0; p < NumPorts; p++) begin
          if (dut.u_totals.port_cover_q[p] != 0)
            fail($sformatf("port %0d still holds coverage", p));
          if (dut.u_pick.active_q[p] != 0)
            fail($sformatf("port %0d still has %0d active flows", p, dut.u_pick.active_q[p]));
        end
        return;
      end
    end
    for (int s = 0; s < Sources; s++) begin
      for (int f = 0; f < Flows; f++) begin
        if (present[s] && (voq_queued[s][f] != 0 || balance(s, f) != 0))
          $display(
              "flow %0d.%0d queued %0d balance %0d recv %0d granted %0d",
              s,
              f,
              voq_queued[s][f],
              balance(
                  s, f
              ),
              voq_recv[s][f],
              view_granted[s][f]
          );
      end
    end
    fail("lost control entries not repaired in time");
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  // Seven sources backlogged on port 2, class 0
  task automatic test_fair();
    int total;
    for (int s = 0; s < 7; s++) present[s] = 1;
    bring_up();
    for (int s = 0; s < 7; s++) begin
      voq_endless[s][flow_index(2, 0)] = 1;
      enqueue(s, flow_index(2, 0), 32);
    end
    run_cycles(2000);
    for (int s = 0; s < Sources; s++) source_cells[s] = 0;
    port_cells[2] = 0;
    run_cycles(40000);
    total = 0;
    for (int s = 0; s < 7; s++) total += source_cells[s];
    for (int s = 0; s < 7; s++) check_share($sformatf("source %0d", s), source_cells[s], total / 7);
    check_rate(2, 40000);
  endtask

  task automatic check_rate(int p, int cycles);
    real bytes;
    real limit;
    bytes = real'(port_cells[p]) * CellPayload;
    limit = (real'(regs.port_rate[p]) / 65536.0) * (1.0 + real'(regs.credit_margin) / 64.0) * cycles;
    $display("port %0d: %.0f bytes granted, rate allows %.0f", p, bytes, limit);
    if (bytes > limit + 2.0 * GrantCells * CellPayload) fail("port granted above its rate");
    if (bytes < 0.97 * limit) fail("backlogged port granted below its rate");
  endtask

  // Seven sources backlogged on port 2, class 0, with 20-cell packets, and
  // the port draining exactly its rate. The margin must not pile up pages:
  // the port's pages and coverage stay near the backlog target of the
  // specification, 24 x (active flows + 3), and the port keeps its rate.
  task automatic test_backlog();
    int target;
    int bound;
    int peak;
    int capacity;
    int window;
    for (int s = 0; s < 7; s++) present[s] = 1;
    drain_millionths = 200000;
    bring_up();
    for (int s = 0; s < 7; s++) begin
      voq_endless[s][flow_index(2, 0)] = 1;
      voq_packet_cells[s][flow_index(2, 0)] = 20;
      enqueue(s, flow_index(2, 0), 40);
    end
    run_cycles(20000);
    target = 3 * GrantCells * (7 + 3);
    bound = target + 4 * GrantCells;
    peak = 0;
    window = 60000;
    port_drained[2] = 0;
    repeat (window) begin
      int held;
      @(cycle_done);
      held = int'(occ.port_pages[2]);
      for (int s = 0; s < 7; s++) held += reservations[s];
      if (held > peak) peak = held;
    end
    capacity = int'(longint'(window) * drain_millionths / 1000000);
    $display("port 2 pages and coverage at most %0d against a target of %0d, drained %0d of %0d cells",
             peak, target, port_drained[2], capacity);
    if (peak > bound) fail("port pages and coverage far above the backlog target");
    if (port_drained[2] < capacity * 99 / 100) fail("port drained below 99 % of its rate");
  endtask

  // Seven sources backlogged on four classes of port 2, every cell carrying
  // 17 of its 30 words, and the port draining freely below its backlog
  // target. A cell costs the bytes it carries, so the record bytes granted
  // must reach the bucket's gain of PORT_RATE x (1 + CREDIT_MARGIN / 64).
  task automatic test_part_fill();
    int  window;
    real gain;
    real bytes;
    for (int s = 0; s < 7; s++) present[s] = 1;
    cell_words = 17;
    bring_up();
    for (int s = 0; s < 7; s++) begin
      for (int c = 0; c < 4; c++) begin
        voq_endless[s][flow_index(2, c)] = 1;
        enqueue(s, flow_index(2, c), 32);
      end
    end
    run_cycles(4000);
    port_cells[2] = 0;
    window = 40000;
    run_cycles(window);
    bytes = real'(port_cells[2]) * cell_words * 8;
    gain = (real'(regs.port_rate[2]) / 65536.0) * (1.0 + real'(regs.credit_margin) / 64.0) * window;
    $display("port 2: %0d cells of %0d words granted, %.0f record bytes against a gain of %.0f",
             port_cells[2], cell_words, bytes, gain);
    if (bytes < 0.97 * gain) fail("record bytes granted below the bucket's gain");
    if (bytes > gain + 2.0 * GrantCells * CellPayload) fail("record bytes granted above the bucket's gain");
  endtask

  // Seven sources backlogged on port 2, class 0, with records of one packet
  // size packed into cells of cell_words words, and the port held at its
  // backlog target by pages of other traffic. The grant rate must stay below
  // the line's rate in cells for that size and match the bucket's gain at or
  // above the target, PORT_RATE x (1 - CREDIT_MARGIN / 64) x 27/32.
  task automatic test_above_target();
    int      packet;
    int      record;
    int      line;
    int      margin;
    int      rate;
    int      window;
    int      target;
    int      below;
    longint  low_gain;
    longint  held_gain;
    real     cell_line_bytes;
    real     line_cells;
    real     gain_bytes;
    real     bytes;
    if (!$value$plusargs("packet=%d", packet)) packet = 64;
    if (!$value$plusargs("margin=%d", margin)) margin = int'(regs.credit_margin);
    if (!$value$plusargs("rate=%d", rate)) rate = int'(regs.port_rate[2]);
    if (!$value$plusargs("words=%d", cell_words)) cell_words = 30;
    if (!$value$plusargs("window=%d", window)) window = 100000;
    record = (packet + 7) / 8 * 8 + 8;
    line   = packet + 20;
    regs.credit_margin = 6'(margin);
    regs.port_rate[2]  = 24'(rate);

    // the port's pages alone reach the target of its seven flows
    target   = 3 * GrantCells * (7 + 3);
    occ_bias = NumPorts * target;
    for (int s = 0; s < 7; s++) present[s] = 1;
    bring_up();
    for (int s = 0; s < 7; s++) begin
      voq_endless[s][flow_index(2, 0)] = 1;
      enqueue(s, flow_index(2, 0), 32);
    end
    run_cycles(6000);

    port_cells[2] = 0;
    below = 0;
    repeat (window) begin
      @(cycle_done);
      if (!dut.u_totals.backlog_high[2]) below++;
    end
    if (below != 0) fail($sformatf("port 2 below its backlog target for %0d cycles", below));

    // line's rate in cells, and the gain at or above the target in register units
    cell_line_bytes = real'(cell_words) * 8.0 * real'(line) / real'(record);
    line_cells = real'(rate) / 65536.0 / cell_line_bytes * window;
    low_gain   = longint'(rate) - (longint'(rate) * margin >> 6);
    held_gain  = low_gain - (low_gain >> 3) - (low_gain >> 5);
    gain_bytes = real'(held_gain) / 65536.0 * window;
    bytes      = real'(port_cells[2]) * cell_words * 8;
    $display("port 2: %0d cells granted, line takes %.0f cells of %0d-byte packets",
             port_cells[2], line_cells, packet);
    $display("port 2: %.0f record bytes granted against a gain of %.0f", bytes, gain_bytes);
    if (real'(port_cells[2]) >= line_cells)
      fail("port at its backlog target granted at or above the line's rate");
    if (bytes > gain_bytes + 2.0 * GrantCells * CellPayload)
      fail("record bytes granted above the bucket's gain at the target");
    if (bytes < 0.97 * gain_bytes) fail("record bytes granted below the bucket's gain at the target");
  endtask

  // Strict priority for classes 7 and 6, deficit round robin below
  task automatic test_priority();
    int quantum[6] = '{8, 16, 24, 8, 32, 8};
    int total;
    int qsum;
    for (int s = 0; s < 7; s++) present[s] = 1;
    for (int c = 0; c < 6; c++) regs.class_quantum[c] = 16'(quantum[c]);
    regs.active_flow_limit = 11'd64;
    bring_up();
    for (int s = 0; s < 7; s++) begin
      for (int c = 0; c < NumClasses; c++) begin
        voq_endless[s][flow_index(0, c)] = 1;
        enqueue(s, flow_index(0, c), 32);
      end
    end
    run_cycles(2000);
    for (int c = 0; c < NumClasses; c++) class_cells[0][c] = 0;
    port_cells[0] = 0;
    run_cycles(10000);
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += class_cells[0][c];
    $display("class 7 took %0d of %0d cells", class_cells[0][7], total);
    if (class_cells[0][7] < total * 95 / 100) fail("class 7 not served first");
    check_rate(0, 10000);

    // class 7 stops
    for (int s = 0; s < 7; s++) voq_endless[s][flow_index(0, 7)] = 0;
    run_cycles(3000);
    for (int c = 0; c < NumClasses; c++) class_cells[0][c] = 0;
    run_cycles(10000);
    total = 0;
    for (int c = 0; c < NumClasses; c++) total += class_cells[0][c];
    $display("class 6 took %0d of %0d cells", class_cells[0][6], total);
    if (class_cells[0][6] < total * 95 / 100) fail("class 6 not served ahead of 0 to 5");

    // class 6 stops, deficit round robin over 0 to 5
    for (int s = 0; s < 7; s++) voq_endless[s][flow_index(0, 6)] = 0;
    run_cycles(3000);
    for (int c = 0; c < NumClasses; c++) class_cells[0][c] = 0;
    run_cycles(40000);
    total = 0;
    qsum  = 0;
    for (int c = 0; c < 6; c++) begin
      total += class_cells[0][c];
      qsum += quantum[c];
    end
    for (int c = 0; c < 6; c++)
      check_share($sformatf("class %0d", c), class_cells[0][c], total * quantum[c] / qsum);
  endtask

  // Many flows with open jumbo packets of 39 cells must all complete
  task automatic test_jumbo();
    int packets;
    for (int s = 0; s < 7; s++) present[s] = 1;
    drain_millionths = 600000;
    // the reduced buffer holds only two open jumbo packets per port and class
    if (CFG.egq_pages < 4096) regs.active_flow_limit = 11'd2;
    bring_up();
    packets = 0;
    for (int s = 0; s < 7; s++) begin
      for (int p = 0; p < 2; p++) begin
        for (int c = 0; c < NumClasses; c++) begin
          int f;
          f = flow_index(p, c);
          voq_packet_cells[s][f] = 39;
          enqueue(s, f, 39 * 3);
          packets += 3;
        end
      end
    end
    for (int p = 0; p < NumPorts; p++) regs.port_rate[p] = 24'(200 << 16);
    settle_check(400000);
    check_no_open_packet(7);
    $display("%0d jumbo packets completed", packets);
  endtask

  // Packets of 1 to 39 cells from seven sources to every class of port 0,
  // over a credit loop of about 600 cycles. Complete packets drain at the
  // port's rate, which the port must keep up.
  task automatic test_mixed();
    int window;
    int capacity;
    int packets;
    for (int s = 0; s < 7; s++) present[s] = 1;
    data_delay    = 300;
    control_delay = 200;
    bring_up();
    regs.port_rate[0] = 24'(12 << 16);
    drain_millionths = 50000;
    packets = 0;
    for (int s = 0; s < 7; s++) begin
      for (int c = 0; c < NumClasses; c++) begin
        int f;
        f = flow_index(0, c);
        for (int k = 0; k < 12; k++) begin
          int size;
          size = 1 + int'($urandom % 39);
          packet_sizes[s][f].push_back(size);
          voq_queued[s][f] += size;
          voq_demand_total[s][f] += size;
          packets++;
        end
        send_status(s, f);
      end
    end
    run_cycles(40000);
    window = 100000;
    port_drained[0] = 0;
    port_open_peak[0] = 0;
    run_cycles(window);
    capacity = int'(longint'(window) * drain_millionths / 1000000);
    $display("port 0 drained %0d cells of %0d (%.2f%%), open pages at most %0d", port_drained[0],
             capacity, 100.0 * real'(port_drained[0]) / real'(capacity), port_open_peak[0]);
    if (port_drained[0] < capacity * 99 / 100) fail("port drained below 99 % of its rate");
    regs.port_rate[0] = 24'(200 << 16);
    drain_millionths = 1000000;
    settle_check(400000);
    check_no_open_packet(7);
    $display("%0d packets completed", packets);
  endtask

  // Packets of 1 to 20 cells to random flows of the first sources
  task automatic random_enqueues(int sources, int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (($urandom % 40) == 0) begin
        int s;
        int f;
        s = $urandom % sources;
        f = $urandom % Flows;
        enqueue(s, f, 1 + $urandom % 20);
      end
      run_cycles(1);
    end
  endtask

  // Data cells lost unnamed: expiry must release their coverage within
  // 2E + 2T of the last status, with E three lifetimes
  task automatic test_expiry();
    for (int s = 0; s < 4; s++) present[s] = 1;
    bring_up();
    cell_loss_ppm = 20000;
    random_enqueues(4, 20000);
    cell_loss_ppm = 0;
    $display("%0d data cells lost", cells_lost);
    if (cells_lost == 0) fail("no data cell lost");
    cover_wait = 6 * lifetime + 2 * refresh + 500;
    settle_check(refresh + 3000);
  endtask

  // Random traffic with lost, duplicated and reordered control entries
  task automatic test_loss();
    for (int s = 0; s < 6; s++) present[s] = 1;
    bring_up();
    loss_ppm = 50000;
    dup_ppm  = 20000;
    random_enqueues(6, 30000);
    // stop losing, then everything must settle within one refresh sweep
    loss_ppm = 0;
    dup_ppm  = 0;
    settle_check(refresh + 3000);
  endtask

  // Restart handshake: request, quarantine, clear, ack, repeats, both sides
  task automatic test_restart();
    int start;
    int acks;
    for (int s = 0; s < 4; s++) present[s] = 1;
    bring_up();
    for (int s = 0; s < 4; s++) begin
      voq_endless[s][flow_index(1, 3)] = 1;
      enqueue(s, flow_index(1, 3), 32);
    end
    run_cycles(3000);

    // source 2 restarts: it forgets everything and asks
    peer_requesting[2] = 1;
    peer_view_up[2] = 0;
    source_clear(2);
    start = cycle;
    acks = ack_cells[2];
    clear_pulses[2] = 0;
    send_restart(2, RESTART_REQUEST);
    while (peer.up[2] && cycle < start + control_delay + 50) run_cycles(1);
    if (peer.up[2]) fail("source 2 still up after its restart request");
    while (ack_cells[2] == acks && cycle < start + 4 * lifetime + 2000) begin
      run_cycles(1);
      if (x_commit && x_commit_src == 2) fail("grant to a source in quarantine");
    end
    if (ack_cells[2] == acks) fail("no acknowledgement to the restart request");
    if (clear_pulses[2] != 1) fail("source 2 state not cleared exactly once");
    if (last_clear_cycle[2] - start < lifetime) fail("clear before one cell lifetime");
    run_cycles(20);
    if (!peer.up[2]) fail("source 2 not up after the handshake");

    // a repeated request inside the grace window is acknowledged, not cleared
    acks = ack_cells[2];
    send_restart(2, RESTART_REQUEST);
    run_cycles(control_delay + 400);
    if (ack_cells[2] != acks + 1) fail("repeated request not acknowledged");
    if (clear_pulses[2] != 1) fail("repeated request cleared the state again");
    if (!peer.up[2]) fail("repeated request took source 2 down");
    run_cycles(3000);
    if (source_cells[2] == 0) fail("source 2 got no credit after its restart");

    // both sides restart at once: the DUT resets and source 1 asks as well
    reset_dut(5);
    clear_pulses[1] = 0;
    peer_requesting[1] = 1;
    send_restart(1, RESTART_REQUEST);
    start = cycle;
    while (!(peer.up[1] && peer.up[0]) && cycle < start + 8192 + 6 * lifetime + 4 * refresh + 4000) begin
      run_cycles(1);
    end
    if (!peer.up[1] || !peer.up[0]) fail("handshake after a reset on both sides did not finish");
    if (clear_pulses[1] == 0) fail("request during the restart not answered with a clear");
    for (int s = 0; s < 4; s++) peer_view_up[s] = 1;
    run_cycles(4000);
    if (source_cells[1] == 0) fail("no credit after both sides restarted");
  endtask

  // A card that becomes unreachable is cleared, and asked to restart later
  task automatic test_removed();
    int start;
    int requests;
    for (int s = 0; s < 4; s++) present[s] = 1;
    bring_up();
    for (int s = 0; s < 4; s++) begin
      voq_endless[s][flow_index(4, 1)] = 1;
      enqueue(s, flow_index(4, 1), 32);
    end
    run_cycles(3000);
    card_reachable[3] = 1'b0;
    peer_view_up[3] = 0;
    clear_pulses[3] = 0;
    start = cycle;
    while (peer.up[3] && cycle < start + 3 * lifetime + 1000) run_cycles(1);
    if (peer.up[3]) fail("unreachable card still up");
    if (cycle - start < lifetime) fail("unreachable card taken down before one lifetime");
    while (clear_pulses[3] == 0 && cycle < start + 6 * lifetime + 2 * refresh + 1000) run_cycles(1);
    if (clear_pulses[3] == 0) fail("unreachable card not cleared");
    if (dut.u_totals.reserve_q[3] != 0) fail("reservation of a removed card kept");
    requests = request_cells[3];
    run_cycles(3 * refresh);
    if (request_cells[3] != requests) fail("restart requested from an unreachable card");
    card_reachable[3] = 1'b1;
    while (request_cells[3] == requests && cycle < start + 10 * refresh) run_cycles(1);
    if (request_cells[3] == requests) fail("no restart request once the card is back");
    while (!peer.up[3] && cycle < start + 12 * refresh + 4 * lifetime) run_cycles(1);
    if (!peer.up[3]) fail("card not up again after its restart");
  endtask

  // Random traffic with backpressure, losses and a reset in mid-traffic
  task automatic test_random();
    for (int s = 0; s < 8; s++) present[s] = 1;
    bring_up();
    loss_ppm = 20000;
    dup_ppm  = 10000;
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < 15000; i++) begin
        if (($urandom % 12) == 0) begin
          int s;
          int f;
          s = $urandom % 8;
          f = $urandom % Flows;
          voq_packet_cells[s][f] = 1 + $urandom % 8;
          enqueue(s, f, voq_packet_cells[s][f] * (1 + $urandom % 3));
        end
        occ_bias = (i / 3000) % 2 == 1 ? int'(regs.egq_global_limit) - 200 : 0;
        run_cycles(1);
      end
      if (phase == 0) begin
        // reset in mid-traffic: every source answers the new handshake
        reset_dut(3 + $urandom % 10);
        bring_up();
      end
    end
    loss_ppm = 0;
    dup_ppm  = 0;
    occ_bias = 0;
    settle_check(refresh + 20000);
  endtask

  // Restart codes against CREDIT_RESTARTS. Acknowledgements while the DUT
  // is not requesting are ignored and never counted. Every request counts,
  // one ignored in quarantine included.
  task automatic test_restart_count();
    int earlier;
    int acks;
    int start;
    for (int s = 0; s < 4; s++) present[s] = 1;
    bring_up();
    run_cycles(200);

    // two to five acknowledgements from source 1, which is up
    earlier = restart_events;
    acks = 2 + int'($urandom % 4);
    for (int i = 0; i < acks; i++) begin
      send_restart(1, RESTART_ACK);
      run_cycles(50);
    end
    run_cycles(control_delay + 50);
    $display("%0d acknowledgements while not requesting: %0d restart events", acks,
             restart_events - earlier);
    if (restart_events != earlier) fail("acknowledgement counted as a restart request");
    if (!peer.up[1]) fail("acknowledgement took source 1 down");

    // a request, a repeat during the quarantine and one in the window
    peer_requesting[2] = 1;
    peer_view_up[2] = 0;
    source_clear(2);
    start = cycle;
    earlier = restart_events;
    send_restart(2, RESTART_REQUEST);
    run_cycles(control_delay + 50);
    if (restart_events != earlier + 1) fail("restart request not counted once");
    send_restart(2, RESTART_REQUEST);
    run_cycles(control_delay + 50);
    if (peer.up[2]) fail("source 2 up during its quarantine");
    if (restart_events != earlier + 2) fail("request ignored in quarantine not counted");
    acks = ack_cells[2];
    while (ack_cells[2] == acks && cycle < start + 4 * lifetime + 2000) run_cycles(1);
    if (ack_cells[2] == acks) fail("no acknowledgement to the restart request");
    run_cycles(20);
    send_restart(2, RESTART_REQUEST);
    run_cycles(control_delay + 400);
    $display("3 restart requests: %0d restart events since reset", restart_events);
    if (restart_events != 3) fail("restart events other than the three requests");
  endtask

  // Six cards unreachable on every plane at once are taken down one lifetime
  // later, in one visit of the restart controller, and each is counted
  task automatic test_peer_down();
    int start;
    int earlier;
    int down_at[6];
    for (int s = 0; s < 6; s++) present[s] = 1;
    bring_up();
    for (int s = 0; s < 6; s++) begin
      voq_endless[s][flow_index(5, 2)] = 1;
      enqueue(s, flow_index(5, 2), 32);
    end
    run_cycles(2000);
    earlier = down_events;
    start  = cycle;
    for (int s = 0; s < 6; s++) begin
      card_reachable[s] = 1'b0;
      peer_view_up[s] = 0;
      down_at[s] = -1;
    end
    while (cycle < start + 3 * lifetime + 1000) begin
      int all_down;
      run_cycles(1);
      all_down = 1;
      for (int s = 0; s < 6; s++) begin
        if (!peer.up[s] && down_at[s] < 0) down_at[s] = cycle;
        if (peer.up[s]) all_down = 0;
      end
      if (all_down) break;
    end
    run_cycles(20);
    for (int s = 0; s < 6; s++) begin
      if (down_at[s] < 0) fail($sformatf("unreachable card %0d still up", s));
      if (down_at[s] - start < lifetime) fail($sformatf("card %0d taken down early", s));
    end
    $display("6 cards taken down from cycle %0d to %0d: %0d peer down events", down_at[0],
             down_at[5], down_events - earlier);
    if (down_events - earlier != 6) fail("cards taken down not counted one by one");
  endtask

  // Light flows of classes 7 and 6 from every source, one 1-cell packet
  // every period cycles each, beside a backlogged class 0 flow from every
  // source, all to one port at the reset PORT_RATE that drains at that rate.
  // Class 0 gets the rest of the port, and once the light flows stop, every
  // cell they offered is granted within eight of their periods. A positive
  // delay replaces the control and data delays of the bench.
  task automatic test_light(int sources, int period, int limit, int delay);
    int port;
    int light_flows;
    int window;
    int capacity;
    int light_cells;
    int light_offered;
    int light_granted;
    port = 3;
    light_flows = 2 * sources;
    if (delay > 0) begin
      control_delay = delay;
      data_delay = delay;
    end
    for (int s = 0; s < sources; s++) present[s] = 1;
    regs.active_flow_limit = 11'(limit);
    regs.port_rate[port] = 24'(ResetPortRate);
    drain_millionths = int'(longint'(ResetPortRate) * 1000000 / (65536 * CellPayload));
    bring_up();
    for (int s = 0; s < sources; s++) begin
      voq_endless[s][flow_index(port, 0)] = 1;
      enqueue(s, flow_index(port, 0), 32);
    end
    window = 20000;
    for (int i = 0; i < 5000 + window; i++) begin
      if (i == 5000) begin
        for (int c = 0; c < NumClasses; c++) class_cells[port][c] = 0;
        port_drained[port] = 0;
      end
      for (int k = 0; k < light_flows; k++) begin
        if ((i + k * period / light_flows) % period == 0) begin
          enqueue(k / 2, flow_index(port, 7 - k % 2), 1);
        end
      end
      run_cycles(1);
    end
    light_cells = class_cells[port][7] + class_cells[port][6];
    capacity = int'(longint'(window) * drain_millionths / 1000000);
    $display("limit %0d: class 7 and 6 granted %0d cells, class 0 %0d, in %0d cycles", limit,
             light_cells, class_cells[port][0], window);
    $display("port %0d drained %0d cells of %0d (%.2f%%)", port, port_drained[port], capacity,
             100.0 * real'(port_drained[port]) / real'(capacity));
    if (class_cells[port][0] == 0) fail("class 0 locked out of the port");
    if (class_cells[port][0] + light_cells < capacity * 99 / 100)
      fail("port granted below 99 % of its rate");
    if (port_drained[port] < capacity * 99 / 100) fail("port drained below 99 % of its rate");

    // the light flows stop and must be served out
    for (int i = 0; i < 8 * period; i++) begin
      light_offered = 0;
      light_granted = 0;
      for (int s = 0; s < sources; s++) begin
        for (int c = 6; c < NumClasses; c++) begin
          light_offered += voq_demand_total[s][flow_index(port, c)];
          light_granted += granted_cells[s][flow_index(port, c)];
        end
      end
      if (light_granted == light_offered) break;
      run_cycles(1);
    end
    $display("class 7 and 6 offered %0d cells, %0d granted within 8 periods of the last",
             light_offered, light_granted);
    if (light_granted != light_offered) fail("class 7 and 6 not granted what they offered");
  endtask

  // Seven sources with four-cell batches on every flow of every port, each
  // batch queued as soon as the last one has gone. Each grant brings about
  // two statuses and four reassembly steps, so the flow pipeline carries
  // nearly one operation a cycle while every port still has flows waiting
  // with known demand. Every port must be granted its token rate.
  task automatic test_busy_pipeline();
    int batch;
    int rate;
    int window;
    batch = 4;
    rate  = 1050000;
    void'($value$plusargs("rate=%d", rate));
    for (int s = 0; s < 7; s++) present[s] = 1;
    regs.active_flow_limit = 11'd64;
    for (int p = 0; p < NumPorts; p++) regs.port_rate[p] = 24'(rate);
    bring_up();
    window = 40000;
    for (int i = 0; i < 4000 + window; i++) begin
      if (i == 4000) begin
        for (int p = 0; p < NumPorts; p++) port_cells[p] = 0;
      end
      for (int s = 0; s < 7; s++) begin
        for (int f = 0; f < Flows; f++) begin
          if (voq_queued[s][f] == 0) enqueue(s, f, batch);
        end
      end
      run_cycles(1);
    end
    for (int p = 0; p < NumPorts; p++) check_rate(p, window);
  endtask

  // Whole packets for the two holders of a port
  task automatic top_up(int port, int cls, int packet);
    for (int s = 0; s < 2; s++) begin
      if (voq_queued[s][flow_index(port, cls)] < packet) enqueue(s, flow_index(port, cls), packet);
    end
  endtask

  // Strict flows shut out behind other classes at ACTIVE_FLOW_LIMIT 2. Two
  // backlogged flows of one class with 39-cell packets hold both places of a
  // port, then a flow of a higher class needs credit. One holder must give
  // way, and the newcomer is granted within the bound below. Data cells take
  // longer than control entries and the ports run at one cell a cycle, so
  // each grant to a holder is decided before its last cells land and the
  // holders never leave on their own.
  task automatic test_strict_shut_out();
    int holder_class[3] = '{0, 6, 0};
    int arrival_class[3] = '{7, 7, 6};
    int only;
    int packet;
    real rate;
    int loop;
    int closes;
    int bound;
    packet = 39;
    data_delay = 200;
    for (int s = 0; s < 3; s++) present[s] = 1;
    regs.active_flow_limit = 11'd2;
    for (int p = 0; p < 3; p++) regs.port_rate[p] = 24'(CellPayload << 16);
    bring_up();

    // Bound on the wait, counted from the enqueue that sends the newcomer's
    // status: the status on its way, a holder's ACTIVE_QUANTUM at the port's
    // rate, one closing grant for each 8 cells left of its open packet, the
    // last cells and the status that returns its balance, and the tokens of
    // the newcomer's grant. A closing grant takes one credit loop (grant out,
    // up to three VOQs of the source sending, status back) and the tokens of
    // two grants, because the other holder takes its turns.
    rate = real'(regs.port_rate[0]) / 65536.0 * (1.0 - real'(regs.credit_margin) / 64.0)
         / real'(CellPayload);
    loop = 2 * (control_delay + 32) + 3 * Cap + 32;
    closes = (packet - 1 + Cap - 1) / Cap;
    bound = (control_delay + 32 + StatusSettle)
          + int'(real'(regs.active_quantum) / rate)
          + closes * (loop + int'(2.0 * real'(Cap) / rate))
          + data_delay + (control_delay + 32)
          + int'(real'(Cap) / rate) + 64;

    // +case=k runs case k alone
    if (!$value$plusargs("case=%d", only)) only = -1;

    for (int k = 0; k < 3; k++) begin
      int port;
      int holders;
      int newcomer;
      int start;
      int wait_cycles;
      if (only >= 0 && k != only) continue;
      port = k;
      holders = flow_index(port, holder_class[k]);
      newcomer = flow_index(port, arrival_class[k]);

      // both places taken, and kept for the last 3,000 cycles
      for (int s = 0; s < 2; s++) voq_packet_cells[s][holders] = packet;
      for (int i = 0; i < 5000; i++) begin
        top_up(port, holder_class[k], packet);
        run_cycles(1);
        if (i >= 2000 && dut.u_pick.active_q[port] != 2)
          fail($sformatf("port %0d has %0d active flows, not 2", port, dut.u_pick.active_q[port]));
      end
      for (int s = 0; s < 2; s++) begin
        if (granted_cells[s][holders] < int'(regs.active_quantum))
          fail($sformatf("class %0d flow of source %0d below its quantum", holder_class[k], s));
      end

      // the newcomer
      voq_endless[2][newcomer] = 1;
      start = cycle;
      enqueue(2, newcomer, 16);
      while (granted_cells[2][newcomer] == 0 && cycle - start <= 4 * bound) begin
        top_up(port, holder_class[k], packet);
        run_cycles(1);
      end
      wait_cycles = cycle - start;
      $display("port %0d: class %0d behind two class %0d flows, %0d cells granted after %0d cycles, bound %0d",
               port, arrival_class[k], holder_class[k], granted_cells[2][newcomer], wait_cycles,
               bound);
      if (granted_cells[2][newcomer] == 0)
        fail($sformatf("class %0d flow never granted behind class %0d", arrival_class[k],
                       holder_class[k]));
      if (wait_cycles > bound)
        fail($sformatf("class %0d flow waited %0d cycles behind class %0d, bound %0d",
                       arrival_class[k], wait_cycles, holder_class[k], bound));

      // the newcomer stops, and the holders drain during the next case
      voq_endless[2][newcomer] = 0;
    end
  endtask

  // ===========================================================================
  // Mutant checks
  // ===========================================================================

  // A source asking to restart is cleared no sooner than one cell lifetime
  // after its request, once, and acknowledged
  // A status that is a protocol error, built from the source's last status:
  // a demand more than a full VOQ ahead of its sent, or a sent past the
  // cells granted to the flow
  task automatic send_bad_status(int s, int f, int far_demand);
    status_msg_t m;
    m.value.card     = card_t'(s);
    m.value.port     = port_t'(f / NumClasses);
    m.value.cls      = class_t'(f % NumClasses);
    m.value.demand   = count_t'(last_status[s][f][0]);
    m.value.sent     = count_t'(last_status[s][f][1]);
    m.value.returned = count_t'(last_status[s][f][2]);
    if (far_demand) begin
      m.value.demand = count_t'(last_status[s][f][1] + 65537 + $urandom % 101);
    end else begin
      m.value.sent = count_t'(granted_cells[s][f] + 200 + $urandom % 21);
    end
    m.due = cycle + lossy_delay();
    m.bad = 1;
    status_queue.push_back(m);
    bad_sent++;
  endtask

  // One flow of packets of 64 to 3,000 bytes, each followed by a status that
  // is a protocol error, then the source's true statuses. The egress must
  // drop every bad status and grant the flow until its queue is empty.
  task automatic test_bad_status();
    string kind;
    int s;
    int f;
    int far_demand;
    if (!$value$plusargs("bad=%s", kind)) kind = "both";
    s = 0;
    f = flow_index(5, 2);
    present[s] = 1;
    bring_up();
    far_demand = $urandom % 2;
    for (int n = 0; n < 40; n++) begin
      int bytes;
      int gap;
      int lag;
      bytes = 64 + $urandom % 2937;
      gap = 300 + $urandom % 701;
      lag = 100 + $urandom % 301;
      voq_packet_cells[s][f] = (bytes + CellPayload - 1) / CellPayload;
      enqueue(s, f, voq_packet_cells[s][f]);
      run_cycles(lag);
      case (kind)
        "demand": far_demand = 1;
        "sent":   far_demand = 0;
        default:  far_demand = !far_demand;
      endcase
      send_bad_status(s, f, far_demand);
      if (gap > lag) run_cycles(gap - lag);
    end
    settle_check(20000);
    if (granted_cells[s][f] - cdiff(view_returned[s][f], 0) != voq_demand_total[s][f])
      fail($sformatf(
           "flow %0d.%0d kept %0d of %0d cells granted",
           s,
           f,
           granted_cells[s][f] - cdiff(view_returned[s][f], 0),
           voq_demand_total[s][f]
           ));
    $display("%0d bad statuses sent, %0d taken", bad_sent, bad_taken);
    if (bad_taken != bad_sent) fail("bad statuses not all taken");
  endtask

  task automatic check_quarantine(int s);
    int start;
    int acks;
    peer_requesting[s] = 1;
    peer_view_up[s] = 0;
    source_clear(s);
    start = cycle;
    acks = ack_cells[s];
    clear_pulses[s] = 0;
    send_restart(s, RESTART_REQUEST);
    while (ack_cells[s] == acks && cycle < start + 4 * lifetime + 2000) run_cycles(1);
    if (ack_cells[s] == acks) fail($sformatf("quarantine: source %0d never acknowledged", s));
    if (clear_pulses[s] != 1) fail($sformatf("quarantine: source %0d not cleared exactly once", s));
    if (last_clear_cycle[s] - start < lifetime)
      fail($sformatf(
           "quarantine: source %0d cleared %0d cycles after its request, lifetime %0d",
           s,
           last_clear_cycle[s] - start,
           lifetime
           ));
    $display("quarantine: source %0d cleared %0d cycles after its request", s,
             last_clear_cycle[s] - start);
  endtask

  // ===========================================================================
  // Egress buffer budget
  // ===========================================================================

  // A port has at most ACTIVE_FLOW_LIMIT open packets, each holding at most
  // 40 pages
  for (genvar p = 0; p < NumPorts; p++) begin : g_budget
    a_open_pages :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_partial[p] <= 40 * int'(regs.active_flow_limit))
    else fail($sformatf("port %0d holds %0d pages of open packets", p, port_partial[p]));
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fair";
    void'($urandom(seed));
    process::self().srandom(seed);
    errors              = 0;
    cycle               = 0;
    commits             = 0;
    restart_events      = 0;
    down_events         = 0;
    lifetime            = 300;
    cell_loss_ppm       = 0;
    cover_wait          = 64;
    cells_lost          = 0;
    refresh             = 1500;
    control_delay       = 40;
    data_delay          = 60;
    loss_ppm            = 0;
    dup_ppm             = 0;
    ready_pct           = 80;
    drain_millionths = 1000000;
    cell_words          = 30;
    for (int s = 0; s < Sources; s++) begin
      ack_cells[s] = 0;
      request_cells[s] = 0;
      clear_pulses[s] = 0;
      last_clear_cycle[s] = 0;
    end
    clear_model();
    card_reachable = '0;
    occ = '0;
    default_regs();
    status_valid = 1'b0;
    restart_valid = 1'b0;
    retire_valid = 1'b0;
    open_valid = 1'b0;
    status = '0;
    restart = '0;
    retire = '0;
    open = '0;
    credit_cell_ready = 1'b0;
    x_status = 0;
    x_restart = 0;
    x_cell = 0;
    x_commit = 0;
    model_running = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    model_running = 1'b1;
    $display("test %s seed %0d", test_name, seed);
    case (test_name)
      "fair":     test_fair();
      "backlog":  test_backlog();
      "part_fill": test_part_fill();
      "above_target": test_above_target();
      "priority": test_priority();
      "jumbo":    test_jumbo();
      "mixed":    test_mixed();
      "loss":     test_loss();
      "restart":  test_restart();
      "removed":  test_removed();
      "expiry":   test_expiry();
      "restart_count": test_restart_count();
      "peer_down": test_peer_down();
      "light":    test_light(4, 600, 2, 0);
      "light_many": test_light(6, 900, int'(ResetActiveLimit), 300);
      "strict_shut_out": test_strict_shut_out();
      "bad_status": test_bad_status();
      "busy_pipeline": test_busy_pipeline();
      "random": begin
        test_random();
        check_quarantine(2);
      end
      default:    fail({"unknown test ", test_name});
    endcase
    $display("%0d grants committed, %0d cycles", commits, cycle);
    if (errors == 0) begin
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
    end
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 1500000);
    $display("FAIL: watchdog");
    $fatal(1, "watchdog");
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(status_valid)
    `FL_DIGEST(status)
    `FL_DIGEST(restart_valid)
    `FL_DIGEST(restart)
    `FL_DIGEST(retire_valid)
    `FL_DIGEST(retire)
    `FL_DIGEST(open_valid)
    `FL_DIGEST(open)
    `FL_DIGEST(occ)
    `FL_DIGEST(card_reachable)
    `FL_DIGEST(credit_cell_ready)
  end

endmodule
