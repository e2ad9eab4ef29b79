# Structural checks of one build: latches, loops, undriven and multiply driven nets
yosys -import

set filelist $::env(GV_FILELIST)
set top [expr {[info exists ::env(GV_TOP)] ? $::env(GV_TOP) : "gv_top"}]
set extra [expr {[info exists ::env(GV_ELAB_ARGS)] ? $::env(GV_ELAB_ARGS) : ""}]
set allow_file [file join [file dirname [info script]] latches.txt]

read_slang -D SYNTHESIS --ignore-assertions --relax-enum-conversions --keep-hierarchy \
  -F $filelist {*}$extra --top $top
hierarchy -check -top $top
yosys proc

# Latches, unless the module is listed with a reason
set allowed {}
if {[file exists $allow_file]} {
  set handle [open $allow_file r]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} continue
    lappend allowed [lindex $line 0]
  }
  close $handle
}
set findings 0
foreach latch [tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr] {
  # parameterised copies are named module$instance
  set module [lindex [split [string trimleft [lindex [split $latch /] 0] "\\"] "\$"] 0]
  if {[lsearch -exact $allowed $module] < 0} {
    log -stderr "ELAB: latch $latch"
    incr findings
  }
}

# Register initial values
foreach wire [tee -q -s result.string select -list a:init] {
  log -stderr "ELAB: initial value on $wire"
  incr findings
}

# Multiply driven nets and loops inside each module
check -assert

# read_slang ties undriven variables to x, so after cleaning, a module-level
# x connection is a declared bit that nothing drives (or an explicit x)
design -save checked
opt_clean
set rtlil_file [expr {[info exists ::env(GV_ELAB_DIR)] ? $::env(GV_ELAB_DIR) : "."}]/$top.il
write_rtlil $rtlil_file
set handle [open $rtlil_file r]
set module ""
foreach line [split [read $handle] "\n"] {
  if {[regexp {^module (\S+)} $line -> name]} {
    set module $name
  } elseif {[regexp {^  connect (.*) [0-9]+'[01xz]*x} $line -> net]} {
    log -stderr "ELAB: undriven bits in $module: [string range $net 0 160]"
    incr findings
  }
}
close $handle
design -load checked

# Loops and undriven inputs through the hierarchy
flatten
check -assert

if {$findings > 0} {
  error "elaboration found $findings problem(s) in $top"
}
log "ELAB: $top clean"
