# Pigeonhole-FH core clock

set clock_port clk
set clock_period 2353

# Create core clock
create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Share every port path between driver and receiver
# A driver and its receiver split one period, so a path between two units laid
# out alone fits the clock once both sign off. A port launched from a register
# or a FIFO's state (configuration, gap table, request queue head, verdict
# room, packet starts, head flags, first blocks, link writes, store reads,
# handbacks, end reports, the dispatched message, the engine's run state,
# buffer room and converter stages, and inside the tracker the age matrix and
# pick, the feed state and the commit summary) leaves a fifth of the period to
# its driver. Every other port is split evenly, and a path from an input straight
# to an output gets no time of its own.
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set even_share [expr {0.5 * $clock_period}]
set registered_share [expr {0.2 * $clock_period}]

set registered_ports [dict create \
  pfh_csr_wrap            {cfg_*} \
  pfh_gap_ctrl_wrap       {cfg_* gap_valid gap_state gap_first gap_stop gap_prev_valid gap_prev
                           gap_next_valid gap_next gap_hold_due gap_abandon_due gap_newer gap_owed
                           gap_boundary_due gap_req_room req_valid req_session req_first
                           req_count req_queued} \
  pfh_seq_tracker_wrap    {cfg_* verdict_room desc_head_valid desc_tail_done desc_frame_error
                           desc_next_valid store_handle_valid store_handle store_link_*
                           end_valid end_report req_valid req_session req_first req_count
                           req_queued} \
  pfh_seq_queue_wrap      {enable gap_valid gap_newer gap_next_valid gap_prev_valid gap_next
                           gap_prev} \
  pfh_seq_event_wrap      {enable policy gap_state gap_abandon_due gap_hold_due gap_owed
                           gap_req_room gap_boundary_due give_back fencing session_valid
                           session_ending pending table_full_pending quota_count parked_valid
                           commit_old_count commit_head_valid commit_head_index} \
  pfh_seq_order_wrap      {enable now head_valid tail_done room next_valid older earlier
                           sel_pos cur_pos} \
  pfh_seq_arb_wrap        {older earlier sel_src new_session new_next_seq} \
  pfh_seq_abandoned_wrap  {enable} \
  pfh_req_out_wrap        {req_valid req_session req_first req_count} \
  pfh_feed_flush_wrap     {feed_cfg request_valid} \
  pfh_msg_framer_wrap     {feed_cfg end_valid end_report} \
  pfh_reorder_store_wrap  {ctl_handle_valid ctl_handle ctl_link_*} \
  pfh_store_free_list_wrap {handle_valid handle handback_valid handback_blocks} \
  pfh_store_links_wrap    {plink_wr_* blink_wr_req blink_wr_from blink_wr_to blink_rd_req
                           blink_rd_blk} \
  pfh_store_writer_wrap   {link_req link_from link_to} \
  pfh_store_reader_wrap   {read_req read_blk blink_req blink_blk handback_*} \
  pfh_store_banks_wrap    {read_req read_blk} \
  pfh_fx_fetch_wrap       {step_limit ctx_valid running e1_valid step_last e1_pc next_valid
                           next_pc run_bank run_slot run_ctx free_ctx alloc_*} \
  pfh_fx_ucode_store_wrap {running e1_valid step_last e1_pc next_valid next_pc run_bank
                           run_slot free_ctx ctx_valid room_now room_at_start} \
  pfh_fx_msg_buffers_wrap {cfg_* msg_valid msg_meta msg_data running e1_valid step_last
                           free_ctx ctx_valid room_now room_at_start} \
  pfh_fx_converter_wrap   {in_* length early_valid early_tag out_valid out_value out_error
                           out_tag} \
  pfh_fx_results_wrap     {conv_* alloc_valid alloc_ctx alloc_unknown ctx_valid} \
  pfh_fx_engine_wrap      {cfg_* msg_valid msg_meta msg_data} \
  pfh_engine_dispatch_wrap {out_valid out_meta out_data} \
  pfh_hdr_decoder_wrap    {cfg_* in_start_valid in_start head_valid head_tail_done
                           head_frame_error head_next_valid} \
  pfh_line_fifo_wrap      {verdict_room in_start_valid in_start} \
  pfh_ingress_filter_wrap {cfg_* out_start_valid out_start} \
  pfh_rcv_ingress_wrap    {out_start_valid out_start} \
  pfh_match_table_wrap    {cfg_*} \
  pfh_feed_sched_wrap     {cfg_*} \
  pfh_record_seq_wrap     {cfg_*} \
]

set registered_inputs {}
set registered_outputs {}
if { [info exists ::env(DESIGN_NAME)] && [dict exists $registered_ports $::env(DESIGN_NAME)] } {
  foreach pattern [dict get $registered_ports $::env(DESIGN_NAME)] {
    foreach port [get_ports -quiet $pattern] {
      if { [get_property $port direction] == "input" } {
        lappend registered_inputs $port
      } else {
        lappend registered_outputs $port
      }
    }
  }
}
set even_inputs [delete_from_list $data_inputs $registered_inputs]
set even_outputs [delete_from_list [all_outputs] $registered_outputs]

# Ignore paths from the instance index ports
# pfh_top ties the index of every line, source and feed instance to a
# constant, so no path starts at these ports inside the top.
set index_ports [get_ports -quiet {feed_index src_index src feed}]
if { [llength $index_ports] > 0 } {
  set_false_path -from $index_ports
}

# Hold every driver to the minimum delay that its receivers are credited with
set hold_guarantee 50
set output_min [expr {-$hold_guarantee}]
set input_min $hold_guarantee

set_input_delay -clock core_clk -max [expr {$clock_period - $even_share}] $even_inputs
set_output_delay -clock core_clk -max $even_share $even_outputs
if { [llength $registered_inputs] > 0 } {
  set_input_delay -clock core_clk -max $registered_share $registered_inputs
}
if { [llength $registered_outputs] > 0 } {
  set_output_delay -clock core_clk -max [expr {$clock_period - $registered_share}] \
    $registered_outputs
}
set_input_delay -clock core_clk -min $input_min $data_inputs
set_output_delay -clock core_clk -min $output_min [all_outputs]
