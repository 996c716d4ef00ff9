`verilator_config
// =============================================================================
// lint_waivers.vlt : Verilator lint waivers, one reason each
// =============================================================================

// The shared package declares every constant of the design and each unit uses a few
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/opw_pkg.sv"

// The SEC-DED column table is shared by the encoder and decoder only
lint_off -rule UNUSEDPARAM -file "*rtl/lib/opw_secded_pkg.sv"

// Assertions sample rst_ni in their disable iff clause, which Verilator takes
// for a synchronous use of the asynchronous reset
lint_off -rule SYNCASYNCNET
