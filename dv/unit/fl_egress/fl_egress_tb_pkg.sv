// ============================================================================
// fl_egress_tb_pkg.sv : cell stream model for the egress testbenches
// ============================================================================

package fl_egress_tb_pkg;

  import fl_pkg::*;

  // ==========================================================================
  // Packets and their bytes
  // ==========================================================================

  class packet_c;
    int key;
    int src;
    int port;
    int cls;
    int len;
    bit err;
    bit removed;
    bit void_hit;
    bit lost_hit;
    int index;

    function new(int key, int src, int port, int cls, int len, bit err);
      this.key  = key;
      this.src  = src;
      this.port = port;
      this.cls  = cls;
      this.len  = len;
      this.err  = err;
    endfunction

    // Packet bytes from a hash of the packet key and the byte index
    function byte data(int i);
      int unsigned x;
      x = int'(key) * 32'h9E3779B1 ^ int'(i) * 32'h85EBCA6B;
      x = x ^ (x >> 15);
      x = x * 32'hC2B2AE35;
      x = x ^ (x >> 13);
      return byte'(x);
    endfunction

    function int record_words();
      return 1 + (len + 7) / 8;
    endfunction

    function logic [63:0] word(int w);
      logic [63:0] v;
      if (w == 0) begin
        return 64'(make_delim(len_t'(len), err));
      end
      v = '0;
      for (int b = 0; b < 8; b++) begin
        int i;
        i = (w - 1) * 8 + b;
        if (i < len) begin
          v[b*8+:8] = data(i);
        end
      end
      return v;
    endfunction
  endclass

  // ==========================================================================
  // Cells
  // ==========================================================================

  class cell_c;
    int             src;
    int             seq;
    int             port;
    int             cls;
    int             fcc;
    int             first_off;
    int             fill;
    bit             prev_valid;
    int             prev_port;
    int             prev_cls;
    int             prev_fcc;
    bit             prev2_valid;
    int             prev2_port;
    int             prev2_cls;
    bit             void_cell;
    bit             lost;
    bit             named;
    bit             orphan;
    logic    [63:0] words       [PayloadWords];
    packet_c        word_packet [PayloadWords];
    packet_c        touched     [           $];
    longint         t;
    int             index;

    function fl_rcell_t to_rcell();
      fl_rcell_t r;
      int        pos;
      int        n;
      r                 = '0;
      r.hdr.ctype       = CELL_DATA;
      r.hdr.src         = card_t'(src);
      r.hdr.dst         = '0;
      r.hdr.seq         = seq_t'(seq);
      r.hdr.port        = port_t'(port);
      r.hdr.cls         = class_t'(cls);
      r.hdr.fcc         = fcc_t'(fcc);
      r.hdr.first_off   = word_idx_t'(first_off);
      r.hdr.fill        = word_idx_t'(fill);
      r.hdr.prev_valid  = prev_valid;
      r.hdr.prev_port   = port_t'(prev_port);
      r.hdr.prev_cls    = class_t'(prev_cls);
      r.hdr.prev_fcc    = fcc_t'(prev_fcc);
      r.hdr.prev2_valid = prev2_valid;
      r.hdr.prev2_port  = port_t'(prev2_port);
      r.hdr.prev2_cls   = class_t'(prev2_cls);
      r.hdr.void_cell   = void_cell;
      for (int w = 0; w < PayloadWords; w++) begin
        r.payload[w*64+:64] = words[w];
      end
      // record starts as the link receiver parses them
      pos = first_off;
      n   = 0;
      while (first_off != 31 && pos < fill && n < MaxRecStarts) begin
        fl_delim_t d;
        d                = fl_delim_t'(words[pos]);
        r.recs[n].valid  = 1'b1;
        r.recs[n].err    = d.err || !delim_ok(d);
        r.recs[n].offset = word_idx_t'(pos);
        r.recs[n].len    = d.len;
        pos              = pos + 1 + (int'(d.len) + 7) / 8;
        n++;
      end
      return r;
    endfunction
  endclass

  // ==========================================================================
  // One flow: packets packed into cells of 30 words
  // ==========================================================================

  class flow_c;
    int      src;
    int      port;
    int      cls;
    int      fcc;
    packet_c pending        [$];
    packet_c all            [$];
    int      word_in_record;

    function new(int src, int port, int cls);
      this.src  = src;
      this.port = port;
      this.cls  = cls;
      this.fcc  = $urandom_range(255);
    endfunction

    function bit has_data();
      return pending.size() != 0;
    endfunction

    // A cell may end early at a record start, as a sealed tail page does
    function cell_c next_cell(int seal_percent);
      cell_c c;
      if (pending.size() == 0) begin
        return null;
      end
      c           = new();
      c.src       = src;
      c.port      = port;
      c.cls       = cls;
      c.fcc       = fcc;
      c.first_off = 31;
      c.fill      = 0;
      fcc         = (fcc + 1) % 256;
      while (c.fill < PayloadWords && pending.size() != 0) begin
        packet_c p;
        p = pending[0];
        if (word_in_record == 0) begin
          if (c.fill > 0 && $urandom_range(99) < seal_percent) begin
            break;
          end
          if (c.first_off == 31) begin
            c.first_off = c.fill;
          end
        end
        if (c.touched.size() == 0 || c.touched[$] != p) begin
          c.touched.push_back(p);
        end
        c.words[c.fill]       = p.word(word_in_record);
        c.word_packet[c.fill] = p;
        c.fill++;
        word_in_record++;
        if (word_in_record == p.record_words()) begin
          word_in_record = 0;
          void'(pending.pop_front());
        end
      end
      for (int w = c.fill; w < PayloadWords; w++) begin
        c.words[w] = '0;
      end
      return c;
    endfunction
  endclass

  // ==========================================================================
  // Traffic of many sources toward one card
  // ==========================================================================

  class traffic_c;
    int    sources;
    flow_c flows[int];
    int    next_seq[int];
    cell_c last_cell[int];
    cell_c cells          [$];
    int    key_q;
    int    seal_percent;

    function new(int sources);
      this.sources      = sources;
      this.key_q        = 1;
      this.seal_percent = 5;
    endfunction

    function int flow_id(int src, int port, int cls);
      return (src << 6) | (port << 3) | cls;
    endfunction

    function flow_c flow (int src, int port, int cls);
      int id;
      id = flow_id(src, port, cls);
      if (!flows.exists(id)) begin
        flows[id] = new(src, port, cls);
      end
      return flows[id];
    endfunction

    function packet_c add_packet(int src, int port, int cls, int len, bit err);
      packet_c p;
      flow_c   f;
      f = flow (src, port, cls);
      p = new(key_q, src, port, cls, len, err);
      key_q++;
      p.index = f.all.size();
      f.pending.push_back(p);
      f.all.push_back(p);
      return p;
    endfunction

    // Next cell of one flow, stamped with the source's sequence number
    function cell_c emit(int src, int port, int cls);
      flow_c f;
      cell_c c;
      f = flow (src, port, cls);
      c = f.next_cell(seal_percent);
      if (c == null) begin
        return null;
      end
      if (!next_seq.exists(src)) begin
        next_seq[src] = 0;
      end
      c.seq         = next_seq[src];
      next_seq[src] = (next_seq[src] + 1) % 16384;
      if (last_cell.exists(src)) begin
        c.prev_valid = 1'b1;
        c.prev_port = last_cell[src].port;
        c.prev_cls = last_cell[src].cls;
        c.prev_fcc = last_cell[src].fcc;
        c.prev2_valid = last_cell[src].prev_valid;
        c.prev2_port = last_cell[src].prev_port;
        c.prev2_cls = last_cell[src].prev_cls;
      end
      last_cell[src] = c;
      c.index        = cells.size();
      cells.push_back(c);
      return c;
    endfunction

    // Every cell a flow has queued, one flow at a time in random turns
    function void emit_all(int src, int port, int cls);
      while (emit(src, port, cls) != null) begin
          end
    endfunction

    function fl_seqinfo_t seqinfo(int src);
      fl_seqinfo_t s;
      s          = '0;
      s.src      = card_t'(src);
      s.next_seq = seq_t'(next_seq.exists(src) ? next_seq[src] : 0);
      if (last_cell.exists(src)) begin
        s.prev_valid = 1'b1;
        s.prev_port = port_t'(last_cell[src].port);
        s.prev_cls = class_t'(last_cell[src].cls);
        s.prev_fcc = fcc_t'(last_cell[src].fcc);
        s.prev2_valid = last_cell[src].prev_valid;
        s.prev2_port = port_t'(last_cell[src].prev_port);
        s.prev2_cls = class_t'(last_cell[src].prev_cls);
      end
      return s;
    endfunction

    // Packets touched by a lost or void cell, or errored, are removed
    function void mark_removed();
      foreach (cells[i]) begin
        if (cells[i].lost || cells[i].void_cell) begin
          foreach (cells[i].touched[k]) begin
            cells[i].touched[k].removed = 1'b1;
            if (cells[i].lost) begin
              cells[i].touched[k].lost_hit = 1'b1;
            end else begin
              cells[i].touched[k].void_hit = 1'b1;
            end
          end
        end
      end
      foreach (flows[id]) begin
        foreach (flows[id].all[k]) begin
          if (flows[id].all[k].err) begin
            flows[id].all[k].removed = 1'b1;
          end
        end
      end
    endfunction

    // A lost cell is named by the next cell of its source (prev fields, and
    // counted) or by the one after when the next is lost too (prev2 fields,
    // counted later by the flow's gap). At the end of the traffic the control
    // cell names the last two. A lost cell followed by two lost cells names
    // no flow.
    function void name_losses(bit info_at_end);
      cell_c next1[int];
      cell_c next2[int];
      for (int i = cells.size() - 1; i >= 0; i--) begin
        cell_c c;
        c = cells[i];
        if (c.lost) begin
          c.named  = 1'b0;
          c.orphan = 1'b0;
          if (!next1.exists(c.src)) begin
            c.named = info_at_end;
          end else if (!next1[c.src].lost) begin
            c.named = next1[c.src].prev_valid;
          end else if (!next2.exists(c.src)) begin
            c.orphan = !info_at_end;
          end else begin
            c.orphan = next2[c.src].lost;
          end
        end
        if (next1.exists(c.src)) begin
          next2[c.src] = next1[c.src];
        end
        next1[c.src] = c;
      end
    endfunction

    // A lost cell that names no flow removes every packet of its source
    // that is open across it as well
    function void mark_orphans(bit info_at_end);
      int      first_at[int];
      int      last_at [int];
      packet_c by_key  [int];
      name_losses(info_at_end);
      foreach (cells[i]) begin
        foreach (cells[i].touched[k]) begin
          packet_c p;
          p = cells[i].touched[k];
          if (!first_at.exists(p.key)) begin
            first_at[p.key] = i;
            by_key[p.key]   = p;
          end
          last_at[p.key] = i;
        end
      end
      foreach (cells[i]) begin
        if (cells[i].lost && cells[i].orphan) begin
          foreach (first_at[key]) begin
            if (by_key[key].src == cells[i].src && first_at[key] < i && last_at[key] > i) begin
              by_key[key].removed = 1'b1;
            end
          end
        end
      end
    endfunction

    function int count_delivered();
      int n;
      n = 0;
      foreach (flows[id]) begin
        foreach (flows[id].all[k]) begin
          n += !flows[id].all[k].removed;
        end
      end
      return n;
    endfunction

    function int count_removed();
      int n;
      n = 0;
      foreach (flows[id]) begin
        foreach (flows[id].all[k]) begin
          n += flows[id].all[k].removed;
        end
      end
      return n;
    endfunction
  endclass

  // ==========================================================================
  // Expected packets per flow, consumed in order by a scoreboard
  // ==========================================================================

  class scoreboard_c;
    packet_c expect_q[int][$];
    int      delivered;
    int      errors;

    function void load(traffic_c t);
      foreach (t.flows[id]) begin
        foreach (t.flows[id].all[k]) begin
          if (!t.flows[id].all[k].removed) begin
            expect_q[id].push_back(t.flows[id].all[k]);
          end
        end
      end
    endfunction

    function void clear();
      expect_q.delete();
    endfunction

    // One packet added while traffic runs
    function void add(packet_c p);
      expect_q[(p.src<<6)|(p.port<<3)|p.cls].push_back(p);
    endfunction

    function int outstanding();
      int n;
      n = 0;
      foreach (expect_q[id]) begin
        n += expect_q[id].size();
      end
      return n;
    endfunction

    // A packet seen at the output, as bytes
    function bit check(int src, int port, int cls, byte bytes[$], output string why);
      int      id;
      packet_c p;
      id = (src << 6) | (port << 3) | cls;
      if (!expect_q.exists(id) || expect_q[id].size() == 0) begin
        why = $sformatf("unexpected packet of %0d bytes on flow %0d/%0d/%0d", bytes.size(), src,
                        port, cls);
        return 0;
      end
      p = expect_q[id].pop_front();
      if (bytes.size() != p.len) begin
        why = $sformatf(
            "flow %0d/%0d/%0d packet %0d: %0d bytes, expected %0d",
            src,
            port,
            cls,
            p.index,
            bytes.size(),
            p.len
        );
        return 0;
      end
      foreach (bytes[i]) begin
        if (bytes[i] != p.data(i)) begin
          why = $sformatf(
              "flow %0d/%0d/%0d packet %0d: byte %0d is %02x, expected %02x",
              src,
              port,
              cls,
              p.index,
              i,
              bytes[i],
              p.data(
                  i
              )
          );
          return 0;
        end
      end
      delivered++;
      return 1;
    endfunction
  endclass

  // Cells in send order: each cell moved by up to `skew` places
  function automatic void shuffle(ref cell_c cells[$], input int skew, input int spacing);
    foreach (cells[i]) begin
      cells[i].t = longint'(i) * spacing + $urandom_range(skew);
    end
    cells.sort() with (item.t);
  endfunction

  // ==========================================================================
  // Port readiness behind the registered line output
  // ==========================================================================

  // Ports whose ready a packet start may rest on after this cycle: seen in
  // the cycle before its beat was first offered, or while the beat ahead of
  // it waited, each time with no segment of the port on the line
  function automatic logic [NumPorts-1:0] ready_seen_next(logic [NumPorts-1:0] seen,
                                                          logic [NumPorts-1:0] port_ready,
                                                          logic valid, logic held,
                                                          fl_line_beat_t beat);
    logic [NumPorts-1:0] beat_ports = '0;
    for (int k = 0; k < 2; k++) begin
      if (beat.seg[k].valid) beat_ports[beat.seg[k].user.port] = 1'b1;
    end
    if (!valid) return port_ready;
    if (!held) return port_ready & ~beat_ports;
    return seen | (port_ready & ~beat_ports);
  endfunction

endpackage
