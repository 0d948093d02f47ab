# Figurehead-FIB timing constraints, ASAP7 units (ps)
current_design fhd_top

# Clock, 360 MHz
set clk_period 2778
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
#
# Every port is assumed to meet a register of the neighbouring block in the same clock, with
# only a short wire between. The neighbour's clock-to-output and wire take at most 30 percent of
# the cycle (833 ps) before our inputs and after our outputs, which leaves the block 70 percent
# for its own first or last stage. The minimum delays model the same neighbour at its fastest:
# its register launches no earlier than 5 percent of the cycle (139 ps) after the edge, and its
# capture register assumes the same of us, so our outputs must not change before 5 percent of the
# cycle after the edge (a minimum output delay of minus 139 ps).
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]
set hold_min [expr {-0.05 * $clk_period}]

# Reset comes from a synchronizer register of the neighbour, like any other input
set reset_port [get_ports rst_n]

set key_inputs [get_ports {key_valid key_tag* key_vrf* key_family key_src* key_dst* key_proto*
  key_sport* key_dport* key_dscp*}]
set cmd_inputs [get_ports {s_cmd_tvalid s_cmd_tdata* s_cmd_tlast m_cpl_tready}]
set reg_inputs [get_ports {s_axil_awvalid s_axil_awaddr* s_axil_awprot* s_axil_wvalid
  s_axil_wdata* s_axil_wstrb* s_axil_bready s_axil_arvalid s_axil_araddr* s_axil_arprot*
  s_axil_rready}]

set key_outputs [get_ports {key_ready res_valid res_tag* res_route_hit res_host_hit
  res_next_hop* res_acl_hit res_acl_action* res_acl_rule*}]
set cmd_outputs [get_ports {s_cmd_tready m_cpl_tvalid m_cpl_tdata* m_cpl_tlast}]
set reg_outputs [get_ports {s_axil_awready s_axil_wready s_axil_bvalid s_axil_bresp*
  s_axil_arready s_axil_rvalid s_axil_rdata* s_axil_rresp* irq}]

# Input delays
foreach group [list $reset_port $key_inputs $cmd_inputs $reg_inputs] {
  set_input_delay -max $io_max -clock clk $group
  set_input_delay -min $io_min -clock clk $group
}

# Output delays
foreach group [list $key_outputs $cmd_outputs $reg_outputs] {
  set_output_delay -max $io_max -clock clk $group
  set_output_delay -min $hold_min -clock clk $group
}

# Port loads and drives
set_load 10.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $reset_port $key_inputs $cmd_inputs \
  $reg_inputs]

# Refuse a port that no group above covers
set covered {}
foreach port [concat $reset_port $key_inputs $cmd_inputs $reg_inputs $key_outputs $cmd_outputs \
    $reg_outputs] {
  lappend covered [get_name $port]
}
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_name $port]
  if {$name ne "clk" && [lsearch -exact $covered $name] < 0} {
    error "constraints.sdc: port $name has no input or output delay"
  }
}
