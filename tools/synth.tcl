# Synthesis of one build at ASAP7's slow corner, with the RAM wrappers on the
# PDK's macros, and its timing and cell reports.
#
#   gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR THREADS [STAGES_DIR]
#
# With STAGES_DIR the run is the netlist for layout: its stages are kept there
# for the equivalence check.
lassign $argv file_list top sdc out_dir threads stages_dir
if {$threads eq "" || ![info exists ::env(FLOW_HOME)]} {
  puts stderr "error: usage: gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR THREADS \[STAGES_DIR\], with FLOW_HOME set"
  exit 2
}
file mkdir $out_dir
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# Standard cells first, since the first library sets the time unit
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro_lib [lsort [concat [glob $lib_dir/fakeregfile_*.lib] [glob $lib_dir/fakeram7_*.lib]]] {
  read_liberty $macro_lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# File list: +define+, +incdir+, -f of a nested list and source files, paths
# from the working folder
proc read_list {file_list} {
  set sources {}
  set list_handle [open $file_list]
  foreach line [split [read $list_handle] "\n"] {
    set line [string trim [regsub {//.*|#.*} $line ""]]
    if {$line eq ""} continue
    if {[regexp {^\+define\+(.*)$} $line -> define]} {
      read_rtl -define $define
      lappend ::defines $define
    } elseif {[regexp {^\+incdir\+(.*)$} $line -> dir]} {
      read_rtl -include $dir
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_list $nested]
    } else {
      lappend sources $line
    }
  }
  close $list_handle
  return $sources
}
set defines {}
set sources [read_list $file_list]
read_rtl -define RHM_ASAP7_MACROS -top $top {*}$sources

# Units stay modules so that their cells can be counted apart (a single unit
# as the top keeps only itself). A unit that the build leaves out is not named,
# because an unknown name is an error.
set units {rhm_epoch rhm_gct rhm_rcc rhm_meta rhm_mitq rhm_vref rhm_regs}
if {"RHM_NO_QUAR" ni $defines} {
  lappend units rhm_quar rhm_remap
}
if {"RHM_NO_PRAC" ni $defines} {
  lappend units rhm_prac
}
if {$top eq "rhm_top" && $stages_dir ne ""} {
  # The gate-level testbench reads the hot-row log and the cache's handshake
  # at the units' ports, so for layout the units keep the ports of their text.
  # Each is built in place so that paths across the ports are timed whole.
  set_keep_hierarchy -in_place $units
} elseif {$top eq "rhm_top"} {
  set_keep_hierarchy $units
} else {
  set_keep_hierarchy [list $top]
}
set_flatten_separator /
set_design_rules -same_polarity

# eqcheck pairs the registers of the layout's netlist with those of the RTL by
# name, so none may be dropped or joined for being constant or equal to
# another from reset on. The RAM wrappers' copies of their read selects stay
# apart for the same reason.
if {$stages_dir ne ""} {
  set_register_policy keep
  set_keep_registers

  # The parity check of a RAM word mapped onto full adders as three-input
  # XORs costs about 100 ps more than a tree of two-input XORs, and it lies on
  # the Bloom filter's path to req_valid_o
  set_dont_use {FAx1_ASAP7*}
}

# Buffer trees are built here rather than left to layout, so that the timing
# report counts them
set_layout_estimate -figures {hand_over 0 pin_trees 4}

# We build for speed, because the balanced goal weighs area against time and
# left deep paths of the full size short of the clock
read_sdc $sdc
if {$stages_dir ne ""} {
  file mkdir $stages_dir
  synthesize -goal speed -stages $stages_dir
} else {
  synthesize -goal speed
}

write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_memories > $out_dir/memories.rpt
report_cell_usage > $out_dir/cells.rpt
report_estimate > $out_dir/estimate.rpt
report_checks -path_count 10 -digits 1 > $out_dir/timing.rpt
report_checks -path_count 1000000 -format end -digits 1 > $out_dir/endpoints.rpt

# Worst paths into each unit
set units {}
foreach cell [get_cells *] {
  if {[regexp {^((?:g_[^/.]+\.)?(u_[^/]+))/} [get_full_name $cell] -> instance unit]} {
    dict set units $unit $instance
  }
}
dict for {unit instance} $units {
  report_checks -path_count 5 -digits 1 -to [get_pins $instance/*/*] > $out_dir/paths_$unit.rpt
}
