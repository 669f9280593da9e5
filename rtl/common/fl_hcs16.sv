// =============================================================================
// fl_hcs16.sv  CRC-16 header check sequence
// =============================================================================

module fl_hcs16 #(
    localparam int HeaderBytes = 10,
    localparam int HeaderBits  = 8 * HeaderBytes
) (
    input  logic [HeaderBits-1:0] hdr,
    output logic [          15:0] hcs
);

  localparam logic [15:0] Polynomial = 16'h1021;
  localparam logic [15:0] Seed = 16'hFFFF;

  typedef logic [15:0][HeaderBits-1:0] matrix_t;

  // ---------------------------------------------------------------------------
  // Byte 0 first, each byte from its top bit
  // ---------------------------------------------------------------------------

  function automatic logic [15:0] serial(logic [15:0] crc, logic [HeaderBits-1:0] bits);
    for (int byte_index = 0; byte_index < HeaderBytes; byte_index++) begin
      for (int bit_index = 7; bit_index >= 0; bit_index--) begin
        crc = (crc[15] ^ bits[8*byte_index+bit_index]) ? ((crc << 1) ^ Polynomial) : (crc << 1);
      end
    end
    return crc;
  endfunction

  // The check is the seed's fixed part plus a parity per output bit, so it
  // synthesizes to balanced trees rather than a serial chain.
  function automatic matrix_t update_matrix();
    matrix_t matrix;
    for (int k = 0; k < HeaderBits; k++) begin
      logic [15:0] crc;
      crc = serial(16'h0000, HeaderBits'(1) << k);
      for (int o = 0; o < 16; o++) begin
        matrix[o][k] = crc[o];
      end
    end
    return matrix;
  endfunction

  localparam matrix_t Matrix = update_matrix();
  localparam logic [15:0] SeedPart = serial(Seed, '0);

  always_comb begin
    for (int o = 0; o < 16; o++) begin
      hcs[o] = SeedPart[o] ^ (^(hdr & Matrix[o]));
    end
  end

endmodule
