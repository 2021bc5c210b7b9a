current_design $::env(DESIGN_NAME)

# CLOCK
set clk_name core_clock
set clk_period 2083
create_clock -name $clk_name -period $clk_period [get_ports clk_i]
set_clock_uncertainty 25 [get_clocks $clk_name]

# PARENT CLOCK
# In a layout the flops of the unit see the insertion delay of its clock tree, and a port delay
# taken from the ideal edge would fail hold at every registered input. A layout therefore times
# its ports from the clock pin of one of its own flops, which stands for a flop of the parent
# at the same insertion delay, corner by corner. Synthesis runs keep ideal clocks.
set port_reference {}
if {[info exists ::env(UNIT_LAYOUT)] && $::env(UNIT_LAYOUT) ne ""} {
  set port_reference [list -reference_pin [lindex [all_registers -clock_pins] 0]]
}

# I/O BUDGET
set input_delay_max [expr {0.30 * $clk_period}]
set output_delay_max [expr {0.30 * $clk_period}]
set flop_launch_max [expr {0.05 * $clk_period}]

# HOLD AT THE PORTS
# Both sides of a connection between units are laid out apart, so their hold checks must
# compose. An output may not change before the clock uncertainty has passed after its unit's
# clock, and an input is checked as changing right at its own unit's clock. The uncertainty is
# charged on both sides, and the assembled core charges its own once more at the receiving
# flop, so every connection keeps hold with up to one uncertainty (25 ps) of skew between the
# two units' clocks at the fast corner.
set input_delay_min 0
set output_delay_min 0

set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_delay_max -clock $clk_name {*}$port_reference $data_inputs
set_input_delay -min $input_delay_min -clock $clk_name {*}$port_reference $data_inputs
set_output_delay -max $output_delay_max -clock $clk_name {*}$port_reference [all_outputs]
set_output_delay -min $output_delay_min -clock $clk_name {*}$port_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Inputs that a flop drives directly in the parent get a flop's launch as their maximum,
# because the 30 % budget would charge a whole multiplier input to the parent.
if {[info exists ::env(UNIT_FLOP_INPUTS)] && $::env(UNIT_FLOP_INPUTS) ne ""} {
  foreach port $::env(UNIT_FLOP_INPUTS) {
    set_input_delay -max $flop_launch_max -clock $clk_name {*}$port_reference [get_ports $port*]
  }
}

# PORT BUDGETS
# A path that crosses a unit without a flop shares one period between the unit that launches
# it, the unit it crosses and the unit that captures it, and the 30 % budget on the far side of
# each port does not bound the three together. The ports on such paths get delays of their
# own, in ps, set from the block timing of make synth so that both sides of every connection
# and the 300 ps wire allowance fit one period. syn/budget_check.py reads the same lines.
proc port_budget {unit direction ports delay} {
  upvar 1 clk_name clk_name port_reference port_reference
  if {$unit ne $::env(DESIGN_NAME)} {
    return
  }
  set pins [get_ports $ports]
  if {[llength $pins] == 0} {
    error "port_budget: $unit has no port $ports"
  }
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock $clk_name {*}$port_reference $pins
  } else {
    set_output_delay -max $delay -clock $clk_name {*}$port_reference $pins
  }
}

# Hold, abort and cause of tic_qual, which are gated by the calibrating flop of core control
port_budget tic_core_ctrl output calibrating_o 1853
port_budget tic_qual input calibrating_i 550
port_budget tic_qual output hold_o 900
port_budget tic_qual output abort_o 1000
port_budget tic_qual output cause_o 1040
port_budget tic_ingest input hold_i 1500
port_budget tic_core_cfg input hold_i 1500
port_budget tic_batch_align input hold_i 1500
port_budget tic_core_ctrl input hold_i 1500
port_budget tic_ingest input abort_i 1400
port_budget tic_core_ctrl input abort_i 1400
port_budget tic_capture input {trig_i[1]} 1400
port_budget tic_reg_file input {events_i[29]} 1400
port_budget tic_reg_file input {events_i[22] events_i[23] events_i[24] events_i[25] events_i[26] events_i[27] events_i[28]} 1350

# Batch settings, which tic_core_cfg passes from the register file until the isolation flag
# of its reset synchronizer rises. The register file drives them and req_o from flops with an
# asynchronous set or reset, which take 94 ps from clock to output at WC, so it keeps 210 ps.
port_budget tic_reg_file output batch_cfg_o 1873
port_budget tic_core_cfg input regs_iso_i 500
port_budget tic_core_cfg input batch_cfg_i 530
port_budget tic_core_cfg output batch_cfg_o 1340
port_budget tic_ingest input batch_cfg_i 1060

# Applied settings, which core control passes from the register file at boot, the coefficient
# flag, which reads the applied settings, and the status, which carries the bank and epoch of
# tic_coef. The isolation flag comes from its synchronizer flop in tic_top. tic_coef reads the
# flop behind the select (coef_applied_o), whose budget leaves it 283 ps.
port_budget tic_reg_file output req_o 1873
port_budget tic_coef output {bank_sel_o epoch_o} 1783
port_budget tic_core_ctrl input regs_iso_i 420
port_budget tic_core_ctrl input req_i 530
port_budget tic_core_ctrl input {bank_sel_i epoch_i} 620
port_budget tic_core_ctrl output run_cfg_o 1283
port_budget tic_core_ctrl output coef_ok_o 1340
port_budget tic_core_ctrl output status_o 1203
port_budget tic_core_ctrl output coef_applied_o 1800
port_budget tic_coef input applied_i 600
port_budget tic_batch_align input cal_en_i 1120
port_budget tic_core_cfg input cal_en_i 1120
port_budget tic_ingest input {cal_en_i mode_i} 1120
port_budget tic_lms input stages_i 1120
port_budget tic_gocorr input coef_ok_i 1060
port_budget tic_reg_file input status_i 1200

# ASYNCHRONOUS INPUTS
# The interference flag enters through a synchronizer and is never timed. A unit's reset comes
# from a reset synchronizer flop in the parent, and its release is timed (recovery and removal)
# in a layout, which builds the reset tree. Synthesis runs leave it untimed, because the reset
# net is not buffered before placement.
set untimed [get_ports -quiet ext_interf_i]
if {$port_reference eq {}} {
  lappend untimed {*}[get_ports -quiet rst_ni]
}
if {[llength $untimed] > 0} {
  set_false_path -from $untimed
}
