[tasks]
flops
regfile
two_bank
two_bank_words
two_bank_latency2
two_bank_cover

[options]
~two_bank_cover: mode prove
~two_bank_cover: depth 4
two_bank_cover: mode cover
two_bank_cover: depth 8
timeout 900

[engines]
smtbmc yices

[script]
flops: read_slang -G DEPTH=16 -G WIDTH=8 -G READ_LATENCY=1 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
regfile: read_slang -G DEPTH=64 -G WIDTH=80 -G READ_LATENCY=1 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
two_bank: read_slang -G DEPTH=256 -G WIDTH=17 -G READ_LATENCY=1 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
two_bank_cover: read_slang -G DEPTH=256 -G WIDTH=17 -G READ_LATENCY=1 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
two_bank_words: read_slang -G DEPTH=2048 -G WIDTH=3 -G READ_LATENCY=1 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
two_bank_latency2: read_slang -G DEPTH=256 -G WIDTH=17 -G READ_LATENCY=2 ram_1r1w.sv bvx_ram_1p.sv bvx_ram_1p_checker.sv bvx_regfile_1r1w.sv bvx_ram_1r1w.sv --top bvx_formal_ram_1r1w
prep -top bvx_formal_ram_1r1w

[files]
ram_1r1w.sv
bvx_ram_1p.sv
bvx_ram_1p_checker.sv
bvx_regfile_1r1w.sv
bvx_ram_1r1w.sv
