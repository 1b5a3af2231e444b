# Crossings between units (times in ps)

source [file join $::env(KUR_SYN_DIR) unit_ports.tcl]
source [file join $::env(KUR_SYN_DIR) macro_corners.tcl]

set crossing_rows {}
set crossing_faults {}

# Turn a share into a time
proc crossing_share {end value} {
  switch -- $value {
    register { return [set ::register_$end] }
    large_register { return $::large_register_launch }
    enable { return $::enable_capture }
    outside { return $::outside_share }
    default { return $value }
  }
}

# Add up a wire and its top-level gates, such as {near mux}
proc crossing_wire {wire} {
  set total [set ::wire_[lindex $wire 0]]
  foreach gate [lrange $wire 1 end] {
    set total [expr {$total + [set ::gate_$gate]}]
  }
  return $total
}

# Record one crossing and check that its shares add up to the period
proc crossing {name args} {
  set row [dict create name $name from {} to {} select {}]
  foreach {option value} $args {
    switch -- $option {
      -from - -to { dict lappend row [string range $option 1 end] $value }
      -wire - -launch - -capture - -select { dict set row [string range $option 1 end] $value }
      default { lappend ::crossing_faults "$name: unknown option $option" }
    }
  }
  foreach key {wire launch capture} {
    if {![dict exists $row $key]} {
      lappend ::crossing_faults "$name: no -$key"
      return
    }
  }
  set launch [crossing_share launch [dict get $row launch]]
  dict set row launch_time $launch
  foreach side [dict get $row from] {
    set unit [lindex $side 0]
    if {$unit ne "outside" && ![dict exists $::clock_tree_early $unit]} {
      lappend ::crossing_faults "$name: no clock tree figure for $unit"
    }
  }

  # Check the row and each capturing end with a wire of its own
  set ends [list [list row [dict get $row wire] [dict get $row capture]]]
  set captures {}
  foreach side [dict get $row to] {
    set wire [dict get $row wire]
    set capture [dict get $row capture]
    if {[llength $side] == 4} {
      lassign $side unit ports wire capture
      lappend ends [list $unit $wire $capture]
    }
    lappend captures [list [lindex $side 0] [lindex $side 1] [crossing_wire $wire]]
  }
  dict set row to $captures
  dict set row wire_time [crossing_wire [dict get $row wire]]
  dict set row capture_time [crossing_share capture [dict get $row capture]]
  foreach end $ends {
    lassign $end unit wire capture
    set total [expr {$launch + [crossing_wire $wire] + [crossing_share capture $capture]}]
    if {$total != $::clock_period} {
      lappend ::crossing_faults "$name ($unit): launch, wire and capture add up to $total, not $::clock_period"
    }
  }
  dict set ::crossing_rows $name $row
}

# Check that a select reaches the top-level gates no later than the data
proc check_selects {} {
  dict for {name row} $::crossing_rows {
    set select [dict get $row select]
    if {$select eq ""} {
      continue
    }
    lassign $select steer_name steer_wire
    if {![dict exists $::crossing_rows $steer_name]} {
      lappend ::crossing_faults "$name: no crossing $steer_name to select"
      continue
    }
    set steer [dict get $::crossing_rows $steer_name]
    set gates [expr {[dict get $row wire_time] - [crossing_wire [lindex [dict get $row wire] 0]]}]
    set steered [expr {[dict get $steer launch_time] + [crossing_wire $steer_wire] + $gates}]
    set data [expr {[dict get $row launch_time] + [dict get $row wire_time]}]
    if {$steered > $data} {
      lappend ::crossing_faults "$name: the select from $steer_name arrives at $steered, after the data at $data"
    }
  }
}

# Find the ports of one pattern, where name[high:low] stands for those bits
proc crossing_ports {pattern} {
  if {[regexp {^(.*)\[(\d+):(\d+)\]$} $pattern -> base high low]} {
    set ports {}
    for {set bit $low} {$bit <= $high} {incr bit} {
      set ports [concat $ports [get_ports -quiet "${base}\[${bit}\]"]]
    }
    return $ports
  }
  return [get_ports -quiet $pattern]
}

