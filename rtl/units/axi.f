rtl/axi/nk_axi.v
rtl/axi/nk_axi_chan.v
rtl/axi/nk_axi_drr.v
rtl/axi/nk_axi_idpool.v
rtl/axi/nk_axi_port.v
rtl/axi/nk_axi_queue.v
rtl/axi/nk_axi_rdbuf.v
rtl/axi/nk_axi_skid.v
