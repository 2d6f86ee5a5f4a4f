# One unit of the reduced configuration, flattened for the layout flow

yosys -import
set build $::env(PNR_BUILD)
set unit $::env(PNR_UNIT)

# Load the macros as black boxes
foreach lib $::env(PNR_MACRO_LIBS) {
  read_liberty -lib $lib
}

# Elaborate the top and keep the unit as bvx_top instantiates it
read_slang -f $build/files.f --top bvx_top --best-effort-hierarchy
hierarchy -top $::env(PNR_MODULE)
yosys rename -top bvx_$unit

# Flatten the interfaces and submodules into one module that the flow reads as Verilog, and
# map the internal mux cells that Verilog cannot express
yosys proc
flatten
bmuxmap
demuxmap
bwmuxmap
opt_clean -purge
write_verilog -noattr $build/bvx_$unit.v
