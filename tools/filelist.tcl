# ============================================================================
# filelist.tcl : file list reader shared by the synthesis scripts
# ============================================================================
# Reads the subset of the .f format that the project uses: sources, -F and
# -f lists, -G parameters, -D defines and +incdir+ folders.
set sources    {}
set parameters {}
set includes   {}

proc read_list {path relative} {
    if {![file isfile $path]} {
        puts "ERROR: missing file list $path"
        exit 3
    }
    set channel [open $path r]
    set text [read $channel]
    close $channel
    set base [expr {$relative ? [file dirname $path] : [pwd]}]

    foreach line [split $text \n] {
        regsub {(//|#).*$} $line {} line
        foreach word $line {
            if {[info exists pending]} {
                read_list [file join [expr {$pending eq "-F" ? [file dirname $path] : [pwd]}] $word] \
                    [expr {$pending eq "-F"}]
                unset pending
            } elseif {$word in {-F -f}} {
                set pending $word
            } elseif {[string match -G* $word]} {
                lappend ::parameters [string range $word 2 end]
            } elseif {[string match -D* $word]} {
                lappend ::defines [string range $word 2 end]
            } elseif {[string match +incdir+* $word]} {
                foreach dir [lrange [split $word +] 2 end] {
                    if {$dir ne ""} { lappend ::includes [file join $base $dir] }
                }
            } elseif {[string match -* $word] || [string match +* $word]} {
                puts "ERROR: $path: option $word is not understood"
                exit 3
            } else {
                lappend ::sources [file normalize [file join $base $word]]
            }
        }
    }
}
