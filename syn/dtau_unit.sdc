# CLOCK, PORTS, DRIVE AND LOAD
# The top constraints are not read, because their false path from rst_ni
# would hide the release of the reset in every unit. DTAU_SDC_DIR and
# DTAU_UNIT come from the Makefile.
source [file join $::env(DTAU_SDC_DIR) dtau_common.sdc]
set unit $::env(DTAU_UNIT)

# REGISTERED BOUNDARY
# A port driven straight from a flop of the neighbouring unit takes that
# flop's clock-to-output and a wire allowance instead of half the cycle, and a
# port captured straight by one takes its setup time and the same allowance.
# The neighbouring flop hangs on the same clock tree as this unit, so its clock
# is taken to arrive with the clock at one of the unit's own flops. Every bit
# of such a port must be registered on the far side, or the port keeps the
# half-cycle budget.
set wire_allowance 300.0
set clock_to_output_max 130.0 ;# DFFASRHQNx1, slow corner, 6 fF
set clock_to_output_min 30.0 ;# DFFHQNx1, fast corner, lightest load
set setup_time 30.0 ;# slow corner
set hold_time 20.0 ;# fast corner, as at the top

set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match */CLK [get_full_name $pin]]} {
    set reference_pin $pin
    break
  }
}
if {$reference_pin eq {}} {
  error "no flop to take the clock of the neighbouring units from"
}

# A bit of a packed port, counted down from its top bit
proc top_bit {name below} {
  set width [llength [get_ports "$name\[*\]"]]
  return "$name\[[expr {$width - 1 - $below}]\]"
}

# SHARED BOUNDARY
# A port with logic on both sides splits what the cycle leaves after the
# uncertainty and the wire allowance. The driving unit gets driver_share from
# the clock at its flops to the port, and the receiving unit the rest, so the
# two layouts together cover the path at the top.
set driver_share 800.0

# OUTPUT STAGE BOUNDARY
# The framers hand their next word to the output stage without a register.
# The output stage keeps out_share for its pattern select and the setup of its
# link register, and the framer gets the rest of the cycle from its own flops.
set out_share 300.0
set framer_share [expr {$clock_period - $setup_uncertainty - $wire_allowance - $out_share}]

proc unit_ports {names} {
  set ports {}
  foreach name $names {
    # A single bit is named with its index, which takes no bit pattern
    if {[string match {*\]} $name]} {
      set patterns [list $name]
    } else {
      set patterns [list $name "$name\[*\]"]
    }
    set found [get_ports -quiet $patterns]
    if {[llength $found] == 0} {
      error "no port $name in $::env(DTAU_UNIT)"
    }
    set ports [concat $ports $found]
  }
  return $ports
}

