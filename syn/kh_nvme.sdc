# Khanka-NVMe timing constraints

# The ASAP7 libraries are in picoseconds and femtofarads.
set clk_period 2083
set clk_port clk_i

# Clock at 480 MHz
create_clock -name clk -period $clk_period [get_ports $clk_port]

# Port budgets as fractions of the period
# Wherever a unit port drives a unit port, the driver's maximum output delay
# and the receiver's maximum input delay add up to at least the period, so two
# units that each meet their budgets also meet the clock together. The ports
# of the block itself keep 40%, the share left to the PCIe controller and the
# back end. Minimum delays are 0 on every port.
set io_min 0
set budget_unit 0.50
set budget_block 0.40

# Reference the port delays to a clock pin of the design
# The flops that drive and take these ports sit on the same clock tree, so
# once the clock is propagated the port delays start from the clock's arrival
# at a flop of this design, not from the clock port. Before clock tree
# synthesis the arrival is zero and nothing changes. Without it a unit laid
# out alone sees its inputs arrive one tree insertion delay early and its
# hold repair buffers every input path.
set io_ref_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend io_ref_pins [get_full_name $pin]
}
set io_ref_pins [lsort $io_ref_pins]
set io_ref {}
if {[llength $io_ref_pins] > 0} {
  set io_ref [list -reference_pin [get_pins [lindex $io_ref_pins 0]]]
}

# Unit ports that differ from the even split, as port and fraction
# A port on a path from an input to an output of its own unit takes the short
# share of its interface, and the port at the other end the long share.
# Ports wired straight to a port of the block take the block's figure.
set budget_common {
  clr_i 0.20
  pm_ctl_i 0.20
  busy_o 0.25
}
set budget_ports [dict create]

# kh_pm drives the clear and the drain controls from flops into every unit,
# where they run on to outputs, and registers the busy and wake terms, which
# are combinational in the units and the glue
dict set budget_ports kh_pm {
  clr_o 0.80 pm_ctl_o 0.80 busy_i 0.75 wake_i 0.70
  flr_req_i 0.40 flr_done_o 0.40 quiesce_req_i 0.40 quiesce_ack_o 0.40
  dft_test_en_i 0.40
}

# The doorbell wakes follow msix_rsp_i, which follows clr_i in kh_irq, and
# the SQ head read address from kh_cpl follows its clear and its request
dict set budget_ports kh_regs {
  sq_db_o 0.30 cq_db_o 0.30 sqhd_qid_i 0.60
  bar_req_i 0.40 bar_rsp_o 0.40 apb_req_i 0.40 apb_rsp_o 0.40 fw_irq_o 0.40
}

# The message valid follows the MSI-X enable and function mask of the block
dict set budget_ports kh_irq {
  msix_enable_i 0.40 msix_func_mask_i 0.40 msix_msg_o 0.40 msix_valid_o 0.40
  msix_ready_i 0.40
}

# The beat readies of kh_pi, kh_dmawr and kh_buf port 0 follow the offered
# beat, so every beat stream leaves its sender early
dict set budget_ports kh_pi {
  wr_beat_i 0.30 wr_beat_valid_i 0.30 rd_beat_i 0.30 rd_beat_valid_i 0.30
  wr_beat_o 0.70 wr_beat_valid_o 0.70 rd_beat_o 0.70 rd_beat_valid_o 0.70
}
dict set budget_ports kh_dmard {
  beat_o 0.70 beat_valid_o 0.70
}

# The segment ready of kh_dmawr follows the offered segment, and every
# receiver of the cancel vector passes it on toward an output
dict set budget_ports kh_dmawr {
  beat_i 0.30 beat_valid_i 0.30 seg_i 0.25 seg_valid_i 0.25 cancel_i 0.30
}

# The slot request of kh_media runs on to the port 0 end marks and the slot
# ready, and the slot response to kh_media's fill output
dict set budget_ports kh_buf {
  rd_beat_o 0.70 rd_beat_valid_o 0.70 wr_beat_i 0.30 wr_beat_valid_i 0.30
  slot_req_i 0.25 slot_req_valid_i 0.25 slot_rsp_o 0.70 slot_rsp_valid_o 0.70
  cancel_i 0.30 bs_req_i 0.40 bs_rsp_o 0.40
}

