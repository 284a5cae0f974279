# =============================================================================
# synth.tcl : Yosys elaboration and hierarchical synthesis on ASAP7
# =============================================================================

yosys -import

# -----------------------------------------------------------------------------
# Settings from synth.mk
# -----------------------------------------------------------------------------
set step      $::env(SYN_STEP)
set root      $::env(SYN_ROOT)
set out       $::env(SYN_OUT)
set libs      $::env(SYN_LIBS)
set macros    $::env(SYN_MACRO_LIBS)
set dont_use  $::env(SYN_DONT_USE)
set kogge     $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

set lib_args [list]
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

proc list_modules {pattern} {
  set names [list]
  foreach name [split [string trim [tee -q -s result.string select -list-mod $pattern]] "\n"] {
    if {$name ne ""} {
      lappend names $name
    }
  }
  return $names
}

# -----------------------------------------------------------------------------
# Elaboration of osd_top at the build size
# -----------------------------------------------------------------------------
# The RAM macros are read as black boxes, so OSD_RAM_MACRO builds the large
# RAMs as layout does. The design is written as it comes from slang, one
# module per instance, and share.py merges the identical ones.
if {$step eq "elab"} {
  set sources [list]
  set fh [open $root/rtl/osd.f r]
  foreach line [split [read $fh] "\n"] {
    set name [string trim $line]
    if {$name ne ""} {
      lappend sources $root/$name
    }
  }
  close $fh

  foreach lib $macros {
    read_liberty -lib $lib
  }
  read_slang -D SYNTHESIS -D OSD_RAM_MACRO --keep-hierarchy --compat=vcs \
    --ignore-assertions --top osd_top -G CFG=$::env(SYN_CFG) -I $root/rtl {*}$sources
  setattr -unset init
  hierarchy -check -top osd_top
  write_rtlil $out/elab.il
  return
}

# -----------------------------------------------------------------------------
# One unit, the glue of osd_top, or the whole block for gate-level simulation
# -----------------------------------------------------------------------------
# Every module is kept as a level of hierarchy, so a module repeated inside a
# unit, and the lane units themselves, are mapped once. Step gl keeps every
# unit of osd_top and writes its netlist twice, once in generic gates and
# flops and once mapped.
set unit $::env(SYN_UNIT)
foreach lib $libs {
  read_liberty -lib $lib
}
read_rtlil $::env(SYN_DESIGN)
hierarchy -check -top $unit
if {$unit eq "osd_top" && $step ne "gl"} {
  foreach name $::env(SYN_UNITS) {
    blackbox $name
  }
  hierarchy -check -top $unit
}
tee -q -o $out/modules.txt ls

set synth_args [list -top $unit -booth -noabc -extra-map $kogge]
synth {*}$synth_args -run :coarse

# Instances of every module under the unit
proc count_instances {parent modules} {
  global instances
  dict incr instances $parent
  foreach child $modules {
    foreach cell [split [string trim [tee -q -s result.string select -list $parent/t:$child]] "\n"] {
      if {$cell ne ""} {
        count_instances $child $modules
      }
    }
  }
}
set modules [list_modules *]
set instances [dict create]
count_instances $unit $modules

# Multipliers before Booth mapping, by module and width. A constant operand
# is a multiplier that could be shifts and adds.
opt_expr
opt_clean
wreduce
opt_clean
set fh [open $out/multipliers.txt w]
foreach module $modules {
  set text [tee -q -s result.string dump $module/t:\$mul]
  foreach cell [regexp -all -inline {cell \$mul .*?\n  end} $text] {
    regexp {A_WIDTH (\d+)} $cell -> a_width
    regexp {B_WIDTH (\d+)} $cell -> b_width
    set const ""
    foreach port {A B} {
      if {[regexp "connect \\\\$port \\d+'\[01xz\]+\n" $cell]} {
        set const "constant $port"
      }
    }
    puts $fh [format "%-32s %4d  %3d x %-3d %s" $module [expr {[dict exists $instances $module] ? [dict get $instances $module] : 0}] \
      $a_width $b_width $const]
  }
}
close $fh

synth {*}$synth_args -run coarse:fine

# Memories left here are built from flops. The layout flow takes any over
# 4,096 bits only as a macro.
set fh [open $out/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set index  [string first "/" $path]
  set module [string range $path 0 [expr {$index - 1}]]
  set cell   [string range $path [expr {$index + 1}] end]
  set width  [rtlil::get_param -uint $module $cell WIDTH]
  set size   [rtlil::get_param -uint $module $cell SIZE]
  puts $fh [format "%-60s %6d x %4d = %8d bits" $path $size $width [expr {$size * $width}]]
}
close $fh

synth {*}$synth_args -run fine:
chformal -remove
delete t:\$print
opt -purge

# Generic netlist, the fallback of the gate-level test. Undefined bits are
# tied to zero first, as the mapped netlist has them.
if {$step eq "gl"} {
  setundef -zero
  write_verilog -noattr $out/generic.v
  if {!$::env(SYN_GL_MAP)} {
    return
  }
}

# -----------------------------------------------------------------------------
# Technology mapping
# -----------------------------------------------------------------------------
dfflibmap {*}$lib_args {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# Yosys's own script maps in one pass and is kept for modules too large for
# the flow's speed script, which repeats its mapping five times.
set period $::env(SYN_PERIOD)
set fast [list]
foreach name $::env(SYN_FAST) {
  if {[llength [list_modules $name]] > 0} {
    lappend fast $name
  }
}
set speed_modules [concat * {*}[lmap name $fast {list $name %d}]]

# The gate-level netlist is simulated and not timed, so every module takes
# the one-pass script.
if {$step eq "gl"} {
  set fast [list *]
} else {
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args \
    {*}$dont_use_args -constr $out/abc.constr -D $period {*}$speed_modules
}
if {[llength $fast] > 0} {
  abc {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $period {*}$fast
}

splitnets
opt_clean -purge
autoname
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -q -o $out/check.txt check
tee -q -o $out/stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/netlist.v
