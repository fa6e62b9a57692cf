# 384 MHz core clock, ASAP7 time unit ps
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set hold_uncertainty 20
set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk]

# every port but the clock is synchronous to clk, and the neighbours launch and capture on
# the same clock, so a port gets 30 percent of the period outside the block at most and 50 ps
# of hold at least
set io_max [expr {0.30 * $clock_period}]
set io_min 50
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Static timing and the router give the current design by its name, synthesis as an object
# whose handle is not a plain name.
proc sdc_top_name {} {
  set design [current_design]
  if {[string is wordchar -strict $design]} {
    return $design
  }
  return [get_name $design]
}
set top_name [sdc_top_name]

# In the block, the inputs of these unit tops that another unit drives are launched by
# registers on the block's own clock tree, so their hold delay counts from that register's
# clock and not from the ideal edge. The launching latency is stated per unit. It must not
# exceed the earliest register clock of the unit's own layout at either corner, which the
# layout's sign-off report gives and its check compares, and it is kept below the figures
# measured because the tree changes with the constraints. Port delays cannot differ by
# corner, so one figure serves both and BC, the earlier, sets it. Chip ports and rst_n keep
# the figures above.
switch -- $top_name {
  gt_l1b {
    # earliest register clock, a macro's, 210 to 280 ps at WC and 129 to 182 ps at BC in five
    # layouts with the candidate column
    set launch_latency 110
    set unit_inputs {
      tcd_timing tcd_throttle csr_readout_cfg csr_inject tpg_l1b_prim tpg_l1b_valid
      tet_l1b_sums tet_l1b_valid srp_l1b_flags srp_l1b_valid clu_l1b_cand clu_l1b_valid
      evb_l1b_release evb_l1b_desc_pop
    }
  }
  gt_evb {
    # earliest register clock 203 to 307 ps at WC and 129 to 173 ps at BC in three layouts
    set launch_latency 110
    set unit_inputs {
      tcd_timing csr_readout_cfg rin_evb_close rin_evb_close_valid rin_evb_meta rin_evb_rd_gnt
      rin_evb_rd_valid rin_evb_rd_data rin_evb_rd_double l1b_evb_desc l1b_evb_desc_valid
    }
  }
  gt_tpg {
    # Earliest register clock 371 to 374 ps at WC and 226 to 227 ps at BC in three layouts.
    # Without a launching latency the hold buffers on the input paths made setup miss. The
    # figure is an upper bound. It is set so that the minimum input delay (180 ps) stays under
    # the earliest arrival of the gt_bxa outputs without hold buffers (217 ps at BC), so gt_bxa
    # need not delay them and gt_tpg repairs the rest of the hold on its own inputs, where
    # setup keeps 562 ps at WC.
    set launch_latency 130
    set unit_inputs {csr_tpg_cfg bxa_tpg_aligned bxa_tpg_valid}
  }
  gt_ldq {
    # No launching latency. The inputs from other units are the main stream, which leaves
    # output registers of gt_evb, and the settings and write strobe of gt_csr, about 160 bits
    # that go straight into registers of a small unit whose short tree the hold repair covers
    # at the chip figures. A receiver that assumes only the chip's 50 ps asks no sender to
    # hold its outputs, and the port check compares the senders' layouts with that figure.
    set unit_inputs {}
  }
  default {
    set unit_inputs {}
  }
}
if {[llength $unit_inputs] > 0} {
  set_input_delay -min [expr {$launch_latency + $io_min}] -clock clk [get_ports $unit_inputs]
}

# In gt_evb, the meta word and the read grant of gt_rin answer requests of gt_evb in the same
# cycle, so their paths leave gt_evb, cross gt_rin and return. Their maximum delay is 52 percent
# of the period (1354.1 ps). Their latest arrivals at WC were 1193.4 ps for the meta word and
# 1172.8 ps for the grant in the layouts of the current RTL and 1083.6 ps and 1088.7 ps in those
# of the registered release, and both met 52 percent in the port check of the channel-timing
# layouts. The descriptor, its valid and the close valid leave their units from registers and
# keep the normal budget.
if {$top_name eq "gt_evb"} {
  set_input_delay -max [expr {0.52 * $clock_period}] -clock clk [get_ports {
    rin_evb_meta rin_evb_rd_gnt
  }]
}

# The main stream leaves output registers of gt_evb at the end of its clock tree, 368 to 376 ps
# at WC, and reached the taps of gt_ldq and of the spy buffer in gt_csr at up to 817.3 ps in
# the layout of the local-DAQ RTL, past the 30 percent of the period that a chip port has. Both
# taps take it straight into registers, so they get 35 percent (911.4 ps).
switch -- $top_name {
  gt_ldq {
    set tap_inputs {axis_ldq_tdata axis_ldq_tlast axis_ldq_tvalid}
  }
  gt_csr {
    set tap_inputs {axis_csr_tdata axis_csr_tlast axis_csr_tvalid}
  }
  default {
    set tap_inputs {}
  }
}
if {[llength $tap_inputs] > 0} {
  set_input_delay -max [expr {0.35 * $clock_period}] -clock clk [get_ports $tap_inputs]
}

# The outputs that drive the inputs above must change no earlier than the receiver assumes,
# because the sending unit's own clock tree is shorter than the stated latency. A negative
# minimum output delay makes the sender's hold repair delay them. The hold uncertainty is
# already added to the check, so it is taken off the figure.
switch -- $top_name {
  gt_tcd {
    set receiver_latency 150
    set held_outputs {tcd_timing tcd_throttle}
  }
  gt_tet {
    set receiver_latency 150
    set held_outputs {tet_sums tet_sums_valid}
  }
  gt_srp {
    set receiver_latency 150
    set held_outputs {srp_l1b_flags srp_l1b_valid}
  }
  gt_clu {
    set receiver_latency 150
    set held_outputs {clu_cand clu_cand_valid}
  }
  gt_csr {
    set receiver_latency 180
    set held_outputs {csr_tpg_cfg csr_readout_cfg csr_inject}
  }
  gt_rin {
    set receiver_latency 110
    set held_outputs {
      rin_evb_close rin_evb_close_valid rin_evb_meta rin_evb_rd_gnt rin_evb_rd_valid
      rin_evb_rd_data rin_evb_rd_double
    }
  }
  gt_bxa {
    # the launching latency of gt_tpg
    set receiver_latency 130
    set held_outputs {bxa_tpg_aligned bxa_tpg_valid}
  }
  default {
    set held_outputs {}
  }
}
if {[llength $held_outputs] > 0} {
  set_output_delay -min [expr {$hold_uncertainty - $receiver_latency - $io_min}] -clock clk \
    [get_ports $held_outputs]
}

# The chip's rst_n is asynchronous and enters only the reset synchronizer. The rst_n of a unit
# top is the synchronized reset, which a register on the block's clock launches, so it keeps
# the port delays above and its recovery and removal are timed.
if {$top_name eq "gt_top"} {
  set_false_path -from [get_ports rst_n]
}
