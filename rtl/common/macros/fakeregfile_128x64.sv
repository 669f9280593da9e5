// ============================================================================
// fakeregfile_128x64.sv : simulation model of the register-file macro
// ============================================================================

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read beside a write to the same word returns the old word
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

`ifndef SYNTHESIS
  a_write_known :
  assert property (@(posedge wclk) !$isunknown(wen_in) && (!wen_in || !$isunknown(waddr_in)))
  else $error("unknown macro write control");

  a_read_known :
  assert property (@(posedge rclk) !$isunknown(ren_in) && (!ren_in || !$isunknown(raddr_in)))
  else $error("unknown macro read control");
`endif

endmodule
