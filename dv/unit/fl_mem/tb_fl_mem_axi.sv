// ============================================================================
// tb_fl_mem_axi.sv : AXI4 memory model for one port
// ============================================================================

module tb_fl_mem_axi #(
    parameter int Port = 0
) (
    input  logic          clk,
    input  logic          rst_n,
    // knobs
    input  int            mode,       // 0 random order, 1 reverse of issue, 2 in order
    input  int            lat_min,
    input  int            lat_max,
    input  int            ready_pct,  // AR, AW, W ready probability
    input  int            beat_pct,   // chance of an R beat in a cycle
    input  int            rerr_pct,
    input  int            berr_pct,
    input  int            batch,      // reverse mode: reads gathered before return
    // AXI
    input  logic          awvalid,
    output logic          awready,
    input  logic [   6:0] awid,
    input  logic [  31:0] awaddr,
    input  logic [   7:0] awlen,
    input  logic          wvalid,
    output logic          wready,
    input  logic [1023:0] wdata,
    input  logic [ 127:0] wstrb,
    input  logic          wlast,
    output logic          bvalid,
    input  logic          bready,
    output logic [   6:0] bid,
    output logic [   1:0] bresp,
    input  logic          arvalid,
    output logic          arready,
    input  logic [   6:0] arid,
    input  logic [  31:0] araddr,
    input  logic [   7:0] arlen,
    output logic          rvalid,
    input  logic          rready,
    output logic [   6:0] rid,
    output logic [1023:0] rdata,
    output logic [   1:0] rresp,
    output logic          rlast
);

  typedef struct {
    int id;
    int addr;
    int beat;
    longint due;
    longint order;
    bit err;
  } rd_t;

  typedef struct {
    int addr;
    int beats;
    int got;
  } aw_t;

  logic   [1023:0] mem             [int];
  rd_t             reads           [$];
  aw_t             aws             [$];
  logic   [1023:0] w_data          [$];
  logic   [ 127:0] w_strb          [$];
  bit              w_last          [$];
  longint          b_due           [$];
  bit              b_err           [$];
  longint          now;
  longint          order_count;
  longint          last_ar;
  int              active;
  bit              draining;
  int              outstanding;
  int              max_outstanding;
  bit              b_fired;
  bit              r_fired;

  function automatic int lat();
    return lat_min + ((lat_max > lat_min) ? int'($urandom_range(lat_max - lat_min)) : 0);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  // ==========================================================================
  // Sampling at the clock edge
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      aws.delete();
      w_data.delete();
      w_strb.delete();
      w_last.delete();
      b_due.delete();
      b_err.delete();
      now = 0;
      order_count = 0;
      last_ar = 0;
      active = -1;
      draining = 0;
      outstanding = 0;
    end else begin
      now++;
      b_fired = bvalid && bready;
      r_fired = rvalid && rready;
      // address and data writes
      if (awvalid && awready) begin
        aw_t a;
        a.addr  = int'(awaddr >> 7);
        a.beats = int'(awlen) + 1;
        a.got   = 0;
        aws.push_back(a);
        if (awid != 0) $fatal(1, "FAIL: port %0d awid %0d", Port, awid);
        if (awaddr[6:0] != 0) $fatal(1, "FAIL: port %0d unaligned awaddr", Port);
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_last.push_back(wlast);
      end
      // data may run ahead of its address
      while (aws.size() > 0 && w_data.size() > 0) begin
        logic [1023:0] old;
        logic [1023:0] d;
        logic [ 127:0] st;
        bit            l;
        d   = w_data.pop_front();
        st  = w_strb.pop_front();
        l   = w_last.pop_front();
        old = mem.exists(aws[0].addr + aws[0].got) ? mem[aws[0].addr+aws[0].got] : '0;
        for (int b = 0; b < 128; b++) begin
          if (st[b]) old[b*8+:8] = d[b*8+:8];
        end
        mem[aws[0].addr+aws[0].got] = old;
        aws[0].got++;
        if ((aws[0].got == aws[0].beats) != l) $fatal(1, "FAIL: port %0d wlast", Port);
        if (l) begin
          void'(aws.pop_front());
          b_due.push_back(now + lat());
          b_err.push_back(chance(berr_pct));
        end
      end
      if (bvalid && bready) begin
        void'(b_due.pop_front());
        void'(b_err.pop_front());
      end
      // read addresses
      if (arvalid && arready) begin
        rd_t r;
        r.id    = int'(arid);
        r.addr  = int'(araddr >> 7);
        r.beat  = 0;
        r.due   = now + lat();
        r.order = order_count++;
        r.err   = 0;
        if (arlen != 1) $fatal(1, "FAIL: port %0d arlen %0d", Port, arlen);
        if (araddr[7:0] != 0) $fatal(1, "FAIL: port %0d unaligned araddr", Port);
        foreach (reads[i]) begin
          if (reads[i].id == r.id) $fatal(1, "FAIL: port %0d ARID %0d reused", Port, r.id);
        end
        reads.push_back(r);
        last_ar = now;
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (rvalid && rready) begin
        int k;
        k = -1;
        foreach (reads[i]) if (reads[i].id == int'(rid)) k = i;
        reads[k].beat++;
        if (rlast) begin
          reads.delete(k);
          outstanding--;
          active = -1;
        end
      end
    end
  end

  // ==========================================================================
  // Driving after the edge
  // ==========================================================================

  always @(negedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 0;
      wready  <= 0;
      arready <= 0;
      bvalid  <= 0;
      rvalid  <= 0;
      bid     <= 0;
      bresp   <= 0;
      rid     <= 0;
      rdata   <= 0;
      rresp   <= 0;
      rlast   <= 0;
    end else begin
      awready <= chance(ready_pct);
      wready  <= chance(ready_pct);
      arready <= chance(ready_pct);
      // write responses in order
      if (!bvalid || b_fired) begin
        if (b_due.size() > 0 && b_due[0] <= now) begin
          bvalid <= 1;
          bresp  <= b_err[0] ? 2'b10 : 2'b00;
        end else begin
          bvalid <= 0;
        end
      end
      // read data, held while not accepted
      if (!rvalid || r_fired) begin
        int pick;
        pick = -1;
        if (chance(beat_pct)) begin
          if (mode == 2) begin
            if (reads.size() > 0 && reads[0].due <= now) pick = 0;
          end else if (mode == 1) begin
            if (reads.size() >= batch || (reads.size() > 0 && now - last_ar > 64)) draining = 1;
            if (reads.size() == 0) draining = 0;
            if (draining) pick = reads.size() - 1;
          end else begin
            int cands[$];
            cands.delete();
            foreach (reads[i]) if (reads[i].due <= now) cands.push_back(i);
            if (cands.size() > 0) pick = cands[$urandom_range(cands.size()-1)];
          end
        end
        if (pick >= 0) begin
          bit e;
          e = chance(rerr_pct);
          rvalid <= 1;
          rid <= 7'(reads[pick].id);
          rdata <= mem.exists(
              reads[pick].addr + reads[pick].beat
          ) ? mem[reads[pick].addr+reads[pick].beat] : '0;
          rresp <= e ? 2'b10 : 2'b00;
          rlast <= reads[pick].beat == 1;
        end else begin
          rvalid <= 0;
        end
      end
    end
  end

endmodule
