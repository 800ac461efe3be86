// Waivers for Verilator lint, each with its reason
`verilator_config

// The shared package holds the whole register map and every parameter range
// for the register header and the testbench, so a build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/edy_pkg.sv"

// read_byte_count takes the whole last_be field but reads bits 3 to 1 only,
// because the last_be of a request longer than one dword is never zero.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/edy_pkg.sv" -match "*'last_be'*"

// The bound checkers sample rst_n in their disable iff clauses, and that
// is counted as a synchronous use of the asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n'*"

// Each bound checker keeps one flop with an initial value that arms its
// checks at the first reset, because rst_n itself starts random. Checkers
// are never taped out.
lint_off -rule PROCASSINIT -file "*rtl/bind/*_chk.sv"
