// ============================================================================
// fl_egq_buf.sv : egress buffer banks and per-bank free lists
// ============================================================================

module fl_egq_buf #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    localparam int Pages = CFG.egq_pages,
    localparam int Banks = CFG.egq_banks,
    localparam int BankPages = Pages / Banks,
    localparam int BankW = (Banks > 1) ? $clog2(Banks) : 1,
    localparam int RowW = $clog2(BankPages)
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    // cell write, page returned in the transfer cycle
    input  logic                                                                 wr_valid,
    output logic                                                                 wr_ready,
    input  logic              [fl_pkg::PayloadBits-1:0]                          wr_data,
    output fl_pkg::egq_page_t                                                    wr_page,
    // two page reads in different banks, data one cycle later
    input  logic              [                    1:0]                          rd_valid,
    input  fl_pkg::egq_page_t [                    1:0]                          rd_page,
    output logic              [                    1:0][fl_pkg::PayloadBits-1:0] rd_data,
    // freed page
    input  logic                                                                 free_valid,
    input  fl_pkg::egq_page_t                                                    free_page
);

  import fl_pkg::*;

  typedef logic [RowW-1:0] row_t;

  logic [Banks-1:0]                  avail_q;
  row_t                              avail_row_q [Banks];
  logic [Banks-1:0]                  take;
  logic [Banks-1:0]                  candidate;
  logic [Banks-1:0]                  read_bank;
  logic [BankW-1:0]                  pointer_q;
  logic [BankW-1:0]                  chosen;
  logic                              chosen_any;

  logic [Banks-1:0][PayloadBits-1:0] bank_rdata;
  logic [      1:0][      BankW-1:0] read_bank_q;

  // ==========================================================================
  // Write steering
  // ==========================================================================

  // A write never takes a bank that a read uses in the same cycle
  always_comb begin
    read_bank = '0;
    for (int k = 0; k < 2; k++) begin
      if (rd_valid[k]) begin
        read_bank[BankW'(rd_page[k])] = 1'b1;
      end
    end
  end

  assign candidate = avail_q & ~read_bank;

  always_comb begin
    chosen     = '0;
    chosen_any = 1'b0;
    for (int k = Banks - 1; k >= 0; k--) begin
      logic [BankW-1:0] bank;
      bank = BankW'((int'(pointer_q) + k) % Banks);
      if (candidate[bank]) begin
        chosen     = bank;
        chosen_any = 1'b1;
      end
    end
  end

  assign wr_ready = chosen_any;
  assign wr_page  = egq_page_t'({avail_row_q[chosen], chosen});

  always_comb begin
    take = '0;
    if (wr_valid && wr_ready) begin
      take[chosen] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pointer_q <= '0;
    end else if (wr_valid && wr_ready) begin
      pointer_q <= BankW'((int'(chosen) + 1) % Banks);
    end
  end

  // ==========================================================================
  // Banks: free list, next free page, one-port array
  // ==========================================================================

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic [RowW:0] fresh_q;
    logic          push;
    logic          push_ready;
    logic          list_valid;
    logic          list_pop;
    row_t          list_row;
    logic          refill;
    logic          write_here;
    logic          write_bank;
    logic          read_here;
    row_t          free_row;
    row_t          read_row;

    assign free_row = row_t'(free_page >> BankW);
    assign read_row = (rd_valid[1] && BankW'(rd_page[1]) == BankW'(b)) ? row_t'(rd_page[1] >> BankW) :
                                                                        row_t'(rd_page[0] >> BankW);
    assign push = free_valid && (BankW'(free_page) == BankW'(b));

    fl_fifo #(
        .T    (row_t),
        .Depth(BankPages)
    ) u_free (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (push_ready),
        .in_data  (free_row),
        .out_valid(list_valid),
        .out_ready(list_pop),
        .out_data (list_row),
        .count    ()
    );

    // Pages never used come from a counter, so reset needs no sweep
    assign refill   = !avail_q[b] || take[b];
    assign list_pop = refill && list_valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        avail_q[b] <= 1'b0;
        fresh_q    <= '0;
      end else if (refill) begin
        if (list_valid) begin
          avail_q[b] <= 1'b1;
        end else if (fresh_q < (RowW + 1)'(BankPages)) begin
          avail_q[b] <= 1'b1;
          fresh_q    <= fresh_q + 1'b1;
        end else begin
          avail_q[b] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (refill) begin
        avail_row_q[b] <= list_valid ? list_row : row_t'(fresh_q);
      end
    end

    assign write_here = take[b];
    assign read_here  = read_bank[b];
    assign write_bank = chosen_any && (chosen == BankW'(b));

    // The chosen bank is never read, so it is addressed for the write
    // whether or not one comes, which keeps the write valid input off the
    // address pins of every macro.
    fl_ram_1p #(
        .Depth(BankPages),
        .Width(PayloadBits)
    ) u_array (
        .clk  (clk),
        .en   (write_here || read_here),
        .we   (write_here),
        .addr (write_bank ? avail_row_q[b] : read_row),
        .wdata(wr_data),
        .rdata(bank_rdata[b])
    );

`ifndef SYNTHESIS
    a_free_list_room :
    assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready)
    else $error("bank %0d free list overflow", b);

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(write_bank && read_here))
    else $error("bank %0d chosen for the write and read in one cycle", b);
`endif
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rd_valid[k]) begin
        read_bank_q[k] <= BankW'(rd_page[k]);
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_read_data
    assign rd_data[k] = bank_rdata[read_bank_q[k]];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar k = 0; k < 2; k++) begin : g_read_checks
    a_page_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[k] |-> int'(rd_page[k]) < Pages)
    else $error("read of page %0d past the buffer", rd_page[k]);

    a_write_not_read_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_valid && wr_ready && rd_valid[k]) |-> BankW'(wr_page) != BankW'(rd_page[k]))
    else $error("write steered into the bank being read");
  end

  a_reads_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid == 2'b11 |-> BankW'(rd_page[0]) != BankW'(rd_page[1]))
  else $error("two reads of bank %0d in one cycle", BankW'(rd_page[0]));

  a_free_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> int'(free_page) < Pages)
  else $error("free of page %0d past the buffer", free_page);

  a_wr_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_ready |-> !$isunknown(
      wr_page
  ))
  else $error("write page unknown");
`endif

endmodule
