set clk_period 2500
set design [current_design]
set layout [expr {[info exists ::env(EEL_LAYOUT)] && $::env(EEL_LAYOUT) eq "1"}]

create_clock -name clk -period $clk_period [get_ports clk_i]

# core ports
set core_input_max [expr {0.40 * $clk_period}]
set core_input_min 0
set core_output_max [expr {0.40 * $clk_period}]
set core_output_min 0

# unit port budgets in ps (maximum, minimum), written by syn/budget.py
# begin budgets
set budgets {
  eel_fetch {
    evb_i {300 42}
    fetch_en_i {300 59}
    head_pkt_o {1436 -32}
    head_valid_o {1341 10}
    imem_req_o {1000 0}
    imem_rsp_i {1000 0}
    loop_upd_i {1104 44}
    pop_tid_i {1984 84}
    pop_valid_i {1977 84}
    r_pkt_i {300 53}
    r_pkt_o {1227 -64}
    redirect_i {386 24}
    rst_ni {1000 0}
    run_i {300 29}
    sched_cfg_i {300 13}
    vec_ready_o {1741 -69}
    vec_sel_i {830 34}
  }
  eel_sched {
    abandon_o {321 -81}
    dbg_i {300 24}
    fetch_en_o {2200 -59}
    head_pkt_i {1064 32}
    head_valid_i {1159 -10}
    irq_ie_i {300 38}
    irq_park_o {2033 -85}
    irq_req_i {300 17}
    perf_empty_o {300 -122}
    perf_issue_o {572 -98}
    perf_issue_tid_o {759 -97}
    pipe_o {2186 -86}
    pop_tid_o {516 -84}
    pop_valid_o {523 -84}
    r_pkt_o {2200 -53}
    redirect_i {386 24}
    rst_ni {1000 0}
    run_ctl_i {300 38}
    sched_cfg_i {300 13}
    state_o {2200 -56}
    vec_issue_o {434 -63}
    vec_ready_i {759 69}
    vec_sel_o {1670 -34}
    wake_i {1000 0}
    wdec_i {300 26}
  }
  eel_regfile {
    base_e2_i {1299 70}
    cs_o {2200 48}
    flow_res_i {755 64}
    hist_o {1790 -51}
    lane_e2_i {1041 29}
    ld_w_i {1579 -47}
    opnd_o {2200 -49}
    pipe_i {314 86}
    pred_e2_i {1282 14}
    preds_o {2194 20}
    r_pkt_i {1273 64}
    rf_trace_o {1000 0}
    rst_ni {1000 0}
    usr_o {1798 30}
    wdec_i {1756 60}
    xu_w_i {312 27}
  }
  eel_xu {
    cmp_e1_o {1433 -47}
    en_e1_i {1441 57}
    hist_i {710 51}
    lane_e2_o {1386 -29}
    macs_o {833 -45}
    opnd_i {300 49}
    pipe_i {314 86}
    pred_e2_o {1218 -14}
    preds_i {306 -20}
    r_uop_i {1252 74}
    rst_ni {1000 0}
    w_o {2188 -27}
  }
  eel_du {
    abandon_i {2179 81}
    base_e2_o {1201 -70}
    cmp_e1_o {1363 -127}
    cs_i {300 -48}
    dmem_req_o {1000 0}
    dmem_rsp_i {1000 0}
    en_e1_i {1468 62}
    lane_e2_o {1376 -29}
    ld_w_o {921 47}
    misalign_e1_o {416 -68}
    opnd_i {300 35}
    pipe_i {314 86}
    pred_e2_o {1191 -14}
    preds_i {306 -20}
    r_mwr_i {1700 66}
    r_uop_i {1248 61}
    req_ok_e1_i {2200 53}
    rst_ni {1000 0}
    st_w_o {1000 0}
    stat_w_o {1200 4}
    wdec_i {1756 60}
  }
  eel_flow {
    cmp_e1_i {1133 47}
    dbg_rsp_o {825 -26}
    dstat_w_i {1300 0}
    en_e1_o {1077 -61}
    evb_o {2200 -42}
    flow_res_o {1745 -64}
    hist_i {710 51}
    irq_ie_o {2200 -38}
    irq_park_i {467 85}
    loop_upd_o {1396 -44}
    misalign_e1_i {2084 68}
    opnd_i {300 49}
    pc_o {2166 -34}
    pc_wr_data_i {1084 39}
    pc_wr_tid_i {601 37}
    pc_wr_valid_i {588 -1}
    pipe_i {314 86}
    preds_i {306 -20}
    r_pkt_i {1273 64}
    redirect_o {2114 -24}
    req_ok_e1_o {300 -53}
    rf_trace_i {1000 0}
    rst_ni {1000 0}
    run_ctl_i {300 38}
    run_o {2200 -29}
    sched_cfg_i {300 13}
    sched_wr_data_o {998 -35}
    sched_wr_valid_o {1352 -37}
    st_w_i {1000 0}
    trace_o {1000 0}
    usr_i {702 -30}
    vec_issue_i {2066 63}
    wdec_o {744 -60}
    wdec_q_o {2200 -26}
  }
  eel_ctl {
    dbg_req_o {2200 -24}
    dbg_rsp_i {1675 26}
    irq_i {1000 0}
    irq_req_o {2200 -17}
    pc_i {334 34}
    pc_wr_data_o {1416 -39}
    pc_wr_tid_o {1899 -37}
    pc_wr_valid_o {1912 1}
    perf_empty_i {2200 122}
    perf_issue_i {1928 98}
    perf_issue_tid_i {1741 97}
    perf_macs_commit_i {412 44}
    perf_macs_i {1667 45}
    perf_park_i {344 48}
    rst_ni {1000 0}
    run_ctl_o {2200 -38}
    s_axi_araddr_i {1000 0}
    s_axi_arready_o {1000 0}
    s_axi_arvalid_i {1000 0}
    s_axi_awaddr_i {1000 0}
    s_axi_awready_o {1000 0}
    s_axi_awvalid_i {1000 0}
    s_axi_bready_i {1000 0}
    s_axi_bresp_o {1000 0}
    s_axi_bvalid_o {1000 0}
    s_axi_rdata_o {1000 0}
    s_axi_rready_i {1000 0}
    s_axi_rresp_o {1000 0}
    s_axi_rvalid_o {1000 0}
    s_axi_wdata_i {1000 0}
    s_axi_wready_o {1000 0}
    s_axi_wstrb_i {1000 0}
    s_axi_wvalid_i {1000 0}
    sched_cfg_o {2200 -13}
    sched_wr_data_i {1502 35}
    sched_wr_valid_i {1148 37}
    state_i {300 56}
  }
}
# end budgets