# Earliest input of a row at one corner: the earliest clock arrival of the
# launching units plus the fastest clock-to-output of a register
proc crossing_input_min {row corner} {
  set earliest {}
  foreach side [dict get $row from] {
    set unit [lindex $side 0]
    if {$unit eq "outside"} {
      set time $::outside_input_min
    } else {
      set time [expr {[dict get $::clock_tree_early $unit $corner] + \
        [dict get $::register_output_early $corner]}]
    }
    if {$earliest eq "" || $time < $earliest} {
      set earliest $time
    }
  }
  return $earliest
}

# Set the minimum input delays of one unit for one corner
proc crossing_holds {unit corner} {
  dict for {name row} $::crossing_rows {
    set time [crossing_input_min $row $corner]
    foreach side [dict get $row to] {
      if {[lindex $side 0] ne $unit} {
        continue
      }
      set ports {}
      foreach pattern [lindex $side 1] {
        set ports [concat $ports [crossing_ports $pattern]]
      }
      if {[llength $ports] > 0} {
        set_input_delay -clock clk -min $time $ports
      }
    }
  }
}

# Constrain one unit, and stop at a port left in no crossing or in two, at a
# pattern that names no port and at a row whose shares do not add up
proc unit_crossings {unit} {
  create_clock -name clk -period $::clock_period [get_ports clk_i]

  # List the ports to place
  set faults $::crossing_faults
  set rows {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set port_name [get_full_name $port]
    if {$port_name ne "clk_i"} {
      dict set rows $port_name {}
    }
  }

  # Set the delays of this unit's ends
  dict for {name row} $::crossing_rows {
    foreach end {from to} direction {output input} {
      foreach side [dict get $row $end] {
        if {[lindex $side 0] ne $unit} {
          continue
        }
        set ports {}
        foreach pattern [lindex $side 1] {
          set found [crossing_ports $pattern]
          if {[llength $found] == 0} {
            lappend faults "$name: $pattern names no port of $unit"
          }
          set ports [concat $ports $found]
        }
        foreach port $ports {
          set port_name [get_full_name $port]
          if {[get_property $port direction] ne $direction} {
            lappend faults "$name: $port_name is not an $direction"
          }
          if {[dict exists $rows $port_name]} {
            dict lappend rows $port_name $name
          }
        }
        if {[llength $ports] == 0} {
          continue
        }
        if {$end eq "from"} {
          set delay [expr {[dict get $row wire_time] + [dict get $row capture_time]}]
          set_output_delay -clock clk -max $delay $ports
          set_output_delay -clock clk -min $::output_min $ports
        } else {
          set delay [expr {[dict get $row launch_time] + [lindex $side 2]}]
          set_input_delay -clock clk -max $delay $ports
          set_input_delay -clock clk -min [crossing_input_min $row $::crossing_corner] $ports
        }
      }
    }
  }

  # Report faults by port group
  set missing {}
  set doubled {}
  dict for {port_name names} $rows {
    regsub {\[\d+\]$} $port_name {} group
    if {[llength $names] == 0} {
      dict set missing $group 1
    } elseif {[llength $names] > 1} {
      dict set doubled $group [lsort -unique $names]
    }
  }
  foreach group [dict keys $missing] {
    lappend faults "$unit: $group is in no crossing"
  }
  dict for {group names} $doubled {
    lappend faults "$unit: $group is named more than once ([join $names {, }])"
  }
  if {[llength $faults] > 0} {
    error "port budgets of $unit:\n  [join $faults "\n  "]"
  }
  macro_corner $::crossing_corner
  set ::crossings_applied $unit
}

# ---------------------------------------------------------------------------
# Crossings
# ---------------------------------------------------------------------------
# -from and -to name a unit, or outside for the block ports, and its ports,
# once for each unit at that end. -launch and -capture are the shares of the
# two ends: a time, "register", "large_register" or "enable" for the standard
# shares of unit_ports.tcl, or "outside" for the share beyond the block ports. A -to end
# that lies nearer than the row's wire gives its own wire and capture share.
# -select names the row that steers the top-level gates of this one and the
# wire to those gates. kur_top stands for a register of the top level.

