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
    evb_i {97 26}
    fetch_en_i {329 66}
    head_pkt_o {1831 -44}
    head_valid_o {1862 21}
    imem_req_o {1000 0}
    imem_rsp_i {1000 0}
    loop_upd_i {974 41}
    pop_tid_i {1110 61}
    pop_valid_i {1384 100}
    redirect_i {135 10}
    rst_ni {1000 0}
    run_i {293 23}
    sched_cfg_i {110 25}
    vec_ready_o {2081 -33}
    vec_sel_i {477 66}
  }
  eel_sched {
    abandon_o {580 -92}
    dbg_i {124 30}
    fetch_en_o {2171 -66}
    head_pkt_i {669 44}
    head_valid_i {638 -21}
    irq_ie_i {152 3}
    irq_park_o {2233 -57}
    irq_req_i {100 -1}
    perf_empty_o {944 -48}
    perf_issue_o {1139 -102}
    perf_issue_tid_o {1421 -71}
    pipe_o {2316 -77}
    pop_tid_o {1390 -61}
    pop_valid_o {1116 -100}
    r_pkt_o {2382 -50}
    redirect_i {135 10}
    rst_ni {1000 0}
    run_ctl_i {97 38}
    sched_cfg_i {110 25}
    state_o {2358 -57}
    vec_issue_o {426 -71}
    vec_ready_i {419 33}
    vec_sel_o {2023 -66}
    wake_i {1000 0}
    wdec_i {1267 50}
  }
  eel_regfile {
    base_e2_i {1293 69}
    cs_o {2246 48}
    flow_res_i {574 64}
    hist_o {1792 -51}
    lane_e2_i {954 30}
    ld_w_i {1667 -7}
    opnd_o {2338 -49}
    pipe_i {184 77}
    pred_e2_i {1338 14}
    preds_o {2347 9}
    r_pkt_i {118 50}
    rf_trace_o {205 -54}
    rst_ni {1000 0}
    usr_o {1732 20}
    wdec_i {1267 50}
    xu_w_i {999 33}
  }
  eel_xu {
    cmp_e1_o {1522 -47}
    en_e1_i {1933 71}
    hist_i {708 51}
    lane_e2_o {1683 -30}
    macs_o {1972 -21}
    opnd_i {182 49}
    pipe_i {184 77}
    pred_e2_o {1270 -14}
    preds_i {153 -9}
    r_uop_i {294 50}
    rst_ni {1000 0}
    w_o {1501 -7}
  }
  eel_du {
    abandon_i {1920 92}
    base_e2_o {1289 -69}
    cmp_e1_o {1436 -127}
    cs_i {254 -48}
    dmem_req_o {1000 0}
    dmem_rsp_i {1000 0}
    en_e1_i {1916 75}
    lane_e2_o {2131 -30}
    ld_w_o {833 -5}
    misalign_e1_o {208 -68}
    opnd_i {173 35}
    pipe_i {184 77}
    pred_e2_o {1300 -14}
    preds_i {153 -9}
    r_mwr_i {1402 51}
    r_uop_i {322 57}
    req_ok_e1_i {2418 53}
    rst_ni {1000 0}
    st_w_o {343 -55}
    stat_w_o {1483 -1}
    wdec_i {1267 50}
  }
  eel_flow {
    cmp_e1_i {968 47}
    dbg_rsp_o {875 -26}
    dstat_w_i {1017 1}
    en_e1_o {584 -75}
    evb_o {2403 -26}
    flow_res_o {1926 -64}
    hist_i {708 51}
    irq_ie_o {2348 -3}
    irq_park_i {267 57}
    loop_upd_o {1526 -41}
    misalign_e1_i {2292 68}
    opnd_i {162 49}
    pc_o {2117 -37}
    pc_wr_data_i {1149 35}
    pc_wr_tid_i {537 36}
    pc_wr_valid_i {505 -37}
    pipe_i {184 77}
    preds_i {153 -9}
    r_pkt_i {118 50}
    redirect_o {2365 -10}
    req_ok_e1_o {82 -53}
    rf_trace_i {2295 54}
    rst_ni {1000 0}
    run_ctl_i {97 38}
    run_o {2207 -23}
    sched_cfg_i {110 25}
    sched_wr_data_o {998 -35}
    sched_wr_valid_o {1352 -37}
    st_w_i {2147 56}
    trace_o {1000 0}
    usr_i {768 -20}
    vec_issue_i {2074 71}
    wdec_o {1233 -50}
  }
  eel_ctl {
    dbg_req_o {2376 -30}
    dbg_rsp_i {1625 26}
    irq_i {1000 0}
    irq_req_o {2400 1}
    pc_i {383 37}
    pc_wr_data_o {1351 -35}
    pc_wr_tid_o {1963 -36}
    pc_wr_valid_o {1995 37}
    perf_empty_i {1556 48}
    perf_issue_i {1361 102}
    perf_issue_tid_i {1079 71}
    perf_macs_commit_i {1387 89}
    perf_macs_i {528 21}
    perf_park_i {1446 91}
    rst_ni {1000 0}
    run_ctl_o {2403 -38}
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
    sched_cfg_o {2390 -25}
    sched_wr_data_i {1502 35}
    sched_wr_valid_i {1148 37}
    state_i {142 57}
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
