// ============================================================================
// fl_fic.sv : behavioural loopback stand-in for testbench bring-up
// ============================================================================

module fl_fic #(
  parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  fl_pkg::card_t         card_id,
  output logic                  irq,
  input  logic                  line_rx_valid,
  output logic                  line_rx_ready,
  input  fl_pkg::fl_line_beat_t line_rx,
  output logic                  line_tx_valid,
  input  logic                  line_tx_ready,
  output fl_pkg::fl_line_beat_t line_tx,
  input  logic [7:0]            tx_port_ready,
  input  logic [7:0]            link_up,
  input  logic [7:0]            link_rx_valid,
  output logic [7:0]            link_rx_ready,
  input  logic [7:0][255:0]     link_rx_data,
  output logic [7:0]            link_tx_valid,
  input  logic [7:0]            link_tx_ready,
  output logic [7:0][255:0]     link_tx_data,
  output logic [1:0]            mem_awvalid,
  input  logic [1:0]            mem_awready,
  output logic [1:0][6:0]       mem_awid,
  output logic [1:0][31:0]      mem_awaddr,
  output logic [1:0][7:0]       mem_awlen,
  output logic [1:0][2:0]       mem_awsize,
  output logic [1:0][1:0]       mem_awburst,
  output logic [1:0]            mem_wvalid,
  input  logic [1:0]            mem_wready,
  output logic [1:0][1023:0]    mem_wdata,
  output logic [1:0][127:0]     mem_wstrb,
  output logic [1:0]            mem_wlast,
  input  logic [1:0]            mem_bvalid,
  output logic [1:0]            mem_bready,
  input  logic [1:0][6:0]       mem_bid,
  input  logic [1:0][1:0]       mem_bresp,
  output logic [1:0]            mem_arvalid,
  input  logic [1:0]            mem_arready,
  output logic [1:0][6:0]       mem_arid,
  output logic [1:0][31:0]      mem_araddr,
  output logic [1:0][7:0]       mem_arlen,
  output logic [1:0][2:0]       mem_arsize,
  output logic [1:0][1:0]       mem_arburst,
  input  logic [1:0]            mem_rvalid,
  output logic [1:0]            mem_rready,
  input  logic [1:0][6:0]       mem_rid,
  input  logic [1:0][1023:0]    mem_rdata,
  input  logic [1:0][1:0]       mem_rresp,
  input  logic [1:0]            mem_rlast,
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [15:0]           paddr,
  input  logic [31:0]           pwdata,
  input  logic [3:0]            pstrb,
  input  logic [2:0]            pprot,
  output logic                  pready,
  output logic [31:0]           prdata,
  output logic                  pslverr
);

  import "DPI-C" function int fl_tb_hcs(input bit [2047:0] cell_bits);
  import "DPI-C" function int fl_tb_crc(input bit [2047:0] cell_bits);
  import "DPI-C" function void fl_tb_cell_seal(inout bit [2047:0] cell_bits);

  typedef bit [63:0] word_t;

  typedef struct {
    int          port;
    int          src;
    int          cls;
    byte unsigned data[$];
  } pkt_t;

  typedef struct {
    word_t words[$];
    int    starts[$];
    int    base;
    int    fcc;
    longint last;
  } voq_t;

  typedef struct {
    int     fcc;
    int     rem;
    bit     discard;
    bit     err;
    int     len;
    byte unsigned data[$];
  } flow_t;

  int          edges;
  longint      cycle;
  bit          live;

  // ingress
  byte unsigned rx_bytes[$];
  bit          rx_open;
  fl_pkg::fl_user_t rx_user;
  voq_t        voqs[int];
  int          seq_to[128];
  bit [20:0]   prev_to[128];
  bit [2047:0] link_q[8][$];
  bit [2047:0] tx_cell[8];
  int          tx_beat[8];
  int          spray_next;

  // egress
  bit [2047:0] rx_cell[8];
  int          rx_beat[8];
  bit          rx_sync[8];
  bit          fc[8];
  bit [2047:0] reseq[128][int];
  int          head[128];
  longint      hole_since[128];
  flow_t       flows[int];
  pkt_t        port_q[8][$];
  pkt_t        tx_pkt;
  int          tx_off;
  bit          tx_busy;
  int          port_rr;

  // counters
  int          cnt_rx_packets;
  int          cnt_malformed;
  int          cnt_truncated;
  int          cnt_crc[8];
  int          cnt_timeout;
  int          cnt_discard;
  int          cnt_tx_packets[8];
  int          cnt_tx_bytes[8];
  int          cnt_data_tx;

  assign irq = 1'b0;
  assign mem_awvalid = '0;
  assign mem_awid = '0;
  assign mem_awaddr = '0;
  assign mem_awlen = '0;
  assign mem_awsize = '0;
  assign mem_awburst = '0;
  assign mem_wvalid = '0;
  assign mem_wdata = '0;
  assign mem_wstrb = '0;
  assign mem_wlast = '0;
  assign mem_arvalid = '0;
  assign mem_arid = '0;
  assign mem_araddr = '0;
  assign mem_arlen = '0;
  assign mem_arsize = '0;
  assign mem_arburst = '0;
  assign mem_bready = {2{live}};
  assign mem_rready = {2{live}};
  assign line_rx_ready = live;
  assign link_rx_ready = {8{live}};

  // ==========================================================================
  // Ingress
  // ==========================================================================

  task automatic enqueue(fl_pkg::fl_user_t user, bit err);
    int    key = {user.card, user.port, user.cls};
    int    len = rx_bytes.size();
    word_t delim;
    if (!voqs.exists(key)) begin
      voqs[key].base = 0;
      voqs[key].fcc  = 0;
    end
    delim = '0;
    delim[13:0]  = 14'(len);
    delim[14]    = err;
    delim[63:48] = 16'hD1E5 ^ {1'b0, err, 14'(len)};
    voqs[key].starts.push_back(voqs[key].base + voqs[key].words.size());
    voqs[key].words.push_back(delim);
    for (int k = 0; 8 * k < len; k++) begin
      word_t w = '0;
      for (int b = 0; b < 8 && 8 * k + b < len; b++) w[8*b+:8] = rx_bytes[8*k+b];
      voqs[key].words.push_back(w);
    end
    voqs[key].last = cycle;
  endtask

  task automatic take_rx(fl_pkg::fl_line_beat_t beat);
    for (int s = 0; s < 2; s++) begin
      fl_pkg::fl_seg_t seg = beat.seg[s];
      int count;
      if (!seg.valid) continue;
      if (seg.sop) begin
        rx_open = 1'b1;
        rx_user = seg.user;
        rx_bytes.delete();
        cnt_rx_packets++;
      end else if (!rx_open) begin
        cnt_malformed++;
        continue;
      end
      count = seg.eop ? 64 - int'(seg.empty) : 64;
      for (int b = 0; b < count; b++) rx_bytes.push_back(seg.data[8*b+:8]);
      if (seg.eop) begin
        rx_open = 1'b0;
        if (seg.sop && rx_bytes.size() < 64) cnt_malformed++;
        else if (rx_bytes.size() > 9216) begin
          cnt_truncated++;
          while (rx_bytes.size() > 9216) void'(rx_bytes.pop_back());
          enqueue(rx_user, 1'b1);
        end else enqueue(rx_user, 1'b0);
      end
    end
  endtask

  task automatic make_cell();
    foreach (voqs[key]) begin
      int fill = voqs[key].words.size();
      if (fill == 0) continue;
      if (fill >= 30 || cycle - voqs[key].last > 48) begin
        bit [2047:0]   cell_bits = '0;
        fl_pkg::fl_hdr_t hdr = '0;
        int            dst = key >> 6;
        int            first = 31;
        int            link;
        if (fill > 30) fill = 30;
        while (voqs[key].starts.size() > 0 && voqs[key].starts[0] < voqs[key].base + fill) begin
          if (first == 31) first = voqs[key].starts[0] - voqs[key].base;
          void'(voqs[key].starts.pop_front());
        end
        hdr.ctype      = fl_pkg::CELL_DATA;
        hdr.src        = card_id;
        hdr.dst        = 7'(dst);
        hdr.seq        = 14'(seq_to[dst]);
        hdr.port       = 3'(key >> 3);
        hdr.cls        = 3'(key);
        hdr.fcc        = 8'(voqs[key].fcc);
        hdr.first_off  = 5'(first);
        hdr.fill       = 5'(fill);
        {hdr.prev_valid, hdr.prev_port, hdr.prev_cls, hdr.prev_fcc} = {prev_to[dst][20], prev_to[dst][13:0]};
        prev_to[dst]   = {1'b1, 6'b0, hdr.port, hdr.cls, hdr.fcc};
        seq_to[dst]    = (seq_to[dst] + 1) % 16384;
        voqs[key].fcc  = (voqs[key].fcc + 1) % 256;
        cell_bits[95:0] = hdr;
        for (int w = 0; w < fill; w++) cell_bits[96+64*w+:64] = voqs[key].words.pop_front();
        voqs[key].base += fill;
        fl_tb_cell_seal(cell_bits);
        link = -1;
        for (int i = 0; i < 8; i++) begin
          int l = (spray_next + i) % 8;
          if (link_up[l] && !fc[l] && link_q[l].size() < 4) begin
            link = l;
            break;
          end
        end
        if (link < 0) begin
          // no link free: put the cell back by undoing nothing; it is simply retried
          link = spray_next;
        end
        spray_next = (link + 1) % 8;
        link_q[link].push_back(cell_bits);
        cnt_data_tx++;
        return;
      end
    end
  endtask

  // ==========================================================================
  // Egress
  // ==========================================================================

  function automatic int flow_key(int src, int port, int cls);
    return (src << 6) | (port << 3) | cls;
  endfunction

  task automatic lose_flow(int key);
    if (!flows.exists(key)) return;
    if (flows[key].rem > 0 && !flows[key].discard) cnt_discard++;
    flows[key].discard = 1'b1;
  endtask

  task automatic reassemble(bit [2047:0] cell_bits);
    fl_pkg::fl_hdr_t hdr = cell_bits[95:0];
    int key = flow_key(hdr.src, hdr.port, hdr.cls);
    int first = int'(hdr.first_off);
    if (!flows.exists(key)) begin
      flows[key].fcc = int'(hdr.fcc);
      flows[key].rem = 0;
      flows[key].discard = 1'b0;
    end
    if (flows[key].fcc != int'(hdr.fcc)) lose_flow(key);
    flows[key].fcc = (int'(hdr.fcc) + 1) % 256;
    for (int w = 0; w < int'(hdr.fill); w++) begin
      word_t word = cell_bits[96+64*w+:64];
      if (flows[key].discard && (first == 31 || w < first)) continue;
      if (flows[key].discard) begin
        flows[key].discard = 1'b0;
        flows[key].rem = 0;
      end
      if (flows[key].rem == 0) begin
        flows[key].len = int'(word[13:0]);
        flows[key].err = word[14];
        flows[key].rem = (flows[key].len + 7) / 8;
        flows[key].data.delete();
        continue;
      end
      for (int b = 0; b < 8 && flows[key].data.size() < flows[key].len; b++) flows[key].data.push_back(word[8*b+:8]);
      flows[key].rem--;
      if (flows[key].rem == 0) begin
        if (flows[key].err) cnt_discard++;
        else begin
          pkt_t p;
          p.port = hdr.port;
          p.src  = hdr.src;
          p.cls  = hdr.cls;
          p.data = flows[key].data;
          port_q[hdr.port].push_back(p);
        end
      end
    end
  endtask

  task automatic release_src(int src);
    while (reseq[src].exists(head[src])) begin
      bit [2047:0] cell_bits = reseq[src][head[src]];
      reseq[src].delete(head[src]);
      head[src] = (head[src] + 1) % 16384;
      reassemble(cell_bits);
      hole_since[src] = -1;
    end
    if (reseq[src].num() > 0 && hole_since[src] < 0) hole_since[src] = cycle;
  endtask

  task automatic check_holes();
    for (int src = 0; src < 128; src++) begin
      if (hole_since[src] >= 0 && cycle - hole_since[src] > 1024) begin
        int after = (head[src] + 1) % 16384;
        while (!reseq[src].exists(after)) after = (after + 1) % 16384;
        begin
          fl_pkg::fl_hdr_t next = reseq[src][after][95:0];
          if (next.prev_valid) lose_flow(flow_key(src, next.prev_port, next.prev_cls));
        end
        cnt_timeout += (after - head[src] + 16384) % 16384;
        head[src] = after;
        hole_since[src] = -1;
        release_src(src);
      end
    end
  endtask

  task automatic rx_link(int l, bit [255:0] beat);
    bit [2047:0] probe = '0;
    if (rx_beat[l] == 0) begin
      probe[255:0] = beat;
      if (!fl_tb_hcs(probe)) begin
        if (rx_sync[l]) cnt_crc[l]++;
        rx_sync[l] = 1'b0;
        return;
      end
    end
    rx_cell[l][rx_beat[l]*256+:256] = beat;
    rx_beat[l]++;
    if (rx_beat[l] == 8) begin
      fl_pkg::fl_hdr_t hdr;
      rx_beat[l] = 0;
      if (!fl_tb_crc(rx_cell[l])) begin
        if (rx_sync[l]) cnt_crc[l]++;
        return;
      end
      rx_sync[l] = 1'b1;
      hdr = rx_cell[l][95:0];
      fc[l] = hdr.fc;
      if (hdr.ctype == fl_pkg::CELL_DATA) begin
        reseq[hdr.src][int'(hdr.seq)] = rx_cell[l];
        release_src(hdr.src);
      end
    end
  endtask

  // ==========================================================================
  // Line transmit
  // ==========================================================================

  task automatic next_tx();
    fl_pkg::fl_line_beat_t beat = '0;
    for (int s = 0; s < 2; s++) begin
      int count;
      if (!tx_busy) begin
        for (int i = 0; i < 8; i++) begin
          int p = (port_rr + i) % 8;
          if (port_q[p].size() > 0 && tx_port_ready[p]) begin
            tx_pkt  = port_q[p].pop_front();
            tx_off  = 0;
            tx_busy = 1'b1;
            port_rr = (p + 1) % 8;
            cnt_tx_packets[p]++;
            cnt_tx_bytes[p] += tx_pkt.data.size();
            break;
          end
        end
        if (!tx_busy) break;
      end
      count = tx_pkt.data.size() - tx_off;
      if (count > 64) count = 64;
      beat.seg[s].valid = 1'b1;
      beat.seg[s].sop = tx_off == 0;
      beat.seg[s].eop = tx_off + count == tx_pkt.data.size();
      beat.seg[s].empty = beat.seg[s].eop ? 6'(64 - count) : 6'd0;
      if (tx_off == 0) begin
        beat.seg[s].user.card = 7'(tx_pkt.src);
        beat.seg[s].user.port = 3'(tx_pkt.port);
        beat.seg[s].user.cls = 3'(tx_pkt.cls);
      end
      for (int b = 0; b < count; b++) beat.seg[s].data[8*b+:8] = tx_pkt.data[tx_off+b];
      tx_off += count;
      if (tx_off == tx_pkt.data.size()) tx_busy = 1'b0;
    end
    line_tx       <= beat;
    line_tx_valid <= beat.seg[0].valid;
  endtask

  // ==========================================================================
  // Registers
  // ==========================================================================

  function automatic logic [31:0] reg_read(logic [15:0] addr, output bit err);
    err = 1'b0;
    if (addr == 16'h0000) return 32'h464C0100;
    if (addr == 16'h0004) return 32'(card_id);
    if (addr == 16'h1000) return cnt_rx_packets;
    if (addr == 16'h1004) return cnt_malformed;
    if (addr == 16'h1008) return cnt_truncated;
    if (addr >= 16'h1040 && addr < 16'h1060) return cnt_crc[(addr-16'h1040)>>2];
    if (addr == 16'h106C) return cnt_timeout;
    if (addr == 16'h1070) return cnt_discard;
    if (addr >= 16'h1080 && addr < 16'h10A0) return cnt_tx_packets[(addr-16'h1080)>>2];
    if (addr >= 16'h10A0 && addr < 16'h10C0) return cnt_tx_bytes[(addr-16'h10A0)>>2];
    if (addr == 16'h10EC) return cnt_data_tx;
    if (addr < 16'h0200 || (addr >= 16'h1000 && addr < 16'h1100)) return '0;
    err = 1'b1;
    return '0;
  endfunction

  task automatic link_cycle(int l);
    bit [2047:0] cell_bits;
    if (link_tx_valid[l] && link_tx_ready[l]) tx_beat[l] = (tx_beat[l] + 1) % 8;
    if (tx_beat[l] == 0 && (!link_tx_valid[l] || link_tx_ready[l])) begin
      cell_bits = '0;
      if (link_q[l].size() > 0) cell_bits = link_q[l].pop_front();
      else fl_tb_cell_seal(cell_bits);
      tx_cell[l] = cell_bits;
    end
    link_tx_valid[l] <= 1'b1;
    link_tx_data[l]  <= tx_cell[l][tx_beat[l]*256+:256];
  endtask

  bit reg_err;

  // ==========================================================================
  // Cycle
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges         <= 0;
      live          <= 1'b0;
      line_tx_valid <= 1'b0;
      link_tx_valid <= '0;
      pready        <= 1'b0;
      pslverr       <= 1'b0;
      prdata        <= '0;
      rx_open       = 1'b0;
      tx_busy       = 1'b0;
      voqs.delete();
      flows.delete();
      for (int i = 0; i < 128; i++) begin
        seq_to[i]     = 0;
        prev_to[i]    = '0;
        head[i]       = 0;
        hole_since[i] = -1;
        reseq[i].delete();
      end
      for (int l = 0; l < 8; l++) begin
        link_q[l].delete();
        port_q[l].delete();
        tx_beat[l] = 0;
        rx_beat[l] = 0;
        rx_sync[l] = 0;
        fc[l] = 0;
        cnt_crc[l] = 0;
        cnt_tx_packets[l] = 0;
        cnt_tx_bytes[l] = 0;
      end
      cnt_rx_packets = 0;
      cnt_malformed = 0;
      cnt_truncated = 0;
      cnt_timeout = 0;
      cnt_discard = 0;
      cnt_data_tx = 0;
      cycle = 0;
    end else begin
      cycle++;
      edges <= edges + 1;
      if (live) begin
        if (line_rx_valid) take_rx(line_rx);
        for (int l = 0; l < 8; l++) if (link_rx_valid[l]) rx_link(l, link_rx_data[l]);
        check_holes();
        make_cell();
        for (int l = 0; l < 8; l++) link_cycle(l);
        if (!line_tx_valid || line_tx_ready) next_tx();
        if (psel && penable && !pready) begin
          pready <= 1'b1;
          prdata <= reg_read(paddr, reg_err);
          pslverr <= reg_err;
        end else begin
          pready <= 1'b0;
          pslverr <= 1'b0;
        end
      end
      if (edges >= 1) live <= 1'b1;
    end
  end

endmodule