# Synchronized reset. Its assertion is asynchronous, but its release leaves
# the last register of kur_reset_sync in the top level on a clock edge, so it
# is timed for recovery and removal at every reset register of a unit. The
# engines lie across the floorplan.
crossing reset_release -wire far -launch register -capture 1900 \
  -from {kur_top {}} \
  -to {kur_tse rst_ni} \
  -to {kur_regs rst_ni near 2250} \
  -to {kur_job rst_ni near 2250} \
  -to {kur_dma rst_ni near 2250} \
  -to {kur_context rst_ni near 2250} \
  -to {kur_stream rst_ni near 2250} \
  -to {kur_prior rst_ni near 2250} \
  -to {kur_soft_output rst_ni near 2250} \
  -to {kur_dispatch rst_ni near 2250} \
  -to {kur_trisolve rst_ni near 2250} \
  -to {kur_gram_chol rst_ni near 2250} \
  -to {kur_mac_array rst_ni near 2250}

# Block ports
crossing apb_request -wire near -launch outside -capture 1950 \
  -from {outside {}} \
  -to {kur_regs apb_req_i*}
crossing apb_response -wire near -launch 1950 -capture outside \
  -from {kur_regs apb_rsp_o*} \
  -to {outside {}}
crossing interrupt -wire near -launch 1950 -capture outside \
  -from {kur_regs irq_o} \
  -to {outside {}}
crossing axi_request -wire near -launch 1950 -capture outside \
  -from {kur_dma axi_req_o*} \
  -to {outside {}}
crossing axi_response -wire near -launch outside -capture 1950 \
  -from {outside {}} \
  -to {kur_dma axi_rsp_i*}
crossing ingress_request -wire near -launch outside -capture 1950 \
  -from {outside {}} \
  -to {kur_stream ingress_req_i*}
crossing ingress_response -wire near -launch 1950 -capture outside \
  -from {kur_stream ingress_rsp_o*} \
  -to {outside {}}
crossing egress_request -wire near -launch 1950 -capture outside \
  -from {kur_stream egress_req_o*} \
  -to {outside {}}
crossing egress_response -wire near -launch outside -capture 1950 \
  -from {outside {}} \
  -to {kur_stream egress_rsp_i*}
crossing prior_request -wire near -launch outside -capture 1950 \
  -from {outside {}} \
  -to {kur_prior prior_req_i*}
crossing prior_response -wire near -launch 1950 -capture outside \
  -from {kur_prior prior_rsp_o*} \
  -to {outside {}}

# Register unit and job unit. The abort request (abort_valid, abort_seq) is
# decoded from the APB write, the other fields of regs_to_job_t are
# registers. Of job_to_regs_t, the status fields that the APB read returns
# (busy to active_seq) are split from the events that the counters and the
# interrupt take. The bit ranges follow the field order of the two structs.
crossing register_fields -wire near -launch register -capture 2250 \
  -from {kur_regs {regs_to_job_o[273:17]}} \
  -to {kur_job {regs_to_job_i[273:17]}}
crossing abort_request -wire near -launch 1750 -capture 1100 \
  -from {kur_regs {regs_to_job_o[16:0]}} \
  -to {kur_job {regs_to_job_i[16:0]}}
crossing job_status -wire near -launch 1250 -capture 1600 \
  -from {kur_job {job_to_regs_o[66:32]}} \
  -to {kur_regs {job_to_regs_i[66:32]}}
crossing job_events -wire near -launch 1900 -capture 950 \
  -from {kur_job {job_to_regs_o[31:0]}} \
  -to {kur_regs {job_to_regs_i[31:0]}}

# Job unit and DMA master
crossing descriptor_request -wire near -launch register -capture 2250 \
  -from {kur_job {desc_rd_req_valid_o desc_rd_req_o*}} \
  -to {kur_dma {desc_rd_req_valid_i desc_rd_req_i*}}
crossing descriptor_request_ready -wire near -launch 1100 -capture 1750 \
  -from {kur_dma desc_rd_req_ready_o} \
  -to {kur_job desc_rd_req_ready_i}
