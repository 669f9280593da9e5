// =============================================================================
// fl_credit_merge.sv  D1 record merge, expiry and derived counts
// =============================================================================

module fl_credit_merge
  import fl_credit_pkg::*;
#(
    localparam int OutW   = 5,
    localparam int WantW  = 8,
    localparam int DeltaW = 6
) (
    input time_t now,
    input time_t expiry,

    // D1 operation and its read data
    input op_e            op,
    input fl_pkg::count_t demand,
    input fl_pkg::count_t sent,
    input fl_pkg::count_t returned,
    input flow_record_t   rdata,
    input logic           step_known,
    input step_t          step,

    // operation one stage ahead on the same flow
    input logic         hit_d2,
    input op_e          d2_op,
    input flow_record_t d2_record,

    // toward the D2 registers
    output logic                        open_old,
    output flow_record_t                record,
    output logic           [  OutW-1:0] out_base,
    output logic           [ WantW-1:0] want,
    output fl_pkg::count_t              cover_old,
    output fl_pkg::count_t              cover_base,
    output logic           [DeltaW-1:0] returned_delta,
    output logic                        dropped
);

  import fl_pkg::*;

  localparam count_t FullVoq = count_t'(1 << PageW);

  flow_record_t current;
  flow_record_t stepped;
  flow_record_t merged;
  logic         bogus;
  logic         expired;
  time_t        age;

  // ===========================================================================
  // Forwarding from D2
  // ===========================================================================

  // W, W1 and W2 were merged into the read data in D0, W from the record D2
  // was finishing then. The D2 fields of the operation one stage ahead are
  // not final yet: D2 takes them from W, except after a clear.
  always_comb begin
    current = rdata;
    if (hit_d2) begin
      current         = d2_record;
      current.granted = rdata.granted;
      current.used    = rdata.used;
      current.close   = rdata.close;
      if (d2_op == OP_CLEAR) begin
        current.granted = '0;
        current.used    = '0;
        current.close   = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Expiry
  // ===========================================================================

  // A marked sent count held for 3 x CELL_LIFETIME is taken as received,
  // and the pass that clears a mark takes the next one at once
  always_comb begin
    age     = now - current.mark_time;
    expired = current.marked && !(age < expiry);
  end

  // ===========================================================================
  // Step and status compares
  // ===========================================================================

  // Every operation but a clear takes the newest reassembly step. A step
  // behind a count that expiry raised is ignored whole. The step and the
  // status are compared against each source of the record at once, and the
  // forwarding then selects the result.
  logic step_behind;
  logic newer_demand;
  logic newer_sent;
  logic newer_returned;

  always_comb begin
    step_behind    = count_after(rdata.received, step.received);
    newer_demand   = count_after(demand, rdata.demand);
    newer_sent     = count_after(sent, rdata.sent);
    newer_returned = count_after(returned, rdata.returned);
    if (hit_d2) begin
      step_behind    = count_after(d2_record.received, step.received);
      newer_demand   = count_after(demand, d2_record.demand);
      newer_sent     = count_after(sent, d2_record.sent);
      newer_returned = count_after(returned, d2_record.returned);
    end
  end

  always_comb begin
    stepped = current;
    if (step_known && !step_behind) begin
      stepped.received  = step.received;
      stepped.open      = step.open;
      stepped.remaining = step.remaining;
    end
  end

  // ===========================================================================
  // Merge by operation
  // ===========================================================================

  always_comb begin
    merged = stepped;
    case (op)
      OP_STATUS: begin
        merged.demand   = newer_demand ? demand : current.demand;
        merged.sent     = newer_sent ? sent : current.sent;
        merged.returned = newer_returned ? returned : current.returned;
      end
      OP_REFRESH: begin
        if (expired) begin
          if (count_after(current.mark, stepped.received)) begin
            merged.received  = current.mark;
            merged.open      = 1'b0;
            merged.remaining = '0;
          end
          merged.marked    = count_after(current.sent, merged.received);
          merged.mark      = current.sent;
          merged.mark_time = now;
        end else if (!current.marked && count_after(current.sent, stepped.received)) begin
          merged.marked    = 1'b1;
          merged.mark      = current.sent;
          merged.mark_time = now;
        end
      end
      OP_CLEAR: begin
        merged = '0;
      end
      default: begin
      end
    endcase
  end

  // ===========================================================================
  // Derived counts
  // ===========================================================================

  // A status claiming more than was granted, or a demand more than a full
  // VOQ ahead of sent, is dropped whole. Every sum is formed for both values
  // of each status count it reads, beside the compares, and the compares and
  // the check then only select among the clamped sums. A dropped status
  // selects the record's own counts.
  count_t [1:0]                 demand_choice;
  count_t [1:0]                 sent_choice;
  count_t [1:0]                 returned_choice;
  count_t [1:0][1:0]            want_sum;
  count_t [1:0][1:0]            out_sum;
  count_t [1:0][1:0]            ahead_sum;
  count_t [1:0]                 cover_sum;
  logic   [1:0][1:0][WantW-1:0] want_clamped;
  logic   [1:0][1:0][ OutW-1:0] out_clamped;
  logic   [1:0][1:0]            ahead_far;
  logic                         keep_demand;
  logic                         keep_sent;
  logic                         keep_returned;
  logic                         clear;

  assign demand_choice   = {demand, current.demand};
  assign sent_choice     = {sent, current.sent};
  assign returned_choice = {returned, current.returned};

  always_comb begin
    for (int a = 0; a < 2; a++) begin
      for (int b = 0; b < 2; b++) begin
        want_sum[a][b]     = demand_choice[a] - current.granted + returned_choice[b];
        out_sum[a][b]      = current.granted - sent_choice[a] - returned_choice[b];
        ahead_sum[a][b]    = demand_choice[a] - sent_choice[b];
        want_clamped[a][b] = WantW'(clamp_count(want_sum[a][b], WantW));
        out_clamped[a][b]  = OutW'(clamp_count(out_sum[a][b], OutW));
        ahead_far[a][b]    = !ahead_sum[a][b][CountW-1] && ahead_sum[a][b] > FullVoq;
      end
      cover_sum[a] = current.granted - returned_choice[a] - merged.received;
    end
    cover_old = current.granted - current.returned - current.received;
  end

  // Choices
  always_comb begin
    bogus = op == OP_STATUS && (out_sum[newer_sent][newer_returned][CountW-1]
        || ahead_far[newer_demand][newer_sent]);
    keep_demand = op == OP_STATUS && newer_demand && !bogus;
    keep_sent = op == OP_STATUS && newer_sent && !bogus;
    keep_returned = op == OP_STATUS && newer_returned && !bogus;
    clear = op == OP_CLEAR;
  end

  assign open_old = current.open;
  assign record = bogus ? stepped : merged;
  assign out_base = clear ? '0 : out_clamped[keep_sent][keep_returned];
  assign want = clear ? '0 : want_clamped[keep_demand][keep_returned];
  assign cover_base = clear ? '0 : cover_sum[keep_returned];
  assign returned_delta = bogus ? '0 : DeltaW'(merged.returned - current.returned);
  assign dropped = bogus;

endmodule
