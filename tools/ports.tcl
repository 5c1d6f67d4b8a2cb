# ============================================================================
# ports.tcl : what drives the output ports of one module, RTL or netlist
# ============================================================================
# Words: rtl FILELIST TOP, or netlist FILE TOP, then the checks:
#   paths=PATTERN,..  no output port named by the patterns (glob, * for all)
#                     has an input port in its fan-in, but those of allow=
#   allow=PORT,..     input ports that may reach those outputs
#   gated=PATTERN,..  the outputs that the inputs of allow= may reach, when
#                     not all of them
#   flop=PORT,..      each named output leaves one register through buffers
#                     or inverters alone
# The fan-in of RTL follows the text, so it holds every path that the
# netlist can hold. Every port that fails is printed, and the script exits
# with 1 when one fails or a pattern names no port.
lassign $argv kind source top
set paths {}
set allow {}
set gated {*}
set flops {}
foreach word [lrange $argv 3 end] {
    lassign [split $word =] key value
    switch -- $key {
        paths { set paths [split $value ,] }
        allow { set allow [split $value ,] }
        gated { set gated [split $value ,] }
        flop  { set flops [split $value ,] }
        default { puts "ports: unknown word $word"; exit 1 }
    }
}

if {$kind eq "rtl"} {
    set file_list $source
    set parameters {}
} elseif {$kind eq "netlist"} {
    set netlist $source
} else {
    puts "ports: the first word is rtl or netlist, not $kind"
    exit 1
}
source [file join [file dirname [info script]] read.tcl]
link_design $top

set failed 0
set outputs [get_ports -filter "direction == output"]

# Outputs that an input reaches without a register between
set checked 0
foreach pattern $paths {
    set found 0
    foreach port $outputs {
        set name [get_full_name $port]
        if {![string match $pattern $name]} {
            continue
        }
        incr found
        incr checked
        set allowed {}
        foreach gated_pattern $gated {
            if {[string match $gated_pattern $name]} {
                set allowed $allow
            }
        }
        foreach start [get_fanin -to $port -startpoints_only] {
            set start_name [get_full_name $start]
            if {[get_property $start is_port] && [lsearch -exact $allowed $start_name] < 0} {
                puts "ports: input $start_name reaches output $name without a register"
                set failed 1
            }
        }
    }
    if {$found == 0} {
        puts "ports: no output port of $top matches $pattern"
        set failed 1
    }
}
if {[llength $paths] > 0} {
    puts "ports: $checked outputs of $top checked for paths from inputs"
}

# Outputs that leave a register through buffers or inverters alone
foreach name $flops {
    set port [get_ports -quiet $name]
    if {[llength $port] != 1} {
        puts "ports: $top has no output $name"
        set failed 1
        continue
    }
    set starts [get_fanin -to $port -startpoints_only]
    set start [lindex $starts 0]
    if {[llength $starts] != 1 || ![get_property $start is_register_clock]} {
        puts "ports: $name is reached from [llength $starts] start points, not from one register"
        set failed 1
        continue
    }
    set register [get_full_name [$start instance]]
    set gates 0
    foreach cell [get_fanin -to $port -only_cells] {
        set cell_name [get_full_name $cell]
        if {$cell_name eq $register} {
            continue
        }
        if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
            puts "ports: $name passes $cell_name ([get_property $cell ref_name]) after register $register"
            set failed 1
        }
        incr gates
    }
    puts "ports: $name leaves register $register through $gates buffers or inverters"
}

exit $failed
