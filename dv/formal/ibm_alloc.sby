[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
timeout 900
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang bvx_pkg.sv bvx_ibm_pkg.sv bvx_ibm_alloc.sv ibm_alloc.sv --top bvx_formal_ibm_alloc
prep -top bvx_formal_ibm_alloc

[files]
ibm_alloc.sv
bvx_pkg.sv reduced/bvx_pkg.sv
bvx_ibm_pkg.sv reduced/bvx_ibm_pkg.sv
bvx_ibm_alloc.sv
