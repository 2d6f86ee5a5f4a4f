[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
timeout 900
cover: mode cover
cover: depth 10

[engines]
smtbmc yices

[script]
read_slang bvx_pkg.sv bvx_eoq_pkg.sv bvx_eoq_alloc.sv eoq_alloc.sv --top bvx_formal_eoq_alloc
prep -top bvx_formal_eoq_alloc

[files]
eoq_alloc.sv
bvx_pkg.sv reduced/bvx_pkg.sv
bvx_eoq_pkg.sv reduced/bvx_eoq_pkg.sv
bvx_eoq_alloc.sv
