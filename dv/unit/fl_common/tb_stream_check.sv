// ============================================================================
// tb_stream_check.sv : stream driver and scoreboard for buffers
// ============================================================================

module tb_stream_check #(
    parameter type T = logic,
    parameter int Capacity = 4,
    parameter int Latency = 1,
    parameter bit CheckCount = 1'b1,
    parameter bit CheckRate = 1'b1
) (
    input  logic clk,
    input  logic rst_n,
    output logic in_valid,
    input  logic in_ready,
    output T     in_data,
    input  logic out_valid,
    output logic out_ready,
    input  T     out_data,
    input  int   count,
    output int   transfers
);

  typedef struct {
    T       data;
    longint cycle;
  } entry_t;

  localparam int DataBits = $bits(T);

  // Phases of the traffic
  localparam int PhaseRandom = 0;
  localparam int PhaseFullRate = 1;
  localparam int PhaseFill = 2;
  localparam int PhaseDrain = 3;

  entry_t model               [$];
  longint now = 0;
  longint last_pop = 0;
  bit     expect_ready = 1'b0;
  int     phase = PhaseRandom;
  int     phase_left = 0;
  int     phase_cycles = 0;
  int     valid_pct = 50;
  int     ready_pct = 50;
  int     rate_cycles = 0;
  int     rate_pops = 0;
  int     rate_windows = 0;

  initial begin
    transfers = 0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
  end

  function automatic T random_item();
    logic [DataBits+31:0] raw;
    for (int i = 0; i < DataBits; i += 32) begin
      raw[i+:32] = $urandom;
    end
    return T'(raw[DataBits-1:0]);
  endfunction

  task automatic fail(string reason);
    $display("FAIL: %m: %s at cycle %0d", reason, now);
    $fatal(1, reason);
  endtask

  task automatic next_phase();
    // A rate window needs a few cycles to fill the pipeline first
    if (phase == PhaseFullRate && CheckRate && rate_cycles > 0) begin
      if (rate_pops < rate_cycles - 1) begin
        fail($sformatf("full rate gave %0d transfers in %0d cycles", rate_pops, rate_cycles));
      end
      rate_windows++;
    end
    phase        = $urandom_range(3);
    phase_left   = $urandom_range(400, 100);
    phase_cycles = 0;
    rate_cycles  = 0;
    rate_pops    = 0;
    case (phase)
      PhaseFullRate: begin
        valid_pct = 100;
        ready_pct = 100;
      end
      PhaseFill: begin
        valid_pct = 90;
        ready_pct = 10;
      end
      PhaseDrain: begin
        valid_pct = 10;
        ready_pct = 90;
      end
      default: begin
        valid_pct = $urandom_range(100, 1);
        ready_pct = $urandom_range(100, 1);
      end
    endcase
  endtask

  // ==========================================================================
  // Check on every edge, then drive the next cycle
  // ==========================================================================

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      if (in_ready) begin
        fail("input ready during reset");
      end
      model.delete();
      phase_cycles = 0;
      rate_cycles  = 0;
      rate_pops    = 0;
      expect_ready = 1'b0;
      last_pop     = now;
      in_valid  <= ($urandom_range(1) == 1);
      in_data   <= random_item();
      out_ready <= ($urandom_range(1) == 1);
    end else begin

      // ready and occupancy
      if (in_ready !== expect_ready) begin
        fail($sformatf(
             "ready %0b, model expects %0b with %0d held", in_ready, expect_ready, model.size()));
      end
      if (CheckCount && count != model.size()) begin
        fail($sformatf("count %0d, model holds %0d", count, model.size()));
      end
      if (model.size() == 0 && out_valid) begin
        fail("output valid while the model is empty");
      end
      if (model.size() > 0 && !out_valid && now >= model[0].cycle + Latency &&
          now >= last_pop + Latency) begin
        fail("head entry late");
      end

      // pop, then push
      if (out_valid && out_ready) begin
        if (out_data !== model[0].data) begin
          fail($sformatf("data %h, expected %h", out_data, model[0].data));
        end
        void'(model.pop_front());
        transfers++;
        last_pop = now;
      end
      if (in_valid && in_ready) begin
        model.push_back('{data: in_data, cycle: now});
      end
      expect_ready = model.size() < Capacity;

      // rate window
      if (phase == PhaseFullRate) begin
        phase_cycles++;
        if (phase_cycles > 2 * Latency + Capacity + 2) begin
          rate_cycles++;
          rate_pops += (out_valid && out_ready) ? 1 : 0;
        end
      end
      phase_left--;
      if (phase_left <= 0) begin
        next_phase();
      end

      // drive
      if (!in_valid || in_ready) begin
        in_valid <= ($urandom_range(99) < valid_pct);
        in_data  <= random_item();
      end
      out_ready <= ($urandom_range(99) < ready_pct);
    end
  end

  // ==========================================================================
  // Stimulus digest
  // ==========================================================================

  always @(posedge clk) begin
    `FL_DIGEST(rst_n)
    `FL_DIGEST(in_valid)
    `FL_DIGEST(in_data)
    `FL_DIGEST(out_ready)
  end

endmodule
