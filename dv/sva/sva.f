dv/sva/vd_axi_mux_sva.sv
dv/sva/vd_axi_rd_sva.sv
dv/sva/vd_axi_slice_sva.sv
dv/sva/vd_beat_arb_sva.sv
dv/sva/vd_cache_sva.sv
dv/sva/vd_cmd_fmap_sva.sv
dv/sva/vd_cmd_load_sva.sv
dv/sva/vd_cmd_sva.sv
dv/sva/vd_fetch_check_sva.sv
dv/sva/vd_fetch_stream_sva.sv
dv/sva/vd_fetch_sva.sv
dv/sva/vd_fetch_varint_sva.sv
dv/sva/vd_fifo_sva.sv
dv/sva/vd_hash_sva.sv
dv/sva/vd_inter_out_sva.sv
dv/sva/vd_inter_rd_sva.sv
dv/sva/vd_inter_sva.sv
dv/sva/vd_mshr_sva.sv
dv/sva/vd_pool_deq_sva.sv
dv/sva/vd_pool_read_sva.sv
dv/sva/vd_pool_sva.sv
dv/sva/vd_ram_1r1w_sva.sv
dv/sva/vd_ram_1r1w_mask_sva.sv
dv/sva/vd_ram_sp_sva.sv
dv/sva/vd_regs_sva.sv
dv/sva/vd_requant_sva.sv
dv/sva/vd_seq_sva.sv
dv/sva/vd_tile_sva.sv
dv/sva/vd_top_sva.sv
dv/sva/vd_writer_sva.sv
