set clock_period 2604

# Every unit boundary splits the period in half, so a path from a flop in one unit to a flop in
# another takes at most a full period in the two units together.
set input_max [expr {0.5 * $clock_period}]
set output_max [expr {0.5 * $clock_period}]

# The delays are taken from the clock at a flop of the unit rather than at its clock port, because
# the top balances the clock at the flops of every unit, not at their ports. The minimum is the
# clock-to-q delay of a flop at the fast corner (30 ps for DFFHQNx1 and 34 ps for DFFASRHQNx1 into a
# small load), so a driver whose outputs come from flops keeps it without hold buffers, and a
# receiver counts on no more than that.
set input_min 30
set output_min [expr {-$input_min}]

# A unit's reset port is driven from its reset copy (DFFASRHQNx1, clock-to-q 70.2 ps at WC and
# 34.4 ps at BC), and one minimum serves both corners. It is raised to cover the removal time of the
# flop's set pin at WC (42.8 ps) before layout, when the port drives the pins through no buffer. At
# BC the removal time is at most 25.8 ps, below the copy's own delay.
set reset_min 45

create_clock -name clk -period $clock_period [get_ports clk]

set reference {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[regexp {^(ASYNC_)?DFF} [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference [list -reference_pin $pin]
    break
  }
}

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $input_max {*}$reference $data_inputs
set_input_delay -clock clk -min $input_min {*}$reference $data_inputs
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_input_delay -clock clk -min $reset_min {*}$reference $reset_port
}
set_output_delay -clock clk -max $output_max {*}$reference [all_outputs]
set_output_delay -clock clk -min $output_min {*}$reference [all_outputs]

# A combinational path from an input port to an output port of a unit or part gets no time from the
# two half-period budgets. Each output on such a path has a maximum delay of a quarter period instead,
# which gives the path a quarter period of its own. A path through one of them overspends the period
# by that quarter, so it is timed whole only where one netlist holds both of its ends.
set feedthrough_output_max [expr {0.25 * $clock_period}]

proc port_bits {names} {
  set ports {}
  foreach name $names {
    foreach port [get_ports -quiet "$name*"] {
      if {[regsub {\[[0-9]+\]$} [get_full_name $port] {}] eq $name} {
        lappend ports $port
      }
    }
  }
  return $ports
}

# the inputs are named for the record only, since the output delay holds for every path to the output
proc feedthrough {inputs outputs} {
  global feedthrough_output_max reference
  set to [port_bits $outputs]
  if {[llength [port_bits $inputs]] > 0 && [llength $to] > 0} {
    set_output_delay -clock clk -max $feedthrough_output_max {*}$reference $to
  }
}

