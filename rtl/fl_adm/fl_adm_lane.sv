// ============================================================================
// fl_adm_lane.sv : admission and write plan of one segment lane
// ============================================================================

module fl_adm_lane #(
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter int QueueCountW = 4,
    parameter int Lane = 0,
    // Take the admission outcome as given, for the copies that work out the
    // next lane behind each outcome
    parameter bit AssumeOutcome = 1'b0,
    parameter bit AssumedAdmit = 1'b0
) (
    // operation in stage 2
    input fl_pkg::fl_rx_seg_t lane_seg,
    input fl_adm_pkg::lane_words_t seg_count,
    input logic done,
    input fl_adm_pkg::voq_idx_t voq,
    input logic bank,
    input logic exists,
    input fl_adm_pkg::tail_t tail_base,
    input fl_adm_pkg::page_count_t freed_base,
    // results of the lanes before this one
    input logic chain_in,
    input fl_adm_pkg::open_pkt_t state_in,
    input fl_adm_pkg::lane_use_t used_in,
    input fl_adm_pkg::lane_prior_t prior_in,
    input fl_adm_pkg::tail_fwd_t fwd_in,
    // the same after this lane, whether or not it goes
    output logic chain_out,
    output fl_adm_pkg::open_pkt_t state_out,
    output fl_adm_pkg::lane_use_t used_out,
    output fl_adm_pkg::lane_prior_t prior_out,
    output fl_adm_pkg::tail_fwd_t fwd_out,
    // limits and resources
    input logic [fl_pkg::NumClasses-1:0][fl_pkg::PageW:0] voq_limit,
    input logic [1:0][fl_pkg::NumClasses-1:0] pool_room,
    input logic [1:0] free_room,
    input logic [fl_adm_pkg::Lanes-1:0] supply_valid,
    input fl_pkg::page_t [fl_adm_pkg::Lanes-1:0] supply_page,
    input logic [2:0] event_space,
    input fl_pkg::commit_tag_t tag_next,
    input logic [fl_pkg::CommitTagW:0] tags_free,
    input logic [1:0][QueueCountW-1:0] queue_space,
    // decision and the lane's work, applied only when it goes
    output logic go,
    output logic [1:0] alloc,
    output fl_pkg::class_t alloc_cls,
    output logic write,
    output fl_adm_pkg::voq_idx_t write_voq,
    output logic write_bank,
    output fl_adm_pkg::tail_t write_data,
    output logic [1:0] event_count,
    output fl_adm_pkg::page_event_t [1:0] events,
    output logic tag_take,
    output fl_adm_pkg::voq_idx_t tag_take_voq,
    output fl_pkg::commit_tag_t tag,
    output fl_adm_pkg::lane_plan_t plan,
    output logic [1:0] beats,
    output logic end_valid,
    output commit_t end_info,
    output logic admit,
    output logic drop,
    output fl_pkg::class_t drop_cls
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  always_comb begin
    int                pages_used;
    int                events_used;
    int                tags_used;
    int                emits_used;
    int                port_used       [2];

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
    logic              w_bank;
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
    logic              placed;
    // The segment's data is staged beside the lanes
    // verilator lint_off UNUSEDSIGNAL
    fl_rx_seg_t        seg;
    // verilator lint_on UNUSEDSIGNAL
    // The commit tag of the tail is for the seal slot alone
    // verilator lint_off UNUSEDSIGNAL
    tail_t             tail;
    // verilator lint_on UNUSEDSIGNAL
    logic              tail_exists;
    page_count_t       held;
    logic              forward_hit;
    logic              voq_room;
    logic        [3:0] room_after;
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

    pages_used      = int'(used_in.pages);
    events_used     = int'(used_in.events);
    tags_used       = int'(used_in.tags);
    emits_used      = int'(used_in.emits);
    port_used[0]    = int'(used_in.port[0]);
    port_used[1]    = int'(used_in.port[1]);

    w_active        = state_in.active;
    w_write         = state_in.write;
    w_voq           = state_in.voq;
    w_bank          = state_in.bank;
    w_tag           = state_in.tag;
    w_page          = state_in.page;
    w_word          = state_in.word;
    w_first_off     = state_in.first_off;
    w_alloc         = state_in.alloc;
    w_len           = state_in.len;
    w_new_pages     = state_in.new_pages;
    w_first_page    = state_in.first_page;
    w_first_done    = state_in.first_done;
    w_first_carried = state_in.first_carried;
    w_since         = state_in.since;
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
    seg             = lane_seg;
    held            = '0;
    forward_hit     = 1'b0;
    placed          = 1'b0;
    voq_room        = 1'b0;
    room_after      = '0;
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
    tail            = tail_base;
    tail_exists     = exists;
    forward_hit     = fwd_in.we && (fwd_in.voq == voq);
    if (forward_hit) begin
      tail        = fwd_in.data;
      tail_exists = 1'b1;
    end

    if (seg.valid) begin

      // ------------------------------------------------------------------
      // Admission at the packet start
      // ------------------------------------------------------------------

      if (seg.sop) begin
        lane_cls = seg.user.cls;
        // Behind lane 0 of the same VOQ the count is taken from lane 0's
        // start and page crossing, both ready before lane 0's write
        if (forward_hit) begin
          held = prior_in.alloc - freed_base;
          for (int e = 0; e <= 2; e++) begin
            room_after[e] = (held + PageCountW'(e)) < voq_limit[lane_cls];
          end
          voq_room = room_after[prior_in.extra];
        end else begin
          held     = exists ? tail_base.allocated - freed_base : '0;
          voq_room = held < voq_limit[lane_cls];
        end
        lane_admit = voq_room &&
                     (prior_in.cls[lane_cls] ? pool_room[1][lane_cls] :
                                              pool_room[0][lane_cls]) &&
                     ((pages_used != 0) ? free_room[1] : free_room[0]);
        if (AssumeOutcome) begin
          lane_admit = AssumedAdmit;
        end
        lane_drop = !lane_admit;
        w_active = 1'b1;
        w_write = lane_admit;
        w_voq = voq;
        w_bank = bank;
        w_len = '0;
        w_new_pages = '0;
        w_first_done = 1'b0;
        w_first_carried = 1'b0;
        // The start is worked out for a dropped packet too, so the limit
        // compares run beside the placement and only gate its results
        begin
          // The last beat of the record that ended in lane 0 becomes this
          // record's first beat when both lie in one memory beat
          carry           = (Lane == 1) && prior_in.emit_acc && !prior_in.pad &&
              fwd_in.we && (fwd_in.voq == voq);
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
            lane_event.own_voq  = voq;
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

      placed = w_active && w_write;

      if (w_active) begin
        start_alloc = w_alloc;
        count = seg_count;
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
          need_pages                = need_pages + 1;
          need_events               = need_events + 1;
          has_event                 = 1'b1;
          lane_event.close          = 1'b1;
          lane_event.close_page     = w_page;
          lane_event.link.next      = next_page;
          lane_event.link.first_off = w_first_off;
          lane_event.link.fill      = word_idx_t'(PayloadWords);
          lane_event.own            = 1'b1;
          lane_event.own_page       = next_page;
          lane_event.own_voq        = w_voq;
          lane_event.has_tag        = 1'b1;
          lane_event.tag            = w_tag;
          w_alloc                   = start_alloc + PageCountW'(1);
          end_page                  = next_page;
          end_word                  = word_idx_t'(count - page_room);
          if (seg.eop && (count == page_room)) begin
            lane_event.link.ends_packet = 1'b1;
            w_since                     = '0;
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

      // A dropped packet takes nothing and writes nothing. Its start count,
      // page crossing and pad stay in the lane results, which lane 1 reads
      // only behind a tail write of this lane.
      if (!placed) begin
        carry        = 1'b0;
        need_pages   = 0;
        need_events  = 0;
        need_tags    = 0;
        need_port[0] = 0;
        need_port[1] = 0;
        tag_beats    = 0;
        has_event    = 1'b0;
        lane_event   = '0;
        pad_event    = '0;
        lane_plan    = '0;
        write_tail   = 1'b0;
        write_voq    = '0;
        write_bank   = 1'b0;
        write_data   = '0;
        lane_end     = 1'b0;
        lane_info    = '0;
      end

      if (seg.eop) begin
        w_active = 1'b0;
        w_write  = 1'b0;
      end
    end

    // ------------------------------------------------------------------------
    // Resources, then commit the lane
    // ------------------------------------------------------------------------

    fits = (pages_used + need_pages <= int'(supply_valid[0]) + int'(supply_valid[1])) &&
           (events_used + need_events <= int'(event_space)) &&
           (events_used + need_events <= Lanes) &&
           (tags_used + need_tags <= int'(tags_free)) &&
           (emits_used + need_port[0] + need_port[1] <= MaxEmits) &&
           (port_used[0] + need_port[0] <= int'(queue_space[0])) &&
           (port_used[1] + need_port[1] <= int'(queue_space[1]));

    // A start behind a lane that took two pages waits, as the page limits
    // are checked for at most one page taken before it
    if (seg.sop && (pages_used > 1)) begin
      fits = 1'b0;
    end

    // One tail write per bank a cycle; a second lane of the same VOQ
    // replaces the first lane's write
    if (write_tail && fwd_in.we && (write_bank == fwd_in.bank) && (fwd_in.voq != write_voq)) begin
      fits = 1'b0;
    end

    // A lane goes only after the one before it, so it builds on that
    // lane's results whether or not that lane goes
    go        = !done && chain_in && fits;
    chain_out = done ? chain_in : go;
    state_out = state_in;
    used_out  = used_in;
    prior_out = prior_in;
    fwd_out   = fwd_in;
    alloc     = '0;
    alloc_cls = '0;
    write     = 1'b0;
    if (!done) begin
      state_out.active        = w_active;
      state_out.write         = w_write;
      state_out.voq           = w_voq;
      state_out.bank          = w_bank;
      state_out.tag           = w_tag;
      state_out.page          = w_page;
      state_out.word          = w_word;
      state_out.first_off     = w_first_off;
      state_out.alloc         = w_alloc;
      state_out.len           = w_len;
      state_out.new_pages     = w_new_pages;
      state_out.first_page    = w_first_page;
      state_out.first_done    = w_first_done;
      state_out.first_carried = w_first_carried;
      state_out.since         = w_since;

      write                   = write_tail;
      if (write_tail) begin
        fwd_out.we   = 1'b1;
        fwd_out.voq  = write_voq;
        fwd_out.bank = write_bank;
        fwd_out.data = write_data;
      end

      prior_out.emit_acc = lane_plan.valid && lane_plan.eop && lane_plan.emit_acc;
      prior_out.alloc    = start_alloc;
      prior_out.extra    = 2'(page_cross) + 2'(pad);
      prior_out.pad      = pad;
      alloc_cls          = class_t'(w_voq);
      alloc              = 2'(need_pages);
      if (need_pages != 0) begin
        prior_out.cls[alloc_cls] = 1'b1;
      end

      used_out.pages   = 2'(pages_used + need_pages);
      used_out.events  = 2'(events_used + need_events);
      used_out.tags    = 2'(tags_used + need_tags);
      used_out.emits   = 2'(emits_used + need_port[0] + need_port[1]);
      used_out.port[0] = 2'(port_used[0] + need_port[0]);
      used_out.port[1] = 2'(port_used[1] + need_port[1]);
    end

    // Work of the lane, first event first
    event_count  = 2'(has_event) + 2'(pad && placed);
    events[0]    = has_event ? lane_event : pad_event;
    events[1]    = pad_event;
    tag_take     = need_tags != 0;
    tag_take_voq = w_voq;
    tag          = w_tag;
    plan         = lane_plan;
    beats        = 2'(tag_beats);
    end_valid    = lane_end;
    end_info     = lane_info;
    admit        = lane_admit;
    drop         = lane_drop;
    drop_cls     = lane_drop ? lane_cls : '0;
  end

endmodule
