// ============================================================================
// tb_rotate_check.sv : random words and model for the rotator
// ============================================================================

module tb_rotate_check #(
    parameter int Words = 16,
    parameter int WordBits = 64,
    parameter int Stages = 0
) (
    input  logic clk,
    input  logic rst_n,
    output int   checked
);

  localparam int Levels = $clog2(Words);
  localparam int AmountBits = (Words > 1) ? $clog2(Words) : 1;
  localparam int Latency = (Stages > 0) ? (Levels + Stages - 1) / Stages : 0;

  typedef logic [Words-1:0][WordBits-1:0] words_t;

  typedef struct {
    bit     valid;
    words_t data;
  } expect_t;

  logic                     in_valid = 1'b0;
  logic    [AmountBits-1:0] amount = '0;
  words_t                   in_data = '0;
  logic                     out_valid;
  words_t                   out_data;
  expect_t                  line            [$];
  longint                   now = 0;

  initial checked = 0;

  fl_word_rotate #(
      .Words   (Words),
      .WordBits(WordBits),
      .Stages  (Stages)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .amount   (amount),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_data (out_data)
  );

  function automatic words_t random_words();
    logic [Words*WordBits+31:0] raw;
    for (int i = 0; i < Words * WordBits; i += 32) begin
      raw[i+:32] = $urandom;
    end
    return words_t'(raw[Words*WordBits-1:0]);
  endfunction

  always @(posedge clk) begin
    expect_t observed;
    expect_t due;
    now++;

    // model of what was applied before this edge
    observed.valid = in_valid && rst_n;
    for (int i = 0; i < Words; i++) begin
      observed.data[(i+int'(amount))%Words] = in_data[i];
    end

    if (!rst_n) begin
      line.delete();
      if (out_valid && Latency > 0) begin
        $display("FAIL: %m: output valid during reset at cycle %0d", now);
        $fatal(1, "rotator valid in reset");
      end
    end else begin
      line.push_back(observed);
      if (line.size() > Latency) begin
        due = line.pop_front();
        if (out_valid !== due.valid) begin
          $display("FAIL: %m: valid %0b, expected %0b at cycle %0d", out_valid, due.valid, now);
          $fatal(1, "rotator valid mismatch");
        end
        if (due.valid) begin
          if (out_data !== due.data) begin
            $display("FAIL: %m: words %h, expected %h at cycle %0d", out_data, due.data, now);
            $fatal(1, "rotator data mismatch");
          end
          checked++;
        end
      end else if (out_valid) begin
        $display("FAIL: %m: output valid too early after reset at cycle %0d", now);
        $fatal(1, "rotator valid too early");
      end
    end

    in_valid <= ($urandom_range(99) < 70);
    amount   <= AmountBits'($urandom_range(Words - 1));
    in_data  <= random_words();
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(in_valid)
    `FL_DIGEST(amount)
    `FL_DIGEST(in_data)
  end

endmodule