crossing descriptor_data -wire near -launch 1000 -capture 1850 \
  -from {kur_dma {desc_rd_beat_valid_o desc_rd_beat_o*}} \
  -to {kur_job {desc_rd_beat_valid_i desc_rd_beat_i*}}
crossing descriptor_data_ready -wire near -launch 1200 -capture 1650 \
  -from {kur_job desc_rd_beat_ready_o} \
  -to {kur_dma desc_rd_beat_ready_i}
crossing completion_request -wire near -launch register -capture 2250 \
  -from {kur_job {cpl_wr_req_valid_o cpl_wr_req_o*}} \
  -to {kur_dma {cpl_wr_req_valid_i cpl_wr_req_i*}}
crossing completion_request_ready -wire near -launch 1200 -capture 1650 \
  -from {kur_dma cpl_wr_req_ready_o} \
  -to {kur_job cpl_wr_req_ready_i}
crossing completion_response -wire near -launch register -capture 2250 \
  -from {kur_dma {cpl_wr_rsp_valid_o cpl_wr_rsp_o*}} \
  -to {kur_job {cpl_wr_rsp_valid_i cpl_wr_rsp_i*}}
crossing read_idle -wire near -launch 1000 -capture 1850 \
  -from {kur_dma rd_idle_o} \
  -to {kur_job dma_rd_idle_i}

# Context store and DMA master
crossing channel_request -wire near -launch register -capture 2250 \
  -from {kur_context {chan_rd_req_valid_o chan_rd_req_o*}} \
  -to {kur_dma {chan_rd_req_valid_i chan_rd_req_i*}}
crossing channel_request_ready -wire near -launch 2750 -capture register \
  -from {kur_dma chan_rd_req_ready_o} \
  -to {kur_context chan_rd_req_ready_i}
crossing channel_data -wire near -launch 1000 -capture 1850 \
  -from {kur_dma {chan_rd_beat_valid_o chan_rd_beat_o*}} \
  -to {kur_context {chan_rd_beat_valid_i chan_rd_beat_i*}}
crossing channel_data_ready -wire near -launch register -capture 2250 \
  -from {kur_context chan_rd_beat_ready_o} \
  -to {kur_dma chan_rd_beat_ready_i}

# Job state to every unit. The engines sit across the floorplan.
crossing job_state -wire far -launch register -capture 1900 \
  -from {kur_job {job_o* job_start_o job_active_o job_abort_o}} \
  -to {kur_tse {job_i* abort_i}} \
  -to {kur_stream {job_i* job_start_i job_active_i} near 2250} \
  -to {kur_prior {job_i* job_start_i job_active_i} near 2250} \
  -to {kur_context {job_i* job_start_i job_active_i} near 2250} \
  -to {kur_gram_chol {job_i* job_start_i} near 2250} \
  -to {kur_mac_array {job_i* job_start_i} near 2250} \
  -to {kur_trisolve job_i* near 2250} \
  -to {kur_dispatch {job_i* job_start_i} near 2250} \
  -to {kur_soft_output job_i* near 2250}
crossing job_code -wire near -launch 1300 -capture 1550 \
  -from {kur_job job_code_o*} \
  -to {kur_stream job_code_i*} \
  -to {kur_prior job_code_i*}
crossing job_stop -wire near -launch 900 -capture 1950 \
  -from {kur_job job_stop_o*} \
  -to {kur_stream job_stop_i*} \
  -to {kur_context job_stop_i*} \
  -to {kur_prior job_stop_i*}
crossing fetch_limit -wire near -launch 1450 -capture 1400 \
  -from {kur_job job_fetch_limit_o*} \
  -to {kur_context job_fetch_limit_i*} \
  -to {kur_gram_chol job_stop_i*}

# Errors, counts and idle flags into the job unit
crossing channel_error -wire near -launch register -capture 2250 \
  -from {kur_context {err_valid_o err_o*}} \
  -to {kur_job {chan_err_valid_i chan_err_i*}}
crossing pivot_error -wire near -launch large_register -capture 2100 \
  -from {kur_gram_chol {err_valid_o err_o*}} \
  -to {kur_job {pivot_err_valid_i pivot_err_i*}}
