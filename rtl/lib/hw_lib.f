hw_rst_sync.v
hw_ram_1p.v
hw_ram_1r1w.v
hw_fifo.v
hw_skid.v
