// ============================================================================
// fl_deq_commit.sv : commit stream into the committed-tail tables
// ============================================================================

module fl_deq_commit #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type commit_t = fl_pkg::fl_commit_t,
    localparam int Cards = CFG.cards,
    localparam int CardIdxW = $clog2(Cards),
    localparam int PcW = fl_pkg::PortW + fl_pkg::ClassW,
    localparam int Voqs = Cards << PcW,
    localparam int VoqIdxW = CardIdxW + PcW
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              commit_valid,
    input  commit_t                                           commit,
    // VOQ state in flops
    input  logic                  [                 Voqs-1:0] has_data,
    input  logic                                              pend_valid,
    input  logic                  [              VoqIdxW-1:0] pend_index,
    input  logic                                              pend_data,
    input  logic                  [fl_deq_pkg::SlotCount-1:0] slot_owned,
    input  fl_pkg::fl_voq_t       [fl_deq_pkg::SlotCount-1:0] slot_voq,
    // applied commit
    output fl_deq_pkg::deq_cfwd_t                             cfwd,
    output logic                                              set_data,
    output logic                                              set_ready,
    output logic                                              set_owed,
    output logic                  [              VoqIdxW-1:0] set_index,
    // read port for the head table, data a cycle later
    input  logic                                              rd_valid,
    input  logic                  [              VoqIdxW-1:0] rd_index,
    input  logic                                              rd_init,
    output fl_deq_pkg::deq_tail_t                             rd_tail,
    output fl_pkg::page_t                                     rd_restart,
    output logic                  [                 Voqs-1:0] committed
);

  import fl_deq_pkg::deq_tail_t;

  localparam fl_pkg::word_idx_t FullWords = fl_pkg::word_idx_t'(fl_pkg::PayloadWords);

  typedef logic [VoqIdxW-1:0] vidx_t;

  function automatic vidx_t index_of(fl_pkg::fl_voq_t voq);
    return {voq.dst[CardIdxW-1:0], voq.port, voq.cls};
  endfunction

  logic           [Voqs-1:0] init_q;
  fl_pkg::count_t            cp_new;
  deq_tail_t                 rd_tail_raw;

  // ==========================================================================
  // Stage 0: commit registered at the port
  // ==========================================================================

  logic                      in_valid_q;
  commit_t                   in_commit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= commit_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      in_commit_q <= commit;
    end
  end

  // ==========================================================================
  // Stage 1: read the page count
  // ==========================================================================

  vidx_t          in_index;
  logic           m_valid_q;
  vidx_t          m_index;
  commit_t        m_commit_q;
  logic           m_init_q;
  fl_pkg::count_t count_rdata;

  assign in_index = index_of(in_commit_q.voq);

  fl_ram_1r1w #(
      .Depth(Voqs),
      .Width(fl_pkg::CountW)
  ) u_count (
      .clk  (clk),
      .we   (m_valid_q),
      .waddr(m_index),
      .wdata(cp_new),
      .re   (in_valid_q && init_q[in_index]),
      .raddr(in_index),
      .rdata(count_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= in_valid_q;
    end
  end

  // The data flag is looked up here, a stage early, as it will be at the
  // next edge: the set of the commit now in stage 2 and a write-back landing
  // at that edge are applied to it
  logic m_data_q;

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      m_commit_q <= in_commit_q;
      m_init_q   <= init_q[in_index];
      if (set_data && m_index == in_index) begin
        m_data_q <= 1'b1;
      end else if (pend_valid && pend_index == in_index) begin
        m_data_q <= pend_data;
      end else begin
        m_data_q <= has_data[in_index];
      end
    end
  end

  // ==========================================================================
  // Stage 2: add the new pages and write the tables
  // ==========================================================================

  logic           last_valid_q;
  vidx_t          last_index_q;
  fl_pkg::count_t last_count_q;
  fl_pkg::count_t cp_old;
  deq_tail_t      tail_new;
  logic           owned;

  assign m_index = index_of(m_commit_q.voq);

  // The previous commit's write lands on the edge of this one's read
  always_comb begin
    cp_old = m_init_q ? count_rdata : '0;
    if (last_valid_q && last_index_q == m_index) begin
      cp_old = last_count_q;
    end
  end

  assign cp_new              = cp_old + fl_pkg::count_t'(m_commit_q.new_pages);
  assign tail_new.cpages     = cp_new;
  assign tail_new.tail_page  = m_commit_q.tail_page;
  assign tail_new.tail_words = m_commit_q.tail_words;

  always_comb begin
    owned = 1'b0;
    for (int s = 0; s < fl_deq_pkg::SlotCount; s++) begin
      if (slot_owned[s] && slot_voq[s] == m_commit_q.voq) begin
        owned = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      init_q       <= '0;
    end else begin
      last_valid_q <= m_valid_q;
      if (m_valid_q) begin
        init_q[m_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    last_index_q <= m_index;
    last_count_q <= cp_new;
  end

  fl_ram_1r1w #(
      .Depth(Voqs),
      .Width($bits(deq_tail_t))
  ) u_tail (
      .clk  (clk),
      .we   (m_valid_q),
      .waddr(m_index),
      .wdata(tail_new),
      .re   (rd_valid && rd_init),
      .raddr(rd_index),
      .rdata(rd_tail_raw)
  );

  // The head of a VOQ that commits while empty and not held in a slot
  fl_pkg::page_t rd_restart_raw;

  fl_ram_1r1w #(
      .Depth(Voqs),
      .Width(fl_pkg::PageW)
  ) u_restart (
      .clk  (clk),
      .we   (set_data),
      .waddr(m_index),
      .wdata(m_commit_q.first_page),
      .re   (rd_valid && rd_init),
      .raddr(rd_index),
      .rdata(rd_restart_raw)
  );

  logic rd_init_q;

  always_ff @(posedge clk) begin
    rd_init_q <= rd_init;
  end

  assign committed = init_q;

  assign rd_tail    = rd_init_q ? rd_tail_raw : '0;
  assign rd_restart = rd_init_q ? rd_restart_raw : '0;

  // ==========================================================================
  // Events
  // ==========================================================================

  assign cfwd.valid = m_valid_q;
  assign cfwd.voq = m_commit_q.voq;
  assign cfwd.cp_old = cp_old;
  assign cfwd.tail = tail_new;
  assign cfwd.first_page = m_commit_q.first_page;
  assign cfwd.new_page = m_commit_q.new_pages != '0;

  assign set_index = m_index;
  // A write-back still on its way to the flags gives the data flag
  logic data_now;

  assign data_now = (pend_valid && pend_index == m_index) ? pend_data : m_data_q;

  assign set_data = m_valid_q && !owned && !data_now;
  assign set_ready = m_valid_q && !owned &&
                     (!data_now || cfwd.new_page || m_commit_q.tail_words == FullWords);
  assign set_owed = set_data;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_card_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> int'(commit.voq.dst) < Cards)
  else $error("commit for a card past the configuration");

  a_empty_commit_new_page :
  assert property (@(posedge clk) disable iff (!rst_n) set_data |-> cfwd.new_page)
  else $error("commit to an empty VOQ without a new page");

  a_tail_words :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_valid |-> commit.tail_words != '0 && commit.tail_words <= FullWords)
  else $error("commit with a tail word count out of range");
`endif

endmodule
