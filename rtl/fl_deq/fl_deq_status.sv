// ============================================================================
// fl_deq_status.sv : status entries batched per destination into cells
// ============================================================================

module fl_deq_status #(
    // Sizes here follow the cell format, so the configuration goes unused
    // verilator lint_off UNUSEDPARAM
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    // verilator lint_on UNUSEDPARAM
    parameter type ctrl_cell_t = fl_pkg::fl_ctrl_cell_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                    [                15:0] ctrl_wait,
    input  logic                    [fl_pkg::MaxCards-1:0] peer_up,
    input  logic                    [fl_pkg::MaxCards-1:0] clear_hold,
    input  logic                                           in_valid,
    output logic                                           in_ready,
    input  fl_deq_pkg::deq_status_t                        in_entry,
    output logic                                           out_valid,
    input  logic                                           out_ready,
    output ctrl_cell_t                                     out_cell
);

  localparam int Buffers = 4;
  localparam int BufW = $clog2(Buffers);
  localparam int Entries = fl_pkg::CtrlEntries;
  localparam int CountW = $clog2(Entries + 1);

  typedef enum logic [1:0] {
    BUF_FREE   = 2'd0,
    BUF_OPEN   = 2'd1,
    BUF_CLOSED = 2'd2,
    BUF_OUT    = 2'd3
  } buf_state_e;

  buf_state_e                               state_q     [Buffers];
  logic              [          CountW-1:0] count_q     [Buffers];
  logic              [                15:0] age_q       [Buffers];
  fl_pkg::fl_entry_t [         Entries-1:0] entry_q     [Buffers];
  logic              [            BufW-1:0] out_sel_q;
  logic                                     out_valid_q;
  fl_pkg::card_t     [         Buffers-1:0] dst_q;
  logic              [fl_pkg::MaxCards-1:0] up_q;

  // ==========================================================================
  // Intake: append to the open buffer of the destination, else open one
  // ==========================================================================

  logic              [         Buffers-1:0] hit;
  logic              [         Buffers-1:0] free;
  logic              [         Buffers-1:0] queued;
  logic                                     hit_any;
  logic                                     free_any;
  logic              [            BufW-1:0] hit_index;
  logic              [            BufW-1:0] free_index;
  logic              [            BufW-1:0] force_index;
  logic                                     force_any;
  logic                                     take;
  logic                                     room;
  logic                                     store;
  logic              [            BufW-1:0] take_index;
  logic                                     drop;

  always_comb begin
    hit_any     = 1'b0;
    free_any    = 1'b0;
    force_any   = 1'b0;
    hit_index   = '0;
    free_index  = '0;
    force_index = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      hit[b]    = state_q[b] == BUF_OPEN && dst_q[b] == in_entry.dst;
      free[b]   = state_q[b] == BUF_FREE;
      queued[b] = state_q[b] inside {BUF_CLOSED, BUF_OUT} && dst_q[b] == in_entry.dst;
      if (hit[b]) begin
        hit_any   = 1'b1;
        hit_index = BufW'(b);
      end
      if (free[b]) begin
        free_any   = 1'b1;
        free_index = BufW'(b);
      end
      if (state_q[b] == BUF_OPEN) begin
        force_any   = 1'b1;
        force_index = BufW'(b);
      end
    end
  end

  // Entries toward a card that is not up are dropped here, and so are those
  // toward a card whose clear has not finished, since they may hold counts
  // of the old session. A card has one buffer at a time, so its cells leave
  // in the order their entries came. The drop uses the card state of the
  // previous cycle, to keep the port off the queue handshake. An entry taken
  // for a card that has just gone down lands in a buffer that the live state
  // frees at once.
  assign room       = (hit_any || free_any) && queued == '0;
  assign drop       = in_valid && !up_q[in_entry.dst];
  assign in_ready   = room || !up_q[in_entry.dst];
  assign take       = in_valid && room && !drop;

  // The entry words are written whether or not the entry is dropped, which
  // keeps the port off their enables. A dropped entry leaves its buffer
  // free, or lands past the count of a buffer that is freed at the same edge.
  assign store      = in_valid && room;
  assign take_index = hit_any ? hit_index : free_index;

  // The entry words are written a cycle after the take, from a register, so
  // the wide write enables start from flops. A buffer with a write still
  // pending is not offered.
  logic                           pend_valid_q;
  logic                           pend_first_q;
  logic              [  BufW-1:0] pend_buf_q;
  logic              [CountW-1:0] pend_pos_q;
  fl_pkg::fl_entry_t              pend_entry_q;

  // ==========================================================================
  // Output: one closed buffer at a time, held until taken
  // ==========================================================================

  logic                           closed_any;
  logic              [  BufW-1:0] closed_index;
  logic                           offer;
  logic                           out_free;
  logic                           present;

  // The closed buffer to offer is chosen by the card state of the previous
  // cycle, so the port only gates the choice and not the wide select
  always_comb begin
    closed_any   = 1'b0;
    closed_index = '0;
    for (int b = Buffers - 1; b >= 0; b--) begin
      if (state_q[b] == BUF_CLOSED && up_q[dst_q[b]] &&
          !(pend_valid_q && pend_buf_q == BufW'(b))) begin
        closed_any   = 1'b1;
        closed_index = BufW'(b);
      end
    end
  end

  // The buffer chosen while its card is up is presented from the next cycle
  // on and held until taken, whatever the card does next. The valid and the
  // cell select then come from flops, to keep the card lookups off the port.
  fl_pkg::card_t closed_dst;

  assign closed_dst       = dst_q[closed_index];
  assign offer            = closed_any && peer_up[closed_dst];
  assign out_free         = !out_valid_q || out_ready;
  assign present          = offer && out_free;
  assign out_valid        = out_valid_q;
  assign out_cell.dst     = dst_q[out_sel_q];
  assign out_cell.restart = fl_pkg::RESTART_NONE;
  assign out_cell.count   = fl_pkg::word_idx_t'(count_q[out_sel_q]);
  assign out_cell.entries = entry_q[out_sel_q];

  // ==========================================================================
  // Buffer state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_sel_q   <= '0;
      out_valid_q <= 1'b0;
      up_q        <= '0;
      for (int b = 0; b < Buffers; b++) begin
        state_q[b] <= BUF_FREE;
        count_q[b] <= '0;
        age_q[b]   <= '0;
      end
    end else begin
      up_q <= peer_up & ~clear_hold;
      if (out_free) begin
        out_valid_q <= present;
      end
      if (present) begin
        out_sel_q <= closed_index;
      end
      for (int b = 0; b < Buffers; b++) begin
        case (state_q[b])
          BUF_FREE: begin
            if (take && take_index == BufW'(b)) begin
              state_q[b] <= (Entries == 1) ? BUF_CLOSED : BUF_OPEN;
              count_q[b] <= CountW'(1);
              age_q[b]   <= '0;
            end
          end

          BUF_OPEN: begin
            age_q[b] <= age_q[b] + 1'b1;
            if (take && take_index == BufW'(b)) begin
              count_q[b] <= count_q[b] + 1'b1;
            end
            if (!peer_up[dst_q[b]]) begin
              state_q[b] <= BUF_FREE;
            end else if ((take && take_index == BufW'(b) &&
                          count_q[b] == CountW'(Entries - 1)) ||
                         (age_q[b] >= ctrl_wait) ||
                         (in_valid && up_q[in_entry.dst] && !hit_any && !free_any && queued == '0 &&
                          force_any && force_index == BufW'(b))) begin
              state_q[b] <= BUF_CLOSED;
            end
          end

          BUF_CLOSED: begin
            if (!peer_up[dst_q[b]]) begin
              state_q[b] <= BUF_FREE;
            end else if (present && closed_index == BufW'(b)) begin
              state_q[b] <= BUF_OUT;
            end
          end

          default: begin
            if (out_ready) begin
              state_q[b] <= BUF_FREE;
            end
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= store;
    end
  end

  always_ff @(posedge clk) begin
    pend_first_q <= !hit_any;
    pend_buf_q   <= take_index;
    pend_pos_q   <= count_q[take_index];
    pend_entry_q <= in_entry.entry;

    for (int b = 0; b < Buffers; b++) begin
      if (store && take_index == BufW'(b) && state_q[b] == BUF_FREE) begin
        dst_q[b] <= in_entry.dst;
      end
      if (pend_valid_q && pend_buf_q == BufW'(b)) begin
        if (pend_first_q) begin
          entry_q[b]    <= '0;
          entry_q[b][0] <= pend_entry_q;
        end else begin
          entry_q[b][pend_pos_q] <= pend_entry_q;
        end
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_cell
  ))
  else $error("status cell changed before it was taken");

  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {state_q[0] == BUF_OUT, state_q[1] == BUF_OUT, state_q[2] == BUF_OUT, state_q[3] == BUF_OUT}
  ))
  else $error("two status cells presented");

  a_one_open_per_card :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hit))
  else $error("two open buffers for one card");

  a_out_is_out :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> state_q[out_sel_q] == BUF_OUT)
  else $error("status cell presented from a buffer not in the output state");

  a_out_card_up :
  assert property (@(posedge clk) disable iff (!rst_n) present |=> out_valid && up_q[out_cell.dst])
  else $error("status cell chosen for a card that was not up");
`endif

endmodule
