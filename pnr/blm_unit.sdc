# Basinet-LMON unit constraints

# Clock (ASAP7 time unit is ps)
set clk_period [expr {1.0e6 / 425.0}]
create_clock -name clk -period $clk_period [get_ports clk]

# Port budgets
# Every net between two units is given one arrival time at the unit borders, as a share of the
# period after the clock edge. The receiving unit takes that time as its input delay and the
# sending unit gets the rest of the period as its output delay, so the two sides of a border add
# up to exactly one period. A unit that passes an input to an output through logic keeps the
# difference of the two arrival times for that path.
proc set_arrival {share ports} {
  global clk_period
  set inputs {}
  set outputs {}
  foreach port [get_ports -quiet $ports] {
    if {[get_property $port direction] eq "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk -max [expr {$share * $clk_period}] $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk -max [expr {(1.0 - $share) * $clk_period}] $outputs
  }
}

set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]

# Set the hold budget of every border
# A sender must keep its old value for 0.05T after the edge, which is what every receiver's
# hold check and repair count on.
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -min [expr {-0.05 * $clk_period}] [all_outputs]

# Give every port the budget of a flop output
set_arrival 0.25 $data_inputs
set_arrival 0.25 [all_outputs]

# Block pins keep the block's own budget
# The tracker's data flags pass a gate at the top level, so they keep the later default.
set_arrival 0.2 {pcs_align_beat pcs_align_mode}
set_arrival 0.2 {psel penable pwrite paddr pwdata pstrb pprot}
set_arrival 0.8 {prdata pready pslverr regs_host_irq}

# Top-level flops and the flush register reach logic that leads to other units' inputs
set_arrival 0.2 {now now_before flush regs_all_flush}

# The gearbox outputs pass a read multiplexer
set_arrival 0.3 {align_fec_ready align_fec_data align_fec_ts}

# The decoder's pop answers the aligner's ready in the same cycle
set_arrival 0.6 fec_align_pop

# The CRC checker passes the corrected beat on to the matchers, rebuilders and capture as wires
set_arrival 0.2 fec_crc_beat
set_arrival 0.25 crc_down_beat

# The rebuilder takes the far end's acknowledgement and NAK through logic into its registers
set_arrival 0.2 track_ack

# Events are formed late from the cycle's state and the timestamp, and the merger only queues them
set_arrival 0.7 {align_event crc_event track_event match_event match_timer_event rebuild_event}
set_arrival 0.7 {frame_event check_event check_timer_event trig_event unit_merge_event}

# The rebuilt stream carries the order time chosen in the release
set_arrival 0.3 {rebuild_host_stream rebuild_frame_stream}

# A gap marker shows now in the stream's ts field (bits 639:576) through one multiplexer, so those
# bits get the time that the timestamp flop, the multiplexer and the sender's hold buffers need
set stream_ts_bits {}
for {set bit 576} {$bit <= 639} {incr bit} {
  lappend stream_ts_bits "rebuild_host_stream\[$bit\]" "rebuild_frame_stream\[$bit\]"
}
set_arrival 0.45 $stream_ts_bits

# The framer passes the rebuilder's bound on to the checker through logic
set_arrival 0.2 rebuild_frame_bound
set_arrival 0.38 frame_check_bound

# The checker's take answers the framer's held beat in the same cycle
set_arrival 0.35 frame_check_beat
set_arrival 0.45 frame_check_evict
set_arrival 0.78 check_frame_take
set_arrival 0.4 check_trig_txn

# Register requests and responses pass the APB decode and read multiplexer
set_arrival 0.35 {regs_trig_req regs_cap_req trig_regs_rsp cap_regs_rsp}

# Reset
# A unit's rst_n comes from the top level's reset synchronizer, so its release is budgeted like a
# data input and checked for recovery and removal once the layout has buffered the net.
set_input_delay -clock clk -max [expr {0.2 * $clk_period}] [get_ports rst_n]

# Take the top-level flops' changes at the edge
# The reset synchronizer and the timestamp are never laid out, so no run asks them to hold their
# old value for 0.05T. Their receivers meet hold and removal without that help instead.
set_input_delay -clock clk -min 0 [get_ports -quiet {rst_n now now_before}]

# The reset net has no buffers before placement, so recovery and removal checks are off in
# synthesis and until the layout's clock tree step turns them on.
set sta_recovery_removal_checks_enabled 0
