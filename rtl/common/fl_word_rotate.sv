// ============================================================================
// fl_word_rotate.sv : logarithmic word rotator with optional pipeline
// ============================================================================

module fl_word_rotate #(
    parameter int Words = 16,
    parameter int WordBits = 64,
    parameter int Stages = 0,
    localparam int Levels = $clog2(Words),
    localparam int AmountBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                in_valid,
    input  logic [AmountBits-1:0]               amount,
    input  logic [     Words-1:0][WordBits-1:0] in_data,
    output logic                                out_valid,
    output logic [     Words-1:0][WordBits-1:0] out_data
);

  logic                                level_valid [Levels+1];
  logic [AmountBits-1:0]               level_amount[Levels+1];
  logic [     Words-1:0][WordBits-1:0] level_data  [Levels+1];

  assign level_valid[0]  = in_valid;
  assign level_amount[0] = amount;
  assign level_data[0]   = in_data;

  // ---------------------------------------------------------------------------
  // Level l rotates by 2**l words when amount bit l is set
  // ---------------------------------------------------------------------------

  for (genvar l = 0; l < Levels; l++) begin : g_level
    localparam int Shift = (2 ** l) % Words;
    localparam bit Registered = (Stages > 0) && ((((l + 1) % Stages) == 0) || (l == Levels - 1));

    logic [Words-1:0][WordBits-1:0] rotated;

    for (genvar j = 0; j < Words; j++) begin : g_word
      assign rotated[j] = level_amount[l][l] ? level_data[l][(j+Words-Shift)%Words] :
                                               level_data[l][j];
    end

    if (Registered) begin : g_register
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          level_valid[l+1] <= 1'b0;
        end else begin
          level_valid[l+1] <= level_valid[l];
        end
      end

      always_ff @(posedge clk) begin
        if (level_valid[l]) begin
          level_amount[l+1] <= level_amount[l];
          level_data[l+1]   <= rotated;
        end
      end
    end else begin : g_wire
      assign level_valid[l+1]  = level_valid[l];
      assign level_amount[l+1] = level_amount[l];
      assign level_data[l+1]   = rotated;
    end
  end

  assign out_valid = level_valid[Levels];
  assign out_data  = level_data[Levels];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int Latency = (Stages > 0) ? (Levels + Stages - 1) / Stages : 0;

  if (Latency > 0) begin : g_latency_check
    a_valid_latency :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> ##Latency out_valid)
    else $error("rotated word lost in the pipeline");
  end

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_data))
  else $error("rotated words unknown");

  if ((2 ** AmountBits) != Words) begin : g_range_check
    a_amount_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> amount < AmountBits'(Words))
    else $error("rotate amount past the word count");
  end
`endif

endmodule
