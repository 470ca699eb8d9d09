# ============================================================================
# synth.tcl : Yosys elaboration and synthesis onto ASAP7 RVT cells
# ============================================================================

yosys -import

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
set step     $::env(SYN_STEP)
set out_dir  $::env(SYN_OUT)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set period   2778
set vt       R

set cell_libs {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
}
set seq_lib  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macros   {fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64}

# Fractional-drive cells and scan or clock-gate cells are kept out of the
# netlist, matching the dont-use list of the ASAP7 layout flow. The mapping
# never picks a clock gate; dbk_clock_gate instantiates ICGx1 itself.
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

file mkdir $out_dir

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------
# The whole design is elaborated once and saved. Every unit is later taken
# from this one elaboration, so it has exactly the parameters of its instance
# in dbk_top. With the hierarchy kept, each instance is its own module, named
# by type and instance path (dbk_sorter$dbk_top.u_jet_sorter, for example).
if {$step eq "elab"} {
  foreach macro $macros {
    read_liberty -overwrite -setattr liberty_cell -lib $lib_dir/$macro.lib
  }
  # dbk_clock_gate instantiates the integrated clock gate of the sequential
  # library under DBK_ASAP7_MACROS
  read_liberty -overwrite -setattr liberty_cell -lib $lib_dir/$seq_lib
  read_slang -D DBK_ASAP7_MACROS {*}$::env(SYN_DEFINES) --keep-hierarchy \
    -f rtl/dbk_top.f --top dbk_top
  hierarchy -check -top dbk_top
  tee -q -o $out_dir/modules.txt ls
  write_rtlil $out_dir/design.il
  return
}

# ----------------------------------------------------------------------------
# Liberty files
# ----------------------------------------------------------------------------
# ABC cannot read compressed Liberty, so the cell libraries are unpacked
# into the build folder.
file mkdir $out_dir/lib
set map_libs {}
foreach lib $cell_libs {
  set plain $out_dir/lib/[file rootname $lib]
  exec gzip -dc $lib_dir/$lib > $plain
  lappend map_libs $plain
}
set seq_path $lib_dir/$seq_lib

# ----------------------------------------------------------------------------
# Design of this run
# ----------------------------------------------------------------------------
read_rtlil $::env(SYN_DESIGN)
foreach lib [concat $map_libs [list $seq_path]] {
  read_liberty -overwrite -setattr liberty_cell -lib $lib
}

if {$step eq "unit"} {
  set top $::env(SYN_MODULE)
  hierarchy -top $top
} else {
  # The units are synthesized on their own and stand as black boxes here, so
  # this run maps only the glue logic of dbk_top.
  set top dbk_top
  hierarchy -top $top
  foreach inst $::env(SYN_INSTS) {
    blackbox "*\$dbk_top.$inst"
  }
  hierarchy -top $top
}

# ----------------------------------------------------------------------------
# Generic synthesis
# ----------------------------------------------------------------------------
# The generic ABC pass is skipped so that adders reach the Liberty mapping
# as plain gates instead of the slow full-adder cells.
synth -top $top -noabc

select -assert-none t:\$_DLATCH_* t:\$_DLATCHSR_* t:\$_SR_* t:\$dlatch t:\$adlatch
tee -q -o $out_dir/stat_generic.txt stat -top $top

# ----------------------------------------------------------------------------
# Technology mapping
# ----------------------------------------------------------------------------
set dont_use_args {}
foreach pattern $dont_use {
  lappend dont_use_args -dont_use $pattern
}

dfflibmap -liberty $seq_path {*}$dont_use_args
opt -purge

set constr $out_dir/abc.constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_$vt"
puts $handle "set_load 3.898"
close $handle

set liberty_args {}
foreach lib $map_libs {
  lappend liberty_args -liberty $lib
}
abc {*}$liberty_args {*}$dont_use_args -constr $constr -D $period

# ----------------------------------------------------------------------------
# Netlist clean-up
# ----------------------------------------------------------------------------
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_$vt H -locell TIELOx1_ASAP7_75t_$vt L
splitnets
insbuf -buf BUFx2_ASAP7_75t_$vt A Y
opt_clean -purge

check -assert
select -assert-none t:\$*

# ----------------------------------------------------------------------------
# Reports and netlist
# ----------------------------------------------------------------------------
set stat_libs {}
foreach lib [concat $map_libs [list $seq_path]] {
  lappend stat_libs -liberty $lib
}
foreach macro $macros {
  lappend stat_libs -liberty $lib_dir/$macro.lib
}
tee -q -o $out_dir/stat.txt stat {*}$stat_libs -top $top

write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