crossing stream_error -wire near -launch register -capture 2250 \
  -from {kur_stream {err_valid_o err_o*}} \
  -to {kur_job {stream_err_valid_i stream_err_i*}}
crossing prior_error -wire near -launch register -capture 2250 \
  -from {kur_prior {err_valid_o err_o*}} \
  -to {kur_job {prior_err_valid_i prior_err_i*}}
crossing vectors_admitted -wire near -launch register -capture 2250 \
  -from {kur_stream vectors_admitted_o*} \
  -to {kur_job vectors_admitted_i*}
crossing vectors_emitted -wire near -launch 1400 -capture 1450 \
  -from {kur_stream vectors_emitted_o*} \
  -to {kur_job vectors_emitted_i*}
crossing egress_progress -wire near -launch 1750 -capture 1100 \
  -from {kur_stream {egress_commit_o egress_done_o}} \
  -to {kur_job {egress_commit_i egress_done_i}}
crossing preprocess_idle -wire near -launch 2400 -capture 450 \
  -from {kur_context idle_o} \
  -to {kur_job preproc_idle_i}
crossing detect_idle -wire {far reduce} -launch 1200 -capture 1200 \
  -from {kur_tse idle_o} \
  -from {kur_dispatch idle_o} \
  -from {kur_prior idle_o} \
  -to {kur_job detect_idle_i}
crossing node_count -wire near -launch large_register -capture 2100 \
  -from {kur_dispatch {nodes_valid_o nodes_used_o*}} \
  -to {kur_job {nodes_valid_i nodes_used_i*}}
crossing saturation -wire near -launch large_register -capture 2100 \
  -from {kur_mac_array {sat_valid_o sat_count_o*}} \
  -to {kur_job {sat_valid_i sat_count_i*}}

# Stream unit and context store
crossing context_status -wire near -launch register -capture 2250 \
  -from {kur_context ctx_status_o*} \
  -to {kur_stream ctx_status_i*}
crossing admission -wire near -launch 2050 -capture 800 \
  -from {kur_stream {admit_valid_o admit_ctx_o*}} \
  -to {kur_context {admit_valid_i admit_ctx_i*}}

# Prior unit: whole vectors in its FIFO to admission
crossing prior_count -wire near -launch register -capture 2250 \
  -from {kur_prior count_o*} \
  -to {kur_stream prior_count_i*}

# Vectors and output beats through the direction multiplexers
crossing vector_valid -wire {near mux} -launch register -capture 2200 -select {job_state near} \
  -from {kur_stream vec_valid_o} \
  -to {kur_mac_array vec_valid_i} \
  -to {kur_trisolve vec_valid_i}
crossing vector_data -wire near -launch 1000 -capture 1850 \
  -from {kur_stream vec_o*} \
  -to {kur_mac_array vec_i*} \
  -to {kur_trisolve vec_i*}
crossing vector_ready -wire {near mux} -launch 1500 -capture 1300 -select {job_state near} \
  -from {kur_mac_array vec_ready_o} \
  -from {kur_trisolve vec_ready_o} \
  -to {kur_stream vec_ready_i}
crossing output_beat -wire {near mux} -launch 1200 -capture 1600 -select {job_state near} \
  -from {kur_dispatch {out_valid_o out_o*}} \
  -from {kur_mac_array {out_valid_o out_o*}} \
  -to {kur_stream {out_valid_i out_i*}}
crossing output_ready -wire {near mux} -launch 1200 -capture 1600 -select {job_state near} \
  -from {kur_stream out_ready_o} \
  -to {kur_dispatch out_ready_i} \
  -to {kur_mac_array out_ready_i}
crossing release -wire {near mux} -launch large_register -capture 2050 -select {job_state near} \
  -from {kur_soft_output {release_valid_o release_ctx_o*}} \
  -from {kur_mac_array {release_valid_o release_ctx_o*}} \
  -to {kur_context {release_valid_i release_ctx_i*}}

# Context store, Gram and Cholesky unit and MAC array: H reads, start, rows
crossing gram_read -wire near -launch 1400 -capture 1450 \
  -from {kur_gram_chol {h_rd_valid_o h_rd_o*}} \
  -to {kur_context {gram_h_rd_valid_i gram_h_rd_i*}}
