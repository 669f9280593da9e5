// ============================================================================
// fl_tb_source.sv : packet-processor stimulus on the line receive stream
// ============================================================================

module fl_tb_source #(
  parameter int FIC = 0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  output logic                  line_rx_valid,
  input  logic                  line_rx_ready,
  output fl_pkg::fl_line_beat_t line_rx
);

  import fl_tb_pkg::*;

  localparam int SegBytes = 64;
  localparam int Overhead = 20;
  localparam real TokenCap = 4.0 * 9236.0;

  // ==========================================================================
  // State
  // ==========================================================================

  real            tokens;
  byte unsigned   pkt_bytes[];
  int             pkt_len;
  int             pkt_off;
  bit             pkt_open;
  fl_pkg::fl_user_t pkt_user;
  int             offered;
  int             offered_bytes;
  int             runts_sent;
  int             oversize_sent;
  int             gen_count;
  bit             reset_held;
  int             adm_drops[3];

  // ==========================================================================
  // Packet choice
  // ==========================================================================

  // Packets of the hole_pair test from FIC 0 to the second card: flow A
  // (port 0), flow B (port 1), then one more of each once the check is done
  localparam int ScriptPort[5] = '{0, 1, 0, 1, 0};
  localparam int ScriptLen[5] = '{472, 1000, 472, 1000, 200};
  int script_step = 0;

  function automatic bit script_due();
    if (FIC != 0 || script_step >= 5) return 1'b0;
    case (script_step)
      0: return 1'b1;
      1: return fl_tb_cfg::pair_gap == 0 ||
                (fl_tb_cfg::pair_a_time >= 0 && fl_tb_cfg::now >= fl_tb_cfg::pair_a_time + fl_tb_cfg::pair_gap);
      default: return fl_tb_cfg::pair_done >= 0 && fl_tb_cfg::now >= fl_tb_cfg::pair_done + 2000;
    endcase
  endfunction

  function automatic bit sends();
    if (fl_tb_cfg::sources_stop != 0) return 1'b0;
    if (fl_tb_cfg::pair_fcc >= 0) return script_due();
    if (fl_tb_cfg::packets > 0 && gen_count >= fl_tb_cfg::packets) return 1'b0;
    if (fl_tb_cfg::test == "incast") return FIC >= 1 && FIC <= fl_tb_cfg::sources;
    if (fl_tb_cfg::test == "late_grant_down" || fl_tb_cfg::test == "peer_restart") return FIC == 0;
    if (fl_tb_cfg::test == "place_stall") return FIC == 0 && fl_tb_cfg::now >= fl_tb_stall::line_from;
    if (fl_tb_cfg::test == "strict_wait") return FIC == fl_tb_strict::source ? fl_tb_strict::due() : FIC != 0;
    return 1'b1;
  endfunction

  function automatic int pick_size(output int kind);
    kind = KindNormal;
    if (fl_tb_cfg::runts > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::runts) begin
      kind = KindRunt;
      return $urandom_range(63, 1);
    end
    if (fl_tb_cfg::oversize > 0.0 && fl_tb_cfg::urand() < fl_tb_cfg::oversize) begin
      kind = KindOversize;
      return $urandom_range(12000, 9217);
    end
    if (fl_tb_cfg::size_list.size() > 0)
      return fl_tb_cfg::size_list[$urandom_range(fl_tb_cfg::size_list.size() - 1, 0)];
    return $urandom_range(fl_tb_cfg::size_max, fl_tb_cfg::size_min);
  endfunction

  // Uniform traffic gives every port of every card the same share of the
  // source's bytes. Each packet goes to the port offered the fewest bytes
  // so far, ties taken in turn.
  longint share_bytes[8][8];
  int     share_next = 0;

  function automatic int pick_share();
    int count = fl_tb_cfg::fics * 8;
    int best = -1;
    for (int k = 0; k < count; k++) begin
      int i = (share_next + k) % count;
      if (best < 0 || share_bytes[i/8][i%8] < share_bytes[best/8][best%8]) best = i;
    end
    share_next = (best + 1) % count;
    return best;
  endfunction

  // The removed card sends to the other cards only, and the first FIC sends
  // it half of its packets, more than one link can carry
  function automatic int removed_card_dst();
    int removed = fl_tb_cfg::reach_card;
    int pick;
    if (FIC == 0 && FIC != removed && fl_tb_cfg::urand() < 0.5) return fl_tb_cfg::cards[removed];
    do pick = $urandom_range(fl_tb_cfg::fics - 1, 0); while (FIC == removed && pick == removed);
    return fl_tb_cfg::cards[pick];
  endfunction

  task automatic start_packet();
    int card;
    int port;
    int cls;
    int kind;
    int number;
    int adm;
    int src_card = fl_tb_cfg::cards[FIC];
    longint word;

    if (fl_tb_cfg::test == "incast") begin
      card = fl_tb_cfg::cards[0];
      port = fl_tb_cfg::port;
    end else if (fl_tb_cfg::test == "uniform") begin
      int share = pick_share();
      card = fl_tb_cfg::cards[share/8];
      port = share % 8;
    end else if (fl_tb_cfg::test == "removed_card") begin
      card = removed_card_dst();
      port = $urandom_range(7, 0);
    end else if (fl_tb_cfg::test == "place_stall") begin
      card = fl_tb_stall::card();
      port = $urandom_range(7, 0);
    end else begin
      card = fl_tb_cfg::cards[$urandom_range(fl_tb_cfg::fics - 1, 0)];
      port = $urandom_range(7, 0);
    end
    cls = $urandom_range(fl_tb_cfg::classes - 1, 0);
    if (fl_tb_cfg::fixed_dst >= 0) card = fl_tb_cfg::cards[fl_tb_cfg::fixed_dst];
    if (fl_tb_cfg::fixed_port >= 0) port = fl_tb_cfg::fixed_port;
    if (fl_tb_cfg::fixed_class >= 0) cls = fl_tb_cfg::fixed_class;

    pkt_len = pick_size(kind);
    if (fl_tb_cfg::test == "strict_wait" && FIC == fl_tb_strict::source) begin
      cls = $urandom_range(7, 6);
      pkt_len = $urandom_range(512, 64);
    end
    if (fl_tb_cfg::test == "uniform") share_bytes[fl_tb_cfg::card_fic(card)][port] += pkt_len + Overhead;
    if (fl_tb_cfg::pair_fcc >= 0) begin
      card = fl_tb_cfg::cards[1];
      port = ScriptPort[script_step];
      cls  = 0;
      kind = KindNormal;
      pkt_len = ScriptLen[script_step];
      script_step++;
    end
    number = fl_model_offer(FIC, card, port, cls, pkt_len, kind, fl_tb_cfg::now);
    if (fl_tb_cfg::test == "strict_wait" && FIC == fl_tb_strict::source) fl_tb_strict::offer(cls, number);
    adm = fl_model_adm_last();
    if (kind == KindNormal && fl_tb_cfg::card_fic(card) >= 0 && fl_tb_cfg::offer_wait[FIC][fl_tb_cfg::card_fic(card)] < 0)
      fl_tb_cfg::offer_wait[FIC][fl_tb_cfg::card_fic(card)] = fl_tb_cfg::now;
    if (adm >= 0 && (adm & 15) == AdmDrop)
      for (int r = 0; r < 3; r++) if (adm[4+r]) adm_drops[r]++;
    pkt_bytes = new[pkt_len];
    for (int k = 0; 8 * k < pkt_len; k++) begin
      word = fl_model_word(src_card, card, port, cls, number, k);
      for (int b = 0; b < 8 && 8 * k + b < pkt_len; b++) pkt_bytes[8*k+b] = word[8*b+:8];
    end
    pkt_user.card = card[6:0];
    pkt_user.port = port[2:0];
    pkt_user.cls  = cls[2:0];
    pkt_off  = 0;
    pkt_open = 1'b1;
    tokens -= real'(pkt_len + Overhead);
    if (fl_tb_cfg::card_fic(card) >= 0) begin
      if (fl_tb_cfg::now < fl_tb_cfg::window_start)
        fl_tb_cfg::offered_early[fl_tb_cfg::card_fic(card)][port] += pkt_len + Overhead;
      else if (fl_tb_cfg::now < fl_tb_cfg::window_end)
        fl_tb_cfg::offered_window[fl_tb_cfg::card_fic(card)][port] += pkt_len + Overhead;
    end
    offered++;
    gen_count++;
    offered_bytes += pkt_len;
    fl_tb_cfg::words_in[FIC] += 1 + (pkt_len + 7) / 8;
    if (fl_tb_cfg::test == "place_stall") fl_tb_stall::offered(fl_tb_cfg::card_fic(card), pkt_len);
    fl_tb_cfg::line_packets[FIC]++;
    if (kind == KindRunt) runts_sent++;
    if (kind == KindOversize) oversize_sent++;
  endtask

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  task automatic next_beat(bit forced = 1'b0);
    fl_pkg::fl_line_beat_t beat = '0;
    for (int s = 0; s < 2; s++) begin
      int count;
      if (!pkt_open) begin
        if ((tokens >= 0.0 || (forced && s == 0)) && sends()) start_packet();
        else break;
      end
      count = pkt_len - pkt_off;
      if (count > SegBytes) count = SegBytes;
      beat.seg[s].valid = 1'b1;
      beat.seg[s].sop   = pkt_off == 0;
      beat.seg[s].eop   = pkt_off + count == pkt_len;
      beat.seg[s].empty = beat.seg[s].eop ? 6'(SegBytes - count) : 6'd0;
      beat.seg[s].user  = pkt_off == 0 ? pkt_user : '0;
      for (int b = 0; b < count; b++) beat.seg[s].data[8*b+:8] = pkt_bytes[pkt_off+b];
      pkt_off += count;
      if (pkt_off == pkt_len) pkt_open = 1'b0;
    end
    line_rx       <= beat;
    line_rx_valid <= beat.seg[0].valid || beat.seg[1].valid;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n && fl_tb_cfg::reset_offer != 0) begin
      // offer a packet start all through the reset; it must be taken in the
      // first cycle after it
      if (!reset_held) begin
        pkt_open = 1'b0;
        reset_held = 1'b1;
        next_beat(1'b1);
      end
    end else if (!rst_n) begin
      line_rx_valid <= 1'b0;
      line_rx       <= '0;
      pkt_open = 1'b0;
    end else begin
      reset_held = 1'b0;
      // strict_wait gives its load in parts of a port's rate
      tokens += fl_tb_cfg::load * (fl_tb_cfg::test == "strict_wait" ? real'(fl_tb_cfg::port_rate) / 65536.0 : LineBytesPerCycle);
      if (tokens > TokenCap) tokens = TokenCap;
      if (!line_rx_valid || line_rx_ready) next_beat();
    end
  end

  initial begin
    tokens        = 0.0;
    pkt_open      = 1'b0;
    offered       = 0;
    offered_bytes = 0;
    gen_count     = 0;
    reset_held    = 1'b0;
    runts_sent    = 0;
    oversize_sent = 0;
    for (int r = 0; r < 3; r++) adm_drops[r] = 0;
    for (int g = 0; g < 8; g++) for (int p = 0; p < 8; p++) share_bytes[g][p] = 0;
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  fl_tb_cover_event #(.NAME("err_runt")) u_cov_runt (.clk(clk), .count(runts_sent));
  fl_tb_cover_event #(.NAME("err_oversize")) u_cov_oversize (.clk(clk), .count(oversize_sent));
  fl_tb_cover_event #(.NAME("adm_drop_voq")) u_cov_adm_voq (.clk(clk), .count(adm_drops[0]));
  fl_tb_cover_event #(.NAME("adm_drop_pool")) u_cov_adm_pool (.clk(clk), .count(adm_drops[1]));
  fl_tb_cover_event #(.NAME("adm_drop_reserve")) u_cov_adm_reserve (.clk(clk), .count(adm_drops[2]));

endmodule
