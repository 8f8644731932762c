`verilator_config

// Assertions read the asynchronous resets in disable iff, which Verilator reports as a
// synchronous use of the reset net
lint_off -rule SYNCASYNCNET -file "*" -match "*: 'rst_n*'"

// Package constants and helper functions serve every unit and the testbench, so a single
// build leaves some of them unused
lint_off -rule UNUSEDPARAM -file "*isz_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*isz_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*isz_rue_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*isz_loss_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*isz_rx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*isz_tx_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*isz_txn_pkg.sv"

// The synchronizer chain is the reset of everything downstream and is itself reset
// asynchronously, which Verilator reports as a mixed use
lint_off -rule SYNCASYNCNET -file "*isz_rst_sync.sv"

// The macro threshold of the RAM wrapper is read only when the ASAP7 macros are selected
lint_off -rule UNUSEDPARAM -file "*isz_ram_1r1w.sv" -match "*MACRO_MIN_BITS*"
lint_off -rule UNUSEDPARAM -file "*isz_ram_sp.sv" -match "*MACRO_MIN_BITS*"
