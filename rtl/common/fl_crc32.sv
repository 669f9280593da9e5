// =============================================================================
// fl_crc32.sv  CRC-32 update over a data word
// =============================================================================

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
  localparam int InBits = 32 + DataBits;

  typedef logic [31:0][InBits-1:0] matrix_t;

  // ---------------------------------------------------------------------------
  // Update matrix: the inputs of {data, crc_in} that each output bit sums
  // ---------------------------------------------------------------------------

  // The bit-serial form synthesizes to a chain of some 75 XOR gates, so each
  // output is built as the parity of its own inputs, a tree of about ten.
  function automatic matrix_t update_matrix();
    matrix_t matrix;
    for (int k = 0; k < InBits; k++) begin
      logic [31:0] crc;
      crc = (k < 32) ? (32'd1 << k) : 32'd0;
      for (int i = 0; i < DataBits; i++) begin
        logic feed;
        feed = crc[0] ^ ((k >= 32) && (i == k - 32));
        crc  = feed ? ((crc >> 1) ^ Polynomial) : (crc >> 1);
      end
      for (int o = 0; o < 32; o++) begin
        matrix[o][k] = crc[o];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = update_matrix();

  always_comb begin
    for (int o = 0; o < 32; o++) begin
      crc_out[o] = ^({data, crc_in} & Matrix[o]);
    end
  end

endmodule