# REGISTERED PORTS PER UNIT
# The lists follow the full build. A build without the spy or the pile-up LUT
# has more registered ports than these, never fewer. Only the readout units
# have shared ports, and only the framers' next words and the output stage's
# frame input take the split of the output stage boundary.
set shared_inputs {}
set shared_outputs {}
set framer_outputs {}
set framer_inputs {}
switch $unit {
  dtau_timing {
    # Configuration and exchange registers of the register block
    set registered_inputs {orbit_len_i release_lat_i relock_i commit_valid_i
      commit_orbit_i region_id_i exch_mask_i}
    set registered_outputs {}
  }
  dtau_link_lane {
    # Release and drop copies of the lane group in the timing unit, mask and
    # link test registers of the register block. The status clear of the
    # checker is decoded from the write state, and the checker status reaches
    # the register block's read select, so those keep half the cycle.
    set registered_inputs {rel_i drop_i mask_i test_i}
    set registered_outputs {}
  }
  dtau_prbs_check {
    # Link test register of the register block and the input register of the
    # lane. The clear and the status keep half the cycle, as in the lane.
    set registered_inputs {test_i word_i}
    set registered_outputs {}
  }
  dtau_exch_lane {
    # Drop copy of lane group 0 in the timing unit, exchange test and region
    # ID registers of the register block, and the tau frame start and held
    # tag registers of the exchange. The pins are top ports, and every output
    # reaches the pair finder, the lane status capture or the register block
    # through logic, so those keep half the cycle.
    set registered_inputs {drop_i test_i xing_start_i tag_i expect_id_i}
    set registered_outputs {}
  }
  dtau_out_stage {
    # Link test and inject registers of the register block. The outputs leave
    # flops for the pins and the readout and keep half the cycle.
    set registered_inputs {test_i inject_i}
    set registered_outputs {}
    set framer_inputs {frame_i}
  }
  dtau_spy {
    # Output registers of the lanes and the window request register of the
    # register block. The release tag passes a hold select in the timing unit.
    set registered_inputs {word_i word_valid_i word_index_i col_valid_i
      col_valid_strobe_i win_req_i}

    # Fill tag register of the grid, which loads the playback bit at the
    # start of a crossing
    set registered_outputs {playback_o}
  }
  dtau_grid {
    # Lane registers and the threshold register. The words and column valid
    # bits pass the playback select of the spy unit first, the playback bit
    # the start gate of the spy unit, and the release tag a hold select in the
    # timing unit.
    set registered_inputs {word_valid_i word_index_i col_valid_strobe_i
      ntt_thr_i}

    # First tower registers of the pile-up stage
    set registered_outputs {et_o hoe_o fg_o valid_o}
  }
  dtau_pileup {
    # Output registers of the grid, the bank register of the timing unit and
    # the window request register
    set registered_inputs {active_bank_i et_i hoe_i fg_i valid_i xing_valid_i
      xing_i win_req_i}
    set registered_outputs {}
  }
  dtau_row_pipe {
    # Output registers of the pile-up stage, and the threshold registers of the
    # register block
    set registered_inputs {et_i hoe_i fg_i valid_i xing_valid_i xing_i
      seed_thr_i eg_thr_i}

    # First registers of the calibration stage
    set registered_outputs {row_index_o clus_o}
  }
  dtau_jet_finder {
    # Output registers of the pile-up stage, and the threshold registers of the
    # register block
    set registered_inputs {raw_et_i et_i valid_i xing_valid_i xing_i jet_thr_i}
    set registered_outputs {}
  }
  dtau_jet_path {
    # Output delay registers of the jet finder, the bank register of the
    # timing unit and the window request register of the register block. The
    # outputs keep half the cycle. The energy sums load the frame exports
    # under the frame start, and the register block and the candidate path's
    # LUT status take the rest through logic.
    set registered_inputs {active_bank_i row_valid_i row_index_i jets_i xing_i
      win_req_i}
    set registered_outputs {}

    # Next words of the two jet framers, taken by the output stages
    set framer_outputs {tx_next_o}
  }
  dtau_energy_sums {
    # Output registers of the pile-up stage, the threshold and coefficient
    # registers of the register block, and the frame start registers of the
    # jet path. The jet words leave the jet path's last multiply stage through
    # its saturation, so they keep half the cycle.
    set registered_inputs {et_i xing_valid_i xing_i sum_thr_i ht_thr_i coef_i
      jet_start_i jet_xing_i jet_overflow_i}
    set registered_outputs {}

    # Next word of the sums framer, taken by the output stage
    set framer_outputs {tx_next_o}
  }
  dtau_cand_path {
    # Output registers of the row pipeline, the bank register, the window
    # request registers and the event and capture registers of the pile-up
    # and jet LUTs
    set registered_inputs {active_bank_i row_valid_i row_index_i clus_i xing_i
      cal_win_req_i iso_win_req_i eg_shape_win_req_i eg_hoe_win_req_i
      pu_init_done_i pu_sec_count_i pu_ded_count_i pu_cap_valid_i pu_cap_bank_i
      pu_cap_addr_i jet_lut_i}

    # The tau frame exports reach the exchange through its capture enables and
    # the pair finder's index decode, so they keep half the cycle.
    set registered_outputs {}

    # Next words of the tau and e/gamma framers, taken by the output stages
    set framer_outputs {tx_next_o}
  }
  dtau_exchange {
    # Drop copy of lane group 0 in the timing unit, the tau frame exports of
    # the candidate path (its frame start, sorter and pair lookup output
    # registers) and the region ID, pair rule and exchange test registers of
    # the register block. The lane status and the checker status reach the
    # event counters and the read select of the register block through logic,
    # the checker clears are decoded there, and the exchange inputs are top
    # ports, so those keep half the cycle.
    set registered_inputs {drop_i frame_start_i frame_xing_i sort_overflow_i
      tau_valid_i tau_index_i tau_word_i exch_id_i rule_i test_i}
    set registered_outputs {}

    # Next word of the di-tau framer, taken by the output stage of link 7
    set framer_outputs {tx_next_o}
  }
  dtau_readout {
    # Tap and replaced registers of the eight output stages, the
    # configuration, readout control, region ID and marks clear registers of
    # the register block, and three bits that leave flops of the timing unit:
    # the lock bit and the BX start at the top of the timing status and the
    # start bit of the release tag, just below its active bit. Of the timing
    # status and the tag the readout reads only these. l1a_i, ecr_i and
    # daq_ready_i are top ports and keep half the cycle, as do the outputs.
    set registered_inputs [list orbit_len_i release_lat_i ctrl_i region_id_i \
      link_tx_i replaced_i marks_clear_i [top_bit timing_i 0] \
      [top_bit timing_i 1] [top_bit rel_i 1]]
    set registered_outputs {}
  }
  dtau_l1a {
    # Configuration, readout control and region ID registers of the register
    # block, the occupancy registers of the derandomizer, and the lock bit and
    # the BX start of the timing unit. l1a_i and ecr_i are top ports, so they
    # keep half the cycle.
    set registered_inputs [list orbit_len_i release_lat_i ctrl_i region_id_i \
      payload_occ_i desc_occ_i [top_bit timing_i 0] [top_bit timing_i 1]]

    # The descriptor is loaded into a FIFO entry of the derandomizer through
    # the entry's load select alone. The read slot leaves a flop and keeps
    # half the cycle here, since the latency buffer decodes it.
    set registered_outputs {desc_o}

    # The queue and data pulses are formed from flops through the occupancy
    # compares, and the derandomizer and the latency buffer decode them. The
    # events reach the register block's counters, so they keep half the cycle.
    set shared_outputs {queue_o data_o}
  }
  dtau_latency_buffer {
    # Tap and replaced registers of the eight output stages, the accepted
    # slot register of the L1A unit, and the lock bit and release start of
    # the timing unit. No other bit of the timing status or the release tag
    # is read.
    set registered_inputs [list link_tx_i replaced_i read_slot_i \
      [top_bit timing_i 0] [top_bit rel_i 1]]

    # Row registers of the derandomizer, which take the index and the row
    # under their load enable alone. The valid bit is that load enable for
    # 579 flops, so it keeps half the cycle.
    set registered_outputs {row_index_o row_o}

    # The read request is the data pulse of the L1A decision
    set shared_inputs {read_i}
  }
  dtau_derand {
    # Readout control and marks clear registers of the register block, the
    # lock bit of the timing unit and the row output registers of the latency
    # buffer. The descriptor is formed in the L1A decision and daq_ready_i is
    # a top port, so those keep half the cycle.
    set registered_inputs [list ctrl_i marks_clear_i [top_bit timing_i 0] \
      row_valid_i row_index_i row_i]

    # The occupancies feed the compares of the L1A decision, the marks, busy
    # and events reach the register block's read select and counters, and
    # daq_tx_o and busy_o are top ports, so every output keeps half the cycle.
    set registered_outputs {}

    # The queue and data pulses of the L1A decision
    set shared_inputs {queue_i data_i}
  }
  dtau_frag_sender {
    # Every input is formed in the derandomizer around the sender: the head
    # valid and fetch valid bits from counter compares, the head descriptor
    # through the FIFO read select and the read free bit through an inverter.
    # The read data comes straight from the payload RAM macros, which are not
    # flops, and daq_ready_i is a top port. All keep half the cycle.
    set registered_inputs {}

    # The take, done and read outputs drive the FIFO and RAM pointers and
    # addresses, the sent outputs the occupancy adders, the error events the
    # register block's counters, and daq_tx_o is a top port, so every output
    # keeps half the cycle.
    set registered_outputs {}
  }
  dtau_csr {
    # Lane and exchange lane status registers, the response registers of the
    # six LUTs, the drop registers of the three sorters and the count and
    # state registers of the PRBS checkers. The timing status, the spy
    # response and the LUT status are partly combinational.
    set registered_inputs {lane_status_i exch_status_i cal_win_rsp_i iso_win_rsp_i
      pu_win_rsp_i eg_shape_win_rsp_i eg_hoe_win_rsp_i jet_win_rsp_i drop_i
      eg_drop_i jet_drop_i prbs_status_i exch_prbs_status_i}
    set registered_outputs {}
  }
  default {
    error "no port budgets for $unit"
  }
}

