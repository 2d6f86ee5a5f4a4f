# Elaboration of the full design for synthesis

yosys -import
set build $::env(SYN_BUILD)

# Load the macros as black boxes
foreach lib $::env(SYN_MACRO_LIBS) {
  read_liberty -lib $lib
}

# Elaborate once and keep the result for every unit run
read_slang -f $build/files.f --top bvx_top --best-effort-hierarchy
write_rtlil $build/bvx_top.il
