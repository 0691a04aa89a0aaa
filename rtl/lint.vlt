// ============================================================================
// lint.vlt : lint waivers of the RTL
// ============================================================================

`verilator_config

// Each waiver names its file and lines and is preceded by its reason.

// The reset synchronizer's last stage is by design both a flop and the
// asynchronous reset of every other flop, which is what this rule reports.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/uod_rst_sync.v" -lines 11

// LOG_ENTRY bits 63:59 are reserved. The register file reads them as 0 and
// leaves the log's bits unused, so a stray bit can never reach software.
lint_off -rule UNUSEDSIGNAL -file "*rtl/uod_reg_log.v" -lines 21
