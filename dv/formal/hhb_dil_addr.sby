[options]
mode bmc
depth 52

[engines]
smtbmc

[script]
read_slang hhb_dil_addr.v hhb_dil_addr_formal.sv --top hhb_dil_addr_formal
prep -top hhb_dil_addr_formal

[files]
../../rtl/hhb_dil_addr.v
hhb_dil_addr_formal.sv
