// ============================================================================
// fl_fifo.sv : synchronous FIFO on flops or on a RAM
// ============================================================================

module fl_fifo #(
    parameter type T = logic,
    parameter int Depth = 4,
    localparam int CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    output logic                 in_ready,
    input  T                     in_data,
    output logic                 out_valid,
    input  logic                 out_ready,
    output T                     out_data,
    output logic [CountBits-1:0] count
);

  localparam int FlopMaxDepth = 16;
  localparam int DataBits = $bits(T);

  logic                 push;
  logic                 pop;
  logic                 in_ready_q;
  logic [CountBits-1:0] count_q;
  logic [CountBits-1:0] count_next;

  assign push     = in_valid && in_ready_q;
  assign pop      = out_valid && out_ready;
  assign in_ready = in_ready_q;
  assign count    = count_q;

  // ---------------------------------------------------------------------------
  // Occupancy and ready
  // ---------------------------------------------------------------------------

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + CountBits'(1);
    end else if (pop && !push) begin
      count_next = count_q - CountBits'(1);
    end
  end

  // Ready stays low through reset, so nothing is taken while the FIFO is held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q    <= '0;
      in_ready_q <= 1'b0;
    end else begin
      count_q    <= count_next;
      in_ready_q <= count_next < CountBits'(Depth);
    end
  end

  if (Depth <= FlopMaxDepth) begin : g_flops

    // -------------------------------------------------------------------------
    // Flop storage: output register in front of a ring of Depth-1 entries
    // -------------------------------------------------------------------------

    localparam int RingDepth = Depth - 1;
    localparam int RingPtrBits = (RingDepth > 1) ? $clog2(RingDepth) : 1;
    localparam int RingCountBits = (RingDepth > 0) ? $clog2(RingDepth + 1) : 1;

    logic                     head_valid_q;
    T                         head_data_q;
    logic                     head_free;
    logic                     ring_read;
    logic                     ring_write;
    logic                     ring_empty;
    T                         ring_head;
    logic [RingCountBits-1:0] ring_count_q;

    assign head_free  = !head_valid_q || out_ready;
    assign ring_empty = ring_count_q == '0;
    assign ring_read  = head_free && !ring_empty;
    assign ring_write = push && !(head_free && ring_empty);

    // output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q <= 1'b0;
      end else if (head_free) begin
        head_valid_q <= !ring_empty || push;
      end
    end

    always_ff @(posedge clk) begin
      if (head_free) begin
        head_data_q <= ring_empty ? in_data : ring_head;
      end
    end

    assign out_valid = head_valid_q;
    assign out_data  = head_data_q;

    // ring behind the output register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_count_q <= '0;
      end else if (ring_read != ring_write) begin
        ring_count_q <= ring_write ? ring_count_q + RingCountBits'(1) :
                                     ring_count_q - RingCountBits'(1);
      end
    end

    if (RingDepth > 0) begin : g_ring
      T                       ring_data_q      [RingDepth];
      logic [RingPtrBits-1:0] ring_read_ptr_q;
      logic [RingPtrBits-1:0] ring_write_ptr_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ring_read_ptr_q  <= '0;
          ring_write_ptr_q <= '0;
        end else begin
          if (ring_read) begin
            ring_read_ptr_q <= (ring_read_ptr_q == RingPtrBits'(RingDepth - 1)) ? '0 :
                                                                                 ring_read_ptr_q + RingPtrBits'(1);
          end
          if (ring_write) begin
            ring_write_ptr_q <= (ring_write_ptr_q == RingPtrBits'(RingDepth - 1)) ? '0 :
                                                                                   ring_write_ptr_q + RingPtrBits'(1);
          end
        end
      end

      // Entries are selected by compare, so a ring of other than 2**n
      // entries never indexes past its end
      for (genvar e = 0; e < RingDepth; e++) begin : g_entry
        always_ff @(posedge clk) begin
          if (ring_write && (ring_write_ptr_q == RingPtrBits'(e))) begin
            ring_data_q[e] <= in_data;
          end
        end
      end

      always_comb begin
        ring_head = ring_data_q[0];
        for (int e = 1; e < RingDepth; e++) begin
          if (ring_read_ptr_q == RingPtrBits'(e)) begin
            ring_head = ring_data_q[e];
          end
        end
      end
    end else begin : g_no_ring
      assign ring_head = in_data;
    end

  end else begin : g_ram

    // -------------------------------------------------------------------------
    // RAM storage with a three-entry output stage
    // -------------------------------------------------------------------------

    // Three stage entries cover the read in flight and the entry being popped,
    // so the read enable never waits on out_ready and one pop per cycle holds.
    localparam int AddrBits = $clog2(Depth);
    localparam int StageDepth = 3;
    localparam int StagePtrBits = 2;
    localparam int StageCountBits = 2;

    logic [      AddrBits-1:0] read_ptr_q;
    logic [      AddrBits-1:0] write_ptr_q;
    logic [     CountBits-1:0] ram_count_q;
    logic                      ram_read;
    logic                      read_pending_q;
    logic [      DataBits-1:0] ram_rdata;
    T                          stage_data_q      [StageDepth];
    logic [  StagePtrBits-1:0] stage_read_ptr_q;
    logic [  StagePtrBits-1:0] stage_write_ptr_q;
    logic [StageCountBits-1:0] stage_count_q;
    logic                      stage_write;

    assign ram_read = (ram_count_q != '0) &&
        ((stage_count_q + StageCountBits'(read_pending_q)) < StageCountBits'(StageDepth));
    assign stage_write = read_pending_q;

    fl_ram_1r1w #(
        .Depth(Depth),
        .Width(DataBits)
    ) u_ram (
        .clk  (clk),
        .we   (push),
        .waddr(write_ptr_q),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(read_ptr_q),
        .rdata(ram_rdata)
    );

    // RAM pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ptr_q     <= '0;
        write_ptr_q    <= '0;
        ram_count_q    <= '0;
        read_pending_q <= 1'b0;
      end else begin
        read_pending_q <= ram_read;
        if (ram_read) begin
          read_ptr_q <= (read_ptr_q == AddrBits'(Depth - 1)) ? '0 : read_ptr_q + AddrBits'(1);
        end
        if (push) begin
          write_ptr_q <= (write_ptr_q == AddrBits'(Depth - 1)) ? '0 : write_ptr_q + AddrBits'(1);
        end
        if (push != ram_read) begin
          ram_count_q <= push ? ram_count_q + CountBits'(1) : ram_count_q - CountBits'(1);
        end
      end
    end

    // output stage
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_read_ptr_q  <= '0;
        stage_write_ptr_q <= '0;
        stage_count_q     <= '0;
      end else begin
        if (pop) begin
          stage_read_ptr_q <= (stage_read_ptr_q == StagePtrBits'(StageDepth - 1)) ? '0 :
                                                                                   stage_read_ptr_q + StagePtrBits'(1);
        end
        if (stage_write) begin
          stage_write_ptr_q <= (stage_write_ptr_q == StagePtrBits'(StageDepth - 1)) ? '0 :
                                                                                     stage_write_ptr_q + StagePtrBits'(1);
        end
        if (stage_write != pop) begin
          stage_count_q <= stage_write ? stage_count_q + StageCountBits'(1) :
                                         stage_count_q - StageCountBits'(1);
        end
      end
    end

    for (genvar e = 0; e < StageDepth; e++) begin : g_stage_entry
      always_ff @(posedge clk) begin
        if (stage_write && (stage_write_ptr_q == StagePtrBits'(e))) begin
          stage_data_q[e] <= T'(ram_rdata);
        end
      end
    end

    always_comb begin
      out_data = stage_data_q[0];
      for (int e = 1; e < StageDepth; e++) begin
        if (stage_read_ptr_q == StagePtrBits'(e)) begin
          out_data = stage_data_q[e];
        end
      end
    end

    assign out_valid = stage_count_q != '0;

`ifndef SYNTHESIS
    a_stage_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage_write |-> (stage_count_q < StageCountBits'(StageDepth)) || pop)
    else $error("output stage overflow");

    a_ram_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ram_count_q <= CountBits'(Depth))
    else $error("RAM count past depth");
`endif

  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_ready_matches_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> count_q < CountBits'(Depth))
  else $error("ready while full");

  if ((2 ** CountBits - 1) != Depth) begin : g_count_check
    a_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountBits'(Depth))
    else $error("count past depth");
  end

  a_empty_no_output :
  assert property (@(posedge clk) disable iff (!rst_n) (count_q == '0) |-> !out_valid)
  else $error("output valid while empty");

  a_output_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("output dropped or changed before it was taken");

  a_input_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("input dropped or changed before it was taken");
`endif

endmodule
