yosys -import

set unit $::env(KFS_TIMING_UNIT)
set work $::env(KFS_TIMING_WORK)
set libs $::env(KFS_TIMING_LIBS)
set dff_lib $::env(KFS_TIMING_DFF_LIB)
set macro_libs $::env(KFS_TIMING_MACRO_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# READ
set slang_args [list -D SYNTHESIS --compat=vcs --ignore-assertions --top $unit]
foreach define $::env(KFS_TIMING_DEFINES) {
  lappend slang_args -D $define
}
foreach lib $macro_libs {
  read_liberty -lib $lib
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
if {$::env(KFS_TIMING_PARAMS) ne ""} {
  lappend slang_args -G $::env(KFS_TIMING_PARAMS)
}
lappend slang_args {*}$::env(KFS_TIMING_FILES)
read_slang {*}$slang_args
setattr -unset init

# GENERIC SYNTHESIS
synth -top $unit -flatten
chformal -remove
delete t:\$print
opt -purge
yosys rename -wire

# MAPPING
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $work/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
abc -D 2604 -constr $work/abc.constr {*}$lib_args {*}$dont_use_args
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $work/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $work/netlist.v
