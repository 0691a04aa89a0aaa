# ============================================================================
# synth.tcl : synthesis of the block for the ASAP7 slow corner
# ============================================================================

# Words: top, file list, SDC, netlist, threads, dont-use patterns, stages
# folder, libraries
lassign $argv top file_list sdc_file netlist threads dont_use stages_dir
set libraries [lrange $argv 7 end]

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
proc read_file_list {path} {
    set sources {}
    set includes {}
    set defines {}
    set handle [open $path r]
    foreach line [split [read $handle] "\n"] {
        regsub {//.*$} $line {} line
        regsub {#.*$} $line {} line
        foreach word $line {
            if {[string match +incdir+* $word]} {
                lappend includes {*}[lsearch -all -inline -not [split [string range $word 8 end] +] {}]
            } elseif {[string match +define+* $word]} {
                lappend defines {*}[lsearch -all -inline -not [split [string range $word 8 end] +] {}]
            } else {
                lappend sources $word
            }
        }
    }
    close $handle
    return [list $sources $includes $defines]
}

lassign [read_file_list $file_list] sources includes defines

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
set_thread_count $threads
foreach library $libraries {
    read_liberty $library
}
set_dont_use $dont_use

# The checkers stay as modules of their own, built where they stand, and no
# constant or equality crosses their ports. Their compares are constant in a
# fault-free design, so a flat build would remove them.
set_keep_hierarchy -in_place uod_eccchk

# The entry decoders of the hard table stay whole too, so that their cells
# can be counted on the netlist.
set_keep_hierarchy -in_place uod_rtab_dec

# The self-test unit stays whole as well, so that its cells can be counted.
set_keep_hierarchy -in_place uod_bist

set read_options [list -top $top]
foreach dir $includes {
    lappend read_options -include $dir
}
foreach define $defines {
    lappend read_options -define $define
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity -no_loops
read_sdc $sdc_file

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# The inner stages guide the equivalence check and leave the netlist as it is.
# Stale stages of an earlier run would mislead the check, so they go first.
file delete -force $stages_dir
synthesize -stages $stages_dir

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
puts "#### report results"
report_results
puts "#### report cells"
report_cell_usage
puts "#### report area"
report_design_area
puts "#### report memories"
report_memories
puts "#### report timing"
report_checks -path_count 20
puts "#### report checkers"
foreach instance {u_chk_wr u_chk_rd} {
    report_checks -path_count 3 -to [get_pins -hierarchical $instance/*/D]
}
puts "#### report log"
report_checks -path_count 1 -to [get_pins -hierarchical u_log.*/D]
puts "#### report bist"
report_checks -path_count 3 -to [get_pins -hierarchical u_bist/*/D]
puts "#### report lookup"
report_checks -path_count 3 -to [get_pins -hierarchical {u_row.arr_a_prow*/D u_row.row_nrr_prow_p4*/D u_row.row_ecs_map_prow*/D}]
puts "#### report end"

write_netlist $netlist
