// =============================================================================
// lint_waivers.vlt  Lint waivers, each with its reason
// =============================================================================

`verilator_config

// Assertions name rst_n in disable iff, which the lint counts as a
// synchronous use beside the flops' asynchronous reset
lint_off -rule SYNCASYNCNET

// The RAM wrappers keep a sparse record of written words for simulation
// only. An associative array takes no nonblocking assignment, and the flag
// that skips the first edge must start at zero before any reset.
lint_off -rule BLKSEQ -file "*rtl/common/fl_ram_1p.sv"
lint_off -rule BLKSEQ -file "*rtl/common/fl_ram_1r1w.sv"
lint_off -rule PROCASSINIT -file "*rtl/common/fl_ram_1p.sv"
lint_off -rule PROCASSINIT -file "*rtl/common/fl_ram_1r1w.sv"

// The rotator's level arrays chain one level into the next; splitting them
// lets the simulator order the levels instead of iterating
split_var -module "fl_word_rotate" -var "level_valid"
split_var -module "fl_word_rotate" -var "level_amount"
split_var -module "fl_word_rotate" -var "level_data"

// The package holds the constants of every unit and of both builds, and a
// build or a lint of one module uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fl_pkg.sv"

// FIFO occupancy counts and the ready of queues sized never to fill are
// optional outputs, left unconnected where nothing needs them
lint_off -rule PINCONNECTEMPTY

// The configuration struct reaches every unit whole, and each unit reads
// only its own fields
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'regs'*"

// APB protection is ignored because every register has one access level,
// and event pulses with no counter in the register map go unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_csr/fl_csr.sv" -match "*'pprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_csr/fl_csr.sv" -match "*_stat'*"

// The reduced build has 16 cards, so the restart controller reads only the
// low bits of the card number
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_credit/fl_credit_peer.sv" -match "*'card_id'[6:4]*"

// The spare words of a reassembly step go to the token bucket, not to the
// flow record
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_credit/fl_credit_issue.sv" -match "*'open_q'[4:0]*"

// The reduced build has 16 cards, so the dequeue flags read only the low bits
// of the reachability vector
lint_off -rule UNUSEDSIGNAL -file "*rtl/fl_deq/fl_deq_flags.sv" -match "*'dst_reachable'[127:16]*"
