// =============================================================================
// tb_fl_spray.sv  Unit testbench of the fabric transmit unit
// =============================================================================

module tb_fl_spray;

  import fl_pkg::*;
  import fl_tb_cell_pkg::*;

  localparam int Cards = FL_CFG.cards;
  localparam int MaxCycles = 400_000;
  localparam int ReadyPercent = 69;
  localparam card_t OwnCard = 7'd33;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  fl_regs_t                             regs;
  fl_peer_t                             peer;
  logic           [         7:0]        link_up;
  logic                                 dcell_valid;
  logic                                 dcell_ready;
  fl_dcell_t                            dcell;
  logic                                 status_cell_valid;
  logic                                 status_cell_ready;
  fl_ctrl_cell_t                        status_cell;
  logic                                 credit_cell_valid;
  logic                                 credit_cell_ready;
  fl_ctrl_cell_t                        credit_cell;
  logic           [         7:0]        link_fc;
  logic                                 reach_valid;
  fl_reach_t                            reach;
  logic           [MaxCards-1:0]        dst_reachable;
  logic           [         7:0]        link_tx_valid;
  logic           [         7:0]        link_tx_ready;
  logic           [         7:0][255:0] link_tx_data;
  fl_spray_stat_t                       stat;

  fl_spray dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .card_id          (OwnCard),
      .regs             (regs),
      .peer             (peer),
      .link_up          (link_up),
      .dcell_valid      (dcell_valid),
      .dcell_ready      (dcell_ready),
      .dcell            (dcell),
      .status_cell_valid(status_cell_valid),
      .status_cell_ready(status_cell_ready),
      .status_cell      (status_cell),
      .credit_cell_valid(credit_cell_valid),
      .credit_cell_ready(credit_cell_ready),
      .credit_cell      (credit_cell),
      .link_fc          (link_fc),
      .reach_valid      (reach_valid),
      .reach            (reach),
      .dst_reachable    (dst_reachable),
      .link_tx_valid    (link_tx_valid),
      .link_tx_ready    (link_tx_ready),
      .link_tx_data     (link_tx_data),
      .stat             (stat)
  );

  // ===========================================================================
  // Knobs set by the test sequence
  // ===========================================================================

  int unsigned             seed;
  longint                  cycle;
  int                      data_percent;
  int                      ctrl_percent;
  int                      dst_low;
  int                      dst_high;
  bit          [      7:0] ready_hold_low;
  bit          [      7:0] ready_always;
  bit          [Cards-1:0] bench_map      [NumLinks];
  bit          [Cards-1:0] bench_up;
  int                      reach_refresh;
  bit                      reach_send_now;
  int                      reach_single;
  int                      alt_card;
  int                      alt_percent;

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    fl_hdr_t              hdr;
    bit [PayloadBits-1:0] payload;
  } expect_t;

  typedef struct packed {
    bit     valid;
    port_t  port;
    class_t cls;
    fcc_t   fcc;
  } prev_t;

  seq_t                    next_seq         [   Cards];
  prev_t                   prev             [   Cards];
  prev_t                   prev2            [   Cards];
  expect_t                 expect_data      [int];
  longint                  accepted_at      [int];
  expect_t                 expect_ctrl      [int];
  bit                      ctrl_may_drop    [int];
  bit                      partial_seen     [int];
  bit          [Cards-1:0] unreach_seen;
  int unsigned             ctrl_tag;
  int                      errors;
  longint                  offered_at;

  // counts since the last accounting
  int                      unreach_count;
  int                      data_stat_count;
  int                      ctrl_stat_count;
  int                      data_received;
  int                      ctrl_received;
  int                      down_events;
  int                      partial_count;
  int                      received_to      [   Cards];
  longint                  data_accepted;
  longint                  phase_accepted;

  // link activity
  longint                  beats_taken      [NumLinks];
  longint                  busy_beats       [NumLinks];
  longint                  ctrl_first_cycle;
  bit                      fc_window;
  longint                  fc_since;
  int                      fc_violations;
  longint                  last_reach       [NumLinks] [Cards];
  bit                      beat_held        [int];

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    errors++;
    $fatal(1, "FAIL: %s", reason);
  endfunction

  function automatic int data_key(int dst, int seq);
    return dst * (1 << SeqW) + seq;
  endfunction

  function automatic bit [PayloadBits-1:0] mask_words(bit [PayloadBits-1:0] payload, int words);
    for (int w = 0; w < PayloadWords; w++) begin
      if (w >= words) begin
        payload[w*WordBits+:WordBits] = '0;
      end
    end
    return payload;
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < Cards; c++) begin
      next_seq[c] = '0;
      prev[c]     = '0;
      prev2[c]    = '0;
    end
    expect_data.delete();
    expect_ctrl.delete();
    ctrl_may_drop.delete();
    partial_seen.delete();
  endfunction

  function automatic bit bench_reachable(int dst);
    for (int l = 0; l < NumLinks; l++) begin
      if (link_up[l] && regs.link_mask[l] && bench_map[l][dst]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Names of the data cells one and two back to the card
  function automatic fl_hdr_t with_names(fl_hdr_t hdr, int dst);
    hdr.prev_port   = prev[dst].port;
    hdr.prev_cls    = prev[dst].cls;
    hdr.prev_fcc    = prev[dst].fcc;
    hdr.prev_valid  = prev[dst].valid;
    hdr.prev2_port  = prev2[dst].port;
    hdr.prev2_cls   = prev2[dst].cls;
    hdr.prev2_valid = prev2[dst].valid;
    return hdr;
  endfunction

  function automatic void accept_data(fl_dcell_t item);
    expect_t e;
    int      dst;
    int      key;
    dst = item.voq.dst;
    data_accepted++;
    phase_accepted++;
    if (!peer.up[dst]) begin
      return;
    end
    e.hdr           = '0;
    e.hdr.ctype     = CELL_DATA;
    e.hdr.src       = OwnCard;
    e.hdr.dst       = item.voq.dst;
    e.hdr.seq       = next_seq[dst];
    e.hdr.port      = item.voq.port;
    e.hdr.cls       = item.voq.cls;
    e.hdr.fcc       = item.fcc;
    e.hdr.first_off = item.first_off;
    e.hdr.fill      = item.fill;
    e.hdr           = with_names(e.hdr, dst);
    e.hdr.void_cell = item.void_cell;
    e.payload       = mask_words(item.payload, item.fill);
    key             = data_key(dst, next_seq[dst]);
    if (expect_data.exists(key)) begin
      fail($sformatf("sequence %0d to card %0d reused while still expected", next_seq[dst], dst));
    end
    expect_data[key] = e;
    accepted_at[key] = cycle;
    next_seq[dst]    = next_seq[dst] + 1'b1;
    prev2[dst]       = prev[dst];
    prev[dst]        = '{1'b1, item.voq.port, item.voq.cls, item.fcc};
  endfunction

  function automatic void accept_ctrl(fl_ctrl_cell_t item);
    expect_t e;
    int      dst;
    int      tag;
    dst              = item.dst;
    tag              = int'(item.entries[0].a);
    e.hdr            = '0;
    e.hdr.ctype      = CELL_CTRL;
    e.hdr.src        = OwnCard;
    e.hdr.dst        = item.dst;
    e.hdr.seq        = next_seq[dst];
    e.hdr.fill       = item.count;
    e.hdr            = with_names(e.hdr, dst);
    e.hdr.restart    = item.restart;
    e.payload        = mask_words(PayloadBits'(item.entries), item.count);
    expect_ctrl[tag] = e;
    if (!bench_reachable(dst)) begin
      ctrl_may_drop[tag] = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Stimulus generators
  // ===========================================================================

  function automatic fl_dcell_t make_dcell();
    fl_dcell_t item;
    item.voq.dst   = card_t'($urandom_range(dst_high, dst_low));
    if (alt_percent > 0 && $urandom_range(99) < alt_percent) begin
      item.voq.dst = card_t'(alt_card);
    end
    item.voq.port  = port_t'($urandom());
    item.voq.cls   = class_t'($urandom());
    item.fcc       = fcc_t'($urandom());
    item.fill      = word_idx_t'($urandom_range(30, 1));
    item.first_off = ($urandom_range(3) == 0) ? NoRecord : word_idx_t'($urandom_range(29));
    item.void_cell = $urandom_range(31) == 0;
    for (int w = 0; w < PayloadWords; w++) begin
      item.payload[w*WordBits+:WordBits] = random_word();
    end
    return item;
  endfunction

  function automatic fl_ctrl_cell_t make_ctrl();
    fl_ctrl_cell_t item;
    item.dst     = card_t'($urandom_range(dst_high, dst_low));
    item.count   = word_idx_t'($urandom_range(30, 1));
    item.restart = restart_e'($urandom_range(2));
    for (int e = 0; e < CtrlEntries; e++) begin
      item.entries[e] = fl_entry_t'(random_word());
    end
    ctrl_tag++;
    item.entries[0].a = count_t'(ctrl_tag);
    return item;
  endfunction

  // ===========================================================================
  // Link receivers: cells found by header check, as a plane would
  // ===========================================================================

  beat_bits_t rx_beats      [NumLinks] [$];
  bit         resync_allowed[NumLinks];
  bit         link_up_q     [NumLinks];

  function automatic void take_cell(int l, cell_bits_t bits);
    fl_hdr_t                   hdr;
    bit      [PayloadBits-1:0] payload;
    hdr     = fl_hdr_t'(bits[HeaderBits-1:0]);
    payload = bits[HeaderBits+:PayloadBits];
    if (hdr.ctype == CELL_IDLE) begin
      fl_hdr_t rest;
      rest     = hdr;
      rest.hcs = '0;
      if (payload != '0 || rest != '0) begin
        fail($sformatf("idle cell on link %0d not zero", l));
      end
      return;
    end
    busy_beats[l] += BeatsPerCell;
    if (hdr.src != OwnCard || hdr.fc) begin
      fail($sformatf("bad header fields on link %0d: %p", l, hdr));
    end
    // a cell whose last beat the PCS held was started while the link reached its card
    if (!(bench_map[l][hdr.dst] || (last_reach[l][hdr.dst] + 64 > cycle) ||
          (hdr.ctype == CELL_DATA && beat_held.exists(data_key(hdr.dst, hdr.seq))))) begin
      fail($sformatf(
           "cell to card %0d on link %0d that does not reach it (last reached at %0d, map %0d, up %0d)",
           hdr.dst,
           l,
           last_reach[l][hdr.dst],
           dut.reach_map[l][hdr.dst],
           link_up[l]
           ));
    end
    if (fc_window && (cycle - fc_since > 64)) begin
      fc_violations++;
    end
    if (hdr.ctype == CELL_DATA) begin
      int      key;
      expect_t e;
      fl_hdr_t got;
      key = data_key(hdr.dst, hdr.seq);
      if (!expect_data.exists(key)) begin
        fail($sformatf("unexpected data cell to card %0d seq %0d on link %0d", hdr.dst, hdr.seq, l
             ));
      end
      e       = expect_data[key];
      got     = hdr;
      got.hcs = '0;
      if (got != e.hdr) begin
        fail($sformatf("data header mismatch seq %0d: got %p expected %p", hdr.seq, got, e.hdr));
      end
      if (payload != e.payload) begin
        fail($sformatf("data payload mismatch to card %0d seq %0d", hdr.dst, hdr.seq));
      end
      expect_data.delete(key);
      data_received++;
      if (int'(hdr.dst) < Cards) begin
        received_to[hdr.dst]++;
      end
    end else if (hdr.ctype == CELL_CTRL) begin
      int        tag;
      expect_t   e;
      fl_hdr_t   got;
      fl_entry_t first;
      first = fl_entry_t'(payload[WordBits-1:0]);
      tag   = int'(first.a);
      if (!expect_ctrl.exists(tag)) begin
        fail($sformatf("unexpected control cell tag %0d on link %0d", tag, l));
      end
      e       = expect_ctrl[tag];
      got     = hdr;
      got.hcs = '0;
      if (got != e.hdr) begin
        fail($sformatf("control header mismatch: got %p expected %p", got, e.hdr));
      end
      if (payload != e.payload) begin
        fail($sformatf("control payload mismatch tag %0d", tag));
      end
      if (ctrl_first_cycle < 0) begin
        ctrl_first_cycle = cycle;
      end
      expect_ctrl.delete(tag);
      ctrl_received++;
    end else begin
      fail($sformatf("reachability cell sent on link %0d", l));
    end
  endfunction

  function automatic void receive_beat(int l, beat_bits_t beat);
    rx_beats[l].push_back(beat);
    beats_taken[l]++;
    forever begin
      cell_bits_t bits;
      if (rx_beats[l].size() == 0) begin
        break;
      end
      if (!header_ok(rx_beats[l][0])) begin
        if (!resync_allowed[l]) begin
          fail($sformatf("link %0d lost cell alignment", l));
        end
        void'(rx_beats[l].pop_front());
        continue;
      end
      if (rx_beats[l].size() < BeatsPerCell) begin
        break;
      end
      for (int b = 0; b < BeatsPerCell; b++) begin
        bits[b*LinkBits+:LinkBits] = rx_beats[l][b];
      end
      if (cell_ok(bits)) begin
        for (int b = 0; b < BeatsPerCell; b++) begin
          void'(rx_beats[l].pop_front());
        end
        resync_allowed[l] = 1'b0;
        take_cell(l, bits);
      end else if (resync_allowed[l]) begin
        fl_hdr_t hdr;
        hdr = fl_hdr_t'(bits[HeaderBits-1:0]);
        if (hdr.ctype == CELL_DATA) begin
          partial_seen[data_key(hdr.dst, hdr.seq)] = 1'b1;
          partial_count++;
        end else if (hdr.ctype == CELL_CTRL) begin
          fl_entry_t first;
          first = fl_entry_t'(bits[HeaderBits+:WordBits]);
          partial_seen[-1-int'(first.a)] = 1'b1;
          partial_count++;
        end
        void'(rx_beats[l].pop_front());
      end else begin
        fail($sformatf("cell with a bad CRC-32 on link %0d", l));
      end
    end
  endfunction

  // ===========================================================================
  // Per-cycle driver and monitor
  // ===========================================================================

  int reach_link_next;
  int reach_timer;

  // Flops take their reset value at the first edge in reset, since the
  // simulation starts with reset already low
  int reset_edges;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      if (reset_edges > 0 && (link_tx_valid != '0 || dcell_ready || status_cell_ready || credit_cell_ready)) begin
        fail("transfer offered during reset");
      end
    end else begin
      // control ahead of data
      if (dcell_ready && (status_cell_valid || credit_cell_valid)) begin
        fail("data cell taken while a control cell was offered");
      end

      // accepted cells, at most one a cycle
      if (dcell_valid && dcell_ready) begin
        accept_data(dcell);
      end
      if (status_cell_valid && status_cell_ready) begin
        accept_ctrl(status_cell);
      end
      if (credit_cell_valid && credit_cell_ready) begin
        accept_ctrl(credit_cell);
      end

      // new offers, held until taken
      if (!dcell_valid || dcell_ready) begin
        dcell_valid <= $urandom_range(99) < data_percent;
        dcell       <= make_dcell();
        offered_at  <= cycle + 1;
      end
      if (!status_cell_valid || status_cell_ready) begin
        status_cell_valid <= $urandom_range(999) < ctrl_percent;
        status_cell       <= make_ctrl();
      end
      if (!credit_cell_valid || credit_cell_ready) begin
        credit_cell_valid <= $urandom_range(999) < ctrl_percent;
        credit_cell       <= make_ctrl();
      end

      // links
      for (int l = 0; l < NumLinks; l++) begin
        if (link_tx_valid[l] && link_tx_ready[l]) begin
          receive_beat(l, link_tx_data[l]);
        end
        if (link_up_q[l] && !link_up[l]) begin
          resync_allowed[l] = 1'b1;
          down_events++;
        end
        link_up_q[l] = link_up[l];
        for (int c = 0; c < Cards; c++) begin
          if (bench_map[l][c] && link_up[l]) begin
            last_reach[l][c] = cycle;
          end
        end
      end

      for (int c = dst_low; c <= dst_high; c++) begin
        if (!bench_reachable(c)) begin
          unreach_seen[c] = 1'b1;
        end
      end

      // events
      unreach_count += int'(stat.unreachable_drop);
      data_stat_count += int'(stat.data_cell);
      ctrl_stat_count += int'(stat.ctrl_cell);

      // reachability updates, one link a cycle
      reach_valid <= 1'b0;
      if (reach_link_next < NumLinks) begin
        reach_valid     <= 1'b1;
        reach.link      <= LinkIdxW'(reach_link_next);
        reach.cards     <= MaxCards'(bench_map[reach_link_next]);
        reach_link_next <= reach_link_next + 1;
      end
      if (reach_single >= 0) begin
        reach_valid  <= 1'b1;
        reach.link   <= LinkIdxW'(reach_single);
        reach.cards  <= MaxCards'(bench_map[reach_single]);
        reach_single <= -1;
      end
      if (reach_send_now || (reach_refresh > 0 && reach_timer >= reach_refresh)) begin
        reach_timer <= 0;
        reach_send_now <= 1'b0;
        reach_link_next <= 0;
      end else begin
        reach_timer <= reach_timer + 1;
      end
    end

    for (int l = 0; l < NumLinks; l++) begin
      link_tx_ready[l] <= !ready_hold_low[l] &&
          (ready_always[l] || ($urandom_range(99) < ReadyPercent));
    end
    if (cycle > MaxCycles) begin
      fail("watchdog expired");
    end
  end

  // ===========================================================================
  // Test sequence helpers
  // ===========================================================================

  // Inputs change at the falling edge, clear of the flops' sampling
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // Up to 2,000 cycles for a cell to the card to wait in the place stage
  task automatic wait_place(int card, string what);
    for (int tries = 0; tries < 2000; tries++) begin
      @(negedge clk);
      if (dut.place_valid_q && int'(dut.place_cell_q.hdr.dst) == card) return;
    end
    fail(what);
  endtask

  task automatic stop_offers();
    data_percent = 0;
    ctrl_percent = 0;
    wait (!dcell_valid && !status_cell_valid && !credit_cell_valid);
    wait_cycles(8);
  endtask

  task automatic send_reach();
    reach_send_now = 1'b1;
    wait_cycles(NumLinks + 4);
  endtask

  // The map of one link alone, with no refresh of the others
  task automatic send_reach_link(int l);
    reach_single = l;
    wait_cycles(2);
  endtask

  task automatic reach_all();
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '1;
    end
    send_reach();
  endtask

  // Drain, then every cell accepted must have arrived, unless it was counted
  // as unreachable or was the cell on the wire of a link that went down.
  task automatic account(string name);
    int missing_unexplained;
    int partial_used;
    ready_hold_low = '0;
    link_fc = '0;
    stop_offers();
    wait_cycles(600);
    missing_unexplained = 0;
    partial_used = 0;
    foreach (expect_data[key]) begin
      if (partial_seen.exists(key)) begin
        partial_used++;
      end else begin
        missing_unexplained++;
      end
    end
    foreach (expect_ctrl[tag]) begin
      if (partial_seen.exists(-1 - tag)) begin
        partial_used++;
      end else if (!ctrl_may_drop.exists(tag) && !unreach_seen[expect_ctrl[tag].hdr.dst]) begin
        fail($sformatf("%s: control cell tag %0d never sent", name, tag));
      end
    end
    if (missing_unexplained != unreach_count) begin
      fail($sformatf(
           "%s: %0d data cells missing, %0d counted unreachable",
           name,
           missing_unexplained,
           unreach_count
           ));
    end
    if (partial_count > down_events) begin
      fail($sformatf(
           "%s: %0d cells lost on the wire for %0d link downs", name, partial_count, down_events));
    end
    if (data_stat_count < data_received) begin
      fail($sformatf(
           "%s: data cell events %0d below cells seen %0d", name, data_stat_count, data_received));
    end
    if (ctrl_stat_count < ctrl_received) begin
      fail($sformatf(
           "%s: control cell events %0d below cells seen %0d", name, ctrl_stat_count, ctrl_received
           ));
    end
    $display("%-22s data %6d ctrl %5d unreachable %4d partial %0d downs %0d", name, data_received,
             ctrl_received, unreach_count, partial_count, down_events);
    expect_data.delete();
    expect_ctrl.delete();
    ctrl_may_drop.delete();
    partial_seen.delete();
    unreach_seen    = '0;
    unreach_count   = 0;
    data_stat_count = 0;
    ctrl_stat_count = 0;
    data_received   = 0;
    ctrl_received   = 0;
    down_events     = 0;
    partial_count   = 0;
  endtask

  task automatic do_reset(int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    data_percent = 0;
    ctrl_percent = 0;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '0;
    end
    for (int l = 0; l < NumLinks; l++) begin
      rx_beats[l].delete();
      resync_allowed[l] = 1'b1;
    end
    dcell_valid       = 1'b0;
    status_cell_valid = 1'b0;
    credit_cell_valid = 1'b0;
    reach_valid       = 1'b0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ===========================================================================
  // Removed card
  // ===========================================================================

  localparam int Removed = 4;
  localparam int Kept = 5;
  localparam int HeldLink = 2;

  // A data cell to a card that stays reachable leaves within this many
  // cycles of being taken. Ahead of it wait at most the cells of the input,
  // lookup and place stages and of one link queue, each about 12 cycles on
  // a link whose PCS is ready on 69 % of beats.
  localparam int KeptBound = 256;

  function automatic int pending_cells(int dst);
    int count = 0;
    foreach (expect_data[key]) begin
      if (int'(expect_data[key].hdr.dst) == dst) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic longint oldest_pending(int dst);
    longint oldest = 0;
    foreach (expect_data[key]) begin
      if (int'(expect_data[key].hdr.dst) == dst && cycle - accepted_at[key] > oldest) begin
        oldest = cycle - accepted_at[key];
      end
    end
    return oldest;
  endfunction

  // Cells the block must never send once their card is down
  function automatic int forget_cells(int dst);
    int keys[$];
    foreach (expect_data[key]) begin
      if (int'(expect_data[key].hdr.dst) == dst) begin
        keys.push_back(key);
      end
    end
    foreach (keys[k]) begin
      expect_data.delete(keys[k]);
    end
    return keys.size();
  endfunction

  task automatic clear_card(int dst);
    @(negedge clk);
    peer.clear_valid = 1'b1;
    peer.clear_card  = card_t'(dst);
    next_seq[dst]    = '0;
    prev[dst]        = '0;
    prev2[dst]       = '0;
    @(negedge clk);
    peer.clear_valid = 1'b0;
  endtask

  // A cell that only link 4 can carry waits for room there while the heads
  // of link 4 must be placed again. The kept card's cells must keep leaving.
  task automatic full_link_given_back();
    longint released_at;
    reach_refresh = 0;
    ctrl_percent  = 0;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '0;
    end
    bench_map[4][Kept]    = 1'b1;
    bench_map[4][Removed] = 1'b1;
    bench_map[6][Removed] = 1'b1;
    bench_map[7][Removed] = 1'b1;
    send_reach();
    ready_hold_low = 8'hD0;
    dst_low        = Removed;
    dst_high       = Removed;
    data_percent   = 100;
    wait_cycles(200);

    // Link 7 drains the cells waiting for it until a cell to the kept card
    // waits for link 4 in the place stage
    dst_low           = Kept;
    dst_high          = Kept;
    ready_hold_low[7] = 1'b0;
    wait_place(Kept, "no cell to the kept card waiting for link 4");

    // The heads of link 6 go back behind that cell
    bench_map[6][Removed] = 1'b0;
    bench_map[7][Removed] = 1'b0;
    send_reach();
    wait_cycles(100);

    // Link 4 keeps the kept card only, so its heads must go back too, and
    // link 0 takes over the removed card
    bench_map[4][Removed] = 1'b0;
    bench_map[0][Removed] = 1'b1;
    send_reach();
    ready_hold_low = '0;
    released_at    = cycle;
    data_percent   = 50;
    for (int step = 0; step < 20; step++) begin
      longint kept_wait;
      wait_cycles(50);
      if (dcell_valid && cycle - offered_at > KeptBound && cycle - released_at > KeptBound) begin
        fail($sformatf("data cell offered %0d cycles ago not taken", cycle - offered_at));
      end
      kept_wait = oldest_pending(Kept);
      if (cycle - released_at > KeptBound && kept_wait > KeptBound) begin
        fail($sformatf("cell to the kept card waiting for %0d cycles", kept_wait));
      end
    end
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '1;
    end
    send_reach();
    account("full link given back");
  endtask

  task automatic removed_card();
    longint removed_at;
    int     forgotten;
    reach_refresh = 0;
    ctrl_percent  = 0;

    // Links 4, 6 and 7 reach the card to be removed, every link the kept
    // card. The PCS of those three links takes nothing, so their queues
    // fill with cells to the removed card and the cells behind wait.
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l]       = '0;
      bench_map[l][Kept] = 1'b1;
    end
    bench_map[4][Removed] = 1'b1;
    bench_map[6][Removed] = 1'b1;
    bench_map[7][Removed] = 1'b1;
    send_reach();
    ready_hold_low = 8'hD0;
    dst_low        = Removed;
    dst_high       = Removed;
    data_percent   = 100;
    wait_cycles(200);

    // Links 6 and 7 lose the card first: their cells go back to be placed
    // again and find link 4, full, as the only link left.
    bench_map[6][Removed] = 1'b0;
    bench_map[7][Removed] = 1'b0;
    send_reach();
    wait_cycles(100);

    // Then every plane loses it while the kept card's traffic starts
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l][Removed] = 1'b0;
    end
    dst_low      = Kept;
    dst_high     = Kept;
    data_percent = 50;
    send_reach();
    ready_hold_low = '0;
    removed_at     = cycle;
    for (int step = 0; step < 40; step++) begin
      longint kept_wait;
      int     removed_left;
      wait_cycles(50);
      if (dcell_valid && cycle - offered_at > KeptBound && cycle - removed_at > KeptBound) begin
        fail($sformatf("data cell offered %0d cycles ago not taken", cycle - offered_at));
      end
      kept_wait = oldest_pending(Kept);
      if (kept_wait > KeptBound) begin
        fail($sformatf("cell to the kept card waiting for %0d cycles", kept_wait));
      end
      removed_left = pending_cells(Removed);
      if (cycle - removed_at > KeptBound && removed_left != unreach_count) begin
        fail($sformatf(
             "%0d cells to the removed card pending, %0d counted unreachable",
             removed_left,
             unreach_count
             ));
      end
    end
    if (unreach_count == 0) begin
      fail("no cell to the unreachable card counted");
    end

    // The card is taken down and cleared while unreachable, then returns.
    // Every cell of the old session was discarded and counted above, so
    // any of them leaving now is unexpected.
    peer.up[Removed] = 1'b0;
    forgotten        = forget_cells(Removed);
    unreach_count -= forgotten;
    wait_cycles(100);
    clear_card(Removed);
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l][Removed] = 1'b1;
    end
    send_reach();
    peer.up[Removed] = 1'b1;
    dst_low          = Removed;
    dst_high         = Kept;
    wait_cycles(500);
    account("removed card");

    // Cells held in a link queue when their card goes down while still
    // reachable must not leave in the old session either.
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '1;
    end
    bench_map[HeldLink][Removed] = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      if (l != HeldLink) begin
        bench_map[l][Removed] = 1'b0;
      end
    end
    send_reach();
    ready_hold_low[HeldLink] = 1'b1;
    dst_low                  = Removed;
    dst_high                 = Removed;
    data_percent             = 100;
    wait_cycles(100);
    data_percent = 0;
    wait_cycles(20);
    if (pending_cells(Removed) == 0) begin
      fail("no cell held for the card behind the stopped link");
    end
    peer.up[Removed] = 1'b0;
    void'(forget_cells(Removed));
    wait_cycles(20);
    ready_hold_low = '0;
    wait_cycles(200);
    clear_card(Removed);
    peer.up[Removed] = 1'b1;
    dst_low          = Removed;
    dst_high         = Kept;
    data_percent     = 50;
    wait_cycles(500);
    account("down while held");
  endtask

  // ===========================================================================
  // Place stage behind full links whose heads go back
  // ===========================================================================

  localparam int WideCard = 4;
  localparam int NarrowCard = 5;

  logic [NumLinks-1:0] beat_zero;

  for (genvar l = 0; l < NumLinks; l++) begin : g_probe
    assign beat_zero[l] = dut.g_link[l].u_link.beat_q == '0;
  end

  // The PCS stops while the last beat of a cell waits, so the cells queued
  // behind it have not started and can still be taken back. The cell of
  // that beat leaves only once the PCS takes beats again.
  task automatic hold_between_cells(int l);
    for (int tries = 0; tries < 2000; tries++) begin
      @(negedge clk);
      if (beat_zero[l] && !link_tx_ready[l]) begin
        ready_hold_low[l] = 1'b1;
        if (rx_beats[l].size() > 0) begin
          fl_hdr_t hdr;
          hdr = fl_hdr_t'(rx_beats[l][0][HeaderBits-1:0]);
          if (hdr.ctype == CELL_DATA) begin
            beat_held[data_key(hdr.dst, hdr.seq)] = 1'b1;
          end
        end
        return;
      end
    end
    fail($sformatf("link %0d never waited between cells", l));
  endtask

  function automatic longint oldest_not_held(int dst);
    longint oldest = 0;
    foreach (expect_data[key]) begin
      if (int'(expect_data[key].hdr.dst) == dst && !beat_held.exists(key) &&
          cycle - accepted_at[key] > oldest) begin
        oldest = cycle - accepted_at[key];
      end
    end
    return oldest;
  endfunction

  task automatic wait_respray(int l);
    for (int tries = 0; tries < 2000; tries++) begin
      @(negedge clk);
      if (dut.respray_pop[l]) begin
        return;
      end
    end
    fail($sformatf("head of link %0d never taken back", l));
  endtask

  // Planes 0 and 1 reach the narrow card, planes 0, 1, 2 and 7 the wide
  // card. A cell to the narrow card waits for links 0 and 1, both full of
  // cells to the wide card, while the heads of link 2 and of one of the two
  // go back behind it. That link then falls or is masked in the cycle its
  // head is taken, and the other one loses the wide card, so its heads must
  // go back as well before the waiting cell finds room.
  task automatic place_stall();
    int     fall_link;
    int     full_link;
    bit     by_mask;
    bit     hold_fc;
    bit     release_two;
    longint released_at;
    reach_refresh = 0;
    ctrl_percent  = 0;
    fall_link     = $urandom_range(1);
    full_link     = 1 - fall_link;
    by_mask       = 1'($urandom_range(1));
    hold_fc       = 1'($urandom_range(1));
    release_two   = 1'($urandom_range(1));
    beat_held.delete();
    $display("place stall: link %0d %s, link %0d full, link 7 flow control %0d, link 2 freed %0d",
             fall_link, by_mask ? "masked" : "down", full_link, hold_fc, release_two);

    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '0;
    end
    bench_map[0][NarrowCard] = 1'b1;
    bench_map[1][NarrowCard] = 1'b1;
    bench_map[0][WideCard]   = 1'b1;
    bench_map[1][WideCard]   = 1'b1;
    bench_map[2][WideCard]   = 1'b1;
    bench_map[7][WideCard]   = 1'b1;
    send_reach();
    dst_low      = WideCard;
    dst_high     = WideCard;
    data_percent = 100;
    wait_cycles(100);

    // Links 0 to 2 fill with cells to the wide card
    hold_between_cells(0);
    hold_between_cells(1);
    hold_between_cells(2);
    for (int tries = 0; tries < 2000; tries++) begin
      @(negedge clk);
      if (dut.backlog[0] == 2 && dut.backlog[1] == 2 && dut.backlog[2] == 2) begin
        break;
      end
    end
    if (!(dut.backlog[0] == 2 && dut.backlog[1] == 2 && dut.backlog[2] == 2)) begin
      fail("links 0 to 2 did not fill");
    end

    // A cell to the narrow card comes to the place stage and waits
    alt_card    = NarrowCard;
    alt_percent = 30;
    wait_place(NarrowCard, "no cell to the narrow card waiting for links 0 and 1");
    link_fc[7] = hold_fc;
    wait_cycles($urandom_range(30, 1));

    // Plane 2 loses the wide card
    bench_map[2][WideCard] = 1'b0;
    send_reach_link(2);
    wait_respray(2);
    wait_cycles($urandom_range(40, 5));

    // The link losing the wide card goes away as its head is taken back
    bench_map[fall_link][WideCard] = 1'b0;
    send_reach_link(fall_link);
    wait_respray(fall_link);
    if (by_mask) begin
      regs.link_mask[fall_link] = 1'b0;
    end else begin
      link_up[fall_link]   = 1'b0;
      bench_map[fall_link] = '0;
    end
    wait_cycles($urandom_range(40, 10));

    // The other link loses the wide card, then its PCS takes beats again
    bench_map[full_link][WideCard] = 1'b0;
    send_reach_link(full_link);
    wait_cycles($urandom_range(40, 10));
    ready_hold_low[full_link] = 1'b0;
    ready_hold_low[2]         = !release_two;
    link_fc[7]                = 1'b0;
    released_at = cycle;
    data_percent = 50;
    for (int c = 0; c < Cards; c++) begin
      received_to[c] = 0;
    end

    // Cells to both cards keep leaving, the wide card's on link 7 alone
    for (int step = 0; step < 40; step++) begin
      wait_cycles(50);
      if (dcell_valid && cycle - offered_at > KeptBound && cycle - released_at > KeptBound) begin
        fail($sformatf("data cell offered %0d cycles ago not taken", cycle - offered_at));
      end
      if (cycle - released_at > KeptBound) begin
        longint narrow_wait;
        longint wide_wait;
        narrow_wait = oldest_not_held(NarrowCard);
        wide_wait   = oldest_not_held(WideCard);
        if (narrow_wait > KeptBound || wide_wait > KeptBound) begin
          fail($sformatf("cells waiting for %0d cycles to the narrow card, %0d to the wide card",
                         narrow_wait, wide_wait));
        end
      end
    end
    if (received_to[NarrowCard] == 0 || received_to[WideCard] == 0) begin
      fail($sformatf("%0d cells left to the narrow card and %0d to the wide card",
                     received_to[NarrowCard], received_to[WideCard]));
    end

    alt_percent    = 0;
    link_up        = '1;
    regs.link_mask = '1;
    ready_hold_low = '0;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '1;
    end
    send_reach();
    account("place stall");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    string test_case;
    if (!$value$plusargs("test=%s", test_case)) begin
      test_case = "";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    process::self().srandom(seed);
    if (fl_tb_check_selftest() == 0) begin
      fail("reference checks fail their known answers");
    end

    cycle             = 0;
    errors            = 0;
    ctrl_tag          = 0;
    ctrl_first_cycle  = -1;
    regs              = '0;
    regs.link_mask    = '1;
    regs.reach_aging  = 20'd8192;
    peer              = '0;
    peer.up           = '1;
    link_up           = '1;
    link_fc           = '0;
    data_percent      = 0;
    ctrl_percent      = 0;
    dst_low           = 0;
    dst_high          = 15;
    ready_hold_low    = '0;
    ready_always      = '0;
    reach_refresh     = 2000;
    reach_send_now    = 1'b0;
    reach_single      = -1;
    alt_card          = 0;
    alt_percent       = 0;
    reach_link_next   = NumLinks;
    reach_timer       = 0;
    dcell_valid       = 1'b0;
    status_cell_valid = 1'b0;
    credit_cell_valid = 1'b0;
    reach_valid       = 1'b0;
    reach             = '0;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l]      = '0;
      link_up_q[l]      = 1'b1;
      resync_allowed[l] = 1'b0;
      beats_taken[l]    = 0;
      busy_beats[l]     = 0;
      for (int c = 0; c < Cards; c++) begin
        last_reach[l][c] = -1000;
      end
    end
    bench_up = '1;
    model_reset();
    do_reset(5);

    // first cycle after reset: an offer must wait for ready, never be lost
    @(negedge clk);
    reach_all();

    if (test_case == "place_stall") begin
      place_stall();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end else if (test_case == "removed_card") begin
      full_link_given_back();
      removed_card();
      fl_tb_digest_pkg::digest_report();
      $display("PASS");
      $finish;
    end else if (test_case != "") begin
      fail($sformatf("unknown test %s", test_case));
    end

    // ---------------------------------------------------------------------
    // Basic traffic with control cells
    // ---------------------------------------------------------------------
    data_percent = 60;
    ctrl_percent = 50;
    wait_cycles(3000);
    account("basic");

    // ---------------------------------------------------------------------
    // Control cells ahead of data: links held, both kinds offered
    // ---------------------------------------------------------------------
    ready_hold_low = '1;
    data_percent   = 100;
    ctrl_percent   = 0;
    wait_cycles(200);
    ctrl_percent = 1000;
    wait_cycles(100);
    ready_hold_low = '0;
    wait_cycles(400);
    account("control first");

    // ---------------------------------------------------------------------
    // Flow control on every link at once
    // ---------------------------------------------------------------------
    data_percent = 80;
    ctrl_percent = 100;
    wait_cycles(500);
    link_fc   = '1;
    fc_since  = cycle;
    fc_window = 1'b1;
    wait_cycles(1500);
    if (fc_violations != 0) begin
      fail($sformatf("%0d cells started under flow control", fc_violations));
    end
    fc_window = 1'b0;
    link_fc   = '0;
    wait_cycles(500);
    account("flow control");

    // ---------------------------------------------------------------------
    // Unreachable destination: discarded after taking a sequence number
    // ---------------------------------------------------------------------
    dst_low  = 9;
    dst_high = 9;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l][9] = 1'b0;
    end
    send_reach();
    wait_cycles(4);
    if (dst_reachable[9] || !dst_reachable[8]) begin
      fail("dst_reachable does not follow the maps");
    end
    data_percent = 30;
    ctrl_percent = 0;
    wait_cycles(300);
    stop_offers();
    wait_cycles(50);
    if (unreach_count == 0) begin
      fail("no unreachable discard counted");
    end
    bench_map[5][9] = 1'b1;
    send_reach();
    data_percent = 30;
    wait_cycles(300);
    account("unreachable");
    dst_low = 0;
    dst_high = 15;

    // ---------------------------------------------------------------------
    // Reachability aging
    // ---------------------------------------------------------------------
    regs.reach_aging = 20'd400;
    reach_refresh = 0;
    reach_all();
    data_percent = 40;
    wait_cycles(200);
    stop_offers();
    wait_cycles(300);
    if (dst_reachable != '0) begin
      fail("reachability did not age out");
    end
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '0;
    end
    data_percent = 20;
    wait_cycles(200);
    account("aging");
    regs.reach_aging = 20'd8192;
    reach_refresh = 2000;
    reach_all();

    // ---------------------------------------------------------------------
    // Link down with cells queued on it
    // ---------------------------------------------------------------------
    data_percent = 100;
    ctrl_percent = 50;
    wait_cycles(300);
    ready_hold_low = 8'h08;
    wait_cycles(100);
    link_up[3]   = 1'b0;
    bench_map[3] = '0;
    stop_offers();
    wait_cycles(300);
    // the PCS of the dead link takes nothing, so only its partly sent cell
    // may still be missing
    if (expect_data.size() + expect_ctrl.size() > 1) begin
      fail($sformatf(
           "%0d cells of the dead link not sprayed again", expect_data.size() + expect_ctrl.size()
           ));
    end
    ready_hold_low = '0;
    data_percent   = 100;
    ctrl_percent   = 50;
    wait_cycles(600);
    link_up[3]   = 1'b1;
    bench_map[3] = '1;
    send_reach();
    wait_cycles(300);
    link_up[6]   = 1'b0;
    bench_map[6] = '0;
    wait_cycles(300);
    link_up[6] = 1'b1;
    reach_all();
    account("link down");

    // ---------------------------------------------------------------------
    // Link down while a data cell's first beat waits for the PCS: no beat
    // of it was taken, so it is placed again with its number
    // ---------------------------------------------------------------------
    begin : b_first_beat_held
      int held_key;
      int held_seq;
      held_key = -1;
      held_seq = -1;
      data_percent = 100;
      ctrl_percent = 0;
      for (int tries = 0; tries < 20000 && held_key < 0; tries++) begin
        @(negedge clk);
        if (dut.g_link[2].u_link.beat_q == 3'd1 && dut.g_link[2].u_link.real_q &&
            !link_tx_ready[2] && dut.g_link[2].u_link.head_cell.hdr.ctype == CELL_DATA) begin
          ready_hold_low[2] = 1'b1;
          held_seq = int'(dut.g_link[2].u_link.head_cell.hdr.seq);
          held_key = data_key(int'(dut.g_link[2].u_link.head_cell.hdr.dst), held_seq);
        end
      end
      if (held_key < 0) begin
        fail("no data cell found with its first beat held on link 2");
      end
      link_up[2]   = 1'b0;
      bench_map[2] = '0;
      stop_offers();
      wait_cycles(300);
      if (expect_data.exists(held_key)) begin
        fail($sformatf(
             "data cell seq %0d, held at its first beat when link 2 fell, was not placed again",
             held_seq
             ));
      end
      ready_hold_low[2] = 1'b0;
      link_up[2]        = 1'b1;
      bench_map[2]      = '1;
      send_reach();
      data_percent = 60;
      ctrl_percent = 50;
      wait_cycles(300);
      account("first beat held");
    end

    // ---------------------------------------------------------------------
    // One cell a cycle offered: all links busy, numbers wrap past 16,383
    // ---------------------------------------------------------------------
    dst_low = 2;
    dst_high = 2;
    data_percent = 100;
    ctrl_percent = 0;
    phase_accepted = 0;
    wait_cycles(2000);
    for (int l = 0; l < NumLinks; l++) begin
      beats_taken[l] = 0;
      busy_beats[l]  = 0;
    end
    phase_accepted = 0;
    wait_cycles(10000);
    $display("accepted %0d cells in 10000 cycles", phase_accepted);
    for (int l = 0; l < NumLinks; l++) begin
      real share;
      share = real'(busy_beats[l]) / real'(beats_taken[l]);
      $display("link %0d busy share %0.3f of %0d beats", l, share, beats_taken[l]);
      if (share < 0.97) begin
        fail($sformatf("link %0d idle for %0.1f %% of its beats", l, 100.0 * (1.0 - share)));
      end
    end
    wait (phase_accepted > 16600);
    @(negedge clk);
    account("full rate and wrap");

    // ---------------------------------------------------------------------
    // Restart of one peer: sequence from 0 with no previous cell
    // ---------------------------------------------------------------------
    @(negedge clk);
    peer.clear_valid = 1'b1;
    peer.clear_card  = 7'd2;
    peer.up[2]       = 1'b0;
    next_seq[2]      = '0;
    prev[2]          = '0;
    prev2[2]         = '0;
    @(negedge clk);
    peer.clear_valid = 1'b0;
    data_percent     = 30;
    ctrl_percent     = 100;
    wait_cycles(300);
    stop_offers();
    peer.up[2]   = 1'b1;
    data_percent = 30;
    wait_cycles(300);
    account("peer restart");

    // ---------------------------------------------------------------------
    // Reachability, masks and flow control changing under traffic
    // ---------------------------------------------------------------------
    dst_low = 0;
    dst_high = 31;
    regs.reach_aging = 20'd3000;
    reach_refresh = 700;
    data_percent = 70;
    ctrl_percent = 30;
    for (int round = 0; round < 40; round++) begin
      int l;
      l = $urandom_range(NumLinks - 1);
      unique case ($urandom_range(
          4
      ))
        0: begin
          if (link_up[l]) begin
            for (int c = 0; c < Cards; c++) begin
              bench_map[l][c] = $urandom_range(3) != 0;
            end
            reach_send_now = 1'b1;
          end
        end
        1: begin
          link_fc = 8'($urandom()) & 8'($urandom());
        end
        2: begin
          regs.link_mask = ~(8'(1 << $urandom_range(7)));
        end
        3: begin
          link_up[l] = !link_up[l];
          if (!link_up[l]) begin
            bench_map[l] = '0;
          end else begin
            bench_map[l]   = '1;
            reach_send_now = 1'b1;
          end
        end
        default: begin
          regs.link_mask = '1;
          link_fc = '0;
        end
      endcase
      wait_cycles($urandom_range(400, 100));
    end
    link_fc = '0;
    regs.link_mask = '1;
    link_up = '1;
    for (int l = 0; l < NumLinks; l++) begin
      bench_map[l] = '1;
    end
    reach_send_now = 1'b1;
    wait_cycles(20);
    account("changes under traffic");

    // ---------------------------------------------------------------------
    // Reset in mid-traffic
    // ---------------------------------------------------------------------
    data_percent = 90;
    ctrl_percent = 50;
    wait_cycles(1000);
    do_reset(3);
    data_percent    = 100;
    unreach_count   = 0;
    data_stat_count = 0;
    ctrl_stat_count = 0;
    data_received   = 0;
    ctrl_received   = 0;
    partial_count   = 0;
    down_events     = 0;
    reach_all();
    data_percent = 90;
    ctrl_percent = 50;
    wait_cycles(2000);
    account("after reset");

    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(regs)
    `FL_DIGEST(peer)
    `FL_DIGEST(link_up)
    `FL_DIGEST(dcell_valid)
    `FL_DIGEST(dcell)
    `FL_DIGEST(status_cell_valid)
    `FL_DIGEST(status_cell)
    `FL_DIGEST(credit_cell_valid)
    `FL_DIGEST(credit_cell)
    `FL_DIGEST(link_fc)
    `FL_DIGEST(reach_valid)
    `FL_DIGEST(reach)
    `FL_DIGEST(link_tx_ready)
  end

endmodule
