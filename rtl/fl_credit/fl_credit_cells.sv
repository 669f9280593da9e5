// =============================================================================
// fl_credit_cells.sv  Credit cell batching per source card
// =============================================================================

module fl_credit_cells #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type ctrl_cell_t = fl_pkg::fl_ctrl_cell_t,
    localparam int Cards = int'(CFG.cards),
    localparam int SrcW = $clog2(Cards)
) (
    input logic                         clk,
    input logic                         rst_n,
    input fl_pkg::fl_regs_t             regs,
    input logic             [Cards-1:0] up,

    // grant entries
    input  logic              entry_valid,
    output logic              entry_ready,
    input  fl_pkg::card_t     entry_card,
    input  fl_pkg::fl_entry_t entry,

    // restart handshake cells
    input  logic             restart_valid,
    input  fl_pkg::card_t    restart_card,
    input  fl_pkg::restart_e restart_code,
    output logic             restart_take,

    output logic       credit_cell_valid,
    input  logic       credit_cell_ready,
    output ctrl_cell_t credit_cell
);

  import fl_pkg::*;

  localparam int Buffers = 4;
  localparam int BufferW = $clog2(Buffers);
  localparam int SlotW = $clog2(CtrlEntries + 1);
  localparam int AgeW = 16;

  typedef struct packed {
    port_t  port;
    class_t cls;
    count_t granted;
    logic   close;
  } slot_t;

  // ===========================================================================
  // Batch buffers
  // ===========================================================================

  logic  [Buffers-1:0]                  buffer_valid_q;
  card_t [Buffers-1:0]                  buffer_dst_q;
  logic  [Buffers-1:0][      SlotW-1:0] buffer_count_q;
  logic  [Buffers-1:0][       AgeW-1:0] buffer_age_q;
  logic  [Buffers-1:0]                  buffer_evict_q;
  slot_t [Buffers-1:0][CtrlEntries-1:0] buffer_slot_q;

  logic  [Buffers-1:0]                  buffer_due;
  logic  [Buffers-1:0]                  buffer_stale;
  logic  [Buffers-1:0]                  buffer_match;
  logic  [Buffers-1:0]                  buffer_free;
  logic                                 flush_valid;
  logic  [BufferW-1:0]                  flush_index;
  logic                                 output_free;
  logic                                 load_restart;
  logic                                 load_buffer;

  assign output_free = !credit_cell_valid || credit_cell_ready;

  always_comb begin
    for (int k = 0; k < Buffers; k++) begin
      buffer_due[k] = buffer_valid_q[k] && (buffer_count_q[k] == SlotW'(CtrlEntries)
                    || buffer_age_q[k] >= regs.ctrl_wait || buffer_evict_q[k]);
      buffer_stale[k] = buffer_valid_q[k] && !up[buffer_dst_q[k][SrcW-1:0]];
    end
    flush_valid = 1'b0;
    flush_index = '0;
    for (int k = Buffers - 1; k >= 0; k--) begin
      if (buffer_due[k] && !buffer_stale[k]) begin
        flush_valid = 1'b1;
        flush_index = BufferW'(k);
      end
    end
  end

  // Restart cells and batches alternate while both wait. After reset a card
  // requests every reachable card, and strict priority for those requests
  // would hold grant entries back for more than a hundred cycles.
  logic prefer_restart_q;

  assign load_restart = output_free && restart_valid && (prefer_restart_q || !flush_valid);
  assign load_buffer  = output_free && flush_valid && !load_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_restart_q <= 1'b1;
    end else if (output_free && restart_valid && flush_valid) begin
      prefer_restart_q <= !prefer_restart_q;
    end
  end

  assign restart_take = load_restart;

  // ===========================================================================
  // Entry intake
  // ===========================================================================

  logic               entry_drop;
  logic               append_valid;
  logic [BufferW-1:0] append_index;
  logic               allocate_valid;
  logic [BufferW-1:0] allocate_index;
  logic [BufferW-1:0] evict_pointer_q;

  always_comb begin
    for (int k = 0; k < Buffers; k++) begin
      logic leaving;
      leaving = (load_buffer && flush_index == BufferW'(k)) || buffer_stale[k];
      buffer_match[k] = buffer_valid_q[k] && !leaving && buffer_dst_q[k] == entry_card
                      && buffer_count_q[k] < SlotW'(CtrlEntries);
      buffer_free[k] = !buffer_valid_q[k];
    end
    append_valid   = 1'b0;
    append_index   = '0;
    allocate_valid = 1'b0;
    allocate_index = '0;
    for (int k = Buffers - 1; k >= 0; k--) begin
      if (buffer_match[k]) begin
        append_valid = 1'b1;
        append_index = BufferW'(k);
      end
      if (buffer_free[k]) begin
        allocate_valid = 1'b1;
        allocate_index = BufferW'(k);
      end
    end
  end

  // Entries for a card that is down are stale by the time it comes back up
  assign entry_drop  = !(int'(entry_card) < Cards) || !up[entry_card[SrcW-1:0]];
  assign entry_ready = entry_drop || append_valid || allocate_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_valid_q  <= '0;
      buffer_dst_q    <= '0;
      buffer_count_q  <= '0;
      buffer_age_q    <= '0;
      buffer_evict_q  <= '0;
      evict_pointer_q <= '0;
    end else begin
      for (int k = 0; k < Buffers; k++) begin
        if (buffer_valid_q[k] && buffer_age_q[k] != '1) begin
          buffer_age_q[k] <= buffer_age_q[k] + AgeW'(1);
        end
        if ((load_buffer && flush_index == BufferW'(k)) || buffer_stale[k]) begin
          buffer_valid_q[k] <= 1'b0;
          buffer_evict_q[k] <= 1'b0;
        end
      end
      if (entry_valid && !entry_drop) begin
        if (append_valid) begin
          buffer_count_q[append_index] <= buffer_count_q[append_index] + SlotW'(1);
        end else if (allocate_valid) begin
          buffer_valid_q[allocate_index] <= 1'b1;
          buffer_dst_q[allocate_index]   <= entry_card;
          buffer_count_q[allocate_index] <= SlotW'(1);
          buffer_age_q[allocate_index]   <= '0;
          buffer_evict_q[allocate_index] <= 1'b0;
        end else begin
          // every buffer holds another card: send one early
          buffer_evict_q[evict_pointer_q] <= 1'b1;
          evict_pointer_q <= (evict_pointer_q == BufferW'(Buffers - 1)) ? '0
                           : evict_pointer_q + BufferW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (entry_valid && !entry_drop) begin
      if (append_valid) begin
        buffer_slot_q[append_index][buffer_count_q[append_index]] <= '{
            port: entry.port,
            cls: entry.cls,
            granted: entry.a,
            close: entry.b[0]
        };
      end else if (allocate_valid) begin
        buffer_slot_q[allocate_index][0] <= '{
            port: entry.port,
            cls: entry.cls,
            granted: entry.a,
            close: entry.b[0]
        };
      end
    end
  end

  // ===========================================================================
  // Output register
  // ===========================================================================

  ctrl_cell_t next_cell;

  always_comb begin
    next_cell = '0;
    if (load_restart) begin
      next_cell.dst     = restart_card;
      next_cell.restart = restart_code;
    end else begin
      next_cell.dst     = buffer_dst_q[flush_index];
      next_cell.restart = RESTART_NONE;
      next_cell.count   = word_idx_t'(buffer_count_q[flush_index]);
      for (int i = 0; i < CtrlEntries; i++) begin
        if (SlotW'(i) < buffer_count_q[flush_index]) begin
          next_cell.entries[i].etype = ENTRY_GRANT;
          next_cell.entries[i].port  = buffer_slot_q[flush_index][i].port;
          next_cell.entries[i].cls   = buffer_slot_q[flush_index][i].cls;
          next_cell.entries[i].a     = buffer_slot_q[flush_index][i].granted;
          next_cell.entries[i].b     = count_t'(buffer_slot_q[flush_index][i].close);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_cell_valid <= 1'b0;
      credit_cell       <= '0;
    end else if (output_free) begin
      credit_cell_valid <= load_restart || load_buffer;
      if (load_restart || load_buffer) begin
        credit_cell <= next_cell;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_cell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_cell_valid && !credit_cell_ready |=> credit_cell_valid && $stable(
      credit_cell
  ))
  else $error("credit cell dropped or changed before it was taken");

  a_entry_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid && !entry_ready |=> entry_valid && $stable(
      entry
  ))
  else $error("grant entry dropped or changed before it was taken");

  a_cell_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      credit_cell_valid |-> int'(credit_cell.count) <= CtrlEntries)
  else $error("credit cell with too many entries");

  a_entries_are_grants :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry.etype == ENTRY_GRANT)
  else $error("entry other than a grant");

  for (genvar k = 0; k < Buffers; k++) begin : g_buffer_check
    a_buffer_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        buffer_valid_q[k] |-> buffer_count_q[k] != '0 && int'(buffer_count_q[k]) <= CtrlEntries)
    else $error("batch buffer %0d count out of range", k);
  end
`endif

endmodule
