// ============================================================================
// fl_tb_digest_pkg.sv : running digest of a bench's stimulus
// ============================================================================

package fl_tb_digest_pkg;

  // FNV-1a over the bytes of every word folded in
  int unsigned digest = 32'h811C9DC5;
  longint      words = 0;

  function automatic void digest_word(bit [31:0] word);
    for (int b = 0; b < 4; b++) begin
      digest = (digest ^ 32'(word[8*b+:8])) * 32'h0100_0193;
    end
    words++;
  endfunction

  // The suite compares this line across the seeds of a bench
  function automatic void digest_report();
    $display("stimulus digest 0x%08h (%0d words)", digest, words);
  endfunction

endpackage

// Folds a packed value of any width into the digest, 32 bits at a time
`define FL_DIGEST(value) \
  for (int digest_bit = 0; digest_bit < $bits(value); digest_bit += 32) \
    fl_tb_digest_pkg::digest_word(32'((value) >> digest_bit));
