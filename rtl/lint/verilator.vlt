`verilator_config

// The package holds constants for every unit, and each build uses only some.
lint_off -rule UNUSEDPARAM -file "*nks_pkg.sv"
// The reference phases are shared by the mapper and the channel estimator,
// and builds of other units never read them.
lint_off -rule UNUSEDPARAM -file "*nks_ref_phase_pkg.sv"

// Macro tiles are padded to whole columns, and the padding bits of the read
// data are never used.
lint_off -rule UNUSEDSIGNAL -file "*nks_ram_1r*.sv" -match "*row_rdata*"

// The reset is flopped asynchronously only. Verilator also counts its use in
// the disable iff clause of the assertions as a synchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_n*"
