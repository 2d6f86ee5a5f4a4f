[tasks]
narrow
wide
cover

[options]
~cover: mode prove
~cover: depth 4
cover: mode cover
cover: depth 140
timeout 900

[engines]
smtbmc bitwuzla

[script]
narrow: read_slang -G WIDTH=24 -G READERS=2 bvx_pkg.sv bvx_regfile_1r1w.sv bvx_vca_table.sv vca_table.sv --top bvx_formal_vca_table
wide: read_slang -G WIDTH=72 -G READERS=1 bvx_pkg.sv bvx_regfile_1r1w.sv bvx_vca_table.sv vca_table.sv --top bvx_formal_vca_table
cover: read_slang -G WIDTH=24 -G READERS=1 bvx_pkg.sv bvx_regfile_1r1w.sv bvx_vca_table.sv vca_table.sv --top bvx_formal_vca_table
prep -top bvx_formal_vca_table

[files]
vca_table.sv
bvx_pkg.sv table/bvx_pkg.sv
bvx_regfile_1r1w.sv
bvx_vca_table.sv
