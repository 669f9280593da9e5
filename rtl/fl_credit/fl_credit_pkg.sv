// =============================================================================
// fl_credit_pkg.sv  Types shared by the credit scheduler modules
// =============================================================================

package fl_credit_pkg;

  import fl_pkg::*;

  localparam int RemainW = 6;

  typedef enum logic [2:0] {
    OP_GRANT   = 3'd0,
    OP_STATUS  = 3'd1,
    OP_REFRESH = 3'd2,
    OP_CLEAR   = 3'd3,
    OP_VISIT   = 3'd4
  } op_e;

  // Operation held by one stage of the flow pipeline. The source field is
  // as wide as the largest build, and a smaller build leaves its top bits
  // at zero.
  typedef struct packed {
    logic   valid;
    op_e    op;
    card_t  src;
    port_t  port;
    class_t cls;
  } stage_t;

  localparam stage_t StageIdle = '{valid: 1'b0, op: OP_REFRESH, src: '0, port: '0, cls: '0};

  localparam int TimeW = 24;
  localparam int UsedW = 16;

  typedef logic [TimeW-1:0] time_t;

  // Flow record. Fields down to received are final once an operation leaves
  // D1, the last three only after D2.
  typedef struct packed {
    count_t             demand;
    count_t             sent;
    count_t             returned;
    count_t             received;
    count_t             mark;
    time_t              mark_time;
    logic               marked;
    logic               open;
    logic [RemainW-1:0] remaining;
    count_t             granted;
    logic [UsedW-1:0]   used;
    logic               close;
  } flow_record_t;

  // Newest reassembly state of a flow, as fl_reseq reports it
  typedef struct packed {
    count_t             received;
    logic               open;
    logic [RemainW-1:0] remaining;
  } step_t;

  // Serial difference clamped to 0 .. 2**width - 1
  function automatic count_t clamp_count(count_t value, int unsigned width);
    if (value[CountW-1]) begin
      return '0;
    end else if (value > count_t'((1 << width) - 1)) begin
      return count_t'((1 << width) - 1);
    end
    return value;
  endfunction

  // Open packet with more cells to come than the flow's coverage
  function automatic logic short_of_cover(logic open, logic [RemainW-1:0] remaining,
                                          count_t coverage);
    return open && count_t'(remaining) > coverage;
  endfunction

  // Active flow at or past ACTIVE_QUANTUM
  function automatic logic quantum_spent(logic [15:0] used, logic [15:0] quantum);
    return !(used < quantum);
  endfunction

  // The bank bit mixes bit 0 of source, port and class, so a stream of one
  // class does not keep to one bank of the flow state RAM
  function automatic logic bank_of(logic [ClassW+PortW:0] flow_low);
    return flow_low[0] ^ flow_low[ClassW] ^ flow_low[ClassW+PortW];
  endfunction

endpackage
