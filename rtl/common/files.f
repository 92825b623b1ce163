rtl/common/sq_sync_level.v
rtl/common/sq_sync_pulse.v
rtl/common/sq_sync_handshake.v
rtl/common/sq_ram_2p.v
rtl/common/sq_sync_fifo.v
rtl/common/sq_async_fifo_flush.v
rtl/common/sq_async_fifo.v
rtl/common/sq_dual_edge_sampler.v
rtl/common/sq_clk_sampler.v
rtl/common/sq_counter.v
