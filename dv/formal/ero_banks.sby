[tasks]
prove

[options]
mode prove
depth 2
timeout 900

[engines]
smtbmc yices

[script]
read_slang ero_banks.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_ero_banks.sv --top bvx_formal_ero_banks
prep -top bvx_formal_ero_banks

[files]
ero_banks.sv
bvx_ram_1p.sv
bvx_ram_1p_checker.sv
bvx_ero_banks.sv
