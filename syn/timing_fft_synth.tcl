yosys -import

set unit $::env(KFS_TIMING_UNIT)
set work $::env(KFS_TIMING_WORK)
set libs $::env(KFS_TIMING_LIBS)
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# READ
set slang_args [list -D SYNTHESIS --ignore-assertions --top $unit]
foreach define $::env(KFS_TIMING_DEFINES) {
  lappend slang_args -D $define
}
foreach lib $::env(KFS_TIMING_MACRO_LIBS) {
  read_liberty -lib $lib
  lappend slang_args --blackboxed-module [file rootname [file tail $lib]]
}
lappend slang_args -G $::env(KFS_TIMING_PARAMS)
read_slang {*}$slang_args {*}$::env(KFS_TIMING_FILES)
setattr -unset init

# GENERIC
synth -top $unit -flatten
chformal -remove
delete t:\$print
opt -purge

# MAPPING
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}
dfflibmap -liberty $::env(KFS_TIMING_DFF_LIB) {*}$dont_use_args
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
opt_clean
autoname
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

tee -o $work/stat.txt stat {*}$lib_args
write_verilog -noattr -noexpr -nohex -nodec $work/netlist.v
