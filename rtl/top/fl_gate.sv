// =============================================================================
// fl_gate.sv  Port handshakes held in reset
// =============================================================================

module fl_gate
  import fl_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    // Handshake halves from the outside
    input  logic                line_rx_valid,
    input  logic                line_tx_ready,
    input  logic [NumLinks-1:0] link_rx_valid,
    input  logic [NumLinks-1:0] link_tx_ready,
    input  logic [MemPorts-1:0] mem_awready,
    input  logic [MemPorts-1:0] mem_wready,
    input  logic [MemPorts-1:0] mem_bvalid,
    input  logic [MemPorts-1:0] mem_arready,
    input  logic [MemPorts-1:0] mem_rvalid,
    input  logic                psel,
    // Same halves toward the units
    output logic                line_rx_valid_open,
    output logic                line_tx_ready_open,
    output logic [NumLinks-1:0] link_rx_valid_open,
    output logic [NumLinks-1:0] link_tx_ready_open,
    output logic [MemPorts-1:0] mem_awready_open,
    output logic [MemPorts-1:0] mem_wready_open,
    output logic [MemPorts-1:0] mem_bvalid_open,
    output logic [MemPorts-1:0] mem_arready_open,
    output logic [MemPorts-1:0] mem_rvalid_open,
    output logic                psel_open,
    // Handshake halves from the units
    input  logic                line_rx_ready_core,
    input  logic                line_tx_valid_core,
    input  logic [NumLinks-1:0] link_rx_ready_core,
    input  logic [NumLinks-1:0] link_tx_valid_core,
    input  logic [MemPorts-1:0] mem_awvalid_core,
    input  logic [MemPorts-1:0] mem_wvalid_core,
    input  logic [MemPorts-1:0] mem_bready_core,
    input  logic [MemPorts-1:0] mem_arvalid_core,
    input  logic [MemPorts-1:0] mem_rready_core,
    input  logic                pready_core,
    input  logic                irq_core,
    // Same halves toward the outside
    output logic                line_rx_ready,
    output logic                line_tx_valid,
    output logic [NumLinks-1:0] link_rx_ready,
    output logic [NumLinks-1:0] link_tx_valid,
    output logic [MemPorts-1:0] mem_awvalid,
    output logic [MemPorts-1:0] mem_wvalid,
    output logic [MemPorts-1:0] mem_bready,
    output logic [MemPorts-1:0] mem_arvalid,
    output logic [MemPorts-1:0] mem_rready,
    output logic                pready,
    output logic                irq
);

  // ===========================================================================
  // Ports open
  // ===========================================================================

  // Units leave reset one cycle before the ports open, so every registered
  // ready has settled by the time a transfer is allowed. Both halves of each
  // port handshake are masked until then, so a unit never sees a transfer
  // that the outside did not make.
  logic ports_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ports_open <= 1'b0;
    end else begin
      ports_open <= 1'b1;
    end
  end

  // ===========================================================================
  // Inward halves
  // ===========================================================================

  assign line_rx_valid_open = line_rx_valid & ports_open;
  assign line_tx_ready_open = line_tx_ready & ports_open;
  assign link_rx_valid_open = link_rx_valid & {NumLinks{ports_open}};
  assign link_tx_ready_open = link_tx_ready & {NumLinks{ports_open}};
  assign mem_awready_open   = mem_awready & {MemPorts{ports_open}};
  assign mem_wready_open    = mem_wready & {MemPorts{ports_open}};
  assign mem_bvalid_open    = mem_bvalid & {MemPorts{ports_open}};
  assign mem_arready_open   = mem_arready & {MemPorts{ports_open}};
  assign mem_rvalid_open    = mem_rvalid & {MemPorts{ports_open}};
  assign psel_open          = psel & ports_open;

  // ===========================================================================
  // Outward halves
  // ===========================================================================

  assign line_rx_ready      = line_rx_ready_core & ports_open;
  assign line_tx_valid      = line_tx_valid_core & ports_open;
  assign link_rx_ready      = link_rx_ready_core & {NumLinks{ports_open}};
  assign link_tx_valid      = link_tx_valid_core & {NumLinks{ports_open}};
  assign mem_awvalid        = mem_awvalid_core & {MemPorts{ports_open}};
  assign mem_wvalid         = mem_wvalid_core & {MemPorts{ports_open}};
  assign mem_bready         = mem_bready_core & {MemPorts{ports_open}};
  assign mem_arvalid        = mem_arvalid_core & {MemPorts{ports_open}};
  assign mem_rready         = mem_rready_core & {MemPorts{ports_open}};
  assign pready             = pready_core & ports_open;
  assign irq                = irq_core & ports_open;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  a_no_rx_in_reset :
  assert property (@(posedge clk) !ports_open |-> !line_rx_ready)
  else $error("line receive ready in reset");

  a_no_link_tx_in_reset :
  assert property (@(posedge clk) !ports_open |-> link_tx_valid == '0)
  else $error("link transmit in reset");

  a_no_mem_in_reset :
  assert property (@(posedge clk) !ports_open |-> (mem_awvalid | mem_wvalid | mem_arvalid) == '0)
  else $error("memory request in reset");
`endif

endmodule
