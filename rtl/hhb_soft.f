+incdir+rtl
rtl/hhb_fifo.v
rtl/hhb_ram_1p.v
rtl/hhb_ram_2p.v
rtl/hhb_top.v
