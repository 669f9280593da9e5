// ============================================================================
// fl_adm_commit.sv : commit tags, write responses and commit order
// ============================================================================

module fl_adm_commit #(
    parameter fl_pkg::fl_cfg_t CFG = fl_pkg::FL_CFG,
    parameter type commit_t = fl_pkg::fl_commit_t,
    parameter type wr_rsp_t = fl_pkg::fl_wr_rsp_t
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    // tags taken at admitted packet starts, in order
    input  logic                 [   fl_adm_pkg::Lanes-1:0]      tag_alloc,
    input  fl_adm_pkg::voq_idx_t [   fl_adm_pkg::Lanes-1:0]      tag_alloc_voq,
    output fl_pkg::commit_tag_t                                  tag_next,
    output logic                 [    fl_pkg::CommitTagW:0]      tags_free,
    output fl_adm_pkg::voq_idx_t [fl_adm_pkg::TagCount-1:0]      tag_voq,
    output logic                 [fl_adm_pkg::TagCount-1:0]      tag_held,
    // memory beats issued per lane
    input  logic                 [   fl_adm_pkg::Lanes-1:0]      beats_valid,
    input  fl_pkg::commit_tag_t  [   fl_adm_pkg::Lanes-1:0]      beats_tag,
    input  logic                 [   fl_adm_pkg::Lanes-1:0][1:0] beats_count,
    // packet ends
    input  logic                 [   fl_adm_pkg::Lanes-1:0]      end_valid,
    input  fl_pkg::commit_tag_t  [   fl_adm_pkg::Lanes-1:0]      end_tag,
    input  commit_t              [   fl_adm_pkg::Lanes-1:0]      end_info,
    // write responses taken
    input  logic                 [                     1:0]      rsp_fire,
    input  wr_rsp_t              [                     1:0]      rsp,
    // page table work still owed before a commit
    input  logic                 [fl_adm_pkg::TagCount-1:0]      event_tags,
    input  logic                                                 err_pending,
    output logic                                                 commit_valid,
    output commit_t                                              commit
);

  import fl_pkg::*;
  import fl_adm_pkg::*;

  localparam int TagW = CommitTagW;

  // The commit carries page numbers of the configured external memory
  if (CFG.ext_pages > (1 << PageW)) begin : g_size_check
    $error("external pages past the page number width");
  end

  // ==========================================================================
  // Tag ring
  // ==========================================================================

  logic        [      TagW:0]                   head_q;
  logic        [      TagW:0]                   tail_q;
  logic        [TagCount-1:0]                   busy_q;
  logic        [TagCount-1:0]                   ended_q;
  logic        [TagCount-1:0][OutstandingW-1:0] outstanding_q;
  voq_idx_t    [TagCount-1:0]                   voq_q;
  commit_t     [TagCount-1:0]                   info_q;
  commit_tag_t                                  head_tag;
  logic                                         head_ready;
  logic        [      TagW:0]                   taken;
  logic        [TagCount-1:0]                   tag_busy;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  // The lane decisions arrive late in the cycle, so they are registered
  // here first. The tag outputs count the registered tags as taken.
  logic        [   Lanes-1:0]                   alloc_q;
  voq_idx_t    [   Lanes-1:0]                   alloc_voq_q;
  logic        [   Lanes-1:0]                   beats_valid_q;
  commit_tag_t [   Lanes-1:0]                   beats_tag_q;
  logic        [   Lanes-1:0][             1:0] beats_count_q;
  logic        [   Lanes-1:0]                   end_valid_q;
  commit_tag_t [   Lanes-1:0]                   end_tag_q;
  commit_t     [   Lanes-1:0]                   end_info_q;
  commit_tag_t                                  alloc_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q       <= '0;
      beats_valid_q <= '0;
      end_valid_q   <= '0;
    end else begin
      alloc_q       <= tag_alloc;
      beats_valid_q <= beats_valid;
      end_valid_q   <= end_valid;
    end
  end

  always_ff @(posedge clk) begin
    alloc_voq_q   <= tag_alloc_voq;
    beats_tag_q   <= beats_tag;
    beats_count_q <= beats_count;
    end_tag_q     <= end_tag;
    end_info_q    <= end_info;
  end

  assign head_tag   = head_q[TagW-1:0];
  assign alloc_base = tail_q[TagW-1:0];
  assign taken      = (TagW + 1)'(alloc_q[0]) + (TagW + 1)'(alloc_q[1]);

  // ==========================================================================
  // Tags offered to stage 2
  // ==========================================================================

  // The free count is registered before the tags taken in the last cycle,
  // which come from alloc_q, so the late lane decisions reach two flops here
  // and stage 2 starts from a short sum of flops.
  logic [TagW:0] tail_next;
  logic [TagW:0] head_next;
  logic [TagW:0] free_base_q;

  assign tail_next = tail_q + taken;
  assign head_next = head_q + (TagW + 1)'(head_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_base_q <= (TagW + 1)'(TagCount);
    end else begin
      free_base_q <= (TagW + 1)'(TagCount) - (tail_next - head_next);
    end
  end

  assign tag_next  = alloc_base + commit_tag_t'(taken);
  assign tags_free = free_base_q - taken;

  always_comb begin
    tag_busy = busy_q;
    tag_voq  = voq_q;
    for (int l = 0; l < Lanes; l++) begin
      if (alloc_q[l]) begin
        tag_busy[alloc_base+commit_tag_t'(l)] = 1'b1;
        tag_voq[alloc_base+commit_tag_t'(l)]  = alloc_voq_q[l];
      end
    end
  end

  assign head_ready = busy_q[head_tag] && ended_q[head_tag] &&
                      (outstanding_q[head_tag] == '0) && !event_tags[head_tag] && !err_pending;

  // Tags still busy in the next cycle, before the tags taken in this one
  always_comb begin
    tag_held = tag_busy;
    if (head_ready) begin
      tag_held[head_tag] = 1'b0;
    end
  end

  // ==========================================================================
  // Per-tag state
  // ==========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q        <= '0;
      tail_q        <= '0;
      busy_q        <= '0;
      ended_q       <= '0;
      outstanding_q <= '0;
      commit_valid  <= 1'b0;
    end else begin
      commit_valid <= head_ready;
      if (head_ready) begin
        head_q           <= head_q + (TagW + 1)'(1);
        busy_q[head_tag] <= 1'b0;
      end

      tail_q <= tail_q + taken;
      for (int l = 0; l < Lanes; l++) begin
        if (alloc_q[l]) begin
          busy_q[alloc_base+commit_tag_t'(l)]  <= 1'b1;
          ended_q[alloc_base+commit_tag_t'(l)] <= 1'b0;
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (end_valid_q[l]) begin
          ended_q[end_tag_q[l]] <= 1'b1;
        end
      end

      for (int t = 0; t < TagCount; t++) begin
        int inc;
        int dec;
        inc = 0;
        dec = 0;
        for (int l = 0; l < Lanes; l++) begin
          if (beats_valid_q[l] && (int'(beats_tag_q[l]) == t)) begin
            inc += int'(beats_count_q[l]);
          end
        end
        for (int p = 0; p < 2; p++) begin
          if (rsp_fire[p] && (int'(rsp[p].tag) == t)) begin
            dec += 1;
          end
        end
        outstanding_q[t] <= outstanding_q[t] + OutstandingW'(inc) - OutstandingW'(dec);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_ready) begin
      commit <= info_q[head_tag];
    end
    for (int l = 0; l < Lanes; l++) begin
      if (alloc_q[l]) begin
        voq_q[alloc_base+commit_tag_t'(l)] <= alloc_voq_q[l];
      end
      if (end_valid_q[l]) begin
        info_q[end_tag_q[l]] <= end_info_q[l];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ring_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_q - head_q) <= (TagW + 1)'(TagCount))
  else $error("more packets in flight than tags");

  a_offer_matches_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      tags_free == (TagW + 1)'(TagCount) - (tail_q - head_q) - taken)
  else $error("tag offer differs from the ring");

  a_alloc_packed :
  assert property (@(posedge clk) disable iff (!rst_n) tag_alloc[1] |-> tag_alloc[0])
  else $error("tag requests not packed");

  a_alloc_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      (TagW + 1)'(tag_alloc[0]) + (TagW + 1)'(tag_alloc[1]) <= tags_free)
  else $error("tag taken while none is free");

  a_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid[0] |-> tag_busy[end_tag[0]] || (tag_alloc[0] && end_tag[0] == tag_next))
  else $error("packet end on a free tag");

  for (genvar p = 0; p < 2; p++) begin : g_rsp
    a_rsp_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_fire[p] |-> busy_q[rsp[p].tag] && outstanding_q[rsp[p].tag] != '0)
    else $error("write response for a tag that owes none");
  end

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ready |-> !ended_q[head_tag] || outstanding_q[head_tag] == '0)
  else $error("commit with writes outstanding");
`endif

endmodule
