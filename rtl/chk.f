rtl/chk/pfh_csr_chk.sv
rtl/chk/pfh_engine_dispatch_chk.sv
rtl/chk/pfh_feed_flush_chk.sv
rtl/chk/pfh_feed_sched_chk.sv
rtl/chk/pfh_fx_engine_chk.sv
rtl/chk/pfh_gap_ctrl_chk.sv
rtl/chk/pfh_hdr_decoder_chk.sv
rtl/chk/pfh_ingress_filter_chk.sv
rtl/chk/pfh_line_fifo_chk.sv
rtl/chk/pfh_rcv_ingress_chk.sv
rtl/chk/pfh_msg_framer_chk.sv
rtl/chk/pfh_record_seq_chk.sv
rtl/chk/pfh_reorder_store_chk.sv
rtl/chk/pfh_seq_tracker_chk.sv
rtl/chk/pfh_req_out_chk.sv
rtl/chk/pfh_top_chk.sv
rtl/chk/pfh_output_chk.sv
rtl/chk/pfh_rr_arb_chk.sv
rtl/chk/pfh_top_cover.sv
rtl/chk/pfh_ingress_filter_cover.sv
rtl/chk/pfh_seq_arb_cover.sv
rtl/chk/pfh_seq_tracker_cover.sv
rtl/chk/pfh_csr_banks_cover.sv
