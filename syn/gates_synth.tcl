# Small-build netlist for the gate-level checks, mapped to ASAP7 like the flow
yosys -import

set libs $::env(FMG_LIBS)
set top $::env(FMG_TOP)

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

set dont_use_args {}
foreach cell $::env(FMG_DONT_USE) {
  lappend dont_use_args -dont_use $cell
}

# Cells and macros as blackboxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs

# Design, read as the flow reads it
set slang_args [list -D SYNTHESIS -D FMG_ASAP7_MACROS --keep-hierarchy --compat=vcs \
  --ignore-assertions --top $top]
foreach {name value} $::env(FMG_PARAMS) {
  lappend slang_args -G $name=$value
}
foreach macro $::env(FMG_MACROS) {
  lappend slang_args --blackboxed-module $macro
}
read_slang {*}$slang_args {*}$::env(FMG_SOURCES)

# Initial values go, as in the flow, so that the reset check starts from X
setattr -unset init
hierarchy -check -top $top

# Generic synthesis
# Only the steps that mapping needs, with ABC left to simplify the logic.
# The hierarchy is kept so that ABC maps one module at a time. The flow's
# own hierarchical mode crashes in opt_clean on this design, and yosys's
# full generic script had not left its optimization after an hour.
yosys proc

# The slang front end gives the reset flops constant async loads, which
# dfflibmap only maps once they are turned into async resets
opt_dff -nodffe -nosdff
opt_clean
memory -nomap
memory_map
opt_clean
techmap
opt_clean
chformal -remove
delete t:\$print

# Mapping
dfflibmap {*}$lib_args {*}$dont_use_args
opt_clean
setundef -zero
abc -script +strash\;map {*}$lib_args {*}$dont_use_args
splitnets
opt_clean -purge
hilomap -singleton -hicell {*}$::env(FMG_TIEHI) -locell {*}$::env(FMG_TIELO)

tee -o $::env(FMG_REPORT) stat {*}$lib_args
check -assert -mapped
write_verilog -noattr -nohex -nodec $::env(FMG_NETLIST)
