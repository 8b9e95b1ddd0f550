rtl/chk/gdr_ack_gen_chk.sv
rtl/chk/gdr_completion_chk.sv
rtl/chk/gdr_cpl_hold_chk.sv
rtl/chk/gdr_ctx_cache_chk.sv
rtl/chk/gdr_ctx_issue_chk.sv
rtl/chk/gdr_ctx_miss_chk.sv
rtl/chk/gdr_dma_chk.sv
rtl/chk/gdr_doorbell_chk.sv
rtl/chk/gdr_fifo_chk.sv
rtl/chk/gdr_mem_protect_chk.sv
rtl/chk/gdr_mpt_miss_chk.sv
rtl/chk/gdr_mpt_rx_check_chk.sv
rtl/chk/gdr_mpt_xlate_chk.sv
rtl/chk/gdr_pkt_buffer_chk.sv
rtl/chk/gdr_place_front_chk.sv
rtl/chk/gdr_place_hold_chk.sv
rtl/chk/gdr_place_mover_chk.sv
rtl/chk/gdr_placement_chk.sv
rtl/chk/gdr_rate_limiter_chk.sv
rtl/chk/gdr_read_req_chk.sv
rtl/chk/gdr_read_req_resp_chk.sv
rtl/chk/gdr_regs_chk.sv
rtl/chk/gdr_regs_counters_chk.sv
rtl/chk/gdr_retx_chk.sv
rtl/chk/gdr_retx_locate_chk.sv
rtl/chk/gdr_rsp_seq_chk.sv
rtl/chk/gdr_rsp_exec_chk.sv
rtl/chk/gdr_rsp_msgend_chk.sv
rtl/chk/gdr_rsp_track_chk.sv
rtl/chk/gdr_rsp_sack_chk.sv
rtl/chk/gdr_rsp_rdat_chk.sv
rtl/chk/gdr_rx_parser_chk.sv
rtl/chk/gdr_sched_exec_chk.sv
rtl/chk/gdr_sched_fetch_chk.sv
rtl/chk/gdr_sched_rereq_chk.sv
rtl/chk/gdr_sched_find_first_chk.sv
rtl/chk/gdr_sched_ready_chk.sv
rtl/chk/gdr_sched_sq_table_chk.sv
rtl/chk/gdr_sched_tx_confirm_chk.sv
rtl/chk/gdr_sched_tx_fill_chk.sv
rtl/chk/gdr_sched_tx_marks_chk.sv
rtl/chk/gdr_sched_tx_holds_chk.sv
rtl/chk/gdr_sched_tx_order_chk.sv
rtl/chk/gdr_sched_tx_front_chk.sv
rtl/chk/gdr_sched_wqe_buf_chk.sv
rtl/chk/gdr_sched_merge_chk.sv
rtl/chk/gdr_send_sched_chk.sv
rtl/chk/gdr_timer_wheel_chk.sv
rtl/chk/gdr_tx_framer_chk.sv
rtl/chk/gdr_read_atomic_chk.sv
rtl/chk/gdr_rdat_table_chk.sv
rtl/chk/gdr_rdat_read_chk.sv
rtl/chk/gdr_rdat_read_fetch_chk.sv
rtl/chk/gdr_rdat_read_out_chk.sv
rtl/chk/gdr_rdat_atomic_chk.sv
rtl/chk/gdr_rdat_resp_q_chk.sv
rtl/chk/gdr_recv_queue_chk.sv
rtl/chk/gdr_recv_park_chk.sv
