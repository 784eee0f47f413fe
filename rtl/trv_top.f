+incdir+${TRV_RTL}
${TRV_RTL}/trv_ram_1r1w.v
${TRV_RTL}/trv_fifo.v
${TRV_RTL}/trv_rr_arb.v
${TRV_RTL}/trv_first_set.v
${TRV_RTL}/trv_tlrx_pbuf.v
${TRV_RTL}/trv_tlrx_decode.v
${TRV_RTL}/trv_tlrx.v
${TRV_RTL}/trv_fc.v
${TRV_RTL}/trv_ctn.v
${TRV_RTL}/trv_ord_epoch.v
${TRV_RTL}/trv_ord_rx.v
${TRV_RTL}/trv_ord_tx_queue.v
${TRV_RTL}/trv_ord_tx.v
${TRV_RTL}/trv_ord_peer.v
${TRV_RTL}/trv_ord.v
${TRV_RTL}/trv_dmaw_track.v
${TRV_RTL}/trv_dmaw_master.v
${TRV_RTL}/trv_dmaw.v
${TRV_RTL}/trv_dmar_freelist.v
${TRV_RTL}/trv_dmar_bank.v
${TRV_RTL}/trv_dmar_rob.v
${TRV_RTL}/trv_dmar_share.v
${TRV_RTL}/trv_dmar_issue.v
${TRV_RTL}/trv_dmar_walk.v
${TRV_RTL}/trv_dmar_fmt.v
${TRV_RTL}/trv_dmar_cpl.v
${TRV_RTL}/trv_dmar.v
${TRV_RTL}/trv_obreq_decode.v
${TRV_RTL}/trv_obreq_rdissue.v
${TRV_RTL}/trv_obreq_wr.v
${TRV_RTL}/trv_obreq_wscan.v
${TRV_RTL}/trv_obreq_wemit.v
${TRV_RTL}/trv_obreq_tags.v
${TRV_RTL}/trv_obreq_pool.v
${TRV_RTL}/trv_obreq_rresp.v
${TRV_RTL}/trv_obreq_bresp.v
${TRV_RTL}/trv_obreq_idord.v
${TRV_RTL}/trv_obreq_parkroom.v
${TRV_RTL}/trv_obreq_rdpark.v
${TRV_RTL}/trv_obreq_wrpark.v
${TRV_RTL}/trv_obreq.v
${TRV_RTL}/trv_regs_port.v
${TRV_RTL}/trv_regs.v
${TRV_RTL}/trv_top.v
