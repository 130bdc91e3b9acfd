+incdir+rtl
rtl/spk_aes_round.v
rtl/spk_aes_sbox.v
rtl/spk_apb.v
rtl/spk_cfg.v
rtl/spk_cfg_filter.v
rtl/spk_cfg_image.v
rtl/spk_cfg_regs.v
rtl/spk_cfg_engine.v
rtl/spk_dma.v
rtl/spk_dma_cpl_buf.v
rtl/spk_dma_hdr.v
rtl/spk_dma_order.v
rtl/spk_dma_rd_req.v
rtl/spk_dma_rel.v
rtl/spk_dma_tag_pick.v
rtl/spk_dma_tags.v
rtl/spk_dma_wr.v
rtl/spk_doe.v
rtl/spk_gcm.v
rtl/spk_gcm_align.v
rtl/spk_gcm_beat.v
rtl/spk_gcm_ghash.v
rtl/spk_gcm_hash.v
rtl/spk_gcm_input.v
rtl/spk_gcm_issue.v
rtl/spk_gcm_key_read.v
rtl/spk_gcm_keystream.v
rtl/spk_gcm_sched.v
rtl/spk_gcm_tag_queue.v
rtl/spk_gf128_mul.v
rtl/spk_gf128_mul_part.v
rtl/spk_gf128_reduce.v
rtl/spk_key_bank.v
rtl/spk_key_load.v
rtl/spk_key_store.v
rtl/spk_mmio.v
rtl/spk_mmio_cpl.v
rtl/spk_mmio_event.v
rtl/spk_mmio_read.v
rtl/spk_mmio_write.v
rtl/spk_msix_err.v
rtl/spk_msix_err_aer.v
rtl/spk_msix_err_cpl.v
rtl/spk_msix_err_entry.v
rtl/spk_msix_err_post.v
rtl/spk_msix_err_rr.v
rtl/spk_msix_err_table.v
rtl/spk_ram_1r1w.v
rtl/spk_ram_sp.v
rtl/spk_rx_parser.v
rtl/spk_rx_parser_hdr.v
rtl/spk_rx_router.v
rtl/spk_rx_router_cpl.v
rtl/spk_rx_router_disp.v
rtl/spk_rx_router_in.v
rtl/spk_rx_router_out.v
rtl/spk_rx_router_queue.v
rtl/spk_rx_stream.v
rtl/spk_rx_stream_buf.v
rtl/spk_rx_stream_busy.v
rtl/spk_rx_stream_dec.v
rtl/spk_rx_stream_early.v
rtl/spk_rx_stream_fail.v
rtl/spk_rx_stream_cvq.v
rtl/spk_rx_stream_fifo.v
rtl/spk_rx_stream_fifo2.v
rtl/spk_rx_stream_in.v
rtl/spk_rx_stream_lookup.v
rtl/spk_rx_stream_mask.v
rtl/spk_rx_stream_out.v
rtl/spk_rx_stream_rec.v
rtl/spk_rx_stream_side.v
rtl/spk_rx_stream_skid.v
rtl/spk_rx_stream_verdict.v
rtl/spk_tdi.v
rtl/spk_tdi_cmd.v
rtl/spk_tdi_func.v
rtl/spk_top.v
rtl/spk_tx_arbiter.v
rtl/spk_tx_busy.v
rtl/spk_tx_desc_queue.v
rtl/spk_tx_fifo.v
rtl/spk_tx_np_queue.v
rtl/spk_tx_output.v
rtl/spk_tx_packer.v
rtl/spk_tx_queue.v
rtl/spk_tx_queues.v
rtl/spk_tx_stage.v
rtl/spk_tx_stream.v
