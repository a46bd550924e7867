# gatesyn script: one build of the design at the ASAP7 slow corner
#   gatesyn tools/synth.tcl FILELIST TOP OUT_DIR SDC
set env(TMPDIR) /tmp
lassign $argv file_list top out_dir sdc_file

if {[info exists env(FLOW_HOME)]} {
  set platform $env(FLOW_HOME)/platforms/asap7
} else {
  set platform /opt/orfs/flow/platforms/asap7
}
set lib_dir $platform/lib/NLDM
set threads 4
if {[info exists env(SYNTH_THREADS)]} {
  set threads $env(SYNTH_THREADS)
}
set seed 0
if {[info exists env(SYNTH_SEED)]} {
  set seed $env(SYNTH_SEED)
}

# Slow-corner cells, RVT, then the memory macros
# The first library sets the time unit (ps), so the macros, which are in ns,
# must come after the cells.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources from the build's file list
# The behavioural macro models are skipped, so the macros stay black boxes
# timed by their Liberty views.
set sources {}
set includes {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] {
      lappend includes -include $dir
    }
  } elseif {[string match "*/macros/*" $line]} {
    continue
  } else {
    lappend sources $line
  }
}
close $list_file
read_rtl -top $top {*}$includes {*}$sources

# Hierarchy kept for the area report
# Units and the residue, ECC, parity and lockstep modules keep their borders.
# Safety modules are found by the name patterns that tools/synth_report.py
# counts, so a new tad_res_* or tad_safe_* module needs no edit here. One that
# only other safety modules instantiate (the lockstep copies and the burst
# tracker in tad_safe, the self-test in tad_res, the lockstep delay and fold
# helpers) is flattened into them and counted with them. The MAC stages and other
# helpers are flattened into their units. A run of one unit alone keeps only
# the safety modules inside it.
set units {tad_csr tad_cmd tad_dma tad_spm tad_opf tad_array tad_acc tad_ppu
           tad_safe tad_res}
if {$top eq "tad_top"} {
  set_keep_hierarchy {*}$units
}
set safety_pattern {^(tad_res\w*|tad_secded\w+|tad_[a-z]+_res_\w+|tad_safe\w*|tad_spm_scrub)$}
set users [dict create]
foreach source $sources {
  set source_file [open $source r]
  set module ""
  foreach line [split [read $source_file] "\n"] {
    if {[regexp {^\s*module\s+(\w+)} $line -> module]} {
      continue
    }
    if {[regexp {^\s*(\w+)\s+(?:#\s*\(|\w+\s*\()} $line -> child]} {
      dict lappend users $child $module
    }
  }
  close $source_file
}
set below [dict create $top 1]
set grown 1
while {$grown} {
  set grown 0
  dict for {child parents} $users {
    if {[dict exists $below $child]} {
      continue
    }
    foreach parent $parents {
      if {[dict exists $below $parent]} {
        dict set below $child 1
        set grown 1
        break
      }
    }
  }
}
set safety_kept {}
dict for {child parents} $users {
  if {![dict exists $below $child] || ![regexp $safety_pattern $child]} {
    continue
  }
  foreach parent $parents {
    if {[dict exists $below $parent] && ![regexp $safety_pattern $parent]} {
      lappend safety_kept $child
      break
    }
  }
}
if {[llength $safety_kept] > 0} {
  set_keep_hierarchy {*}$safety_kept
}
set_reset_inputs rst_n
set_thread_count $threads

# Timing margin
# Layout loses part of what the estimate counts on, so data paths are timed
# 5% late while the netlist is built. The derate is taken off again before
# the reports, which time against the plain clock of the constraints.
# The seed is named so that a run can be repeated; the netlist does not
# depend on the thread count.
read_sdc $sdc_file
set_timing_derate -late 1.05
synthesize -seed $seed
unset_timing_derate

# Reports
file mkdir $out_dir
report_results > $out_dir/results.txt
report_cell_usage > $out_dir/cell_usage.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 5000 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_check_types > $out_dir/design_rules.txt

# Worst path into each unit
# Register inputs are grouped by their top-level instance, so a unit whose
# paths are far from the worst of the design still gets its own figure.
set groups [dict create]
foreach pin [all_registers -data_pins] {
  if {![regexp {^([^./]+)[./]} [get_full_name $pin] -> group]} {
    set group "(top)"
  }
  dict lappend groups $group $pin
}
set unit_paths $out_dir/unit_paths.txt
close [open $unit_paths w]
foreach group [lsort [dict keys $groups]] {
  set unit_file [open $unit_paths a]
  puts $unit_file "Unit $group"
  close $unit_file
  report_checks -path_count 1 -to [dict get $groups $group] >> $unit_paths
}
set unit_file [open $unit_paths a]
puts $unit_file "Unit (ports)"
close $unit_file
report_checks -path_count 1 -to [all_outputs] >> $unit_paths

write_netlist $out_dir/$top.v
