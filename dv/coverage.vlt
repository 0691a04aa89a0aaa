// ============================================================================
// coverage.vlt : coverage scope and exclusions of the RTL
// ============================================================================

`verilator_config

// Testbench scope
// Only the RTL is measured, so testbench files carry no coverage points.
coverage_off -file "dv/*"

// Exclusions
// Each line below names its file and lines and gives its reason first. An RTL
// file without coverage points must be named here too, or make coverage fails.

// The top level and the refresh scheduler's own top hold only instances and
// nets, so they carry no statement or branch to cover.
coverage_off -file "rtl/uod_top.v"
coverage_off -file "rtl/uod_ref.v"

// The entry encoder of the hard table holds only continuous assignments, so
// it carries no statement or branch to cover. The decoder it feeds is
// measured.
coverage_off -file "rtl/uod_rtab_enc.v"
