# ARGUMENTS
set top ""
set out ""
set sdc ""
set lists {}
set libs {}
set macros {}
set dont_use {}
set defines {}
set threads 1
set effort medium
set aim 1
set path_count 20
set report_to {}
set stages ""
set blackboxes {}

set words $argv
while {[llength $words] > 0} {
    set words [lassign $words flag]
    if {[llength $words] == 0} {
        error "syn.tcl: $flag needs a value"
    }
    set words [lassign $words value]
    switch -- $flag {
        -top      { set top $value }
        -out      { set out $value }
        -sdc      { set sdc $value }
        -f        { lappend lists $value }
        -lib      { lappend libs $value }
        -macro    { lappend macros $value }
        -dont_use { lappend dont_use $value }
        -define   { lappend defines $value }
        -threads  { set threads $value }
        -effort   { set effort $value }
        -aim      { set aim $value }
        -paths    { set path_count $value }
        -report_to { lappend report_to $value }
        -stages   { set stages $value }
        -blackbox { lappend blackboxes $value }
        default   { error "syn.tcl: unknown option $flag" }
    }
}
foreach {name value} [list -top $top -out $out -sdc $sdc -f $lists -lib $libs] {
    if {$value eq ""} {
        error "syn.tcl: $name is required"
    }
}

# SOURCE FILES
# A source named after a macro is its simulation model. It is left out so
# that the macro's Liberty cell stands in its place as a black box.
set macro_names {}
foreach lib $macros {
    lappend macro_names [file rootname [file tail $lib]]
}

proc expand_list {list_file} {
    set result {}
    set channel [open $list_file r]
    set text [read $channel]
    close $channel
    foreach line [split $text "\n"] {
        set line [string trim [regsub {//.*$|#.*$} $line ""]]
        if {$line eq ""} {
            continue
        }
        set parts [regexp -all -inline {\S+} $line]
        if {[lindex $parts 0] eq "-f" && [llength $parts] == 2} {
            lappend result {*}[expand_list [lindex $parts 1]]
        } elseif {[llength $parts] == 1 && ![string match -* $line] && ![string match +* $line]} {
            lappend result $line
        } else {
            error "syn.tcl: $list_file: cannot read \"$line\""
        }
    }
    return $result
}

set sources {}
set dropped {}
foreach list_file $lists {
    foreach source [expand_list $list_file] {
        if {[lsearch -exact $macro_names [file rootname [file tail $source]]] >= 0} {
            lappend dropped $source
        } elseif {[lsearch -exact $sources $source] < 0} {
            lappend sources $source
        }
    }
}
foreach source $dropped {
    puts "syn.tcl: $source left out, the macro library gives the cell"
}

# LIBRARIES
# Standard cells come first because the first library sets the units.
foreach lib [concat $libs $macros] {
    read_liberty -dont_use $dont_use $lib
}

# DESIGN
set_thread_count $threads
set_design_rules -same_polarity
set read_options [list -top $top]
foreach name $defines {
    lappend read_options -define $name
}
# A module kept as a black box is proved on its own, as a unit of its own.
# Its instances are named by their parameters, as the reference names them,
# because the checker reads no parameters on an instance.
foreach name $blackboxes {
    lappend read_options -blackbox $name
}
if {[llength $blackboxes] > 0} {
    lappend read_options -boxes_by_parameters
}
read_rtl {*}$read_options {*}$sources
read_sdc $sdc

# SYNTHESIS
file mkdir $out
# The build aims at this share of the period by its layout estimate, because
# it otherwise trades every spare picosecond of a path for area and leaves
# nothing for the layout.
set_layout_estimate -figures [list aim $aim]
# The inner stages guide the equivalence checker and leave the netlist as it is.
if {$stages eq ""} {
    synthesize -effort $effort
} else {
    synthesize -effort $effort -stages $stages
}

# REPORTS
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count $path_count > $out/paths.txt
report_checks -path_count 1000 -format end > $out/endpoints.txt
report_cell_usage -flat > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_check_types > $out/design_rules.txt

write_netlist $out/$top.v

# NAMED PATH GROUPS
# Each group is reported into a file of its own and then appended, because a
# report that fails empties its file. A pattern that names no endpoint is
# noted and does not stop the run, which has already written its netlist.
set groups {}
set part $out/paths_to.part
foreach pattern $report_to {
    append groups "\nWorst path to $pattern\n"
    if {[catch {report_checks -path_count 1 -to $pattern > $part} message]} {
        append groups "no path: $message\n"
    } else {
        set channel [open $part r]
        append groups [read $channel]
        close $channel
    }
}
file delete $part
set channel [open $out/paths_to.txt w]
puts -nonewline $channel $groups
close $channel
