// ============================================================================
// fl_mem_rd.sv : tagged cell reads and per-VOQ reorder
// ============================================================================

module fl_mem_rd #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type rd_req_t = fl_pkg::fl_rd_req_t,
    parameter type dcell_t = fl_pkg::fl_dcell_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      rd_req_valid,
    output logic                                      rd_req_ready,
    input  rd_req_t                                   rd_req,
    output logic                                      dcell_valid,
    input  logic                                      dcell_ready,
    output dcell_t                                    dcell,
    output logic                                      free_valid,
    input  logic                                      free_ready,
    output fl_pkg::page_t                             free_page,
    output logic          [1:0]                       arvalid,
    input  logic          [1:0]                       arready,
    output logic          [1:0][  fl_pkg::AxiIdW-1:0] arid,
    output logic          [1:0][fl_pkg::AxiAddrW-1:0] araddr,
    output logic          [1:0][                 7:0] arlen,
    output logic          [1:0][                 2:0] arsize,
    output logic          [1:0][                 1:0] arburst,
    input  logic          [1:0]                       rvalid,
    output logic          [1:0]                       rready,
    input  logic          [1:0][  fl_pkg::AxiIdW-1:0] rid,
    input  logic          [1:0][ fl_pkg::MemBits-1:0] rdata,
    input  logic          [1:0][                 1:0] rresp,
    input  logic          [1:0]                       rlast,
    output logic                                      rd_err
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int Ports = 2;
  localparam int Tags = CFG.reads_per_port;
  localparam int TagW = $clog2(Tags);
  localparam int Ids = Ports * Tags;
  localparam int IdW = TagW + 1;
  localparam int LoadW = TagW + 1;
  localparam int UpperBits = fl_pkg::PayloadBits - fl_pkg::MemBits;
  localparam int OutDepth = 4;
  localparam int OutCountW = $clog2(OutDepth + 1);
  localparam int BeatOffsetBits = $clog2(fl_pkg::CellBytes);
  localparam logic [2:0] SizeBeat = 3'($clog2(fl_pkg::MemBytes));
  localparam logic [1:0] BurstIncr = 2'd1;

  // The read buffers use 64x64 register files. The power rails of the 128x64
  // register file lie closer to its pins than the wide-metal spacing, so the
  // router cannot reach those pins without a violation.
  localparam int ReadBufferRegfileDepth = 64;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [IdW-1:0] id_t;

  typedef struct packed {
    fl_pkg::fcc_t      fcc;
    fl_pkg::word_idx_t first_off;
    fl_pkg::word_idx_t fill;
    logic              void_cell;
  } cell_meta_t;

  typedef struct packed {
    tag_t tag;
    fl_pkg::page_t page;
  } ar_t;

  // ==========================================================================
  // Per-read state (flops, index {port, tag})
  // ==========================================================================

  logic            [  Ids-1:0]            busy_q;
  logic            [  Ids-1:0]            done_q;
  logic            [  Ids-1:0]            err_q;
  logic            [  Ids-1:0]            pred_pending_q;
  logic            [  Ids-1:0]            is_tail_q;
  logic            [  Ids-1:0]            has_succ_q;
  id_t                                    succ_q         [Ids];
  fl_pkg::fl_voq_t                        voq_q          [Ids];

  // ==========================================================================
  // Issue
  // ==========================================================================

  logic            [Ports-1:0]            tag_avail;
  logic            [Ports-1:0]            ar_in_ready;
  logic            [Ports-1:0]            port_room;
  logic            [Ports-1:0][LoadW-1:0] load_q;
  logic            [Ports-1:0]            issued_q;
  logic            [Ports-1:0]            freed_q;
  logic            [Ports-1:0][   TagW:0] init_q;
  logic            [Ports-1:0][      1:0] next_valid_q;
  tag_t            [Ports-1:0][      1:0] next_tag_q;
  logic            [Ports-1:0]            tag_fifo_valid;
  tag_t            [Ports-1:0]            tag_fifo_head;
  logic            [Ports-1:0]            tag_pop;
  logic            [Ports-1:0]            tag_push;
  tag_t            [Ports-1:0]            tag_push_data;
  logic            [Ports-1:0]            free_pop;
  logic                                   issue;
  logic                                   issue_port;
  tag_t                                   issue_tag;
  id_t                                    issue_id;
  logic            [  Ids-1:0]            match;
  logic                                   has_pred;
  cell_meta_t                             issue_meta;
  ar_t                                    issue_ar;

  for (genvar p = 0; p < Ports; p++) begin : g_issue_port
    assign tag_avail[p] = next_valid_q[p][0];
    assign port_room[p] = tag_avail[p] && ar_in_ready[p] &&
                          ((int'(load_q[p]) + int'(issued_q[p])) < Tags);
  end

  // Ready follows the port of the offered page, so one port out of tags
  // never holds up reads of the other
  assign issue_port = rd_req.page[0];
  assign rd_req_ready = port_room[issue_port];
  assign issue = rd_req_valid && rd_req_ready;
  assign issue_tag    = next_tag_q[issue_port][0];
  assign issue_id = {issue_port, issue_tag};

  // Previous unreleased read of the VOQ, at most one tail per VOQ
  always_comb begin
    for (int i = 0; i < Ids; i++) begin
      match[i] = busy_q[i] && is_tail_q[i] && (voq_q[i] == rd_req.voq);
    end
  end
  assign has_pred             = |match;

  assign issue_meta.fcc       = rd_req.fcc;
  assign issue_meta.first_off = rd_req.first_off;
  assign issue_meta.fill      = rd_req.fill;
  assign issue_meta.void_cell = rd_req.void_cell;
  assign issue_ar.tag         = issue_tag;
  assign issue_ar.page        = rd_req.page;

  // Tags come from a counter after reset, then from the returned-tag queue,
  // through two registers per port. A register is refilled by what the
  // registers held, not by this cycle's issue, so the request stays off the
  // queue count.
  for (genvar p = 0; p < Ports; p++) begin : g_tag_pool
    logic       take;
    logic       refill;
    logic       from_counter;
    tag_t       refill_tag;
    logic [1:0] held;
    logic [1:0] kept;

    assign take         = issue && (issue_port == 1'(p));
    assign from_counter = !init_q[p][TagW];
    assign held         = 2'(next_valid_q[p][0]) + 2'(next_valid_q[p][1]);
    assign kept         = held - 2'(take);
    assign refill       = !next_valid_q[p][1] && (from_counter || tag_fifo_valid[p]);
    assign refill_tag   = from_counter ? init_q[p][TagW-1:0] : tag_fifo_head[p];
    assign tag_pop[p]   = refill && !from_counter;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        init_q[p]       <= '0;
        next_valid_q[p] <= '0;
      end else begin
        if (refill && from_counter) begin
          init_q[p] <= init_q[p] + 1'b1;
        end
        next_valid_q[p][0] <= (kept != '0) || refill;
        next_valid_q[p][1] <= (kept == 2'd2) || ((kept == 2'd1) && refill);
      end
    end

    always_ff @(posedge clk) begin
      if (take) begin
        next_tag_q[p][0] <= next_tag_q[p][1];
      end
      if (refill) begin
        next_tag_q[p][kept[0]] <= refill_tag;
      end
    end

    fl_fifo #(
        .T    (tag_t),
        .Depth(Tags)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tag_push[p]),
        .in_ready (),
        .in_data  (tag_push_data[p]),
        .out_valid(tag_fifo_valid[p]),
        .out_ready(tag_pop[p]),
        .out_data (tag_fifo_head[p]),
        .count    ()
    );
  end

  // Reads in flight plus pages waiting on free, per port. The count follows
  // issues and frees a cycle late, so the request stays off its adder, and
  // the room check adds the issue still in that register.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      freed_q  <= '0;
      load_q   <= '0;
    end else begin
      for (int p = 0; p < Ports; p++) begin
        issued_q[p] <= issue && (issue_port == 1'(p));
        freed_q[p]  <= free_pop[p];
        if (issued_q[p] != freed_q[p]) begin
          load_q[p] <= freed_q[p] ? load_q[p] - 1'b1 : load_q[p] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Read address queues
  // ==========================================================================

  for (genvar p = 0; p < Ports; p++) begin : g_ar
    ar_t ar_out;

    fl_fifo #(
        .T    (ar_t),
        .Depth(2)
    ) u_ar_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (issue && issue_port == 1'(p)),
        .in_ready (ar_in_ready[p]),
        .in_data  (issue_ar),
        .out_valid(arvalid[p]),
        .out_ready(arready[p]),
        .out_data (ar_out),
        .count    ()
    );

    assign arid[p]    = fl_pkg::AxiIdW'(ar_out.tag);
    assign araddr[p]  = fl_pkg::AxiAddrW'({ar_out.page, {BeatOffsetBits{1'b0}}});
    assign arlen[p]   = 8'd1;
    assign arsize[p]  = SizeBeat;
    assign arburst[p] = BurstIncr;
  end

  // ==========================================================================
  // Read data into the reorder buffers
  // ==========================================================================

  logic [Ports-1:0] rready_q;
  logic [Ports-1:0] beat_lower;
  logic [Ports-1:0] beat_upper;
  logic [Ports-1:0] page_read_q;
  fl_pkg::page_t [Ports-1:0] page_rdata;
  logic [Ports-1:0] free_in_ready;
  logic [Ports-1:0] free_fifo_valid;
  fl_pkg::page_t [Ports-1:0] free_fifo_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q    <= '0;
      page_read_q <= '0;
    end else begin
      rready_q    <= '1;
      page_read_q <= beat_upper;
    end
  end

  assign rready = rready_q;

  // Release side
  logic                                             rel_valid_q;
  id_t                                              rel_id_q;
  logic                                             rd_valid_q;
  logic                                             rd_port_q;
  logic                                             rd_err_q;
  fl_pkg::fl_voq_t                                  rd_voq_q;
  logic            [Ports-1:0][fl_pkg::MemBits-1:0] lower_rdata;
  logic            [Ports-1:0][      UpperBits-1:0] upper_rdata;
  cell_meta_t      [Ports-1:0]                      meta_rdata;
  logic                                             rel_read;

  for (genvar p = 0; p < Ports; p++) begin : g_rbuf
    assign beat_lower[p] = rvalid[p] && rready_q[p] && !rlast[p];
    assign beat_upper[p] = rvalid[p] && rready_q[p] && rlast[p];

    fl_ram_1r1w #(
        .Depth          (Tags),
        .Width          (fl_pkg::MemBits),
        .RegfileMaxDepth(ReadBufferRegfileDepth)
    ) u_lower (
        .clk  (clk),
        .we   (beat_lower[p]),
        .waddr(tag_t'(rid[p])),
        .wdata(rdata[p]),
        .re   (rel_read && rel_id_q[TagW] == 1'(p)),
        .raddr(rel_id_q[TagW-1:0]),
        .rdata(lower_rdata[p])
    );

    fl_ram_1r1w #(
        .Depth          (Tags),
        .Width          (UpperBits),
        .RegfileMaxDepth(ReadBufferRegfileDepth)
    ) u_upper (
        .clk  (clk),
        .we   (beat_upper[p]),
        .waddr(tag_t'(rid[p])),
        .wdata(rdata[p][UpperBits-1:0]),
        .re   (rel_read && rel_id_q[TagW] == 1'(p)),
        .raddr(rel_id_q[TagW-1:0]),
        .rdata(upper_rdata[p])
    );

    fl_ram_1r1w #(
        .Depth(Tags),
        .Width($bits(cell_meta_t))
    ) u_meta (
        .clk  (clk),
        .we   (issue && issue_port == 1'(p)),
        .waddr(issue_tag),
        .wdata(issue_meta),
        .re   (rel_read && rel_id_q[TagW] == 1'(p)),
        .raddr(rel_id_q[TagW-1:0]),
        .rdata(meta_rdata[p])
    );

    // Page of each read, looked up when its last beat lands
    fl_ram_1r1w #(
        .Depth(Tags),
        .Width(fl_pkg::PageW)
    ) u_page (
        .clk  (clk),
        .we   (issue && issue_port == 1'(p)),
        .waddr(issue_tag),
        .wdata(rd_req.page),
        .re   (beat_upper[p]),
        .raddr(tag_t'(rid[p])),
        .rdata(page_rdata[p])
    );

    // Never full: entries are bounded by the port's load, at most Tags
    fl_fifo #(
        .T    (fl_pkg::page_t),
        .Depth(Tags)
    ) u_free_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (page_read_q[p]),
        .in_ready (free_in_ready[p]),
        .in_data  (page_rdata[p]),
        .out_valid(free_fifo_valid[p]),
        .out_ready(free_pop[p]),
        .out_data (free_fifo_head[p]),
        .count    ()
    );
  end

  // ==========================================================================
  // Free pages, merged over the ports
  // ==========================================================================

  logic free_skid_ready;
  logic free_turn_q;
  logic free_pick;
  fl_pkg::page_t free_pick_page;

  assign free_pick = free_fifo_valid[free_turn_q] ? free_turn_q : !free_turn_q;
  assign free_pick_page = free_fifo_head[free_pick];

  always_comb begin
    free_pop = '0;
    if (free_skid_ready && free_fifo_valid[free_pick]) begin
      free_pop[free_pick] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_turn_q <= 1'b0;
    end else if (|free_pop) begin
      free_turn_q <= !free_pick;
    end
  end

  fl_skid #(
      .T(fl_pkg::page_t)
  ) u_free_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (|free_pop),
      .in_ready (free_skid_ready),
      .in_data  (free_pick_page),
      .out_valid(free_valid),
      .out_ready(free_ready),
      .out_data (free_page)
  );

  // ==========================================================================
  // Release selection
  // ==========================================================================

  logic [      Ids-1:0] rel_onehot;
  logic                 slow_clear;
  id_t                  slow_succ_id;
  logic [OutCountW-1:0] out_count;
  logic                 out_in_ready;

  fl_mem_rel #(
      .CFG     (CFG),
      .OutDepth(OutDepth)
  ) u_rel (
      .clk           (clk),
      .rst_n         (rst_n),
      .busy_q        (busy_q),
      .done_q        (done_q),
      .pred_pending_q(pred_pending_q),
      .has_succ_q    (has_succ_q),
      .succ_q        (succ_q),
      .out_count     (out_count),
      .rd_valid_q    (rd_valid_q),
      .rel_onehot    (rel_onehot),
      .rel_valid_q   (rel_valid_q),
      .rel_id_q      (rel_id_q),
      .slow_clear    (slow_clear),
      .slow_succ_id  (slow_succ_id)
  );

  // Tags return a cycle after release, so a reused tag's first write never
  // meets the release read of its old contents
  for (genvar p = 0; p < Ports; p++) begin : g_tag_return
    assign tag_push[p]      = rel_valid_q && rel_id_q[TagW] == 1'(p);
    assign tag_push_data[p] = rel_id_q[TagW-1:0];
  end

  // ==========================================================================
  // Per-read state update
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q         <= '0;
      done_q         <= '0;
      err_q          <= '0;
      pred_pending_q <= '0;
      is_tail_q      <= '0;
      has_succ_q     <= '0;
    end else begin
      for (int i = 0; i < Ids; i++) begin
        if (issue && issue_id == id_t'(i)) begin
          busy_q[i]         <= 1'b1;
          done_q[i]         <= 1'b0;
          err_q[i]          <= 1'b0;
          pred_pending_q[i] <= has_pred;
          is_tail_q[i]      <= 1'b1;
          has_succ_q[i]     <= 1'b0;
        end else begin
          if (rel_onehot[i]) begin
            busy_q[i] <= 1'b0;
          end
          if (issue && match[i]) begin
            is_tail_q[i]  <= 1'b0;
            has_succ_q[i] <= 1'b1;
          end
          if (slow_clear && slow_succ_id == id_t'(i)) begin
            pred_pending_q[i] <= 1'b0;
          end
        end
      end
      for (int p = 0; p < Ports; p++) begin
        if (rvalid[p] && rready_q[p]) begin
          err_q[{1'(p), tag_t'(rid[p])}] <= err_q[{1'(p), tag_t'(rid[p])}] || rresp[p][1];
          if (rlast[p]) begin
            done_q[{1'(p), tag_t'(rid[p])}] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Ids; i++) begin
      if (issue && issue_id == id_t'(i)) begin
        voq_q[i] <= rd_req.voq;
      end
      if (issue && match[i]) begin
        succ_q[i] <= issue_id;
      end
    end
  end

  // ==========================================================================
  // Buffer read and cell output
  // ==========================================================================

  assign rel_read = rel_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= rel_read;
    end
  end

  always_ff @(posedge clk) begin
    if (rel_read) begin
      rd_port_q <= rel_id_q[TagW];
      rd_err_q  <= err_q[rel_id_q];
      rd_voq_q  <= voq_q[rel_id_q];
    end
  end

  dcell_t     out_cell;
  cell_meta_t out_meta;

  assign out_meta           = meta_rdata[rd_port_q];
  assign out_cell.payload   = {upper_rdata[rd_port_q], lower_rdata[rd_port_q]};
  assign out_cell.voq       = rd_voq_q;
  assign out_cell.fcc       = out_meta.fcc;
  assign out_cell.first_off = out_meta.first_off;
  assign out_cell.fill      = out_meta.fill;
  assign out_cell.void_cell = out_meta.void_cell || rd_err_q;
  assign rd_err             = rd_valid_q && rd_err_q;

  fl_fifo #(
      .T    (dcell_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_valid_q),
      .in_ready (out_in_ready),
      .in_data  (out_cell),
      .out_valid(dcell_valid),
      .out_ready(dcell_ready),
      .out_data (dcell),
      .count    (out_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_req_valid && !rd_req_ready |=> rd_req_valid && $stable(
      rd_req
  ))
  else $error("read request dropped or changed before it was taken");

  a_one_tail_per_voq :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match))
  else $error("two unreleased tails for one VOQ");

  a_alloc_free_tag :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !busy_q[issue_id])
  else $error("tag allocated while in use");

  for (genvar p = 0; p < Ports; p++) begin : g_port_checks
    a_r_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        rvalid[p] |-> busy_q[{1'(p), tag_t'(rid[p])}] && !done_q[{1'(p), tag_t'(rid[p])}])
    else $error("read data for a tag with no read outstanding on port %0d", p);

    a_rid_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[p] |-> int'(rid[p]) < Tags)
    else $error("read ID past the tag pool on port %0d", p);

    a_free_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) page_read_q[p] |-> free_in_ready[p])
    else $error("free queue overflow on port %0d", p);

    a_tag_registers :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!next_valid_q[p][1] || next_valid_q[p][0]) &&
        (next_valid_q[p] != 2'b11 || next_tag_q[p][0] != next_tag_q[p][1]))
    else $error("tag registers of port %0d not packed or holding one tag twice", p);

    a_load_bound :
    assert property (@(posedge clk) disable iff (!rst_n) load_q[p] <= LoadW'(Tags))
    else $error("port %0d load past the tag pool", p);

    a_ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        arvalid[p] && !arready[p] |=> arvalid[p] && $stable(
        araddr[p]
    ) && $stable(
        arid[p]
    ))
    else $error("read address changed before it was taken on port %0d", p);
  end

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q |-> out_in_ready)
  else $error("cell output overflow");

  a_dcell_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dcell_valid && !dcell_ready |=> dcell_valid && $stable(
      dcell
  ))
  else $error("cell changed before it was taken");

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid && !free_ready |=> free_valid && $stable(
      free_page
  ))
  else $error("free page changed before it was taken");
`endif

endmodule