crossing gram_read_ready -wire near -launch 1800 -capture 1050 \
  -from {kur_context gram_h_rd_ready_o} \
  -to {kur_gram_chol h_rd_ready_i}
crossing gram_data -wire near -launch register -capture 2250 \
  -from {kur_context {gram_h_data_valid_o gram_h_data_o*}} \
  -to {kur_gram_chol {h_data_valid_i h_data_i*}}
crossing bank_read -wire near -launch 1100 -capture 1750 \
  -from {kur_mac_array {h_rd_valid_o h_rd_o*}} \
  -to {kur_context {bank_h_rd_valid_i bank_h_rd_i*}}
crossing bank_read_ready -wire near -launch 1800 -capture 1050 \
  -from {kur_context bank_h_rd_ready_o} \
  -to {kur_mac_array h_rd_ready_i}
crossing bank_data -wire near -launch register -capture 2250 \
  -from {kur_context {bank_h_data_valid_o bank_h_data_o*}} \
  -to {kur_mac_array {h_data_valid_i h_data_i*}}
# The loader's idle flag is a few gates behind its registers, and the context
# store passes it into its own idle flag for the job unit
crossing bank_idle -wire near -launch 1100 -capture 1750 \
  -from {kur_mac_array load_idle_o} \
  -to {kur_context bank_idle_i}
crossing cholesky_start -wire near -launch 1100 -capture 1750 \
  -from {kur_context {chol_start_valid_o chol_start_first_o*}} \
  -to {kur_gram_chol {start_valid_i start_first_i*}}
# The capture share holds the hold buffers of these inputs, about 330 ps at
# WC, because the context store launches some 100 ps before the Gram unit's
# tree reaches its context and channel registers at BC
crossing cholesky_start_context -wire near -launch 2550 -capture 300 \
  -from {kur_context {chol_start_ctx_o* chol_start_channel_o*}} \
  -to {kur_gram_chol {start_ctx_i* start_channel_i*}}
crossing cholesky_start_ready -wire near -launch 1000 -capture 1850 \
  -from {kur_gram_chol start_ready_o} \
  -to {kur_context chol_start_ready_i}
crossing cholesky_rows -wire near -launch large_register -capture 2100 \
  -from {kur_gram_chol {row_valid_o row_o* done_valid_o done_failed_o}} \
  -to {kur_context {chol_row_valid_i chol_row_i* chol_done_valid_i chol_done_failed_i}}

# Context broadcast to the engines, MAC array, solver and soft-output unit
crossing broadcast -wire far -launch register -capture 1900 \
  -from {kur_context {bcast_valid_o bcast_o*}} \
  -to {kur_tse {bcast_valid_i bcast_i*}} \
  -to {kur_mac_array {bcast_valid_i bcast_i*}} \
  -to {kur_trisolve {bcast_valid_i bcast_i*}} \
  -to {kur_soft_output {bcast_valid_i bcast_i*}}

# MAC array, solver and dispatcher
crossing projection -wire near -launch 1200 -capture 1650 \
  -from {kur_mac_array {bvec_valid_o bvec_o*}} \
  -to {kur_trisolve {bvec_valid_i bvec_i*}}
crossing projection_ready -wire near -launch 1200 -capture 1650 \
  -from {kur_trisolve bvec_ready_o} \
  -to {kur_mac_array bvec_ready_i}
crossing precoded -wire near -launch 1200 -capture 1650 \
  -from {kur_trisolve {wvec_valid_o wvec_o*}} \
  -to {kur_mac_array {wvec_valid_i wvec_i*}}
crossing precoded_ready -wire near -launch 1600 -capture 1250 \
  -from {kur_mac_array wvec_ready_o} \
  -to {kur_trisolve wvec_ready_i}
crossing solution_valid -wire near -launch 1200 -capture 1650 \
  -from {kur_trisolve zvec_valid_o} \
  -to {kur_dispatch zvec_valid_i}
