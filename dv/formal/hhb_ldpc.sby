[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 64

[engines]
smtbmc yices

[script]
read_slang hhb_ldpc_rom_small.v hhb_ldpc_seq.v hhb_ldpc_win.v hhb_ldpc_formal.sv --top hhb_ldpc_formal
prep -top hhb_ldpc_formal

[files]
hhb_ldpc_rom_small.v
../../rtl/hhb_ldpc_seq.v
../../rtl/hhb_ldpc_win.v
hhb_ldpc_formal.sv
