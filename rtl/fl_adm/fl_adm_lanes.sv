// ============================================================================
// fl_adm_lanes.sv : per-lane admission and write planning
// ============================================================================

module fl_adm_lanes #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rx_t = fl_pkg::fl_rx_beat_t,
    parameter type seal_req_t = fl_pkg::fl_seal_req_t,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter int QueueCountW = 4,
    localparam int Banks = 2
) (
    // operation in stage 2
    input logic s2_valid,
    input logic s2_seal,
    input seal_req_t s2_seal_req,
    input rx_t s2_beat,
    input logic [fl_adm_pkg::Lanes-1:0] s2_done,
    input fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] s2_voq,
    input logic [fl_adm_pkg::Lanes-1:0] s2_bank,
    input logic [fl_adm_pkg::Lanes-1:0] s2_exists,
    input fl_adm_pkg::tail_t [fl_adm_pkg::Lanes-1:0] tail_base,
    input fl_adm_pkg::page_count_t [fl_adm_pkg::Lanes-1:0] freed_base,
    // open packet before and after the lanes
    input fl_adm_pkg::open_pkt_t open_in,
    output fl_adm_pkg::open_pkt_t open_out,
    // limits and resources
    input logic [fl_pkg::NumClasses-1:0][fl_pkg::PageW:0] voq_limit,
    input logic [1:0][fl_pkg::NumClasses-1:0] pool_room,
    input logic [1:0] free_room,
    input logic [fl_adm_pkg::Lanes-1:0] supply_valid,
    input fl_pkg::page_t [fl_adm_pkg::Lanes-1:0] supply_page,
    output logic [1:0] supply_take,
    input logic [2:0] event_space,
    input fl_pkg::commit_tag_t tag_next,
    input logic [fl_pkg::CommitTagW:0] tags_free,
    input logic [fl_adm_pkg::TagCount-1:0] tag_busy,
    input fl_adm_pkg::voq_idx_t [fl_adm_pkg::TagCount-1:0] tag_voq,
    input logic [1:0][QueueCountW-1:0] queue_space,
    // decisions
    output logic [fl_adm_pkg::Lanes-1:0] lane_go,
    output logic [fl_adm_pkg::Lanes-1:0][1:0] lane_alloc,
    output fl_pkg::class_t [fl_adm_pkg::Lanes-1:0] lane_alloc_cls,
    // tail writes of the lanes, valid whether or not the lane goes
    output logic [fl_adm_pkg::Lanes-1:0] lane_write,
    output fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] lane_write_voq,
    output fl_adm_pkg::tail_t [fl_adm_pkg::Lanes-1:0] lane_write_data,
    output logic tail_we[Banks],
    output fl_adm_pkg::voq_idx_t tail_wvoq[Banks],
    output fl_adm_pkg::tail_t tail_wdata[Banks],
    output logic [fl_adm_pkg::Lanes-1:0] event_valid,
    output fl_adm_pkg::page_event_t [fl_adm_pkg::Lanes-1:0] event_data,
    output logic [fl_adm_pkg::Lanes-1:0] tag_alloc,
    output fl_adm_pkg::voq_idx_t [fl_adm_pkg::Lanes-1:0] tag_alloc_voq,
    output logic [fl_adm_pkg::Lanes-1:0] beats_valid,
    output fl_pkg::commit_tag_t [fl_adm_pkg::Lanes-1:0] beats_tag,
    output logic [fl_adm_pkg::Lanes-1:0][1:0] beats_count,
    output logic [fl_adm_pkg::Lanes-1:0] end_valid,
    output fl_pkg::commit_tag_t [fl_adm_pkg::Lanes-1:0] end_tag,
    output commit_t [fl_adm_pkg::Lanes-1:0] end_info,
    output fl_adm_pkg::lane_plan_t [fl_adm_pkg::Lanes-1:0] plan,
    output fl_pkg::fl_adm_stat_t stat_d
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  // Open packet and pages taken after each lane, kept per lane so the lane
  // decisions stay out of the next lane's data path
  typedef struct packed {
    logic        active;
    logic        write;
    voq_idx_t    voq;
    logic        bank;
    commit_tag_t tag;
    page_t       page;
    word_idx_t   word;
    word_idx_t   first_off;
    page_count_t alloc;
    len_t        len;
    logic [5:0]  new_pages;
    page_t       first_page;
    logic        first_done;
    logic        first_carried;
    since_t      since;
    logic [1:0]  pages_used;
  } run_t;

  logic                         pkt_active;
  logic                         pkt_write;
  voq_idx_t                     pkt_voq;
  logic                         pkt_bank;
  commit_tag_t                  pkt_tag;
  page_t                        pkt_page;
  word_idx_t                    pkt_word;
  word_idx_t                    pkt_first_off;
  page_count_t                  pkt_alloc;
  len_t                         pkt_len;
  logic        [           5:0] pkt_new_pages;
  page_t                        pkt_first_page;
  logic                         pkt_first_done;
  logic                         pkt_first_carried;
  since_t                       pkt_since;
  int                           pages_used;
  int                           events_used;
  int                           tags_used;
  int                           emits_used;
  int                           port_used         [2];
  logic        [NumClasses-1:0] prior_class;

  // ==========================================================================
  // Lanes in segment order
  // ==========================================================================

  always_comb begin
    logic              chain;
    logic              forward_we;
    logic              forward_bank;
    voq_idx_t          forward_voq;
    tail_t             forward_data;
    run_t              start;
    run_t              snap           [Lanes];
    run_t              final_state;
    logic              prior_emit_acc;
    page_count_t       prior_alloc;
    logic        [1:0] prior_extra;
    logic              prior_pad;

    pkt_active        = open_in.active;
    pkt_write         = open_in.write;
    pkt_voq           = open_in.voq;
    pkt_bank          = open_in.bank;
    pkt_tag           = open_in.tag;
    pkt_page          = open_in.page;
    pkt_word          = open_in.word;
    pkt_first_off     = open_in.first_off;
    pkt_alloc         = open_in.alloc;
    pkt_len           = open_in.len;
    pkt_new_pages     = open_in.new_pages;
    pkt_first_page    = open_in.first_page;
    pkt_first_done    = open_in.first_done;
    pkt_first_carried = open_in.first_carried;
    pkt_since         = open_in.since;
    prior_emit_acc    = 1'b0;
    prior_alloc       = '0;
    prior_extra       = '0;
    prior_pad         = 1'b0;
    prior_class       = '0;
    lane_alloc        = '0;
    lane_write        = '0;
    lane_write_voq    = '0;
    lane_write_data   = '0;
    lane_alloc_cls    = '0;

    pages_used        = 0;
    events_used       = 0;
    tags_used         = 0;
    emits_used        = 0;
    port_used[0]      = 0;
    port_used[1]      = 0;
    lane_go           = '0;
    chain             = s2_valid;
    forward_we        = 1'b0;
    forward_voq       = '0;
    forward_bank      = 1'b0;
    forward_data      = '0;

    for (int b = 0; b < Banks; b++) begin
      tail_we[b]    = 1'b0;
      tail_wvoq[b]  = '0;
      tail_wdata[b] = '0;
    end
    event_valid   = '0;
    event_data    = '0;
    tag_alloc     = '0;
    tag_alloc_voq = '0;
    beats_valid   = '0;
    beats_tag     = '0;
    beats_count   = '0;
    end_valid     = '0;
    end_tag       = '0;
    end_info      = '0;
    plan          = '0;
    stat_d        = '0;

    for (int l = 0; l < Lanes; l++) begin
      // working copies, kept only if the lane proceeds
      logic              w_active;
      logic              w_write;
      voq_idx_t          w_voq;
      commit_tag_t       w_tag;
      page_t             w_page;
      word_idx_t         w_word;
      word_idx_t         w_first_off;
      page_count_t       w_alloc;
      len_t              w_len;
      logic        [5:0] w_new_pages;
      page_t             w_first_page;
      logic              w_first_done;
      logic              w_first_carried;
      since_t            w_since;
      logic              carry;
      logic              pad;
      page_t             pad_page;
      int                tag_beats;
      int                need_pages;
      int                need_events;
      int                need_tags;
      int                need_port       [2];
      logic              write_tail;
      voq_idx_t          write_voq;
      logic              write_bank;
      logic              w_bank;
      tail_t             write_data;
      logic              has_event;
      page_event_t       lane_event;
      page_event_t       pad_event;
      lane_plan_t        lane_plan;
      logic              lane_end;
      commit_t           lane_info;
      logic              lane_admit;
      logic              lane_drop;
      class_t            lane_cls;
      logic              fits;
      fl_rx_seg_t        seg;
      tail_t             tail;
      logic              tail_exists;
      logic              in_flight;
      logic              seal_ok;
      page_count_t       held;
      logic              forward_hit;
      logic              voq_room;
      page_count_t       start_alloc;
      lane_words_t       count;
      lane_words_t       room;
      lane_words_t       page_room;
      logic              complete;
      logic              page_cross;
      lane_words_t       spill;
      page_t             next_page;
      page_t             end_page;
      word_idx_t         end_word;
      len_t              length;
      int                beat_room;
      int                word_room;

      w_active        = pkt_active;
      w_write         = pkt_write;
      w_voq           = pkt_voq;
      w_bank          = pkt_bank;
      w_tag           = pkt_tag;
      w_page          = pkt_page;
      w_word          = pkt_word;
      w_first_off     = pkt_first_off;
      w_alloc         = pkt_alloc;
      w_len           = pkt_len;
      w_new_pages     = pkt_new_pages;
      w_first_page    = pkt_first_page;
      w_first_done    = pkt_first_done;
      w_first_carried = pkt_first_carried;
      w_since         = pkt_since;
      carry           = 1'b0;
      pad             = 1'b0;
      pad_page        = '0;
      tag_beats       = 0;
      need_pages      = 0;
      need_events     = 0;
      need_tags       = 0;
      need_port[0]    = 0;
      need_port[1]    = 0;
      write_tail      = 1'b0;
      write_voq       = '0;
      write_bank      = 1'b0;
      write_data      = '0;
      has_event       = 1'b0;
      lane_event      = '0;
      pad_event       = '0;
      lane_plan       = '0;
      lane_end        = 1'b0;
      lane_info       = '0;
      lane_admit      = 1'b0;
      lane_drop       = 1'b0;
      lane_cls        = '0;
      seg             = s2_beat.seg[l];
      in_flight       = 1'b0;
      seal_ok         = 1'b0;
      held            = '0;
      forward_hit     = 1'b0;
      voq_room        = 1'b0;
      start_alloc     = '0;
      count           = '0;
      room            = '0;
      page_room       = '0;
      complete        = 1'b0;
      page_cross      = 1'b0;
      spill           = '0;
      next_page       = '0;
      end_page        = '0;
      end_word        = '0;
      length          = '0;
      beat_room       = 0;
      word_room       = 0;

      // tail as read, or as lane 0 left it in this cycle
      tail            = tail_base[l];
      tail_exists     = s2_exists[l];
      forward_hit     = forward_we && (forward_voq == s2_voq[l]);
      if (forward_hit) begin
        tail        = forward_data;
        tail_exists = 1'b1;
      end

      if (s2_seal && (l == 0)) begin

        // ------------------------------------------------------------------
        // Seal request
        // ------------------------------------------------------------------

        in_flight = (tail_exists && tag_busy[tail.last_tag] && (tag_voq[tail.last_tag] == s2_voq[0])) ||
                    (pkt_active && pkt_write && (pkt_voq == s2_voq[0]));
        seal_ok = tail_exists && !in_flight && (tail.page == s2_seal_req.page) && (tail.word != '0);
        lane_cls = class_t'(s2_voq[0]);
        need_events = 1;
        has_event = 1'b1;
        lane_event.seal = 1'b1;
        lane_event.seal_rsp.voq = s2_seal_req.voq;
        lane_event.seal_rsp.page = s2_seal_req.page;
        lane_event.seal_rsp.ok = seal_ok;
        lane_event.seal_rsp.words = seal_ok ? tail.word : '0;
        if (seal_ok) begin
          need_pages                  = 1;
          lane_event.close            = 1'b1;
          lane_event.close_page       = tail.page;
          lane_event.link.next        = supply_page[(pages_used>0)?1 : 0];
          lane_event.link.first_off   = tail.first_off;
          lane_event.link.fill        = tail.word;
          lane_event.link.ends_packet = 1'b1;
          lane_event.own              = 1'b1;
          lane_event.own_page         = supply_page[(pages_used>0)?1 : 0];
          lane_event.own_voq          = s2_voq[0];
          write_tail                  = 1'b1;
          write_voq                   = s2_voq[0];
          write_bank                  = s2_bank[0];
          write_data.page             = supply_page[(pages_used>0)?1 : 0];
          write_data.word             = '0;
          write_data.first_off        = NoRecord;
          write_data.allocated        = tail.allocated + PageCountW'(1);
          write_data.last_tag         = tail.last_tag;
          write_data.since            = '0;
        end

      end else if (!s2_seal && seg.valid) begin

        // ------------------------------------------------------------------
        // Admission at the packet start
        // ------------------------------------------------------------------

        if (seg.sop) begin
          lane_cls = seg.user.cls;
          // Behind lane 0 of the same VOQ the count is taken from lane 0's
          // start and page crossing, both ready before lane 0's write
          if (forward_hit) begin
            held = prior_alloc - freed_base[l];
            voq_room = (held + PageCountW'(prior_extra)) < voq_limit[lane_cls];
          end else begin
            held     = tail_exists ? tail.allocated - freed_base[l] : '0;
            voq_room = held < voq_limit[lane_cls];
          end
          lane_admit = voq_room &&
                       (prior_class[lane_cls] ? pool_room[1][lane_cls] :
                                                pool_room[0][lane_cls]) &&
                       ((pages_used != 0) ? free_room[1] : free_room[0]);
          lane_drop = !lane_admit;
          w_active = 1'b1;
          w_write = lane_admit;
          w_voq = s2_voq[l];
          w_bank = s2_bank[l];
          w_len = '0;
          w_new_pages = '0;
          w_first_done = 1'b0;
          w_first_carried = 1'b0;
          if (lane_admit) begin
            // The last beat of the record that ended in lane 0 becomes this
            // record's first beat when both lie in one memory beat
            carry           = (l == 1) && !s2_done[0] && prior_emit_acc && !prior_pad &&
                forward_we && (forward_voq == s2_voq[l]);
            w_first_carried = carry;
            need_tags = 1;
            w_tag = commit_tag_t'(int'(tag_next) + tags_used);
            if (tail_exists) begin
              w_page      = tail.page;
              w_word      = tail.word;
              w_first_off = tail.first_off;
              w_alloc     = tail.allocated;
              w_since     = tail.since;
            end else begin
              // first page of the VOQ
              need_pages          = 1;
              need_events         = 1;
              has_event           = 1'b1;
              lane_event.own      = 1'b1;
              lane_event.own_page = supply_page[(pages_used>0)?1 : 0];
              lane_event.own_voq  = s2_voq[l];
              lane_event.has_tag  = 1'b1;
              lane_event.tag      = w_tag;
              w_page              = supply_page[(pages_used>0)?1 : 0];
              w_word              = '0;
              w_first_off         = NoRecord;
              w_alloc             = PageCountW'(1);
              w_since             = '0;
            end
            if (w_first_off == NoRecord) begin
              w_first_off = w_word;
            end
            w_first_page = w_page;
          end
        end

        // ------------------------------------------------------------------
        // Word placement of an admitted packet
        // ------------------------------------------------------------------

        if (w_active && w_write) begin
          start_alloc = w_alloc;
          count = lane_words_t'(seg.sop) +
                  (seg.eop ? lane_words_t'((seg.bytes + 7'd7) >> 3) : lane_words_t'(SegWords));
          // rooms past the largest lane are clamped to fit the count width
          begin
            beat_room = (w_word[LaneW] ? LastBeatWords : BeatWords) - int'(w_word[LaneW-1:0]);
            word_room = PayloadWords - int'(w_word);
            room      = lane_words_t'((beat_room > SegWords + 1) ? SegWords + 2 : beat_room);
            page_room = lane_words_t'((word_room > SegWords + 1) ? SegWords + 2 : word_room);
          end
          complete   = count >= room;
          page_cross = count >= page_room;
          spill      = complete ? count - room : '0;
          next_page  = supply_page[(pages_used+need_pages>0)?1 : 0];
          length     = w_len + len_t'(seg.bytes);

          if (w_word == '0) begin
            w_new_pages = w_new_pages + 6'd1;
          end

          if (page_cross) begin
            if (count > page_room) begin
              w_new_pages = w_new_pages + 6'd1;
            end
            need_pages                  = need_pages + 1;
            need_events                 = need_events + 1;
            has_event                   = 1'b1;
            lane_event.close            = 1'b1;
            lane_event.close_page       = w_page;
            lane_event.link.next        = next_page;
            lane_event.link.first_off   = w_first_off;
            lane_event.link.fill        = word_idx_t'(PayloadWords);
            lane_event.link.ends_packet = seg.eop && (count == page_room);
            lane_event.own              = 1'b1;
            lane_event.own_page         = next_page;
            lane_event.own_voq          = w_voq;
            lane_event.has_tag          = 1'b1;
            lane_event.tag              = w_tag;
            w_alloc                     = start_alloc + PageCountW'(1);
            end_page                    = next_page;
            end_word                    = word_idx_t'(count - page_room);
            if (seg.eop && (count == page_room)) begin
              w_since = '0;
            end else if (w_since != since_t'(PadPages)) begin
              w_since = w_since + since_t'(1);
            end
          end else begin
            end_page = w_page;
            end_word = w_word + word_idx_t'(count);
          end

          lane_plan.valid      = 1'b1;
          lane_plan.sop        = seg.sop;
          lane_plan.eop        = seg.eop;
          lane_plan.data       = seg.data;
          lane_plan.bytes      = seg.bytes;
          lane_plan.page       = w_page;
          lane_plan.word       = w_word;
          lane_plan.next_page  = next_page;
          lane_plan.count      = count;
          lane_plan.spill      = spill;
          lane_plan.complete   = complete;
          lane_plan.page_cross = page_cross;
          lane_plan.to_held    = complete && !w_first_done;
          lane_plan.emit_done  = complete && w_first_done;
          lane_plan.tag        = w_tag;
          lane_plan.delim      = make_delim(length, seg.err);
          lane_plan.carry      = carry;

          if (lane_plan.emit_done) begin
            need_port[w_page[0]]++;
            tag_beats++;
          end
          w_first_done = w_first_done || complete;

          // A carried first beat is counted on the record it came from
          if (seg.eop) begin
            lane_plan.emit_held = w_first_done;
            lane_plan.emit_acc  = !complete || (spill != '0);
            if (lane_plan.emit_held) begin
              need_port[w_first_page[0]]++;
              tag_beats += int'(!w_first_carried);
            end
            if (lane_plan.emit_acc) begin
              need_port[(complete&&page_cross)?next_page[0] : w_page[0]]++;
              tag_beats += int'(!(w_first_carried && !w_first_done));
            end
          end

          if (page_cross) begin
            w_first_off = NoRecord;
          end
          w_page = end_page;
          w_word = end_word;
          w_len  = length;

          if (seg.eop) begin
            // Pad the end page after a long run of pages with no packet end,
            // so the next record starts at word 0 of a fresh page
            pad = w_since == since_t'(PadPages);
            if (pad) begin
              pad_page                   = supply_page[(pages_used+need_pages>0)?1 : 0];
              need_pages                 = need_pages + 1;
              need_events                = need_events + 1;
              pad_event.close            = 1'b1;
              pad_event.close_page       = end_page;
              pad_event.link.next        = pad_page;
              pad_event.link.first_off   = w_first_off;
              pad_event.link.fill        = end_word;
              pad_event.link.ends_packet = 1'b1;
              pad_event.own              = 1'b1;
              pad_event.own_page         = pad_page;
              pad_event.own_voq          = w_voq;
              pad_event.has_tag          = 1'b1;
              pad_event.tag              = w_tag;
              w_alloc                    = w_alloc + PageCountW'(1);
              w_since                    = '0;
            end
            write_tail = 1'b1;
            write_voq = w_voq;
            write_bank = w_bank;
            write_data.page = pad ? pad_page : end_page;
            write_data.word = pad ? '0 : end_word;
            write_data.first_off = pad ? NoRecord : w_first_off;
            write_data.allocated = w_alloc;
            write_data.last_tag = w_tag;
            write_data.since = w_since;
            lane_end = 1'b1;
            lane_info.voq = fl_voq_t'(w_voq);
            lane_info.first_page = w_first_page;
            if (page_cross && (spill == '0)) begin
              lane_info.tail_page  = lane_plan.page;
              lane_info.tail_words = word_idx_t'(PayloadWords);
            end else begin
              lane_info.tail_page  = end_page;
              lane_info.tail_words = pad ? word_idx_t'(PayloadWords) : end_word;
            end
            lane_info.new_pages = w_new_pages;
          end
        end

        if (seg.eop) begin
          w_active = 1'b0;
          w_write  = 1'b0;
        end
      end

      // ----------------------------------------------------------------------
      // Resources, then commit the lane
      // ----------------------------------------------------------------------

      fits = (pages_used + need_pages <= int'(supply_valid[0]) + int'(supply_valid[1])) &&
             (events_used + need_events <= int'(event_space)) &&
             (events_used + need_events <= Lanes) &&
             (tags_used + need_tags <= int'(tags_free)) &&
             (emits_used + need_port[0] + need_port[1] <= MaxEmits) &&
             (port_used[0] + need_port[0] <= int'(queue_space[0])) &&
             (port_used[1] + need_port[1] <= int'(queue_space[1]));

      // A start behind a lane that took two pages waits, as the page limits
      // are checked for at most one page taken before it
      if (seg.sop && !s2_seal && (pages_used > 1)) begin
        fits = 1'b0;
      end

      // One tail write per bank a cycle; a second lane of the same VOQ
      // replaces the first lane's write
      if (write_tail && forward_we &&
          (write_bank == forward_bank) &&
          (forward_voq != write_voq)) begin
        fits = 1'b0;
      end

      // A lane goes only after the one before it, so it builds on that
      // lane's results whether or not that lane goes
      if (!s2_done[l]) begin
        lane_go[l]         = chain && fits;
        chain              = lane_go[l];
        lane_write[l]      = write_tail;
        lane_write_voq[l]  = write_voq;
        lane_write_data[l] = write_data;
        if (write_tail) begin
          forward_we   = 1'b1;
          forward_voq  = write_voq;
          forward_bank = write_bank;
          forward_data = write_data;
        end
        pkt_active        = w_active;
        pkt_write         = w_write;
        pkt_voq           = w_voq;
        pkt_bank          = w_bank;
        pkt_tag           = w_tag;
        pkt_page          = w_page;
        pkt_word          = w_word;
        pkt_first_off     = w_first_off;
        pkt_alloc         = w_alloc;
        pkt_len           = w_len;
        pkt_new_pages     = w_new_pages;
        pkt_first_page    = w_first_page;
        pkt_first_done    = w_first_done;
        pkt_first_carried = w_first_carried;
        pkt_since         = w_since;
      end
      snap[l].active        = pkt_active;
      snap[l].write         = pkt_write;
      snap[l].voq           = pkt_voq;
      snap[l].bank          = pkt_bank;
      snap[l].tag           = pkt_tag;
      snap[l].page          = pkt_page;
      snap[l].word          = pkt_word;
      snap[l].first_off     = pkt_first_off;
      snap[l].alloc         = pkt_alloc;
      snap[l].len           = pkt_len;
      snap[l].new_pages     = pkt_new_pages;
      snap[l].first_page    = pkt_first_page;
      snap[l].first_done    = pkt_first_done;
      snap[l].first_carried = pkt_first_carried;
      snap[l].since         = pkt_since;
      snap[l].pages_used    = 2'(pages_used + (s2_done[l] ? 0 : need_pages));

      if (lane_go[l]) begin
        if (write_tail) begin
          tail_we[write_bank]    = 1'b1;
          tail_wvoq[write_bank]  = write_voq;
          tail_wdata[write_bank] = write_data;
        end
        if (has_event) begin
          event_valid[events_used] = 1'b1;
          event_data[events_used]  = lane_event;
        end
        if (pad) begin
          event_valid[events_used+int'(has_event)] = 1'b1;
          event_data[events_used+int'(has_event)]  = pad_event;
        end
        if (need_tags != 0) begin
          tag_alloc[tags_used]     = 1'b1;
          tag_alloc_voq[tags_used] = w_voq;
        end
        plan[l]        = lane_plan;
        beats_valid[l] = lane_plan.valid;
        beats_tag[l]   = w_tag;
        beats_count[l] = 2'(tag_beats);
        if (carry) begin
          plan[0].emit_acc = 1'b0;
        end
        end_valid[l]       = lane_end;
        end_tag[l]         = w_tag;
        end_info[l]        = lane_info;

        stat_d.admit[l]    = lane_admit;
        stat_d.drop[l]     = lane_drop;
        stat_d.drop_cls[l] = lane_drop ? lane_cls : '0;
      end

      if (!s2_done[l]) begin
        prior_emit_acc = lane_plan.valid && lane_plan.eop && lane_plan.emit_acc;
        prior_alloc    = start_alloc;
        prior_extra    = 2'(page_cross) + 2'(pad);
        prior_pad      = pad;
        if (need_pages != 0) begin
          prior_class[s2_seal?class_t'(s2_voq[0]) : class_t'(w_voq)] = 1'b1;
        end
        lane_alloc[l]     = 2'(need_pages);
        lane_alloc_cls[l] = s2_seal ? class_t'(s2_voq[0]) : class_t'(w_voq);
        pages_used        = pages_used + need_pages;
        events_used       = events_used + need_events;
        tags_used         = tags_used + need_tags;
        emits_used        = emits_used + need_port[0] + need_port[1];
        port_used[0]      = port_used[0] + need_port[0];
        port_used[1]      = port_used[1] + need_port[1];
      end
    end

    // state after the last lane that went
    start.active           = open_in.active;
    start.write            = open_in.write;
    start.voq              = open_in.voq;
    start.bank             = open_in.bank;
    start.tag              = open_in.tag;
    start.page             = open_in.page;
    start.word             = open_in.word;
    start.first_off        = open_in.first_off;
    start.alloc            = open_in.alloc;
    start.len              = open_in.len;
    start.new_pages        = open_in.new_pages;
    start.first_page       = open_in.first_page;
    start.first_done       = open_in.first_done;
    start.first_carried    = open_in.first_carried;
    start.since            = open_in.since;
    start.pages_used       = '0;
    final_state            = lane_go[1] ? snap[1] : lane_go[0] ? snap[0] : start;

    pkt_active             = final_state.active;
    pkt_write              = final_state.write;
    pkt_voq                = final_state.voq;
    pkt_bank               = final_state.bank;
    pkt_tag                = final_state.tag;
    pkt_page               = final_state.page;
    pkt_word               = final_state.word;
    pkt_first_off          = final_state.first_off;
    pkt_alloc              = final_state.alloc;
    pkt_len                = final_state.len;
    pkt_new_pages          = final_state.new_pages;
    pkt_first_page         = final_state.first_page;
    pkt_first_done         = final_state.first_done;
    pkt_first_carried      = final_state.first_carried;
    pkt_since              = final_state.since;
    supply_take            = final_state.pages_used;

    open_out.active        = pkt_active;
    open_out.write         = pkt_write;
    open_out.voq           = pkt_voq;
    open_out.bank          = pkt_bank;
    open_out.tag           = pkt_tag;
    open_out.page          = pkt_page;
    open_out.word          = pkt_word;
    open_out.first_off     = pkt_first_off;
    open_out.alloc         = pkt_alloc;
    open_out.len           = pkt_len;
    open_out.new_pages     = pkt_new_pages;
    open_out.first_page    = pkt_first_page;
    open_out.first_done    = pkt_first_done;
    open_out.first_carried = pkt_first_carried;
    open_out.since         = pkt_since;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Checked whenever the inputs settle, as the module holds no clock
  always_comb begin
    if (s2_valid && lane_go[1] && !s2_done[0]) begin
      a_lanes_in_order :
      assert (lane_go[0])
      else $error("lane 1 went without lane 0");
    end
    for (int l = 0; l < Lanes; l++) begin
      if (s2_valid && !s2_seal && s2_beat.seg[l].valid && s2_beat.seg[l].sop) begin
        a_voq_in_range :
        assert (int'(s2_voq[l]) < CFG.voqs)
        else $error("VOQ index past the configured VOQs");
      end
    end
    if (s2_valid && s2_seal) begin
      a_seal_alone :
      assert (!plan[1].valid && !event_valid[1] && !tag_alloc[1])
      else $error("second lane acted beside a seal request");
    end
  end
`endif

endmodule
