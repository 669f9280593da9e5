// =============================================================================
// tb_fl_frx.sv  Unit testbench of the fabric receive unit
// =============================================================================

module tb_fl_frx;

  import fl_pkg::*;
  import fl_tb_cell_pkg::*;

  localparam int Cards = FL_CFG.cards;
  localparam int MaxCycles = 400_000;
  localparam card_t OwnCard = 7'd5;
  localparam card_t LoopCard = 7'd21;
  localparam int ReadyPercent = 69;

  // ===========================================================================
  // Clock, reset and design under test
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  logic         [7:0]        link_up;
  logic         [7:0]        link_rx_valid;
  logic         [7:0]        link_rx_ready;
  logic         [7:0][255:0] link_rx_data;
  logic         [7:0]        link_fc;
  logic                      reach_valid;
  fl_reach_t                 reach;
  logic                      grant_valid;
  logic                      grant_ready;
  fl_grant_t                 grant;
  logic                      status_valid;
  logic                      status_ready;
  fl_status_t                status;
  logic                      restart_valid;
  logic                      restart_ready;
  fl_restart_t               restart;
  logic                      seqinfo_valid;
  logic                      seqinfo_ready;
  fl_seqinfo_t               seqinfo;
  logic                      rcell_valid;
  logic                      rcell_ready;
  fl_rcell_t                 rcell;
  fl_frx_stat_t              stat;

  fl_frx dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .card_id      (OwnCard),
      .link_up      (link_up),
      .link_rx_valid(link_rx_valid),
      .link_rx_ready(link_rx_ready),
      .link_rx_data (link_rx_data),
      .link_fc      (link_fc),
      .reach_valid  (reach_valid),
      .reach        (reach),
      .grant_valid  (grant_valid),
      .grant_ready  (grant_ready),
      .grant        (grant),
      .status_valid (status_valid),
      .status_ready (status_ready),
      .status       (status),
      .restart_valid(restart_valid),
      .restart_ready(restart_ready),
      .restart      (restart),
      .seqinfo_valid(seqinfo_valid),
      .seqinfo_ready(seqinfo_ready),
      .seqinfo      (seqinfo),
      .rcell_valid  (rcell_valid),
      .rcell_ready  (rcell_ready),
      .rcell        (rcell),
      .stat         (stat)
  );

  // ---------------------------------------------------------------------------
  // Transmit unit for the loopback phase
  // ---------------------------------------------------------------------------

  fl_regs_t                             loop_regs;
  fl_peer_t                             loop_peer;
  logic                                 loop_dcell_valid;
  logic                                 loop_dcell_ready;
  fl_dcell_t                            loop_dcell;
  logic                                 loop_status_valid;
  logic                                 loop_status_ready;
  fl_ctrl_cell_t                        loop_status_cell;
  logic                                 loop_credit_valid;
  logic                                 loop_credit_ready;
  fl_ctrl_cell_t                        loop_credit_cell;
  logic                                 loop_reach_valid;
  fl_reach_t                            loop_reach;
  logic           [MaxCards-1:0]        loop_reachable;
  logic           [         7:0]        loop_tx_valid;
  logic           [         7:0]        loop_tx_ready;
  logic           [         7:0][255:0] loop_tx_data;
  fl_spray_stat_t                       loop_stat;

  fl_spray u_spray (
      .clk              (clk),
      .rst_n            (rst_n),
      .card_id          (LoopCard),
      .regs             (loop_regs),
      .peer             (loop_peer),
      .link_up          (link_up),
      .dcell_valid      (loop_dcell_valid),
      .dcell_ready      (loop_dcell_ready),
      .dcell            (loop_dcell),
      .status_cell_valid(loop_status_valid),
      .status_cell_ready(loop_status_ready),
      .status_cell      (loop_status_cell),
      .credit_cell_valid(loop_credit_valid),
      .credit_cell_ready(loop_credit_ready),
      .credit_cell      (loop_credit_cell),
      .link_fc          (link_fc),
      .reach_valid      (loop_reach_valid),
      .reach            (loop_reach),
      .dst_reachable    (loop_reachable),
      .link_tx_valid    (loop_tx_valid),
      .link_tx_ready    (loop_tx_ready),
      .link_tx_data     (loop_tx_data),
      .stat             (loop_stat)
  );

  // delineation state of each link, read for comparison with the model
  int dut_link_state[NumLinks];

  for (genvar g = 0; g < NumLinks; g++) begin : g_peek
    assign dut_link_state[g] = int'(dut.g_link[g].u_link.state_q);
  end

  // ===========================================================================
  // Knobs
  // ===========================================================================

  int unsigned       seed;
  longint            cycle;
  bit                loopback;
  int                valid_percent;
  int                out_ready_percent;
  int                status_ready_percent;
  bit          [7:0] link_pause;

  // ===========================================================================
  // Delineation model, one per link
  // ===========================================================================

  typedef enum int {
    M_HUNT,
    M_PRESYNC,
    M_SYNC
  } mstate_e;

  mstate_e    m_state      [NumLinks];
  int         m_pos        [NumLinks];
  int         m_confirm    [NumLinks];
  int         m_miss       [NumLinks];
  bit         m_accept     [NumLinks];
  beat_bits_t m_buf        [NumLinks] [BeatsPerCell];
  bit         m_fc         [NumLinks];
  int         exp_crc_drop [NumLinks];
  int         got_crc_drop [NumLinks];
  int         exp_sync_lost[NumLinks];
  int         got_sync_lost[NumLinks];

  // ===========================================================================
  // Expected outputs
  // ===========================================================================

  typedef struct {
    fl_hdr_t                          hdr;
    bit [PayloadBits-1:0]             payload;
    fl_rec_start_t [MaxRecStarts-1:0] recs;
  } exp_rcell_t;

  exp_rcell_t  plan_of        [int];
  exp_rcell_t  exp_rcell      [int];
  fl_grant_t   exp_grant      [    $];
  fl_status_t  exp_status     [    $];
  fl_restart_t exp_restart    [    $];
  fl_seqinfo_t exp_seqinfo    [    $];
  fl_reach_t   exp_reach      [    $];
  int          entry_drops;
  int          phase_drops;
  int          cells_accepted;
  int          rcells_seen;
  int          entries_seen;
  seq_t        src_seq        [Cards];

  function automatic void fail(string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, "FAIL: %s", reason);
  endfunction

  function automatic int cell_key(int src, int seq);
    return src * (1 << SeqW) + seq;
  endfunction

  function automatic void model_cell(int l, cell_bits_t bits);
    fl_hdr_t                   hdr;
    bit      [PayloadBits-1:0] payload;
    hdr     = fl_hdr_t'(bits[HeaderBits-1:0]);
    payload = bits[HeaderBits+:PayloadBits];
    m_fc[l] = hdr.fc;
    cells_accepted++;
    // in loopback the expected outputs come from the transmit side
    if (loopback) begin
      return;
    end
    unique case (hdr.ctype)
      CELL_DATA: begin
        int key;
        if (hdr.dst != OwnCard) begin
          return;
        end
        key = cell_key(hdr.src, hdr.seq);
        if (!plan_of.exists(key)) begin
          fail($sformatf("bench lost the plan of cell %0d:%0d", hdr.src, hdr.seq));
        end
        exp_rcell[key] = plan_of[key];
      end
      CELL_CTRL: begin
        fl_seqinfo_t info;
        if (hdr.dst != OwnCard) begin
          return;
        end
        info = '{
            src: hdr.src,
            next_seq: hdr.seq,
            prev_valid: hdr.prev_valid,
            prev_port: hdr.prev_port,
            prev_cls: hdr.prev_cls,
            prev_fcc: hdr.prev_fcc,
            prev2_valid: hdr.prev2_valid,
            prev2_port: hdr.prev2_port,
            prev2_cls: hdr.prev2_cls
        };
        exp_seqinfo.push_back(info);
        if (hdr.restart != RESTART_NONE) begin
          exp_restart.push_back('{card: hdr.src, code: hdr.restart});
        end
        for (int e = 0; e < int'(hdr.fill); e++) begin
          fl_entry_t entry;
          entry = fl_entry_t'(payload[e*WordBits+:WordBits]);
          if (entry.etype == ENTRY_STATUS) begin
            exp_status.push_back('{card: hdr.src, port: entry.port, cls: entry.cls,
                                 demand: entry.a, sent: entry.b, returned: entry.c});
          end else if (entry.etype == ENTRY_GRANT) begin
            exp_grant.push_back('{card: hdr.src, port: entry.port, cls: entry.cls,
                                granted: entry.a, close: entry.b[0]});
          end
        end
      end
      CELL_REACH: begin
        exp_reach.push_back('{link: LinkIdxW'(l), cards: payload[MaxCards-1:0]});
      end
      default: begin
      end
    endcase
  endfunction

  function automatic void model_reset_link(int l);
    if (m_state[l] == M_SYNC) begin
      exp_sync_lost[l]++;
    end
    m_state[l]   = M_HUNT;
    m_pos[l]     = 0;
    m_confirm[l] = 0;
    m_miss[l]    = 0;
    m_accept[l]  = 1'b0;
    m_fc[l]      = 1'b0;
  endfunction

  function automatic void model_beat(int l, beat_bits_t beat);
    bit ok;
    ok = header_ok(beat);
    if (m_state[l] == M_HUNT) begin
      if (ok) begin
        m_state[l]   = M_PRESYNC;
        m_confirm[l] = 0;
        m_buf[l][0]  = beat;
        m_pos[l]     = 1;
      end
      return;
    end
    if (m_pos[l] == 0) begin
      if (m_state[l] == M_PRESYNC) begin
        if (!ok) begin
          m_state[l] = M_HUNT;
          return;
        end
        m_confirm[l]++;
        m_accept[l] = 1'b0;
        if (m_confirm[l] == 6) begin
          m_state[l]  = M_SYNC;
          m_miss[l]   = 0;
          m_accept[l] = 1'b1;
        end
      end else begin
        m_accept[l] = ok;
        if (ok) begin
          m_miss[l] = 0;
        end else begin
          exp_crc_drop[l]++;
          m_miss[l]++;
          if (m_miss[l] == 7) begin
            m_state[l] = M_HUNT;
            exp_sync_lost[l]++;
            return;
          end
        end
      end
      m_buf[l][0] = beat;
      m_pos[l]    = 1;
      return;
    end
    m_buf[l][m_pos[l]] = beat;
    m_pos[l]++;
    if (m_pos[l] == BeatsPerCell) begin
      cell_bits_t bits;
      m_pos[l] = 0;
      for (int b = 0; b < BeatsPerCell; b++) begin
        bits[b*LinkBits+:LinkBits] = m_buf[l][b];
      end
      if (m_state[l] == M_SYNC && m_accept[l]) begin
        if (cell_ok(bits)) begin
          model_cell(l, bits);
        end else begin
          exp_crc_drop[l]++;
        end
      end
    end
  endfunction

  // ===========================================================================
  // Cell generators
  // ===========================================================================

  bit         tx_fc             [NumLinks];
  bit         bad_checks;
  int         other_dst_percent;
  beat_bits_t tx_queue          [NumLinks] [$];

  function automatic cell_bits_t make_data(int src, bit for_us);
    fl_hdr_t    hdr;
    rec_plan_t  plan;
    exp_rcell_t wanted;
    cell_bits_t bits;
    int         fill;
    int         first;
    fill      = $urandom_range(30, 1);
    first     = ($urandom_range(4) == 0) ? int'(NoRecord) : $urandom_range(29);
    plan      = plan_records(fill, first, bad_checks);
    hdr       = '0;
    hdr.ctype = CELL_DATA;
    hdr.src   = card_t'(src);
    hdr.dst   = for_us ? OwnCard : card_t'($urandom_range(Cards - 1));
    if (!for_us && hdr.dst == OwnCard) begin
      hdr.dst = OwnCard + 1'b1;
    end
    hdr.seq                       = src_seq[src];
    src_seq[src]                  = src_seq[src] + 1'b1;
    hdr.port                      = port_t'($urandom());
    hdr.cls                       = class_t'($urandom());
    hdr.fcc                       = fcc_t'($urandom());
    hdr.first_off                 = word_idx_t'(first);
    hdr.fill                      = word_idx_t'(fill);
    hdr.prev_port                 = port_t'($urandom());
    hdr.prev_cls                  = class_t'($urandom());
    hdr.prev_fcc                  = fcc_t'($urandom());
    hdr.prev_valid                = $urandom_range(1);
    hdr.prev2_port                = port_t'($urandom());
    hdr.prev2_cls                 = class_t'($urandom());
    hdr.prev2_valid               = $urandom_range(1);
    hdr.void_cell                 = $urandom_range(15) == 0;
    hdr.fc                        = tx_fc[0];
    bits                          = '0;
    bits[HeaderBits-1:0]          = hdr;
    bits[HeaderBits+:PayloadBits] = plan.payload;
    bits                          = seal(bits);
    wanted.hdr                    = fl_hdr_t'(bits[HeaderBits-1:0]);
    wanted.payload                = plan.payload;
    wanted.recs                   = '0;
    if (!hdr.void_cell) begin
      for (int r = 0; r < plan.starts; r++) begin
        if (plan.offset[r] < fill) begin
          wanted.recs[r] = '{
              valid: 1'b1,
              err: plan.err[r],
              offset: word_idx_t'(plan.offset[r]),
              len: len_t'(plan.len[r])
          };
        end
      end
    end
    plan_of[cell_key(src, hdr.seq)] = wanted;
    return bits;
  endfunction

  function automatic cell_bits_t make_ctrl(int src, int entries);
    fl_hdr_t    hdr;
    cell_bits_t bits;
    hdr             = '0;
    hdr.ctype       = CELL_CTRL;
    hdr.src         = card_t'(src);
    hdr.dst         = ($urandom_range(99) < other_dst_percent) ? OwnCard + 2'd2 : OwnCard;
    hdr.seq         = seq_t'($urandom());
    hdr.prev_port   = port_t'($urandom());
    hdr.prev_cls    = class_t'($urandom());
    hdr.prev_fcc    = fcc_t'($urandom());
    hdr.prev_valid  = $urandom_range(1);
    hdr.prev2_port  = port_t'($urandom());
    hdr.prev2_cls   = class_t'($urandom());
    hdr.prev2_valid = $urandom_range(1);
    hdr.fill        = word_idx_t'(entries);
    hdr.restart     = ($urandom_range(3) == 0) ? restart_e'($urandom_range(2, 1)) : RESTART_NONE;
    bits            = '0;
    for (int e = 0; e < CtrlEntries; e++) begin
      fl_entry_t entry;
      entry = fl_entry_t'(random_word());
      entry.etype = ($urandom_range(9) == 0) ? entry_type_e'($urandom_range(15)) :
          (($urandom_range(1) == 0) ? ENTRY_STATUS : ENTRY_GRANT);
      bits[HeaderBits+e*WordBits+:WordBits] = entry;
    end
    bits[HeaderBits-1:0] = hdr;
    return seal(bits);
  endfunction

  // A control cell of the bring-up burst: entries of one type for this card
  function automatic cell_bits_t make_entries(int src, int entries, entry_type_e etype);
    fl_hdr_t    hdr;
    cell_bits_t bits;
    hdr            = '0;
    hdr.ctype      = CELL_CTRL;
    hdr.src        = card_t'(src);
    hdr.dst        = OwnCard;
    hdr.seq        = seq_t'($urandom());
    hdr.prev_valid = 1'b0;
    hdr.fill       = word_idx_t'(entries);
    hdr.restart    = RESTART_NONE;
    bits           = '0;
    for (int e = 0; e < entries; e++) begin
      fl_entry_t entry;
      entry = fl_entry_t'(random_word());
      entry.etype = etype;
      bits[HeaderBits+e*WordBits+:WordBits] = entry;
    end
    bits[HeaderBits-1:0] = hdr;
    return seal(bits);
  endfunction

  function automatic cell_bits_t make_reach();
    fl_hdr_t    hdr;
    cell_bits_t bits;
    hdr                        = '0;
    hdr.ctype                  = CELL_REACH;
    bits                       = '0;
    bits[HeaderBits-1:0]       = hdr;
    bits[HeaderBits+:MaxCards] = {$urandom(), $urandom(), $urandom(), $urandom()};
    return seal(bits);
  endfunction

  function automatic cell_bits_t make_idle(bit fc);
    cell_bits_t bits;
    fl_hdr_t    hdr;
    hdr                  = '0;
    hdr.ctype            = CELL_IDLE;
    hdr.fc               = fc;
    bits                 = '0;
    bits[HeaderBits-1:0] = hdr;
    return seal(bits);
  endfunction

  function automatic beat_bits_t garbage_beat();
    beat_bits_t beat;
    do begin
      for (int w = 0; w < LinkBits / 32; w++) begin
        beat[w*32+:32] = $urandom();
      end
    end while (header_ok(
        beat
    ));
    return beat;
  endfunction

  function automatic void queue_cell(int l, cell_bits_t bits);
    fl_hdr_t hdr;
    hdr = fl_hdr_t'(bits[HeaderBits-1:0]);
    if (hdr.fc != tx_fc[l]) begin
      hdr.fc = tx_fc[l];
      bits[HeaderBits-1:0] = hdr;
      bits = seal(bits);
      if (hdr.ctype == CELL_DATA) begin
        int key;
        key = cell_key(hdr.src, hdr.seq);
        plan_of[key].hdr = hdr;
        plan_of[key].hdr.hcs = bits[HeaderBits-1-:16];
      end
    end
    for (int b = 0; b < BeatsPerCell; b++) begin
      tx_queue[l].push_back(beat_of(bits, b));
    end
  endfunction

  // kind: 0 mixed traffic, 1 idle, 2 data, 3 control
  function automatic void queue_traffic(int l, int cells, int kind);
    for (int n = 0; n < cells; n++) begin
      int pick;
      pick = (kind == 0) ? $urandom_range(99) : (kind == 1 ? 100 : (kind == 2 ? 0 : 70));
      if (pick < 55) begin
        queue_cell(l, make_data($urandom_range(15), $urandom_range(99) >= other_dst_percent));
      end else if (pick < 75) begin
        queue_cell(l, make_ctrl($urandom_range(15), $urandom_range(8)));
      end else if (pick < 80) begin
        queue_cell(l, make_reach());
      end else begin
        queue_cell(l, make_idle(tx_fc[l]));
      end
    end
  endfunction

  // ===========================================================================
  // Loopback model
  // ===========================================================================

  beat_bits_t loop_wire         [NumLinks][$];
  int         loop_percent;
  int         loop_ctrl_percent;
  seq_t       loop_next_seq;
  bit         loop_prev_valid;
  port_t      loop_prev_port;
  class_t     loop_prev_cls;
  fcc_t       loop_prev_fcc;
  bit         loop_prev2_valid;
  port_t      loop_prev2_port;
  class_t     loop_prev2_cls;
  rec_plan_t  loop_next_plan;
  rec_plan_t  loop_plan;

  function automatic fl_dcell_t loop_make_dcell();
    fl_dcell_t item;
    rec_plan_t plan;
    int        fill;
    int        first;
    fill           = $urandom_range(30, 1);
    first          = ($urandom_range(4) == 0) ? int'(NoRecord) : $urandom_range(29);
    plan           = plan_records(fill, first, 1'b0);
    item.payload   = plan.payload;
    item.voq.dst   = OwnCard;
    item.voq.port  = port_t'($urandom());
    item.voq.cls   = class_t'($urandom());
    item.fcc       = fcc_t'($urandom());
    item.first_off = word_idx_t'(first);
    item.fill      = word_idx_t'(fill);
    item.void_cell = 1'b0;
    loop_next_plan = plan;
    return item;
  endfunction

  function automatic void loop_accept_data(fl_dcell_t item);
    exp_rcell_t wanted;
    rec_plan_t  plan;
    plan                   = loop_plan;
    wanted.hdr             = '0;
    wanted.hdr.ctype       = CELL_DATA;
    wanted.hdr.src         = LoopCard;
    wanted.hdr.dst         = OwnCard;
    wanted.hdr.seq         = loop_next_seq;
    wanted.hdr.port        = item.voq.port;
    wanted.hdr.cls         = item.voq.cls;
    wanted.hdr.fcc         = item.fcc;
    wanted.hdr.first_off   = item.first_off;
    wanted.hdr.fill        = item.fill;
    wanted.hdr.prev_valid  = loop_prev_valid;
    wanted.hdr.prev_port   = loop_prev_port;
    wanted.hdr.prev_cls    = loop_prev_cls;
    wanted.hdr.prev_fcc    = loop_prev_fcc;
    wanted.hdr.prev2_valid = loop_prev2_valid;
    wanted.hdr.prev2_port  = loop_prev2_port;
    wanted.hdr.prev2_cls   = loop_prev2_cls;
    wanted.hdr.hcs         = 16'(fl_tb_hcs16(CellBits'(wanted.hdr)));
    wanted.payload         = item.payload;
    wanted.recs            = '0;
    for (int r = 0; r < plan.starts; r++) begin
      wanted.recs[r] = '{
          valid: 1'b1,
          err: plan.err[r],
          offset: word_idx_t'(plan.offset[r]),
          len: len_t'(plan.len[r])
      };
    end
    exp_rcell[cell_key(LoopCard, loop_next_seq)] = wanted;
    loop_next_seq = loop_next_seq + 1'b1;
    loop_prev2_valid = loop_prev_valid;
    loop_prev2_port = loop_prev_port;
    loop_prev2_cls = loop_prev_cls;
    loop_prev_valid = 1'b1;
    loop_prev_port = item.voq.port;
    loop_prev_cls = item.voq.cls;
    loop_prev_fcc = item.fcc;
  endfunction

  function automatic fl_ctrl_cell_t loop_make_ctrl();
    fl_ctrl_cell_t item;
    item.dst     = OwnCard;
    item.count   = word_idx_t'($urandom_range(30));
    item.restart = ($urandom_range(3) == 0) ? restart_e'($urandom_range(2, 1)) : RESTART_NONE;
    for (int e = 0; e < CtrlEntries; e++) begin
      item.entries[e] = fl_entry_t'(random_word());
      item.entries[e].etype = ($urandom_range(1) == 0) ? ENTRY_STATUS : ENTRY_GRANT;
    end
    return item;
  endfunction

  function automatic void loop_accept_ctrl(fl_ctrl_cell_t item);
    exp_seqinfo.push_back('{src: LoopCard, next_seq: loop_next_seq, prev_valid: loop_prev_valid,
                          prev_port: loop_prev_port, prev_cls: loop_prev_cls,
                          prev_fcc: loop_prev_fcc, prev2_valid: loop_prev2_valid,
                          prev2_port: loop_prev2_port, prev2_cls: loop_prev2_cls});
    if (item.restart != RESTART_NONE) begin
      exp_restart.push_back('{card: LoopCard, code: item.restart});
    end
    for (int e = 0; e < int'(item.count); e++) begin
      fl_entry_t entry;
      entry = item.entries[e];
      if (entry.etype == ENTRY_STATUS) begin
        exp_status.push_back('{card: LoopCard, port: entry.port, cls: entry.cls,
                             demand: entry.a, sent: entry.b, returned: entry.c});
      end else begin
        exp_grant.push_back('{card: LoopCard, port: entry.port, cls: entry.cls,
                            granted: entry.a, close: entry.b[0]});
      end
    end
  endfunction

  // ===========================================================================
  // Per-cycle driver and monitor
  // ===========================================================================

  // Flops take their reset value at the first edge in reset, since the
  // simulation starts with reset already low
  int reset_edges;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n) begin
      if (reset_edges > 0 && (link_rx_ready != '0 || rcell_valid || grant_valid || status_valid || restart_valid ||
          seqinfo_valid || reach_valid)) begin
        fail("transfer offered during reset");
      end
    end else begin
      // receive model on every accepted beat
      for (int l = 0; l < NumLinks; l++) begin
        if (!link_up[l]) begin
          model_reset_link(l);
        end else if (link_rx_valid[l] && link_rx_ready[l]) begin
          model_beat(l, link_rx_data[l]);
        end
        got_crc_drop[l] += int'(stat.crc_drop[l]);
        got_sync_lost[l] += int'(stat.sync_lost[l]);
      end
      entry_drops += int'(stat.entry_drop);

      // outputs
      if (rcell_valid && rcell_ready) begin
        int key;
        key = cell_key(rcell.hdr.src, rcell.hdr.seq);
        if (!exp_rcell.exists(key)) begin
          fail($sformatf("unexpected data cell %0d:%0d", rcell.hdr.src, rcell.hdr.seq));
        end
        if (rcell.hdr != exp_rcell[key].hdr) begin
          fail($sformatf(
               "data header mismatch %0d:%0d: %p against %p",
               rcell.hdr.src,
               rcell.hdr.seq,
               rcell.hdr,
               exp_rcell[key].hdr
               ));
        end
        if (rcell.payload != exp_rcell[key].payload) begin
          fail("data payload mismatch");
        end
        if (rcell.recs != exp_rcell[key].recs) begin
          fail($sformatf(
               "records of %0d:%0d: %p expected %p (first %0d fill %0d)",
               rcell.hdr.src,
               rcell.hdr.seq,
               rcell.recs,
               exp_rcell[key].recs,
               rcell.hdr.first_off,
               rcell.hdr.fill
               ));
        end
        exp_rcell.delete(key);
        rcells_seen++;
      end
      if (grant_valid && grant_ready) begin
        int at[$];
        at = exp_grant.find_first_index(g) with (g == grant);
        if (at.size() == 0) begin
          fail($sformatf("unexpected grant %p", grant));
        end
        exp_grant.delete(at[0]);
        entries_seen++;
      end
      if (status_valid && status_ready) begin
        int at[$];
        at = exp_status.find_first_index(s) with (s == status);
        if (at.size() == 0) begin
          fail($sformatf("unexpected status %p", status));
        end
        exp_status.delete(at[0]);
        entries_seen++;
      end
      if (restart_valid && restart_ready) begin
        int at[$];
        at = exp_restart.find_first_index(r) with (r == restart);
        if (at.size() == 0) begin
          fail($sformatf("unexpected restart %p", restart));
        end
        exp_restart.delete(at[0]);
      end
      if (seqinfo_valid && seqinfo_ready) begin
        int at[$];
        at = exp_seqinfo.find_first_index(s) with (s == seqinfo);
        if (at.size() == 0) begin
          fail($sformatf("unexpected sequence info %p", seqinfo));
        end
        exp_seqinfo.delete(at[0]);
      end
      if (reach_valid) begin
        int at[$];
        at = exp_reach.find_first_index(r) with (r == reach);
        if (at.size() == 0) begin
          fail($sformatf("unexpected reachability %p", reach));
        end
        exp_reach.delete(at[0]);
      end

      // loopback transmit side
      if (loop_dcell_valid && loop_dcell_ready) begin
        loop_accept_data(loop_dcell);
      end
      if (loop_status_valid && loop_status_ready) begin
        loop_accept_ctrl(loop_status_cell);
      end
      if (!loop_dcell_valid || loop_dcell_ready) begin
        loop_dcell_valid <= loopback && ($urandom_range(99) < loop_percent);
        loop_dcell       <= loop_make_dcell();
        loop_plan        <= loop_next_plan;
      end
      if (!loop_status_valid || loop_status_ready) begin
        loop_status_valid <= loopback && ($urandom_range(999) < loop_ctrl_percent);
        loop_status_cell  <= loop_make_ctrl();
      end
      for (int l = 0; l < NumLinks; l++) begin
        if (loopback && loop_tx_valid[l] && loop_tx_ready[l]) begin
          loop_wire[l].push_back(loop_tx_data[l]);
        end
      end
    end

    // link drivers
    for (int l = 0; l < NumLinks; l++) begin
      loop_tx_ready[l] <= $urandom_range(99) < ReadyPercent;
      if (!rst_n) begin
        link_rx_valid[l] <= 1'b0;
      end else if (loopback) begin
        if (loop_wire[l].size() > 0 && $urandom_range(99) < valid_percent) begin
          link_rx_valid[l] <= 1'b1;
          link_rx_data[l]  <= loop_wire[l].pop_front();
        end else begin
          link_rx_valid[l] <= 1'b0;
        end
      end else if (!link_pause[l] && tx_queue[l].size() > 0 && $urandom_range(
              99
          ) < valid_percent) begin
        link_rx_valid[l] <= 1'b1;
        link_rx_data[l]  <= tx_queue[l].pop_front();
      end else begin
        link_rx_valid[l] <= 1'b0;
        link_rx_data[l]  <= {8{$urandom()}};
      end
    end
    grant_ready   <= $urandom_range(99) < out_ready_percent;
    status_ready  <= $urandom_range(99) <
        (status_ready_percent < 0 ? out_ready_percent : status_ready_percent);
    restart_ready <= $urandom_range(99) < out_ready_percent;
    seqinfo_ready <= $urandom_range(99) < out_ready_percent;

    if (cycle > MaxCycles) begin
      fail("watchdog expired");
    end
  end

  // ===========================================================================
  // Test sequence helpers
  // ===========================================================================

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 200) begin
      bit busy;
      busy = 1'b0;
      for (int l = 0; l < NumLinks; l++) begin
        busy |= tx_queue[l].size() > 0;
      end
      quiet = busy ? 0 : quiet + 1;
      @(negedge clk);
    end
  endtask

  // Every link model must agree with the design's delineation state, and
  // every expected output must have come out, less the entries counted as
  // dropped.
  task automatic account(string name);
    int missing;
    drain();
    out_ready_percent = 100;
    wait_cycles(300);
    while (stat.entry_drop) begin
      @(negedge clk);
    end
    wait_cycles(4);
    for (int l = 0; l < NumLinks; l++) begin
      int dut_state;
      dut_state = dut_link_state[l];
      if (dut_state != int'(m_state[l])) begin
        fail($sformatf("%s: link %0d in state %0d, model %0d", name, l, dut_state, m_state[l]));
      end
      if (got_crc_drop[l] != exp_crc_drop[l]) begin
        fail($sformatf(
             "%s: link %0d dropped %0d cells for CRC, model %0d",
             name,
             l,
             got_crc_drop[l],
             exp_crc_drop[l]
             ));
      end
      if (got_sync_lost[l] != exp_sync_lost[l]) begin
        fail($sformatf(
             "%s: link %0d lost sync %0d times, model %0d",
             name,
             l,
             got_sync_lost[l],
             exp_sync_lost[l]
             ));
      end
      if (link_fc[l] != m_fc[l]) begin
        fail($sformatf("%s: link %0d flow control %0d, model %0d", name, l, link_fc[l], m_fc[l]));
      end
    end
    if (exp_rcell.size() != 0) begin
      fail($sformatf("%s: %0d data cells never came out", name, exp_rcell.size()));
    end
    if (exp_reach.size() != 0) begin
      fail($sformatf("%s: %0d reachability cells never came out", name, exp_reach.size()));
    end
    missing = exp_grant.size() + exp_status.size() + exp_restart.size() + exp_seqinfo.size();
    if (missing != entry_drops) begin
      fail($sformatf("%s: %0d entries missing, %0d counted dropped", name, missing, entry_drops));
    end
    $display("%-20s cells %6d data out %6d entries %6d dropped %4d crc drops %0d", name,
             cells_accepted, rcells_seen, entries_seen, entry_drops, exp_crc_drop.sum());
    exp_grant.delete();
    exp_status.delete();
    exp_restart.delete();
    exp_seqinfo.delete();
    phase_drops    = entry_drops;
    entry_drops    = 0;
    cells_accepted = 0;
    rcells_seen    = 0;
    entries_seen   = 0;
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int l = 0; l < NumLinks; l++) begin
      tx_queue[l].delete();
      loop_wire[l].delete();
      model_reset_link(l);
      exp_sync_lost[l] = 0;
      got_sync_lost[l] = 0;
      exp_crc_drop[l]  = 0;
      got_crc_drop[l]  = 0;
    end
    exp_rcell.delete();
    exp_grant.delete();
    exp_status.delete();
    exp_restart.delete();
    exp_seqinfo.delete();
    exp_reach.delete();
    entry_drops = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // random start: part of a cell, then garbage, then cells
  task automatic start_links();
    for (int l = 0; l < NumLinks; l++) begin
      cell_bits_t bits;
      int         skip;
      bits = make_idle(1'b0);
      skip = $urandom_range(BeatsPerCell - 1, 1);
      for (int b = skip; b < BeatsPerCell; b++) begin
        tx_queue[l].push_back(beat_of(bits, b));
      end
      repeat ($urandom_range(20)) tx_queue[l].push_back(garbage_beat());
      queue_traffic(l, 10, 1);
    end
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    process::self().srandom(seed);
    if (fl_tb_check_selftest() == 0) begin
      fail("reference checks fail their known answers");
    end

    cycle                 = 0;
    loopback              = 1'b0;
    valid_percent         = 80;
    out_ready_percent     = 70;
    status_ready_percent  = -1;
    link_pause            = '0;
    bad_checks            = 1'b0;
    other_dst_percent     = 10;
    link_up               = '1;
    rcell_ready           = 1'b1;
    entry_drops           = 0;
    loop_percent          = 0;
    loop_ctrl_percent     = 0;
    loop_regs             = '0;
    loop_regs.link_mask   = '1;
    loop_regs.reach_aging = 20'hFFFFF;
    loop_peer             = '0;
    loop_peer.up          = '1;
    loop_dcell_valid      = 1'b0;
    loop_status_valid     = 1'b0;
    loop_credit_valid     = 1'b0;
    loop_credit_cell      = '0;
    loop_reach_valid      = 1'b0;
    loop_reach            = '0;
    for (int c = 0; c < Cards; c++) begin
      src_seq[c] = '0;
    end
    for (int l = 0; l < NumLinks; l++) begin
      tx_fc[l]   = 1'b0;
      m_state[l] = M_HUNT;
    end
    do_reset();

    // ---------------------------------------------------------------------
    // Delineation from a random start, then mixed traffic
    // ---------------------------------------------------------------------
    start_links();
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 60, 0);
    end
    account("random start");

    // ---------------------------------------------------------------------
    // Records at every offset, with broken delimiter checks
    // ---------------------------------------------------------------------
    bad_checks = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 120, 2);
    end
    account("records");
    bad_checks = 1'b0;

    // ---------------------------------------------------------------------
    // Corrupted headers: one in SYNC, then seven in a row on link 2
    // ---------------------------------------------------------------------
    for (int l = 0; l < NumLinks; l++) begin
      int bad;
      bad = (l == 2) ? 7 : 1;
      queue_traffic(l, 5, 0);
      for (int n = 0; n < bad; n++) begin
        cell_bits_t bits;
        bits = make_ctrl(3, 4);
        bits[$urandom_range(HeaderBits-1)] ^= 1'b1;
        queue_cell(l, bits);
      end
      queue_traffic(l, 20, 0);
    end
    account("corrupted header");

    // ---------------------------------------------------------------------
    // CRC errors counted per link
    // ---------------------------------------------------------------------
    for (int l = 0; l < NumLinks; l++) begin
      for (int n = 0; n < 40; n++) begin
        if ($urandom_range(3) == 0) begin
          cell_bits_t bits;
          bits = make_data($urandom_range(15), 1'b1);
          bits[$urandom_range(CellBits-1, HeaderBits)] ^= 1'b1;
          queue_cell(l, bits);
        end else begin
          queue_traffic(l, 1, 0);
        end
      end
    end
    account("crc errors");

    // ---------------------------------------------------------------------
    // Flow-control bit per link and link down
    // ---------------------------------------------------------------------
    for (int l = 0; l < NumLinks; l++) begin
      tx_fc[l] = $urandom_range(1);
      queue_traffic(l, 20, 0);
    end
    account("flow control");
    link_pause = 8'h90;
    wait_cycles(4);
    link_up[4] = 1'b0;
    link_up[7] = 1'b0;
    wait_cycles(10);
    link_up = '1;
    link_pause = '0;
    for (int l = 0; l < NumLinks; l++) begin
      tx_fc[l] = 1'b0;
      queue_traffic(l, 30, 0);
    end
    account("link down");

    // ---------------------------------------------------------------------
    // Link down 0 to 3 cycles after a cell's last beat was taken: a cell
    // whose every beat was taken while the link was up is received
    // ---------------------------------------------------------------------
    valid_percent = 100;
    for (int delay = 0; delay < 4; delay++) begin
      int l;
      l = 1 + delay;
      queue_traffic(l, 3, 2);
      while (tx_queue[l].size() > 0) begin
        @(negedge clk);
      end
      wait_cycles(delay);
      link_up[l] = 1'b0;
      wait_cycles(6);
      link_up[l] = 1'b1;
      queue_traffic(l, 10, 1);
    end
    valid_percent = 80;
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 10, 0);
    end
    account("link cut after a cell");

    // ---------------------------------------------------------------------
    // Control overload with slow outputs: entries dropped and counted
    // ---------------------------------------------------------------------
    out_ready_percent = 5;
    valid_percent     = 100;
    for (int l = 0; l < NumLinks; l++) begin
      for (int n = 0; n < 40; n++) begin
        queue_cell(l, make_ctrl($urandom_range(15), 30));
      end
    end
    account("control overload");
    if (phase_drops == 0) begin
      fail("control overload dropped no entry");
    end
    out_ready_percent = 70;
    valid_percent     = 80;

    // ---------------------------------------------------------------------
    // Bring-up burst of four cards: the three peers come up together and
    // each sends a status for all 64 of its VOQs toward this card. A peer
    // fills a cell at one entry a cycle, so its cells of 30, 30 and 4
    // entries leave about 30 cycles apart, in step with the other peers,
    // followed by a cell of grants each. The status intake takes one entry
    // on half of the cycles. Nothing may be dropped.
    // ---------------------------------------------------------------------
    out_ready_percent    = 100;
    status_ready_percent = 50;
    valid_percent        = 100;
    begin
      int link;
      link = 0;
      for (int part = 0; part < 4; part++) begin
        for (int peer = 0; peer < 3; peer++) begin
          if (part == 3) begin
            queue_cell(link, make_entries(peer, 8, ENTRY_GRANT));
          end else begin
            queue_cell(link, make_entries(peer, (part == 2) ? 4 : 30, ENTRY_STATUS));
          end
          link = (link + 1) % NumLinks;
        end
        wait_cycles(30);
      end
    end
    account("bring-up burst");
    if (phase_drops != 0) begin
      fail($sformatf("bring-up burst dropped %0d entries", phase_drops));
    end
    out_ready_percent    = 70;
    status_ready_percent = -1;
    valid_percent        = 80;

    // ---------------------------------------------------------------------
    // Full rate on every link
    // ---------------------------------------------------------------------
    valid_percent     = 100;
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 150, 2);
    end
    account("full rate");
    valid_percent = 80;

    // ---------------------------------------------------------------------
    // Reset in mid-traffic, then a random start again
    // ---------------------------------------------------------------------
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 50, 0);
    end
    wait_cycles(150);
    do_reset();
    start_links();
    for (int l = 0; l < NumLinks; l++) begin
      queue_traffic(l, 40, 0);
    end
    account("after reset");

    // ---------------------------------------------------------------------
    // Loopback from the transmit unit, PCS ready at 69 %, receive gaps
    // ---------------------------------------------------------------------
    do_reset();
    loop_next_seq    = '0;
    loop_prev_valid  = 1'b0;
    loop_prev_port   = '0;
    loop_prev_cls    = '0;
    loop_prev_fcc    = '0;
    loop_prev2_valid = 1'b0;
    loop_prev2_port  = '0;
    loop_prev2_cls   = '0;
    loopback         = 1'b1;
    valid_percent    = 85;
    @(negedge clk);
    loop_reach_valid = 1'b1;
    for (int l = 0; l < NumLinks; l++) begin
      loop_reach.link  = LinkIdxW'(l);
      loop_reach.cards = '1;
      @(negedge clk);
    end
    loop_reach_valid = 1'b0;
    wait_cycles(400);
    for (int l = 0; l < NumLinks; l++) begin
      if (m_state[l] != M_SYNC) begin
        fail($sformatf("loopback link %0d not in SYNC on idle cells", l));
      end
    end
    loop_percent      = 90;
    loop_ctrl_percent = 30;
    wait_cycles(6000);
    loop_percent      = 0;
    loop_ctrl_percent = 0;
    wait_cycles(100);
    account("loopback");

    fl_tb_digest_pkg::digest_report();
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(link_up)
    `FL_DIGEST(link_rx_valid)
    `FL_DIGEST(link_rx_data)
    `FL_DIGEST(grant_ready)
    `FL_DIGEST(status_ready)
    `FL_DIGEST(restart_ready)
    `FL_DIGEST(seqinfo_ready)
    `FL_DIGEST(rcell_ready)
  end

endmodule
