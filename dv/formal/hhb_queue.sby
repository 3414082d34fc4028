[options]
mode prove
depth 12

[engines]
smtbmc

[script]
read_slang hhb_ctl_queue.v hhb_queue_formal.sv --top hhb_queue_formal
prep -top hhb_queue_formal

[files]
../../rtl/hhb_ctl_queue.v
hhb_queue_formal.sv
