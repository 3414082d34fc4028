[options]
mode prove
depth 16

[engines]
smtbmc

[script]
read_slang hhb_ram_2p.v hhb_ctl_queue.v hhb_queue_formal.sv --top hhb_queue_formal
prep -top hhb_queue_formal

[files]
../../rtl/hhb_ram_2p.v
../../rtl/hhb_ram_dp.v
../../rtl/hhb_ram_tiling.vh
../../rtl/hhb_ctl_queue.v
hhb_queue_formal.sv
