# =============================================================================
# synth.tcl : Yosys synthesis of osd or one unit on ASAP7
# =============================================================================

yosys -import

# -----------------------------------------------------------------------------
# Settings from synth.mk
# -----------------------------------------------------------------------------
set root      $::env(SYN_ROOT)
set unit      $::env(SYN_UNIT)
set out       $::env(SYN_OUT)
set cfg       $::env(SYN_CFG)
set period    $::env(SYN_PERIOD)
set libs      $::env(SYN_LIBS)
set dont_use  $::env(SYN_DONT_USE)
set extra     [expr {[info exists ::env(SYN_EXTRA)] ? $::env(SYN_EXTRA) : ""}]
set stubs     [expr {[info exists ::env(SYN_STUBS)] ? $::env(SYN_STUBS) : ""}]
set keep      [expr {[info exists ::env(SYN_KEEP)] ? $::env(SYN_KEEP) : ""}]
set kogge     $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v

set sources [list]
set fh [open $root/rtl/osd.f r]
foreach line [split [read $fh] "\n"] {
  set name [string trim $line]
  if {$name ne ""} {
    lappend sources $root/$name
  }
}
close $fh
foreach name $extra {
  lappend sources $root/$name
}

set lib_args [list]
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args [list]
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# -----------------------------------------------------------------------------
# Elaborate the top, then keep the requested unit
# -----------------------------------------------------------------------------
# Units take their lane structs as type parameters, so a unit is elaborated
# inside osd_top and cut out, which gives it the build's types and sizes.
foreach lib $libs {
  read_liberty -lib $lib
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top osd_top -G CFG=$cfg -I $root/rtl {*}$sources
setattr -unset init
hierarchy -check -top osd_top

# slang gives every instance its own module, so lanes 1 to NSC-1 are pointed
# at the module of lane 0, which is then synthesized once.
set lane0 {osd_lane$osd_top.g_lane[0].u_lane}
foreach m [split [string trim [tee -q -s result.string select -list-mod osd_lane*]] "\n"] {
  if {$m ne "" && $m ne $lane0} {
    chtype -map $m $lane0 osd_top
  }
}
hierarchy -top osd_top

# Modules named in SYN_KEEP are built once and kept as hierarchy, also in a
# flattened unit. Their instances must all have the same parameters.
foreach name $keep {
  set first ""
  foreach m [lsort [split [string trim [tee -q -s result.string select -list-mod "$name\$*"]] "\n"]] {
    if {$m eq ""} {
      continue
    }
    if {$first eq ""} {
      set first $m
    }
    chtype -map $m $name
  }
  if {$first ne ""} {
    yosys rename $first $name
    setattr -mod -set keep_hierarchy 1 $name
  }
}
hierarchy -top osd_top

# Units named in SYN_STUBS are left as black boxes under their plain names,
# to be linked with their own netlists from synth-unit.
foreach stub $stubs {
  foreach m [split [string trim [tee -q -s result.string select -list-mod "$stub\$*"]] "\n"] {
    if {$m ne ""} {
      chtype -map $m $stub
      yosys rename $m $stub
      blackbox $stub
    }
  }
}
hierarchy -top osd_top

if {$unit ne "osd_top"} {
  set found ""
  foreach m [lsort [split [string trim [tee -q -s result.string select -list-mod *]] "\n"]] {
    if {$m eq $unit || [string match "$unit\$*" $m]} {
      set found $m
      break
    }
  }
  if {$found eq ""} {
    error "unit $unit not found under osd_top"
  }
  hierarchy -top $found
  yosys rename $found $unit
}

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# A unit is flattened but for the modules of SYN_KEEP, the full build keeps
# every module so each lane module is mapped once and counted per unit.
set synth_args [list -booth -noabc -extra-map $kogge]
if {$unit ne "osd_top"} {
  lappend synth_args -flatten
}
synth -top $unit {*}$synth_args -run :fine

# Memories left here are mapped to flops below; the layout flow takes any
# over 4,096 bits only as a macro.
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

synth -top $unit {*}$synth_args -run fine:
chformal -remove
delete t:\$print
opt -purge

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
# Yosys's own script maps in one pass and is kept for units too large for
# the flow's speed script, which repeats its mapping five times.
if {[info exists ::env(SYN_ABC)] && $::env(SYN_ABC) eq "fast"} {
  abc {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $period
} else {
  abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args \
    {*}$dont_use_args -constr $out/abc.constr -D $period
}

splitnets
opt_clean -purge
autoname
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/check.txt check
tee -o $out/stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $out/netlist.v
