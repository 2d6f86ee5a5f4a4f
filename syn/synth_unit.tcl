# Synthesis of one unit for ASAP7

yosys -import
set build $::env(SYN_BUILD)
set unit $::env(SYN_UNIT)
set std_libs $::env(SYN_STD_LIBS)
set macro_libs $::env(SYN_MACRO_LIBS)

# Read the elaborated design and keep one unit
read_rtlil $build/bvx_top.il
hierarchy -top $::env(SYN_MODULE)
yosys rename -top $unit

# Map to generic gates, with one fast pass after memory mapping instead of the full
# optimization loop, which took most of the run on the larger units
synth -flatten -noabc -top $unit -run begin:fine
opt -fast -full
memory_map
opt -fast
techmap -map +/techmap.v -map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -fast

# Map flops and logic to the slow-corner cells
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*}
set seq_lib [lsearch -inline $std_libs *SEQ*]
dfflibmap -liberty $seq_lib {*}$dont_use
set abc_libs {}
foreach lib $std_libs {
  lappend abc_libs -liberty $lib
}

# Buffer and size the mapped netlist against a BUFx2 driver, because unbuffered nets with
# hundreds of loads would swamp the timing report before placement.
set constraints [open $build/$unit.abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints

# Map without structural choices, because dch did not finish on the larger units and took
# over ten minutes on 240,000 AND nodes, where the mapper alone takes seconds
set abc_script "+strash;&get -n;&st;&nf;&put;topo;stime -c;buffer -c;upsize -c;dnsize -c"
abc -script $abc_script -constr $build/$unit.abc.constr -D 1876 {*}$abc_libs {*}$dont_use
opt_clean -purge

# Tie constants and clean the netlist for timing
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
setundef -zero
splitnets -ports -format __
opt_clean -purge

# Report cells and write the netlist
set stat_libs {}
foreach lib [concat $std_libs $macro_libs] {
  lappend stat_libs -liberty $lib
}
tee -q -o $build/$unit.stat stat {*}$stat_libs
write_verilog -noattr -noexpr -nohex -nodec $build/$unit.v
