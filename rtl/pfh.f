rtl/pkg/pfh_pkg.sv
rtl/seq/pfh_seq_pkg.sv
rtl/if/pfh_backlog_if.sv
rtl/if/pfh_bank_use_if.sv
rtl/if/pfh_cfg_if.sv
rtl/if/pfh_cmd_if.sv
rtl/if/pfh_cnt_evt_if.sv
rtl/if/pfh_cnt_if.sv
rtl/if/pfh_desc_if.sv
rtl/if/pfh_drain_if.sv
rtl/if/pfh_end_if.sv
rtl/if/pfh_engine_done_if.sv
rtl/if/pfh_feed_verdict_if.sv
rtl/if/pfh_feedpath_if.sv
rtl/if/pfh_flush_if.sv
rtl/if/pfh_gap_if.sv
rtl/if/pfh_head_if.sv
rtl/if/pfh_ingress_if.sv
rtl/if/pfh_ins_if.sv
rtl/if/pfh_match_if.sv
rtl/if/pfh_match_req_if.sv
rtl/if/pfh_msg_if.sv
rtl/if/pfh_path_if.sv
rtl/if/pfh_pop_if.sv
rtl/if/pfh_read_port_if.sv
rtl/if/pfh_read_sel_if.sv
rtl/if/pfh_req_if.sv
rtl/if/pfh_res_if.sv
rtl/if/pfh_status_if.sv
rtl/if/pfh_store_ctl_if.sv
rtl/if/pfh_tracker_cnt_if.sv
rtl/if/pfh_tracker_status_if.sv
rtl/if/pfh_ucode_if.sv
rtl/if/pfh_verdict_if.sv
rtl/if/pfh_verdict_room_if.sv
rtl/common/pfh_fifo.sv
rtl/common/pfh_ram_1p.sv
rtl/common/pfh_ram_1r1w.sv
rtl/common/pfh_rr_arb.sv
rtl/common/pfh_skid.sv
rtl/ingress/pfh_hdr_decoder.sv
rtl/ingress/pfh_ingress_parse.sv
rtl/ingress/pfh_ingress_realign.sv
rtl/ingress/pfh_ingress_filter.sv
rtl/ingress/pfh_line_fifo.sv
rtl/ingress/pfh_match_table.sv
rtl/ingress/pfh_rcv_ingress.sv
rtl/seq/pfh_gap_ctrl.sv
rtl/seq/pfh_req_out.sv
rtl/seq/pfh_seq_arb.sv
rtl/seq/pfh_seq_packet.sv
rtl/seq/pfh_seq_commit.sv
rtl/seq/pfh_seq_decide.sv
rtl/seq/pfh_seq_event.sv
rtl/seq/pfh_seq_order.sv
rtl/seq/pfh_seq_abandoned.sv
rtl/seq/pfh_seq_queue.sv
rtl/seq/pfh_seq_tracker.sv
rtl/store/pfh_feed_sched.sv
rtl/store/pfh_reorder_store.sv
rtl/store/pfh_store_banks.sv
rtl/store/pfh_store_free_list.sv
rtl/store/pfh_store_links.sv
rtl/store/pfh_store_reader.sv
rtl/store/pfh_store_writer.sv
rtl/fx/pfh_fx_ascii.sv
rtl/fx/pfh_fx_bytes.sv
rtl/fx/pfh_fx_converter.sv
rtl/fx/pfh_fx_csa.sv
rtl/fx/pfh_fx_engine.sv
rtl/fx/pfh_fx_fetch.sv
rtl/fx/pfh_fx_field_find.sv
rtl/fx/pfh_fx_gather.sv
rtl/fx/pfh_fx_msg_buffers.sv
rtl/fx/pfh_fx_place.sv
rtl/fx/pfh_fx_rescale.sv
rtl/fx/pfh_fx_results.sv
rtl/fx/pfh_fx_stop_prefix.sv
rtl/fx/pfh_fx_stopbit.sv
rtl/fx/pfh_fx_ucode_store.sv
rtl/out/pfh_engine_dispatch.sv
rtl/out/pfh_frame_walker.sv
rtl/out/pfh_msg_framer.sv
rtl/out/pfh_record_seq.sv
rtl/csr/pfh_counters.sv
rtl/csr/pfh_csr.sv
rtl/csr/pfh_csr_axil.sv
rtl/csr/pfh_feed_flush.sv
rtl/csr/pfh_csr_banks.sv
rtl/csr/pfh_csr_feeds.sv
rtl/top/pfh_top.sv