# The chunk ready of kh_ptrwalk follows the offered chunk, and its chunk room
# comes from flops and runs far into kh_media, to its flops and its busy
dict set budget_ports kh_ptrwalk {
  seg_wr_o 0.75 seg_wr_valid_o 0.75 rd_chunk_i 0.25 rd_chunk_valid_i 0.25
  rd_chunk_room_o 0.85 walker_bind_o 0.70 walker_bind_valid_o 0.70
  cancel_i 0.30
}

# kh_media answers a job, a walker binding and a slot response in the cycle
# they are offered, and its fill output follows the cancel vector
dict set budget_ports kh_media {
  slot_req_o 0.75 slot_req_valid_o 0.75 rd_chunk_o 0.75 rd_chunk_valid_o 0.75
  rd_chunk_room_i 0.15 slot_rsp_i 0.30 slot_rsp_valid_i 0.30
  walker_bind_i 0.30 walker_bind_valid_i 0.30 cancel_i 0.30
  media_job_i 0.30 media_job_valid_i 0.30 media_job_ready_o 0.40
  fill_out_o 0.35
  mreq_tdata_o 0.40 mreq_tlast_o 0.40 mreq_tvalid_o 0.40 mreq_tready_i 0.40
  msts_tdata_i 0.40 msts_tlast_i 0.40 msts_tvalid_i 0.40 msts_tready_o 0.40
}

# kh_cmdctx sends early to the units that answer in the same cycle, and
# takes their late answers
dict set budget_ports kh_cmdctx {
  cancel_o 0.70 cpl_req_o 0.70 cpl_req_valid_o 0.70 media_job_o 0.70
  media_job_valid_o 0.70 media_job_ready_i 0.60 media_fill_out_i 0.65
}

# The SQ head read address of kh_cpl follows its completion request
dict set budget_ports kh_cpl {
  cpl_req_i 0.30 cpl_req_valid_i 0.30 sqhd_qid_o 0.40
}

# Give every port the even split, or the block's figure at the top
set design [current_design]
set data_inputs [all_inputs -no_clocks]
set default_budget $budget_unit
if {$design eq "kh_nvme"} {
  set default_budget $budget_block
}
set_input_delay -clock clk {*}$io_ref -max [expr {$default_budget * $clk_period}] $data_inputs
set_input_delay -clock clk {*}$io_ref -min $io_min $data_inputs
set_output_delay -clock clk {*}$io_ref -max [expr {$default_budget * $clk_period}] [all_outputs]
set_output_delay -clock clk {*}$io_ref -min $io_min [all_outputs]

# Apply the unit figures, and fail on a port that the unit lacks
if {$design ne "kh_nvme"} {
  set unit_budget {}
  if {[dict exists $budget_ports $design]} {
    set unit_budget [dict get $budget_ports $design]
  }
  foreach {port fraction} $budget_common {
    if {[llength [get_ports -quiet $port]] > 0 && ![dict exists $unit_budget $port]} {
      dict set unit_budget $port $fraction
    }
  }
  foreach {port fraction} $unit_budget {
    set objects [get_ports -quiet $port]
    if {[llength $objects] == 0} {
      error "kh_nvme.sdc: $design has no port $port"
    }
    set delay [expr {$fraction * $clk_period}]
    if {[string match *_i $port]} {
      set_input_delay -clock clk {*}$io_ref -max $delay $objects
    } else {
      set_output_delay -clock clk {*}$io_ref -max $delay $objects
    }
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]

# At the top, rst_ni clears the reset synchronizer at once and is released
# through it, and in scan mode the tester holds it steady, so no path from
# the port is timed. A unit on its own gets its reset from that synchronizer
# as a timed input.
if {[current_design] eq "kh_nvme"} {
  set_false_path -from [get_ports rst_ni]
}

# Keep the cells of the reset bypass in kh_rst_sync as they are
# Resizing or restructuring could bring back the hazard of a multiplexer.
# OpenSTA alone only times and has no set_dont_touch.
if {[llength [info commands set_dont_touch]] > 0} {
  set bypass_cells [get_cells -quiet -hierarchical *u_rst_sync*u_bypass_*]
  if {[llength $bypass_cells] == 0} {
    set bypass_cells [get_cells -quiet u_bypass_*]
  }
  if {[llength $bypass_cells] > 0} {
    set_dont_touch $bypass_cells
  }
}