if {$design eq "eel_core"} {
  set_input_delay -clock clk -max $core_input_max [all_inputs -no_clocks]
  set_input_delay -clock clk -min $core_input_min [all_inputs -no_clocks]
  set_output_delay -clock clk -max $core_output_max [all_outputs]
  set_output_delay -clock clk -min $core_output_min [all_outputs]

  # No input may reach an output in the same cycle. The limit of 0 ps is
  # below any input delay, so every such path fails and is reported. Reset
  # is left out because its clear-to-output arcs are not a cycle path.
  set data_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne "rst_ni"} {
      lappend data_inputs $port
    }
  }
  set_max_delay 0 -from $data_inputs -to [all_outputs]
} elseif {[dict exists $budgets $design]} {
  set table [dict get $budgets $design]
  foreach port [all_inputs -no_clocks] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {[dict exists $table $name]} {
      lassign [dict get $table $name] delay_max delay_min
    } elseif {$layout} {
      error "no budget for input $name of $design"
    } else {
      puts "Warning: no budget for input $name of $design, using the core's"
      set delay_max $core_input_max
      set delay_min $core_input_min
    }
    set_input_delay -clock clk -max $delay_max $port
    set_input_delay -clock clk -min $delay_min $port
  }
  foreach port [all_outputs] {
    set name [regsub {\[[0-9]+\]$} [get_full_name $port] {}]
    if {[dict exists $table $name]} {
      lassign [dict get $table $name] delay_max delay_min
    } elseif {$layout} {
      error "no budget for output $name of $design"
    } else {
      puts "Warning: no budget for output $name of $design, using the core's"
      set delay_max $core_output_max
      set delay_min $core_output_min
    }
    set_output_delay -clock clk -max $delay_max $port
    set_output_delay -clock clk -min $delay_min $port
  }
} elseif {$layout} {
  error "no port budgets for $design"
} else {
  puts "Warning: no port budgets for $design, using the core's"
  set_input_delay -clock clk -max $core_input_max [all_inputs -no_clocks]
  set_input_delay -clock clk -min $core_input_min [all_inputs -no_clocks]
  set_output_delay -clock clk -max $core_output_max [all_outputs]
  set_output_delay -clock clk -min $core_output_min [all_outputs]
}

# Reset is asserted asynchronously and reaches only the clear pins of the
# flops. It is not timed before layout because its net is not yet buffered.
if {!$layout} {
  set_false_path -from [get_ports rst_ni]
}
