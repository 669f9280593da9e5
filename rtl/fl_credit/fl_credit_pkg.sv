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

  // Newest reassembly state of a flow, as fl_reseq reports it
  typedef struct packed {
    count_t             received;
    logic               open;
    logic [RemainW-1:0] remaining;
  } step_t;

  // The bank bit mixes bit 0 of source, port and class, so a stream of one
  // class does not keep to one bank of the flow state RAM
  function automatic logic bank_of(logic [ClassW+PortW:0] flow_low);
    return flow_low[0] ^ flow_low[ClassW] ^ flow_low[ClassW+PortW];
  endfunction

endpackage
