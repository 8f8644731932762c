`verilator_config

// At 256 connections bits [10:8] of every connection number are zero, because the
// package sizes connection fields for 2,048. Signals that carry only those bits of a
// connection are reported unused in this build and in no other.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'[10:8]"