set design [expr {[info exists ::env(SPT_DESIGN)] ? $::env(SPT_DESIGN) : ""}]
switch -- $design {
  spt_top_array - spt_top_reduced {
    # a write that arrives with a read is served first, so ARREADY falls in the same cycle
    feedthrough {s_axil_awvalid s_axil_wvalid} s_axil_arready
  }
  spt_csr {
    # the same through the register file alone
    feedthrough {s_axil_awvalid_i s_axil_wvalid_i} s_axil_arready_o
  }
  spt_desc {
    # the two descriptor read ports share one RAM port and are granted in the cycle of the request
    feedthrough {ing_desc_rd_req_i qrd_desc_rd_req_i} {desc_ing_rd_gnt_o desc_qrd_rd_gnt_o}
  }
  spt_egress {
    # an engine result is taken in the cycle it is offered
    feedthrough eng_egr_res_valid_i egr_eng_res_ready_o
  }
  spt_rstore {
    # a flushed tenant's valid and room bits fall in the cycle of the flush
    feedthrough cfg_i {sto_sch_head_valid_o sto_slot_avail_o sto_sch_issue_ready_o
      sto_eng_load_valid_o}
  }
  spt_sched {
    # the issue goes out in the cycle the store is ready, and never for a flushed tenant
    feedthrough {cfg_i sto_sch_issue_ready_i} {sch_sto_issue_rob_o sch_sto_issue_valid_o
      sch_sto_issue_tenant_o}
  }
  spt_ingress {
    # a flushed or disabled tenant's valid, drop, room and release bits follow the control
    # registers in their cycle
    feedthrough {cfg_i rot_ing_elem_pop_i} {ing_csr_drop_o ing_csr_apri_in_o apri_room_o
      ing_apri_release_o ing_csr_apri_drop_o ing_rot_elem_valid_o ing_qrd_matrix_valid_o
      ing_desc_close_valid_o ing_ant_discard_o}
  }
  spt_ingress_ant_stream {
    # a beat is judged against the current and next job of the tracker in the cycle it arrives
    feedthrough {cur_job_i cur_tag_i cur_valid_i nxt_job_i nxt_tag_i nxt_valid_i other_pos_i
      flush_i apri_accepted_i chan_cover_i chan_cover_valid_i chan_live_count_i chan_live_tag_i
      chan_live_valid_i chan_closed_pos_i cover_waiting_i write_cleared_i} {close_o close_next_o
      drop_o rec_o rec_valid_o elem_in_o lookup_req_o discard_o ing_rot_elem_valid_o}
    # the rotation's read and pop reach the element table and the a-priori buffer in their cycle
    feedthrough {rot_ing_ant_rd_tenant_i rot_ing_ant_rd_en_i rot_ing_ant_rd_beat_i
      rot_ing_elem_pop_i flush_i} {apri_rd_keep_o apri_rd_tenant_o apri_rd_en_o apri_consume_o
      retire_o cand_slot_o}
  }
  spt_ingress_ant_table {
    # the element table answers the stream's write and candidate slot in the same cycle
    feedthrough {cand_slot_i write_meta_i write_slot_i write_tenant_i write_valid_i
      write_uncovered_i chan_cover_i chan_live_tag_i apri_query_hit_i apri_unit_meta_i
      apri_unit_tenant_i apri_unit_valid_i flush_i occ_i rd_slot_i retire_i} {cand_unit_o
      apri_query_tenant_o write_cleared_o cand_o cover_waiting_o cand_staged_o apri_accepted_o
      apri_query_meta_o}
  }
  spt_ingress_chan {
    # a beat is judged against the current and next job of the tracker in the cycle it arrives
    feedthrough {cur_job_i cur_tag_i cur_valid_i nxt_job_i nxt_tag_i nxt_valid_i other_pos_i
      flush_i} {close_o close_next_o cover_o cover_valid_o drop_o rec_o rec_valid_o
      ing_qrd_matrix_valid_o}
  }
  spt_ingress_jobs {
    # requests of the trackers are taken, and descriptor reads returned, in their cycle
    feedthrough {flush_i lookup_req_i desc_ing_rd_gnt_i fetch_req_i desc_ing_rd_job_i
      desc_ing_rd_valid_i} {lookup_take_o ing_desc_close_valid_o fetch_take_o fetch_job_o
      fetch_valid_o}
  }
  spt_ingress_rec {
    # a cancel from the front end stops the record's slot writes and commit in its cycle
    feedthrough record_cancel_i {ing_sto_slot_commit_o ing_sto_slot_wr_en_o}
  }
  spt_ingress_track {
    # a flushed tenant's fetch request falls in the cycle of the flush
    feedthrough flush_i fetch_req_o
  }
  spt_tse_load {
    # the load header is passed to the engine in the cycle the store offers it
    feedthrough {sto_eng_load_i sto_eng_load_valid_i} {load_tse_hdr_valid_o load_tse_hdr_ctx_o
      load_tse_hdr_o load_tse_last_valid_o load_tse_last_ctx_o}
  }
  spt_tse_ctx {
    # a child of the partial-distance pipeline is offered to the list in the cycle it leaves
    feedthrough {pd_ctx_dist_i pd_ctx_metric_i pd_ctx_op_i pd_ctx_valid_i pd_ctx_child_i} \
    {ctx_list_insert_valid_o ctx_list_insert_path_o}
  }
  spt_rts {
    # the list read follows the engine's list count, and the row request of the LLR unit is
    # granted in its cycle
    feedthrough {tse_list_count_i tse_ml_index_i llr_rts_row_ctx_i llr_rts_row_req_i tse_kill_i
      tse_rts_leaf_valid_i} {rts_tse_list_rd_index_o rts_tse_list_rd_en_o rts_llr_row_gnt_o}
  }
  spt_rts_seq {
    # the search sequencer follows the engine's phase, kill and leaf in their cycle
    feedthrough {tse_list_count_i tse_ml_index_i tse_kill_i tse_phase_i class1_full_i
      tse_layers_i tse_sparse_i tse_qam_i tse_rts_leaf_ctx_i tse_rts_leaf_path_i} \
    {rts_tse_list_rd_index_o pick_ctx_o class_valid_o rts_tse_list_rd_en_o sparse_o qam_o
      leaf_differ_o layers_o pick_o}
  }
  spt_rts_lambda {
    # the metric store is granted to the result request or a new search in their cycle
    feedthrough {leaf_valid_i llr_ctx_i llr_req_i start_req_i tse_kill_i} {llr_gnt_o
      start_read_o}
  }
  spt_rts_row {
    # the class full flag follows the sparse-bit count
    feedthrough sparse_i class1_full_o
  }
  spt_rts_apri {
    # the row of the a-priori RAM follows the class layer
    feedthrough class_layer_i row_o
  }
  spt_qrd {
    # a flushed tenant's reads, writes and commits fall in the cycle of the flush
    feedthrough {cfg_i sto_slot_avail_i} {qrd_ing_chan_rd_en_o qrd_desc_rd_req_o qrd_rot_q_wr_en_o
      qrd_sto_slot_wr_en_o qrd_sto_slot_commit_o qrd_ing_matrix_pop_o qrd_rot_q_commit_o}
  }
  spt_qrd_load {
    # a flushed tenant's reads fall in the cycle of the flush
    feedthrough flush_i {qrd_ing_chan_rd_en_o qrd_desc_rd_req_o}
  }
  spt_qrd_seq {
    # the sequencer passes the dot and root results to the level constants and the square root
    feedthrough {dot_valid_i dot_r_i dot_col_i sqrt_root_valid_i sqrt_root_i sqrt_inv_i
      sqrt_shift_i norm_valid_i norm_i start_i start_norm_i start_pivot_i} {lvl_valid_o
      qpass_inv_o lvl_diag_o lvl_r_o sqrt_start_o sqrt_norm_o qpass_shift_o lvl_qam_o
      lvl_user_o}
  }
  spt_rot {
    # the rotation reads and pops an offered element in its cycle, never for a flushed tenant
    feedthrough {cfg_i ing_rot_elem_valid_i} {rot_ing_elem_pop_o rot_ing_ant_rd_en_o}
  }
  spt_rot_arb {
    # the rotation's arbiter grants a request in its cycle
    feedthrough {hold_i req_i} {gnt_tenant_o gnt_valid_o}
  }
}