# INPUT AND OUTPUT DELAYS
if {[llength $registered_inputs] > 0} {
  set inputs [unit_ports $registered_inputs]
  set_input_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$clock_to_output_max + $wire_allowance}] $inputs
  set_input_delay -clock clk -reference_pin $reference_pin \
    -min $clock_to_output_min $inputs
}

if {[llength $registered_outputs] > 0} {
  set outputs [unit_ports $registered_outputs]
  set_output_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$setup_time + $wire_allowance}] $outputs
  set_output_delay -clock clk -reference_pin $reference_pin \
    -min [expr {-$hold_time}] $outputs
}

# The framers' next words split the cycle with the output stage
if {[llength $framer_outputs] > 0} {
  set outputs [unit_ports $framer_outputs]
  set_output_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$clock_period - $setup_uncertainty - $framer_share}] $outputs
  set_output_delay -clock clk -reference_pin $reference_pin \
    -min [expr {-$hold_time}] $outputs
}

if {[llength $framer_inputs] > 0} {
  set inputs [unit_ports $framer_inputs]
  set_input_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$framer_share + $wire_allowance}] $inputs
  set_input_delay -clock clk -reference_pin $reference_pin \
    -min $clock_to_output_min $inputs
}

# The shortest path through a shared port still starts and ends at flops
if {[llength $shared_inputs] > 0} {
  set inputs [unit_ports $shared_inputs]
  set_input_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$driver_share + $wire_allowance}] $inputs
  set_input_delay -clock clk -reference_pin $reference_pin \
    -min $clock_to_output_min $inputs
}

