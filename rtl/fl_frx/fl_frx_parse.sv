// =============================================================================
// fl_frx_parse.sv  Record start parser for received data cells
// =============================================================================

module fl_frx_parse #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type cell_t = fl_pkg::fl_cell_t,
    parameter type rcell_t = fl_pkg::fl_rcell_t
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   enable,
    input  logic   in_valid,
    input  cell_t  in_cell,
    output logic   out_valid,
    output rcell_t out_cell
);

  import fl_pkg::*;

  // Offset past the last payload word, for a record that leaves the cell
  localparam word_idx_t PastEnd = NoRecord;

  typedef struct packed {
    word_idx_t next;
    logic      err;
    len_t      len;
  } word_info_t;

  typedef struct packed {
    logic      valid;
    word_idx_t offset;
  } start_t;

  // ---------------------------------------------------------------------------
  // Stage 1: every word read as a delimiter
  // ---------------------------------------------------------------------------

  logic                          s1_valid_q;
  cell_t                         s1_cell_q;
  word_info_t [PayloadWords-1:0] s1_info_q;
  word_info_t [PayloadWords-1:0] info;

  // A delimiter that fails its check is errored and ends the walk, because
  // its length cannot be trusted.
  always_comb begin
    for (int w = 0; w < PayloadWords; w++) begin
      fl_delim_t delim;
      logic [11:0] after;
      delim       = fl_delim_t'(in_cell.payload[w*WordBits+:WordBits]);
      after       = 12'(w) + 12'(record_words(delim.len));
      info[w].len = delim.len;
      info[w].err = delim.err || !delim_ok(delim);
      if (!delim_ok(delim) || (after >= 12'(PayloadWords))) begin
        info[w].next = PastEnd;
      end else begin
        info[w].next = word_idx_t'(after);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else if (enable) begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s1_cell_q <= in_cell;
      s1_info_q <= info;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: first three starts
  // ---------------------------------------------------------------------------

  function automatic start_t follow(start_t from, word_info_t [PayloadWords-1:0] table_in,
                                    word_idx_t fill);
    start_t to;
    to.offset = PastEnd;
    for (int w = 0; w < PayloadWords; w++) begin
      if (from.offset == word_idx_t'(w)) begin
        to.offset = table_in[w].next;
      end
    end
    to.valid = from.valid && (to.offset < fill);
    return to;
  endfunction

  logic                          s2_valid_q;
  cell_t                         s2_cell_q;
  word_info_t [PayloadWords-1:0] s2_info_q;
  start_t     [MaxRecStarts-1:0] s2_start_q;
  start_t     [MaxRecStarts-1:0] s2_start;

  // a void cell carries no payload to parse
  always_comb begin
    s2_start           = '0;
    s2_start[0].offset = s1_cell_q.hdr.first_off;
    s2_start[0].valid  = !s1_cell_q.hdr.void_cell && (s1_cell_q.hdr.first_off < s1_cell_q.hdr.fill);
    s2_start[1]        = follow(s2_start[0], s1_info_q, s1_cell_q.hdr.fill);
    s2_start[2]        = follow(s2_start[1], s1_info_q, s1_cell_q.hdr.fill);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else if (enable) begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      s2_cell_q  <= s1_cell_q;
      s2_info_q  <= s1_info_q;
      s2_start_q <= s2_start;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: last start and the record table
  // ---------------------------------------------------------------------------

  logic                      out_valid_q;
  rcell_t                    out_cell_q;
  start_t [MaxRecStarts-1:0] s3_start;
  rcell_t                    parsed;

  always_comb begin
    s3_start    = s2_start_q;
    s3_start[3] = follow(s2_start_q[2], s2_info_q, s2_cell_q.hdr.fill);
  end

  always_comb begin
    parsed         = '0;
    parsed.hdr     = s2_cell_q.hdr;
    parsed.payload = s2_cell_q.payload;
    for (int r = 0; r < MaxRecStarts; r++) begin
      if (s3_start[r].valid) begin
        parsed.recs[r].valid  = 1'b1;
        parsed.recs[r].offset = s3_start[r].offset;
        for (int w = 0; w < PayloadWords; w++) begin
          if (s3_start[r].offset == word_idx_t'(w)) begin
            parsed.recs[r].err = s2_info_q[w].err;
            parsed.recs[r].len = s2_info_q[w].len;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (enable) begin
      out_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      out_cell_q <= parsed;
    end
  end

  assign out_valid = out_valid_q;
  assign out_cell  = out_cell_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  for (genvar r = 1; r < MaxRecStarts; r++) begin : g_order
    a_starts_ascend :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid && out_cell.recs[r].valid |->
        out_cell.recs[r-1].valid && (out_cell.recs[r].offset > out_cell.recs[r-1].offset))
    else $error("record starts out of order");
  end

  a_src_in_build :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> int'(out_cell.hdr.src) < CFG.cards)
  else $error("data cell from a card outside the build");

  a_starts_inside_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_cell.recs[0].valid |-> out_cell.recs[0].offset < out_cell.hdr.fill)
  else $error("record start past the fill");
`endif

endmodule
