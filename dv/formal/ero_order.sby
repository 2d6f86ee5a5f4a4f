[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang bvx_pkg.sv bvx_ero_pkg.sv bvx_ero_context.sv bvx_ero_release.sv ero_order.sv --top bvx_formal_ero_order
prep -top bvx_formal_ero_order
memory_map
opt_clean

[files]
ero_order.sv
bvx_pkg.sv reorder/bvx_pkg.sv
bvx_ero_pkg.sv
bvx_ero_context.sv
bvx_ero_release.sv
