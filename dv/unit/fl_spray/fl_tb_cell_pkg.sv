// =============================================================================
// fl_tb_cell_pkg.sv  Testbench cell encoder, checker and record planner
// =============================================================================

package fl_tb_cell_pkg;

  import fl_pkg::*;

  import "DPI-C" function int fl_tb_hcs16(input bit [CellBits-1:0] bits);
  import "DPI-C" function int unsigned fl_tb_crc32(input bit [CellBits-1:0] bits);
  import "DPI-C" function int fl_tb_check_selftest();

  typedef bit [CellBits-1:0] cell_bits_t;
  typedef bit [LinkBits-1:0] beat_bits_t;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  function automatic cell_bits_t seal(cell_bits_t bits);
    int check;
    check                  = fl_tb_hcs16(bits);
    bits[HeaderBits-1-:16] = check[15:0];
    bits[CellBits-1-:32]   = fl_tb_crc32(bits);
    return bits;
  endfunction

  function automatic bit header_ok(beat_bits_t beat);
    cell_bits_t bits;
    int         check;
    bits               = '0;
    bits[LinkBits-1:0] = beat;
    check              = fl_tb_hcs16(bits);
    return check[15:0] == beat[HeaderBits-1-:16];
  endfunction

  function automatic bit cell_ok(cell_bits_t bits);
    return header_ok(bits[LinkBits-1:0]) && (fl_tb_crc32(bits) == bits[CellBits-1-:32]);
  endfunction

  function automatic beat_bits_t beat_of(cell_bits_t bits, int b);
    return bits[b*LinkBits+:LinkBits];
  endfunction

  // ---------------------------------------------------------------------------
  // Record planner for data cell payloads
  // ---------------------------------------------------------------------------

  typedef struct {
    bit [PayloadBits-1:0] payload;
    int                   fill;
    int                   first_off;
    int                   starts;
    int                   offset[MaxRecStarts];
    int                   len[MaxRecStarts];
    bit                   err[MaxRecStarts];
  } rec_plan_t;

  function automatic bit [WordBits-1:0] random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Lay records out from first_off. A short record is likely, so several
  // starts land in one cell. With bad_check set, one delimiter in ten gets a
  // broken check, which ends the walk.
  function automatic rec_plan_t plan_records(int fill, int first_off, bit bad_check);
    rec_plan_t plan;
    int        position;
    plan.payload   = '0;
    plan.fill      = fill;
    plan.first_off = first_off;
    plan.starts    = 0;
    for (int w = 0; w < fill; w++) begin
      plan.payload[w*WordBits+:WordBits] = random_word();
    end
    position = first_off;
    while (position < fill && plan.starts < MaxRecStarts) begin
      int        len;
      bit        err;
      bit        broken;
      fl_delim_t delim;
      len    = ($urandom_range(3) != 0) ? $urandom_range(64, 90) : $urandom_range(64, 9216);
      err    = $urandom_range(7) == 0;
      broken = bad_check && ($urandom_range(9) == 0);
      delim  = make_delim(len_t'(len), err);
      if (broken) begin
        delim.check = delim.check ^ 16'(1 << $urandom_range(15));
      end
      plan.payload[position*WordBits+:WordBits] = delim;
      plan.offset[plan.starts] = position;
      plan.len[plan.starts]    = len;
      plan.err[plan.starts]    = err || broken;
      plan.starts++;
      if (broken) begin
        break;
      end
      position += 1 + (len + 7) / 8;
    end
    return plan;
  endfunction

endpackage
