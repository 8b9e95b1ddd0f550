rtl/common/gdr_pkg.sv
rtl/common/gdr_crc32_512.sv
rtl/common/gdr_fifo.sv
rtl/common/gdr_ram_1r1w.sv
rtl/common/gdr_reset_sync.sv
rtl/common/gdr_rr_arb.sv
rtl/common/gdr_merge2.sv
rtl/common/gdr_skid.sv
rtl/common/gdr_cell_chain_free.sv
rtl/ack_gen/gdr_ack_gen.sv
rtl/completion/gdr_cpl_pkg.sv
rtl/completion/gdr_cpl_table.sv
rtl/completion/gdr_cpl_hold.sv
rtl/completion/gdr_cpl_msi.sv
rtl/completion/gdr_completion.sv
rtl/ctx_cache/gdr_ctx_pkg.sv
rtl/ctx_cache/gdr_ctx_issue.sv
rtl/ctx_cache/gdr_ctx_pipe.sv
rtl/ctx_cache/gdr_ctx_pending.sv
rtl/ctx_cache/gdr_ctx_miss_entry.sv
rtl/ctx_cache/gdr_ctx_miss.sv
rtl/ctx_cache/gdr_ctx_victim.sv
rtl/ctx_cache/gdr_ctx_dma.sv
rtl/ctx_cache/gdr_ctx_cmd.sv
rtl/ctx_cache/gdr_ctx_cache.sv
rtl/dma/gdr_dma_addr.sv
rtl/dma/gdr_dma.sv
rtl/doorbell/gdr_doorbell.sv
rtl/mem_protect/gdr_mpt_beats.sv
rtl/mem_protect/gdr_mpt_bounds.sv
rtl/mem_protect/gdr_mpt_miss.sv
rtl/mem_protect/gdr_mpt_rx_check.sv
rtl/mem_protect/gdr_mpt_xlate.sv
rtl/mem_protect/gdr_mem_protect.sv
rtl/pkt_buffer/gdr_pkt_buffer.sv
rtl/read_req/gdr_read_req_pkg.sv
rtl/placement/gdr_place_pkg.sv
rtl/placement/gdr_place_hold.sv
rtl/placement/gdr_place_front.sv
rtl/placement/gdr_place_mover.sv
rtl/placement/gdr_placement.sv
rtl/read_atomic/gdr_rdat_pkg.sv
rtl/read_atomic/gdr_rdat_table.sv
rtl/read_atomic/gdr_rdat_resp_q.sv
rtl/read_atomic/gdr_rdat_read_fetch.sv
rtl/read_atomic/gdr_rdat_read_out.sv
rtl/read_atomic/gdr_rdat_read.sv
rtl/read_atomic/gdr_rdat_atomic.sv
rtl/read_atomic/gdr_rdat_txbuf_share.sv
rtl/read_atomic/gdr_read_atomic.sv
rtl/read_req/gdr_read_req_walk.sv
rtl/read_req/gdr_read_req_sweep.sv
rtl/read_req/gdr_read_req_match.sv
rtl/read_req/gdr_read_req_resp.sv
rtl/read_req/gdr_read_req_hold.sv
rtl/read_req/gdr_read_req.sv
rtl/regs/gdr_regs_pkg.sv
rtl/regs/gdr_regs_counters.sv
rtl/regs/gdr_regs_tables.sv
rtl/regs/gdr_regs_ctx_err.sv
rtl/regs/gdr_regs.sv
rtl/rate_limiter/gdr_rate_pkg.sv
rtl/rate_limiter/gdr_rate_mul.sv
rtl/rate_limiter/gdr_rate_pace.sv
rtl/rate_limiter/gdr_rate_limiter.sv
rtl/retx/gdr_retx_pkg.sv
rtl/retx/gdr_retx_recover.sv
rtl/retx/gdr_retx_exec.sv
rtl/retx/gdr_retx_locate.sv
rtl/retx/gdr_retx_pool.sv
rtl/retx/gdr_retx_bitmap.sv
rtl/retx/gdr_retx_holes.sv
rtl/retx/gdr_retx.sv
rtl/recv_queue/gdr_recv_pkg.sv
rtl/recv_queue/gdr_recv_queue.sv
rtl/recv_queue/gdr_recv_exec.sv
rtl/recv_queue/gdr_recv_park.sv
rtl/rsp_seq/gdr_rsp_pkg.sv
rtl/rsp_seq/gdr_rsp_msgend.sv
rtl/rsp_seq/gdr_rsp_track.sv
rtl/rsp_seq/gdr_rsp_sack.sv
rtl/rsp_seq/gdr_rsp_rdat.sv
rtl/rsp_seq/gdr_rsp_exec.sv
rtl/rsp_seq/gdr_rsp_seq.sv
rtl/rx_parser/gdr_rx_hdr_check.sv
rtl/rx_parser/gdr_rx_parser.sv
rtl/rx_parser/gdr_word_sum.sv
rtl/send_sched/gdr_sched_pkg.sv
rtl/send_sched/gdr_sched_rd_req.sv
rtl/send_sched/gdr_sched_exec.sv
rtl/send_sched/gdr_sched_fetch.sv
rtl/send_sched/gdr_sched_rereq.sv
rtl/send_sched/gdr_sched_find_first.sv
rtl/send_sched/gdr_sched_ready_slots.sv
rtl/send_sched/gdr_sched_ready.sv
rtl/send_sched/gdr_sched_sq_table.sv
rtl/send_sched/gdr_sched_tx_confirm.sv
rtl/send_sched/gdr_sched_tx_fill.sv
rtl/send_sched/gdr_sched_tx_marks.sv
rtl/send_sched/gdr_sched_tx_holds.sv
rtl/send_sched/gdr_sched_tx_order.sv
rtl/send_sched/gdr_sched_tx_front.sv
rtl/send_sched/gdr_sched_wqe_buf.sv
rtl/send_sched/gdr_sched_merge.sv
rtl/send_sched/gdr_send_sched.sv
rtl/timer_wheel/gdr_timer_wheel.sv
rtl/tx_framer/gdr_tx_hdr_build.sv
rtl/tx_framer/gdr_tx_framer.sv
rtl/top/gdr_engine.sv
