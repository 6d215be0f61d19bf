+incdir+rtl
rtl/vd_ram_sp.v
rtl/vd_ram_1r1w.v
rtl/vd_ram_1r1w_mask.v
rtl/vd_fifo.v
rtl/vd_rom_recip.v
rtl/vd_mul64.v
rtl/vd_regs.v
rtl/vd_cmd_load.v
rtl/vd_cmd_fmap.v
rtl/vd_cmd.v
rtl/vd_fetch_stream.v
rtl/vd_fetch_check.v
rtl/vd_fetch_emit.v
rtl/vd_fetch_varint.v
rtl/vd_fetch.v
rtl/vd_seq.v
rtl/vd_hash.v
rtl/vd_mshr_cam.v
rtl/vd_mshr_queue.v
rtl/vd_mshr_walk.v
rtl/vd_mshr_expire.v
rtl/vd_mshr.v
rtl/vd_axi_slice.v
rtl/vd_axi_rd_port.v
rtl/vd_axi_rd.v
rtl/vd_beat_arb.v
rtl/vd_cache_keep.v
rtl/vd_cache_fill.v
rtl/vd_cache_hitq.v
rtl/vd_cache.v
rtl/vd_pool_deq.v
rtl/vd_pool_read.v
rtl/vd_pool.v
rtl/vd_srdhm.v
rtl/vd_requant_lane.v
rtl/vd_requant.v
rtl/vd_writer.v
rtl/vd_axi_mux.v
rtl/vd_inter_rd.v
rtl/vd_inter_out.v
rtl/vd_inter.v
rtl/vd_tile_pe.v
rtl/vd_tile_array.v
rtl/vd_tile_fbuf.v
rtl/vd_tile_wbuf.v
rtl/vd_tile_feed.v
rtl/vd_tile_ctrl.v
rtl/vd_tile_out.v
rtl/vd_tile.v
rtl/vd_top.v
