// ============================================================================
// fl_hcs16.sv : cRC-16 header check sequence
// ============================================================================

module fl_hcs16 #(
    localparam int HeaderBytes = 10,
    localparam int HeaderBits  = 8 * HeaderBytes
) (
    input  logic [HeaderBits-1:0] hdr,
    output logic [          15:0] hcs
);

  localparam logic [15:0] Polynomial = 16'h1021;
  localparam logic [15:0] Seed = 16'hFFFF;

  // ---------------------------------------------------------------------------
  // Byte 0 first, each byte from its top bit
  // ---------------------------------------------------------------------------

  always_comb begin
    logic [15:0] crc;
    crc = Seed;
    for (int b = 0; b < HeaderBytes; b++) begin
      for (int i = 7; i >= 0; i--) begin
        crc = (crc[15] ^ hdr[8*b+i]) ? ((crc << 1) ^ Polynomial) : (crc << 1);
      end
    end
    hcs = crc;
  end

endmodule
