// ============================================================================
// fl_crc32.sv : cRC-32 update over a data word
// ============================================================================

module fl_crc32 #(
    parameter int Bytes = 32,
    localparam int DataBits = 8 * Bytes
) (
    input  logic [        31:0] crc_in,
    input  logic [DataBits-1:0] data,
    output logic [        31:0] crc_out
);

  // Reflected generator of the IEEE 802.3 polynomial
  localparam logic [31:0] Polynomial = 32'hEDB8_8320;

  // ---------------------------------------------------------------------------
  // Bit-serial update, unrolled to an XOR network
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [31:0] crc;
    crc = crc_in;
    for (int i = 0; i < DataBits; i++) begin
      crc = (crc[0] ^ data[i]) ? ((crc >> 1) ^ Polynomial) : (crc >> 1);
    end
    crc_out = crc;
  end

endmodule
