# Synthesis of the block to ASAP7 at the slow corner
#
# gatesyn tools/synth.tcl BUILD OUTDIR THREADS FILELIST SDC TOP UNITS MACROS...
# BUILD is full or reduced. UNITS is one word, empty or a list of modules that
# stay apart for the equivalence check. MACROS are the ASAP7 macro cells that
# the RAM wrappers may instantiate. FLOW_HOME must point at the layout flow,
# whose ASAP7 platform holds the libraries.

lassign $argv build out_dir threads file_list sdc_file top units
set macros [lrange $argv 7 end]

if {![info exists ::env(FLOW_HOME)]} {
    puts stderr "synth.tcl: FLOW_HOME is not set"
    exit 3
}
set platform_dir $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform_dir/lib/NLDM
file mkdir $out_dir

# Read a file list with include folders, defines and nested lists
proc read_file_list {path files_var incdirs_var defines_var} {
    upvar $files_var files $incdirs_var incdirs $defines_var defines
    set handle [open $path r]
    set words {}
    foreach line [split [read $handle] "\n"] {
        regsub {//.*$} $line {} line
        regsub {^\s*#.*$} $line {} line
        lappend words {*}$line
    }
    close $handle
    for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        if {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
            foreach dir [split [string trimright $dirs +] +] {
                lappend incdirs $dir
            }
        } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
            foreach name [split [string trimright $names +] +] {
                lappend defines $name
            }
        } elseif {$word eq "-f" || $word eq "-F"} {
            incr i
            read_file_list [lindex $words $i] files incdirs defines
        } else {
            lappend files $word
        }
    }
}

set files {}
set incdirs {}
set defines {}
read_file_list $file_list files incdirs defines
if {$build eq "reduced"} {
    lappend defines EVB_BUILD_REDUCED
}
puts "synth.tcl: $top, $build build, [llength $files] sources, macros: $macros"
if {[llength $units] > 0} {
    puts "synth.tcl: units kept apart: $units"
}

# Read the slow-corner cells, then the macros
set cell_libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
    lappend cell_libs {*}[lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]]
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $cell_libs
foreach macro $macros {
    read_liberty $lib_dir/$macro.lib
}
read_lef $platform_dir/lef/asap7_tech_1x_201209.lef
read_lef $platform_dir/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
    read_lef $platform_dir/lef/$macro.lef
}

# Read the design
set read_options [list -top $top]
foreach dir $incdirs {
    lappend read_options -include $dir
}
foreach name $defines {
    lappend read_options -define $name
}

# Keep each unit as a module of its own, built in place with the timing of the
# whole design, so that the equivalence check can take the design unit by unit
if {[llength $units] > 0} {
    set_keep_hierarchy -in_place $units
    lappend read_options -modules_apart
}
read_rtl {*}$read_options $files
set_thread_count $threads
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $sdc_file

# Synthesize, keeping the inner stages as hints for the equivalence checker.
# The build that is checked unit by unit leaves out the rewrites that are
# hardest to prove without hints, because the checker takes no hints for a
# single unit from the stages of the whole design.
if {[llength $units] > 0} {
    synthesize -provable -stages $out_dir/stages
} else {
    synthesize -stages $out_dir/stages
}
report_results > $out_dir/results.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage >> $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_wns > $out_dir/timing.rpt
report_tns >> $out_dir/timing.rpt
report_checks -path_count 20 >> $out_dir/timing.rpt
if {[llength $units] > 0} {
    write_netlist $out_dir/$top.units.v
    write_netlist -flat -paths $out_dir/$top.v
    puts "synth.tcl: netlist $out_dir/$top.v, units kept in $out_dir/$top.units.v"
} else {
    write_netlist $out_dir/$top.v
    puts "synth.tcl: netlist $out_dir/$top.v"
}