# The dispatcher writes each solution bit into one entry of its two vector
# queues, a fan-out of 32 behind the hold buffers of the port. Those buffers
# come to some 650 ps at WC, so the capture takes 100 ps more than the enable
# share, from the launch of the solver's output FIFO.
crossing solution -wire near -launch 2400 -capture 450 \
  -from {kur_trisolve zvec_o*} \
  -to {kur_dispatch zvec_i*}
crossing solution_ready -wire near -launch 1200 -capture 1650 \
  -from {kur_dispatch zvec_ready_o} \
  -to {kur_trisolve zvec_ready_i}

# Dispatcher and engines, across the floorplan. In each engine the grant
# drives only the waiting flag and the ready register, and the vector goes
# into the hand-off register, whose enable is the ready register. The result
# beat leaves a register, and the result ready drives only the enables of the
# output stage. The dispatcher forms eng_res_ready_o from eng_res_i by logic
# (about 850 ps), which the two result rows leave 900 ps for.
# The engine's tree starts well after the dispatcher's earliest launch, so
# the grant and the vector pass through chains of hold buffers that add to
# their WC delay. The start rows therefore give the engine more than the
# register and enable shares, taken from the dispatcher's launch: 100 ps for
# the grant and 200 ps for the vector.
crossing engine_start_valid -wire far -launch 2050 -capture 450 \
  -from {kur_dispatch start_valid_o*} \
  -to {kur_tse start_valid_i}
crossing engine_start -wire far -launch 2200 -capture 300 \
  -from {kur_dispatch start_o*} \
  -to {kur_tse start_i*}
crossing engine_ready -wire far -launch large_register -capture 1750 \
  -from {kur_tse start_ready_o} \
  -to {kur_dispatch start_ready_i*}
crossing engine_result -wire far -launch large_register -capture 1750 \
  -from {kur_tse {res_valid_o res_o*}} \
  -to {kur_dispatch {eng_res_valid_i* eng_res_i*}}
crossing engine_result_ready -wire far -launch 2150 -capture enable \
  -from {kur_dispatch eng_res_ready_o*} \
  -to {kur_tse res_ready_i}

# Prior unit and dispatcher. The FIFO head leaves registers and passes
# through the dispatcher's plain-job gate into start_o, well inside the
# engine_start launch. The pop is formed from the engines' readies, not from
# the grant.
crossing prior_head -wire near -launch register -capture 2250 \
  -from {kur_prior {head_valid_o head_o*}} \
  -to {kur_dispatch {prior_head_valid_i prior_head_i*}}
crossing prior_pop -wire near -launch 1600 -capture 1250 \
  -from {kur_dispatch prior_pop_o} \
  -to {kur_prior pop_i}

# Dispatcher and soft-output unit. The result arbiter forms the unused credit
# (the nodes field of res_beat_t) by logic, the other fields leave registers.
# The bit ranges follow the field order of res_beat_t: slot and ctx above
# the nodes, then first, last, empty, hyp, has_counter and diff.
crossing result -wire near -launch large_register -capture 2100 \
  -from {kur_dispatch {res_valid_o {res_o[459:451]} {res_o[434:0]}}} \
  -to {kur_soft_output {res_valid_i {res_i[459:451]} {res_i[434:0]}}}
crossing result_credit -wire near -launch 1750 -capture 1100 \
  -from {kur_dispatch {res_o[450:435]}} \
  -to {kur_soft_output {res_i[450:435]}}
crossing result_ready -wire near -launch register -capture 2250 \
  -from {kur_soft_output res_ready_o} \
  -to {kur_dispatch res_ready_i}
crossing reorder_write -wire near -launch register -capture 2250 \
  -from {kur_soft_output {rob_wr_valid_o rob_wr_o*}} \
  -to {kur_dispatch {rob_wr_valid_i rob_wr_i*}}
# The slot store takes the write straight into its macros. The valid is the
# pop's, the slot and LLRs arrive earlier.
crossing slot_store_write -wire near -launch 1600 -capture 1250 \
  -from {kur_dispatch {prior_wr_valid_o prior_wr_o*}} \
  -to {kur_soft_output {prior_wr_valid_i prior_wr_i*}}

check_selects