if {[llength $shared_outputs] > 0} {
  set outputs [unit_ports $shared_outputs]
  set_output_delay -clock clk -reference_pin $reference_pin \
    -max [expr {$clock_period - $setup_uncertainty - $driver_share}] $outputs
  set_output_delay -clock clk -reference_pin $reference_pin \
    -min [expr {-$hold_time}] $outputs
}

# RESET RELEASE
# In the full top the last flop of the reset synchronizer drives every
# unit's rst_ni through the top's reset tree. The port therefore takes that
# flop's clock-to-output and an allowance for the tree, counted from the
# clock at a flop of the unit like a registered input, and the minimum
# takes the fast clock-to-output alone. Each unit layout then checks
# recovery and removal from this port to every clear and set pin of the
# unit at both corners. The top's tree is laid out in no layout of the full
# build, so only the allowance stands for it.
#
# The allowance is scaled from layouts of the reduced top, a die 433 um wide
# with about 11,100 clear and set pins, where the latest pin is released 719
# and 1,019 ps after the synchronizer's output at WC in two layouts. The
# full top is estimated 800 um wide with 52,412 such pins, which puts its
# whole tree at 1,330 to 1,880 ps. Each unit layout times the unit's own
# part of the tree after the port, 500 to 650 ps in the largest units, so
# the allowance is the upper figure less 500 ps, rounded up. A unit with a
# shorter tree of its own must keep the difference as recovery slack.
set reset_tree_allowance 1400.0
set_input_delay -clock clk -reference_pin $reference_pin \
  -max [expr {$clock_to_output_max + $reset_tree_allowance}] [get_ports rst_ni]
set_input_delay -clock clk -reference_pin $reference_pin \
  -min $clock_to_output_min [get_ports rst_ni]
