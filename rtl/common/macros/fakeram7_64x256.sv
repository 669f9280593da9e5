// ============================================================================
// fakeram7_64x256.sv : simulation model of the one-port SRAM macro
// ============================================================================

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  logic [255:0] mem[64];

  // The macro gives no read data in a write cycle
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  a_controls_known :
  assert property (@(posedge clk) !$isunknown(ce_in) && (!ce_in || !$isunknown({we_in, addr_in})))
  else $error("unknown macro control");
`endif

endmodule
